/* =============================================================================
 * interp_ref.c
 * Signal source and double-precision interpolator for the test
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
#define TONES     6
#define MAX_BEATS 200000
#define ORDER     3
#define PAIRS     10
#define TAPS      (2 * PAIRS)
#define WIN_LEN   30
#define WIN_FIRST (-11)
#define BASE      13    /* skew base delay in samples */

/* ============================================================================
 * State
 * ========================================================================== */

typedef struct {
  double amp[TONES];
  double freq[TONES];     /* cycles per sample */
  double phase[TONES];
  int    beats;           /* beats pushed since reset */
  int8_t sample[MAX_BEATS * LANES];
  int    erase[MAX_BEATS];
  double err_interp;      /* bound on the interpolation error of the tones */
} reader_t;

static reader_t rdr[READERS];
static double   coef[ORDER + 1][PAIRS];   /* in units of one */

/* coefficients of the datasheet's table, in units of 2^-10 */
static const long icoef[ORDER + 1][PAIRS] = {
  {  652, -211,  126,  -85,   65,  -48,   37,  -28,   17,  -13},
  { 1298, -140,   49,  -25,   14,  -10,    6,   -4,    2,   -2},
  { -571,  867, -526,  355, -271,  201, -155,  118,  -73,   55},
  {-1107,  570, -202,  102,  -59,   39,  -25,   18,   -9,    7},
};

/* ============================================================================
 * Farrow impulse response at centred fraction m, taps i-9 .. i+10
 * ========================================================================== */

static void farrow_taps(double m, double h[TAPS]) {
  for (int t = 0; t < TAPS; t++) {
    h[t] = 0.0;
  }
  for (int k = 0; k <= ORDER; k++) {
    double mk = pow(m, k);
    for (int q = 0; q < PAIRS; q++) {
      /* pair q: tap i+1+q (index PAIRS+q) and its mirror i-q (index PAIRS-1-q) */
      h[PAIRS + q] += coef[k][q] * mk;
      h[PAIRS - 1 - q] += ((k % 2 == 0) ? 1.0 : -1.0) * coef[k][q] * mk;
    }
  }
}

/* ============================================================================
 * Set-up
 * ========================================================================== */

/* the design's coefficient, checked against the table; returns 0 on a mismatch */
int ref_check_coef(int k, int q, int value) {
  return k <= ORDER && q < PAIRS && value == icoef[k][q];
}

void ref_init(void) {
  for (int k = 0; k <= ORDER; k++) {
    for (int q = 0; q < PAIRS; q++) {
      coef[k][q] = icoef[k][q] / 1024.0;
    }
  }
}

int ref_pairs(void) {
  return PAIRS;
}

void ref_reset(void) {
  for (int r = 0; r < READERS; r++) {
    rdr[r].beats = 0;
  }
}

/* largest error of the quantized filter on the reader's tones, over the fraction */
static double tone_bound(const reader_t *rd) {
  double bound = 0.0;
  for (int q = 0; q < TONES; q++) {
    double worst = 0.0;
    for (int step = 0; step <= 512; step++) {
      double m = -0.5 + step / 512.0;
      double h[TAPS];
      double re = 0.0;
      double im = 0.0;
      farrow_taps(m, h);
      for (int t = 0; t < TAPS; t++) {
        double arg = 2.0 * M_PI * rd->freq[q] * (t - (PAIRS - 1));
        re += h[t] * cos(arg);
        im += h[t] * sin(arg);
      }
      re -= cos(2.0 * M_PI * rd->freq[q] * (m + 0.5));
      im -= sin(2.0 * M_PI * rd->freq[q] * (m + 0.5));
      double mag = sqrt(re * re + im * im);
      if (mag > worst) {
        worst = mag;
      }
    }
    bound += rd->amp[q] * worst;
  }
  return bound;
}

void ref_set_tone(int r, int q, double amp, double freq, double phase) {
  rdr[r].amp[q] = amp;
  rdr[r].freq[q] = freq;
  rdr[r].phase[q] = phase;
  if (q == TONES - 1) {
    rdr[r].err_interp = tone_bound(&rdr[r]);
  }
}

double ref_tone_bound(int r) {
  return rdr[r].err_interp;
}

/* 0.5 x largest sum of |h| over the fraction: input rounding seen at the output */
double ref_quant_bound(void) {
  double worst = 0.0;
  for (int step = 0; step <= 512; step++) {
    double h[TAPS];
    double sum = 0.0;
    farrow_taps(-0.5 + step / 512.0, h);
    for (int t = 0; t < TAPS; t++) {
      sum += fabs(h[t]);
    }
    if (sum > worst) {
      worst = sum;
    }
  }
  return 0.5 * worst;
}

/* ============================================================================
 * Source
 * ========================================================================== */

double ref_signal(int r, double t) {
  double x = 0.0;
  for (int q = 0; q < TONES; q++) {
    x += rdr[r].amp[q] * cos(2.0 * M_PI * rdr[r].freq[q] * t + rdr[r].phase[q]);
  }
  return x;
}

/* next front-end beat of reader r; returns its beat number */
int ref_push_beat(int r, int erase, int time_base, int lane_out[LANES]) {
  reader_t *rd = &rdr[r];
  int b = rd->beats;
  if (b >= MAX_BEATS) {
    return -1;
  }
  for (int l = 0; l < LANES; l++) {
    double x = round(ref_signal(r, (double)(time_base + 8 * b + l)));
    if (x > 127.0) {
      x = 127.0;
    }
    if (x < -128.0) {
      x = -128.0;
    }
    lane_out[l] = (int)x;
    rd->sample[b * LANES + l] = erase ? 0 : (int8_t)x;
  }
  rd->erase[b] = erase;
  rd->beats = b + 1;
  return b;
}

static int stored(int r, long n) {
  if (n < 0 || n >= (long)rdr[r].beats * LANES) {
    return 0;
  }
  return rdr[r].sample[n];
}

static long floor_div8(long n) {
  return (n >= 0) ? n / 8 : -((-n + 7) / 8);
}

/* ============================================================================
 * Expected values for one lane
 * ========================================================================== */

/* read shift s of an offset in units of 2^-12, clamped to -2 .. 52 */
static long read_shift(long ofs) {
  long s = (long)ceil(ofs / 4096.0);
  if (s < -2) {
    s = -2;
  }
  if (s > 52) {
    s = 52;
  }
  return s;
}

/* window erase flag of beat b: any beat holding one of its samples */
int ref_window_erase(int r, int b, int ofs) {
  long s = read_shift(ofs);
  long first = 8L * b + WIN_FIRST - BASE - s;
  long last = first + WIN_LEN - 1;
  int erase = 0;
  for (long beat = floor_div8(first); beat <= floor_div8(last); beat++) {
    if (beat >= 0 && beat < rdr[r].beats && rdr[r].erase[beat]) {
      erase = 1;
    }
  }
  return erase;
}

/*
 * Beat b (since reset) of reader r, offset ofs and lane position pos (both in
 * units of 2^-12). Returns the double-precision Farrow output on the stored
 * samples (saturated to the output range), the ideal value of the source at
 * the instant the lane stands for, and the factor v2 + v3 m of the cubic.
 */
void ref_expect(int r, int b, int time_base, int ofs, int pos, double *farrow, double *ideal,
                double *cubic_b) {
  long s = read_shift(ofs);
  double d = ofs / 4096.0;
  double c = ceil(d) - d;
  double p = pos / 4096.0 + c;
  double base = floor(p);
  double m = p - base - 0.5;
  double h[TAPS];
  double y = 0.0;
  double x[TAPS];
  farrow_taps(m, h);
  for (int t = 0; t < TAPS; t++) {
    /* position P relative to the beat holds sample 8b + P - BASE - s */
    long n = 8L * b + (long)base + (t - (PAIRS - 1)) - BASE - s;
    x[t] = stored(r, n);
    y += h[t] * x[t];
  }
  /* second half of the Estrin form, v2 + v3 m */
  *cubic_b = 0.0;
  for (int q = 0; q < PAIRS; q++) {
    *cubic_b += coef[2][q] * (x[PAIRS + q] + x[PAIRS - 1 - q])
              + coef[3][q] * (x[PAIRS + q] - x[PAIRS - 1 - q]) * m;
  }
  if (y > 127.75) {
    y = 127.75;
  }
  if (y < -128.0) {
    y = -128.0;
  }
  *farrow = y;
  *ideal = ref_signal(r, time_base + 8.0 * b + pos / 4096.0 - BASE - d);
}

/* ============================================================================
 * Bit-exact value of one lane, integer arithmetic of the datasheet
 * ========================================================================== */

/* arithmetic right shift, rounding toward minus infinity */
static long asr(long x, int n) {
  return (x >= 0) ? x / (1L << n) : -((-x + (1L << n) - 1) / (1L << n));
}

static long clamp(long x, long low, long high) {
  return (x < low) ? low : (x > high) ? high : x;
}

int ref_exact(int r, int b, int ofs, int pos) {
  long s = clamp(asr((long)ofs + 4095, 12), -2, 52);
  long comp = (-(long)ofs) & 4095;
  long p = (long)pos + comp;
  long i = clamp(asr(p, 12), -2, 8);
  long m = (p & 4095) - 2048;
  long w[WIN_LEN];
  long v[ORDER + 1];
  long a;
  long cb;
  long m2;
  long y;

  for (int j = 0; j < WIN_LEN; j++) {
    w[j] = stored(r, 8L * b + WIN_FIRST - BASE + j - s);
  }
  for (int k = 0; k <= ORDER; k++) {
    long acc = 0;
    for (int q = 0; q < PAIRS; q++) {
      long upper = w[i + 1 + q - WIN_FIRST];
      long lower = w[i - q - WIN_FIRST];
      acc += icoef[k][q] * ((k % 2 == 0) ? upper + lower : upper - lower);
    }
    v[k] = asr(acc + 16, 5);
  }
  a = asr(v[0] * 4096 + v[1] * m + 2048, 12);
  cb = asr(v[2] * 4096 + v[3] * m + 2048, 12);
  m2 = asr(m * m + 2048, 12);
  y = a * 4096 + m2 * cb;
  return (int)clamp(asr(y + 16384, 15), -512, 511);
}
