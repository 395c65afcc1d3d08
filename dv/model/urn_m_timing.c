/* ============================================================================
 * urn_m_timing.c
 * NCO, Mueller-Muller detector and loop filter, section 5
 * ============================================================================
 */

#include "urn_m_int.h"

#define T_MIN           0x410000
#define T_MAX           0xB00000
#define CAND_W          29
#define TERM_W          17
#define GEAR_BITS       1024
#define EIGHT           ((int64_t)8 << NCO_FRAC_W)

void urn_m_timing_reset(urn_timing_t *t)
{
    int j;

    /* state of a reload with phase 0 and period 2.0, loop open */
    memset(t, 0, sizeof(*t));
    t->phase = EIGHT;
    t->t_acc = 0x80000000u;
    t->period = t->t_acc >> 8;
    for (j = 0; j < CAND_N; j++)
        t->cand[j] = (int64_t)(2 * j - 8) << NCO_FRAC_W;
    t->per_sos = 0x800000u;
    t->acq_per = 0x800000u;
}

void urn_m_timing_cycle(urn_model_t *m)
{
    const urn_timing_t *pt = &m->p.timing;
    urn_timing_t *nt = &m->s.timing;
    const urn_mark_t *mk = &m->p.skew_mark[LAT_SKEW - 1];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    const urn_fast_dec_t *fast = &m->p.pdet.fast[LAT_PDET_FAST - 1];
    uint8_t tracked = pt->flag[TED_FLAG_LEN - 1];
    int64_t a_pos[CAND_N];
    int64_t prop = 0, delta = 0;
    int i, k, cnt, reload;

    /* ---- reload requests, acting on the next cycle ---- */
    reload = pt->req;
    nt->req = 0;
    if (mk->sos) {
        nt->kp = cfg->zone.timing_kp;
        nt->ki = cfg->zone.timing_ki;
        nt->freeze = cfg->glb.freeze.timing;
        nt->per_sos = (uint32_t)urn_clamp(cfg->zone.period, T_MIN, T_MAX);
        nt->req = 1;
        nt->req_sos = 1;
    } else if (m->p.align.acq_load) {
        nt->acq_phase = m->p.align.acq_phase;
        nt->acq_per = (uint32_t)urn_clamp(m->p.align.acq_period, T_MIN, T_MAX);
        nt->req = 1;
        nt->req_sos = 0;
    }
    if (reload || pt->ref_req)
        tracked = 0;

    /* ---- refinement of the loaded period, acting on the next cycle ---- */
    nt->ref_req = 0;
    if (m->p.align.ref_load && pt->tracking && !mk->sos && !pt->req) {
        nt->ref_req = 1;
        nt->ref_period = m->p.align.ref_period;
        nt->ref_phase = m->p.align.ref_phase;
    }

    /* ---- Mueller-Muller terms of the detector's outputs ---- */
    {
        int sp = pt->kp, si = pt->ki;
        uint8_t pe = pt->hist_e, pv = pt->hist_valid;
        uint8_t any_erase = 0;
        int n = fast->n > LANES ? LANES : fast->n;

        /* acquisition gear while G is above zero, integral shifts from 6 by two */
        if (pt->gear > 0) {
            sp = sp > 0 ? sp - 1 : 0;
            si = si >= 6 ? si - 2 : (si > 0 ? si - 1 : 0);
        }

        for (k = 0; k < n; k++) {
            uint8_t e = fast->erase[k];
            any_erase |= e;
            if (tracked && !e && !pe && (k > 0 || pv)) {
                int64_t z = fast->ted[k];
                prop  += urn_sat(urn_asr(z, sp), TERM_W);
                delta += urn_sat(urn_asr(z, si), TERM_W);
            }
            pe = e;
            pv = 1;
        }
        if (any_erase || !tracked || pt->freeze)
            delta = 0;
        if (!tracked)
            prop = 0;
        nt->delta = delta;

        if (tracked)
            nt->gear = pt->gear > (uint32_t)n ? pt->gear - (uint32_t)n : 0;
        if (!tracked) {
            nt->hist_valid = 0;
        } else if (n > 0) {
            nt->hist_e = pe;
            nt->hist_valid = 1;
        }
    }

    /* ---- candidates with p of this cycle, period with delta of the last ---- */
    {
        int64_t t = pt->t_acc >> 8;
        for (i = 0; i < CAND_N; i++)
            nt->cand[i] = urn_wrap(i * t + prop - EIGHT + (pt->ref_req ? pt->ref_phase : 0), CAND_W);
        if (pt->ref_req)
            nt->t_acc = (uint32_t)urn_clamp((int64_t)pt->t_acc + pt->delta +
                                                ((int64_t)pt->ref_period << 8),
                                            (int64_t)T_MIN << 8, (int64_t)T_MAX << 8);
        else if ((pt->delta > 0 && pt->t_acc >= ((uint32_t)T_MAX << 8) - (1u << 19)) ||
            (pt->delta < 0 && pt->t_acc < ((uint32_t)T_MIN << 8) + (1u << 19)))
            nt->t_acc = pt->t_acc;
        else
            nt->t_acc = (uint32_t)((int64_t)pt->t_acc + pt->delta);
    }

    /* ---- phase stage ---- */
    for (i = 0; i < CAND_N; i++)
        a_pos[i] = urn_wrap(pt->phase + pt->cand[i], CAND_W);
    memset(&nt->nco, 0, sizeof(nt->nco));
    cnt = 0;
    for (k = 0; k < LANES; k++) {
        int j = pt->n_reg + k;
        if (a_pos[j] < EIGHT) {
            nt->nco.pos[k] = (int32_t)urn_wrap(urn_asr(a_pos[j], NCO_FRAC_W - POS_FRAC_W), POS_W);
            cnt++;
        } else {
            break;
        }
    }
    nt->nco.n = (uint8_t)cnt;
    nt->phase = urn_wrap(a_pos[pt->n_reg], PHASE_W);
    nt->n_reg = (uint8_t)cnt;
    nt->instants = pt->instants + (uint64_t)cnt;

    /* ---- tracked flags beside the beat ---- */
    for (i = TED_FLAG_LEN - 1; i > 0; i--)
        nt->flag[i] = pt->flag[i - 1];
    nt->flag[0] = pt->tracking;

    /* The terms of beats that left before the refinement would correct an
     * error that it has already removed, so they are dropped as on a reload. */
    if (pt->ref_req)
        memset(nt->flag, 0, sizeof(nt->flag));

    /* ---- reload cycle ---- */
    if (reload) {
        int64_t per = pt->req_sos ? pt->per_sos : pt->acq_per;
        int64_t ph = pt->req_sos ? 0 : pt->acq_phase;
        nt->t_acc = (uint32_t)(per << 8);
        for (i = 0; i < CAND_N; i++)
            nt->cand[i] = urn_wrap(i * per - EIGHT, CAND_W);
        nt->phase = urn_wrap(ph + EIGHT, PHASE_W);
        nt->n_reg = 0;
        nt->tracking = !pt->req_sos;
        nt->gear = pt->req_sos ? 0 : GEAR_BITS;
        memset(nt->flag, 0, sizeof(nt->flag));
    }
    nt->period = nt->t_acc >> 8;
}
