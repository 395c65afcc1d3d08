/* ============================================================================
 * margin.c
 * Pull-in sweep of the timing loop on the cycle model
 * ============================================================================ */

#include <math.h>
#include <string.h>

void tm_reset(void);
void tm_set_gear(int bits);
void tm_set_lane(int lane, int y, int erase, int level);
void tm_step(int sos, int cfg_period, int kp, int ki, int freeze,
             int comb_n, int fast_n, int acq_load, int acq_phase, int acq_period);
int  tm_out_n(void);
int  tm_out_pos(int lane);
int  tm_period(void);

/* ------------------------------------------------------------------------ */
/* Channel and run                                                           */
/* ------------------------------------------------------------------------ */

#define LANES     8
#define BITS      24000
#define BEATS     2400
#define RING      16
#define COMB_LAT  7
#define FAST_LAT  12
#define AMP       1000.0
#define TAU0      0.4
#define PI        3.14159265358979
#define DESIGN_GEAR 1024

typedef struct {
    int n;
    int y[LANES];
    int level[LANES];
} beat_t;

static unsigned      rng_state;
static unsigned char bits[BITS];

static int next_bit(void)
{
    rng_state = rng_state * 1103515245u + 12345u;
    return (rng_state >> 16) & 1;
}

static int code(double samples)
{
    return (int)floor(samples * 4194304.0 + 0.5);
}

/* one load at phase error e and period error f; 1 when it locks without a slip */
static int locks(double period, double e, double f, int kp, int ki)
{
    beat_t ring_comb[RING];
    beat_t ring_fast[RING];
    int    last_near = -1;
    double err_sum   = 0.0;
    int    err_cnt   = 0;

    memset(ring_comb, 0, sizeof ring_comb);
    memset(ring_fast, 0, sizeof ring_fast);
    for (int j = 0; j < BITS; j++) {
        bits[j] = (unsigned char)next_bit();
    }

    /* sector start with the gains, then the load */
    tm_reset();
    for (int k = 0; k < LANES; k++) {
        tm_set_lane(k, 0, 0, 0);
    }
    tm_step(1, code(period), kp, ki, 0, 0, 0, 0, 0, 0);
    tm_step(0, code(period), kp, ki, 0, 0, 0, 1, code(TAU0 + e), code(period * (1.0 + f)));
    tm_step(0, code(period), kp, ki, 0, 0, 0, 0, 0, 0);
    tm_step(0, code(period), kp, ki, 0, 0, 0, 0, 0, 0);

    for (int b = 0; b < BEATS + FAST_LAT; b++) {
        beat_t cb;
        memset(&cb, 0, sizeof cb);
        cb.n = (b < BEATS) ? tm_out_n() : 0;
        for (int k = 0; k < cb.n; k++) {
            double x    = 8.0 * b + tm_out_pos(k) / 4096.0;
            int    near = (int)floor((x - TAU0) / period + 0.5);
            double y    = 0.0;
            for (int j = near - 2; j <= near + 2; j++) {
                double t = x - (TAU0 + j * period);
                if (j >= 1 && j < BITS && t > -period / 2.0 && t < 1.5 * period) {
                    y += (bits[j] ? AMP : -AMP) * 0.5 * (1.0 + cos(PI * (t - period / 2.0) / period));
                }
            }
            cb.y[k] = (int)y;
            if (near >= 1 && near < BITS) {
                cb.level[k] = (int)(0.5 * AMP * ((bits[near] ? 1 : -1) + (bits[near - 1] ? 1 : -1)));
            }
            if (last_near >= 0 && near != last_near + 1) {
                return 0;
            }
            last_near = near;
            if (b >= BEATS - 400) {
                err_sum += x - (TAU0 + near * period);
                err_cnt++;
            }
        }
        ring_comb[(b + COMB_LAT) % RING] = cb;
        ring_fast[(b + FAST_LAT) % RING] = cb;
        for (int k = 0; k < LANES; k++) {
            tm_set_lane(k, ring_comb[b % RING].y[k], 0, ring_fast[b % RING].level[k]);
        }
        tm_step(0, code(period), kp, ki, 0, ring_comb[b % RING].n, ring_fast[b % RING].n, 0, 0, 0);
        memset(&ring_comb[b % RING], 0, sizeof(beat_t));
        memset(&ring_fast[b % RING], 0, sizeof(beat_t));
    }
    return fabs(err_sum / err_cnt) <= 0.05 * period
           && fabs(tm_period() / 4194304.0 - period) <= 0.0005 * period;
}

/* ------------------------------------------------------------------------ */
/* Sweep                                                                     */
/* ------------------------------------------------------------------------ */

/* Largest period error, in units of 0.01%, from which every run locks. The
 * phase error is the period error times the lever in samples from the window
 * centre to the apply beat, of the same sign, as the estimator delivers it. */
int tm_margin(double rate, int kp, int ki, int gear, int runs, double lever)
{
    int limit = 0;
    tm_set_gear(gear);
    for (int step = 5; step <= 100; step++) {
        double f  = step * 1e-4;
        int    ok = 1;
        for (int sign = -1; sign <= 1 && ok; sign += 2) {
            for (int r = 0; r < runs && ok; r++) {
                rng_state = 13u * (unsigned)r + 5u;
                ok = locks(1.0 / rate, sign * lever * f, sign * f, kp, ki);
            }
        }
        if (!ok) {
            break;
        }
        limit = step;
    }
    tm_set_gear(DESIGN_GEAR);
    return limit;
}

/* one closed loop from a delivered pair of errors, with the gear */
int tm_locks(double rate, double e, double f, int kp, int ki, int seed)
{
    tm_set_gear(DESIGN_GEAR);
    rng_state = 13u * (unsigned)seed + 5u;
    return locks(1.0 / rate, e, f, kp, ki);
}
