/* =============================================================================
 * pdet_search.c
 * Noise source and full-state sequence search for the detector test
 * =============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

/* =============================================================================
 * Noise
 * =============================================================================
 */

static uint64_t noise_state = 1;

static uint64_t next_random(void)
{
    /* xorshift64* */
    noise_state ^= noise_state >> 12;
    noise_state ^= noise_state << 25;
    noise_state ^= noise_state >> 27;
    return noise_state * 0x2545F4914F6CDD1DULL;
}

static double uniform_open(void)
{
    return ((double)(next_random() >> 11) + 0.5) / 9007199254740992.0;
}

void pdet_noise_seed(int seed)
{
    noise_state = 0x9E3779B97F4A7C15ULL ^ (uint64_t)(uint32_t)seed;
    if (noise_state == 0) {
        noise_state = 1;
    }
}

/* ideal level plus Gaussian noise of sigma/16 LSB, rounded and saturated to 12 bits */
int pdet_noisy_sample(int ideal, int sigma_x16)
{
    double radius = sqrt(-2.0 * log(uniform_open()));
    double angle = 2.0 * M_PI * uniform_open();
    double value = ideal + radius * cos(angle) * (double)sigma_x16 / 16.0;
    long rounded = lround(value);
    if (rounded > 2047) {
        rounded = 2047;
    }
    if (rounded < -2048) {
        rounded = -2048;
    }
    return (int)rounded;
}

/* =============================================================================
 * Full-state search
 * =============================================================================
 *
 * Maximum-likelihood sequence search over every pushed sample with squared
 * Euclidean distance in double precision. The state is the last L-1 bits, the
 * search starts with every state equally likely and keeps full survivors, so
 * its decisions have unlimited depth. Erased samples add nothing.
 */

#define MAX_SAMPLES (1 << 20)
#define MAX_STATES 16

static int sample_store[MAX_SAMPLES];
static int empty_store[MAX_SAMPLES];
static unsigned char decision_store[MAX_SAMPLES];
static int sample_count;

void pdet_search_clear(void)
{
    sample_count = 0;
}

void pdet_search_push(int sample, int empty)
{
    if (sample_count < MAX_SAMPLES) {
        sample_store[sample_count] = sample;
        empty_store[sample_count] = empty;
        sample_count++;
    }
}

int pdet_search_count(void)
{
    return sample_count;
}

/* runs the search, returns the number of samples searched */
int pdet_search_run(int length, int tap0, int tap1, int tap2, int tap3, int tap4)
{
    const int taps[5] = {tap0, tap1, tap2, tap3, tap4};
    const int memory = length - 1;
    const int states = 1 << memory;
    double metric[MAX_STATES];
    double next_metric[MAX_STATES];
    unsigned char *from;

    if (length < 1 || length > 5 || sample_count == 0) {
        return 0;
    }
    from = malloc((size_t)sample_count * MAX_STATES);
    if (from == NULL) {
        return 0;
    }

    for (int s = 0; s < states; s++) {
        metric[s] = 0.0;
    }

    /* state bit i is the bit i+1 steps back */
    for (int k = 0; k < sample_count; k++) {
        for (int s = 0; s < states; s++) {
            next_metric[s] = INFINITY;
        }
        for (int s = 0; s < states; s++) {
            for (int bit = 0; bit < 2; bit++) {
                double level = taps[0] * (2.0 * bit - 1.0);
                for (int j = 1; j < length; j++) {
                    level += taps[j] * (2.0 * ((s >> (j - 1)) & 1) - 1.0);
                }
                double error = empty_store[k] ? 0.0 : sample_store[k] - level;
                double candidate = metric[s] + error * error;
                int next = ((s << 1) | bit) & (states - 1);
                if (candidate < next_metric[next]) {
                    next_metric[next] = candidate;
                    from[(size_t)k * MAX_STATES + next] = (unsigned char)s;
                }
            }
        }
        memcpy(metric, next_metric, sizeof(metric));
    }

    int best = 0;
    for (int s = 1; s < states; s++) {
        if (metric[s] < metric[best]) {
            best = s;
        }
    }
    for (int k = sample_count - 1; k >= 0; k--) {
        decision_store[k] = (unsigned char)(best & 1);
        best = from[(size_t)k * MAX_STATES + best];
    }
    free(from);
    return sample_count;
}

int pdet_search_bit(int index)
{
    if (index < 0 || index >= sample_count) {
        return -1;
    }
    return decision_store[index];
}
