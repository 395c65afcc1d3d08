/* ============================================================================
 * urn_weak.c
 * Coefficient LMS of section 8 against the solver
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_model.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

#define READERS_MAX 3
#define TAPS        16
#define CENTRE_TAP  8
#define MAIN_TAP    384
#define MARGIN      48
#define LAT_UPDATE  19   /* beats from a beat's entry to the first beat filtered with its update */
#define LAT_MOMENT  7    /* beats from a beat to the newest update in its centroid moment */
#define ACC_MAX     ((1 << 23) - 1)
#define ACC_MIN     (-(1 << 23))
#define STEP_LIMIT  (1 << 25)
#define HIST        32
#define SECTORS     4
#define SECTOR_BITS 4000
#define FREEZE_TGT  (1 << 4)

/* ============================================================================
 * Settings
 * ============================================================================
 */

typedef struct {
    int    readers;
    int    seed;
    int    bits;
    double side;
    int    coef_mu;
    int    coef_mu_trk;
    int    mu_switch;
    int    centre;       /* decision delay of the run, taps */
    int    mmse_presets;
    int    exact;        /* integer arithmetic of section 8.6, else double */
    int    centroid;     /* correction 2 (t - 8) (M - R) */
    int    own;          /* removal of the step's own moment */
    int    limit;        /* step limit */
    int    round;        /* rounded shifts, else floor */
    int    clamp;        /* accumulator, combined and error clamps */
    int    delay;        /* update latency, else immediate */
    int    report;       /* bits per report line */
    int    model;        /* reference model on the test's sectors instead */
    int    update;       /* 0 plain, 1 per-branch power, 2 decorrelated */
} weak_cfg_t;

static weak_cfg_t cfg;

/* gradient weights of the update variants: mean branch power over the
   branch's own, and the inverse correlation of the whole run times its
   largest eigenvalue, so that every mode moves at the fastest one's rate */
static double branch_weight[READERS_MAX];
static double *decorrelate;

/* samples at the true instants, ADC LSB, and the bits */
static double *xs[READERS_MAX];
static int    *xq[READERS_MAX];
static int8_t *bit;
static int     total;
static double  mean_abs;

static double target_out(int k)
{
    return (double)(bit[k - cfg.centre] + bit[k - cfg.centre - 1]);
}

/* ============================================================================
 * Channel: the weakrdr test's readers
 * ============================================================================
 */

static const double delays[READERS_MAX] = {0.0, 13.4, 29.8};

static void *make_channel(void)
{
    void *g = urn_gen_create(cfg.readers, cfg.seed);
    urn_gen_set_channel(g, 0.70, 1.0, URN_GEN_ERF);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.8, 0.02);
    urn_gen_set_filter(g, URN_GEN_CTF_ORDER, URN_GEN_CTF_CUTOFF, URN_GEN_CTF_CAP);
    for (int r = 0; r < cfg.readers; r++) {
        double w_side = 0.06 + 0.08 * r;
        urn_gen_set_reader(g, r, delays[r], 0.0, r == 1 ? 0.04 : w_side, 1.0 - 0.05 * r,
                           r == 1 ? w_side : 0.04);
    }
    urn_gen_set_reader(g, 0, delays[0], 0.0, cfg.side / (1.0 + cfg.side),
                       1.0 / (1.0 + cfg.side), 0.0);
    return g;
}

static void make_samples(void)
{
    void *g = make_channel();
    int s = urn_gen_add_sector(g, 16, 160, 0x000b4c73, 20, cfg.bits + 2 * MARGIN);
    int64_t first = urn_gen_sector_bit(g, s, URN_GEN_SEC_DATA);
    total = cfg.bits + 2 * MARGIN;
    double need = 0.0;
    for (int r = 0; r < cfg.readers; r++) {
        double m = urn_gen_reader_instant(g, r, first + total);
        need = m > need ? m : need;
    }
    while ((double)(urn_gen_beat(g) * URN_GEN_LANES) < need + 80.0) {
        urn_gen_step(g);
    }

    bit = malloc((size_t)total);
    mean_abs = 0.0;
    for (int r = 0; r < cfg.readers; r++) {
        xs[r] = malloc(sizeof(double) * (size_t)total);
        xq[r] = malloc(sizeof(int) * (size_t)total);
    }
    for (int k = 0; k < total; k++) {
        bit[k] = urn_gen_bit(g, first + k) ? 1 : -1;
        for (int r = 0; r < cfg.readers; r++) {
            double v = urn_gen_ideal(g, r, urn_gen_reader_instant(g, r, first + k));
            long q = lround(16.0 * v);
            xs[r][k] = v;
            xq[r][k] = (int)(q > 511 ? 511 : (q < -512 ? -512 : q));
            mean_abs += fabs(v);
        }
    }
    mean_abs /= (double)total * cfg.readers;
    urn_gen_free(g);
}

/* ============================================================================
 * Solver: fixed 1 + D target, given delay, optional moment constraint
 * ============================================================================
 */

/* Gauss-Jordan with partial pivoting, n by n */
static int solve_linear(double *a, double *b, int n)
{
    for (int c = 0; c < n; c++) {
        int p = c;
        for (int i = c + 1; i < n; i++)
            if (fabs(a[i * n + c]) > fabs(a[p * n + c]))
                p = i;
        if (fabs(a[p * n + c]) < 1e-300)
            return -1;
        if (p != c) {
            for (int j = 0; j < n; j++) {
                double t = a[c * n + j];
                a[c * n + j] = a[p * n + j];
                a[p * n + j] = t;
            }
            double t = b[c];
            b[c] = b[p];
            b[p] = t;
        }
        for (int i = 0; i < n; i++) {
            if (i == c)
                continue;
            double f = a[i * n + c] / a[c * n + c];
            if (f == 0.0)
                continue;
            for (int j = c; j < n; j++)
                a[i * n + j] -= f * a[c * n + j];
            b[i] -= f * b[c];
        }
    }
    for (int i = 0; i < n; i++)
        b[i] /= a[i * n + i];
    return 0;
}

/* Coefficients in block units (c / 512 on samples of 16 x ADC, main tap 384),
 * fitted over bits [from, to); ref holds the moments to hold when constrained.
 * Returns the MSE in dB of the main tap. */
static double solve(int from, int to, int constrained, const double *ref,
                    double coef[READERS_MAX][TAPS])
{
    int nr = cfg.readers;
    int nc = nr * TAPS;
    int n = nc + (constrained ? nr : 0);
    double *a = calloc((size_t)(n * n), sizeof(double));
    double *b = calloc((size_t)n, sizeof(double));
    double phi[READERS_MAX * TAPS];
    double yy = 0.0;
    double scale = MAIN_TAP * 512.0 / 16.0;

    for (int k = from; k < to; k++) {
        double y = target_out(k);
        for (int r = 0; r < nr; r++)
            for (int t = 0; t < TAPS; t++)
                phi[r * TAPS + t] = xs[r][k - t];
        for (int u = 0; u < nc; u++) {
            b[u] += phi[u] * y;
            for (int v = 0; v < nc; v++)
                a[u * n + v] += phi[u] * phi[v];
        }
        yy += y * y;
    }
    double *a0 = malloc(sizeof(double) * (size_t)(n * n));
    double *b0 = malloc(sizeof(double) * (size_t)n);
    memcpy(a0, a, sizeof(double) * (size_t)(n * n));
    memcpy(b0, b, sizeof(double) * (size_t)n);
    if (constrained) {
        for (int r = 0; r < nr; r++) {
            for (int t = 0; t < TAPS; t++) {
                a[(nc + r) * n + r * TAPS + t] = t - CENTRE_TAP;
                a[(r * TAPS + t) * n + nc + r] = t - CENTRE_TAP;
            }
            b[nc + r] = ref[r] / scale;
        }
    }
    solve_linear(a, b, n);

    /* e'e = yy - 2 b'w + w'Aw */
    double mse = yy;
    for (int u = 0; u < nc; u++) {
        mse -= 2.0 * b0[u] * b[u];
        for (int v = 0; v < nc; v++)
            mse += b[u] * a0[u * n + v] * b[v];
    }
    mse /= (double)(to - from);
    for (int r = 0; r < nr; r++)
        for (int t = 0; t < TAPS; t++)
            coef[r][t] = scale * b[r * TAPS + t];
    free(a);
    free(b);
    free(a0);
    free(b0);
    return 10.0 * log10(mse);
}

/* MSE in dB of the main tap of fixed coefficients over bits [from, to) */
static double evaluate(double coef[READERS_MAX][TAPS], int from, int to)
{
    double sum = 0.0;
    for (int k = from; k < to; k++) {
        double c = 0.0;
        for (int r = 0; r < cfg.readers; r++)
            for (int t = 0; t < TAPS; t++)
                c += coef[r][t] * (double)xq[r][k - t];
        c = c / 512.0 / MAIN_TAP;
        double e = c - target_out(k);
        sum += e * e;
    }
    return 10.0 * log10(sum / (to - from));
}

static double moment_of(const double *c)
{
    double m = 0.0;
    for (int t = 0; t < TAPS; t++)
        m += (t - CENTRE_TAP) * c[t];
    return m;
}

static double energy_of(const double *c)
{
    double e = 0.0;
    for (int t = 0; t < TAPS; t++)
        e += c[t] * c[t];
    return e;
}

/* ============================================================================
 * Modes of the plain LMS: eigenvalues of the sample correlation
 * ============================================================================
 */

/* cyclic Jacobi on a symmetric n by n matrix; vectors in columns of v */
static void jacobi(double *a, double *v, int n)
{
    for (int i = 0; i < n * n; i++)
        v[i] = (i / n == i % n) ? 1.0 : 0.0;
    for (int sweep = 0; sweep < 60; sweep++) {
        double off = 0.0;
        for (int p = 0; p < n; p++)
            for (int q = p + 1; q < n; q++)
                off += a[p * n + q] * a[p * n + q];
        if (off < 1e-20)
            break;
        for (int p = 0; p < n; p++) {
            for (int q = p + 1; q < n; q++) {
                double apq = a[p * n + q];
                if (fabs(apq) < 1e-300)
                    continue;
                double theta = (a[q * n + q] - a[p * n + p]) / (2.0 * apq);
                double t = (theta >= 0 ? 1.0 : -1.0) / (fabs(theta) + sqrt(theta * theta + 1.0));
                double c = 1.0 / sqrt(t * t + 1.0), s = t * c;
                for (int k = 0; k < n; k++) {
                    double akp = a[k * n + p], akq = a[k * n + q];
                    a[k * n + p] = c * akp - s * akq;
                    a[k * n + q] = s * akp + c * akq;
                }
                for (int k = 0; k < n; k++) {
                    double apk = a[p * n + k], aqk = a[q * n + k];
                    a[p * n + k] = c * apk - s * aqk;
                    a[q * n + k] = s * apk + c * aqk;
                }
                for (int k = 0; k < n; k++) {
                    double vkp = v[k * n + p], vkq = v[k * n + q];
                    v[k * n + p] = c * vkp - s * vkq;
                    v[k * n + q] = s * vkp + c * vkq;
                }
            }
        }
    }
}

/* Excess MSE of the presets over the solver split by eigenmode, each mode's
 * time constant in bits at both shifts, and what is left of it after the
 * schedule of the run. */
static void modes(double preset[READERS_MAX][TAPS], double target[READERS_MAX][TAPS], int from,
                  int to)
{
    int n = cfg.readers * TAPS;
    double *a = calloc((size_t)(n * n), sizeof(double));
    double *v = malloc(sizeof(double) * (size_t)(n * n));
    double phi[READERS_MAX * TAPS], d[READERS_MAX * TAPS], w[READERS_MAX * TAPS];
    int order[READERS_MAX * TAPS];
    double norm = 512.0 * MAIN_TAP;

    for (int k = from; k < to; k++) {
        for (int r = 0; r < cfg.readers; r++)
            for (int t = 0; t < TAPS; t++)
                phi[r * TAPS + t] = xq[r][k - t];
        for (int u = 0; u < n; u++)
            for (int q = 0; q < n; q++)
                a[u * n + q] += phi[u] * phi[q];
    }
    for (int i = 0; i < n * n; i++)
        a[i] /= (double)(to - from);
    double *power_of = malloc(sizeof(double) * (size_t)n);
    for (int u = 0; u < n; u++)
        power_of[u] = a[u * n + u];
    for (int r = 0; r < cfg.readers; r++)
        for (int t = 0; t < TAPS; t++)
            d[r * TAPS + t] = preset[r][t] - target[r][t];
    jacobi(a, v, n);
    for (int i = 0; i < n; i++) {
        order[i] = i;
        w[i] = 0.0;
        for (int u = 0; u < n; u++)
            w[i] += v[u * n + i] * d[u];
    }
    for (int i = 1; i < n; i++)
        for (int j = i; j > 0 && a[order[j - 1] * n + order[j - 1]] < a[order[j] * n + order[j]]; j--) {
            int t = order[j];
            order[j] = order[j - 1];
            order[j - 1] = t;
        }

    /* weights of the update variants */
    double largest = a[order[0] * n + order[0]], trace = 0.0;
    double power[READERS_MAX] = {0.0};
    for (int r = 0; r < cfg.readers; r++) {
        for (int t = 0; t < TAPS; t++)
            power[r] += power_of[r * TAPS + t];
        trace += power[r];
    }
    printf("branch power, sum over taps:");
    for (int r = 0; r < cfg.readers; r++) {
        branch_weight[r] = trace / cfg.readers / power[r];
        printf("  r%d %.0f", r, power[r]);
    }
    printf("\n");
    free(decorrelate);
    decorrelate = calloc((size_t)(n * n), sizeof(double));
    for (int u = 0; u < n; u++)
        for (int q = 0; q < n; q++)
            for (int i = 0; i < n; i++)
                decorrelate[u * n + q] += v[u * n + i] * v[q * n + i] * largest / a[i * n + i];

    /* kind of mode: all branches in phase, reader 0 against the rest, or the
       rest among themselves */
    double tau_acq = ldexp(1.0, cfg.coef_mu + 21), tau_trk = ldexp(1.0, cfg.coef_mu_trk + 21);
    int acq = cfg.mu_switch < cfg.bits ? cfg.mu_switch : cfg.bits;
    double total_start = 0.0, total_end = 0.0;
    double group_start[3] = {0.0}, group_end[3] = {0.0}, group_low[3], group_high[3] = {0.0};
    static const char *const group_name[3] = {"common", "reader 0", "others"};
    for (int g = 0; g < 3; g++)
        group_low[g] = 1.0e30;
    printf("%4s %12s %14s %14s %12s %12s %9s %-8s\n", "Mode", "Eigenvalue", "Tau acq, bits",
           "Tau trk, bits", "Excess start", "Excess end", "Share r0", "Kind");
    for (int j = 0; j < n; j++) {
        int i = order[j];
        double lam = a[i * n + i];
        double start = lam * w[i] * w[i] / (norm * norm);
        double left = pow(fabs(1.0 - lam / tau_acq), 2.0 * acq) *
                      pow(fabs(1.0 - lam / tau_trk), 2.0 * (cfg.bits - acq));
        double share = 0.0, cross = 0.0;
        for (int t = 0; t < TAPS; t++) {
            share += v[t * n + i] * v[t * n + i];
            for (int r = 1; r < cfg.readers; r++)
                cross += v[t * n + i] * v[(r * TAPS + t) * n + i];
        }
        int g = share < 0.15 ? 2 : (cross >= 0.0 ? 0 : 1);
        total_start += start;
        total_end += start * left;
        group_start[g] += start;
        group_end[g] += start * left;
        group_low[g] = fmin(group_low[g], lam);
        group_high[g] = fmax(group_high[g], lam);
        if (start > 1e-4)
            printf("%4d %12.1f %14.0f %14.0f %12.5f %12.5f %9.2f %-8s\n", j, lam, tau_acq / lam,
                   tau_trk / lam, start, start * left, share, group_name[g]);
    }
    printf("modes: largest eigenvalue %.0f, smallest %.2f, trace %.0f, excess MSE %.4f at the "
           "presets, %.4f predicted after the run (main tap 1)\n",
           largest, a[order[n - 1] * n + order[n - 1]], trace, total_start, total_end);
    printf("%-9s %22s %20s %20s %12s %12s\n", "Kind", "Eigenvalues", "Tau acq, bits",
           "Tau trk, bits", "Excess start", "Excess end");
    for (int g = 0; g < 3; g++) {
        if (group_high[g] == 0.0)
            continue;
        printf("%-9s %10.0f to %8.0f %9.0f to %8.0f %9.0f to %8.0f %12.4f %12.4f\n",
               group_name[g], group_low[g], group_high[g], tau_acq / group_high[g],
               tau_acq / group_low[g], tau_trk / group_high[g], tau_trk / group_low[g],
               group_start[g], group_end[g]);
    }
    free(a);
    free(v);
    free(power_of);
}

/* ============================================================================
 * LMS of section 8.6 and 8.8 over the data, beats of the 70% rate
 * ============================================================================
 */

static int64_t asr(int64_t v, int m)
{
    return v >> m;
}

static int64_t rnd(int64_t v, int m)
{
    if (m == 0)
        return v;
    return cfg.round ? (v + ((int64_t)1 << (m - 1))) >> m : v >> m;
}

static int64_t clampi(int64_t v, int64_t lo, int64_t hi)
{
    return v < lo ? lo : (v > hi ? hi : v);
}

typedef struct {
    double acc[READERS_MAX][TAPS];   /* accumulator, 2^-12 coefficient LSB */
} weak_state_t;

/* coefficient as the filter sees it */
static double coef_of(double acc)
{
    return cfg.exact ? (double)asr((int64_t)acc, 12) : acc / 4096.0;
}

static void run_lms(double preset[READERS_MAX][TAPS], double result[READERS_MAX][TAPS])
{
    int nr = cfg.readers;
    static weak_state_t hist[HIST];
    weak_state_t cur;
    double mref[READERS_MAX];
    double err_sum = 0.0;
    int err_n = 0, bits_done = 0, beat = 0, k = MARGIN;
    int qs = 8;   /* 16 active taps */

    for (int r = 0; r < nr; r++)
        for (int t = 0; t < TAPS; t++)
            cur.acc[r][t] = preset[r][t] * 4096.0;
    for (int i = 0; i < HIST; i++)
        hist[i] = cur;
    for (int r = 0; r < nr; r++) {
        double c[TAPS];
        for (int t = 0; t < TAPS; t++)
            c[t] = coef_of(cur.acc[r][t]);
        mref[r] = moment_of(c);
    }

    printf("%8s %6s %10s %10s %10s\n", "Bits", "mu_c", "Error dB", "Energy r0", "Moment r0");
    while (k + 8 < MARGIN + cfg.bits) {
        int n = (int)(floor((beat + 1) * 8 * 0.70) - floor(beat * 8 * 0.70));
        const weak_state_t *live = cfg.delay ? &hist[(beat - LAT_UPDATE + HIST * 4) % HIST]
                                             : &cur;
        const weak_state_t *mstate = cfg.delay ? &hist[(beat - LAT_MOMENT + HIST * 4) % HIST]
                                               : &cur;
        int mu = bits_done >= cfg.mu_switch ? cfg.coef_mu_trk : cfg.coef_mu;
        double g[READERS_MAX][TAPS];
        memset(g, 0, sizeof(g));

        for (int l = 0; l < n; l++, k++) {
            double c = 0.0;
            for (int r = 0; r < nr; r++)
                for (int t = 0; t < TAPS; t++)
                    c += coef_of(live->acc[r][t]) * (double)xq[r][k - t];
            double e;
            double ref = MAIN_TAP * target_out(k);
            if (cfg.exact) {
                int64_t cs = (int64_t)c;
                int64_t comb = asr(cs + 256, 9);
                if (cfg.clamp)
                    comb = clampi(comb, -2048, 2047);
                int64_t ei = comb - (int64_t)ref;
                if (cfg.clamp)
                    ei = clampi(ei, -4096, 4095);
                e = (double)ei;
            } else {
                e = c / 512.0 - ref;
            }
            for (int r = 0; r < nr; r++)
                for (int t = 0; t < TAPS; t++)
                    g[r][t] += e * (double)xq[r][k - t];
            err_sum += e * e;
            err_n++;
        }
        bits_done += n;

        /* gradient of the variant */
        if (cfg.update == 1) {
            for (int r = 0; r < nr; r++)
                for (int t = 0; t < TAPS; t++)
                    g[r][t] *= branch_weight[r];
        } else if (cfg.update == 2) {
            double plain[READERS_MAX * TAPS];
            int size = nr * TAPS;
            for (int u = 0; u < size; u++)
                plain[u] = g[u / TAPS][u % TAPS];
            for (int u = 0; u < size; u++) {
                double sum = 0.0;
                for (int q = 0; q < size; q++)
                    sum += decorrelate[u * size + q] * plain[q];
                g[u / TAPS][u % TAPS] = sum;
            }
        }

        /* update of the beat */
        for (int r = 0; r < nr; r++) {
            double mom = 0.0, share = 0.0;
            for (int t = 0; t < TAPS; t++)
                mom += (t - CENTRE_TAP) * coef_of(mstate->acc[r][t]);
            double mdiff = mom - mref[r];
            if (cfg.exact) {
                int64_t mo = (int64_t)1 << (qs - 1);
                for (int t = 0; t < TAPS; t++)
                    mo += (int64_t)(t - CENTRE_TAP) * asr((int64_t)g[r][t], mu);
                share = (double)asr(mo, qs);
            } else {
                double mo = 0.0;
                for (int t = 0; t < TAPS; t++)
                    mo += (t - CENTRE_TAP) * g[r][t] / ldexp(1.0, mu);
                share = mo / 256.0;
            }
            for (int t = 0; t < TAPS; t++) {
                double st = cfg.exact ? (double)rnd((int64_t)g[r][t], mu) : g[r][t] / ldexp(1.0, mu);
                if (cfg.centroid)
                    st += 2.0 * (t - CENTRE_TAP) * mdiff;
                if (cfg.own)
                    st -= (t - CENTRE_TAP) * share;
                if (cfg.limit)
                    st = fmin(fmax(st, -(double)STEP_LIMIT), (double)STEP_LIMIT - 1);
                double v = cur.acc[r][t] - st;
                if (cfg.clamp)
                    v = fmin(fmax(v, (double)ACC_MIN), (double)ACC_MAX);
                cur.acc[r][t] = v;
            }
        }
        hist[beat % HIST] = cur;
        beat++;

        if (bits_done / cfg.report != (bits_done - n) / cfg.report) {
            double c0[TAPS];
            for (int t = 0; t < TAPS; t++)
                c0[t] = coef_of(cur.acc[0][t]);
            printf("%8d %6d %10.2f %10.4f %10.1f\n", bits_done, mu,
                   10.0 * log10(err_sum / err_n / (MAIN_TAP * MAIN_TAP)),
                   energy_of(c0) / energy_of(preset[0]), moment_of(c0));
            err_sum = 0.0;
            err_n = 0;
        }
    }
    for (int r = 0; r < nr; r++)
        for (int t = 0; t < TAPS; t++)
            result[r][t] = coef_of(cur.acc[r][t]);
}

/* ============================================================================
 * Reference model on the test's zone: four sectors of one zone, one-tap
 * presets, target 1 + D frozen
 * ============================================================================
 */

static int    one_tap;
static double model_energy[SECTORS];

static void one_tap_zone(void *ctx, int zone)
{
    (void)ctx;
    urn_prog_zone_field(zone, URN_PROG_ZF_TARGET, 1, MAIN_TAP);
    for (int j = 2; j < URN_GEN_TARGET_TAPS; j++)
        urn_prog_zone_field(zone, URN_PROG_ZF_TARGET, j, 0);
    for (int r = 0; r < READERS_MAX; r++)
        for (int t = 0; t < TAPS; t++)
            urn_prog_preset(1, r, t, t == CENTRE_TAP && r < cfg.readers ? one_tap : 0);
    urn_prog_zone_field(zone, URN_PROG_ZF_PRESET_SEL, 0, 1);
    urn_prog_zone_field(zone, URN_PROG_ZF_TA_SUM_THR, 0, 1023);
    urn_prog_zone_field(zone, URN_PROG_ZF_COEF_MU, 0, cfg.coef_mu);
    urn_prog_zone_field(zone, URN_PROG_ZF_COEF_MU_TRK, 0, cfg.coef_mu_trk);
    urn_prog_zone_field(zone, URN_PROG_ZF_MU_SWITCH, 0, cfg.mu_switch);
}

static int add_model_sector(void *ctx, urn_run_t *run, int index, int count)
{
    (void)ctx;
    (void)count;
    if (index != 0)
        urn_gen_add_gap(run->gen, 60);
    return urn_gen_add_sector(run->gen, 16, 160, URN_RUN_SYNC_PATTERN, URN_RUN_SYNC_LEN,
                              SECTOR_BITS);
}

/* reader 0's branch energy near the end of every sector */
static void sector_end(void *ctx, urn_run_t *run, int sector, int gen_sector, int batch_last)
{
    (void)ctx;
    (void)gen_sector;
    (void)batch_last;
    double e = 0.0;
    for (int t = 0; t < TAPS; t++) {
        double c = (double)urn_model_probe(run->model, URN_PROBE_COEF | (t << 12));
        e += c * c;
    }
    if (sector < SECTORS)
        model_energy[sector] = e;
}

/* output against 1 + D on the written bits after a least-squares gain at
 * the best lag, dB of the main tap */
static double output_db(void *g, const int8_t *o, int n, int64_t bit0)
{
    double best = 1.0e30;
    for (int lag = -24; lag <= 24; lag++) {
        double oo = 0.0, oy = 0.0, yy = 0.0;
        for (int k = 0; k < n; k++) {
            double y = (urn_gen_bit(g, bit0 + k - lag) ? 1.0 : -1.0) +
                       (urn_gen_bit(g, bit0 + k - lag - 1) ? 1.0 : -1.0);
            oo += (double)o[k] * o[k];
            oy += (double)o[k] * y;
            yy += y * y;
        }
        if (yy > 0.0 && oy > 0.0) {
            double gn = oy / yy;
            double rest = (oo - gn * oy) / (gn * gn * yy);
            best = rest < best ? rest : best;
        }
    }
    return 10.0 * log10(2.0 * best);
}

static void run_model(void)
{
    void *g = make_channel();
    urn_gen_solve(g, URN_GEN_FIR_TAPS, 2, 6000);
    one_tap = (int)floor(128.0 * MAIN_TAP / (4.0 * cfg.readers * urn_gen_solve_mean_abs(g)) + 0.5);

    urn_run_t rn;
    urn_run_init(&rn, cfg.readers, g, NULL);
    rn.record = URN_RUN_REC_STREAM;
    rn.zone_in = 1;
    urn_run_zone_t z = {
        .preamble_len = 160, .sync_tol = 2, .sync_window = 48, .data_len = SECTOR_BITS,
        .zone = 1, .preset = 1, .ratio = 0.70, .target_len = 2, .solved = 1,
        .freeze = FREEZE_TGT, .fields = one_tap_zone
    };
    for (int r = 0; r < cfg.readers; r++)
        z.delay[r] = delays[r];
    urn_run_plan_t plan = {
        .sectors = SECTORS, .lead_bits = 16, .preamble_len = 160, .data_len = SECTOR_BITS,
        .check_bits = 20, .tail_beats = 400, .drain = 2000, .add_sector = add_model_sector,
        .sector = sector_end
    };
    urn_run_go(&rn, &z, &plan);

    printf("urn_tdmr%d model, side %.2f, coef_mu %d, coef_mu_trk %d after %d bits, one-tap %d\n",
           cfg.readers, cfg.side, cfg.coef_mu, cfg.coef_mu_trk, cfg.mu_switch, one_tap);
    printf("%6s %9s %9s %7s %10s\n", "Sector", "Output", "Solver", "Gap", "Energy r0");
    for (int s = 0; s < rn.nsec && s < SECTORS; s++) {
        const urn_run_sec_t *sc = &rn.sec[s];
        double solver = 10.0 * log10(urn_gen_solve_sector_fixed(g, rn.gs[s], TAPS, 1.0, 0.0));
        double energy = model_energy[s] / ((double)one_tap * one_tap);
        if (!sc->sync_found || sc->data_samples != SECTOR_BITS) {
            printf("%6d %9s %9.2f %7s %10.4f\n", s, "no sync", solver, "-", energy);
            continue;
        }
        const int8_t *o = rn.stream + sc->first_sample + sc->data_first + SECTOR_BITS / 2;
        int64_t bit0 = urn_gen_sector_bit(g, rn.gs[s], URN_GEN_SEC_DATA) + SECTOR_BITS / 2;
        double out = output_db(g, o, SECTOR_BITS / 2, bit0);
        printf("%6d %9.2f %9.2f %7.2f %10.4f\n", s, out, solver, out - solver, energy);
    }
    urn_run_free(&rn);
}

/* ============================================================================
 * Command line: key=value pairs
 * ============================================================================
 */

static void print_branches(const char *name, double c[READERS_MAX][TAPS])
{
    printf("%-12s", name);
    for (int r = 0; r < cfg.readers; r++) {
        double sum = 0.0;
        for (int t = 0; t < TAPS; t++)
            sum += c[r][t];
        printf("  r%d energy %9.0f moment %8.1f sum %7.1f", r, energy_of(c[r]), moment_of(c[r]),
               sum);
    }
    printf("\n");
}

int main(int argc, char **argv)
{
    cfg = (weak_cfg_t){
        .readers = 2, .seed = 912, .bits = 16000, .side = 0.9, .coef_mu = 9, .coef_mu_trk = 12,
        .mu_switch = 2000, .centre = CENTRE_TAP, .exact = 1, .centroid = 1, .own = 1, .limit = 1,
        .round = 1, .clamp = 1, .delay = 1, .report = 2000
    };
    for (int i = 1; i < argc; i++) {
        char key[32];
        double v;
        if (sscanf(argv[i], "%31[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "readers")) cfg.readers = (int)v;
        else if (!strcmp(key, "seed")) cfg.seed = (int)v;
        else if (!strcmp(key, "bits")) cfg.bits = (int)v;
        else if (!strcmp(key, "side")) cfg.side = v;
        else if (!strcmp(key, "mu")) cfg.coef_mu = (int)v;
        else if (!strcmp(key, "mu_trk")) cfg.coef_mu_trk = (int)v;
        else if (!strcmp(key, "switch")) cfg.mu_switch = (int)v;
        else if (!strcmp(key, "centre")) cfg.centre = (int)v;
        else if (!strcmp(key, "mmse")) cfg.mmse_presets = (int)v;
        else if (!strcmp(key, "exact")) cfg.exact = (int)v;
        else if (!strcmp(key, "centroid")) cfg.centroid = (int)v;
        else if (!strcmp(key, "own")) cfg.own = (int)v;
        else if (!strcmp(key, "limit")) cfg.limit = (int)v;
        else if (!strcmp(key, "round")) cfg.round = (int)v;
        else if (!strcmp(key, "clamp")) cfg.clamp = (int)v;
        else if (!strcmp(key, "delay")) cfg.delay = (int)v;
        else if (!strcmp(key, "report")) cfg.report = (int)v;
        else if (!strcmp(key, "model")) cfg.model = (int)v;
        else if (!strcmp(key, "update")) cfg.update = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (cfg.readers < 2 || cfg.readers > READERS_MAX || cfg.bits < 2000 || cfg.report < 100 ||
        cfg.update < 0 || cfg.update > 2) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }
    if (cfg.model) {
        run_model();
        return 0;
    }
    make_samples();

    /* solver over the whole run and over its last quarter */
    int last = MARGIN + cfg.bits;
    int tail = last - cfg.bits / 4;
    double free_c[READERS_MAX][TAPS], pinned_c[READERS_MAX][TAPS];
    double preset[READERS_MAX][TAPS];
    double free_db = solve(MARGIN, last, 0, NULL, free_c);
    printf("urn_tdmr%d, side %.2f, %d bits, coef_mu %d, coef_mu_trk %d after %d, centre %d, "
           "mean |x| %.2f ADC LSB\n", cfg.readers, cfg.side, cfg.bits, cfg.coef_mu,
           cfg.coef_mu_trk, cfg.mu_switch, cfg.centre, mean_abs);
    printf("flags: exact %d centroid %d own %d limit %d round %d clamp %d delay %d mmse %d "
           "update %d\n", cfg.exact, cfg.centroid, cfg.own, cfg.limit, cfg.round, cfg.clamp,
           cfg.delay, cfg.mmse_presets, cfg.update);

    int one_tap = (int)floor(128.0 * MAIN_TAP / (4.0 * cfg.readers * mean_abs) + 0.5);
    memset(preset, 0, sizeof(preset));
    for (int r = 0; r < cfg.readers; r++) {
        for (int t = 0; t < TAPS; t++) {
            preset[r][t] = cfg.mmse_presets ? (double)lround(free_c[r][t])
                                            : (t == CENTRE_TAP ? one_tap : 0.0);
        }
    }
    double mref[READERS_MAX];
    for (int r = 0; r < cfg.readers; r++)
        mref[r] = moment_of(preset[r]);
    double pinned_db = solve(MARGIN, last, 1, mref, pinned_c);
    printf("solver, free               %7.2f dB (whole run), %7.2f dB on the last quarter\n",
           free_db, evaluate(free_c, tail, last));
    printf("solver, moments of presets %7.2f dB (whole run), %7.2f dB on the last quarter\n",
           pinned_db, evaluate(pinned_c, tail, last));
    printf("presets                    %7.2f dB on the last quarter\n",
           evaluate(preset, tail, last));
    print_branches("solver", free_c);
    print_branches("pinned", pinned_c);
    print_branches("presets", preset);

    modes(preset, free_c, MARGIN, last);

    double lms_c[READERS_MAX][TAPS];
    run_lms(preset, lms_c);
    printf("LMS end                    %7.2f dB on the last quarter, gap %.2f dB to the free "
           "solver, %.2f dB to the pinned one\n",
           evaluate(lms_c, tail, last), evaluate(lms_c, tail, last) - evaluate(free_c, tail, last),
           evaluate(lms_c, tail, last) - evaluate(pinned_c, tail, last));
    print_branches("LMS", lms_c);
    return 0;
}
