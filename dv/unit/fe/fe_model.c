/* =============================================================================
 * fe_model.c
 * Reader front-end reference model from the datasheet
 * ============================================================================= */

#include <stdint.h>
#include <string.h>

#define LANES    8
#define PENDING  8
#define GA_INIT  (1 << 18)
#define GA_MAX   ((1 << 20) - 1)
#define DC_MAX   ((1 << 17) - 1)
#define DC_MIN   (-(1 << 17))

typedef struct {
    int dc_mu, gain_mu_acq, gain_mu_trk, gain_target, asym;
    int ta_sum_thr, ta_ovl_thr, ta_hang, ta_max, ta_dead;
    int dead_level, dead_beats, rate12, preamble_len;
    int freeze_dc, freeze_gain;
} fe_cfg_t;

typedef struct {
    int64_t beat;
    int64_t delta;
} update_t;

static fe_cfg_t cfg_next;
static fe_cfg_t cfg;
static int      adc[LANES];

static int64_t  beat_no;
static int64_t  dc_state;
static int64_t  ga_state;
static update_t dc_pending[PENDING];
static int      dc_count;
static update_t ga_pending[PENDING];
static int      ga_count;
static int      lp_state, ovl_state;
static int64_t  bit_count;
static int      ta_state, hang_state, dur_state, quiet_state;

static int out_sample[LANES];
static int out_erase, out_ta_start, out_dead;

static int64_t asr(int64_t value, int shift)
{
    int64_t div = (int64_t)1 << shift;
    int64_t q = value / div;
    if ((value % div) != 0 && value < 0) {
        q -= 1;
    }
    return q;
}

static int64_t step_round(int64_t value, int shift)
{
    if (shift == 0) {
        return value;
    }
    return asr(value + ((int64_t)1 << (shift - 1)), shift);
}

static int sat8(int64_t v)
{
    return v > 127 ? 127 : (v < -128 ? -128 : (int)v);
}

static int iabs(int v)
{
    return v < 0 ? -v : v;
}

void fe_model_reset(void)
{
    memset(&cfg, 0, sizeof(cfg));
    beat_no = 0;
    dc_state = 0;
    ga_state = GA_INIT;
    dc_count = 0;
    ga_count = 0;
    lp_state = 0;
    ovl_state = 0;
    bit_count = 0;
    ta_state = 0;
    hang_state = 0;
    dur_state = 0;
    quiet_state = 0;
}

void fe_model_cfg(int dc_mu, int gain_mu_acq, int gain_mu_trk, int gain_target, int asym,
                  int ta_sum_thr, int ta_ovl_thr, int ta_hang, int ta_max, int ta_dead)
{
    cfg_next.dc_mu = dc_mu;
    cfg_next.gain_mu_acq = gain_mu_acq;
    cfg_next.gain_mu_trk = gain_mu_trk;
    cfg_next.gain_target = gain_target;
    cfg_next.asym = asym;
    cfg_next.ta_sum_thr = ta_sum_thr;
    cfg_next.ta_ovl_thr = ta_ovl_thr;
    cfg_next.ta_hang = ta_hang;
    cfg_next.ta_max = ta_max;
    cfg_next.ta_dead = ta_dead;
}

void fe_model_cfg2(int dead_level, int dead_beats, int rate, int preamble_len, int freeze_dc,
                   int freeze_gain)
{
    cfg_next.dead_level = dead_level;
    cfg_next.dead_beats = dead_beats;
    cfg_next.rate12 = (rate >> 12) & 0xfff;
    cfg_next.preamble_len = preamble_len;
    cfg_next.freeze_dc = freeze_dc;
    cfg_next.freeze_gain = freeze_gain;
}

void fe_model_set_adc(int lane, int value)
{
    adc[lane] = value;
}

static void apply_pending(void)
{
    int keep = 0;
    for (int i = 0; i < dc_count; i++) {
        if (dc_pending[i].beat <= beat_no) {
            int64_t s = dc_state + dc_pending[i].delta;
            dc_state = s > DC_MAX ? DC_MAX : (s < DC_MIN ? DC_MIN : s);
        } else {
            dc_pending[keep++] = dc_pending[i];
        }
    }
    dc_count = keep;
    keep = 0;
    for (int i = 0; i < ga_count; i++) {
        if (ga_pending[i].beat <= beat_no) {
            int64_t s = ga_state + ga_pending[i].delta;
            ga_state = s < 0 ? 0 : (s > GA_MAX ? GA_MAX : s);
        } else {
            ga_pending[keep++] = ga_pending[i];
        }
    }
    ga_count = keep;
}

/* one beat entering the front end */
void fe_model_step(int valid, int overload, int in_sector, int sos, int servo, int mask,
                   int load_preset)
{
    int u[LANES];
    int active = in_sector && !servo && mask;
    int run = active && valid;

    apply_pending();
    if (sos) {
        cfg = cfg_next;
        if (load_preset) {
            dc_state = 0;
            ga_state = GA_INIT;
            dc_count = 0;
            ga_count = 0;
        }
    }

    /* stage 1 and 2 */
    int64_t sum = 0, abs_sum = 0;
    for (int i = 0; i < LANES; i++) {
        u[i] = 4 * adc[i] - (int)asr(dc_state, 10);
        sum += u[i];
        abs_sum += iabs(u[i]);
    }
    int gain = (int)(ga_state >> 8);

    if (sos) {
        lp_state = 0;
        ovl_state = 0;
        bit_count = 0;
    }
    if (run) {
        lp_state = lp_state + (int)asr(sum - lp_state, 2);
        if (overload) {
            ovl_state = ovl_state == 15 ? 15 : ovl_state + 1;
        } else {
            ovl_state = ovl_state == 0 ? 0 : ovl_state - 1;
        }
    }
    int acq = bit_count < ((int64_t)cfg.preamble_len << 12);
    if (active && acq) {
        bit_count += 8 * cfg.rate12;
    }
    int level = (int)(abs_sum >> 3);

    /* stage 3: TA and dead */
    if (sos) {
        ta_state = 0;
        hang_state = 0;
        dur_state = 0;
        quiet_state = 0;
    }
    int cond = (iabs(lp_state) > cfg.ta_sum_thr)
               || (cfg.ta_ovl_thr != 0 && ovl_state >= cfg.ta_ovl_thr);
    out_ta_start = 0;
    out_dead = 0;
    if (run) {
        if (!ta_state) {
            if (cond) {
                ta_state = 1;
                out_ta_start = 1;
                hang_state = 0;
                dur_state = 1;
            }
        } else if (cond) {
            hang_state = 0;
            dur_state = dur_state == 8191 ? 8191 : dur_state + 1;
        } else if (hang_state == cfg.ta_hang) {
            ta_state = 0;
            hang_state = 0;
            dur_state = 0;
        } else {
            hang_state++;
            dur_state = dur_state == 8191 ? 8191 : dur_state + 1;
        }
    }
    int beat_ta = run && ta_state;
    int expired = beat_ta && cfg.ta_max != 0 && dur_state > cfg.ta_max;
    if (beat_ta && cfg.ta_max != 0 && cfg.ta_dead != 0 && dur_state == cfg.ta_max + cfg.ta_dead) {
        out_dead = 1;
    }
    if (active) {
        if (!valid || level < cfg.dead_level) {
            if (cfg.dead_beats != 0 && quiet_state < cfg.dead_beats) {
                quiet_state++;
                if (quiet_state == cfg.dead_beats) {
                    out_dead = 1;
                }
            }
        } else {
            quiet_state = 0;
        }
    }

    /* DC loop */
    if (run && !cfg.freeze_dc && (!beat_ta || expired) && dc_count < PENDING) {
        dc_pending[dc_count].beat = beat_no + 3;
        dc_pending[dc_count].delta = step_round(sum * 128, cfg.dc_mu);
        dc_count++;
    }

    /* stages 3 to 5: gain, asymmetry */
    int wg[LANES];
    int64_t err = 0;
    for (int i = 0; i < LANES; i++) {
        int64_t p = (int64_t)u[i] * gain;
        wg[i] = sat8(asr(p + 512, 10));
        err += cfg.gain_target - iabs(wg[i]);
    }
    if (run && !cfg.freeze_gain && !beat_ta && ga_count < PENDING) {
        ga_pending[ga_count].beat = beat_no + 4;
        ga_pending[ga_count].delta = step_round(err * 256, acq ? cfg.gain_mu_acq : cfg.gain_mu_trk);
        ga_count++;
    }

    out_erase = beat_ta || !valid;
    for (int i = 0; i < LANES; i++) {
        int64_t m = (int64_t)cfg.asym * wg[i] * wg[i];
        int w = sat8(wg[i] - asr(m + 4096, 13));
        out_sample[i] = out_erase ? 0 : w;
    }
    beat_no++;
}

int fe_model_sample(int lane) { return out_sample[lane]; }
int fe_model_erase(void) { return out_erase; }
int fe_model_ta_start(void) { return out_ta_start; }
int fe_model_dead(void) { return out_dead; }
int fe_model_in_ta(void) { return ta_state; }
