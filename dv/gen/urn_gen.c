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

/* noiseless readback of one track at medium time x (samples) */
double urn_gen_track_value(urn_gen_t *g, int trk, double x)
{
    urn_gen_track_t *t = &g->track[trk];
    double T = 1.0 / g->ratio;
    double u = (x - g->phase - t->offset) / T;
    int64_t kc = (int64_t)floor(u);
    int w = g->shape == URN_GEN_ERF ? 10 : 28;
    int64_t kl = kc - w;
    int64_t kh = kc + w + 1;
    urn_gen_materialize(g, kh < 0 ? 0 : kh);

    double sum = 0.0;
    if (g->shape == URN_GEN_ERF) {
        double alpha = 2.0 * sqrt(log(2.0)) / (g->pw50 * T);
        sum = 0.5 * (bipolar(t, kl - 1) + bipolar(t, kh));
        for (int64_t k = kl; k <= kh; k++) {
            double c = 0.5 * (bipolar(t, k) - bipolar(t, k - 1));
            if (c != 0.0) {
                double dx = x - g->phase - t->offset - (k + (k >= 0 ? t->jit[k] : 0.0)) * T;
                sum += c * erf(alpha * dx);
            }
        }
    } else {
        double scale = 2.0 / (g->pw50 * T);
        for (int64_t k = kl; k <= kh; k++) {
            double c = 0.5 * (bipolar(t, k) - bipolar(t, k - 1));
            if (c != 0.0) {
                double dx = (x - g->phase - t->offset - (k + (k >= 0 ? t->jit[k] : 0.0)) * T) * scale;
                sum += c / (1.0 + dx * dx);
            }
        }
    }
    return sum;
}

/* noiseless readback of reader r at medium time x */
double urn_gen_reader_value(urn_gen_t *g, int r, double x)
{
    double v = 0.0;
    for (int trk = 0; trk < 3; trk++) {
        if (g->weight[r][trk] != 0.0) {
            v += g->weight[r][trk] * urn_gen_track_value(g, trk, x);
        }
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
    }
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
    free(g->seg);
    free(g);
}

void urn_gen_set_channel(void *vg, double ratio, double pw50, int shape)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->ratio = ratio;
    g->pw50 = pw50;
    g->shape = shape;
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
    int64_t end = plan_end(g);
    int64_t now = (int64_t)ceil(((double)(g->beat + 1) * URN_GEN_LANES + 64.0 - g->phase) * g->ratio) + 40;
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
    push_seg(g, URN_GEN_SEG_PATTERN, decoy_len, (uint32_t)decoy_pattern);
    push_seg(g, URN_GEN_SEG_RANDOM, decoy_gap, 0);
    s->bit[URN_GEN_SEC_SYNC] = plan_end(g);
    push_seg(g, URN_GEN_SEG_PATTERN, sync_len, (uint32_t)sync_pattern);
    s->bit[URN_GEN_SEC_DATA] = plan_end(g);
    push_seg(g, URN_GEN_SEG_DATA, data_bits, 0);
    s->bit[URN_GEN_SEC_END] = plan_end(g);

    /* the gate spans the data at reader 0, the largest delay and the window */
    double max_delay = 0.0;
    for (int r = 0; r < g->num_readers; r++) {
        if (g->delay[r] > max_delay) {
            max_delay = g->delay[r];
        }
    }
    double t_pre = urn_gen_instant(g, s->bit[URN_GEN_SEC_PREAMBLE]);
    double t_end = urn_gen_instant(g, s->bit[URN_GEN_SEC_END]);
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

static double ta_baseline(const urn_gen_t *g, int r, int64_t m)
{
    double v = 0.0;
    for (int i = 0; i < g->ta_count; i++) {
        const urn_gen_ta_t *ta = &g->ta[i];
        double dm = (double)(m - (int64_t)ta->beat * URN_GEN_LANES);
        if (ta->reader == r && dm >= 0.0) {
            v += ta->amp * (1.0 - exp(-dm / 4.0)) * exp(-dm / (ta->tau * URN_GEN_LANES));
        }
    }
    return v;
}

double urn_gen_delay_at(const urn_gen_t *g, int r, double m)
{
    return g->delay[r] + g->drift[r] * (m / URN_GEN_LANES) / 1000.0;
}

void urn_gen_step(void *vg)
{
    urn_gen_t *g = (urn_gen_t *)vg;
    g->beat++;
    plan_catch_up(g);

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
            v += g->sigma * urn_gen_gauss(&g->rng_noise);
            v += ta_baseline(g, r, m);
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
        }
        g->word[r] = word;
        g->overload[r] = overload;
        g->valid[r] = !(dead && g->dead_mode[r] == URN_GEN_NO_VALID);
    }
    for (int r = g->num_readers; r < URN_GEN_READERS; r++) {
        g->word[r] = 0;
        g->overload[r] = 0;
        g->valid[r] = 0;
    }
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
