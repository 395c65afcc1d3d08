/* ============================================================================
 * timing_model.c
 * Cycle model of timing recovery, datasheet section 5
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

/* ------------------------------------------------------------------------ */
/* Formats and limits                                                        */
/* ------------------------------------------------------------------------ */

#define LANES      8
#define CANDS      16
#define FRAC       22
#define TAG_DEPTH  13
#define COMB_DELAY 5
#define GEAR_BITS  1024
#define GEAR_WIDE  6

static const int64_t t_min      = 0x410000;
static const int64_t t_max      = 0xB00000;
static const int64_t step_max   = 1 << 19;

/* two's complement wrap to a width */
static int64_t wrap(int64_t value, int bits)
{
    uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
    uint64_t u    = (uint64_t)value & mask;
    if (bits < 64 && (u >> (bits - 1)) & 1) {
        u |= ~mask;
    }
    return (int64_t)u;
}

static int64_t floor_shift(int64_t value, int shift)
{
    /* arithmetic shift right rounds toward minus infinity */
    if (value >= 0) {
        return value >> shift;
    }
    return -((-value + (((int64_t)1 << shift) - 1)) >> shift);
}

/* shifted difference saturated to s17 */
static int64_t shift_sat(int64_t value, int shift)
{
    int64_t shifted = floor_shift(value, shift);
    if (shifted > 65535) {
        return 65535;
    }
    if (shifted < -65536) {
        return -65536;
    }
    return shifted;
}

static int64_t clamp_period(int64_t period)
{
    if (period < t_min) {
        return t_min;
    }
    if (period > t_max) {
        return t_max;
    }
    return period;
}

/* ------------------------------------------------------------------------ */
/* State                                                                     */
/* ------------------------------------------------------------------------ */

typedef struct {
    int     n;
    int     y[LANES];
    int     e[LANES];
} comb_beat_t;

typedef struct {
    int         kp, ki, freeze, track;
    int         sos_q, load_q;
    int64_t     load_phase, sos_period, load_period;
    int         tag[TAG_DEPTH];
    int         gear;
    comb_beat_t comb[COMB_DELAY];
    int         ted_y, ted_d;             /* detector's predecessor of lane 0 */
    int         hist_e, hist_v;
    int64_t     d_reg;
    uint32_t    t_acc;
    int64_t     cand[CANDS];
    int64_t     phi;
    int         n;
    int         out_n;
    int64_t     out_pos[LANES];
} model_t;

static model_t     st;
static int         gear_bits = GEAR_BITS;
static comb_beat_t in_comb;
static int         in_level[LANES];

void tm_reset(void)
{
    memset(&st, 0, sizeof st);
    st.t_acc = (uint32_t)0x800000 << 8;
    st.phi   = (int64_t)8 << FRAC;
    st.sos_period  = 0x800000;
    st.load_period = 0x800000;
    for (int j = 0; j < CANDS; j++) {
        st.cand[j] = ((int64_t)(2 * j - 8)) << FRAC;
    }
}

void tm_set_lane(int lane, int y, int erase, int level)
{
    in_comb.y[lane] = y;
    in_comb.e[lane] = erase;
    in_level[lane]  = level;
}

/* one clock edge */
void tm_step(int sos, int cfg_period, int kp, int ki, int freeze,
             int comb_n, int fast_n, int acq_load, int acq_phase, int acq_period)
{
    model_t nx = st;
    int     reload  = st.sos_q || st.load_q;
    int64_t rphase  = st.sos_q ? 0 : st.load_phase;
    int64_t rperiod = st.sos_q ? st.sos_period : st.load_period;

    in_comb.n = comb_n;

    /* phase stage */
    int64_t a[CANDS];
    for (int j = 0; j < CANDS; j++) {
        a[j] = wrap(st.phi + st.cand[j], 29);
    }
    int     count = 0;
    int64_t pos[LANES];
    for (int k = 0; k < LANES; k++) {
        int64_t v = a[st.n + k];
        pos[k] = 0;
        if (v < ((int64_t)8 << FRAC)) {
            count = k + 1;
            pos[k] = wrap(floor_shift(v, FRAC - 12), 17);
        }
    }
    nx.out_n = count;
    for (int k = 0; k < LANES; k++) {
        nx.out_pos[k] = (k < count) ? pos[k] : 0;
    }
    if (reload) {
        nx.phi = wrap(rphase + ((int64_t)8 << FRAC), 27);
        nx.n   = 0;
    } else {
        nx.phi = wrap(a[st.n], 27);
        nx.n   = count;
    }

    /* period accumulator */
    if (reload) {
        nx.t_acc = (uint32_t)(rperiod << 8);
    } else {
        int64_t delta = st.d_reg;
        int     hold  = (delta < 0) ? ((int64_t)st.t_acc < ((t_min << 8) + step_max))
                                    : ((int64_t)st.t_acc >= ((t_max << 8) - step_max));
        if (!hold) {
            nx.t_acc = (uint32_t)((int64_t)st.t_acc + delta);
        }
    }

    /* Mueller-Muller outputs as the detector forms them, then the terms */
    const comb_beat_t *cd = &st.comb[COMB_DELAY - 1];
    int     tag      = st.tag[TAG_DEPTH - 1] && !reload;
    int     erased   = 0;
    int64_t p_sum    = 0;
    int64_t d_sum    = 0;
    int     sp       = st.kp;
    int     si       = st.ki;
    int64_t ted[LANES];
    /* acquisition gear: lower shifts while the count is above zero */
    if (st.gear > 0) {
        sp = (sp > 0) ? sp - 1 : 0;
        si = (si >= GEAR_WIDE) ? si - 2 : (si > 0) ? si - 1 : 0;
    }
    if (reload) {
        nx.gear = st.sos_q ? 0 : gear_bits;
    } else if (tag) {
        nx.gear = (st.gear > fast_n) ? st.gear - fast_n : 0;
    }
    for (int k = 0; k < fast_n && k < LANES; k++) {
        int yp = (k == 0) ? st.ted_y : cd->y[k - 1];
        int dp = (k == 0) ? st.ted_d : in_level[k - 1];
        ted[k] = (int64_t)cd->y[k] * dp - (int64_t)yp * in_level[k];
        erased |= cd->e[k];
    }
    if (fast_n > 0) {
        nx.ted_y = cd->y[fast_n - 1];
        nx.ted_d = in_level[fast_n - 1];
    }
    int integrate = !erased && !st.freeze;
    for (int k = 0; k < LANES; k++) {
        int ep = (k == 0) ? (st.hist_e || !st.hist_v) : cd->e[k - 1];
        int contrib = tag && (k < fast_n) && !cd->e[k] && !ep;
        if (!contrib) {
            continue;
        }
        p_sum += shift_sat(ted[k], sp);
        if (integrate) {
            d_sum += shift_sat(ted[k], si);
        }
    }
    nx.d_reg = d_sum;

    if (!tag) {
        nx.hist_v = 0;
    } else if (fast_n > 0) {
        nx.hist_e = cd->e[fast_n - 1];
        nx.hist_v = 1;
    }

    /* candidates with p of this cycle's terms */
    int64_t period = reload ? rperiod : (int64_t)(st.t_acc >> 8);
    for (int j = 0; j < CANDS; j++) {
        nx.cand[j] = wrap((int64_t)j * period - ((int64_t)8 << FRAC) + p_sum, 29);
    }

    /* delay lines */
    if (reload) {
        memset(nx.tag, 0, sizeof nx.tag);
    } else {
        for (int i = TAG_DEPTH - 1; i > 0; i--) {
            nx.tag[i] = st.tag[i - 1];
        }
        nx.tag[0] = st.track;
    }
    for (int i = COMB_DELAY - 1; i > 0; i--) {
        nx.comb[i] = st.comb[i - 1];
    }
    nx.comb[0] = in_comb;

    /* sector registers and reload requests */
    nx.sos_q  = sos;
    nx.load_q = acq_load;
    if (sos) {
        nx.kp         = kp;
        nx.ki         = ki;
        nx.freeze     = freeze;
        nx.sos_period = clamp_period(cfg_period & 0xFFFFFF);
    }
    if (acq_load) {
        nx.load_phase  = wrap(acq_phase, 27);
        nx.load_period = clamp_period(acq_period & 0xFFFFFF);
    }
    if (st.sos_q) {
        nx.track = 0;
    } else if (st.load_q) {
        nx.track = 1;
    }

    st = nx;
}

/* gear length for the pull-in sweep; the design's value is GEAR_BITS */
void tm_set_gear(int bits)
{
    gear_bits = bits;
}

int tm_out_n(void)
{
    return st.out_n;
}

int tm_out_pos(int lane)
{
    return (int)st.out_pos[lane];
}

int tm_period(void)
{
    return (int)(st.t_acc >> 8);
}
