/* =============================================================================
 * comb_model.c
 * Combiner reference model from the datasheet
 * ============================================================================= */

#include <stdint.h>
#include <string.h>

#define READERS   3
#define LANES     8
#define TAPS      16
#define HIST_MAX  4096
#define COEF_FRAC 9

static int64_t history[READERS][HIST_MAX];
static int     count[READERS];
static int     active[READERS][TAPS];
static int     sample_in[READERS][LANES];
static int     coef_in[READERS][TAPS];
static int     out_comb[LANES];
static int     out_erase;
static int     out_empty;
static int     out_sat;

static int64_t floor_shift(int64_t value, int shift)
{
    int64_t div = (int64_t)1 << shift;
    int64_t q = value / div;
    if ((value % div) != 0 && value < 0) {
        q -= 1;
    }
    return q;
}

static int round_sat12(int64_t value, int shift, int *sat)
{
    int64_t r = floor_shift(value + ((int64_t)1 << (shift - 1)), shift);
    if (r > 2047) {
        *sat = 1;
        return 2047;
    }
    if (r < -2048) {
        *sat = 1;
        return -2048;
    }
    return (int)r;
}

void comb_model_reset(void)
{
    memset(count, 0, sizeof(count));
    memset(active, 0, sizeof(active));
}

void comb_model_set_sample(int reader, int lane, int value)
{
    sample_in[reader][lane] = value;
}

void comb_model_set_coef(int reader, int tap, int value)
{
    coef_in[reader][tap] = value;
}

/* one beat entering the combiner */
void comb_model_step(int sos, int n, int taps0, int taps1, int taps2, int mask, int erase)
{
    int taps[READERS] = {taps0, taps1, taps2};

    if (sos) {
        for (int r = 0; r < READERS; r++) {
            int len = taps[r] < 8 ? 8 : (taps[r] > 16 ? 16 : taps[r]);
            int first = 8 - len / 2;
            for (int t = 0; t < TAPS; t++) {
                active[r][t] = (t >= first) && (t < first + len);
            }
            count[r] = 0;
        }
    }

    out_sat = 0;
    out_erase = 0;
    out_empty = 1;
    int masked = 0;
    int clean = 0;
    for (int r = 0; r < READERS; r++) {
        if (((mask >> r) & 1) && ((erase >> r) & 1)) {
            out_erase = 1;
        }
        if (((mask >> r) & 1) && !((erase >> r) & 1)) {
            out_empty = 0;
            clean++;
        }
        masked += (mask >> r) & 1;
    }
    out_empty &= out_erase;

    /* an erased lane with clean readers is scaled up to the level of all */
    int64_t scale = 1;
    int shift = COEF_FRAC;
    if (clean == 1 && masked > 1) {
        scale = masked;
    } else if (clean == 2 && masked == 3) {
        scale = 3;
        shift = COEF_FRAC + 1;
    }

    for (int k = 0; k < LANES; k++) {
        out_comb[k] = 0;
    }

    for (int k = 0; k < n; k++) {
        int64_t total = 0;
        for (int r = 0; r < READERS; r++) {
            int64_t sum = 0;
            int idx = count[r] + k;  /* index of this lane's sample in the sector */
            history[r][idx % HIST_MAX] = sample_in[r][k];
            for (int t = 0; t < TAPS; t++) {
                int j = idx - t;
                if (active[r][t] && j >= 0) {
                    sum += (int64_t)coef_in[r][t] * history[r][j % HIST_MAX];
                }
            }
            if (((mask >> r) & 1) && !((erase >> r) & 1)) {
                total += sum;
            }
        }
        out_comb[k] = round_sat12(scale * total, shift, &out_sat);
    }
    for (int r = 0; r < READERS; r++) {
        count[r] += n;
    }
}

int comb_model_comb(int lane) { return out_comb[lane]; }
int comb_model_erase(void) { return out_erase; }
int comb_model_empty(void) { return out_empty; }
int comb_model_sat(void) { return out_sat; }
