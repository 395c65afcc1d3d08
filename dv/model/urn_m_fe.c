/* ============================================================================
 * urn_m_fe.c
 * Reader front end, datasheet section 3
 * ============================================================================
 */

#include "urn_m_int.h"

#define GA_INIT   (1 << 18)
#define GA_MAX    ((1 << 20) - 1)

void urn_m_fe_reset(urn_fe_t *f)
{
    int k;

    /* output stage zero, inner stages erased beats with valid low */
    memset(f, 0, sizeof(*f));
    f->ga = GA_INIT;
    for (k = 0; k < LAT_FE - 1; k++)
        f->r[k].erase = 1;
}

static void fe_cfg_take(urn_fe_cfg_t *c, const urn_sector_cfg_t *a, int r)
{
    c->dc_mu        = a->zone.dc_mu;
    c->gain_mu_acq  = a->zone.gain_mu_acq;
    c->gain_mu_trk  = a->zone.gain_mu_trk;
    c->gain_target  = a->zone.gain_target;
    c->asym         = a->zone.asym[r];
    c->ta_sum_thr   = a->zone.ta_sum_thr;
    c->ta_ovl_thr   = a->zone.ta_ovl_thr;
    c->ta_hang      = a->zone.ta_hang;
    c->ta_max       = a->zone.ta_max;
    c->ta_dead      = a->zone.ta_dead;
    c->dead_level   = a->zone.dead_level;
    c->dead_beats   = a->zone.dead_beats;
    c->rate         = a->zone.rate;
    c->preamble_len = a->glb.preamble_len;
    c->freeze_dc    = a->glb.freeze.dc;
    c->freeze_gain  = a->glb.freeze.gain;
}

static int32_t iabs(int32_t x) { return x < 0 ? -x : x; }

void urn_m_fe_cycle(urn_model_t *m, int r)
{
    const urn_fe_t *pf = &m->p.fe[r];
    urn_fe_t *nf = &m->s.fe[r];
    const urn_adc_beat_t *adc = &m->p.in.adc[r];
    const urn_mark_t *mk = &m->p.in.mark;
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    urn_fe_stage_t st;
    const urn_fe_stage_t *e;
    int k, load;

    /* ---- stage 1: u from the DC state ---- */
    memset(&st, 0, sizeof(st));
    st.mark     = *mk;
    st.valid    = adc->valid;
    st.overload = adc->overload;
    st.active   = mk->in_sector && !mk->servo && ((mask >> r) & 1);
    if (mk->sos) {
        fe_cfg_take(&nf->cfg_q, cfg, r);
    }
    st.cfg = mk->sos ? nf->cfg_q : pf->cfg_q;
    load = mk->sos && cfg->load_preset;
    {
        int32_t dc = load ? 0 : pf->dc;
        for (k = 0; k < LANES; k++)
            st.u[k] = 4 * adc->sample[k] - (int32_t)urn_asr(dc, 10);
    }

    /* preamble bit counter, 2^-12 bit, stops at the end of the preamble */
    {
        uint32_t b = mk->sos ? 0 : pf->bits;
        st.pre = (uint64_t)b < ((uint64_t)st.cfg.preamble_len << 12);
        if (st.active && st.pre)
            b += 8u * (st.cfg.rate >> 12);
        nf->bits = b;
    }
    nf->r[0] = st;

    /* ---- stage 2: product, sums, low-pass and overload count ---- */
    e = &pf->r[0];
    st = *e;
    {
        int32_t g = pf->ga >> 8;
        int32_t sum = 0, mag = 0, lp, ovl;
        for (k = 0; k < LANES; k++) {
            st.p[k] = st.u[k] * g;
            sum += st.u[k];
            mag += iabs(st.u[k]);
        }
        st.sum    = sum;
        st.level  = mag >> 3;
        st.d_step = (int32_t)urn_round_half_up((int64_t)sum * 128, st.cfg.dc_mu);
        lp  = st.mark.sos ? 0 : pf->lp;
        ovl = st.mark.sos ? 0 : pf->ovl;
        if (st.active && st.valid) {
            lp = lp + (int32_t)urn_asr(sum - lp, 2);
            if (st.overload)
                ovl = ovl < 15 ? ovl + 1 : 15;
            else
                ovl = ovl > 0 ? ovl - 1 : 0;
        }
        nf->lp  = lp;
        nf->ovl = ovl;
        st.l_val = lp;
        st.o_val = ovl;
    }
    nf->r[1] = st;

    /* ---- stage 3: w_g, DC update, TA and dead state ---- */
    e = &pf->r[1];
    st = *e;
    {
        uint8_t ta_on = pf->ta_on;
        int32_t hang = pf->hang, nbeats = pf->ta_beats;
        int32_t quiet = pf->quiet;
        uint8_t fired = pf->quiet_fired;
        int cond, dc_run;

        for (k = 0; k < LANES; k++)
            st.wg[k] = (int32_t)urn_sat(urn_asr(st.p[k] + 512, 10), 8);

        if (st.mark.sos) {
            ta_on = 0;
            hang = 0;
            nbeats = 0;
            quiet = 0;
            fired = 0;
        }

        st.ta = 0;
        if (st.active && st.valid) {
            cond = (iabs(st.l_val) > st.cfg.ta_sum_thr) ||
                   (st.cfg.ta_ovl_thr != 0 && st.o_val >= st.cfg.ta_ovl_thr);
            if (!ta_on) {
                if (cond) {
                    ta_on = 1;
                    st.ta_start = 1;
                    hang = 0;
                    nbeats = 1;
                    st.ta = 1;
                }
            } else if (cond) {
                hang = 0;
                nbeats = nbeats < 8191 ? nbeats + 1 : 8191;
                st.ta = 1;
            } else if (hang < st.cfg.ta_hang) {
                hang++;
                nbeats = nbeats < 8191 ? nbeats + 1 : 8191;
                st.ta = 1;
            } else {
                ta_on = 0;
            }
        }

        if (st.ta && st.active && st.valid && st.cfg.ta_max != 0 && st.cfg.ta_dead != 0 &&
            nbeats == (int32_t)st.cfg.ta_max + (int32_t)st.cfg.ta_dead)
            st.dead = 1;

        /* quiet counter */
        if (st.active && st.cfg.dead_beats != 0) {
            int q = !st.valid || st.level < st.cfg.dead_level;
            if (!q) {
                quiet = 0;
                fired = 0;
            } else if (!fired) {
                quiet = quiet < 4095 ? quiet + 1 : 4095;
                if (st.cfg.dead_beats != 0 && quiet == st.cfg.dead_beats) {
                    st.dead = 1;
                    fired = 1;
                }
            }
        }

        /* DC loop */
        dc_run = !st.ta || (st.cfg.ta_max != 0 && nbeats > (int32_t)st.cfg.ta_max);
        if (st.active && st.valid && dc_run && !st.cfg.freeze_dc && !st.kill)
            nf->dc = (int32_t)urn_sat((int64_t)pf->dc + st.d_step, 18);
        else
            nf->dc = pf->dc;

        st.erase = !st.valid || st.ta;
        nf->ta_on = ta_on;
        nf->hang = hang;
        nf->ta_beats = nbeats;
        nf->quiet = quiet;
        nf->quiet_fired = fired;
    }
    nf->r[2] = st;

    /* ---- stage 4: square and gain step ---- */
    e = &pf->r[2];
    st = *e;
    {
        int32_t err = 0;
        for (k = 0; k < LANES; k++)
            err += (int32_t)st.cfg.gain_target - iabs(st.wg[k]);
        st.ga_step = (int32_t)urn_round_half_up((int64_t)err * 256,
                                                st.pre ? st.cfg.gain_mu_acq : st.cfg.gain_mu_trk);
    }
    nf->r[3] = st;

    /* ---- stage 5: asymmetry, gain update, erasure ---- */
    e = &pf->r[3];
    st = *e;
    for (k = 0; k < LANES; k++) {
        int64_t q  = (int64_t)st.wg[k] * st.wg[k];
        int64_t mm = (int64_t)st.cfg.asym * q;
        int32_t w  = (int32_t)urn_sat(st.wg[k] - urn_asr(mm + 4096, 13), 8);
        st.w[k] = st.erase ? 0 : w;
    }
    if (st.active && st.valid && !st.ta && !st.cfg.freeze_gain && !st.kill)
        nf->ga = (int32_t)urn_clamp((int64_t)pf->ga + st.ga_step, 0, GA_MAX);
    else
        nf->ga = pf->ga;
    nf->r[4] = st;

    /* ---- sector load: overrides the writes of this edge ---- */
    if (load) {
        nf->dc = 0;
        nf->ga = GA_INIT;
        nf->r[1].kill = 1;
        nf->r[2].kill = 1;
        nf->r[3].kill = 1;
    }
}
