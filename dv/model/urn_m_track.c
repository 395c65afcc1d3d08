/* ============================================================================
 * urn_m_track.c
 * Offset tracking against the reference reader, section 6.10
 * ============================================================================
 */

#include "urn_m_int.h"

#define SEQ_DATA        3
#define STEP_MAX        255
#define STEP_MIN        (-256)

void urn_m_track_reset(urn_track_t *t)
{
    /* shift 0, freeze clear */
    memset(t, 0, sizeof(*t));
}

void urn_m_track_cycle(urn_model_t *m)
{
    const urn_track_t *pt = &m->p.track;
    urn_track_t *nt = &m->s.track;
    const urn_err_beat_t *eb = &m->p.adapt.err_q;
    const urn_track_beat_t *xb = &pt->dly[TRACK_DLY - 1];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    uint8_t any_ta = 0, sos = eb->ctl.mark.sos;
    uint8_t fe_sos = m->p.fe[0].r[LAT_FE - 1].mark.sos;
    int n = eb->ctl.n > LANES ? LANES : eb->ctl.n;
    int r, k, ref = -1;
    uint8_t contrib[LANES];

    /* ---- interpolated beats delayed to meet their error ---- */
    for (k = TRACK_DLY - 1; k > 0; k--)
        nt->dly[k] = pt->dly[k - 1];
    memcpy(nt->dly[0].x, m->p.interp.r[LAT_INTERP - 1].sample, sizeof(nt->dly[0].x));

    /* seq_state_i one cycle back */
    nt->data_q = m->p.seq.r[2].state == SEQ_DATA;

    /* ---- cycle E: reference among the clean readers, reader enables ---- */
    for (r = 0; r < m->readers; r++) {
        uint8_t ta = m->p.fe[r].r[LAT_FE - 1].erase;
        if (((mask >> r) & 1) && ta)
            any_ta = 1;
        if (ref < 0 && ((mask >> r) & 1) && !ta && !pt->ta_seen[r])
            ref = r;
        nt->ta_seen[r] = fe_sos ? ta : (uint8_t)(pt->ta_seen[r] | ta);
    }

    /* lane conditions */
    for (k = 0; k < LANES; k++) {
        uint8_t pred = k == 0 ? pt->hist_valid && !pt->hist_erase : !eb->erase[k - 1];
        contrib[k] = k < n && !eb->erase[k] && pred && eb->ctl.mark.in_sector && pt->data_q;
    }

    /* terms against the reference, summed at once since every sum is exact */
    for (r = 0; r < MAX_READERS; r++) {
        int64_t g = 0;
        if (ref >= 0 && r < m->readers) {
            for (k = 0; k < n; k++) {
                int64_t xr0 = k == 0 ? pt->hist_x[r] : xb->x[r][k - 1];
                int64_t xp0 = k == 0 ? pt->hist_x[ref] : xb->x[ref][k - 1];
                if (contrib[k])
                    g += xr0 * xb->x[ref][k] - (int64_t)xb->x[r][k] * xp0;
            }
        }
        nt->s1.g[r] = g;
        nt->s1.en[r] = r < m->readers && ((mask >> r) & 1) && r != ref && !any_ta;
    }
    nt->s1.sos = sos;

    /* history of the last valid lane */
    if (n > 0) {
        for (r = 0; r < MAX_READERS; r++)
            nt->hist_x[r] = xb->x[r][n - 1];
        nt->hist_erase = eb->erase[n - 1];
        nt->hist_valid = 1;
    } else if (sos) {
        nt->hist_valid = 0;
    }

    /* ---- cycle E + 1: gradient ---- */
    nt->s2 = pt->s1;

    /* ---- cycle E + 2: residue, shift, clamp and gating ---- */
    if (pt->s2.sos) {
        nt->align_mu = cfg->zone.align_mu;
        nt->freeze = cfg->glb.freeze.align;
        for (r = 0; r < MAX_READERS; r++) {
            nt->step[r] = 0;
            nt->residue[r] = 0;
        }
        return;
    }
    for (r = 0; r < MAX_READERS; r++) {
        int h = pt->align_mu;
        int64_t tt = pt->s2.g[r] + pt->residue[r];
        int64_t q = urn_asr(tt, h);
        if (pt->s2.en[r] && !pt->freeze) {
            nt->step[r] = (int32_t)urn_clamp(q, STEP_MIN, STEP_MAX);
            nt->residue[r] = (uint32_t)(tt - q * ((int64_t)1 << h));
        } else {
            nt->step[r] = 0;
        }
    }
}
