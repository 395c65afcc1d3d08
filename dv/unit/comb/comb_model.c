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
#define SCALE_FRAC 6
#define SUBSETS   (1 << READERS)

static int64_t history[READERS][HIST_MAX];
static int     erased[READERS][HIST_MAX];  /* erasure flag of every history sample */
static int     count[READERS];
static int     active[READERS][TAPS];
static int     last_tap[READERS];          /* L_r, the last tap of the window */
static int     sample_in[READERS][LANES];
static int     coef_in[READERS][TAPS];
static int     out_comb[LANES];
static int     out_erase[LANES];
static int     out_empty[LANES];
static int     scale_table[SUBSETS];       /* scale_i, u4.6 */
static int     out_scale[LANES];           /* 0, 1 to 3 for N / K, 4 from the shares */
static int     out_tail[LANES];            /* spoilt by the history alone */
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
    memset(last_tap, 0, sizeof(last_tap));
}

void comb_model_set_sample(int reader, int lane, int value)
{
    sample_in[reader][lane] = value;
}

void comb_model_set_coef(int reader, int tap, int value)
{
    coef_in[reader][tap] = value;
}

void comb_model_set_scale(int set, int value)
{
    scale_table[set] = value;
}

/* one beat entering the combiner */
void comb_model_step(int sos, int n, int taps0, int taps1, int taps2, int mask, int erase,
                     int scale_mask)
{
    int taps[READERS] = {taps0, taps1, taps2};

    if (sos) {
        for (int r = 0; r < READERS; r++) {
            int len = taps[r] < 8 ? 8 : (taps[r] > 16 ? 16 : taps[r]);
            int first = 8 - len / 2;
            for (int t = 0; t < TAPS; t++) {
                active[r][t] = (t >= first) && (t < first + len);
            }
            last_tap[r] = first + len - 1;
            count[r] = 0;
        }
    }

    int masked = 0;
    for (int r = 0; r < READERS; r++) {
        masked += (mask >> r) & 1;
    }

    out_sat = 0;
    for (int k = 0; k < LANES; k++) {
        out_comb[k] = 0;
        out_erase[k] = 0;
        out_empty[k] = 0;
        out_scale[k] = 0;
        out_tail[k] = 0;
    }

    for (int k = 0; k < n; k++) {
        int64_t total = 0;
        int clean = 0;
        int feed = 0;
        for (int r = 0; r < READERS; r++) {
            int64_t sum = 0;
            int live = (mask >> r) & 1;
            int idx = count[r] + k;  /* index of this lane's sample in the sector */
            history[r][idx % HIST_MAX] = sample_in[r][k];
            erased[r][idx % HIST_MAX] = (erase >> r) & 1;
            for (int t = 0; t < TAPS; t++) {
                int j = idx - t;
                if (active[r][t] && j >= 0) {
                    sum += (int64_t)coef_in[r][t] * history[r][j % HIST_MAX];
                }
            }
            /* spoilt when any of x[idx - L] to x[idx] of the sector is erased */
            int spoilt = 0;
            for (int j = idx - last_tap[r]; j <= idx; j++) {
                if (j >= 0 && erased[r][j % HIST_MAX]) {
                    spoilt = 1;
                }
            }
            if (live && spoilt) {
                out_erase[k] = 1;
                if (!((erase >> r) & 1)) {
                    out_tail[k] = 1;
                }
            }
            if (live && !spoilt) {
                total += sum;
                clean++;
                feed |= 1 << r;
            }
        }
        out_empty[k] = out_erase[k] && clean == 0;

        /* an erased lane with clean readers is scaled by the table when it
           was made for this mask, and by N / K otherwise */
        int64_t scale = 1 << SCALE_FRAC;
        if (out_erase[k] && clean > 0 && scale_mask == mask) {
            scale = scale_table[feed];
            out_scale[k] = 4;
        } else if (out_erase[k] && clean == 1 && masked > 1) {
            scale = masked << SCALE_FRAC;
            out_scale[k] = masked - 1;
        } else if (out_erase[k] && clean == 2 && masked == 3) {
            scale = 3 << (SCALE_FRAC - 1);
            out_scale[k] = 3;
        }
        out_comb[k] = round_sat12(scale * total, COEF_FRAC + SCALE_FRAC, &out_sat);
    }
    for (int r = 0; r < READERS; r++) {
        count[r] += n;
    }
}

int comb_model_comb(int lane) { return out_comb[lane]; }
int comb_model_erase(int lane) { return out_erase[lane]; }
int comb_model_empty(int lane) { return out_empty[lane]; }
int comb_model_scale(int lane) { return out_scale[lane]; }
int comb_model_tail(int lane) { return out_tail[lane]; }
int comb_model_sat(void) { return out_sat; }
