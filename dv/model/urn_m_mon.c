/* ============================================================================
 * urn_m_mon.c
 * MSE, power and SNR estimator, section 12
 * ============================================================================
 */

#include "urn_m_int.h"

#define MON_DLY         10

#define SLIP_BLOCK      1024
#define SLIP_SHIFT      7       /* L = M2 x 1024 / 8 */

/* piecewise-linear log2 in Q.8 */
static int32_t plog2(uint64_t x)
{
    int e = 63;
    uint32_t f;
    if (x == 0)
        return 0;
    while (!((x >> e) & 1))
        e--;
    if (e >= 8)
        f = (uint32_t)((x >> (e - 8)) & 0xFF);
    else
        f = (uint32_t)((x << (8 - e)) & 0xFF);
    return 256 * e + (int32_t)f;
}

void urn_m_mon_cycle(urn_model_t *m)
{
    const urn_mon_t *pm = &m->p.mon;
    urn_mon_t *nm = &m->s.mon;
    const urn_err_beat_t *eb = &m->p.adapt.err_q;
    int n = eb->ctl.n > LANES ? LANES : eb->ctl.n;
    uint8_t done = 0, slip = 0;
    uint32_t mse = 0, pw = 0;
    int32_t snr = 0;
    int k;

    if (eb->ctl.mark.sos) {
        uint8_t w = m->p.regs.active.glb.mon_window;
        nm->win = w < 3 ? 3 : w;
        nm->count = 0;
        nm->se = 0;
        nm->sp = 0;
        int32_t main_tap = m->p.regs.active.zone.target[0];
        nm->slip_limit = (uint32_t)(main_tap * main_tap) << SLIP_SHIFT;
        nm->slip_count = 0;
        nm->slip_checked = 0;
        nm->slip_over = 0;
        nm->slip_raised = 0;
        nm->slip_se = 0;
        nm->slip_sectors++;
    }
    if (eb->ctl.mark.in_sector) {
        for (k = 0; k < n; k++) {
            if (eb->erase[k])
                continue;
            nm->se += (uint64_t)((int64_t)eb->err[k] * eb->err[k]);
            nm->sp += (uint64_t)((int64_t)eb->sample[k] * eb->sample[k]);
            nm->count++;
            if (nm->count == (1ull << nm->win)) {
                done = 1;
                mse = (uint32_t)(nm->se >> nm->win);
                pw = (uint32_t)(nm->sp >> nm->win);
                snr = nm->se == 0 ? 32767
                      : (int32_t)urn_wrap(urn_asr((int64_t)(plog2(nm->sp) - plog2(nm->se)) * 3083, 10), 16);
                nm->count = 0;
                nm->se = 0;
                nm->sp = 0;
            }

            /* slip check blocks */
            nm->slip_se += (uint64_t)((int64_t)eb->err[k] * eb->err[k]);
            nm->slip_count++;
            if (nm->slip_count == SLIP_BLOCK) {
                uint8_t over = nm->slip_se > nm->slip_limit;
                if (nm->slip_over && over && !nm->slip_raised) {
                    slip = 1;
                    nm->slip_raised = 1;
                }
                nm->slip_over = nm->slip_checked && over;
                nm->slip_checked = 1;
                nm->slip_count = 0;
                nm->slip_se = 0;
            }
        }
    }

    /* results and their pulse ten cycles after the error beat */
    for (k = MON_DLY - 1; k > 0; k--) {
        nm->valid_dly[k] = pm->valid_dly[k - 1];
        nm->mse_dly[k] = pm->mse_dly[k - 1];
        nm->pow_dly[k] = pm->pow_dly[k - 1];
        nm->snr_dly[k] = pm->snr_dly[k - 1];
        nm->slip_dly[k] = pm->slip_dly[k - 1];
    }
    nm->valid_dly[0] = done;
    nm->slip_dly[0] = slip;
    nm->mse_dly[0] = mse;
    nm->pow_dly[0] = pw;
    nm->snr_dly[0] = snr;
    if (pm->valid_dly[MON_DLY - 2]) {
        nm->mse = pm->mse_dly[MON_DLY - 2];
        nm->power = pm->pow_dly[MON_DLY - 2];
        nm->snr = pm->snr_dly[MON_DLY - 2];
    }
}

/* ============================================================================
 * Capture buffer, sections 12.4 to 12.7
 * ============================================================================
 */

static void rec_put(uint32_t *rec, int lsb, int width, uint32_t v)
{
    int i;
    for (i = 0; i < width; i++)
        if ((v >> i) & 1u)
            rec[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
}

/* record of the beat on the capture point in the cycle just ended */
static void cap_record(const urn_model_t *m, uint32_t ctrl, uint32_t *rec)
{
    const urn_state_t *p = &m->p;
    int r, k;

    memset(rec, 0, CAP_WORDS * sizeof(uint32_t));
    if (!(ctrl & 1u)) {
        for (r = 0; r < m->readers; r++) {
            const urn_adc_beat_t *a = &p->in.adc[r];
            for (k = 0; k < LANES; k++)
                rec_put(rec, 50 * r + 6 * k, 6, (uint32_t)a->sample[k] & 0x3Fu);
            rec_put(rec, 50 * r + 48, 1, a->overload & 1u);
            rec_put(rec, 50 * r + 49, 1, a->valid & 1u);
        }
        rec_put(rec, 150, 1, p->in.rg_prev & 1u);
        rec_put(rec, 151, 1, p->in.mark.servo & 1u);
    } else {
        const urn_err_beat_t *eb = &p->adapt.err_q;
        int n = eb->ctl.n > LANES ? LANES : eb->ctl.n;
        int shift = (int)((ctrl >> 4) & 7u);
        for (k = 0; k < n; k++) {
            int64_t e = urn_clamp(urn_asr(eb->err[k], shift), -32, 31);
            rec_put(rec, 10 * k, 10, (uint32_t)urn_asr(eb->sample[k], 2) & 0x3FFu);
            rec_put(rec, 80 + 6 * k, 6, (uint32_t)e & 0x3Fu);
            rec_put(rec, 128 + k, 1, p->mon.cap.dec[k] & 1u);
            rec_put(rec, 136 + k, 1, eb->erase[k] & 1u);
        }
        rec_put(rec, 144, 4, eb->ctl.n & 0xFu);
        rec_put(rec, 148, 1, eb->ctl.mark.servo & 1u);
        rec_put(rec, 149, 1, eb->ctl.mark.eos_servo & 1u);
        rec_put(rec, 150, 1, eb->ctl.mark.eos & 1u);
        rec_put(rec, 151, 1, eb->ctl.mark.sos & 1u);
        rec_put(rec, 152, 1, eb->ctl.mark.in_sector & 1u);
    }
}

/* events: the STICKY and INT_STATUS bits set at the end of this cycle */
void urn_m_cap_cycle(urn_model_t *m, uint32_t events)
{
    const urn_cap_t *pc = &m->p.mon.cap;
    urn_cap_t *nc = &m->s.mon.cap;
    urn_regs_t *g = &m->s.regs;
    uint8_t arm = g->cap_arm, stop = g->cap_stop, stop_now = 0;
    const urn_deep_dec_t *deep = &m->p.pdet.deep[LAT_PDET_DEEP - 3];
    int k;

    g->cap_arm = 0;
    g->cap_stop = 0;

    /* commands of the write that completes on this cycle */
    if (arm) {
        nc->eng = CAP_ARMED;
        nc->ctrl = m->p.regs.cap_ctrl;
        nc->taken = 0;
        nc->wr_addr = 0;
        nc->state = CAP_ARMED;
        nc->count = 0;
        nc->wrapped = 0;
        nc->oldest = 0;
    } else if (stop && pc->eng == CAP_ARMED) {
        nc->eng = CAP_STOPPED;
        nc->state = CAP_STOPPED;
    } else if (stop && pc->eng == CAP_RUNNING) {
        nc->eng = CAP_STOPPED;
        stop_now = 1;
    }

    /* write of the beat taken last cycle, and the status it updates; an arm drops it */
    if (pc->pend && !arm) {
        memcpy(m->cap_ram[pc->pend_addr], pc->pend_rec, sizeof(pc->pend_rec));
        if (pc->count == CAP_DEPTH)
            nc->wrapped = 1;
        nc->count = pc->count < CAP_DEPTH ? pc->count + 1 : CAP_DEPTH;
        nc->oldest = nc->wrapped ? (uint16_t)((pc->pend_addr + 1) % CAP_DEPTH) : 0;
        nc->state = (pc->pend_last || stop_now) ? CAP_STOPPED : CAP_RUNNING;
    }
    nc->pend = 0;

    /* beat of this cycle */
    if (nc->eng == CAP_ARMED || nc->eng == CAP_RUNNING) {
        uint32_t c = nc->ctrl;
        uint8_t take = 0, last = 0;
        if (nc->eng == CAP_ARMED) {
            take = !((c >> 15) & 1u) || ((events >> ((c >> 8) & 31u)) & 1u);
        } else {
            take = 1;
            last = (((c >> 23) & 1u) && ((events >> ((c >> 16) & 31u)) & 1u)) ||
                   (!((c >> 1) & 1u) && nc->taken + 1 >= CAP_DEPTH);
        }
        if (take) {
            nc->pend = 1;
            nc->pend_last = last;
            nc->pend_addr = nc->wr_addr;
            cap_record(m, c, nc->pend_rec);
            nc->wr_addr = (uint16_t)((nc->wr_addr + 1) % CAP_DEPTH);
            nc->taken++;
            nc->eng = last ? CAP_STOPPED : CAP_RUNNING;
        }
    }

    /* decisions on deep_i, for the error beat of the next cycle */
    for (k = 0; k < LANES; k++)
        nc->dec[k] = deep->bits[k];
}
