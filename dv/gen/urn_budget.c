/* ============================================================================
 * urn_budget.c
 * Shares of the accuracy budget on the model alone
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_gen_int.h"
#include "urn_m_int.h"
#include "urn_model.h"
#include "urn_run.h"

#define READERS            3
#define DATA_BITS          8192
#define MAX_BEATS          16384
#define TAPS               16
#define TARGET_LEN         3
#define MAIN_TAP           384
#define FE_GAIN            4.0
#define NCO_CYCLES         8
#define MARGIN             64
#define FREEZE_COEF_TARGET 0x30
#define FREEZE_DC_GAIN     0x03
#define PI                 3.141592653589793

/* budget rows of the datasheet, as fractions of the MMSE */
#define ROW_LMS            0.045
#define ROW_COEF           0.005
#define ROW_SAMPLE         0.010
#define ROW_OUTPUT         0.010
#define ROW_JITTER         0.020
#define ROW_DELAY          0.020
#define ROW_LOOPS          0.002

enum { LMS, COEF, SAMPLE, OUTPUT, JITTER, DELAY, LOOPS, SHARES };

static const char *const share_name[SHARES] = {
    "LMS misadjustment and lag", "Coefficient and target quantization",
    "Sample quantization after the ADC", "Output rounding", "Timing jitter",
    "Residual reader delay", "DC and gain loops"
};
static const double share_row[SHARES] = {
    ROW_LMS, ROW_COEF, ROW_SAMPLE, ROW_OUTPUT, ROW_JITTER, ROW_DELAY, ROW_LOOPS
};

static int failures;

static void check(int cond, const char *what)
{
    printf("%s %s\n", cond ? "ok  " : "FAIL", what);
    if (!cond) {
        failures++;
    }
}

/* ============================================================================
 * One model run on the accuracy test's channel
 * ============================================================================
 */

typedef struct {
    double nominal;
    double offset;
    double delay[READERS];
    int    seed;
} setting_t;

/* front-end gain G (1024 for 4.0) and reader offsets by beat */
typedef struct {
    int32_t offset[READERS][MAX_BEATS];
    int32_t gain[READERS][MAX_BEATS];
} readers_t;

static void record_readers(void *ctx, urn_run_t *rn, int traffic)
{
    readers_t *rd = (readers_t *)ctx;
    int64_t b = urn_gen_beat(rn->gen);
    if (rd && traffic && b >= 0 && b < MAX_BEATS) {
        for (int r = 0; r < READERS; r++) {
            rd->offset[r][b] = (int32_t)urn_model_probe(rn->model, URN_PROBE_OFFSET | (r << 8));
            rd->gain[r][b] = ((urn_model_t *)rn->model)->s.fe[r].ga >> 8;
        }
    }
}

/* Programs the zone as the accuracy test does. With a solution given, the
 * presets come from it, and freeze holds the loops of the CTRL mask. */
static int run_model(const setting_t *s, const urn_gen_solution_t *fixed, int freeze, urn_run_t *rn,
                     readers_t *rd)
{
    urn_run_channel_t ch;
    urn_run_channel(&ch, s->nominal * (1.0 + s->offset), s->delay);
    if (rd) {
        memset(rd, 0, sizeof(*rd));
    }
    urn_run_init(rn, READERS, urn_run_gen(READERS, s->seed, &ch), rd);
    rn->record = URN_RUN_REC_STREAM | URN_RUN_REC_LOOPS;
    rn->on_cycle = record_readers;

    urn_run_zone_t z = {
        .preamble_len = 160, .sync_tol = 2, .sync_window = 48, .data_len = DATA_BITS,
        .ratio = s->nominal, .target_len = TARGET_LEN, .freeze = freeze
    };
    memcpy(z.delay, s->delay, sizeof(z.delay));
    if (fixed) {
        ((urn_gen_t *)rn->gen)->solution = *fixed;
        z.solved = 1;
    }
    urn_run_plan_t plan = {
        .sectors = 1, .lead_bits = 16, .preamble_len = 160, .data_len = DATA_BITS,
        .tail_beats = 400, .beat_limit = MAX_BEATS - 1, .drain = 2000
    };
    urn_run_go(rn, &z, &plan);
    const urn_run_sec_t *sc = &rn->sec[0];
    return sc->sync_found && sc->closed && sc->data_samples == DATA_BITS;
}

/* Output MSE over the second half of the data against the target of the
 * run's preset, after a least-squares gain at the best lag, relative to a main
 * tap of 1, as the accuracy test scores it. */
static double output_mse(const urn_run_t *run, const urn_gen_solution_t *sol)
{
    void *g = run->gen;
    const urn_run_sec_t *sc = &run->sec[0];
    int64_t bit0 = urn_gen_sector_bit(g, run->gs[0], URN_GEN_SEC_DATA) + DATA_BITS / 2;
    const int8_t *o = run->stream + sc->first_sample + sc->data_first + DATA_BITS / 2;
    double power = 0.0, best = 1.0e30;
    for (int j = 0; j < sol->target_len; j++) {
        power += sol->target[j] * sol->target[j];
    }
    for (int lag = -4; lag <= 24; lag++) {
        double oo = 0.0, oy = 0.0, yy = 0.0;
        for (int k = 0; k < DATA_BITS / 2; k++) {
            double y = 0.0;
            for (int j = 0; j < sol->target_len; j++) {
                y += sol->target[j] * (urn_gen_bit(g, bit0 + k - lag - j) ? 1.0 : -1.0);
            }
            oo += (double)o[k] * o[k];
            oy += (double)o[k] * y;
            yy += y * y;
        }
        if (yy > 0.0 && oy > 0.0) {
            double gain = oy / yy;
            best = fmin(best, (oo - gain * oy) / (gain * gain * yy));
        }
    }
    return best * power;
}

/* ============================================================================
 * The solver's combiner on the scored bits, in double precision and at the
 * block's word lengths
 * ============================================================================
 */

typedef struct {
    int     nbits;
    int64_t first;
    double *x[READERS];  /* interpolated at the true instants, ADC LSB */
    double *bit;
} span_t;

static void span_fill(span_t *sp, void *g, int64_t first, int nbits)
{
    int total = nbits + 2 * MARGIN;
    sp->nbits = nbits;
    sp->first = first;
    sp->bit = (double *)malloc(sizeof(double) * (size_t)total);
    for (int r = 0; r < READERS; r++) {
        sp->x[r] = (double *)malloc(sizeof(double) * (size_t)total);
    }
    for (int i = 0; i < total; i++) {
        int64_t k = first - MARGIN + i;
        sp->bit[i] = urn_gen_bit(g, k) ? 1.0 : -1.0;
        for (int r = 0; r < READERS; r++) {
            sp->x[r][i] = urn_gen_sinc_interp((urn_gen_t *)g, r, urn_gen_reader_instant(g, r, k));
        }
    }
}

static void span_free(span_t *sp)
{
    free(sp->bit);
    for (int r = 0; r < READERS; r++) {
        free(sp->x[r]);
    }
}

static int64_t clamp64(int64_t v, int64_t lo, int64_t hi)
{
    return v < lo ? lo : (v > hi ? hi : v);
}

/* floor shift, as the block's arithmetic right shift */
static int64_t shift_right(int64_t v, int n)
{
    return v >= 0 ? v >> n : -((-v + (1 << n) - 1) >> n);
}

typedef struct {
    double exact;     /* double precision */
    double quantized; /* coefficients and target at their word lengths */
    double combined;  /* integer datapath up to the combined sample */
    double rounded;   /* after the 8-bit output rounding */
} combiner_mse_t;

static combiner_mse_t combiner_mse(const span_t *sp, const urn_gen_solution_t *sol)
{
    const double coef_scale = 128.0 * MAIN_TAP / FE_GAIN;
    int64_t coef_int[READERS][TAPS];
    double coef_q[READERS][TAPS], target_q[URN_GEN_TARGET_TAPS];
    int64_t target_int[URN_GEN_TARGET_TAPS];
    combiner_mse_t res = {0.0, 0.0, 0.0, 0.0};

    for (int r = 0; r < READERS; r++) {
        for (int j = 0; j < TAPS; j++) {
            coef_int[r][j] = clamp64(lround(coef_scale * sol->coef[r][j]), -2048, 2047);
            coef_q[r][j] = (double)coef_int[r][j] / coef_scale;
        }
    }
    for (int t = 0; t < sol->target_len; t++) {
        target_int[t] = t == 0 ? MAIN_TAP : clamp64(lround(MAIN_TAP * sol->target[t]), -512, 511);
        target_q[t] = (double)target_int[t] / MAIN_TAP;
    }

    for (int i = MARGIN; i < MARGIN + sp->nbits; i++) {
        double y = 0.0, yq = 0.0, ref = 0.0, ref_q = 0.0;
        int64_t acc = 0, ref_int = 0;
        for (int r = 0; r < READERS; r++) {
            for (int j = 0; j < TAPS; j++) {
                double x = sp->x[r][i + sol->centre - j];
                int64_t x_int = clamp64(lround(4.0 * FE_GAIN * x), -512, 511);
                y += sol->coef[r][j] * x;
                yq += coef_q[r][j] * x;
                acc += coef_int[r][j] * x_int;
            }
        }
        for (int t = 0; t < sol->target_len; t++) {
            ref += sol->target[t] * sp->bit[i - t];
            ref_q += target_q[t] * sp->bit[i - t];
            ref_int += target_int[t] * (int64_t)sp->bit[i - t];
        }
        int64_t combined = clamp64(shift_right(acc + 256, 9), -2048, 2047);
        int64_t out = clamp64(shift_right(combined + 8, 4), -128, 127);
        double e_comb = (double)(combined - ref_int) / MAIN_TAP;
        double e_out = (double)(16 * out - ref_int) / MAIN_TAP;
        res.exact += (y - ref) * (y - ref);
        res.quantized += (yq - ref_q) * (yq - ref_q);
        res.combined += e_comb * e_comb;
        res.rounded += e_out * e_out;
    }
    res.exact /= sp->nbits;
    res.quantized /= sp->nbits;
    res.combined /= sp->nbits;
    res.rounded /= sp->nbits;
    return res;
}

/* error power of other samples than the span's, through the solver's combiner */
static double through_combiner(const span_t *sp, const urn_gen_solution_t *sol,
                               double *const other[READERS])
{
    double sum = 0.0;
    for (int i = MARGIN; i < MARGIN + sp->nbits; i++) {
        double y = 0.0;
        for (int r = 0; r < READERS; r++) {
            for (int j = 0; j < TAPS; j++) {
                int n = i + sol->centre - j;
                y += sol->coef[r][j] * (other[r][n] - sp->x[r][n]);
            }
        }
        sum += y * y;
    }
    return sum / sp->nbits;
}

/* ============================================================================
 * Solver on perturbed samples
 * ============================================================================
 */

static double kaiser_i0(double z)
{
    double t = 1.0, s = 1.0;
    for (int k = 1; k < 60; k++) {
        t *= (z / (2.0 * k)) * (z / (2.0 * k));
        s += t;
    }
    return s;
}

/* the solver's 64-tap Kaiser-windowed sinc on any sample record */
static double sinc_record(const double *rec, int64_t len, double m)
{
    static double norm;
    if (norm == 0.0) {
        norm = kaiser_i0(URN_GEN_SINC_BETA);
    }
    int64_t j0 = (int64_t)floor(m);
    double acc = 0.0;
    for (int j = -URN_GEN_SINC_TAPS / 2 + 1; j <= URN_GEN_SINC_TAPS / 2; j++) {
        int64_t n = j0 + j;
        if (n < 0 || n >= len) {
            continue;
        }
        double u = m - (double)n;
        double x = u / (URN_GEN_SINC_TAPS / 2);
        double w = kaiser_i0(URN_GEN_SINC_BETA * sqrt(fmax(0.0, 1.0 - x * x))) / norm;
        double sinc = u == 0.0 ? 1.0 : sin(PI * u) / (PI * u);
        acc += rec[n] * sinc * w;
    }
    return acc;
}

typedef struct {
    urn_gen_t *g;
    int64_t    first;              /* bit of entry 0 */
    int        len;
    double    *common;             /* instant error of the NCO per bit, samples */
    double    *reader[READERS];    /* offset error per bit and reader, samples */
    int        use_common;
    int        use_reader;
} perturb_t;

/* the bit of an instant of reader r, with the delays fixed */
static int64_t bit_of(const urn_gen_t *g, int r, double m)
{
    return (int64_t)llround((m + g->delay[r] - g->phase) * g->ratio);
}

static double perturbed_sample(void *ctx, int r, double m)
{
    const perturb_t *p = (const perturb_t *)ctx;
    int64_t i = bit_of(p->g, r, m) - p->first;
    if (i < 0 || i >= p->len) {
        return NAN;
    }
    double shift = (p->use_common ? p->common[i] : 0.0) + (p->use_reader ? p->reader[r][i] : 0.0);
    return urn_gen_sinc_interp(p->g, r, m + shift);
}

static void perturb_init(perturb_t *p, urn_gen_t *g, int64_t first, int nbits)
{
    memset(p, 0, sizeof(*p));
    p->g = g;
    p->first = first - MARGIN;
    p->len = nbits + 2 * MARGIN;
    p->common = (double *)calloc((size_t)p->len, sizeof(double));
    for (int r = 0; r < READERS; r++) {
        p->reader[r] = (double *)calloc((size_t)p->len, sizeof(double));
    }
}

static void perturb_free(perturb_t *p)
{
    free(p->common);
    for (int r = 0; r < READERS; r++) {
        free(p->reader[r]);
    }
}

/* ============================================================================
 * NCO instants and reader offsets against the truth
 * ============================================================================
 *
 * Instant k of beat b lies at raw sample 8 b + phase + k period - SKEW_BASE of
 * reader 0, with the count and phase of the cycle NCO_CYCLES after the one
 * that took beat b, as in the testbench's no-loss count.
 */

typedef struct {
    double jitter_rms;     /* bits, mean phase removed */
    double offset_rms[READERS];
    int    matched;        /* every scored bit had exactly one instant */
} loop_error_t;

static loop_error_t loop_errors(const urn_run_t *run, const readers_t *rd, perturb_t *p)
{
    urn_gen_t *g = run->gen;
    int sector = run->gs[0];
    loop_error_t le;
    memset(&le, 0, sizeof(le));
    int rise = urn_gen_sector_beat(g, sector, URN_GEN_SEC_RISE);
    int fall = urn_gen_sector_beat(g, sector, URN_GEN_SEC_FALL);
    double ratio = g->ratio;
    int count = 0;
    double *pos = (double *)malloc(sizeof(double) * 8 * (size_t)(fall - rise + 1));

    for (int b = rise; b < fall && b + NCO_CYCLES < MAX_BEATS; b++) {
        int c = b + NCO_CYCLES;
        int64_t n = run->instants[c] - run->instants[c - 1];
        double phase = (double)run->phase[c] / 4194304.0;
        double period = (double)run->period[c] / 4194304.0;
        for (int k = 0; k < n && k < 8; k++) {
            pos[count++] = 8.0 * b + phase + k * period - SKEW_BASE;
        }
    }

    /* mean phase against the bit grid over the scored bits */
    double sum_c = 0.0, sum_s = 0.0;
    for (int i = 0; i < count; i++) {
        double x = (pos[i] - g->phase) * ratio;
        int64_t k = (int64_t)llround(x);
        if (k >= p->first + MARGIN && k < p->first + p->len - MARGIN) {
            sum_c += cos(2.0 * PI * x);
            sum_s += sin(2.0 * PI * x);
        }
    }
    double mean = atan2(sum_s, sum_c) / (2.0 * PI);

    int *hits = (int *)calloc((size_t)p->len, sizeof(int));
    double sq = 0.0;
    int nsq = 0;
    for (int i = 0; i < count; i++) {
        double x = (pos[i] - g->phase) * ratio - mean;
        int64_t k = (int64_t)llround(x);
        int64_t j = k - p->first;
        if (j >= 0 && j < p->len) {
            hits[j]++;
            p->common[j] = (x - (double)k) / ratio;
            if (j >= MARGIN && j < p->len - MARGIN) {
                sq += (x - k) * (x - k);
                nsq++;
            }
        }
    }
    le.jitter_rms = nsq ? sqrt(sq / nsq) : 1.0;
    le.matched = 1;
    for (int j = MARGIN; j < p->len - MARGIN; j++) {
        le.matched &= hits[j] == 1;
    }

    /* offset error of each reader, taken from the beat that holds the bit */
    for (int r = 0; r < READERS; r++) {
        double s2 = 0.0;
        int n = 0;
        for (int j = 0; j < p->len; j++) {
            int64_t b = (int64_t)floor(urn_gen_instant(g, p->first + j) / 8.0) + NCO_CYCLES;
            if (b < 0 || b >= MAX_BEATS) {
                le.matched = 0;
                continue;
            }
            double e = (double)rd->offset[r][b] / 4096.0 - g->delay[r];
            p->reader[r][j] = -e;
            if (j >= MARGIN && j < p->len - MARGIN) {
                s2 += e * e;
                n++;
            }
        }
        le.offset_rms[r] = n ? sqrt(s2 / n) * ratio : 0.0;
    }
    free(hits);
    free(pos);
    return le;
}

/* ============================================================================
 * One setting: every share as a fraction of the MMSE
 * ============================================================================
 */

typedef struct {
    int    ok;
    double mmse;
    double output;
    double frozen;
    double held;
    double share[SHARES];
    double gain_mean;
    double gain_rms;
    loop_error_t loops;
} result_t;

static result_t measure(const setting_t *s)
{
    result_t res;
    urn_run_t *adaptive = (urn_run_t *)malloc(sizeof(urn_run_t));
    urn_run_t *frozen = (urn_run_t *)malloc(sizeof(urn_run_t));
    urn_run_t *held = (urn_run_t *)malloc(sizeof(urn_run_t));
    readers_t *rd = (readers_t *)malloc(sizeof(readers_t));
    memset(&res, 0, sizeof(res));

    /* accuracy test's run, scored against its preset's target, then the MMSE
     * on its scored bits */
    int ok = run_model(s, NULL, 0, adaptive, rd);
    void *g = adaptive->gen;
    int sector = adaptive->gs[0];
    urn_gen_solution_t preset = ((urn_gen_t *)g)->solution;
    res.mmse = urn_gen_solve_sector(g, sector, TAPS, TARGET_LEN);
    urn_gen_solution_t sol = ((urn_gen_t *)g)->solution;
    int64_t data = urn_gen_sector_bit(g, sector, URN_GEN_SEC_DATA);
    int64_t first = data + DATA_BITS / 2;
    int nbits = DATA_BITS / 2;
    res.output = ok ? output_mse(adaptive, &preset) : 1.0;

    /* the same channel with the solver's taps as frozen presets */
    ok &= run_model(s, &sol, FREEZE_COEF_TARGET, frozen, NULL);
    res.frozen = ok ? output_mse(frozen, &sol) : 1.0;
    res.share[LMS] = (res.output - res.frozen) / res.mmse;

    /* and with the front end's DC and gain held at their load values */
    ok &= run_model(s, &sol, FREEZE_COEF_TARGET | FREEZE_DC_GAIN, held, NULL);
    res.held = ok ? output_mse(held, &sol) : 1.0;
    res.share[LOOPS] = (res.frozen - res.held) / res.mmse;

    /* word lengths of the combiner and the output */
    span_t sp;
    span_fill(&sp, g, first, nbits);
    combiner_mse_t cm = combiner_mse(&sp, &sol);
    ok &= fabs(cm.exact / res.mmse - 1.0) < 1e-3;
    res.share[COEF] = (cm.quantized - cm.exact) / res.mmse;
    res.share[OUTPUT] = (cm.rounded - cm.combined) / res.mmse;

    /* front-end rounding at the gain of each beat, then the interpolator's */
    urn_gen_t *gg = (urn_gen_t *)g;
    int64_t len = gg->adc_len;
    double *record = (double *)malloc(sizeof(double) * (size_t)len);
    double *rounded[READERS];
    double gain_sum = 0.0, gain_sq = 0.0, self = 0.0;
    int gain_count = 0;
    for (int r = 0; r < READERS; r++) {
        int span = nbits + 2 * MARGIN;
        for (int64_t m = 0; m < len; m++) {
            record[m] = (double)gg->adc[r][m];
        }
        for (int i = 0; i < span; i += 64) {
            double m = urn_gen_reader_instant(g, r, first - MARGIN + i);
            self = fmax(self, fabs(sinc_record(record, len, m) - sp.x[r][i]));
        }
        for (int64_t m = 0; m < len; m++) {
            int64_t b = m / LANES + 2;
            int64_t gain = b < MAX_BEATS && rd->gain[r][b] > 0 ? rd->gain[r][b] : 1024;
            int64_t product = 4 * (int64_t)gg->adc[r][m] * gain;
            record[m] = (double)shift_right(product + 512, 10) * 256.0 / (double)gain;
        }
        rounded[r] = (double *)malloc(sizeof(double) * (size_t)span);
        for (int i = 0; i < span; i++) {
            double m = urn_gen_reader_instant(g, r, first - MARGIN + i);
            int64_t b = (int64_t)m / LANES + 2;
            int64_t gain = b < MAX_BEATS && rd->gain[r][b] > 0 ? rd->gain[r][b] : 1024;
            double step = 64.0 / (double)gain;
            rounded[r][i] = step * floor(sinc_record(record, len, m) / step + 0.5);
            if (i >= MARGIN && i < MARGIN + nbits) {
                gain_sum += (double)gain;
                gain_sq += (double)gain * gain;
                gain_count++;
            }
        }
    }
    ok &= self < 1.0e-3;
    free(record);
    res.share[SAMPLE] = through_combiner(&sp, &sol, rounded) / res.mmse;
    res.gain_mean = gain_sum / gain_count / 256.0;
    res.gain_rms = sqrt(fmax(0.0, gain_sq / gain_count - (gain_sum / gain_count) *
                                  (gain_sum / gain_count))) / 256.0;
    for (int r = 0; r < READERS; r++) {
        free(rounded[r]);
    }
    span_free(&sp);

    /* NCO instants and reader offsets of the adaptive run, one at a time */
    perturb_t p;
    perturb_init(&p, gg, first, nbits);
    res.loops = loop_errors(adaptive, rd, &p);
    ok &= res.loops.matched;
    p.use_common = 1;
    double jittered = urn_gen_solve_custom(g, first, nbits, TAPS, TARGET_LEN, perturbed_sample, &p);
    res.share[JITTER] = (jittered - res.mmse) / res.mmse;
    p.use_common = 0;
    p.use_reader = 1;
    double misaligned = urn_gen_solve_custom(g, first, nbits, TAPS, TARGET_LEN, perturbed_sample,
                                             &p);
    res.share[DELAY] = (misaligned - res.mmse) / res.mmse;
    perturb_free(&p);

    res.ok = ok;
    urn_run_free(adaptive);
    urn_run_free(frozen);
    urn_run_free(held);
    free(adaptive);
    free(frozen);
    free(held);
    free(rd);
    return res;
}

/* ============================================================================
 * Main
 * ============================================================================
 */

static double db_of(double fraction)
{
    return 10.0 * log10(1.0 + fraction);
}

int main(void)
{
    static const double nominal[3] = {0.40, 0.70, 0.97};
    static const double offset[3] = {0.0, 0.0, 0.01};
    static const char *const label[3] = {"40%", "70%", "97% + 1%"};
    static const double skews[5][3] = {
        {0.0, 0.0, 0.0}, {0.0, 6.3, 12.7}, {0.0, 18.4, 35.1}, {0.0, 31.6, 9.2}, {0.0, 47.5, 24.8}
    };
    double worst[SHARES];
    char what[256];
    for (int k = 0; k < SHARES; k++) {
        worst[k] = -1.0;
    }

    for (int i = 0; i < 3; i++) {
        double mean[SHARES] = {0.0};
        double mmse_db = 0.0, gap_db = 0.0, frozen_db = 0.0, held_db = 0.0, jitter = 0.0;
        double offset_rms = 0.0;
        int ok = 1;
        for (int j = 0; j < 5; j++) {
            setting_t s;
            s.nominal = nominal[i];
            s.offset = offset[i];
            memcpy(s.delay, skews[j], sizeof(s.delay));
            s.seed = 132 + 5 * i + j;
            result_t res = measure(&s);
            ok &= res.ok;
            printf("     %s skew %d: MMSE %.2f dB, output %+.2f dB, frozen %+.2f dB, held %+.2f "
                   "dB, gain %.3f (%.3f RMS), jitter %.3f bit RMS, offsets %.3f %.3f bit RMS, "
                   "shares", label[i], j, 10.0 * log10(res.mmse),
                   10.0 * log10(res.output / res.mmse), 10.0 * log10(res.frozen / res.mmse),
                   10.0 * log10(res.held / res.mmse), res.gain_mean, res.gain_rms,
                   res.loops.jitter_rms, res.loops.offset_rms[1], res.loops.offset_rms[2]);
            for (int k = 0; k < SHARES; k++) {
                printf(" %.2f%%", 100.0 * res.share[k]);
                mean[k] += res.share[k] / 5.0;
            }
            printf("\n");
            mmse_db += 10.0 * log10(res.mmse) / 5.0;
            gap_db += 10.0 * log10(res.output / res.mmse) / 5.0;
            frozen_db += 10.0 * log10(res.frozen / res.mmse) / 5.0;
            held_db += 10.0 * log10(res.held / res.mmse) / 5.0;
            jitter += res.loops.jitter_rms / 5.0;
            offset_rms += 0.5 * (res.loops.offset_rms[1] + res.loops.offset_rms[2]) / 5.0;
        }
        snprintf(what, sizeof(what), "%s: every run held lock, matched one NCO instant to every "
                 "scored bit and reproduced the solver's MSE and samples", label[i]);
        check(ok, what);
        printf("     %s: MMSE %.2f dB, gap %.2f dB adapted, %.2f dB frozen and %.2f dB with DC "
               "and gain held, jitter %.3f bit RMS, reader offset error %.3f bit RMS\n", label[i],
               mmse_db, gap_db, frozen_db, held_db, jitter, offset_rms);

        /* what the rows on the frozen run leave unexplained */
        double rows = 0.0;
        for (int k = COEF; k < SHARES; k++) {
            rows += mean[k];
        }
        printf("     %s: the rows from coefficient quantization to the DC and gain loops add to "
               "%.2f%% (%.3f dB) of the frozen run's %.2f dB\n", label[i], 100.0 * rows,
               db_of(rows), frozen_db);
        for (int k = 0; k < SHARES; k++) {
            snprintf(what, sizeof(what), "%-8s %-36s %5.2f%% (%.3f dB), budget %.1f%%", label[i],
                     share_name[k], 100.0 * mean[k], db_of(mean[k]), 100.0 * share_row[k]);
            check(mean[k] <= share_row[k], what);
            worst[k] = fmax(worst[k], mean[k]);
        }
    }
    printf("     largest share of each cause over the three rates:");
    for (int k = 0; k < SHARES; k++) {
        printf(" %.2f%%", 100.0 * worst[k]);
    }
    printf("\n");
    printf("%s urn_budget: %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
