/* ============================================================================
 * urn_side.c
 * Adjacent-track preamble against a reader delay
 * ============================================================================
 */

#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"

#define READERS_MAX    3
#define LEAD_BITS      16
#define PREAMBLE_BITS  160
#define SYNC_PATTERN   0x000b4c73
#define SYNC_LEN       20
#define DATA_BITS      512
#define AMP            18.0
#define SIGMA          0.8
#define JITTER         0.02
#define PW50           1.0
#define SIDE_WEIGHT    0.3
#define CTF_ORDER      8
#define CTF_CUTOFF     0.5
#define CTF_CAP        0.37
#define SEED_BASE      91
#define ZONES          8
#define SAMPLES_MAX    512
#define FIT_SPAN       1.0
#define FIT_STEPS      2000

static const double PI = 3.14159265358979323846;

/* the zones of the align test: two rates by four delay sets */
static const double rate_nominal[2] = {0.97, 0.40};
static const double rate_offset[2] = {0.01, -0.01};
static const double delay_set[4][READERS_MAX] = {
    {0.0, 47.6, 23.3},
    {0.0, 11.2, 36.9},
    {0.0, 30.4, 4.7},
    {0.0, 15.8, 27.1}
};

typedef struct {
    int    count;
    double x[SAMPLES_MAX];      /* readback at the window samples */
    double bit[SAMPLES_MAX];    /* nominal bit position from the sector start */
} window_t;

typedef struct {
    double complex whole;
    double complex sub[3];
} phasors_t;

/* ============================================================================
 * Channel of the top-level tests
 * ============================================================================
 */

/* preamble_only keeps the centre track alone: no side tracks of random bits,
 * no noise and no jitter */
static void *make_gen(int readers, int zone, int set, double side, int preamble_only)
{
    int rate = (zone - 1) / 4;
    double ratio = rate_nominal[rate] * (1.0 + rate_offset[rate]);
    void *g = urn_gen_create(readers, SEED_BASE + zone);
    urn_gen_set_channel(g, ratio, PW50, 0);
    urn_gen_set_amplitude(g, AMP);
    urn_gen_set_noise(g, preamble_only ? 0.0 : SIGMA, preamble_only ? 0.0 : JITTER);
    urn_gen_set_filter(g, CTF_ORDER, CTF_CUTOFF, CTF_CAP);
    for (int r = 0; r < readers; r++) {
        double w_side = 0.06 + 0.08 * r;
        double w_left = r == 1 ? 0.04 : w_side;
        double w_right = r == 1 ? w_side : 0.04;
        if (preamble_only) {
            w_left = 0.0;
            w_right = 0.0;
        }
        urn_gen_set_reader(g, r, delay_set[set][r], 0.0, w_left, 1.0 - 0.05 * r, w_right);
    }
    urn_gen_set_side_preamble(g, readers - 1, side);
    urn_gen_add_sector(g, LEAD_BITS, PREAMBLE_BITS, SYNC_PATTERN, SYNC_LEN, DATA_BITS);
    return g;
}

/* ============================================================================
 * Acquisition window
 * ============================================================================
 */

/* raw samples from the sector-start beat up to nominal bit 3 S */
static void window_of(void *g, int r, double nominal, int noisy, window_t *w)
{
    int span = nominal >= 0.79 ? 32 : 35;
    int64_t first = 8 * (int64_t)urn_gen_sector_beat(g, 0, URN_GEN_SEC_RISE);
    w->count = 0;
    if (noisy) {
        while (urn_gen_beat(g) < first / 8 + 48) {
            urn_gen_step(g);
        }
    }
    for (int i = 0; i < SAMPLES_MAX; i++) {
        double bit = i * nominal;
        if (bit >= 3.0 * span) {
            break;
        }
        w->bit[i] = bit;
        w->x[i] = noisy ? (double)urn_gen_adc(g, r, first + i) : urn_gen_clean(g, r, first + i);
        w->count++;
    }
}

/* tapered correlation at the preamble frequency, per sub-window and whole */
static phasors_t correlate(const window_t *w, int span)
{
    phasors_t p;
    memset(&p, 0, sizeof(p));
    for (int i = 0; i < w->count; i++) {
        int k = (int)floor(w->bit[i] / span);
        double pos = w->bit[i] / span - k;
        double taper = pow(sin(PI * pos), 2.0);
        double theta = 2.0 * PI * w->bit[i] / 4.0;
        double complex v = w->x[i] * taper * cexp(-I * theta);
        p.sub[k] += v;
        p.whole += v;
    }
    return p;
}

/* phase in bits of a preamble period */
static double bits_of(double complex z)
{
    return 4.0 * carg(z) / (2.0 * PI);
}

/* ============================================================================
 * Best delayed and scaled copy of the reader's own preamble
 * ============================================================================
 */

/* least-squares gain at each trial shift of the centre-track readback, the
 * shift with the least residual kept */
static void fit_delay(void *own, int r, const window_t *seen, int64_t first,
                      double *shift, double *rms, double *peak)
{
    double best = 1e300;
    static double copy[SAMPLES_MAX];
    for (int step = 0; step <= FIT_STEPS; step++) {
        double tau = -FIT_SPAN + 2.0 * FIT_SPAN * step / FIT_STEPS;
        double cross = 0.0;
        double energy = 0.0;
        for (int i = 0; i < seen->count; i++) {
            copy[i] = urn_gen_clean(own, r, (double)(first + i) + tau);
            cross += copy[i] * seen->x[i];
            energy += copy[i] * copy[i];
        }
        double gain = cross / energy;
        double sum = 0.0;
        double worst = 0.0;
        for (int i = 0; i < seen->count; i++) {
            double e = seen->x[i] - gain * copy[i];
            sum += e * e;
            worst = fabs(e) > worst ? fabs(e) : worst;
        }
        if (sum < best) {
            best = sum;
            *shift = tau;
            *rms = sqrt(sum / seen->count);
            *peak = worst;
        }
    }
}

/* ============================================================================
 * One build
 * ============================================================================
 */

static void run_build(int readers)
{
    int r = readers - 1;
    double sum_turn = 0.0;
    double sum_fit = 0.0;
    double worst_fit = 0.0;
    double noise_sum = 0.0;
    double sum_fast = 0.0;

    printf("urn_tdmr%d, reader %d with the adjacent-track preamble of %.1f\n", readers, r,
           SIDE_WEIGHT);
    printf("zone  rate  side   turn     sub-window turns          level  shift    fit RMS"
           "  fit max  noise  third\n");
    printf("            (bit)  (bit)    (bit)                             (bit)    (LSB)  "
           "  (LSB)    (LSB)  (dB)\n");
    for (int zone = 1; zone <= ZONES; zone++) {
        int rate = (zone - 1) / 4;
        int set = (zone - 1) % 4;
        double nominal = rate_nominal[rate];
        int span = nominal >= 0.79 ? 32 : 35;

        /* noiseless readback with and without the adjacent preamble */
        void *with = make_gen(readers, zone, set, SIDE_WEIGHT, 0);
        void *without = make_gen(readers, zone, set, 0.0, 0);
        window_t a;
        window_t b;
        window_of(with, r, nominal, 0, &a);
        window_of(without, r, nominal, 0, &b);
        phasors_t pa = correlate(&a, span);
        phasors_t pb = correlate(&b, span);
        double turn = bits_of(pa.whole / pb.whole);
        double level = cabs(pa.whole) / cabs(pb.whole);

        /* centre track and adjacent preamble alone */
        void *pre_with = make_gen(readers, zone, set, SIDE_WEIGHT, 1);
        void *pre_own = make_gen(readers, zone, set, 0.0, 1);
        window_t c;
        window_t d;
        window_of(pre_with, r, nominal, 0, &c);
        window_of(pre_own, r, nominal, 0, &d);
        phasors_t pc = correlate(&c, span);
        phasors_t pd = correlate(&d, span);
        double sub[3];
        for (int k = 0; k < 3; k++) {
            sub[k] = bits_of(pc.sub[k] / pd.sub[k]);
        }
        int64_t first = 8 * (int64_t)urn_gen_sector_beat(pre_with, 0, URN_GEN_SEC_RISE);
        double shift = 0.0;
        double fit_rms = 0.0;
        double fit_peak = 0.0;
        fit_delay(pre_own, r, &c, first, &shift, &fit_rms, &fit_peak);

        /* ADC samples less the noiseless readback: noise, jitter, quantization */
        void *noisy = make_gen(readers, zone, set, SIDE_WEIGHT, 0);
        window_t n;
        window_of(noisy, r, nominal, 1, &n);
        double noise = 0.0;
        for (int i = 0; i < n.count; i++) {
            noise += (n.x[i] - a.x[i]) * (n.x[i] - a.x[i]);
        }
        noise = sqrt(noise / n.count);

        /* third harmonic over the fundamental at the ADC: Lorentzian and low-pass */
        double ratio = nominal * (1.0 + rate_offset[rate]);
        double third = 20.0 * log10(exp(-PI * PW50 / 2.0)) +
                       urn_gen_filter_db(with, 0.75 * ratio) - urn_gen_filter_db(with, 0.25 * ratio);

        printf("%-4d  %.2f  %5.3f  %+7.4f  %+7.4f %+7.4f %+7.4f  %5.3f  %+7.4f  %7.4f  %7.4f"
               "  %5.3f  %6.1f\n",
               zone, ratio, urn_gen_side_phase(with, 0), turn, sub[0], sub[1], sub[2], level,
               shift * ratio, fit_rms, fit_peak, noise, third);
        sum_turn += turn * turn;
        sum_fit += fit_rms * fit_rms;
        worst_fit = fit_peak > worst_fit ? fit_peak : worst_fit;
        noise_sum += noise * noise;
        urn_gen_free(with);
        urn_gen_free(without);
        urn_gen_free(pre_with);
        urn_gen_free(pre_own);
        urn_gen_free(noisy);
        if (rate == 0) {
            sum_fast += turn * turn;
        }
    }
    printf("turn %.4f bit RMS (%.4f at 97%% + 1%%), fit %.4f LSB RMS and %.4f LSB at most,"
           " noise %.3f LSB RMS\n\n",
           sqrt(sum_turn / ZONES), sqrt(sum_fast / (ZONES / 2)), sqrt(sum_fit / ZONES), worst_fit,
           sqrt(noise_sum / ZONES));
}

int main(void)
{
    run_build(3);
    run_build(2);
    return 0;
}
