/* =============================================================================
 * adapt_model.c
 * Adaptation engine reference model from the datasheet, one call per cycle
 * ============================================================================= */

#include <stdint.h>
#include <string.h>

#define READERS   3
#define LANES     8
#define TAPS      16
#define TTAPS     5
#define DELAY_X   10   /* LAT_COMB + LAT_PDET_DEEP */
#define DELAY_C   7    /* LAT_PDET_DEEP */
#define STAGES    7    /* stages 1 to 7 after stage E */
#define COEF_MAX  ((1 << 23) - 1)
#define COEF_MIN  (-(1 << 23))
#define TAP_MAX   ((1 << 21) - 1)
#define TAP_MIN   (-(1 << 21))
#define ERR_MAX   4095
#define ERR_MIN   (-4096)
#define BITS_MAX  65535
#define LEAK      16   /* TARGET_LEAK */

typedef struct {
    int x[READERS][LANES];
    int sos, n;
    int gen;
} xbeat_t;

typedef struct {
    int sample[LANES];
    int erase[LANES];
} cbeat_t;

typedef struct {
    int valid;
    int gen;
    int lanes;
    int branch_en[READERS];
    int64_t grad[READERS][TAPS];
    int64_t shifted[READERS][TAPS];
    int64_t coef_step[READERS][TAPS];
    int64_t moment[READERS];
    int tap_en[TTAPS];
    int64_t tap_sum[TTAPS];
    int64_t tap_step[TTAPS];
} update_t;

/* inputs of the cycle */
static int in_x[READERS][LANES];
static int in_comb[LANES], in_comb_erase[LANES];
static int in_deep_bits[LANES], in_deep_erase[LANES];
static int in_preset[READERS][TAPS];
static int in_target[TTAPS];
static int in_taps[READERS];
static int in_resp[READERS][TAPS], in_resp_valid;

/* state */
static int64_t acc[READERS][TAPS];
static int64_t tacc[TTAPS];
static int live[READERS][TAPS];
static int live_target[TTAPS];
static int tap_en[READERS][TAPS];
static int proj_shift[READERS];
static int target_len, coef_mu, target_mu, freeze_coef, freeze_target;
static int coef_mu_trk, target_mu_trk, mu_switch;
static int zone_target[TTAPS];
static int bits;
static int gen;
static xbeat_t xpipe[DELAY_X];
static cbeat_t cpipe[DELAY_C];
static int xhist[READERS][15];
static int dhist[4];
static update_t pipe[STAGES];
static int64_t moment_ref[READERS], moment_reg[READERS], moment_part[READERS];
static int64_t moment_diff[READERS];
static int64_t corr[READERS][TAPS];

/* gain restore after a reader leaves */
static int live_set, old_set, keep_set, busy, count, ref_take[2];
static int undo, record_valid;
static int64_t record_num[READERS], record_den[READERS], branch_gain[READERS];
static int64_t gain_all, gain_keep, scale;
static int64_t scale_in[TAPS][READERS];
static int64_t resp_last[READERS][TAPS], resp_avg[READERS][TAPS];

/* erased-lane scales from the branch shares */
#define SUBSETS     (1 << READERS)
#define SHARE_FRAC  6
#define SHARE_ONE   (1 << SHARE_FRAC)
#define SHARE_MAX   1023
#define SHARE_LAST  19   /* sweep step that publishes */
static int share_step, share_sweep_mask, share_clean, share_mask;
static int64_t share_gain[READERS], share_coef[READERS];
static int share_scale[SUBSETS];

/* registered outputs */
static int out_err[LANES], out_sample[LANES], out_erase[LANES];
static int out_coef_sat[READERS], out_target_sat;
static int clamp[READERS], tap_clamp;

static int64_t asr(int64_t value, int shift)
{
    int64_t div = (int64_t)1 << shift;
    int64_t q = value / div;
    if ((value % div) != 0 && value < 0) {
        q -= 1;
    }
    return q;
}

/* shift rounded to nearest, halves up */
static int64_t rnd(int64_t value, int shift)
{
    return shift == 0 ? value : asr(value + ((int64_t)1 << (shift - 1)), shift);
}

void adapt_model_reset(void)
{
    memset(acc, 0, sizeof(acc));
    memset(tacc, 0, sizeof(tacc));
    memset(live, 0, sizeof(live));
    memset(live_target, 0, sizeof(live_target));
    memset(tap_en, 0, sizeof(tap_en));
    for (int r = 0; r < READERS; r++) {
        proj_shift[r] = 5;
    }
    target_len = coef_mu = target_mu = 0;
    coef_mu_trk = target_mu_trk = mu_switch = 0;
    bits = 0;
    memset(zone_target, 0, sizeof(zone_target));
    freeze_coef = freeze_target = 1;
    gen = 0;
    memset(xpipe, 0, sizeof(xpipe));
    memset(cpipe, 0, sizeof(cpipe));
    memset(xhist, 0, sizeof(xhist));
    memset(dhist, 0, sizeof(dhist));
    memset(pipe, 0, sizeof(pipe));
    memset(moment_ref, 0, sizeof(moment_ref));
    memset(moment_reg, 0, sizeof(moment_reg));
    memset(moment_part, 0, sizeof(moment_part));
    memset(moment_diff, 0, sizeof(moment_diff));
    memset(corr, 0, sizeof(corr));
    live_set = old_set = keep_set = busy = count = 0;
    undo = record_valid = 0;
    share_step = share_sweep_mask = share_clean = share_mask = 0;
    memset(share_gain, 0, sizeof(share_gain));
    memset(share_coef, 0, sizeof(share_coef));
    memset(share_scale, 0, sizeof(share_scale));
    memset(record_num, 0, sizeof(record_num));
    memset(record_den, 0, sizeof(record_den));
    memset(branch_gain, 0, sizeof(branch_gain));
    ref_take[0] = ref_take[1] = 0;
    gain_all = gain_keep = scale = 0;
    memset(scale_in, 0, sizeof(scale_in));
    memset(resp_last, 0, sizeof(resp_last));
    memset(resp_avg, 0, sizeof(resp_avg));
    memset(out_err, 0, sizeof(out_err));
    memset(out_sample, 0, sizeof(out_sample));
    memset(out_erase, 0, sizeof(out_erase));
    memset(out_coef_sat, 0, sizeof(out_coef_sat));
    out_target_sat = 0;
    memset(clamp, 0, sizeof(clamp));
    tap_clamp = 0;
}

void adapt_model_set_x(int reader, int lane, int value) { in_x[reader][lane] = value; }
void adapt_model_set_comb(int lane, int value, int erase)
{
    in_comb[lane] = value;
    in_comb_erase[lane] = erase;
}
void adapt_model_set_deep(int lane, int bit, int erase)
{
    in_deep_bits[lane] = bit;
    in_deep_erase[lane] = erase;
}
void adapt_model_set_preset(int reader, int tap, int value) { in_preset[reader][tap] = value; }
void adapt_model_set_target(int tap, int value) { in_target[tap] = value; }
void adapt_model_set_taps(int reader, int value) { in_taps[reader] = value; }
void adapt_model_set_resp(int reader, int lag, int value) { in_resp[reader][lag] = value; }
void adapt_model_set_resp_valid(int valid) { in_resp_valid = valid; }

static int64_t moment_of(int reader, const int *active, int from_preset)
{
    int64_t m = 0;
    for (int t = 0; t < TAPS; t++) {
        if (active[t]) {
            int c = from_preset ? in_preset[reader][t] : (int)asr(acc[reader][t], 12);
            m += (int64_t)c * (t - 8);
        }
    }
    return m;
}

static int target_out(int j)
{
    return live_target[j];
}

/* one clock edge with the inputs of the cycle */
void adapt_model_cycle(int ahead_sos, int x_sos, int x_n, int deep_sos, int deep_n,
                       int deep_in_sector, int data_phase, int mask, int load_preset, int len,
                       int cmu, int tmu, int cmu_trk, int tmu_trk, int switch_bits, int fcoef,
                       int ftarget)
{
    /* the sector start acts one cycle before the sos beat enters */
    int start = ahead_sos;
    int load = start && load_preset;
    int gen_d = start ? !gen : gen;
    update_t upd;
    memset(&upd, 0, sizeof(upd));

    /* stage E on the beat that meets its decisions */
    xbeat_t xb = xpipe[DELAY_X - 1];
    cbeat_t cb = cpipe[DELAY_C - 1];
    int seq[READERS][15 + LANES];
    for (int r = 0; r < READERS; r++) {
        for (int i = 0; i < 15; i++) {
            seq[r][i] = xb.sos ? 0 : xhist[r][14 - i];
        }
        for (int k = 0; k < LANES; k++) {
            seq[r][15 + k] = xb.x[r][k];
        }
    }
    int dseq[4 + LANES];
    for (int i = 0; i < 4; i++) {
        dseq[i] = deep_sos ? 0 : dhist[3 - i];
    }
    for (int k = 0; k < LANES; k++) {
        dseq[4 + k] = in_deep_bits[k];
    }
    int e[LANES], upd_lane[LANES], any = 0;
    for (int k = 0; k < LANES; k++) {
        int level = 0;
        for (int j = 0; j < TTAPS; j++) {
            level += dseq[4 + k - j] ? target_out(j) : -target_out(j);
        }
        int diff = cb.sample[k] - level;
        e[k] = diff > ERR_MAX ? ERR_MAX : (diff < ERR_MIN ? ERR_MIN : diff);
        int erased = k < deep_n && (in_deep_erase[k] || cb.erase[k]);
        upd_lane[k] = k < deep_n && !erased && deep_in_sector && data_phase;
        any |= upd_lane[k];
        out_erase[k] = erased;
        out_err[k] = k < deep_n ? e[k] : 0;
        out_sample[k] = k < deep_n ? cb.sample[k] : 0;
    }
    upd.valid = 1;
    upd.gen = xb.gen;
    if (!(freeze_coef && freeze_target)) {
        for (int k = 0; k < LANES; k++) {
            upd.lanes += upd_lane[k];
        }
    }
    for (int r = 0; r < READERS; r++) {
        upd.branch_en[r] = any && !freeze_coef && ((mask >> r) & 1);
        for (int t = 0; t < TAPS; t++) {
            int64_t g = 0;
            for (int k = 0; k < LANES; k++) {
                if (upd_lane[k]) {
                    g += (int64_t)e[k] * seq[r][15 + k - t];
                }
            }
            upd.grad[r][t] = g;
        }
    }
    for (int j = 1; j < TTAPS; j++) {
        int64_t h = 0;
        for (int k = 0; k < LANES; k++) {
            if (upd_lane[k]) {
                h += dseq[4 + k - j] ? e[k] : -e[k];
            }
        }
        upd.tap_sum[j] = h;
        upd.tap_en[j] = !freeze_target && j < target_len;
    }

    /* histories */
    int new_x[READERS][15];
    for (int r = 0; r < READERS; r++) {
        for (int i = 0; i < 15; i++) {
            new_x[r][i] = seq[r][14 + xb.n - i];
        }
    }
    memcpy(xhist, new_x, sizeof(xhist));
    int new_d[4];
    for (int i = 0; i < 4; i++) {
        new_d[i] = dseq[3 + deep_n - i];
    }
    memcpy(dhist, new_d, sizeof(dhist));

    /* stage 7 of the oldest update */
    update_t land = pipe[STAGES - 1];
    for (int s = STAGES - 1; s > 0; s--) {
        pipe[s] = pipe[s - 1];
    }
    pipe[0] = upd;
    /* stage 4: shifts of the schedule by the count so far */
    int tracking = bits >= mu_switch;
    int mu_c = tracking ? coef_mu_trk : coef_mu;
    int mu_t = tracking ? target_mu_trk : target_mu;
    for (int r = 0; r < READERS; r++) {
        for (int t = 0; t < TAPS; t++) {
            pipe[4].coef_step[r][t] = rnd(pipe[4].grad[r][t], mu_c);
            pipe[4].shifted[r][t] = asr(pipe[4].grad[r][t], mu_c);
        }
    }
    for (int j = 1; j < TTAPS; j++) {
        pipe[4].tap_step[j] = rnd(pipe[4].tap_sum[j] * 256, mu_t);
    }
    /* stage 5: the centroid correction registered a cycle earlier, the
       target's leak toward the zone from the accumulators before this edge,
       and the first moment of the shifted gradient over the active taps with
       the half for the rounding of stage 6 */
    for (int r = 0; r < READERS; r++) {
        pipe[5].moment[r] = (int64_t)1 << (proj_shift[r] - 1);
        for (int t = 0; t < TAPS; t++) {
            pipe[5].coef_step[r][t] += corr[r][t];
            if (tap_en[r][t]) {
                pipe[5].moment[r] += (int64_t)(t - 8) * pipe[5].shifted[r][t];
            }
        }
    }
    for (int j = 1; j < TTAPS; j++) {
        if (pipe[5].lanes > 0) {
            pipe[5].tap_step[j] -= rnd(tacc[j] - (int64_t)zone_target[j] * 4096, LEAK);
        }
    }
    /* stage 6: the step's own moment removed, divided by a power of two */
    for (int r = 0; r < READERS; r++) {
        int64_t share = asr(pipe[6].moment[r], proj_shift[r]);
        for (int t = 0; t < TAPS; t++) {
            pipe[6].coef_step[r][t] -= (int64_t)(t - 8) * share;
        }
    }

    /* centroid registers, from the coefficients before this edge; the
       reference is retaken two cycles after a gain restore */
    for (int r = 0; r < READERS; r++) {
        for (int t = 0; t < TAPS; t++) {
            corr[r][t] = moment_diff[r] * (t - 8) * 2;
        }
        moment_diff[r] = moment_reg[r] - moment_ref[r];
        moment_reg[r] = moment_part[r];
        if (ref_take[1]) {
            moment_ref[r] = moment_part[r];
        }
        moment_part[r] = moment_of(r, tap_en[r], 0);
    }

    /* erased-lane scales: the branch gains one tap a cycle, then one scale
       per proper subset of the sweep's live set, P_N / P_K */
    {
        int ok = share_clean && mask == share_sweep_mask && !busy;
        int step = share_step;
        if (step < TAPS / 4) {
            for (int r = 0; r < READERS; r++) {
                int64_t v = 0, c = 0;
                for (int t = 4 * step; t < 4 * step + 4; t++) {
                    v += tap_en[r][t] ? asr(acc[r][t], 14) * asr(resp_avg[r][t], 3) : 0;
                    c += tap_en[r][t] ? asr(acc[r][t], 12) : 0;
                }
                share_gain[r] = (step == 0 ? 0 : share_gain[r]) + v;
                share_coef[r] = (step == 0 ? 0 : share_coef[r]) + c;
            }
        }
        if (step == SHARE_LAST && ok && !load) {
            int64_t all = 0, resp_all = 0;
            const int64_t *gain = share_gain;
            for (int r = 0; r < READERS; r++) {
                resp_all += ((share_sweep_mask >> r) & 1) ? share_gain[r] : 0;
            }
            if (resp_all <= 0) {
                gain = share_coef;  /* no response known yet */
            }
            for (int r = 0; r < READERS; r++) {
                all += ((share_sweep_mask >> r) & 1) ? gain[r] : 0;
            }
            for (int set = 0; set < SUBSETS; set++) {
                int64_t part = 0;
                int live_n = 0, clean_n = 0;
                for (int r = 0; r < READERS; r++) {
                    part += ((set >> r) & 1) ? gain[r] : 0;
                    live_n += (share_sweep_mask >> r) & 1;
                    clean_n += (set >> r) & 1;
                }
                if (set == 0 || (set & ~share_sweep_mask) || set == share_sweep_mask) {
                    share_scale[set] = SHARE_ONE;
                } else if (part <= 0 || all <= 0) {
                    /* N / K */
                    share_scale[set] = live_n == 2 ? 2 * SHARE_ONE
                                     : (clean_n == 1 ? 3 * SHARE_ONE : 3 * SHARE_ONE / 2);
                } else if (all >= 16 * part) {
                    share_scale[set] = SHARE_MAX;
                } else {
                    share_scale[set] = (int)((all << SHARE_FRAC) / part);
                }
            }
            share_mask = share_sweep_mask;
        }
        if (load) {
            share_step = 0;
            share_clean = 0;
            share_mask = 0;
        } else {
            share_step = step == SHARE_LAST ? 0 : step + 1;
            if (step == 0) {
                share_sweep_mask = mask;
                share_clean = !busy;
            } else {
                share_clean = ok;
            }
        }
    }

    /* gain restore, from the accumulators before this edge */
    int scale_wr[READERS][TAPS], done = 0;
    memset(scale_wr, 0, sizeof(scale_wr));
    int live_before = live_set;
    if (!busy) {
        /* the freeze bit of the active configuration, not the registered one */
        int loss = (live_set & ~mask) && (live_set & mask);
        int join = mask & ~live_set & record_valid;
        if (fcoef) {
            /* the live set holds under the freeze */
        } else if (loss) {
            busy = 1;
            count = 0;
            old_set = live_set;
            keep_set = live_set & mask;
            live_set = keep_set;
            gain_all = gain_keep = 0;
            memset(branch_gain, 0, sizeof(branch_gain));
            undo = 0;
        } else if (join && !load) {
            /* a returning reader with a record, the lowest first */
            int j = 0;
            while (!((join >> j) & 1)) {
                j++;
            }
            busy = 1;
            count = 8;
            keep_set = live_set & mask;
            live_set |= 1 << j;
            record_valid &= ~(1 << j);
            gain_all = record_num[j];
            gain_keep = record_den[j];
            undo = 1;
        } else {
            live_set |= mask;
        }
    } else {
        for (int t = 4 * count; count < 4 && t < 4 * count + 4; t++) {
            for (int r = 0; r < READERS; r++) {
                int64_t v = tap_en[r][t] ? asr(acc[r][t], 14) * asr(resp_avg[r][t], 3) : 0;
                gain_all += ((old_set >> r) & 1) ? v : 0;
                gain_keep += ((keep_set >> r) & 1) ? v : 0;
                branch_gain[r] += v;
            }
        }
        if (count == 21) {
            if (gain_keep <= 0 || gain_all <= 0) {
                scale = 256;
            } else if (gain_all >= 16 * gain_keep) {
                scale = 4095;
            } else {
                scale = gain_all * 256 / gain_keep;
            }
        }
        for (int t = 4 * (count - 22); count >= 22 && count < 26 && t < 4 * (count - 21); t++) {
            for (int r = 0; r < READERS; r++) {
                scale_in[t][r] = acc[r][t];
            }
        }
        for (int t = 4 * (count - 26); count >= 26 && count <= 29 && !load && t < 4 * (count - 25);
             t++) {
            for (int r = 0; r < READERS; r++) {
                scale_wr[r][t] = ((keep_set >> r) & 1) && tap_en[r][t];
            }
        }
        done = count == 29 && !load;
        for (int r = 0; done && !undo && r < READERS; r++) {
            if (((old_set & ~keep_set) >> r) & 1) {
                record_valid |= 1 << r;
                record_num[r] = gain_all - branch_gain[r];
                record_den[r] = gain_all;
            }
        }
        busy = count != 29;
        count++;
    }
    if (load) {
        busy = 0;
        record_valid = 0;
        live_set = mask;
    }
    ref_take[1] = ref_take[0];
    ref_take[0] = load || done;

    /* bit responses, the newest block and the average of the older ones */
    if (load) {
        memset(resp_last, 0, sizeof(resp_last));
        memset(resp_avg, 0, sizeof(resp_avg));
    } else if (in_resp_valid && !(live_before & ~mask)) {
        for (int r = 0; r < READERS; r++) {
            for (int t = 0; t < TAPS && ((mask >> r) & 1); t++) {
                resp_avg[r][t] += resp_last[r][t] - asr(resp_avg[r][t], 3);
                resp_last[r][t] = in_resp[r][t];
            }
        }
    }
    if (load) {
        for (int r = 0; r < READERS; r++) {
            int cnt = in_taps[r] < 8 ? 8 : (in_taps[r] > 16 ? 16 : in_taps[r]);
            int first = 8 - cnt / 2, win[TAPS];
            for (int t = 0; t < TAPS; t++) {
                win[t] = t >= first && t < first + cnt;
            }
            moment_ref[r] = moment_of(r, win, 1);
        }
    }

    /* stage 8: the live values take the accumulators before this edge, or
       the preset on a load */
    for (int r = 0; r < READERS; r++) {
        for (int t = 0; t < TAPS; t++) {
            live[r][t] = load ? in_preset[r][t] : (int)asr(acc[r][t], 12);
        }
    }
    for (int j = 0; j < TTAPS; j++) {
        int len_next = start ? len : target_len;
        live_target[j] = j >= len_next ? 0 : (load ? in_target[j] : (int)asr(tacc[j], 12));
    }

    /* clamp flags leave one cycle after the clamp */
    memcpy(out_coef_sat, clamp, sizeof(clamp));
    out_target_sat = tap_clamp;
    memset(clamp, 0, sizeof(clamp));
    tap_clamp = 0;
    if (load) {
        bits = 0;
        for (int r = 0; r < READERS; r++) {
            for (int t = 0; t < TAPS; t++) {
                acc[r][t] = (int64_t)in_preset[r][t] * 4096;
            }
        }
        for (int j = 0; j < TTAPS; j++) {
            tacc[j] = j < len ? (int64_t)in_target[j] * 4096 : 0;
        }
    } else if (land.valid && land.gen == gen_d) {
        bits += land.lanes;
        if (bits > BITS_MAX) {
            bits = BITS_MAX;
        }
        for (int r = 0; r < READERS; r++) {
            for (int t = 0; t < TAPS; t++) {
                if (land.branch_en[r] && tap_en[r][t] && !scale_wr[r][t]) {
                    int64_t s = acc[r][t] - land.coef_step[r][t];
                    if (s > COEF_MAX) {
                        s = COEF_MAX;
                        clamp[r] = 1;
                    } else if (s < COEF_MIN) {
                        s = COEF_MIN;
                        clamp[r] = 1;
                    }
                    acc[r][t] = s;
                }
            }
        }
        for (int j = 1; j < TTAPS; j++) {
            if (land.tap_en[j]) {
                int64_t s = tacc[j] + land.tap_step[j];
                if (s > TAP_MAX) {
                    s = TAP_MAX;
                    tap_clamp = 1;
                } else if (s < TAP_MIN) {
                    s = TAP_MIN;
                    tap_clamp = 1;
                }
                tacc[j] = s;
            }
        }
    }

    for (int r = 0; r < READERS; r++) {
        for (int t = 0; t < TAPS; t++) {
            if (scale_wr[r][t]) {
                int64_t v = rnd(scale_in[t][r] * scale, 8);
                if (v > COEF_MAX) {
                    v = COEF_MAX;
                    clamp[r] = 1;
                } else if (v < COEF_MIN) {
                    v = COEF_MIN;
                    clamp[r] = 1;
                }
                acc[r][t] = v;
            }
        }
    }
    if (done) {
        bits = 0;
    }

    /* sector fields */
    if (start) {
        for (int r = 0; r < READERS; r++) {
            int cnt = in_taps[r] < 8 ? 8 : (in_taps[r] > 16 ? 16 : in_taps[r]);
            int first = 8 - cnt / 2;
            for (int t = 0; t < TAPS; t++) {
                tap_en[r][t] = t >= first && t < first + cnt;
            }
            proj_shift[r] = cnt <= 8 ? 5 : (cnt <= 10 ? 6 : (cnt <= 13 ? 7 : 8));
        }
        target_len = len;
        for (int j = 0; j < TTAPS; j++) {
            zone_target[j] = in_target[j];
        }
        coef_mu = cmu;
        target_mu = tmu;
        coef_mu_trk = cmu_trk;
        target_mu_trk = tmu_trk;
        mu_switch = switch_bits;
        freeze_coef = fcoef;
        freeze_target = ftarget;
    }
    /* delay lines */
    for (int s = DELAY_X - 1; s > 0; s--) {
        xpipe[s] = xpipe[s - 1];
    }
    memcpy(xpipe[0].x, in_x, sizeof(in_x));
    xpipe[0].sos = x_sos;
    xpipe[0].n = x_n;
    xpipe[0].gen = gen;
    for (int s = DELAY_C - 1; s > 0; s--) {
        cpipe[s] = cpipe[s - 1];
    }
    memcpy(cpipe[0].sample, in_comb, sizeof(in_comb));
    memcpy(cpipe[0].erase, in_comb_erase, sizeof(in_comb_erase));
    gen = gen_d;
}

int adapt_model_coef(int reader, int tap) { return live[reader][tap]; }
int adapt_model_share_scale(int set) { return share_scale[set]; }
int adapt_model_share_mask(void) { return share_mask; }
int adapt_model_target(int tap) { return target_out(tap); }
int adapt_model_err(int lane) { return out_err[lane]; }
int adapt_model_sample(int lane) { return out_sample[lane]; }
int adapt_model_erase(int lane) { return out_erase[lane]; }
int adapt_model_coef_sat(int reader) { return out_coef_sat[reader]; }
int adapt_model_target_sat(void) { return out_target_sat; }
int adapt_model_bits(void) { return bits; }
int adapt_model_tracking(void) { return bits >= mu_switch; }
int adapt_model_shift_c(void) { return bits >= mu_switch ? coef_mu_trk : coef_mu; }
int adapt_model_shift_t(void) { return bits >= mu_switch ? target_mu_trk : target_mu; }
