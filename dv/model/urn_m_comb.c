/* ============================================================================
 * urn_m_comb.c
 * FIR branches and sum, section 7
 * ============================================================================
 */

#include "urn_m_int.h"

void urn_m_comb_cycle(urn_model_t *m)
{
    const urn_comb_t *pc = &m->p.comb;
    urn_comb_t *nc = &m->s.comb;
    const urn_interp_out_t *in = &m->p.interp.r[LAT_INTERP - 1];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    int16_t coef[MAX_READERS][FIR_TAPS];
    urn_comb_out_t o;
    int r, k, t, n = in->ctl.n > LANES ? LANES : in->ctl.n;
    int masked = 0;
    uint8_t first[MAX_READERS], last[MAX_READERS];
    /* scale table of the adaptation engine, taken with the beat */
    const uint16_t *table = m->p.adapt.share_scale;
    int shares = m->p.adapt.share_mask == mask;

    urn_m_adapt_coef(m, coef);
    memset(&o, 0, sizeof(o));
    o.beat.ctl = in->ctl;
    o.samples = pc->r[0].samples;

    /* active window of the sector */
    for (r = 0; r < MAX_READERS; r++) {
        if (in->ctl.mark.sos) {
            int taps = (int)urn_clamp(cfg->zone.fir_taps[r], 8, 16);
            first[r] = (uint8_t)(8 - taps / 2);
            last[r] = (uint8_t)(first[r] + taps - 1);
            nc->first_q[r] = first[r];
            nc->last_q[r] = last[r];
        } else {
            first[r] = pc->first_q[r];
            last[r] = pc->last_q[r];
        }
    }

    /* live readers (N) */
    for (r = 0; r < m->readers; r++)
        masked += (mask >> r) & 1;

    for (k = 0; k < n; k++) {
        int64_t total = 0;
        int sat = 0, clean = 0;
        uint8_t er = 0, live = 0, feed = 0;
        for (r = 0; r < m->readers; r++) {
            int64_t acc = 0;
            uint8_t spoilt = 0;
            /* section 7.3: lane k is spoilt when any of x_r[k - L_r] to
             * x_r[k] is erased; samples before the sector are not */
            for (t = 0; t <= last[r]; t++) {
                int idx = k - t;
                if (idx >= 0)
                    spoilt |= in->erase[r];
                else if (!in->ctl.mark.sos)
                    spoilt |= pc->hist_erase[r][-idx - 1];
            }
            for (t = first[r]; t <= last[r]; t++) {
                int idx = k - t;
                int32_t x;
                if (idx >= 0)
                    x = in->sample[r][idx];
                else if (in->ctl.mark.sos)
                    x = 0;
                else
                    x = pc->hist[r][-idx - 1];
                acc += (int64_t)coef[r][t] * x;
            }
            o.branch[r][k] = (int16_t)urn_sat(urn_asr(acc + 256, 9), COMB_W);
            if (((mask >> r) & 1) && !spoilt) {
                total += acc;
                clean++;
                live = 1;
                feed |= (uint8_t)(1u << r);
            }
            if ((mask >> r) & 1)
                er |= spoilt;
        }
        {
            /* section 7.3: an erased lane scaled by the reciprocal of the
               shares of the branches that feed it, or by N / K */
            int64_t scale = SHARE_ONE, c, cs;
            if (er && clean > 0)
                scale = shares ? table[feed] : urn_m_share_even(masked, clean);
            c = urn_asr(total * scale + (1 << (8 + SHARE_FRAC)), 9 + SHARE_FRAC);
            cs = urn_sat(c, COMB_W);
            sat |= (cs != c);
            o.beat.sample[k] = (int16_t)cs;
        }
        o.beat.erase[k] = er;
        o.empty[k] = er && !live;
        o.sat |= (uint8_t)sat;
    }
    o.samples += (uint64_t)n;

    /* history: 15 newest samples and their erasure flags, newest first */
    for (r = 0; r < m->readers; r++) {
        int16_t h[FIR_TAPS - 1 + LANES];
        uint8_t he[FIR_TAPS - 1 + LANES];
        int j;
        for (j = 0; j < n; j++) {
            h[j] = in->sample[r][n - 1 - j];
            he[j] = in->erase[r];
        }
        for (j = 0; j < FIR_TAPS - 1; j++) {
            h[n + j] = in->ctl.mark.sos ? 0 : pc->hist[r][j];
            he[n + j] = in->ctl.mark.sos ? 0 : pc->hist_erase[r][j];
        }
        for (j = 0; j < FIR_TAPS - 1; j++) {
            nc->hist[r][j] = h[j];
            nc->hist_erase[r][j] = he[j];
        }
    }

    nc->r[2] = pc->r[1];
    nc->r[1] = pc->r[0];
    nc->r[0] = o;
}
