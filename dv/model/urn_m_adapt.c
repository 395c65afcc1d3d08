/* ============================================================================
 * urn_m_adapt.c
 * Joint LMS on coefficients and target, section 8
 * ============================================================================
 */

#include "urn_m_int.h"

#define SEQ_DATA        3
#define ACC_MAX         ((1 << (COEF_ACC_W - 1)) - 1)
#define ACC_MIN         (-(1 << (COEF_ACC_W - 1)))
#define TACC_MAX        ((1 << (TAP_ACC_W - 1)) - 1)
#define TACC_MIN        (-(1 << (TAP_ACC_W - 1)))

void urn_m_adapt_reset(urn_adapt_t *a)
{
    int r;

    /* nothing adapts before the first sector start */
    memset(a, 0, sizeof(*a));
    a->freeze_coef = 1;
    a->freeze_target = 1;
    for (r = 0; r < MAX_READERS; r++) {
        a->first[r] = 1;
        a->last[r] = 0;
    }
}

/* coefficients on coef_o this cycle; a preset load shows from the next cycle */
void urn_m_adapt_coef(const urn_model_t *m, int16_t coef[MAX_READERS][FIR_TAPS])
{
    memcpy(coef, m->p.adapt.live, sizeof(m->p.adapt.live));
}

/* N / K in the format of the erased-lane scale */
int urn_m_share_even(int live, int clean)
{
    if (clean == 1 && live == 2)
        return 2 * SHARE_ONE;
    if (clean == 1 && live == 3)
        return 3 * SHARE_ONE;
    if (clean == 2 && live == 3)
        return 3 * SHARE_ONE / 2;
    return SHARE_ONE;
}

static int ones(unsigned set)
{
    int n = 0;
    for (; set; set >>= 1)
        n += (int)(set & 1);
    return n;
}

/* target_o: zero at and above the registered target length */
int32_t urn_m_adapt_target(const urn_state_t *p, int j)
{
    return p->adapt.live_target[j];
}

/* first moment about the centre tap over the active window, from the
   accumulators */
static int64_t moment(const int32_t *acc, int first, int last)
{
    int64_t mo = 0;
    int t;
    for (t = first; t <= last; t++)
        mo += (int64_t)(t - 8) * urn_asr(acc[t], 12);
    return mo;
}

/* right shift for the divide of a step's own moment by the sum of
   (t - 8)^2 over the window, by its tap count */
static int proj_shift(int taps)
{
    return taps <= 8 ? 5 : (taps <= 10 ? 6 : (taps <= 13 ? 7 : 8));
}

static int32_t sym(uint8_t hist, int i)
{
    return ((hist >> i) & 1) ? 1 : -1;
}

void urn_m_adapt_cycle(urn_model_t *m)
{
    const urn_adapt_t *pa = &m->p.adapt;
    urn_adapt_t *na = &m->s.adapt;
    const urn_interp_out_t *in = &m->p.interp.r[LAT_INTERP - 1];
    const urn_interp_out_t *ahead = &m->p.interp.r[LAT_INTERP - 2];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    const urn_deep_dec_t *deep = &m->p.pdet.deep[LAT_PDET_DEEP - 3];
    const urn_comb_beat_t *cb = &pa->comb_dly[LAT_PDET_DEEP - 1];
    const urn_adapt_in_t *x = &pa->in_dly[LAT_COMB + LAT_PDET_DEEP - 1];
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    uint8_t in_data = m->p.seq.r[2].state == SEQ_DATA;
    urn_adapt_upd_t u;
    urn_err_beat_t eb;
    int32_t tgt[TARGET_TAPS], err[LANES];
    uint8_t hist, contrib[LANES];
    int16_t xs[MAX_READERS][FIR_TAPS - 1 + LANES];
    int r, t, k, j, n, any, lanes;
    uint8_t start = ahead->ctl.mark.sos;
    uint8_t load = start && cfg->load_preset;
    uint8_t scale_write[MAX_READERS][FIR_TAPS];
    uint8_t freeze_now = cfg->glb.freeze.coef;

    /* ---- sector start, one cycle before the sos beat enters ---- */
    if (start) {
        for (r = 0; r < MAX_READERS; r++) {
            int taps = (int)urn_clamp(cfg->zone.fir_taps[r], 8, 16);
            na->first[r] = (uint8_t)(8 - taps / 2);
            na->last[r] = (uint8_t)(na->first[r] + taps - 1);
        }
        na->target_len = cfg->zone.target_len;
        na->coef_mu = cfg->zone.coef_mu;
        na->target_mu = cfg->zone.target_mu;
        na->coef_mu_trk = cfg->zone.coef_mu_trk;
        na->target_mu_trk = cfg->zone.target_mu_trk;
        na->mu_switch = cfg->zone.mu_switch;
        na->freeze_coef = cfg->glb.freeze.coef;
        na->freeze_target = cfg->glb.freeze.target;
        memcpy(na->zone_target, cfg->zone.target, sizeof(na->zone_target));
        na->epoch = pa->epoch + 1;
    }

    /* ---- delay lines to cycle D ---- */
    for (k = LAT_COMB + LAT_PDET_DEEP - 1; k > 0; k--)
        na->in_dly[k] = pa->in_dly[k - 1];
    na->in_dly[0].ctl = in->ctl;
    memcpy(na->in_dly[0].erase, in->erase, sizeof(in->erase));
    memcpy(na->in_dly[0].sample, in->sample, sizeof(in->sample));
    /* the beat entering on the start cycle still belongs to the old sector */
    na->in_dly[0].epoch = start ? pa->epoch : na->epoch;
    for (k = LAT_PDET_DEEP - 1; k > 0; k--)
        na->comb_dly[k] = pa->comb_dly[k - 1];
    na->comb_dly[0] = m->p.comb.r[LAT_COMB - 1].beat;

    /* ---- stage E: reference, error, conditions ---- */
    n = deep->ctl.n > LANES ? LANES : deep->ctl.n;
    for (j = 0; j < TARGET_TAPS; j++)
        tgt[j] = urn_m_adapt_target(&m->p, j);
    hist = deep->ctl.mark.sos ? 0 : pa->dec_hist;

    /* decisions: bit i of dec holds a[k - i] relative to the lane */
    memset(&eb, 0, sizeof(eb));
    eb.ctl = deep->ctl;
    {
        uint32_t path = hist;    /* newest decision in bit 0 */
        for (k = 0; k < n; k++) {
            int32_t ref = 0;
            path = (path << 1) | (deep->bits[k] & 1);
            for (j = 0; j < TARGET_TAPS; j++)
                ref += tgt[j] * sym((uint8_t)path, j);
            err[k] = (int32_t)urn_sat((int64_t)cb->sample[k] - ref, ERR_W);
            eb.err[k] = (int16_t)err[k];
            eb.sample[k] = cb->sample[k];
            eb.erase[k] = deep->erase[k] | cb->erase[k];
            contrib[k] = !eb.erase[k] && deep->ctl.mark.in_sector && in_data;
        }
        na->dec_hist = (uint8_t)(path & 0xF);
    }
    na->err_q = eb;

    /* FIR input history of the delayed stream */
    for (r = 0; r < MAX_READERS; r++) {
        int nn = x->ctl.n > LANES ? LANES : x->ctl.n;
        for (k = 0; k < nn; k++)
            xs[r][k] = x->sample[r][nn - 1 - k];
        for (k = 0; k < FIR_TAPS - 1; k++)
            xs[r][nn + k] = x->ctl.mark.sos ? 0 : pa->hist[r][k];
        for (k = 0; k < FIR_TAPS - 1; k++)
            na->hist[r][k] = xs[r][k];
    }

    /* ---- gradients ---- */
    memset(&u, 0, sizeof(u));
    u.valid = 1;
    u.epoch = x->epoch;
    any = 0;
    lanes = 0;
    for (k = 0; k < n; k++) {
        any |= contrib[k];
        lanes += contrib[k];
    }
    u.lanes = (uint8_t)((pa->freeze_coef && pa->freeze_target) ? 0 : lanes);
    u.contributes = (uint8_t)any;
    for (r = 0; r < m->readers; r++) {
        int nn = x->ctl.n > LANES ? LANES : x->ctl.n;
        for (t = 0; t < FIR_TAPS; t++) {
            int64_t g = 0;
            for (k = 0; k < n; k++) {
                int idx = (nn - 1 - k) + t;   /* sample k - t, newest first */
                if (contrib[k])
                    g += (int64_t)err[k] * xs[r][idx];
            }
            u.g[r][t] = g;
            u.coef_en[r][t] = any && ((mask >> r) & 1) && !pa->freeze_coef &&
                              t >= pa->first[r] && t <= pa->last[r];
        }
    }
    {
        uint32_t path = hist;
        for (k = 0; k < n; k++) {
            path = (path << 1) | (deep->bits[k] & 1);
            for (j = 1; j < TARGET_TAPS; j++)
                if (contrib[k])
                    u.h[j] += (int64_t)err[k] * sym((uint8_t)path, j);
        }
        for (j = 1; j < TARGET_TAPS; j++)
            u.tap_en[j] = j < pa->target_len && !pa->freeze_target;
    }

    /* ---- update pipeline, written in stage 7 ---- */
    for (k = ADAPT_ACC_LAT - 1; k > 0; k--)
        na->upd[k] = pa->upd[k - 1];
    na->upd[0] = u;

    /* centroid error from the accumulators of cycle D + 1 */
    for (r = 0; r < m->readers; r++)
        na->upd[1].mdiff[r] = moment(pa->acc[r], pa->first[r], pa->last[r]) - pa->mref[r];

    /* stage 4: step sizes from B at the start of cycle D + 4 */
    {
        uint8_t trk = pa->bits >= pa->mu_switch;
        na->upd[4].mu_c = trk ? pa->coef_mu_trk : pa->coef_mu;
        na->upd[4].mu_t = trk ? pa->target_mu_trk : pa->target_mu;
    }

    /* stage 5: target leak from the accumulators of cycle D + 5 */
    for (j = 1; j < TARGET_TAPS; j++) {
        urn_adapt_upd_t *a = &na->upd[5];
        int64_t dist = (int64_t)pa->tacc[j] - 4096 * (int64_t)pa->zone_target[j];
        a->leak[j] = a->contributes ? urn_round_half_up(dist, TARGET_LEAK) : 0;
    }

    /* taps written by the gain restore this cycle, in place of their updates */
    memset(scale_write, 0, sizeof(scale_write));
    if (pa->rescale_busy && !load && pa->rescale_count >= RESCALE_READ + RESCALE_WRITE &&
        pa->rescale_count <= RESCALE_DONE) {
        int from = (pa->rescale_count - RESCALE_READ - RESCALE_WRITE) * RESCALE_GROUP;
        for (r = 0; r < m->readers; r++)
            for (t = from; t < from + RESCALE_GROUP; t++)
                scale_write[r][t] = ((pa->rescale_keep >> r) & 1) && t >= pa->first[r] &&
                                    t <= pa->last[r];
    }

    memcpy(na->coef_sat_q, pa->coef_sat_d, sizeof(na->coef_sat_q));
    na->target_sat_q = pa->target_sat_d;
    memset(na->coef_sat_d, 0, sizeof(na->coef_sat_d));
    na->target_sat_d = 0;
    {
        const urn_adapt_upd_t *a = &pa->upd[ADAPT_ACC_LAT - 1];
        if (a->valid && a->epoch == na->epoch) {
            na->bits = (uint16_t)urn_clamp((int64_t)pa->bits + a->lanes, 0, 65535);
            for (r = 0; r < m->readers; r++) {
                /* the step's own first moment, from the shifted gradient of
                   the active taps, rounded by the shift of the window */
                int qs = proj_shift(pa->last[r] - pa->first[r] + 1);
                int64_t mo = (int64_t)1 << (qs - 1), share;
                for (t = pa->first[r]; t <= pa->last[r]; t++)
                    mo += (int64_t)(t - 8) * urn_asr(a->g[r][t], a->mu_c);
                share = urn_asr(mo, qs);
                for (t = 0; t < FIR_TAPS; t++) {
                    int64_t v, st;
                    if (!a->coef_en[r][t] || scale_write[r][t])
                        continue;
                    st = urn_round_half_up(a->g[r][t], a->mu_c) +
                         2 * (int64_t)(t - 8) * a->mdiff[r] - (int64_t)(t - 8) * share;
                    st = urn_clamp(st, -((int64_t)1 << 25), ((int64_t)1 << 25) - 1);
                    v = (int64_t)pa->acc[r][t] - st;
                    if (v > ACC_MAX || v < ACC_MIN)
                        na->coef_sat_d[r] = 1;
                    na->acc[r][t] = (int32_t)urn_clamp(v, ACC_MIN, ACC_MAX);
                }
            }
            for (j = 1; j < TARGET_TAPS; j++) {
                int64_t v;
                if (!a->tap_en[j])
                    continue;
                v = (int64_t)pa->tacc[j] + urn_round_half_up(a->h[j] * 256, a->mu_t) -
                    a->leak[j];
                if (v > TACC_MAX || v < TACC_MIN)
                    na->target_sat_d = 1;
                na->tacc[j] = (int32_t)urn_clamp(v, TACC_MIN, TACC_MAX);
            }
        }
    }

    /* ---- gain restore after a reader leaves, gated by the freeze of cfg_i ---- */
    na->live_set = pa->live_set;
    na->rec_valid = pa->rec_valid;
    if (!pa->rescale_busy) {
        uint8_t keep = pa->live_set & mask;
        uint8_t back = mask & ~pa->live_set & pa->rec_valid;
        if (freeze_now || load) {
            /* L holds */
        } else if ((pa->live_set & ~mask) && keep) {
            na->rescale_busy = 1;
            na->rescale_count = 0;
            na->rescale_old = pa->live_set;
            na->rescale_keep = keep;
            na->live_set = keep;
            na->gain_all = 0;
            na->gain_keep = 0;
            memset(na->gain_branch, 0, sizeof(na->gain_branch));
            na->undo = 0;
        } else if (back) {
            /* the lowest returning reader with a record gives its share back */
            int b = 0;
            while (!((back >> b) & 1))
                b++;
            na->rescale_busy = 1;
            na->rescale_count = RESCALE_GAIN;
            na->rescale_keep = keep;
            na->gain_all = pa->rec_v[b];
            na->gain_keep = pa->rec_w[b];
            na->undo = 1;
            na->rec_valid = (uint8_t)(pa->rec_valid & ~(1u << b));
            na->live_set = (uint8_t)(pa->live_set | (1u << b));
        } else {
            na->live_set = pa->live_set | mask;
        }
    } else {
        int c = pa->rescale_count;

        /* gain of the branches against the bits, from the averaged response */
        if (c < RESCALE_READS) {
            na->gain_all = pa->gain_all;
            na->gain_keep = pa->gain_keep;
            memcpy(na->gain_branch, pa->gain_branch, sizeof(na->gain_branch));
            for (t = c * RESCALE_GROUP; t < (c + 1) * RESCALE_GROUP; t++) {
                for (r = 0; r < m->readers; r++) {
                    int64_t v;
                    if (t < pa->first[r] || t > pa->last[r])
                        continue;
                    v = urn_asr(pa->acc[r][t], COEF_ACC_W - COEF_W + 2) *
                        urn_asr(pa->resp_u[r][t], 3);
                    na->gain_branch[r] += v;
                    if ((pa->rescale_old >> r) & 1)
                        na->gain_all += v;
                    if ((pa->rescale_keep >> r) & 1)
                        na->gain_keep += v;
                }
            }
        }
        if (c == RESCALE_READ - 1) {
            if (pa->gain_keep <= 0 || pa->gain_all <= 0)
                na->scale = 1 << RESCALE_FRAC;
            else if (pa->gain_all >= 16 * pa->gain_keep)
                na->scale = RESCALE_MAX;
            else
                na->scale = (uint16_t)((pa->gain_all << RESCALE_FRAC) / pa->gain_keep);
        }

        /* every kept branch scaled four taps a cycle, overriding their updates */
        if (c >= RESCALE_READ && c < RESCALE_READ + RESCALE_READS)
            for (t = (c - RESCALE_READ) * RESCALE_GROUP; t < (c - RESCALE_READ + 1) * RESCALE_GROUP; t++)
                for (r = 0; r < m->readers; r++)
                    na->scale_in[t][r] = pa->acc[r][t];
        for (r = 0; r < m->readers; r++)
            for (t = 0; t < FIR_TAPS; t++) {
                int64_t v;
                if (!scale_write[r][t])
                    continue;
                v = urn_round_half_up((int64_t)pa->scale_in[t][r] * pa->scale, RESCALE_FRAC);
                if (v > ACC_MAX || v < ACC_MIN)
                    na->coef_sat_d[r] = 1;
                na->acc[r][t] = (int32_t)urn_clamp(v, ACC_MIN, ACC_MAX);
            }

        /* acquisition steps again, centroid reference retaken, and a record
           of every reader that a restore took out */
        if (c == RESCALE_DONE) {
            na->rescale_busy = 0;
            na->bits = 0;
            for (r = 0; r < MAX_READERS; r++)
                na->mref[r] = moment(na->acc[r], na->first[r], na->last[r]);
            if (!pa->undo)
                for (r = 0; r < m->readers; r++)
                    if (((pa->rescale_old & ~pa->rescale_keep) >> r) & 1) {
                        na->rec_valid |= (uint8_t)(1u << r);
                        na->rec_v[r] = pa->gain_all - pa->gain_branch[r];
                        na->rec_w[r] = pa->gain_all;
                    }
        }
        na->rescale_count = (uint8_t)(c + 1);
    }

    /* responses: the newest block and the average of the blocks before it,
       held for a reader out of the mask and for every reader while a loss
       waits for its restore */
    if (m->p.track.resp_valid[TRACK_RESP_LAT - 1] && !(pa->live_set & ~mask)) {
        for (r = 0; r < MAX_READERS; r++) {
            if (!((mask >> r) & 1))
                continue;
            for (t = 0; t < FIR_TAPS; t++) {
                na->resp_u[r][t] = pa->resp_u[r][t] + pa->resp_q[r][t] - urn_asr(pa->resp_u[r][t], 3);
                na->resp_q[r][t] = m->p.track.resp_dly[TRACK_RESP_LAT - 1][r][t];
            }
        }
    }

    /* ---- erased-lane scales: a sweep of the branch gains every 31 cycles ---- */
    {
        int step = pa->share_step;
        int ok = pa->share_clean && mask == pa->share_sweep_mask && !pa->rescale_busy;
        na->share_step = (uint8_t)(step == SHARE_PUBLISH ? 0 : step + 1);
        if (step == 0) {
            na->share_sweep_mask = mask;
            na->share_clean = !pa->rescale_busy;
        } else {
            na->share_clean = (uint8_t)ok;
        }
        if (step < SHARE_READS) {
            for (r = 0; r < m->readers; r++) {
                int64_t v = 0, c = 0;
                for (t = step * RESCALE_GROUP; t < (step + 1) * RESCALE_GROUP; t++) {
                    if (t < pa->first[r] || t > pa->last[r])
                        continue;
                    v += urn_asr(pa->acc[r][t], COEF_ACC_W - COEF_W + 2) *
                         urn_asr(pa->resp_u[r][t], 3);
                    c += urn_asr(pa->acc[r][t], COEF_ACC_W - COEF_W);
                }
                na->share_gain[r] = (step == 0 ? 0 : pa->share_gain[r]) + v;
                na->share_coef[r] = (step == 0 ? 0 : pa->share_coef[r]) + c;
            }
        }
        if (step == SHARE_PUBLISH && ok) {
            uint8_t live = pa->share_sweep_mask;
            int64_t all = 0, resp_all = 0;
            const int64_t *gain = pa->share_gain;
            unsigned set;
            /* the coefficient sums stand in until a response is known */
            for (r = 0; r < m->readers; r++)
                if ((live >> r) & 1)
                    resp_all += pa->share_gain[r];
            if (resp_all <= 0)
                gain = pa->share_coef;
            for (r = 0; r < m->readers; r++)
                if ((live >> r) & 1)
                    all += gain[r];
            for (set = 0; set < (1u << m->readers); set++) {
                int64_t part = 0;
                if (set == 0 || (set & ~live) || set == live) {
                    na->share_scale[set] = SHARE_ONE;
                    continue;
                }
                for (r = 0; r < m->readers; r++)
                    if ((set >> r) & 1)
                        part += gain[r];
                if (part <= 0 || all <= 0)
                    na->share_scale[set] = (uint16_t)urn_m_share_even(ones(live), ones(set));
                else if (all >= 16 * part)
                    na->share_scale[set] = SHARE_MAX;
                else
                    na->share_scale[set] = (uint16_t)((all << SHARE_FRAC) / part);
            }
            na->share_mask = live;
        }
        if (load) {
            na->share_step = 0;
            na->share_clean = 0;
            na->share_mask = 0;
            na->share_sweep_mask = pa->share_sweep_mask;
            memcpy(na->share_scale, pa->share_scale, sizeof(na->share_scale));
        }
    }

    /* ---- live copies: the accumulators before this edge, or the preset ---- */
    for (r = 0; r < MAX_READERS; r++)
        for (t = 0; t < FIR_TAPS; t++)
            na->live[r][t] = (int16_t)urn_asr(pa->acc[r][t], 12);
    for (j = 0; j < TARGET_TAPS; j++)
        na->live_target[j] = j < na->target_len ? (int16_t)urn_asr(pa->tacc[j], 12) : 0;

    /* ---- preset load, overrides any update of this edge ---- */
    if (load) {
        na->bits = 0;
        na->rescale_busy = 0;
        na->rec_valid = 0;
        na->live_set = mask;
        memset(na->resp_q, 0, sizeof(na->resp_q));
        memset(na->resp_u, 0, sizeof(na->resp_u));
        for (r = 0; r < MAX_READERS; r++) {
            for (t = 0; t < FIR_TAPS; t++)
                na->acc[r][t] = (int32_t)m->p.regs.active_preset[r][t] * 4096;
            na->mref[r] = moment(na->acc[r], na->first[r], na->last[r]);
        }
        for (j = 0; j < TARGET_TAPS; j++)
            na->tacc[j] = j < cfg->zone.target_len ? (int32_t)cfg->zone.target[j] * 4096 : 0;
        for (r = 0; r < MAX_READERS; r++)
            for (t = 0; t < FIR_TAPS; t++)
                na->live[r][t] = m->p.regs.active_preset[r][t];
        for (j = 0; j < TARGET_TAPS; j++)
            na->live_target[j] = j < na->target_len ? cfg->zone.target[j] : 0;
    }
}
