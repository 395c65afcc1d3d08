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
#define INSTANCES 2
#define HIST       15
#define LAGS       16
#define BLOCK      31
#define CORR_SHIFT 4
#define SLOPE_SIGN (-1)
#define STEP_LAT   21
#define QUAL_LAT   21
#define WEIGHT_BITS 17
#define MIN_LANES  64
#define FIGURE_BITS 20
#define QUAL_THR   24
#define BACK_THR   30

/* ============================================================================
 * Bit-exact model of the tracking unit, one call per clock cycle
 * ========================================================================== */

typedef struct {
  int     readers;
  int     ta_flag;                  /* TA since the sector start, bit per reader */
  int     quiet[READERS];           /* cycles in a row live and out of TA, to 63 */
  int     anchor;
  int     hist[READERS][HIST];      /* oldest first */
  int     flags[HIST];              /* erasure flags of the history */
  int64_t acc[READERS][LAGS];
  int     count;
  int     shift;
  int     freeze;
  int64_t res[READERS];
  int64_t noise[READERS];           /* N_r */
  int64_t curve[READERS];           /* U_r */
  int64_t prev[READERS];            /* Pold_r */
  int     seen[READERS];            /* v_r */
  int     pipe[STEP_LAT][READERS];  /* pipe[j] formed j cycles ago */
  int64_t power[READERS];           /* x^2 of the open block */
  int64_t lanes;
  int64_t closed_lanes;             /* m of the last closed block */
  int64_t closed_weight[READERS];   /* its W'_r without the lane limit */
  int64_t closed_energy[READERS];   /* its Q'_r */
  int     qvalid[QUAL_LAT];         /* block figures on their way */
  int64_t qenergy[QUAL_LAT][READERS];
  int64_t qweight[QUAL_LAT][READERS];
  int64_t figure[READERS];          /* Q_r */
  int64_t weight[READERS];          /* W_r */
  int     known[READERS];
  int64_t fig_d[3][READERS];
  int64_t wt_d[3][READERS];
  int     known_d[3][READERS];
} track_t;

static track_t trk[INSTANCES];
static int     preset_in[INSTANCES];

/* load_preset of the sector whose sos beat is on deep_i in the next cycle */
void trk_preset(int inst, int preset) {
  preset_in[inst] = preset;
}

/* quality outputs after the last cycle, the pairwise ones at [r * 3 + o] */
void trk_rank(int inst, int qual[READERS], int back[READERS], int known[READERS],
              int better[READERS * READERS], int near[READERS * READERS],
              int nearer[READERS * READERS]) {
  track_t *t = &trk[inst];
  for (int r = 0; r < READERS; r++) {
    int64_t f = t->fig_d[2][r], w = t->wt_d[2][r];
    int     on = r < t->readers && t->known_d[2][r];
    known[r] = on;
    qual[r]  = on && 32 * f >= QUAL_THR * w;
    back[r]  = on && 32 * f >= BACK_THR * w;
    for (int o = 0; o < READERS; o++) {
      int     pair = o != r && on && o < t->readers && t->known_d[2][o];
      /* 7/8 and 15/16 of the other reader's figure, both truncated */
      int64_t mine = f * t->wt_d[2][o], theirs = t->fig_d[2][o] * w;
      better[r * READERS + o] = pair && mine > theirs;
      near[r * READERS + o]   = pair && mine >= theirs - theirs / 8;
      nearer[r * READERS + o] = pair && mine >= theirs - theirs / 16;
    }
  }
}

static int bit_length(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}
static int     slowed[INSTANCES][READERS];   /* enabled blocks with a noise shift */

static int64_t floor_shift(int64_t v, int h) {
  int64_t d = (int64_t)1 << h;
  int64_t q = v / d;
  if (v % d != 0 && v < 0) {
    q -= 1;
  }
  return q;
}

/* blocks of reader r that took a noise shift since the reset or the last read */
int trk_slowed(int inst, int r) {
  int n = slowed[inst][r];
  slowed[inst][r] = 0;
  return n;
}

void trk_reset(int inst, int readers) {
  track_t *t = &trk[inst];
  memset(t, 0, sizeof(*t));
  memset(slowed[inst], 0, sizeof(slowed[inst]));
  t->readers = readers;
}

/*
 * Inputs of one cycle D: the deep beat (control, erase and bit masks), the
 * samples x_in[r * 8 + k] on x_deep_i and the side inputs. On return step[]
 * and *anchor_out hold step_o and anchor_o after the clock edge.
 */
void trk_cycle(int inst, int align_mu, int freeze_align, int mask, int ta, int fe_sos,
               int seq_data, int in_sector, int sos, int n, int erase, int bits,
               const int x_in[READERS * LANES], int anchor_load, int anchor_in,
               int step[READERS], int *anchor_out) {
  track_t *t = &trk[inst];
  track_t  nx = *t;
  int      nr = t->readers;
  int      clean[READERS] = {0, 0, 0};
  int      measured[READERS] = {0, 0, 0};
  int      ta_any = 0;
  int      formed[READERS] = {0, 0, 0};
  int      a = t->anchor;
  int      data = in_sector && seq_data;

  if (n > LANES) {
    n = LANES;
  }

  /* clean readers, flag before its update */
  for (int r = 0; r < nr; r++) {
    int on = (mask >> r) & 1;
    int in_ta = (ta >> r) & 1;
    clean[r] = on && !in_ta && !((t->ta_flag >> r) & 1);
    if (on && in_ta) {
      ta_any = 1;
    }
    /* live and out of TA on each of the 64 cycles up to this one */
    measured[r] = on && !in_ta && t->quiet[r] == 63;
    nx.quiet[r] = (!on || in_ta) ? 0 : (t->quiet[r] < 63 ? t->quiet[r] + 1 : 63);
  }
  nx.ta_flag = fe_sos ? ta : (t->ta_flag | ta);

  /* flags f[0..22], and the lanes whose 16 lags take no flagged sample */
  int f[HIST + LANES];
  int counts[LANES];
  for (int j = 0; j < HIST; j++) {
    f[j] = sos ? 0 : t->flags[j];
  }
  for (int k = 0; k < LANES; k++) {
    f[HIST + k] = k < n ? (erase >> k) & 1 : 0;
  }
  for (int k = 0; k < LANES; k++) {
    counts[k] = k < n && data && !sos;
    for (int j = k; j <= HIST + k; j++) {
      if (f[j]) {
        counts[k] = 0;
      }
    }
  }
  for (int j = 0; j < HIST; j++) {
    nx.flags[j] = f[n + j];
  }

  /* sequence s_r[0..22] and the lag products of the beat */
  int64_t p[READERS][LAGS];
  for (int r = 0; r < nr; r++) {
    int s[HIST + LANES];
    for (int j = 0; j < HIST; j++) {
      s[j] = sos ? 0 : t->hist[r][j];
    }
    for (int k = 0; k < LANES; k++) {
      s[HIST + k] = k < n ? x_in[r * LANES + k] : 0;
    }
    for (int i = 0; i < LAGS; i++) {
      p[r][i] = 0;
      for (int k = 0; k < n; k++) {
        if (!counts[k]) {
          continue;
        }
        int sigma = ((bits >> k) & 1) ? 1 : -1;
        p[r][i] += sigma * s[HIST + k - i];
      }
    }
    for (int j = 0; j < HIST; j++) {
      nx.hist[r][j] = s[n + j];
    }
  }

  /* power of the contributing lanes */
  int64_t power[READERS] = {0, 0, 0};
  int64_t lanes = 0;
  for (int k = 0; k < n; k++) {
    if (!counts[k]) {
      continue;
    }
    lanes++;
    for (int r = 0; r < nr; r++) {
      power[r] += (int64_t)x_in[r * LANES + k] * x_in[r * LANES + k];
    }
  }
  for (int j = QUAL_LAT - 1; j > 0; j--) {
    nx.qvalid[j] = t->qvalid[j - 1];
    memcpy(nx.qenergy[j], t->qenergy[j - 1], sizeof(nx.qenergy[j]));
    memcpy(nx.qweight[j], t->qweight[j - 1], sizeof(nx.qweight[j]));
  }
  nx.qvalid[0] = 0;

  /* blocks */
  if (sos) {
    memset(nx.power, 0, sizeof(nx.power));
    nx.lanes = 0;
    memset(nx.acc, 0, sizeof(nx.acc));
    memset(nx.res, 0, sizeof(nx.res));
    memset(nx.noise, 0, sizeof(nx.noise));
    memset(nx.curve, 0, sizeof(nx.curve));
    memset(nx.prev, 0, sizeof(nx.prev));
    memset(nx.seen, 0, sizeof(nx.seen));
    nx.count = 0;
    nx.shift = align_mu;
    nx.freeze = freeze_align;
  } else if (data) {
    int closes = t->count == BLOCK - 1;
    int64_t corr[READERS][LAGS];
    for (int r = 0; r < nr; r++) {
      for (int i = 0; i < LAGS; i++) {
        int64_t sum = t->acc[r][i] + p[r][i];
        nx.acc[r][i] = closes ? 0 : sum;
        corr[r][i] = floor_shift(sum, CORR_SHIFT);
      }
    }
    nx.count = closes ? 0 : t->count + 1;
    lanes += t->lanes;
    nx.lanes = closes ? 0 : lanes;
    for (int r = 0; r < nr; r++) {
      power[r] += t->power[r];
      nx.power[r] = closes ? 0 : power[r];
    }
    if (closes) {
      nx.qvalid[0] = 1;
      for (int r = 0; r < nr; r++) {
        uint64_t e = 0, ms = (uint64_t)lanes * (uint64_t)power[r], sc;
        int len = bit_length(ms), sh = len > WEIGHT_BITS ? len - WEIGHT_BITS : 0;
        for (int i = 1; i < LAGS - 1; i++) {
          e += (uint64_t)(corr[r][i] * corr[r][i]);
        }
        sc = (e << 8) >> sh;
        nx.qenergy[0][r] = sc >= (1u << FIGURE_BITS) ? (1 << FIGURE_BITS) - 1 : (int64_t)sc;
        nx.closed_energy[r] = nx.qenergy[0][r];
        nx.closed_weight[r] = measured[r] ? (int64_t)(ms >> sh) : 0;
        nx.qweight[0][r] = lanes >= MIN_LANES ? nx.closed_weight[r] : 0;
      }
      nx.closed_lanes = lanes;
    }
    if (closes) {
      for (int r = 0; r < nr; r++) {
        int on = (mask >> r) & 1;
        if (!on || r == a || !clean[a] || ta_any || t->freeze) {
          continue;
        }
        int64_t slope = 0;
        int64_t curve = 0;
        for (int i = 1; i < LAGS - 1; i++) {
          int64_t g = corr[a][i + 1] - corr[a][i - 1];
          slope += corr[r][i] * g;
          curve += (corr[r][i + 1] - corr[r][i - 1]) * g;
        }

        /* noise shift from the values before this close */
        int extra = 0;
        if (t->curve[r] > 0) {
          extra = (32 * t->noise[r] >= t->curve[r]) + (128 * t->noise[r] >= 5 * t->curve[r]) +
                  (64 * t->noise[r] >= 3 * t->curve[r]);
        }
        int h = t->shift + extra > 15 ? 15 : t->shift + extra;
        slowed[inst][r] += extra > 0;

        int64_t total = SLOPE_SIGN * slope + t->res[r];
        int64_t q = floor_shift(total, h);
        nx.res[r] = total - q * ((int64_t)1 << h);
        formed[r] = (int)(q < -256 ? -256 : (q > 255 ? 255 : q));

        if (lanes < MIN_LANES) {
          continue;
        }
        if (t->seen[r]) {
          int64_t d = slope - t->prev[r];
          d = d < 0 ? -d : d;
          nx.noise[r] = t->noise[r] + floor_shift(d - t->noise[r], 4);
        }
        nx.prev[r] = slope;
        nx.curve[r] = curve;
        nx.seen[r] = 1;
      }
    }
  }

  /* twenty-one cycles to step_o, cancelled by an sos beat on the way */
  for (int j = STEP_LAT - 1; j > 0; j--) {
    memcpy(nx.pipe[j], t->pipe[j - 1], sizeof(nx.pipe[j]));
  }
  memcpy(nx.pipe[0], formed, sizeof(nx.pipe[0]));
  if (sos) {
    memset(nx.pipe, 0, sizeof(nx.pipe));
    memset(nx.qvalid, 0, sizeof(nx.qvalid));
  }

  /* own-track quality, averaged over blocks and cleared by a preset load */
  memcpy(nx.fig_d[2], t->fig_d[1], sizeof(nx.fig_d[2]));
  memcpy(nx.wt_d[2], t->wt_d[1], sizeof(nx.wt_d[2]));
  memcpy(nx.known_d[2], t->known_d[1], sizeof(nx.known_d[2]));
  memcpy(nx.fig_d[1], t->fig_d[0], sizeof(nx.fig_d[1]));
  memcpy(nx.wt_d[1], t->wt_d[0], sizeof(nx.wt_d[1]));
  memcpy(nx.known_d[1], t->known_d[0], sizeof(nx.known_d[1]));
  memcpy(nx.fig_d[0], t->figure, sizeof(nx.fig_d[0]));
  memcpy(nx.wt_d[0], t->weight, sizeof(nx.wt_d[0]));
  memcpy(nx.known_d[0], t->known, sizeof(nx.known_d[0]));
  if (sos && preset_in[inst]) {
    memset(nx.figure, 0, sizeof(nx.figure));
    memset(nx.weight, 0, sizeof(nx.weight));
    memset(nx.known, 0, sizeof(nx.known));
  } else {
    for (int r = 0; r < nr; r++) {
      int64_t e = t->qenergy[QUAL_LAT - 1][r], w = t->qweight[QUAL_LAT - 1][r];
      if (!((mask >> r) & 1)) {
        nx.figure[r] = 0;
        nx.weight[r] = 0;
        nx.known[r] = 0;
        continue;
      }
      if (sos || !t->qvalid[QUAL_LAT - 1] || w < (1 << (WEIGHT_BITS - 1))) {
        continue;
      }
      if (t->known[r]) {
        nx.figure[r] = t->figure[r] + floor_shift(e - t->figure[r], 3);
        nx.weight[r] = t->weight[r] + floor_shift(w - t->weight[r], 3);
      } else {
        nx.figure[r] = e;
        nx.weight[r] = w;
      }
      nx.known[r] = 1;
    }
  }

  /* anchor: load, else handover to the next clean reader */
  if (anchor_load) {
    nx.anchor = anchor_in;
  } else if (!clean[a]) {
    for (int j = 1; j < nr; j++) {
      int c = (a + j) % nr;
      if (clean[c]) {
        nx.anchor = c;
        break;
      }
    }
  }

  *t = nx;
  for (int r = 0; r < READERS; r++) {
    step[r] = r < nr ? t->pipe[STEP_LAT - 1][r] : 0;
  }
  *anchor_out = t->anchor;
}

/* data beats of the open block */
int trk_count(int inst) {
  return trk[inst].count;
}

/* contributing lanes of the last closed block */
int trk_block_lanes(int inst) {
  return (int)trk[inst].closed_lanes;
}

/* W'_r of the last closed block as it would be without the lane limit */
int trk_block_weight(int inst, int r) {
  return (int)trk[inst].closed_weight[r];
}

/* Q'_r of the last closed block */
int trk_block_energy(int inst, int r) {
  return (int)trk[inst].closed_energy[r];
}

/* ============================================================================
 * Channel: band-limited pulses per reader with their own gain, width, delay
 * error and noise, and the true bits as decisions, in double precision
 * ========================================================================== */

#define SHAPE_GAUSS   0
#define SHAPE_ERF     1
#define SHAPE_LORENTZ 2

#define SPAN      12
#define BITS_MAX  (1 << 22)

/* the decision of a lane is the bit DECIDE_LAG instants before its sample */
#define DECIDE_LAG 7

static int8_t   bits[BITS_MAX];
static int64_t  bit_count;
static uint64_t rng_state = 1;
static int      shape = SHAPE_GAUSS;

static double urand(void) {
  rng_state = rng_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return (double)(rng_state >> 11) / 9007199254740992.0;
}

static double grand(void) {
  double u = urand() + 1e-300;
  double v = urand();
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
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

static int round_sat(double v, int lo, int hi) {
  double r = floor(v + 0.5);
  return r < lo ? lo : (r > hi ? hi : (int)r);
}

/* decision for the lane that holds instant k: 1 or 0 */
int chan_bit(int64_t k) {
  return bit_at(k - DECIDE_LAG) > 0;
}

void chan_shape(int s) {
  shape = s;
}

static double transition(double t, double pw50) {
  if (shape == SHAPE_ERF) {
    return erf(2.0 * sqrt(log(2.0)) * t / pw50);
  }
  return 1.0 / (1.0 + 4.0 * t * t / (pw50 * pw50));
}

/*
 * Bit response at tt bits from its centre. A transition response g gives
 * (g(tt + 0.5) - g(tt - 0.5)) / 2, a positive pulse for the erf and a dipulse
 * for the Lorentzian, scaled to a peak of 1 like the Gaussian pulse.
 */
static double bit_response(double tt, double width) {
  if (shape == SHAPE_GAUSS) {
    return exp(-0.5 * tt * tt / (width * width));
  }
  static double known_width[4] = {-1.0, -1.0, -1.0, -1.0};
  static int    known_shape[4];
  static double known_peak[4];
  static int    next_slot;

  /* peak of the response, remembered for four widths */
  int c = -1;
  for (int q = 0; q < 4; q++) {
    if (known_width[q] == width && known_shape[q] == shape) {
      c = q;
    }
  }
  if (c < 0) {
    double peak = 0.0;
    for (int q = -400; q <= 400; q++) {
      double u = q / 200.0;
      double v = fabs(transition(u + 0.5, width) - transition(u - 0.5, width));
      peak = v > peak ? v : peak;
    }
    c = next_slot;
    next_slot = (next_slot + 1) % 4;
    known_width[c] = width;
    known_shape[c] = shape;
    known_peak[c] = peak;
  }
  return (transition(tt + 0.5, width) - transition(tt - 0.5, width)) / known_peak[c];
}

/*
 * Samples of instant k. Bit j has a response of width width[r] bits (RMS
 * width of the Gaussian pulse, PW50 of a transition) centred eps[r] + 0.5
 * bits after instant j, so the correlation with the decisions is centred on
 * lag 6.5 - eps[r]. A positive eps, an offset above the true delay, places
 * the response later. noise[r] is the RMS noise in LSBs.
 */
void chan_instant(int64_t k, double amp, const double gain[READERS], const double width[READERS],
                  const double noise[READERS], const double eps[READERS], int x[READERS]) {
  for (int r = 0; r < READERS; r++) {
    double v = 0.0;
    for (int64_t j = k - SPAN; j <= k + SPAN; j++) {
      double tt = (double)(k - j) - 0.5 - eps[r];
      v += bit_at(j) * bit_response(tt, width[r]);
    }
    x[r] = round_sat(gain[r] * amp * v + noise[r] * grand(), -512, 511);
  }
}

/* erasure draw with probability pct percent */
int chan_erase(int pct) {
  return urand() * 100.0 < (double)pct;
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
