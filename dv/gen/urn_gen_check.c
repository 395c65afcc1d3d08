/* ============================================================================
 * urn_gen_check.c
 * Self-check of the readback generator and the solver
 * ============================================================================
 */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_gen_int.h"

static int failures;

static void check(int cond, const char *what)
{
    printf("%s %s\n", cond ? "ok  " : "FAIL", what);
    if (!cond) {
        failures++;
    }
}

static int lane(int64_t word, int l)
{
    int v = (int)((word >> (6 * l)) & 0x3f);
    return v > 31 ? v - 64 : v;
}

/* ============================================================================
 * Checks
 * ============================================================================
 */

static void check_determinism(void)
{
    void *a = urn_gen_create(3, 5);
    void *b = urn_gen_create(3, 5);
    int same = 1;
    for (int i = 0; i < 2; i++) {
        void *g = i ? b : a;
        urn_gen_set_channel(g, 0.83, 1.1, URN_GEN_ERF);
        urn_gen_set_noise(g, 1.5, 0.05);
        urn_gen_set_reader(g, 1, 17.3, 2.0, 0.1, 0.9, 0.2);
        urn_gen_add_sector(g, 16, 160, 0x5a5a5, 20, 2000);
    }
    for (int beat = 0; beat < 3000; beat++) {
        urn_gen_step(a);
        urn_gen_step(b);
        for (int r = 0; r < 3; r++) {
            same &= urn_gen_sample(a, r) == urn_gen_sample(b, r);
        }
    }
    check(same, "same seed and calls give the same samples");
    urn_gen_free(a);
    urn_gen_free(b);
}

/* an integer delay shifts the samples exactly when there is no noise */
static void check_delay(void)
{
    void *g = urn_gen_create(2, 9);
    int hist[2][4096];
    int ok = 1;
    urn_gen_set_channel(g, 0.61, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    urn_gen_set_reader(g, 1, 13.0, 0.0, 0.0, 1.0, 0.0);
    for (int beat = 0; beat < 512; beat++) {
        urn_gen_step(g);
        for (int l = 0; l < 8; l++) {
            hist[0][8 * beat + l] = lane(urn_gen_sample(g, 0), l);
            hist[1][8 * beat + l] = lane(urn_gen_sample(g, 1), l);
        }
    }
    for (int m = 200; m < 4096; m++) {
        ok &= hist[1][m - 13] == hist[0][m];
    }
    check(ok, "reader with 13 samples of delay leads reader 0 by 13 samples");
    urn_gen_free(g);
}

/* the preamble repeats every four bits */
static void check_preamble(void)
{
    void *g = urn_gen_create(1, 3);
    int s, first, last, ok = 1, cnt = 0;
    int x[8192];
    urn_gen_set_channel(g, 0.5, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    s = urn_gen_add_sector(g, 16, 160, 0xabcde, 20, 100);
    for (int beat = 0; beat < 1024; beat++) {
        urn_gen_step(g);
        for (int l = 0; l < 8; l++) {
            x[8 * beat + l] = lane(urn_gen_sample(g, 0), l);
        }
    }
    first = (int)ceil(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_PREAMBLE))) + 40;
    last = (int)floor(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_SYNC))) - 40;
    for (int m = first; m + 8 < last; m++) {
        ok &= x[m] == x[m + 8];
        cnt++;
    }
    check(ok && cnt > 100, "preamble at half the sample rate repeats every 8 samples");
    check(urn_gen_sector_beat(g, s, URN_GEN_SEC_RISE) == (int)floor(urn_gen_instant(g, urn_gen_sector_bit(g, s, URN_GEN_SEC_PREAMBLE)) / 8.0),
          "read gate rises on the beat of the first preamble bit");
    urn_gen_free(g);
}

static void check_clip(void)
{
    void *g = urn_gen_create(1, 4);
    int ovl = 0, inrange = 1;
    urn_gen_set_channel(g, 0.7, 1.0, URN_GEN_ERF);
    urn_gen_set_amplitude(g, 60.0);
    for (int beat = 0; beat < 256; beat++) {
        urn_gen_step(g);
        ovl += urn_gen_overload(g, 0);
        for (int l = 0; l < 8; l++) {
            int v = lane(urn_gen_sample(g, 0), l);
            inrange &= v >= -32 && v <= 31;
        }
    }
    check(ovl > 0 && inrange, "clipped samples stay in range and raise overload");
    urn_gen_free(g);
}

/* MSE falls with SNR and with the target length */
static void check_solver(void)
{
    void *g = urn_gen_create(3, 8);
    double clean, noisy, l3, l5;
    urn_gen_set_channel(g, 0.7, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.0, 0.0);
    clean = urn_gen_solve(g, 16, 5, 6000);
    urn_gen_set_noise(g, 3.0, 0.0);
    noisy = urn_gen_solve(g, 16, 5, 6000);
    l5 = noisy;
    l3 = urn_gen_solve(g, 16, 3, 6000);
    printf("     solver MSE: clean %.2f dB, noisy %.2f dB (L3 %.2f dB)\n", 10 * log10(clean),
           10 * log10(noisy), 10 * log10(l3));
    check(10 * log10(clean) < -25.0, "solver MSE under -25 dB without noise");
    check(noisy > clean, "noise raises the solver MSE");
    check(l5 <= l3 + 1e-9, "a 5-tap target does no worse than a 3-tap target");
    check(urn_gen_solve_target(g, 0) == 1.0, "target is monic");
    urn_gen_free(g);
}

/* ============================================================================
 * Analog low-pass
 * ============================================================================
 */

#define OVER     16
#define FFT_LEN  65536

static void fft(double *re, double *im, int n)
{
    for (int i = 1, j = 0; i < n; i++) {
        int bit = n >> 1;
        for (; j & bit; bit >>= 1) {
            j ^= bit;
        }
        j ^= bit;
        if (i < j) {
            double t = re[i];
            re[i] = re[j];
            re[j] = t;
            t = im[i];
            im[i] = im[j];
            im[j] = t;
        }
    }
    for (int len = 2; len <= n; len <<= 1) {
        double ang = -6.283185307179586 / len;
        for (int i = 0; i < n; i += len) {
            for (int k = 0; k < len / 2; k++) {
                double wr = cos(ang * k), wi = sin(ang * k);
                double *ar = re + i + k, *ai = im + i + k;
                double *br = re + i + k + len / 2, *bi = im + i + k + len / 2;
                double tr = *br * wr - *bi * wi;
                double ti = *br * wi + *bi * wr;
                *br = *ar - tr;
                *bi = *ai - ti;
                *ar += tr;
                *ai += ti;
            }
        }
    }
}

/* power spectrum of reader 0's noiseless readback, OVER points a sample */
static void clean_spectrum(void *g, double *pw)
{
    double *re = (double *)malloc(sizeof(double) * FFT_LEN);
    double *im = (double *)calloc(FFT_LEN, sizeof(double));
    for (int i = 0; i < FFT_LEN; i++) {
        double x = 2.0 * 3.141592653589793 * i / FFT_LEN;
        double win = 0.35875 - 0.48829 * cos(x) + 0.14128 * cos(2 * x) - 0.01168 * cos(3 * x);
        re[i] = win * urn_gen_clean(g, 0, 600.0 + (double)i / OVER);
    }
    fft(re, im, FFT_LEN);
    for (int i = 0; i <= FFT_LEN / 2; i++) {
        pw[i] = re[i] * re[i] + im[i] * im[i];
    }
    free(re);
    free(im);
}

/* mean power over a band, bins of 1 / (FFT_LEN / OVER) cycles per sample */
static double band(const double *pw, double f0, double f1)
{
    int i0 = (int)(f0 * FFT_LEN / OVER), i1 = (int)(f1 * FFT_LEN / OVER);
    double sum = 0.0;
    for (int i = i0; i <= i1 && i <= FFT_LEN / 2; i++) {
        sum += pw[i];
    }
    return sum / (i1 - i0 + 1);
}

static void check_filter(void)
{
    const double rates[3] = {0.396, 0.70, 0.9797};
    const double probe[5] = {0.05, 0.15, 0.30, 0.37, 0.50};
    double *on = (double *)malloc(sizeof(double) * (FFT_LEN / 2 + 1));
    double *off = (double *)malloc(sizeof(double) * (FFT_LEN / 2 + 1));
    char what[160];
    for (int i = 0; i < 3; i++) {
        void *g = urn_gen_create(1, 21);
        void *h = urn_gen_create(1, 21);
        urn_gen_set_channel(g, rates[i], 1.0, URN_GEN_LORENTZ);
        urn_gen_set_channel(h, rates[i], 1.0, URN_GEN_LORENTZ);
        urn_gen_set_filter(h, 0, 0.0, 0.0);
        clean_spectrum(g, on);
        clean_spectrum(h, off);
        double fc = urn_gen_filter_cutoff(g);

        /* measured gain against the Butterworth magnitude */
        double worst = 0.0;
        for (int k = 0; k < 5; k++) {
            double f = probe[k] * fc / 0.37;
            double got = 10.0 * log10(band(on, f - 0.002, f + 0.002) / band(off, f - 0.002, f + 0.002));
            double want = urn_gen_filter_db(g, f);
            worst = fmax(worst, fabs(got - want) * (want > -3.5 ? 1.0 : 0.2));
        }
        snprintf(what, sizeof(what),
                 "filter at %.4f: cutoff %.3f, gain of an 8th-order Butterworth within 0.1 dB to "
                 "the cutoff and 0.5 dB beyond (worst %.3f of the limit)", rates[i], fc, worst / 0.1);
        check(worst < 0.1, what);

        /* power above half the sample rate against the power below */
        double lo = band(on, 0.001, 0.5) * (0.5 - 0.001);
        double hi = band(on, 0.5, OVER / 2.0 - 0.01) * (OVER / 2.0 - 0.51);
        double nyq = urn_gen_filter_db(g, 0.5);
        snprintf(what, sizeof(what),
                 "filter at %.4f: content above half the sample rate %.1f dB, gain there %.1f dB",
                 rates[i], 10.0 * log10(hi / lo), nyq);
        check(10.0 * log10(hi / lo) < -30.0, what);
        snprintf(what, sizeof(what), "filter at %.4f: passband to a quarter of the baud rate flat "
                 "within 0.01 dB (%.4f dB)", rates[i], urn_gen_filter_db(g, 0.25 * rates[i]));
        check(urn_gen_filter_db(g, 0.25 * rates[i]) > -0.01, what);
        urn_gen_free(g);
        urn_gen_free(h);
    }
    free(on);
    free(off);
}

/* the filtered asperity keeps its slow decay and rounds off its rise */
static void check_filter_ta(void)
{
    void *g = urn_gen_create(1, 33);
    void *h = urn_gen_create(1, 33);
    urn_gen_set_channel(g, 0.70, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_channel(h, 0.70, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_filter(h, 0, 0.0, 0.0);
    urn_gen_add_ta(g, 0, 10, 28.0, 6.0);
    urn_gen_add_ta(h, 0, 10, 28.0, 6.0);
    urn_gen_ctf_update((urn_gen_t *)g);
    urn_gen_ctf_update((urn_gen_t *)h);
    double tail = 0.0, peak_f = 0.0, peak_u = 0.0, before = 0.0;
    for (int m = 0; m < 400; m++) {
        double f = urn_gen_ta_value((urn_gen_t *)g, 0, m);
        double u = urn_gen_ta_value((urn_gen_t *)h, 0, m);
        if (m >= 120) {
            tail = fmax(tail, fabs(f - u) / u);
        }
        if (m < 75) {
            before = fmax(before, fabs(f));
        }
        peak_f = fmax(peak_f, f);
        peak_u = fmax(peak_u, u);
    }
    char what[160];
    snprintf(what, sizeof(what), "filtered asperity: decay within %.4f%% of the unfiltered one "
             "after 40 samples, peak %.2f against %.2f LSB", 100.0 * tail, peak_f, peak_u);
    check(tail < 0.001 && before < 1e-9 && peak_f < peak_u && peak_f > 0.9 * peak_u, what);
    urn_gen_free(g);
    urn_gen_free(h);
}

/* white noise of unit density comes out with the filter's noise bandwidth */
static void check_filter_noise(void)
{
    void *g = urn_gen_create(1, 31);
    urn_gen_set_channel(g, 0.70, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 0.0);
    urn_gen_set_noise(g, 8.0, 0.0);
    double acc[3] = {0.0, 0.0, 0.0};
    int n = 0;
    int prev[2] = {0, 0};
    for (int beat = 0; beat < 20000; beat++) {
        urn_gen_step(g);
        for (int l = 0; l < 8; l++) {
            int v = lane(urn_gen_sample(g, 0), l);
            acc[0] += (double)v * v;
            acc[1] += (double)v * prev[0];
            acc[2] += (double)v * prev[1];
            prev[1] = prev[0];
            prev[0] = v;
            n++;
        }
    }
    double var = acc[0] / n - 1.0 / 12.0;
    double want = 64.0 * urn_gen_filter_noise_rms(g) * urn_gen_filter_noise_rms(g);
    double rho1 = acc[1] / acc[0];
    double fc = urn_gen_filter_cutoff(g), num = 0.0, den = 0.0;
    for (double f = 0.00005; f < 20.0 * fc; f += 0.0001) {
        double h2 = 1.0 / (1.0 + pow(f / fc, 16.0));
        num += h2 * cos(6.283185307179586 * f);
        den += h2;
    }
    double rho_want = (num * want / den) / (var + 1.0 / 12.0);
    char what[160];
    snprintf(what, sizeof(what), "filtered noise variance %.2f LSB^2 against %.2f, lag-1 "
             "correlation %.3f against %.3f", var, want, rho1, rho_want);
    check(fabs(var / want - 1.0) < 0.03 && fabs(rho1 - rho_want) < 0.02, what);
    urn_gen_free(g);
}

/* reference windowed sinc, written out apart from the generator's */
static double ref_kernel(double u)
{
    double x = u / (URN_GEN_SINC_TAPS / 2);
    double z = URN_GEN_SINC_BETA * sqrt(fmax(0.0, 1.0 - x * x));
    double t = 1.0, s = 1.0, t0 = 1.0, s0 = 1.0;
    for (int k = 1; k < 60; k++) {
        t *= (z / (2.0 * k)) * (z / (2.0 * k));
        s += t;
        t0 *= (URN_GEN_SINC_BETA / (2.0 * k)) * (URN_GEN_SINC_BETA / (2.0 * k));
        s0 += t0;
    }
    double sinc = u == 0.0 ? 1.0 : sin(3.141592653589793 * u) / (3.141592653589793 * u);
    return sinc * s / s0;
}

static double ref_interp(const double *x, double m)
{
    int64_t j0 = (int64_t)floor(m);
    double acc = 0.0;
    for (int j = -URN_GEN_SINC_TAPS / 2 + 1; j <= URN_GEN_SINC_TAPS / 2; j++) {
        acc += x[j0 + j] * ref_kernel(m - (double)(j0 + j));
    }
    return acc;
}

static double tones(double m)
{
    const double freq[6] = {0.05, 0.13, 0.21, 0.29, 0.37, 0.45};
    double v = 0.0;
    for (int k = 0; k < 6; k++) {
        v += 16.0 * cos(6.283185307179586 * freq[k] * m + k);
    }
    return v;
}

/* the windowed sinc on tones up to 0.45 cycles per sample, then on the
 * filtered readback, whose residue above half the sample rate folds back */
static void check_ideal_interp(void)
{
    void *g = urn_gen_create(1, 41);
    urn_gen_t *gi = (urn_gen_t *)g;
    urn_gen_set_channel(g, 0.9797, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    for (int beat = 0; beat < 800; beat++) {
        urn_gen_step(g);
    }
    double *tone = (double *)malloc(sizeof(double) * (size_t)gi->adc_len);
    double *keep = (double *)malloc(sizeof(double) * (size_t)gi->adc_len);
    double *adc = (double *)malloc(sizeof(double) * (size_t)gi->adc_len);
    for (int64_t m = 0; m < gi->adc_len; m++) {
        tone[m] = tones((double)m);
        keep[m] = urn_gen_clean(g, 0, (double)m);
        adc[m] = gi->adc[0][m];
    }
    double et = 0.0, st = 0.0, er = 0.0, sr = 0.0, diff = 0.0;
    for (int i = 0; i < 4000; i++) {
        double m = 200.0 + i * 1.37;
        double e = ref_interp(tone, m) - tones(m);
        et += e * e;
        st += tones(m) * tones(m);
        e = ref_interp(keep, m) - urn_gen_clean(g, 0, m);
        er += e * e;
        sr += keep[(int64_t)m] * keep[(int64_t)m];
        diff = fmax(diff, fabs(ref_interp(adc, m) - urn_gen_ideal(g, 0, m)));
    }
    char what[160];
    snprintf(what, sizeof(what), "64-tap Kaiser sinc on tones to 0.45 cycles per sample: error "
             "%.1f dB", 10.0 * log10(et / st));
    check(10.0 * log10(et / st) < -55.0, what);
    snprintf(what, sizeof(what), "readback at 0.9797 rebuilt from its samples: error %.1f dB, "
             "the folded residue above half the sample rate", 10.0 * log10(er / sr));
    check(10.0 * log10(er / sr) < -30.0, what);
    snprintf(what, sizeof(what), "solver's interpolation equals the reference sinc on the ADC "
             "record within %.1e LSB", diff);
    check(diff < 1e-6, what);
    free(tone);
    free(keep);
    free(adc);
    urn_gen_free(g);
}

/* ============================================================================
 * Solver on a known channel, and its MSE reached on fresh data
 * ============================================================================
 */

/* Three readers each see a[k] * A + n_r at integer instants, so the MMSE is
 * s / (R A^2 + s) with s the noise and quantization variance. */
static void check_solver_known(void)
{
    const int nr = 3, nbits = 40000;
    const double A = 8.0, sigma = 2.0;
    void *g = urn_gen_create(nr, 51);
    urn_gen_t *gi = (urn_gen_t *)g;
    uint64_t rng = 77;
    urn_gen_set_channel(g, 1.0, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_filter(g, 0, 0.0, 0.0);
    urn_gen_materialize(gi, nbits + 400);
    int64_t m0 = (int64_t)gi->phase;
    gi->adc_len = m0 + nbits + 400;
    for (int r = 0; r < nr; r++) {
        gi->adc[r] = (int8_t *)calloc((size_t)gi->adc_len, 1);
        for (int64_t k = -m0; k < nbits + 400; k++) {
            double v = A * (gi->track[1].bit[k] ? 1.0 : -1.0) + sigma * urn_gen_gauss(&rng);
            gi->adc[r][m0 + k] = (int8_t)lround(fmax(-32.0, fmin(31.0, v)));
        }
    }
    double s = sigma * sigma + 1.0 / 12.0;
    double want = s / (nr * A * A + s);
    double got = urn_gen_solve_bits(g, 200, nbits, 16, 3);
    char what[160];
    snprintf(what, sizeof(what), "solver on a known channel: %.3f dB against %.3f dB",
             10.0 * log10(got), 10.0 * log10(want));
    check(fabs(10.0 * log10(got / want)) < 0.1, what);
    check(urn_gen_solve_centre(g) >= 4 && fabs(urn_gen_solve_target(g, 1)) < 0.02,
          "known channel: no target tail, main tap on one sample");
    urn_gen_free(g);
}

/* residual of the solver's combiner and target on another span of bits */
static double apply_solution(void *g, int64_t first, int nbits)
{
    urn_gen_t *gi = (urn_gen_t *)g;
    const urn_gen_solution_t *s = &gi->solution;
    double err = 0.0;
    for (int64_t k = first; k < first + nbits; k++) {
        double y = 0.0;
        for (int r = 0; r < gi->num_readers; r++) {
            for (int j = 0; j < s->taps; j++) {
                int64_t kk = k + s->centre - j;
                y += s->coef[r][j] * urn_gen_ideal(g, r, urn_gen_reader_instant(g, r, kk));
            }
        }
        for (int t = 0; t < s->target_len; t++) {
            y -= s->target[t] * (urn_gen_bit(g, k - t) ? 1.0 : -1.0);
        }
        err += y * y;
    }
    return err / nbits;
}

static void check_solver_reach(void)
{
    const double rates[3] = {0.40, 0.70, 0.9797};
    for (int i = 0; i < 3; i++) {
        void *g = urn_gen_create(3, 61 + i);
        urn_gen_set_channel(g, rates[i], 1.0, URN_GEN_LORENTZ);
        urn_gen_set_amplitude(g, 18.0);
        urn_gen_set_noise(g, 0.8, 0.02);
        urn_gen_set_reader(g, 1, 18.4, 0.0, 0.04, 0.95, 0.14);
        urn_gen_set_reader(g, 2, 35.1, 0.0, 0.22, 0.90, 0.04);
        int s = urn_gen_add_sector(g, 16, 160, 0x5a5a5, 20, 60000);
        int fall = urn_gen_sector_beat(g, s, URN_GEN_SEC_FALL);
        while (urn_gen_beat(g) < fall + 40) {
            urn_gen_step(g);
        }
        int64_t data = urn_gen_sector_bit(g, s, URN_GEN_SEC_DATA);
        double fit = urn_gen_solve_bits(g, data + 100, 30000, 16, 3);
        double fresh = apply_solution(g, data + 30200, 29000);
        char what[160];
        snprintf(what, sizeof(what), "solver at %.4f: %.2f dB fitted, %.2f dB with its taps on "
                 "fresh bits", rates[i], 10.0 * log10(fit), 10.0 * log10(fresh));
        check(10.0 * log10(fresh / fit) < 0.1, what);
        double sec = urn_gen_solve_sector(g, s, 16, 3);
        snprintf(what, sizeof(what), "solver at %.4f: second half of the sector %.2f dB",
                 rates[i], 10.0 * log10(sec));
        check(sec > 0.0 && fabs(10.0 * log10(sec / fit)) < 0.3, what);
        urn_gen_free(g);
    }
}

/* ============================================================================
 * Drifting skew
 * ============================================================================
 */

/* fractional lag of reader 1 behind reader 0 over a span, by a search in
 * steps of 0.05 then 0.01 sample on the squared difference of reader 1 and
 * interpolated reader 0 */
static double lag_at(void *g, int64_t m0, int len, double guess)
{
    double best = 0.0;
    double centre = floor(guess * 20.0 + 0.5) / 20.0;
    for (int pass = 0; pass < 2; pass++) {
        double step = pass ? 0.01 : 0.05;
        double lo = 1e30;
        for (int k = -10; k <= 10; k++) {
            double d = centre + k * step, c = 0.0;
            for (int64_t m = m0; m < m0 + len; m++) {
                double e = urn_gen_adc(g, 1, m) - urn_gen_ideal(g, 0, (double)m + d);
                c += e * e;
            }
            if (c < lo) {
                lo = c;
                best = d;
            }
        }
        centre = best;
    }
    return best;
}

static void check_drift(void)
{
    void *g = urn_gen_create(2, 71);
    const double drift = 0.25;
    urn_gen_set_channel(g, 0.9797, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_noise(g, 0.0, 0.0);
    urn_gen_set_amplitude(g, 24.0);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    urn_gen_set_reader(g, 1, 7.6, drift, 0.0, 1.0, 0.0);
    int s = urn_gen_add_sector(g, 16, 160, 0x5a5a5, 20, 65536);
    int fall = urn_gen_sector_beat(g, s, URN_GEN_SEC_FALL);
    while (urn_gen_beat(g) < fall) {
        urn_gen_step(g);
    }
    int rise = urn_gen_sector_beat(g, s, URN_GEN_SEC_RISE);
    double first = lag_at(g, 8 * (int64_t)rise + 400, 2000, 7.6 + drift * rise / 1000.0);
    double last = lag_at(g, 8 * (int64_t)fall - 2400, 2000, 7.6 + drift * (fall - 300) / 1000.0);
    double want = drift * ((8.0 * fall - 1400.0) - (8.0 * rise + 1400.0)) / 8000.0;
    char what[160];
    snprintf(what, sizeof(what), "drift %.2f samples per 1000 beats: lag moves %.3f over the "
             "64 kbit sector at 0.9797, expected %.3f, from %.2f to %.2f", drift, last - first,
             want, first, last);
    check(fabs(last - first - want) < 0.03 && floor(first) != floor(last), what);
    check(fabs(urn_gen_delay(g, 1) - (7.6 + drift * urn_gen_beat(g) / 1000.0)) < 1e-9,
          "reported delay follows the drift");
    urn_gen_free(g);
}

/* a reader with a PW50 of its own reads exactly what a channel of that PW50
 * gives it, and the other readers keep the channel's */
static void check_reader_pw50(void)
{
    void *g[3];
    double pw50[3] = {1.0, 1.18, 1.0};
    for (int i = 0; i < 3; i++) {
        g[i] = urn_gen_create(2, 83);
        urn_gen_set_channel(g[i], 0.7, pw50[i], URN_GEN_LORENTZ);
        urn_gen_set_noise(g[i], 0.0, 0.0);
        urn_gen_set_reader(g[i], 1, 5.3, 0.0, 0.1, 0.9, 0.2);
        urn_gen_add_sector(g[i], 16, 160, 0x5a5a5, 20, 2000);
    }
    urn_gen_set_reader_pw50(g[2], 1, 1.18);
    int same0 = 1;
    int same1 = 1;
    int differ = 0;
    for (int beat = 0; beat < 400; beat++) {
        for (int i = 0; i < 3; i++) {
            urn_gen_step(g[i]);
        }
        same0 &= urn_gen_sample(g[2], 0) == urn_gen_sample(g[0], 0);
        same1 &= urn_gen_sample(g[2], 1) == urn_gen_sample(g[1], 1);
        differ |= urn_gen_sample(g[2], 1) != urn_gen_sample(g[0], 1);
    }
    check(same0 && same1 && differ, "a reader PW50 of 1.18 bit gives that reader the samples of a "
          "1.18 bit channel and leaves reader 0 at 1.0 bit");
    for (int i = 0; i < 3; i++) {
        urn_gen_free(g[i]);
    }
}

/* centre over side power of the readback, measured on the noiseless tracks */
static void check_reader_sir(void)
{
    void *g = urn_gen_create(3, 89);
    urn_gen_t *s = (urn_gen_t *)g;
    double want[3] = {0.0, 10.0, 20.0};
    urn_gen_set_channel(g, 0.7, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.3, 0.8, 0.1);
    urn_gen_set_reader(g, 1, 0.0, 0.0, 0.0, 1.0, 0.0);
    urn_gen_set_reader(g, 2, 0.0, 0.0, 0.05, 0.85, 0.15);
    for (int r = 0; r < 3; r++) {
        urn_gen_set_reader_sir(g, r, want[r]);
    }
    urn_gen_add_sector(g, 0, 0, 0, 0, 20000);
    int ok = fabs(s->weight[0][0] / s->weight[0][2] - 3.0) < 1e-12 &&
             fabs(s->weight[2][2] / s->weight[2][0] - 3.0) < 1e-12 &&
             fabs(s->weight[1][0] - s->weight[1][2]) < 1e-12;
    for (int r = 0; r < 3; r++) {
        double pc = 0.0, ps = 0.0;
        for (int m = 2000; m < 12000; m++) {
            double c = s->weight[r][1] * urn_gen_track_value(s, 1, m);
            double v = s->weight[r][0] * urn_gen_track_value(s, 0, m) +
                       s->weight[r][2] * urn_gen_track_value(s, 2, m);
            pc += c * c;
            ps += v * v;
        }
        char what[120];
        snprintf(what, sizeof(what), "reader %d signal to interference %.2f dB, set %.1f dB", r,
                 10.0 * log10(pc / ps), want[r]);
        check(ok && fabs(10.0 * log10(pc / ps) - want[r]) < 0.3, what);
    }
    urn_gen_free(g);
}

/* a delay step: the samples before it are those of the old delay and the
 * samples after it those of the new one */
static void check_delay_step(void)
{
    void *g[3];
    double d[3] = {7.0, 9.3, 7.0};
    for (int i = 0; i < 3; i++) {
        g[i] = urn_gen_create(2, 97);
        urn_gen_set_channel(g[i], 0.7, 1.0, URN_GEN_LORENTZ);
        urn_gen_set_noise(g[i], 0.0, 0.0);
        urn_gen_set_reader(g[i], 1, d[i], 0.0, 0.1, 0.9, 0.2);
        urn_gen_add_sector(g[i], 16, 160, 0x5a5a5, 20, 2000);
    }
    urn_gen_set_delay_step(g[2], 1, 300, 2.3);
    int before = 1;
    int after = 1;
    int reported = 1;
    for (int beat = 0; beat < 500; beat++) {
        for (int i = 0; i < 3; i++) {
            urn_gen_step(g[i]);
        }
        if (beat < 300) {
            before &= urn_gen_sample(g[2], 1) == urn_gen_sample(g[0], 1);
        } else {
            after &= urn_gen_sample(g[2], 1) == urn_gen_sample(g[1], 1);
        }
        reported &= fabs(urn_gen_delay(g[2], 1) - (beat < 300 ? 7.0 : 9.3)) < 1e-12;
    }
    check(before && after && reported, "a delay step of 2.3 samples on beat 300 switches reader 1 "
          "from the samples of delay 7.0 to those of delay 9.3");
    for (int i = 0; i < 3; i++) {
        urn_gen_free(g[i]);
    }
}

/* An adjacent-track preamble on reader 1 alone: its tone has the set weight
 * and the drawn phase against the centre track's preamble, it is gone in the
 * data, and with a weight of zero every sample is that of a plain generator. */
static void check_side_preamble(void)
{
    const double weight = 0.5;
    const double ratio = 0.7;
    void *g = urn_gen_create(2, 61);
    urn_gen_t *s = (urn_gen_t *)g;
    urn_gen_set_channel(g, ratio, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_reader(g, 0, 0.0, 0.0, 0.0, 1.0, 0.0);
    urn_gen_set_reader(g, 1, 0.0, 0.0, 0.0, 0.0, 0.0);
    urn_gen_set_side_preamble(g, 1, weight);
    int sec[3];
    for (int i = 0; i < 3; i++) {
        urn_gen_add_gap(g, 300);
        sec[i] = urn_gen_add_sector(g, 16, 160, 0x5a5a5, 20, 1000);
    }
    int ok = 1;
    double worst_gain = 0.0, worst_phase = 0.0, data_peak = 0.0;
    for (int i = 0; i < 3; i++) {
        int64_t k0 = urn_gen_sector_bit(g, sec[i], URN_GEN_SEC_PREAMBLE) + 40;
        int64_t k1 = k0 + 80;
        double re[2] = {0.0, 0.0}, im[2] = {0.0, 0.0};
        for (double m = urn_gen_instant(g, k0); m < urn_gen_instant(g, k1); m += 0.25) {
            double a = -6.283185307179586 * (m - urn_gen_instant(g, 0)) * ratio / 4.0;
            for (int r = 0; r < 2; r++) {
                double v = urn_gen_reader_value(s, r, m);
                re[r] += v * cos(a);
                im[r] += v * sin(a);
            }
        }
        double gain = sqrt((re[1] * re[1] + im[1] * im[1]) / (re[0] * re[0] + im[0] * im[0]));
        double lag = -atan2(im[1] * re[0] - re[1] * im[0], re[1] * re[0] + im[1] * im[0]) /
                     6.283185307179586 * 4.0;
        double want = urn_gen_side_phase(g, sec[i]);
        double e = fmod(lag - want + 12.0, 4.0);
        e = e > 2.0 ? e - 4.0 : e;
        worst_gain = fmax(worst_gain, fabs(gain / weight - 1.0));
        worst_phase = fmax(worst_phase, fabs(e));
        int64_t d0 = urn_gen_sector_bit(g, sec[i], URN_GEN_SEC_DATA) + 60;
        for (double m = urn_gen_instant(g, d0); m < urn_gen_instant(g, d0 + 600); m += 1.0) {
            data_peak = fmax(data_peak, fabs(urn_gen_reader_value(s, 1, m)));
        }
    }
    ok = worst_gain < 0.01 && worst_phase < 0.01 && data_peak < 1e-9;
    ok &= urn_gen_side_phase(g, sec[0]) != urn_gen_side_phase(g, sec[1]);
    char what[160];
    snprintf(what, sizeof(what),
             "adjacent-track preamble on reader 1: weight within %.4f, phase within %.4f bit "
             "of the drawn one, %.1e in the data", worst_gain, worst_phase, data_peak);
    check(ok, what);
    urn_gen_free(g);

    void *a = urn_gen_create(3, 67);
    void *b = urn_gen_create(3, 67);
    urn_gen_set_side_preamble(b, 2, 0.0);
    for (int i = 0; i < 2; i++) {
        urn_gen_add_sector(a, 16, 160, 0x5a5a5, 20, 1500);
        urn_gen_add_sector(b, 16, 160, 0x5a5a5, 20, 1500);
    }
    int same = 1;
    for (int beat = 0; beat < 800; beat++) {
        urn_gen_step(a);
        urn_gen_step(b);
        for (int r = 0; r < 3; r++) {
            same &= urn_gen_sample(a, r) == urn_gen_sample(b, r);
        }
    }
    check(same, "an adjacent-track preamble of weight zero leaves every sample as it was");
    urn_gen_free(a);
    urn_gen_free(b);
}

int main(void)
{
    check_determinism();
    check_delay();
    check_preamble();
    check_clip();
    check_solver();
    check_filter();
    check_filter_noise();
    check_filter_ta();
    check_ideal_interp();
    check_solver_known();
    check_solver_reach();
    check_drift();
    check_reader_pw50();
    check_reader_sir();
    check_delay_step();
    check_side_preamble();
    printf("%s urn_gen_check: %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
