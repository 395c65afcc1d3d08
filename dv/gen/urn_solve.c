/* ============================================================================
 * urn_solve.c
 * Normal-equation solver for the ideal combiner
 * ============================================================================
 */

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_gen_int.h"

#define MAX_UNKNOWNS (URN_GEN_READERS * URN_GEN_FIR_TAPS + URN_GEN_TARGET_TAPS)

/* ============================================================================
 * Cholesky solve of A w = b, A symmetric positive definite, n by n
 * ============================================================================
 */

static int cholesky_solve(double *a, double *b, double *w, int n)
{
    for (int j = 0; j < n; j++) {
        double d = a[j * n + j];
        for (int k = 0; k < j; k++) {
            d -= a[j * n + k] * a[j * n + k];
        }
        if (d <= 0.0) {
            return -1;
        }
        d = sqrt(d);
        a[j * n + j] = d;
        for (int i = j + 1; i < n; i++) {
            double s = a[i * n + j];
            for (int k = 0; k < j; k++) {
                s -= a[i * n + k] * a[j * n + k];
            }
            a[i * n + j] = s / d;
        }
    }

    /* forward, then back substitution */
    for (int i = 0; i < n; i++) {
        double s = b[i];
        for (int k = 0; k < i; k++) {
            s -= a[i * n + k] * w[k];
        }
        w[i] = s / a[i * n + i];
    }
    for (int i = n - 1; i >= 0; i--) {
        double s = w[i];
        for (int k = i + 1; k < n; k++) {
            s -= a[k * n + i] * w[k];
        }
        w[i] = s / a[i * n + i];
    }
    return 0;
}

/* ============================================================================
 * Ideal combiner with a monic target
 * ============================================================================
 *
 * The regression predicts a[k] from the readers' samples x_r[k + centre - j]
 * and the older bits, so that sum f x - sum_{i>0} g_i a[k-i] = a[k] with
 * g_0 = 1. x_r[k] is the ADC stream of reader r interpolated at the instant
 * where that reader sees bit k. The decision delay (centre) is swept over the
 * middle taps.
 */

static double regress(const double *x, const double *a, int nr, int64_t total, int margin,
                      int nbits, int taps, int target_len, urn_gen_solution_t *sol)
{
    int n = nr * taps + (target_len - 1);
    double *am = (double *)malloc(sizeof(double) * (size_t)(n * n));
    double *bv = (double *)malloc(sizeof(double) * (size_t)n);
    double *w = (double *)malloc(sizeof(double) * (size_t)n);
    double phi[MAX_UNKNOWNS];
    double best = INFINITY;

    for (int centre = taps / 4; centre <= (3 * taps) / 4; centre++) {
        memset(am, 0, sizeof(double) * (size_t)(n * n));
        memset(bv, 0, sizeof(double) * (size_t)n);
        double aa = 0.0;
        for (int64_t i = margin; i < margin + nbits; i++) {
            int p = 0;
            for (int r = 0; r < nr; r++) {
                for (int j = 0; j < taps; j++) {
                    phi[p++] = x[r * total + i + centre - j];
                }
            }
            for (int tap = 1; tap < target_len; tap++) {
                phi[p++] = -a[i - tap];
            }
            for (int u = 0; u < n; u++) {
                bv[u] += phi[u] * a[i];
                for (int v = 0; v <= u; v++) {
                    am[u * n + v] += phi[u] * phi[v];
                }
            }
            aa += a[i] * a[i];
        }
        for (int u = 0; u < n; u++) {
            for (int v = u + 1; v < n; v++) {
                am[u * n + v] = am[v * n + u];
            }
            am[u * n + u] += 1e-9 * nbits;
        }

        double bcopy[MAX_UNKNOWNS];
        memcpy(bcopy, bv, sizeof(double) * (size_t)n);
        if (cholesky_solve(am, bv, w, n) != 0) {
            continue;
        }
        double wb = 0.0;
        for (int u = 0; u < n; u++) {
            wb += w[u] * bcopy[u];
        }
        double mse = (aa - wb) / nbits;
        if (mse < best) {
            best = mse;
            sol->taps = taps;
            sol->target_len = target_len;
            sol->centre = centre;
            sol->mse = mse;
            int p = 0;
            for (int r = 0; r < nr; r++) {
                for (int j = 0; j < taps; j++) {
                    sol->coef[r][j] = w[p++];
                }
            }
            sol->target[0] = 1.0;
            for (int tap = 1; tap < target_len; tap++) {
                sol->target[tap] = w[p++];
            }
        }
    }
    free(am);
    free(bv);
    free(w);
    return best;
}

static double sinc_sample(void *ctx, int r, double m)
{
    return urn_gen_sinc_interp((const urn_gen_t *)ctx, r, m);
}

double urn_gen_solve_bits(void *vg, int64_t first_bit, int nbits, int taps, int target_len)
{
    return urn_gen_solve_custom(vg, first_bit, nbits, taps, target_len, sinc_sample, vg);
}

/*
 * With a fixed target of target_len taps the regression predicts the target's
 * output on the bits from the samples alone, so no bit is a regressor.
 */
static double solve_span(void *vg, int64_t first_bit, int nbits, int taps, int target_len,
                         const double *fixed, urn_gen_sample_fn sample, void *ctx)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    int nr = g->num_readers;
    int margin = taps + 8;
    int64_t total = nbits + 2 * margin;
    urn_gen_solution_t sol;
    memset(&sol, 0, sizeof(sol));
    if (nbits <= 0 || taps > URN_GEN_FIR_TAPS || target_len > URN_GEN_TARGET_TAPS ||
        first_bit - margin < 0) {
        return 0.0;
    }

    /* interpolated samples at the true instants, and the true bits */
    double *x = (double *)malloc(sizeof(double) * (size_t)(nr * total));
    double *a = (double *)malloc(sizeof(double) * (size_t)total);
    int complete = 1;
    urn_gen_materialize(g, first_bit + nbits + margin);
    for (int64_t i = 0; i < total && complete; i++) {
        int64_t k = first_bit - margin + i;
        a[i] = g->track[1].bit[k] ? 1.0 : -1.0;
        for (int r = 0; r < nr; r++) {
            double v = sample(ctx, r, urn_gen_reader_instant(g, r, k));
            complete &= !isnan(v);
            x[r * total + i] = v;
        }
    }

    double best = 0.0;
    if (complete && fixed != NULL) {
        double *y = (double *)malloc(sizeof(double) * (size_t)total);
        for (int64_t i = 0; i < total; i++) {
            y[i] = 0.0;
            for (int tap = 0; tap < target_len && tap <= i; tap++) {
                y[i] += fixed[tap] * a[i - tap];
            }
        }
        best = regress(x, y, nr, total, margin, nbits, taps, 1, &sol);
        sol.target_len = target_len;
        for (int tap = 0; tap < target_len; tap++) {
            sol.target[tap] = fixed[tap];
        }
        free(y);
    } else if (complete) {
        best = regress(x, a, nr, total, margin, nbits, taps, target_len, &sol);
    }
    if (complete) {
        /* mean absolute ADC sample over the span, which the gain loop sees */
        int64_t m0 = (int64_t)ceil(urn_gen_instant(g, first_bit));
        int64_t m1 = (int64_t)floor(urn_gen_instant(g, first_bit + nbits));
        double abs_sum = 0.0;
        for (int64_t m = m0; m < m1; m++) {
            for (int r = 0; r < nr; r++) {
                abs_sum += fabs((double)g->adc[r][m]);
            }
        }
        sol.mean_abs = m1 > m0 ? abs_sum / (double)(nr * (m1 - m0)) : 0.0;
        g->solution = sol;
    }
    free(x);
    free(a);
    return best;
}

double urn_gen_solve_custom(void *vg, int64_t first_bit, int nbits, int taps, int target_len,
                            urn_gen_sample_fn sample, void *ctx)
{
    return solve_span(vg, first_bit, nbits, taps, target_len, NULL, sample, ctx);
}

double urn_gen_solve_sector_fixed(void *vg, int sector, int taps, double t1, double t2)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    const double fixed[3] = {1.0, t1, t2};
    if (sector < 0 || sector >= g->sector_count) {
        return 0.0;
    }
    int64_t data = g->sector[sector].bit[URN_GEN_SEC_DATA];
    int64_t end = g->sector[sector].bit[URN_GEN_SEC_END];
    int64_t first = data + (end - data) / 2;
    return solve_span(g, first, (int)(end - first), taps, 3, fixed, sinc_sample, g);
}

double urn_gen_solve_sector(void *vg, int sector, int taps, int target_len)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (sector < 0 || sector >= g->sector_count) {
        return 0.0;
    }
    int64_t data = g->sector[sector].bit[URN_GEN_SEC_DATA];
    int64_t end = g->sector[sector].bit[URN_GEN_SEC_END];
    int64_t first = data + (end - data) / 2;
    return urn_gen_solve_bits(g, first, (int)(end - first), taps, target_len);
}

/* a private stream of the same channel, with its own bits and noise */
static double solve_private(void *vg, int taps, int target_len, int nbits, const double *fixed)
{
    urn_gen_t *src = (urn_gen_t *)vg;
    urn_gen_t *g = (urn_gen_t *)malloc(sizeof(*g));
    int nr = src->num_readers;
    int margin = taps + 8;

    urn_gen_init(g, nr, (int)(src->seed ^ 0x5a5a1234u));
    urn_gen_copy_channel(g, src);
    for (int r = 0; r < nr; r++) {
        if (src->dead_mode[r] != URN_GEN_ALIVE) {
            g->weight[r][0] = g->weight[r][1] = g->weight[r][2] = 0.0;
        }
    }
    int s = urn_gen_add_sector(g, 0, 0, 0, 0, nbits + 2 * margin + 64);
    int64_t first = urn_gen_sector_bit(g, s, URN_GEN_SEC_DATA) + margin + 32;
    double need = 0.0;
    for (int r = 0; r < nr; r++) {
        double m = urn_gen_reader_instant(g, r, first + nbits + margin);
        need = m > need ? m : need;
    }
    while ((double)(urn_gen_beat(g) * URN_GEN_LANES) < need + URN_GEN_SINC_TAPS + 16) {
        urn_gen_step(g);
    }
    double best = solve_span(g, first, nbits, taps, target_len, fixed, sinc_sample, g);
    src->solution = g->solution;
    urn_gen_free(g);
    return best;
}

double urn_gen_solve(void *vg, int taps, int target_len, int nbits)
{
    return solve_private(vg, taps, target_len, nbits, NULL);
}

double urn_gen_solve_fixed(void *vg, int taps, int nbits, double t1, double t2)
{
    const double fixed[3] = {1.0, t1, t2};
    return solve_private(vg, taps, 3, nbits, fixed);
}

double urn_gen_solve_coef(void *vg, int r, int tap)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (r < 0 || r >= URN_GEN_READERS || tap < 0 || tap >= URN_GEN_FIR_TAPS) {
        return 0.0;
    }
    return g->solution.coef[r][tap];
}

double urn_gen_solve_target(void *vg, int tap)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (tap < 0 || tap >= URN_GEN_TARGET_TAPS) {
        return 0.0;
    }
    return g->solution.target[tap];
}

int urn_gen_solve_centre(void *vg)
{
    return ((urn_gen_t *)vg)->solution.centre;
}

double urn_gen_solve_mean_abs(void *vg)
{
    return ((urn_gen_t *)vg)->solution.mean_abs;
}
