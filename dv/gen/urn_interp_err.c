/* ============================================================================
 * urn_interp_err.c
 * Interpolation error of the model's Farrow filter
 * ============================================================================
 */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_gen_int.h"

/* The Farrow filter of the model is file-local, so its source is compiled in
 * here rather than copied. */
#include "../model/urn_m_interp.c"

#define READERS      3
#define BITS         20000
#define FE_GAIN      4
#define OUT_PER_ADC  (4.0 * FE_GAIN)
#define WIN_BASE     (-WIN_FIRST)
#define LIMIT_DB     20.0
#define MAX_LEN      24

static int    failures;
static double filter_cap = URN_GEN_CTF_CAP;

static void check(int cond, const char *what)
{
    printf("%s %s\n", cond ? "ok  " : "FAIL", what);
    if (!cond) {
        failures++;
    }
}

/* ============================================================================
 * Front-end samples of every reader, and their two interpolations
 * ============================================================================
 */

typedef struct {
    int16_t *fe[READERS];
    int64_t  len;
} source_t;

static double kernel(double u)
{
    static double norm;
    if (norm == 0.0) {
        double t = 1.0;
        norm = 1.0;
        for (int k = 1; k < 60; k++) {
            t *= (URN_GEN_SINC_BETA / (2.0 * k)) * (URN_GEN_SINC_BETA / (2.0 * k));
            norm += t;
        }
    }
    double x = u / (URN_GEN_SINC_TAPS / 2);
    double z = URN_GEN_SINC_BETA * sqrt(fmax(0.0, 1.0 - x * x));
    double t = 1.0, s = 1.0;
    for (int k = 1; k < 60; k++) {
        t *= (z / (2.0 * k)) * (z / (2.0 * k));
        s += t;
    }
    double sinc = u == 0.0 ? 1.0 : sin(3.141592653589793 * u) / (3.141592653589793 * u);
    return sinc * s / norm;
}

static int16_t fe_at(const source_t *src, int r, int64_t m)
{
    return (m >= 0 && m < src->len) ? src->fe[r][m] : 0;
}

/* double-precision interpolation, in ADC LSBs */
static double ideal_at(void *ctx, int r, double m)
{
    const source_t *src = (const source_t *)ctx;
    int64_t j0 = (int64_t)floor(m);
    double acc = 0.0;
    for (int j = -URN_GEN_SINC_TAPS / 2 + 1; j <= URN_GEN_SINC_TAPS / 2; j++) {
        acc += fe_at(src, r, j0 + j) * kernel(m - (double)(j0 + j));
    }
    return acc / FE_GAIN;
}

/* the model's Farrow filter, in ADC LSBs */
static double farrow_at(void *ctx, int r, double m)
{
    const source_t *src = (const source_t *)ctx;
    int16_t w[WIN_LEN];
    int64_t base = (int64_t)floor(m) - 3;
    for (int j = 0; j < WIN_LEN; j++) {
        w[j] = fe_at(src, r, base + j - WIN_BASE);
    }
    int32_t pos = (int32_t)floor((m - (double)base) * 4096.0 + 0.5);
    return farrow(w, pos, 0) / OUT_PER_ADC;
}

/* ADC samples times the front-end gain, or the noiseless readback rounded to
 * the front end's LSB */
static void fill(source_t *src, void *g, int noiseless)
{
    src->len = urn_gen_adc_len(g);
    for (int r = 0; r < READERS; r++) {
        src->fe[r] = (int16_t *)malloc(sizeof(int16_t) * (size_t)src->len);
        for (int64_t m = 0; m < src->len; m++) {
            double v = noiseless ? FE_GAIN * urn_gen_clean(g, r, (double)m)
                                 : FE_GAIN * urn_gen_adc(g, r, m);
            src->fe[r][m] = (int16_t)urn_clamp(lround(v), -128, 127);
        }
    }
}

static void release(source_t *src)
{
    for (int r = 0; r < READERS; r++) {
        free(src->fe[r]);
    }
}

/* ============================================================================
 * Channel of the accuracy test at 97% + 1%
 * ============================================================================
 */

typedef struct {
    double mmse;       /* on the ideal interpolation of the ADC samples */
    double mmse_far;   /* on the Farrow interpolation of the same samples */
    double interp_db;  /* error against the signal, noiseless input */
    double comb_db;    /* noiseless-input error through the combiner, against the MMSE */
    double noisy_db;   /* the same with the ADC samples as input */
} result_t;

static void *make_channel(int seed, const double *delay, int bits)
{
    void *g = urn_gen_create(READERS, seed);
    urn_gen_set_channel(g, 0.97 * 1.01, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.8, 0.02);
    urn_gen_set_filter(g, URN_GEN_CTF_ORDER, URN_GEN_CTF_CUTOFF, filter_cap);
    for (int r = 0; r < READERS; r++) {
        double w_side = 0.06 + 0.08 * r;
        urn_gen_set_reader(g, r, delay[r], 0.0, r == 1 ? 0.04 : w_side, 1.0 - 0.05 * r,
                           r == 1 ? w_side : 0.04);
    }
    int s = urn_gen_add_sector(g, 16, 160, 0xb4c73, 20, bits);
    int fall = urn_gen_sector_beat(g, s, URN_GEN_SEC_FALL);
    while (urn_gen_beat(g) < fall + 20) {
        urn_gen_step(g);
    }
    return g;
}

/* error of the Farrow filter at the bit instants, through the combiner */
static void errors(void *g, source_t *src, int64_t first, double *sig_db, double *comb,
                   urn_gen_sample_fn interp, void *ctx)
{
    const urn_gen_solution_t *sol = &((urn_gen_t *)g)->solution;
    int span = BITS + 2 * URN_GEN_FIR_TAPS;
    double *err = (double *)malloc(sizeof(double) * (size_t)(READERS * span));
    double e2 = 0.0, s2 = 0.0, c2 = 0.0;
    for (int r = 0; r < READERS; r++) {
        for (int i = 0; i < span; i++) {
            double m = urn_gen_reader_instant(g, r, first - URN_GEN_FIR_TAPS + i);
            double ideal = ideal_at(src, r, m);
            double e = interp(ctx, r, m) - ideal;
            err[r * span + i] = e;
            e2 += e * e;
            s2 += ideal * ideal;
        }
    }
    for (int i = URN_GEN_FIR_TAPS; i < URN_GEN_FIR_TAPS + BITS; i++) {
        double y = 0.0;
        for (int r = 0; r < READERS; r++) {
            for (int j = 0; j < sol->taps; j++) {
                y += sol->coef[r][j] * err[r * span + i + sol->centre - j];
            }
        }
        c2 += y * y;
    }
    *sig_db = 10.0 * log10(e2 / s2);
    *comb = c2 / BITS;
    free(err);
}

static result_t measure(const double *delay, int seed)
{
    result_t res;
    source_t adc, clean;
    double sig_db, comb;
    void *g = make_channel(seed, delay, BITS + 400);
    int64_t first = urn_gen_sector_bit(g, 0, URN_GEN_SEC_DATA) + 100;
    fill(&adc, g, 0);
    fill(&clean, g, 1);

    res.mmse_far = urn_gen_solve_custom(g, first, BITS, 16, 3, farrow_at, &adc);
    res.mmse = urn_gen_solve_custom(g, first, BITS, 16, 3, ideal_at, &adc);
    errors(g, &clean, first, &res.interp_db, &comb, farrow_at, &clean);
    res.comb_db = 10.0 * log10(comb / res.mmse);
    errors(g, &adc, first, &sig_db, &comb, farrow_at, &adc);
    res.noisy_db = 10.0 * log10(comb / res.mmse);

    release(&adc);
    release(&clean);
    urn_gen_free(g);
    return res;
}

/* ============================================================================
 * Least-squares Farrow in double precision for a sub-filter length
 * ============================================================================
 *
 * The coefficients c[p][q] of y(mu) = sum_p mu^p sum_q c[p][q] x[n - L/2 + 1 + q]
 * are fitted to the ideal interpolation of the noiseless input at random
 * fractions, and the error on other fractions is given against the signal and,
 * through the combiner, against the MMSE.
 */

#define MAX_DEG 3

static int solve_dense(double *a, double *b, int n)
{
    for (int j = 0; j < n; j++) {
        int piv = j;
        for (int i = j + 1; i < n; i++) {
            if (fabs(a[i * n + j]) > fabs(a[piv * n + j])) {
                piv = i;
            }
        }
        if (fabs(a[piv * n + j]) < 1e-300) {
            return -1;
        }
        for (int k = 0; k < n; k++) {
            double t = a[j * n + k];
            a[j * n + k] = a[piv * n + k];
            a[piv * n + k] = t;
        }
        double t = b[j];
        b[j] = b[piv];
        b[piv] = t;
        for (int i = j + 1; i < n; i++) {
            double f = a[i * n + j] / a[j * n + j];
            for (int k = j; k < n; k++) {
                a[i * n + k] -= f * a[j * n + k];
            }
            b[i] -= f * b[j];
        }
    }
    for (int j = n - 1; j >= 0; j--) {
        for (int k = j + 1; k < n; k++) {
            b[j] -= a[j * n + k] * b[k];
        }
        b[j] /= a[j * n + j];
    }
    return 0;
}

typedef struct {
    const source_t *src;
    int             len;
    int             deg;
    double          c[(MAX_DEG + 1) * MAX_LEN];
} ls_farrow_t;

static int ls_phi(const ls_farrow_t *f, int r, double m, double *phi)
{
    int64_t j0 = (int64_t)floor(m);
    double mu = m - (double)j0, pw = 1.0;
    for (int p = 0; p <= f->deg; p++) {
        for (int q = 0; q < f->len; q++) {
            phi[p * f->len + q] = pw * fe_at(f->src, r, j0 - f->len / 2 + 1 + q) / FE_GAIN;
        }
        pw *= mu;
    }
    return (f->deg + 1) * f->len;
}

static double ls_farrow_at(void *ctx, int r, double m)
{
    const ls_farrow_t *f = (const ls_farrow_t *)ctx;
    double phi[(MAX_DEG + 1) * MAX_LEN];
    int n = ls_phi(f, r, m, phi);
    double y = 0.0;
    for (int u = 0; u < n; u++) {
        y += phi[u] * f->c[u];
    }
    return y;
}

static int ls_design(ls_farrow_t *f, int64_t m_lo, int64_t m_hi)
{
    int n = (f->deg + 1) * f->len;
    double *a = (double *)calloc((size_t)(n * n), sizeof(double));
    double phi[(MAX_DEG + 1) * MAX_LEN];
    uint64_t rng = 991;
    memset(f->c, 0, sizeof(f->c));
    for (int i = 0; i < 30000; i++) {
        double m = (double)m_lo + urn_gen_uniform(&rng) * (double)(m_hi - m_lo);
        int r = i % READERS;
        ls_phi(f, r, m, phi);
        double want = ideal_at((void *)f->src, r, m);
        for (int u = 0; u < n; u++) {
            f->c[u] += phi[u] * want;
            for (int v = 0; v < n; v++) {
                a[u * n + v] += phi[u] * phi[v];
            }
        }
    }
    for (int u = 0; u < n; u++) {
        a[u * n + u] += 1e-6;
    }
    int rc = solve_dense(a, f->c, n);
    free(a);
    return rc;
}

/* ============================================================================
 * Main
 * ============================================================================
 */

/* an optional argument sets the filter's largest cutoff, for trials */
int main(int argc, char **argv)
{
    static const double skews[5][3] = {
        {0.0, 0.0, 0.0}, {0.0, 6.3, 12.7}, {0.0, 18.4, 35.1}, {0.0, 31.6, 9.2}, {0.0, 47.5, 24.8}
    };
    char what[200];
    if (argc > 1) {
        filter_cap = atof(argv[1]);
    }

    /* window and fraction convention on a ramp */
    {
        int16_t w[WIN_LEN];
        for (int j = 0; j < WIN_LEN; j++) {
            w[j] = (int16_t)(4 * (j - WIN_BASE) - 12);
        }
        int ok = 1;
        for (int k = 0; k < 16; k++) {
            int32_t pos = 3 * 4096 + k * 256;
            double want = 4.0 * (4.0 * (3.0 + k / 16.0) - 12.0);
            ok &= fabs(farrow(w, pos, 0) - want) <= 1.0;
        }
        check(ok, "Farrow output on a ramp lies on the ramp, four output LSBs per input LSB");
    }

    double worst_comb = -1e9, worst_interp = -1e9, worst_delta = -1e9, mmse_db = 0.0;
    for (int k = 0; k < 5; k++) {
        result_t res = measure(skews[k], 301 + k);
        double delta = 10.0 * log10(res.mmse_far / res.mmse);
        printf("     skew %d: MMSE %.2f dB, on Farrow samples %.2f dB (%+.3f dB); error on the "
               "noiseless input %.1f dB below the signal and %.1f dB below the MMSE through the "
               "combiner, %.1f dB with noise\n",
               k, 10.0 * log10(res.mmse), 10.0 * log10(res.mmse_far), delta, -res.interp_db,
               -res.comb_db, -res.noisy_db);
        worst_comb = fmax(worst_comb, res.comb_db);
        worst_interp = fmax(worst_interp, res.interp_db);
        worst_delta = fmax(worst_delta, delta);
        mmse_db += 10.0 * log10(res.mmse) / 5.0;
    }
    snprintf(what, sizeof(what),
             "interpolation error at 97%% + 1%%: %.1f dB below the signal and %.1f dB below the "
             "MMSE (%.2f dB) through the combiner, at least %.0f dB needed",
             -worst_interp, -worst_comb, mmse_db, LIMIT_DB);
    check(worst_comb <= -LIMIT_DB, what);
    snprintf(what, sizeof(what),
             "MMSE on the Farrow samples at most %.2f dB above the ideal (%.3f dB)",
             10.0 * log10(1.0 + pow(10.0, -LIMIT_DB / 10.0)), worst_delta);
    check(worst_delta <= 10.0 * log10(1.0 + pow(10.0, -LIMIT_DB / 10.0)), what);

    /* best Farrow of each sub-filter length and degree, in double precision */
    void *g = make_channel(303, skews[2], BITS + 400);
    source_t clean;
    fill(&clean, g, 1);
    int64_t first = urn_gen_sector_bit(g, 0, URN_GEN_SEC_DATA) + 100;
    double mmse = urn_gen_solve_bits(g, first, BITS, 16, 3);
    int64_t lo = (int64_t)urn_gen_instant(g, first) - 2000, hi = lo + 8000;
    int needed = 0;
    for (int deg = 3; deg <= 3; deg++) {
        for (int len = 8; len <= MAX_LEN; len += 2) {
            static ls_farrow_t f;
            double sig_db, comb;
            f.src = &clean;
            f.len = len;
            f.deg = deg;
            if (ls_design(&f, lo, hi) != 0) {
                check(0, "least-squares Farrow design");
                continue;
            }
            errors(g, &clean, first, &sig_db, &comb, ls_farrow_at, &f);
            printf("     least-squares Farrow, degree %d, %2d taps: error %.1f dB below the "
                   "signal, %.1f dB below the MMSE through the combiner\n", deg, len, -sig_db,
                   -10.0 * log10(comb / mmse));
            if (needed == 0 && 10.0 * log10(comb / mmse) <= -LIMIT_DB) {
                needed = len;
            }
        }
    }
    if (needed) {
        printf("     a cubic Farrow needs %d-tap sub-filters for %.0f dB below the MMSE\n", needed,
               LIMIT_DB);
    } else {
        printf("     no cubic Farrow up to %d taps reaches %.0f dB below the MMSE\n", MAX_LEN,
               LIMIT_DB);
    }
    release(&clean);
    urn_gen_free(g);

    printf("%s urn_interp_err: %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
