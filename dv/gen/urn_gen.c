/* ============================================================================
 * urn_gen.c
 * Multi-reader readback generator
 * ============================================================================
 */

#include "urn_gen.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen_int.h"

/* ============================================================================
 * Random numbers
 * ============================================================================
 */

uint64_t urn_gen_rand(uint64_t *state)
{
    uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
}

double urn_gen_uniform(uint64_t *state)
{
    return (double)(urn_gen_rand(state) >> 11) * (1.0 / 9007199254740992.0);
}

double urn_gen_gauss(uint64_t *state)
{
    double u1 = urn_gen_uniform(state);
    double u2 = urn_gen_uniform(state);
    if (u1 < 1e-300) {
        u1 = 1e-300;
    }
    return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* ============================================================================
 * Analog low-pass
 * ============================================================================
 */

static urn_gen_cplx_t cx(double re, double im)
{
    urn_gen_cplx_t z = {re, im};
    return z;
}

static urn_gen_cplx_t cx_add(urn_gen_cplx_t a, urn_gen_cplx_t b)
{
    return cx(a.re + b.re, a.im + b.im);
}

static urn_gen_cplx_t cx_sub(urn_gen_cplx_t a, urn_gen_cplx_t b)
{
    return cx(a.re - b.re, a.im - b.im);
}

static urn_gen_cplx_t cx_mul(urn_gen_cplx_t a, urn_gen_cplx_t b)
{
    return cx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
}

static urn_gen_cplx_t cx_div(urn_gen_cplx_t a, urn_gen_cplx_t b)
{
    double d = b.re * b.re + b.im * b.im;
    return cx((a.re * b.re + a.im * b.im) / d, (a.im * b.re - a.re * b.im) / d);
}

static urn_gen_cplx_t cx_conj(urn_gen_cplx_t a)
{
    return cx(a.re, -a.im);
}

static urn_gen_cplx_t cx_exp(urn_gen_cplx_t a)
{
    double m = exp(a.re);
    return cx(m * cos(a.im), m * sin(a.im));
}

/* (e^z - 1) / z, and -1 / z when the exponential has died out */
static urn_gen_cplx_t cx_integral(urn_gen_cplx_t z, int stationary)
{
    urn_gen_cplx_t num = stationary ? cx(-1.0, 0.0) : cx_sub(cx_exp(z), cx(1.0, 0.0));
    return cx_div(num, z);
}

/* lower Cholesky factor of a covariance, with vanishing pivots set to zero */
static void chol_factor(double c[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX], int n,
                        double l[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX])
{
    memset(l, 0, sizeof(double) * URN_GEN_CTF_MAX * URN_GEN_CTF_MAX);
    for (int j = 0; j < n; j++) {
        double d = c[j][j];
        for (int k = 0; k < j; k++) {
            d -= l[j][k] * l[j][k];
        }
        if (d <= 1e-14 * c[j][j]) {
            continue;
        }
        d = sqrt(d);
        l[j][j] = d;
        for (int i = j + 1; i < n; i++) {
            double v = c[i][j];
            for (int k = 0; k < j; k++) {
                v -= l[i][k] * l[j][k];
            }
            l[i][j] = v / d;
        }
    }
}

/* covariance of the real and imaginary parts of the modal noise states */
static void noise_cov(const urn_gen_ctf_t *f, int stationary,
                      double c[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX])
{
    for (int i = 0; i < f->pairs; i++) {
        for (int j = 0; j < f->pairs; j++) {
            urn_gen_cplx_t ee = cx_integral(cx_add(f->pole[i], f->pole[j]), stationary);
            urn_gen_cplx_t ec = cx_integral(cx_add(f->pole[i], cx_conj(f->pole[j])), stationary);
            c[2 * i][2 * j] = 0.5 * (ee.re + ec.re);
            c[2 * i][2 * j + 1] = 0.5 * (ee.im - ec.im);
            c[2 * i + 1][2 * j + 1] = 0.5 * (ec.re - ee.re);
            c[2 * j + 1][2 * i] = c[2 * i][2 * j + 1];
        }
    }
}

/* PW50 of reader r, or of the channel for r < 0 */
static double pw50_of(const urn_gen_t *g, int r)
{
    return r >= 0 && g->reader_pw50[r] > 0.0 ? g->reader_pw50[r] : g->pw50;
}

static double pulse_raw(const urn_gen_t *g, double pw50, double dx)
{
    double T = 1.0 / g->ratio;
    if (g->shape == URN_GEN_ERF) {
        return erf(2.0 * sqrt(log(2.0)) / (pw50 * T) * dx);
    }
    double u = dx * 2.0 / (pw50 * T);
    return 1.0 / (1.0 + u * u);
}

/* impulse response of the filter, unit area */
static double ctf_impulse(const urn_gen_ctf_t *f, double t)
{
    double h = 0.0;
    for (int i = 0; i < f->pairs; i++) {
        urn_gen_cplx_t e = cx_mul(f->resid[i], cx_exp(cx(f->pole[i].re * t, f->pole[i].im * t)));
        h += 2.0 * e.re;
    }
    return h;
}

void urn_gen_ctf_update(urn_gen_t *g)
{
    urn_gen_ctf_t *f = &g->ctf;
    if (!f->dirty) {
        return;
    }
    f->dirty = 0;
    free(f->table);
    f->table = NULL;
    for (int r = 0; r < URN_GEN_READERS; r++) {
        free(f->reader_table[r]);
        f->reader_table[r] = NULL;
    }
    f->table_len = 0;
    memset(f->noise_live, 0, sizeof(f->noise_live));
    int base = g->shape == URN_GEN_ERF ? 10 : 28;
    if (f->order <= 0) {
        f->pairs = 0;
        f->fc = 0.0;
        f->advance = 0.0;
        f->window = base;
        return;
    }

    /* poles and residues */
    int n = f->order;
    double fc = f->cutoff * g->ratio;
    if (fc > f->cap) {
        fc = f->cap;
    }
    double wc = 6.283185307179586 * fc;
    f->fc = fc;
    f->pairs = n / 2;
    urn_gen_cplx_t all[URN_GEN_CTF_MAX];
    for (int k = 0; k < n; k++) {
        double th = 3.141592653589793 * (2.0 * k + n + 1) / (2.0 * n);
        all[k] = cx(wc * cos(th), wc * sin(th));
    }
    double sigma_min = 1e30;
    f->advance = 0.0;
    for (int i = 0; i < f->pairs; i++) {
        urn_gen_cplx_t den = cx(1.0, 0.0);
        for (int j = 0; j < n; j++) {
            if (j != i) {
                den = cx_mul(den, cx_sub(all[i], all[j]));
            }
        }
        f->pole[i] = all[i];
        f->resid[i] = cx_div(cx(pow(wc, n), 0.0), den);
        f->decay[i] = cx_exp(all[i]);
        f->advance += 2.0 * cx_div(cx(-1.0, 0.0), all[i]).re;
        if (-all[i].re < sigma_min) {
            sigma_min = -all[i].re;
        }
    }
    f->ring = 18.0 / sigma_min;
    f->window = base + (int)ceil(g->ratio * 12.0 / sigma_min);

    /* transition response table, Simpson's rule over the impulse response */
    double T = 1.0 / g->ratio;
    double step = 1.0 / URN_GEN_CTF_STEP;
    double reach = (f->window + 3) * T + 8.0;
    int len = 2 * (int)ceil(reach * URN_GEN_CTF_STEP) + 1;
    int taps = 2 * (int)ceil(f->ring * URN_GEN_CTF_STEP / 2.0);
    double *h = (double *)malloc(sizeof(double) * (size_t)(taps + 1));
    double *in = (double *)malloc(sizeof(double) * (size_t)(len + taps + 1));
    f->table_t0 = -(double)(len / 2) * step;
    for (int m = 0; m <= taps; m++) {
        double w = (m == 0 || m == taps) ? 1.0 : ((m & 1) ? 4.0 : 2.0);
        h[m] = w * step / 3.0 * ctf_impulse(f, m * step);
    }
    for (int sel = -1; sel < g->num_readers; sel++) {
        double pw50 = pw50_of(g, sel);
        if (sel >= 0 && pw50 == g->pw50) {
            continue;
        }
        for (int q = 0; q < len + taps + 1; q++) {
            in[q] = pulse_raw(g, pw50, f->table_t0 + f->advance + (double)(q - taps) * step);
        }
        double *table = (double *)malloc(sizeof(double) * (size_t)len);
        for (int i = 0; i < len; i++) {
            double acc = 0.0;
            for (int m = 0; m <= taps; m++) {
                acc += h[m] * in[i - m + taps];
            }
            table[i] = acc;
        }
        if (sel < 0) {
            f->table = table;
        } else {
            f->reader_table[sel] = table;
        }
    }
    f->table_len = len;
    free(h);
    free(in);

    /* noise: the white density of sigma per sample, through the filter */
    double var = 0.0;
    for (int i = 0; i < f->pairs; i++) {
        for (int j = 0; j < f->pairs; j++) {
            urn_gen_cplx_t a = cx_div(cx_mul(f->resid[i], f->resid[j]),
                                      cx_add(f->pole[i], f->pole[j]));
            urn_gen_cplx_t b = cx_div(cx_mul(f->resid[i], cx_conj(f->resid[j])),
                                      cx_add(f->pole[i], cx_conj(f->pole[j])));
            var -= 2.0 * (a.re + b.re);
        }
    }
    f->noise_rms = sqrt(var);
    double c[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX];
    noise_cov(f, 0, c);
    chol_factor(c, n, f->noise_chol);
    noise_cov(f, 1, c);
    chol_factor(c, n, f->start_chol);
}

/* transition response at dx samples after the transition, through the filter,
 * with the PW50 of reader r (the channel's for r < 0) */
static double pulse(const urn_gen_t *g, int r, double dx)
{
    const urn_gen_ctf_t *f = &g->ctf;
    const double *table = r >= 0 && f->reader_table[r] != NULL ? f->reader_table[r] : f->table;
    if (table == NULL) {
        return pulse_raw(g, pw50_of(g, r), dx);
    }
    double u = (dx - f->table_t0) * URN_GEN_CTF_STEP;
    int i = (int)floor(u);
    if (i < 1 || i + 2 >= f->table_len) {
        return pulse_raw(g, pw50_of(g, r), dx);
    }
    double x = u - i;
    const double *y = table + i - 1;
    return y[1] + x * (0.5 * (y[2] - y[0]) +
                       x * (y[0] - 2.5 * y[1] + 2.0 * y[2] - 0.5 * y[3] +
                            x * (1.5 * (y[1] - y[2]) + 0.5 * (y[3] - y[0]))));
}

/* next sample of the electronic noise of reader r, unit density per sample */
static double noise_next(urn_gen_t *g, int r)
{
    urn_gen_ctf_t *f = &g->ctf;
    if (f->pairs == 0) {
        return urn_gen_gauss(&g->rng_noise);
    }
    int n = 2 * f->pairs;
    double draw[URN_GEN_CTF_MAX];
    double w[URN_GEN_CTF_MAX];
    int start = !f->noise_live[r];
    for (int i = 0; i < n; i++) {
        draw[i] = urn_gen_gauss(&g->rng_noise);
    }
    for (int i = 0; i < n; i++) {
        w[i] = 0.0;
        for (int k = 0; k <= i; k++) {
            w[i] += (start ? f->start_chol[i][k] : f->noise_chol[i][k]) * draw[k];
        }
    }
    double y = 0.0;
    for (int i = 0; i < f->pairs; i++) {
        urn_gen_cplx_t z = start ? cx(0.0, 0.0) : cx_mul(f->decay[i], f->noise_z[r][i]);
        z = cx_add(z, cx(w[2 * i], w[2 * i + 1]));
        f->noise_z[r][i] = z;
        y += 2.0 * cx_mul(f->resid[i], z).re;
    }
    f->noise_live[r] = 1;
    return y;
}

void urn_gen_set_filter(void *vg, int order, double cutoff_baud, double cap_sample)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (order < 0 || order > URN_GEN_CTF_MAX || (order & 1)) {
        order = 0;
    }
    g->ctf.order = order;
    g->ctf.cutoff = cutoff_baud;
    g->ctf.cap = cap_sample;
    g->ctf.dirty = 1;
}

double urn_gen_filter_cutoff(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    urn_gen_ctf_update(g);
    return g->ctf.fc;
}

double urn_gen_filter_advance(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    urn_gen_ctf_update(g);
    return g->ctf.advance;
}

double urn_gen_filter_noise_rms(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    urn_gen_ctf_update(g);
    return g->ctf.pairs ? g->ctf.noise_rms : 1.0;
}

double urn_gen_filter_db(void *vg, double cycles_per_sample)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    urn_gen_ctf_update(g);
    if (g->ctf.pairs == 0) {
        return 0.0;
    }
    double x = cycles_per_sample / g->ctf.fc;
    return -10.0 * log10(1.0 + pow(x, 2.0 * g->ctf.order));
}

/* ============================================================================
 * Tracks
 * ============================================================================
 */

static void track_grow(urn_gen_track_t *t, int64_t need)
{
    if (need <= t->cap) {
        return;
    }
    int64_t cap = t->cap ? t->cap : 4096;
    while (cap < need) {
        cap *= 2;
    }
    t->bit = (uint8_t *)realloc(t->bit, (size_t)cap);
    t->jit = (double *)realloc(t->jit, (size_t)cap * sizeof(double));
    t->cap = cap;
}

/* next planned bit of the centre track */
static int plan_bit(urn_gen_t *g)
{
    while (g->seg_head < g->seg_count) {
        urn_gen_seg_t *s = &g->seg[g->seg_head];
        if (s->done < s->len) {
            int64_t i = s->done++;
            switch (s->kind) {
            case URN_GEN_SEG_PREAMBLE:
                /* ++-- at the baud rate */
                return ((i & 3) < 2) ? 1 : 0;
            case URN_GEN_SEG_PATTERN:
                return (s->pattern >> (s->len - 1 - i)) & 1;
            default:
                return (int)(urn_gen_rand(&g->rng_bits) & 1);
            }
        }
        g->seg_head++;
    }
    return (int)(urn_gen_rand(&g->rng_bits) & 1);
}

void urn_gen_materialize(urn_gen_t *g, int64_t k)
{
    for (int trk = 0; trk < 3; trk++) {
        urn_gen_track_t *t = &g->track[trk];
        if (k < t->count) {
            continue;
        }
        track_grow(t, k + 1);
        while (t->count <= k) {
            int b;
            if (trk == 1) {
                b = plan_bit(g);
            } else {
                b = (int)(urn_gen_rand(&t->rng) & 1);
            }
            t->bit[t->count] = (uint8_t)b;
            t->jit[t->count] = g->jitter * urn_gen_gauss(&t->rng);
            t->count++;
        }
    }
}

static inline double bipolar(const urn_gen_track_t *t, int64_t k)
{
    if (k < 0) {
        k = 0;
    }
    return t->bit[k] ? 1.0 : -1.0;
}

/* noiseless readback of one track at medium time x (samples), filtered, as
 * reader r sees it (the channel's pulse for r < 0) */
static double track_value(urn_gen_t *g, int trk, int r, double x)
{
    urn_gen_track_t *t = &g->track[trk];
    double T = 1.0 / g->ratio;
    double u = (x - g->phase - t->offset) / T;
    int64_t kc = (int64_t)floor(u);
    urn_gen_ctf_update(g);
    int w = g->ctf.window;
    int64_t kl = kc - w;
    int64_t kh = kc + w + 1;
    urn_gen_materialize(g, kh < 0 ? 0 : kh);

    double sum = 0.0;
    if (g->shape == URN_GEN_ERF) {
        sum = 0.5 * (bipolar(t, kl - 1) + bipolar(t, kh));
    }
    for (int64_t k = kl; k <= kh; k++) {
        double c = 0.5 * (bipolar(t, k) - bipolar(t, k - 1));
        if (c != 0.0) {
            double dx = x - g->phase - t->offset - (k + (k >= 0 ? t->jit[k] : 0.0)) * T;
            sum += c * pulse(g, r, dx);
        }
    }
    return sum;
}

double urn_gen_track_value(urn_gen_t *g, int trk, double x)
{
    return track_value(g, trk, -1, x);
}

/* The adjacent-track preamble of every sector: the ++-- pattern over the
 * sector's lead-in and preamble bits, shifted by the sector's side phase, on a
 * track that is flat outside the slot. The erf response sums steps, so a
 * transition well behind x adds its full step there. */
static double side_preamble_value(urn_gen_t *g, int r, double x)
{
    double T = 1.0 / g->ratio;
    urn_gen_ctf_update(g);
    int w = g->ctf.window + 1;
    double v = 0.0;
    for (int s = 0; s < g->sector_count; s++) {
        const urn_gen_sector_t *sec = &g->sector[s];
        int64_t k0 = sec->bit[URN_GEN_SEC_LEAD];
        int64_t k1 = sec->slot_end;
        double u = (x - g->phase) / T - sec->side_phase;
        if (u < (double)(k0 - w) || u > (double)(k1 + w) || k1 <= k0) {
            continue;
        }
        for (int64_t k = k0; k <= k1; k++) {
            double now = k < k1 && ((k - k0) & 3) < 2 ? 1.0 : -1.0;
            double before = k > k0 && ((k - 1 - k0) & 3) < 2 ? 1.0 : -1.0;
            double c = 0.5 * (now - before);
            double dk = u - (double)k;
            if (c == 0.0 || dk < -w) {
                continue;
            }
            if (g->shape == URN_GEN_ERF) {
                v += c * (dk > w ? 2.0 : 1.0 + pulse(g, r, dk * T));
            } else if (dk <= w) {
                v += c * pulse(g, r, dk * T);
            }
        }
    }
    return v;
}

/* noiseless readback of reader r at medium time x */
double urn_gen_reader_value(urn_gen_t *g, int r, double x)
{
    double v = 0.0;
    for (int trk = 0; trk < 3; trk++) {
        if (g->weight[r][trk] != 0.0) {
            v += g->weight[r][trk] * track_value(g, trk, r, x);
        }
    }
    if (g->side_preamble[r] != 0.0) {
        v += g->side_preamble[r] * side_preamble_value(g, r, x);
    }
    return v;
}

/* ============================================================================
 * Set-up
 * ============================================================================
 */

void urn_gen_init(urn_gen_t *g, int num_readers, int seed)
{
    memset(g, 0, sizeof(*g));
    g->num_readers = num_readers;
    g->seed = (uint64_t)(uint32_t)seed;
    g->rng_bits = g->seed * 0x100000001b3ull + 1;
    g->rng_noise = g->seed * 0x100000001b3ull + 2;
    g->rng_side = g->seed * 0x100000001b3ull + 6;
    g->track[0].rng = g->seed * 0x100000001b3ull + 3;
    g->track[1].rng = g->seed * 0x100000001b3ull + 4;
    g->track[2].rng = g->seed * 0x100000001b3ull + 5;
    g->track[0].offset = 0.37;
    g->track[2].offset = -0.21;
    g->ratio = 0.7;
    g->pw50 = 1.0;
    g->shape = URN_GEN_LORENTZ;
    g->amp = 20.0;
    g->sigma = 1.0;
    g->jitter = 0.0;
    g->phase = -96.0;
    g->gate_rise = 0;
    g->gate_fall = 4;
    g->beat = -1;
    for (int r = 0; r < URN_GEN_READERS; r++) {
        g->weight[r][1] = 1.0;
        g->noise_scale[r] = 1.0;
    }
    g->ctf.order = URN_GEN_CTF_ORDER;
    g->ctf.cutoff = URN_GEN_CTF_CUTOFF;
    g->ctf.cap = URN_GEN_CTF_CAP;
    g->ctf.dirty = 1;
}

/* channel, readers and filter of src, without its bits, plan or samples */
void urn_gen_copy_channel(urn_gen_t *dst, const urn_gen_t *src)
{
    dst->ratio = src->ratio;
    dst->pw50 = src->pw50;
    dst->shape = src->shape;
    dst->amp = src->amp;
    dst->sigma = src->sigma;
    dst->jitter = src->jitter;
    dst->phase = src->phase;
    memcpy(dst->delay, src->delay, sizeof(dst->delay));
    memcpy(dst->drift, src->drift, sizeof(dst->drift));
    memcpy(dst->weight, src->weight, sizeof(dst->weight));
    memcpy(dst->side_preamble, src->side_preamble, sizeof(dst->side_preamble));
    memcpy(dst->noise_scale, src->noise_scale, sizeof(dst->noise_scale));
    memcpy(dst->reader_pw50, src->reader_pw50, sizeof(dst->reader_pw50));
    dst->ctf.order = src->ctf.order;
    dst->ctf.cutoff = src->ctf.cutoff;
    dst->ctf.cap = src->ctf.cap;
    dst->ctf.dirty = 1;
}

void *urn_gen_create(int num_readers, int seed)
{
    urn_gen_t *g = (urn_gen_t *)malloc(sizeof(*g));
    urn_gen_init(g, num_readers, seed);
    return g;
}

void urn_gen_free(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    for (int trk = 0; trk < 3; trk++) {
        free(g->track[trk].bit);
        free(g->track[trk].jit);
    }
    for (int r = 0; r < URN_GEN_READERS; r++) {
        free(g->adc[r]);
    }
    free(g->ctf.table);
    for (int r = 0; r < URN_GEN_READERS; r++) {
        free(g->ctf.reader_table[r]);
    }
    free(g->seg);
    free(g);
}

void urn_gen_set_channel(void *vg, double ratio, double pw50, int shape)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->ratio = ratio;
    g->pw50 = pw50;
    g->shape = shape;
    g->ctf.dirty = 1;
}

void urn_gen_set_amplitude(void *vg, double peak_lsb)
{
    ((urn_gen_t *)vg)->amp = peak_lsb;
}

void urn_gen_set_noise(void *vg, double sigma_lsb, double jitter_bits)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->sigma = sigma_lsb;
    g->jitter = jitter_bits;
}

void urn_gen_set_reader(void *vg, int r, double delay, double drift,
                        double w_left, double w_centre, double w_right)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->delay[r] = delay;
    g->drift[r] = drift;
    g->weight[r][0] = w_left;
    g->weight[r][1] = w_centre;
    g->weight[r][2] = w_right;
}

void urn_gen_set_reader_pw50(void *vg, int r, double pw50)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->reader_pw50[r] = pw50;
    g->ctf.dirty = 1;
}

/* The side tracks keep their proportion and are scaled together. A reader
 * with no side track gets equal ones. */
void urn_gen_set_reader_sir(void *vg, int r, double sir_db)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    double side = sqrt(g->weight[r][0] * g->weight[r][0] + g->weight[r][2] * g->weight[r][2]);
    double want = fabs(g->weight[r][1]) * pow(10.0, -sir_db / 20.0);
    if (side == 0.0) {
        g->weight[r][0] = want / sqrt(2.0);
        g->weight[r][2] = want / sqrt(2.0);
    } else {
        g->weight[r][0] *= want / side;
        g->weight[r][2] *= want / side;
    }
}

void urn_gen_set_delay_step(void *vg, int r, int beat, double step)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->step_beat[r] = beat;
    g->step[r] = step;
}

void urn_gen_set_reader_noise(void *vg, int r, double scale)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->noise_scale[r] = scale;
}

void urn_gen_set_side_preamble(void *vg, int r, double weight)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->side_preamble[r] = weight;
}

double urn_gen_side_phase(void *vg, int sector)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (sector < 0 || sector >= g->sector_count) {
        return 0.0;
    }
    return g->sector[sector].side_phase;
}

void urn_gen_add_ta(void *vg, int r, int beat, double amp_lsb, double tau_beats)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (g->ta_count < URN_GEN_MAX_TA) {
        urn_gen_ta_t *ta = &g->ta[g->ta_count++];
        ta->reader = r;
        ta->beat = beat;
        ta->amp = amp_lsb;
        ta->tau = tau_beats;
    }
}

void urn_gen_add_offset(void *vg, int r, int first_beat, int last_beat, double lsb)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (g->offset_count < URN_GEN_MAX_OFFSETS) {
        urn_gen_offset_t *o = &g->offset[g->offset_count++];
        o->reader = r;
        o->first = first_beat;
        o->last = last_beat;
        o->lsb = lsb;
    }
}

void urn_gen_set_dead(void *vg, int r, int beat, int mode)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->dead_beat[r] = beat;
    g->dead_mode[r] = mode;
}

void urn_gen_set_gate_margin(void *vg, int rise_beats, int fall_beats)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->gate_rise = rise_beats;
    g->gate_fall = fall_beats;
}

/* ============================================================================
 * Sector plan
 * ============================================================================
 */

static int64_t plan_end(urn_gen_t *g)
{
    int64_t end = g->track[1].count;
    for (int i = g->seg_head; i < g->seg_count; i++) {
        end += g->seg[i].len - g->seg[i].done;
    }
    return end;
}

static void push_seg(urn_gen_t *g, int kind, int64_t len, uint32_t pattern)
{
    if (len <= 0) {
        return;
    }
    if (g->seg_count == g->seg_cap) {
        g->seg_cap = g->seg_cap ? 2 * g->seg_cap : 64;
        g->seg = (urn_gen_seg_t *)realloc(g->seg, (size_t)g->seg_cap * sizeof(urn_gen_seg_t));
    }
    urn_gen_seg_t *s = &g->seg[g->seg_count++];
    s->kind = kind;
    s->len = len;
    s->done = 0;
    s->pattern = pattern;
}

/* Keep the planned bits ahead of every bit already read by the pulse sums. */
static void plan_catch_up(urn_gen_t *g)
{
    urn_gen_ctf_update(g);
    int64_t end = plan_end(g);
    int64_t now = (int64_t)ceil(((double)(g->beat + 1) * URN_GEN_LANES + 64.0 - g->phase) * g->ratio) +
                  12 + g->ctf.window;
    if (end < now) {
        push_seg(g, URN_GEN_SEG_RANDOM, now - end, 0);
    }
}

int urn_gen_add_gap(void *vg, int bits)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    plan_catch_up(g);
    push_seg(g, URN_GEN_SEG_RANDOM, bits, 0);
    return (int)plan_end(g);
}

int urn_gen_add_pattern(void *vg, int pattern, int len)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    plan_catch_up(g);
    push_seg(g, URN_GEN_SEG_PATTERN, len, (uint32_t)pattern);
    return (int)plan_end(g);
}

double urn_gen_instant(void *vg, int64_t k)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    return g->phase + (double)k / g->ratio;
}

int urn_gen_add_sector(void *vg, int lead_bits, int preamble_bits,
                       int sync_pattern, int sync_len, int data_bits)
{
    return urn_gen_add_sector_ext(vg, lead_bits, preamble_bits, 0, 0, 0, sync_pattern,
                                  sync_len, data_bits);
}

int urn_gen_add_sector_ext(void *vg, int lead_bits, int preamble_bits,
                           int decoy_pattern, int decoy_len, int decoy_gap,
                           int sync_pattern, int sync_len, int data_bits)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (g->sector_count >= URN_GEN_MAX_SECTORS) {
        return -1;
    }
    plan_catch_up(g);
    urn_gen_sector_t *s = &g->sector[g->sector_count];
    s->bit[URN_GEN_SEC_LEAD] = plan_end(g);
    push_seg(g, URN_GEN_SEG_PREAMBLE, lead_bits + preamble_bits, 0);
    s->bit[URN_GEN_SEC_PREAMBLE] = s->bit[URN_GEN_SEC_LEAD] + lead_bits;
    s->slot_end = s->bit[URN_GEN_SEC_PREAMBLE] + preamble_bits;
    s->side_phase = 4.0 * urn_gen_uniform(&g->rng_side);
    push_seg(g, URN_GEN_SEG_PATTERN, decoy_len, (uint32_t)decoy_pattern);
    push_seg(g, URN_GEN_SEG_RANDOM, decoy_gap, 0);
    s->bit[URN_GEN_SEC_SYNC] = plan_end(g);
    push_seg(g, URN_GEN_SEG_PATTERN, sync_len, (uint32_t)sync_pattern);
    s->bit[URN_GEN_SEC_DATA] = plan_end(g);
    push_seg(g, URN_GEN_SEG_DATA, data_bits, 0);
    s->bit[URN_GEN_SEC_END] = plan_end(g);

    /* the gate spans the data at reader 0, the largest delay and the window */
    double t_pre = urn_gen_instant(g, s->bit[URN_GEN_SEC_PREAMBLE]);
    double t_end = urn_gen_instant(g, s->bit[URN_GEN_SEC_END]);
    double max_delay = 0.0;
    for (int r = 0; r < g->num_readers; r++) {
        if (urn_gen_delay_at(g, r, t_end) > max_delay) {
            max_delay = urn_gen_delay_at(g, r, t_end);
        }
    }
    s->beat_rise = (int)floor(t_pre / URN_GEN_LANES) + g->gate_rise;
    s->beat_fall = (int)ceil((t_end + max_delay + 24.0) / URN_GEN_LANES) + g->gate_fall;
    return g->sector_count++;
}

int64_t urn_gen_sector_bit(void *vg, int sector, int what)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (sector < 0 || sector >= g->sector_count || what < 0 || what > URN_GEN_SEC_END) {
        return -1;
    }
    return g->sector[sector].bit[what];
}

int urn_gen_sector_beat(void *vg, int sector, int what)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (sector < 0 || sector >= g->sector_count) {
        return -1;
    }
    if (what == URN_GEN_SEC_RISE) {
        return g->sector[sector].beat_rise;
    }
    if (what == URN_GEN_SEC_FALL) {
        return g->sector[sector].beat_fall;
    }
    int64_t k = urn_gen_sector_bit(g, sector, what);
    return k < 0 ? -1 : (int)floor(urn_gen_instant(g, k) / URN_GEN_LANES);
}

/* ============================================================================
 * Beats
 * ============================================================================
 */

/* response of the filter to e^(-c t) from t = 0 on */
static double ctf_exp_response(const urn_gen_ctf_t *f, double c, double t)
{
    urn_gen_cplx_t dc = cx(0.0, 0.0);
    double y = 0.0;
    for (int i = 0; i < f->pairs; i++) {
        urn_gen_cplx_t e = cx_exp(cx(f->pole[i].re * t, f->pole[i].im * t));
        dc = cx_add(dc, cx_div(f->resid[i], cx(-c - f->pole[i].re, -f->pole[i].im)));
        y += 2.0 * cx_mul(cx_div(f->resid[i], cx(f->pole[i].re + c, f->pole[i].im)), e).re;
    }
    return y + 2.0 * dc.re * exp(-c * t);
}

/* asperity baseline of reader r at sample m, a four-sample rise and a decay */
double urn_gen_ta_value(const urn_gen_t *g, int r, double m)
{
    const urn_gen_ctf_t *f = &g->ctf;
    double v = 0.0;
    for (int i = 0; i < g->ta_count; i++) {
        const urn_gen_ta_t *ta = &g->ta[i];
        double dm = m - (double)ta->beat * URN_GEN_LANES + f->advance;
        if (ta->reader != r || dm < 0.0) {
            continue;
        }
        double a = 1.0 / (ta->tau * URN_GEN_LANES);
        if (f->pairs == 0) {
            v += ta->amp * (exp(-a * dm) - exp(-(a + 0.25) * dm));
        } else {
            v += ta->amp * (ctf_exp_response(f, a, dm) - ctf_exp_response(f, a + 0.25, dm));
        }
    }
    return v;
}

double urn_gen_delay_at(const urn_gen_t *g, int r, double m)
{
    double d = g->delay[r] + g->drift[r] * (m / URN_GEN_LANES) / 1000.0;
    if (g->step[r] != 0.0 && m >= (double)(g->step_beat[r] * URN_GEN_LANES)) {
        d += g->step[r];
    }
    return d;
}

void urn_gen_step(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->beat++;
    plan_catch_up(g);
    if (g->adc_len + URN_GEN_LANES > g->adc_cap) {
        g->adc_cap = g->adc_cap ? 2 * g->adc_cap : 65536;
        for (int r = 0; r < URN_GEN_READERS; r++) {
            g->adc[r] = (int8_t *)realloc(g->adc[r], (size_t)g->adc_cap);
        }
    }

    for (int r = 0; r < g->num_readers; r++) {
        int dead = g->dead_mode[r] != URN_GEN_ALIVE && g->beat >= g->dead_beat[r];
        uint64_t word = 0;
        int overload = 0;
        for (int lane = 0; lane < URN_GEN_LANES; lane++) {
            int64_t m = g->beat * URN_GEN_LANES + lane;
            double x = (double)m + urn_gen_delay_at(g, r, (double)m);
            double v = 0.0;
            if (!dead) {
                v = g->amp * urn_gen_reader_value(g, r, x);
            }
            if (g->sigma != 0.0) {
                v += g->sigma * g->noise_scale[r] * noise_next(g, r);
            }
            v += urn_gen_ta_value(g, r, (double)m);
            for (int i = 0; i < g->offset_count; i++) {
                const urn_gen_offset_t *o = &g->offset[i];
                if (o->reader == r && g->beat >= o->first && g->beat <= o->last) {
                    v += o->lsb;
                }
            }
            long q = lround(v);
            if (q > URN_GEN_ADC_MAX) {
                q = URN_GEN_ADC_MAX;
                overload = 1;
            } else if (q < URN_GEN_ADC_MIN) {
                q = URN_GEN_ADC_MIN;
                overload = 1;
            }
            if (dead && g->dead_mode[r] == URN_GEN_NO_VALID) {
                q = 0;
                overload = 0;
            }
            word |= ((uint64_t)q & 0x3f) << (6 * lane);
            g->adc[r][m] = (int8_t)q;
        }
        g->word[r] = word;
        g->overload[r] = overload;
        g->valid[r] = !(dead && g->dead_mode[r] == URN_GEN_NO_VALID);
    }
    for (int r = g->num_readers; r < URN_GEN_READERS; r++) {
        g->word[r] = 0;
        g->overload[r] = 0;
        g->valid[r] = 0;
        memset(g->adc[r] + g->adc_len, 0, URN_GEN_LANES);
    }
    g->adc_len += URN_GEN_LANES;
}

int64_t urn_gen_beat(void *vg)
{
    return ((urn_gen_t *)vg)->beat;
}

int64_t urn_gen_sample(void *vg, int r)
{
    return (int64_t)((urn_gen_t *)vg)->word[r];
}

int urn_gen_valid(void *vg, int r)
{
    return ((urn_gen_t *)vg)->valid[r];
}

int urn_gen_overload(void *vg, int r)
{
    return ((urn_gen_t *)vg)->overload[r];
}

int urn_gen_gate(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    for (int i = 0; i < g->sector_count; i++) {
        if (g->beat >= g->sector[i].beat_rise && g->beat < g->sector[i].beat_fall) {
            return 1;
        }
    }
    return 0;
}

double urn_gen_delay(void *vg, int r)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    return urn_gen_delay_at(g, r, (double)(g->beat * URN_GEN_LANES));
}

int urn_gen_bits_in_beat(void *vg, int64_t *first)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    double lo = (double)(g->beat * URN_GEN_LANES);
    int64_t k0 = (int64_t)ceil((lo - g->phase) * g->ratio);
    while (urn_gen_instant(g, k0) < lo) {
        k0++;
    }
    while (k0 > 0 && urn_gen_instant(g, k0 - 1) >= lo) {
        k0--;
    }
    int64_t k1 = k0;
    while (urn_gen_instant(g, k1) < lo + URN_GEN_LANES) {
        k1++;
    }
    *first = k0;
    return (int)(k1 - k0);
}

int urn_gen_bit(void *vg, int64_t k)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (k < 0) {
        return 0;
    }
    urn_gen_materialize(g, k);
    return g->track[1].bit[k];
}

/* ============================================================================
 * Recorded samples and ideal interpolation
 * ============================================================================
 */

int urn_gen_adc(void *vg, int r, int64_t m)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    if (r < 0 || r >= URN_GEN_READERS || m < 0 || m >= g->adc_len) {
        return 0;
    }
    return g->adc[r][m];
}

int64_t urn_gen_adc_len(void *vg)
{
    return ((urn_gen_t *)vg)->adc_len;
}

/* sample position m with m + d_r(m) on the instant of bit k */
double urn_gen_reader_instant(void *vg, int r, int64_t k)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    double t = urn_gen_instant(g, k);
    double m = t - urn_gen_delay_at(g, r, t);
    for (int i = 0; i < 3; i++) {
        m = t - urn_gen_delay_at(g, r, m);
    }
    return m;
}

double urn_gen_clean(void *vg, int r, double m)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    return g->amp * urn_gen_reader_value(g, r, m + urn_gen_delay_at(g, r, m));
}

static double bessel_i0(double x)
{
    double sum = 1.0;
    double term = 1.0;
    for (int k = 1; k < 60; k++) {
        term *= (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
        if (term < 1e-17 * sum) {
            break;
        }
    }
    return sum;
}

/* Kaiser window over -1 to 1, tabulated finely enough for linear reads */
#define KAISER_POINTS 16384

static double kaiser(double x)
{
    static double table[KAISER_POINTS + 2];
    static int ready;
    if (!ready) {
        double norm = 1.0 / bessel_i0(URN_GEN_SINC_BETA);
        for (int i = 0; i <= KAISER_POINTS + 1; i++) {
            double u = fmin(1.0, 2.0 * i / KAISER_POINTS - 1.0);
            table[i] = bessel_i0(URN_GEN_SINC_BETA * sqrt(fmax(0.0, 1.0 - u * u))) * norm;
        }
        ready = 1;
    }
    double p = (x + 1.0) * 0.5 * KAISER_POINTS;
    int i = (int)p;
    if (i < 0 || i >= KAISER_POINTS) {
        return i < 0 ? table[0] : table[KAISER_POINTS];
    }
    return table[i] + (p - i) * (table[i + 1] - table[i]);
}

/* Kaiser-windowed sinc over URN_GEN_SINC_TAPS samples; NAN outside the record */
double urn_gen_sinc_interp(const urn_gen_t *g, int r, double m)
{
    const int half = URN_GEN_SINC_TAPS / 2;
    int64_t j0 = (int64_t)floor(m);
    if (j0 - half + 1 < 0 || j0 + half >= g->adc_len) {
        return NAN;
    }
    double mu = m - (double)j0;
    if (mu == 0.0) {
        return g->adc[r][j0];
    }
    double sin_mu = sin(3.141592653589793 * mu);
    double acc = 0.0;
    for (int j = -half + 1; j <= half; j++) {
        double u = mu - j;
        double sinc = ((j & 1) ? -sin_mu : sin_mu) / (3.141592653589793 * u);
        acc += g->adc[r][j0 + j] * sinc * kaiser(u / half);
    }
    return acc;
}

double urn_gen_ideal(void *vg, int r, double m)
{
    return urn_gen_sinc_interp((urn_gen_t *)vg, r, m);
}
