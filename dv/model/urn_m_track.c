/* ============================================================================
 * urn_m_track.c
 * Decision-directed offset tracking and the anchor, section 6.10
 * ============================================================================
 */

#include "urn_m_int.h"

#define SEQ_DATA        3
#define STEP_MAX        255
#define STEP_MIN        (-256)
#define BLOCK_BEATS     31
#define CORR_SHIFT      4
#define SLOPE_SIGN      (-1)
#define SHIFT_MAX       15
#define NOISE_SHIFT     4
#define WEIGHT_BITS     17
#define FIGURE_BITS     20
#define FIGURE_SHIFT    8
#define AVERAGE_SHIFT   3
#define QUAL_THR        24
#define BACK_THR        30
#define NEAR_SHIFT      3
#define BACK_SHIFT      4
#define LIVE_RUN        63

void urn_m_track_reset(urn_track_t *t)
{
    /* anchor 0, shift 0, freeze clear */
    memset(t, 0, sizeof(*t));
}

/* noise shift x_r from the noise average and curvature before the close */
static int noise_shift(int64_t noise, int64_t curvature)
{
    if (curvature <= 0)
        return 0;
    return (32 * noise >= curvature) + (128 * noise >= 5 * curvature) +
           (64 * noise >= 3 * curvature);
}

static int bit_length(uint64_t v)
{
    int n = 0;
    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

/* scaled energy and power of one block close, section 6.10.9 */
static void block_quality(urn_model_t *m, urn_track_qual_t *q, const int64_t acc[MAX_READERS][TRACK_LAGS],
                          const int64_t *power, uint32_t lanes, const uint8_t *clean)
{
    int r, i;

    memset(q, 0, sizeof(*q));
    q->valid = 1;
    for (r = 0; r < m->readers; r++) {
        uint64_t energy = 0, ms = (uint64_t)lanes * (uint64_t)power[r], scaled;
        int n = bit_length(ms), s = n > WEIGHT_BITS ? n - WEIGHT_BITS : 0;
        for (i = 1; i < TRACK_LAGS - 1; i++) {
            int64_t v = urn_asr(acc[r][i], CORR_SHIFT);
            energy += (uint64_t)(v * v);
        }
        scaled = (energy << FIGURE_SHIFT) >> s;
        q->energy[r] = scaled >= (1u << FIGURE_BITS) ? (1 << FIGURE_BITS) - 1 : (int64_t)scaled;
        q->weight[r] = clean[r] && lanes >= TRACK_MIN_LANES ? (int64_t)(ms >> s) : 0;
    }
}

/* figures as they stood three cycles before: the thresholds per reader and
 * the 7/8 and 15/16 relations per pair, which the estimator combines */
void urn_m_track_rank(const urn_track_t *t, int readers, urn_track_rank_t *out)
{
    const int d = 2;
    int r, o;

    memset(out, 0, sizeof(*out));
    for (r = 0; r < readers; r++) {
        int64_t fig = t->figure_dly[d][r], w = t->weight_dly[d][r];
        out->known[r] = t->known_dly[d][r];
        out->qual[r] = out->known[r] && 32 * fig >= QUAL_THR * w;
        out->back[r] = out->known[r] && 32 * fig >= BACK_THR * w;
        for (o = 0; o < readers; o++) {
            int64_t own = fig * t->weight_dly[d][o];
            int64_t other = t->figure_dly[d][o] * w;
            int both = o != r && out->known[r] && t->known_dly[d][o];
            out->better[r][o] = both && own > other;
            out->near[r][o] = both && own >= other - (other >> NEAR_SHIFT);
            out->nearer[r][o] = both && own >= other - (other >> BACK_SHIFT);
        }
    }
}

/* steps of one block close, residues and noise values updated */
static void block_close(urn_model_t *m, urn_track_t *nt, const int64_t acc[MAX_READERS][TRACK_LAGS],
                        uint32_t lanes, int a, const uint8_t *clean, uint8_t mask, uint8_t any_ta,
                        int32_t *step)
{
    const urn_track_t *pt = &m->p.track;
    int64_t rs[MAX_READERS][TRACK_LAGS];
    int r, i;

    for (r = 0; r < m->readers; r++)
        for (i = 0; i < TRACK_LAGS; i++)
            rs[r][i] = urn_asr(acc[r][i], CORR_SHIFT);

    /* the block's responses, on their way to the adaptation engine */
    nt->resp_valid[0] = 1;
    for (r = 0; r < m->readers; r++)
        for (i = 0; i < TRACK_LAGS; i++)
            nt->resp_dly[0][r][i] = (int16_t)rs[r][i];

    for (r = 0; r < m->readers; r++) {
        int64_t pr = 0, curvature = 0, t, q, change;
        uint8_t en = ((mask >> r) & 1) && r != a && clean[a] && !any_ta && !pt->freeze;
        int h;
        if (!en)
            continue;

        /* reader against the anchor's slope, and its own slope against it */
        for (i = 1; i < TRACK_LAGS - 1; i++) {
            int64_t slope = rs[a][i + 1] - rs[a][i - 1];
            pr += rs[r][i] * slope;
            curvature += (rs[r][i + 1] - rs[r][i - 1]) * slope;
        }

        h = pt->align_mu + noise_shift(pt->noise[r], pt->curvature[r]);
        if (h > SHIFT_MAX)
            h = SHIFT_MAX;
        t = SLOPE_SIGN * pr + pt->residue[r];
        q = urn_asr(t, h);
        nt->residue[r] = t - q * ((int64_t)1 << h);
        step[r] = (int32_t)urn_clamp(q, STEP_MIN, STEP_MAX);

        /* noise of the slope term after the step, from blocks of enough lanes */
        if (lanes < TRACK_MIN_LANES)
            continue;
        if (pt->slope_seen[r]) {
            change = pr - pt->slope_old[r];
            change = change < 0 ? -change : change;
            nt->noise[r] = pt->noise[r] + urn_asr(change - pt->noise[r], NOISE_SHIFT);
        }
        nt->slope_old[r] = pr;
        nt->curvature[r] = curvature;
        nt->slope_seen[r] = 1;
    }
}

void urn_m_track_cycle(urn_model_t *m)
{
    const urn_track_t *pt = &m->p.track;
    urn_track_t *nt = &m->s.track;
    const urn_deep_dec_t *deep = &m->p.pdet.deep[LAT_PDET_DEEP - 3];
    const urn_adapt_in_t *xb = &m->p.adapt.in_dly[LAT_COMB + LAT_PDET_DEEP - 1];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    uint8_t fe_sos = m->p.fe[0].r[LAT_FE - 1].mark.sos;
    uint8_t sos = deep->ctl.mark.sos;
    uint8_t data = deep->ctl.mark.in_sector && m->p.seq.r[2].state == SEQ_DATA;
    uint8_t clean[MAX_READERS], block_clean[MAX_READERS], any_ta = 0;
    int32_t step[MAX_READERS];
    int64_t seq[MAX_READERS][TRACK_HIST + LANES];
    int64_t prod[MAX_READERS][TRACK_LAGS];
    int64_t power[MAX_READERS];
    uint8_t flag[TRACK_HIST + LANES];
    uint8_t use[LANES];
    uint32_t lanes = 0;
    int n = deep->ctl.n > LANES ? LANES : deep->ctl.n;
    int a = pt->anchor;
    int r, k, i;

    memset(clean, 0, sizeof(clean));
    memset(block_clean, 0, sizeof(block_clean));
    memset(step, 0, sizeof(step));

    /* ---- clean readers and the TA flags ---- */
    for (r = 0; r < m->readers; r++) {
        uint8_t ta = m->p.fe[r].r[LAT_FE - 1].erase;
        uint8_t on = (mask >> r) & 1;
        if (on && ta)
            any_ta = 1;
        clean[r] = on && !ta && !pt->ta_seen[r];
        nt->ta_seen[r] = fe_sos ? ta : (uint8_t)(pt->ta_seen[r] | ta);

        /* live and out of TA on this cycle and the 63 before it */
        block_clean[r] = on && !ta && pt->live_run[r] == LIVE_RUN;
        nt->live_run[r] = on && !ta ? (uint8_t)(pt->live_run[r] < LIVE_RUN ? pt->live_run[r] + 1
                                                                            : LIVE_RUN)
                                    : 0;
    }

    /* ---- erasure flags of the sequence and the contributing lanes ---- */
    for (i = 0; i < TRACK_HIST; i++)
        flag[i] = sos ? 0 : pt->hist_erase[i];
    for (k = 0; k < LANES; k++)
        flag[TRACK_HIST + k] = k < n ? (uint8_t)(deep->erase[k] & 1) : 0;
    for (k = 0; k < LANES; k++) {
        use[k] = k < n && data;
        for (i = 0; i < TRACK_LAGS; i++)
            use[k] &= !flag[TRACK_HIST + k - i];
    }
    for (i = 0; i < TRACK_HIST; i++)
        nt->hist_erase[i] = flag[n + i];

    /* ---- sequence of the beat and its lag products ---- */
    for (r = 0; r < MAX_READERS; r++) {
        for (i = 0; i < TRACK_HIST; i++)
            seq[r][i] = sos ? 0 : pt->hist[r][i];
        for (k = 0; k < LANES; k++)
            seq[r][TRACK_HIST + k] = k < n ? xb->sample[r][k] : 0;
        for (i = 0; i < TRACK_LAGS; i++) {
            int64_t p = 0;
            for (k = 0; k < n; k++) {
                if (!use[k])
                    continue;
                p += (deep->bits[k] & 1) ? seq[r][TRACK_HIST + k - i]
                                         : -seq[r][TRACK_HIST + k - i];
            }
            prod[r][i] = p;
        }
        for (i = 0; i < TRACK_HIST; i++)
            nt->hist[r][i] = (int16_t)seq[r][n + i];
    }

    /* ---- power of the contributing lanes ---- */
    for (r = 0; r < MAX_READERS; r++) {
        power[r] = 0;
        for (k = 0; k < n; k++)
            if (use[k])
                power[r] += (int64_t)xb->sample[r][k] * xb->sample[r][k];
    }
    for (k = 0; k < n; k++)
        lanes += use[k];

    /* ---- quality pipeline ---- */
    for (k = TRACK_QUAL_LAT - 1; k > 0; k--)
        nt->qpend[k] = pt->qpend[k - 1];
    memset(&nt->qpend[0], 0, sizeof(nt->qpend[0]));

    /* ---- responses to the adaptation engine, section 8.9 ---- */
    for (k = TRACK_RESP_LAT - 1; k > 0; k--) {
        memcpy(nt->resp_dly[k], pt->resp_dly[k - 1], sizeof(nt->resp_dly[k]));
        nt->resp_valid[k] = pt->resp_valid[k - 1];
    }
    nt->resp_valid[0] = 0;

    /* ---- block sums, counter and close ---- */
    if (sos) {
        memset(nt->acc, 0, sizeof(nt->acc));
        memset(nt->residue, 0, sizeof(nt->residue));
        memset(nt->noise, 0, sizeof(nt->noise));
        memset(nt->curvature, 0, sizeof(nt->curvature));
        memset(nt->slope_old, 0, sizeof(nt->slope_old));
        memset(nt->slope_seen, 0, sizeof(nt->slope_seen));
        memset(nt->power, 0, sizeof(nt->power));
        nt->lanes = 0;
        nt->count = 0;
        nt->align_mu = cfg->zone.align_mu;
        nt->freeze = cfg->glb.freeze.align;
    } else if (data) {
        int64_t sum[MAX_READERS][TRACK_LAGS];
        for (r = 0; r < MAX_READERS; r++)
            for (i = 0; i < TRACK_LAGS; i++)
                sum[r][i] = pt->acc[r][i] + prod[r][i];
        for (r = 0; r < MAX_READERS; r++)
            power[r] += pt->power[r];
        lanes += pt->lanes;
        if (pt->count + 1 == BLOCK_BEATS) {
            block_close(m, nt, (const int64_t (*)[TRACK_LAGS])sum, lanes, a, clean, mask, any_ta,
                        step);
            block_quality(m, &nt->qpend[0], (const int64_t (*)[TRACK_LAGS])sum, power, lanes,
                          block_clean);
            memset(nt->acc, 0, sizeof(nt->acc));
            memset(nt->power, 0, sizeof(nt->power));
            nt->lanes = 0;
            nt->count = 0;
        } else {
            memcpy(nt->acc, sum, sizeof(nt->acc));
            memcpy(nt->power, power, sizeof(nt->power));
            nt->lanes = lanes;
            nt->count = (uint8_t)(pt->count + 1);
        }
    }

    /* ---- steps to step_o on cycle D + TRACK_STEP_LAT ---- */
    for (k = TRACK_STEP_LAT - 2; k > 0; k--)
        memcpy(nt->pend[k], pt->pend[k - 1], sizeof(nt->pend[k]));
    memcpy(nt->pend[0], step, sizeof(nt->pend[0]));
    memcpy(nt->step, pt->pend[TRACK_STEP_LAT - 2], sizeof(nt->step));

    /* an sos beat cancels every block still on its way to step_o */
    if (sos) {
        memset(nt->pend, 0, sizeof(nt->pend));
        memset(nt->step, 0, sizeof(nt->step));
        memset(nt->qpend, 0, sizeof(nt->qpend));
    }

    /* ---- own-track quality, cleared by a preset load and outside the mask ---- */
    memcpy(nt->figure_dly[2], pt->figure_dly[1], sizeof(nt->figure_dly[2]));
    memcpy(nt->weight_dly[2], pt->weight_dly[1], sizeof(nt->weight_dly[2]));
    memcpy(nt->known_dly[2], pt->known_dly[1], sizeof(nt->known_dly[2]));
    memcpy(nt->figure_dly[1], pt->figure_dly[0], sizeof(nt->figure_dly[1]));
    memcpy(nt->weight_dly[1], pt->weight_dly[0], sizeof(nt->weight_dly[1]));
    memcpy(nt->known_dly[1], pt->known_dly[0], sizeof(nt->known_dly[1]));
    memcpy(nt->figure_dly[0], pt->figure, sizeof(nt->figure_dly[0]));
    memcpy(nt->weight_dly[0], pt->weight, sizeof(nt->weight_dly[0]));
    memcpy(nt->known_dly[0], pt->known, sizeof(nt->known_dly[0]));
    if (sos && cfg->load_preset) {
        memset(nt->figure, 0, sizeof(nt->figure));
        memset(nt->weight, 0, sizeof(nt->weight));
        memset(nt->known, 0, sizeof(nt->known));
    } else if (!sos && pt->qpend[TRACK_QUAL_LAT - 1].valid) {
        const urn_track_qual_t *q = &pt->qpend[TRACK_QUAL_LAT - 1];
        for (r = 0; r < m->readers; r++) {
            if (q->weight[r] < (1 << (WEIGHT_BITS - 1)))
                continue;
            if (pt->known[r]) {
                nt->figure[r] = pt->figure[r] + urn_asr(q->energy[r] - pt->figure[r], AVERAGE_SHIFT);
                nt->weight[r] = pt->weight[r] + urn_asr(q->weight[r] - pt->weight[r], AVERAGE_SHIFT);
            } else {
                nt->figure[r] = q->energy[r];
                nt->weight[r] = q->weight[r];
            }
            nt->known[r] = 1;
        }
    }
    for (r = 0; r < m->readers; r++) {
        if (!((mask >> r) & 1)) {
            nt->figure[r] = 0;
            nt->weight[r] = 0;
            nt->known[r] = 0;
        }
    }

    /* ---- tracking anchor: acquisition load, else handover ---- */
    if (m->p.align.anchor_load) {
        nt->anchor = m->p.align.anchor_est;
    } else if (!clean[a]) {
        for (k = 1; k < m->readers; k++) {
            r = (a + k) % m->readers;
            if (clean[r]) {
                nt->anchor = (uint8_t)r;
                break;
            }
        }
    }
}
