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
 * g_0 = 1. The decision delay (centre) is swept over the middle taps.
 */

double urn_gen_solve(void *vg, int taps, int target_len, int nbits)
{
    urn_gen_t *src = (urn_gen_t *)vg;
    urn_gen_t *g = (urn_gen_t *)malloc(sizeof(*g));
    int nr = src->num_readers;

    /* a private copy of the channel with its own bits and noise */
    urn_gen_init(g, nr, (int)(src->seed ^ 0x5a5a1234u));
    g->ratio = src->ratio;
    g->pw50 = src->pw50;
    g->shape = src->shape;
    g->amp = src->amp;
    g->sigma = src->sigma;
    g->jitter = src->jitter;
    memcpy(g->delay, src->delay, sizeof(g->delay));
    memcpy(g->weight, src->weight, sizeof(g->weight));
    for (int r = 0; r < nr; r++) {
        if (src->dead_mode[r] != URN_GEN_ALIVE) {
            g->weight[r][0] = g->weight[r][1] = g->weight[r][2] = 0.0;
        }
    }

    /* ideally timed samples with noise and quantization noise */
    int margin = taps + 8;
    int64_t total = nbits + 2 * margin;
    int64_t k0 = 64;
    double *x = (double *)malloc(sizeof(double) * (size_t)(nr * total));
    double *a = (double *)malloc(sizeof(double) * (size_t)total);
    double qsigma = sqrt(1.0 / 12.0);
    double abs_sum = 0.0;
    for (int64_t i = 0; i < total; i++) {
        int64_t k = k0 + i;
        double t = g->phase + (double)k / g->ratio;
        urn_gen_materialize(g, k + 64);
        a[i] = g->track[1].bit[k] ? 1.0 : -1.0;
        for (int r = 0; r < nr; r++) {
            double v = g->amp * urn_gen_reader_value(g, r, t);
            v += g->sigma * urn_gen_gauss(&g->rng_noise);
            v += qsigma * urn_gen_gauss(&g->rng_noise);
            x[r * total + i] = v;
        }
    }

    /* mean absolute ADC sample on the sample grid, which the gain loop sees */
    int64_t grid = (int64_t)((double)total / g->ratio);
    double t_first = g->phase + (double)k0 / g->ratio;
    for (int64_t m = 0; m < grid; m++) {
        for (int r = 0; r < nr; r++) {
            double v = g->amp * urn_gen_reader_value(g, r, t_first + (double)m);
            v += g->sigma * urn_gen_gauss(&g->rng_noise);
            abs_sum += fabs(v);
        }
    }

    int n = nr * taps + (target_len - 1);
    double *am = (double *)malloc(sizeof(double) * (size_t)(n * n));
    double *bv = (double *)malloc(sizeof(double) * (size_t)n);
    double *w = (double *)malloc(sizeof(double) * (size_t)n);
    double phi[MAX_UNKNOWNS];
    double best = INFINITY;
    urn_gen_solution_t sol;
    memset(&sol, 0, sizeof(sol));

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
            sol.taps = taps;
            sol.target_len = target_len;
            sol.centre = centre;
            sol.mse = mse;
            int p = 0;
            for (int r = 0; r < nr; r++) {
                for (int j = 0; j < taps; j++) {
                    sol.coef[r][j] = w[p++];
                }
            }
            sol.target[0] = 1.0;
            for (int tap = 1; tap < target_len; tap++) {
                sol.target[tap] = w[p++];
            }
        }
    }
    sol.mean_abs = grid > 0 ? abs_sum / (double)(nr * grid) : 0.0;
    src->solution = sol;

    free(am);
    free(bv);
    free(w);
    free(x);
    free(a);
    urn_gen_free(g);
    return best;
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
