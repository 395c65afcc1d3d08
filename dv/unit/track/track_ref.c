/* =============================================================================
 * track_ref.c
 * Offset tracking model, channel and Farrow reference
 * =============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define READERS   3
#define LANES     8
#define LAT_ERR   11
#define INSTANCES 2

/* ============================================================================
 * Bit-exact model of the tracking unit, one call per clock cycle
 * ========================================================================== */

typedef struct {
  int     readers;

  /* interpolated samples toward their errors */
  int     sample_q[LAT_ERR][READERS][LANES];

  /* TA since the sector start */
  int     ta_seen;

  /* stage E */
  int     data_q;
  int     hist_x[READERS];
  int     hist_e;
  int     hist_v;
  int64_t prod_q[READERS][LANES];
  int     enable_q[READERS];
  int     sos_q;

  /* stage E + 1 */
  int64_t grad_q[READERS];
  int     enable2_q[READERS];
  int     sos2_q;

  /* stage E + 2 */
  int     freeze_q;
  int     shift_q;
  int64_t res_q[READERS];
  int     step_q[READERS];
} track_t;

static track_t trk[INSTANCES];

static int sat_range(int64_t v, int64_t lo, int64_t hi) {
  return (int)(v < lo ? lo : (v > hi ? hi : v));
}

/* floor division by 2^h for any sign */
static int64_t floor_shift(int64_t v, int h) {
  int64_t d = (int64_t)1 << h;
  int64_t q = v / d;
  if (v % d != 0 && v < 0) {
    q -= 1;
  }
  return q;
}

void trk_reset(int inst, int readers) {
  track_t *t = &trk[inst];
  memset(t, 0, sizeof(*t));
  t->readers = readers;
}

/*
 * Inputs of one cycle: interpolated samples x_in[r * 8 + k], and the control
 * word and erasure flags of the error beat. On return step[] holds step_o
 * after the clock edge.
 */
void trk_cycle(int inst, int align_mu, int freeze_align, int mask, int ta, int fe_sos,
               int seq_data, const int x_in[READERS * LANES], int in_sector, int sos, int n,
               int erase, int step[READERS]) {
  track_t *t = &trk[inst];
  int      nr = t->readers;
  track_t  nx = *t;

  /* delayed interpolated beat meets the error beat */
  int (*x)[LANES] = t->sample_q[LAT_ERR - 1];

  /* reference and enables on cycle E */
  int ref = -1;
  int any_ta = 0;
  for (int r = 0; r < nr; r++) {
    int m = (mask >> r) & 1;
    int a = (ta >> r) & 1;
    if (m && !a && !((t->ta_seen >> r) & 1) && ref < 0) {
      ref = r;
    }
    if (m && a) {
      any_ta = 1;
    }
  }
  for (int r = 0; r < nr; r++) {
    nx.enable_q[r] = !any_ta && ((mask >> r) & 1) && r != ref;
  }

  /* lane conditions and products */
  int on[LANES];
  for (int k = 0; k < LANES; k++) {
    int valid = k < n;
    int er = (erase >> k) & 1;
    int pred_bad = (k == 0) ? (t->hist_e || !t->hist_v) : ((erase >> (k - 1)) & 1);
    on[k] = in_sector && t->data_q && valid && !er && !pred_bad;
  }
  /* reader late against the reference minus reader early against it */
  for (int r = 0; r < nr; r++) {
    for (int k = 0; k < LANES; k++) {
      int64_t term = 0;
      if (on[k] && ref >= 0) {
        int pr = (k == 0) ? t->hist_x[r] : x[r][k - 1];
        int pp = (k == 0) ? t->hist_x[ref] : x[ref][k - 1];
        term = (int64_t)pr * x[ref][k] - (int64_t)x[r][k] * pp;
      }
      nx.prod_q[r][k] = term;
    }
  }

  /* history */
  if (n > 0) {
    for (int r = 0; r < nr; r++) {
      nx.hist_x[r] = x[r][n - 1];
    }
    nx.hist_e = (erase >> (n - 1)) & 1;
    nx.hist_v = 1;
  } else if (sos) {
    nx.hist_v = 0;
  }
  nx.sos_q = sos;
  nx.data_q = seq_data;
  nx.ta_seen = fe_sos ? ta : (t->ta_seen | ta);

  /* stage E + 1 */
  for (int r = 0; r < nr; r++) {
    int64_t sum = 0;
    for (int k = 0; k < LANES; k++) {
      sum += t->prod_q[r][k];
    }
    nx.grad_q[r] = sum;
    nx.enable2_q[r] = t->enable_q[r];
  }
  nx.sos2_q = t->sos_q;

  /* stage E + 2 */
  int freeze = t->sos2_q ? freeze_align : t->freeze_q;
  int h = t->sos2_q ? align_mu : t->shift_q;
  for (int r = 0; r < nr; r++) {
    nx.step_q[r] = 0;
    if (t->sos2_q) {
      nx.res_q[r] = 0;
    } else if (t->enable2_q[r] && !freeze) {
      int64_t total = t->grad_q[r] + t->res_q[r];
      int64_t q = floor_shift(total, h);
      nx.res_q[r] = total - q * ((int64_t)1 << h);
      nx.step_q[r] = sat_range(q, -256, 255);
    }
  }
  nx.freeze_q = freeze;
  nx.shift_q = h;

  /* sample delay line */
  for (int s = LAT_ERR - 1; s > 0; s--) {
    memcpy(nx.sample_q[s], t->sample_q[s - 1], sizeof(nx.sample_q[s]));
  }
  for (int r = 0; r < nr; r++) {
    for (int k = 0; k < LANES; k++) {
      nx.sample_q[0][r][k] = x_in[r * LANES + k];
    }
  }

  *t = nx;
  for (int r = 0; r < READERS; r++) {
    step[r] = r < nr ? t->step_q[r] : 0;
  }
}

/* ============================================================================
 * Channel: band-limited readback on a 1 + D target, per reader a delay error,
 * a gain and its own noise, in double precision
 * ========================================================================== */

#define SPAN      24
#define BITS_MAX  (1 << 20)

static int8_t   bits[BITS_MAX];
static int64_t  bit_count;
static uint64_t rng_state = 1;

static double urand(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (double)(rng_state >> 11) / 9007199254740992.0;
}

static double grand(void) {
  double u = urand() + 1e-300;
  double v = urand();
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static double sinc(double x) {
  return fabs(x) < 1e-12 ? 1.0 : sin(M_PI * x) / (M_PI * x);
}

/* pulse of the 1 + D target at time t bits after the bit */
static double pulse(double t) {
  return sinc(t) + sinc(t - 1.0);
}

void chan_seed(int seed) {
  rng_state = (uint64_t)seed * 0x9E3779B97F4A7C15ULL + 12345;
  bit_count = 0;
}

static int bit_at(int64_t k) {
  while (bit_count <= k && bit_count < BITS_MAX) {
    bits[bit_count++] = urand() < 0.5 ? -1 : 1;
  }
  if (k < 0 || k >= BITS_MAX) {
    return 1;
  }
  return bits[k];
}

/* signal at bit instant k, sampled shift bits late */
static double signal_at(int64_t k, double shift) {
  double y = 0.0;
  for (int64_t j = k - SPAN; j <= k + SPAN; j++) {
    y += bit_at(j) * pulse((double)(k - j) + shift);
  }
  return y;
}

static int round_sat(double v, int lo, int hi) {
  double r = floor(v + 0.5);
  return r < lo ? lo : (r > hi ? hi : (int)r);
}

/*
 * Interpolated samples and error of the instant k. eps[r] is the delay error
 * of reader r in samples and period the bit period in samples: a positive
 * delay error samples the reader early. gain[r] scales the reader's samples
 * and weight[r] its share of the combined sample, whose error against the
 * target only serves the gating.
 */
void chan_instant(int64_t k, double period, double amp, double sigma, double main_tap,
                  const double gain[READERS], const double weight[READERS],
                  const double eps[READERS], int readers, int x[READERS], int *err) {
  double comb = 0.0;
  for (int r = 0; r < READERS; r++) {
    x[r] = 0;
  }
  for (int r = 0; r < readers; r++) {
    double v = signal_at(k, -eps[r] / period);
    x[r] = round_sat(gain[r] * amp * v + sigma * grand(), -512, 511);
    comb += weight[r] * main_tap * v;
  }
  double ref = main_tap * (bit_at(k) + bit_at(k - 1));
  *err = round_sat(comb - ref, -4096, 4095);
}

/* ============================================================================
 * Farrow interpolator in double precision, coefficients from section 4.3
 * ========================================================================== */

#define ORDER     3
#define PAIRS_MAX 16

static double farrow_c[ORDER + 1][PAIRS_MAX];
static int    farrow_pairs = 4;

void farrow_set_pairs(int pairs) {
  farrow_pairs = pairs < PAIRS_MAX ? pairs : PAIRS_MAX;
}

/* coefficient of sub-filter k on pair q, in units of 2^-10 */
void farrow_set_coef(int k, int q, int value) {
  if (k >= 0 && k <= ORDER && q >= 0 && q < PAIRS_MAX) {
    farrow_c[k][q] = value / 1024.0;
  }
}

#define SRC_TONES 3

static double src_amp[SRC_TONES];
static double src_freq[SRC_TONES];
static double src_phase[SRC_TONES];

void src_set(int q, double amp, double freq, double phase) {
  src_amp[q] = amp;
  src_freq[q] = freq;
  src_phase[q] = phase;
}

/* front-end sample i, rounded; zero before sample 0 */
int src_sample(int i) {
  if (i < 0) {
    return 0;
  }
  double v = 0.0;
  for (int q = 0; q < SRC_TONES; q++) {
    v += src_amp[q] * sin(2.0 * M_PI * src_freq[q] * i + src_phase[q]);
  }
  return round_sat(v, -128, 127);
}

/*
 * Farrow output at raw sample position x, in front-end LSBs. Pair q holds
 * the samples at base + 1 + q and base - q, the even sub-filters take their
 * sum and the odd ones their difference.
 */
double farrow_at(double x) {
  double base = floor(x);
  double m = x - base - 0.5;
  int    i = (int)base;
  double v[ORDER + 1];
  for (int kk = 0; kk <= ORDER; kk++) {
    v[kk] = 0.0;
    for (int q = 0; q < farrow_pairs; q++) {
      double a = src_sample(i + 1 + q);
      double bb = src_sample(i - q);
      double s = (kk % 2 == 0) ? a + bb : a - bb;
      v[kk] += farrow_c[kk][q] * s;
    }
  }
  return v[0] + m * (v[1] + m * (v[2] + m * v[3]));
}
