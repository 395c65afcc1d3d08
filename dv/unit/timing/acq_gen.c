/* ============================================================================
 * acq_gen.c
 * Double-precision preamble readback for the acquisition test
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <string.h>

#define PI          3.14159265358979323846
#define READERS     3
#define SAMPLES     512
#define SIDE_BITS   640
#define ADC_MAX     31
#define ADC_MIN     (-32)

/* preamble amplitude over a pulse peak of one: the ++-- fundamental of a
 * Lorentzian pulse of PW50 1 bit */
#define PULSE_OVER_FUNDAMENTAL (1.0 / 0.716)

typedef struct {
    double        rate_true;       /* baud per sample */
    double        phase0;          /* baud phase at medium position 0 */
    double        delay[READERS];  /* true delay, samples */
    double        amp[READERS];    /* fundamental amplitude, LSB */
    double        sigma;
    double        side;
    int           ta_reader;
    int           ta_first;        /* first sample of the TA */
    int           flip_reader;     /* none when negative */
    double        flip_first;      /* first bit of the flipped periods */
    int           flip_periods;
    double        flip_gain;
    int           sample[READERS][SAMPLES];
    unsigned char side_bit[2][SIDE_BITS];
    double        side_shift[2];
} acq_t;

static acq_t    acq = {.flip_reader = -1};
static uint64_t rng = 1;

/* ------------------------------------------------------------------------ */
/* Random numbers                                                            */
/* ------------------------------------------------------------------------ */

static double uniform(void)
{
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return (double)(rng >> 11) / 9007199254740992.0;
}

static double gauss(void)
{
    double u1 = uniform();
    double u2 = uniform();
    if (u1 < 1e-300) {
        u1 = 1e-300;
    }
    return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

void ag_seed(int seed)
{
    rng = 0x9e3779b97f4a7c15ull ^ (uint64_t)(unsigned)seed;
    for (int i = 0; i < 8; i++) {
        (void)uniform();
    }
}

double ag_uniform(void)
{
    return uniform();
}

/* ------------------------------------------------------------------------ */
/* Channel                                                                   */
/* ------------------------------------------------------------------------ */

/* ++-- preamble on a Lorentzian channel of PW50 1 bit as its Fourier series,
 * odd harmonic h at exp(-pi (h - 1) / 4) of the fundamental; harmonics at or
 * above half the sample rate are removed, as the analog low-pass does */
static double preamble(double baud_phase, double rate)
{
    double v = 0.0;
    for (int h = 1; h <= 9; h += 2) {
        if (h * rate / 4.0 < 0.5) {
            v += exp(-PI * (h - 1) / 4.0) * cos(2.0 * PI * h * baud_phase / 4.0);
        }
    }
    return v;
}

/* NRZ readback of one adjacent track, Lorentzian transitions of PW50 1 bit;
 * the two tracks lie beside every reader, so their interference is shared */
static double side_track(int t, double bits)
{
    double u      = bits + acq.side_shift[t];
    int    centre = (int)floor(u);
    double v      = 0.0;
    for (int k = centre - 12; k <= centre + 13; k++) {
        if (k >= 1 && k < SIDE_BITS && acq.side_bit[t][k] != acq.side_bit[t][k - 1]) {
            double dx = 2.0 * (u - k);
            v += (acq.side_bit[t][k] ? 1.0 : -1.0) / (1.0 + dx * dx);
        }
    }
    return v;
}

/* adjacent-track weights of the readback generator, left and right */
static const double side_weight[READERS][2] = {
    {0.06, 0.04}, {0.04, 0.14}, {0.22, 0.04}
};

/* ------------------------------------------------------------------------ */
/* One preamble                                                              */
/* ------------------------------------------------------------------------ */

void ag_reader(int r, double delay, double amp)
{
    acq.delay[r] = delay;
    acq.amp[r]   = amp;
}

/* Reader r's preamble is scaled by gain over the given number of four-bit
 * periods from bit first, counted at the true rate from sample 0, with its
 * sign turned on every other period. Consecutive periods then point apart
 * while their sum over a sub-window stays small. r < 0 for none. */
void ag_flip(int r, double first, int periods, double gain)
{
    acq.flip_reader  = r;
    acq.flip_first   = first;
    acq.flip_periods = periods;
    acq.flip_gain    = gain;
}

static double flip_factor(int r, int i)
{
    double from = i * acq.rate_true - acq.flip_first;
    if (r != acq.flip_reader || from < 0.0 || from >= 4.0 * acq.flip_periods) {
        return 1.0;
    }
    return ((int)floor(from / 4.0) % 2 == 0) ? acq.flip_gain : -acq.flip_gain;
}

/* ta_reader < 0 for none; the TA baseline starts at sample ta_first */
void ag_make(double rate_true, double phase0, double sigma, double side, int ta_reader,
             int ta_first)
{
    acq.rate_true = rate_true;
    acq.phase0    = phase0;
    acq.sigma     = sigma;
    acq.side      = side;
    acq.ta_reader = ta_reader;
    acq.ta_first  = ta_first;
    for (int t = 0; t < 2; t++) {
        for (int k = 0; k < SIDE_BITS; k++) {
            acq.side_bit[t][k] = uniform() < 0.5;
        }
        acq.side_shift[t] = 40.0 + uniform();
    }
    for (int r = 0; r < READERS; r++) {
        for (int i = 0; i < SAMPLES; i++) {
            double medium = i + acq.delay[r];
            double bits   = medium * rate_true;
            double v      = acq.amp[r] * flip_factor(r, i) * preamble(bits + phase0, rate_true);
            if (side > 0.0) {
                for (int t = 0; t < 2; t++) {
                    v += side * side_weight[r][t] * acq.amp[r] * PULSE_OVER_FUNDAMENTAL
                         * side_track(t, bits);
                }
            }
            v += sigma * gauss();
            if (r == ta_reader && i >= ta_first) {
                double dt = i - ta_first;
                v += 40.0 * (1.0 - exp(-dt / 4.0)) * exp(-dt / 400.0);
            }
            long q = lround(v);
            if (q > ADC_MAX) {
                q = ADC_MAX;
            } else if (q < ADC_MIN) {
                q = ADC_MIN;
            }
            acq.sample[r][i] = (int)q;
        }
    }
}

int ag_sample(int r, int i)
{
    if (r < 0 || r >= READERS || i < 0 || i >= SAMPLES) {
        return 0;
    }
    return acq.sample[r][i];
}

/* first instant at or after interpolator position 8 beat, relative to it, for
 * reader e in force at offset ofs, with position x of beat b on raw sample
 * 8 b + x - skew_base - ofs: the baud phase taken zero_phase samples earlier
 * is whole there */
double ag_expect_phase(int e, double ofs, int beat, double zero_phase, double skew_base)
{
    double x0   = 8.0 * beat - skew_base - ofs + acq.delay[e] - zero_phase;
    double beta = x0 * acq.rate_true + acq.phase0;
    double frac = ceil(beta) - beta;
    return frac / acq.rate_true;
}
