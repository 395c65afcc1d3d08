/* ============================================================================
 * urn_m_mon.c
 * MSE, power and SNR estimator, section 12
 * ============================================================================
 */

#include "urn_m_int.h"

#define MON_DLY         10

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
    uint8_t done = 0;
    uint32_t mse = 0, pw = 0;
    int32_t snr = 0;
    int k;

    if (eb->ctl.mark.sos) {
        uint8_t w = m->p.regs.active.glb.mon_window;
        nm->win = w < 3 ? 3 : w;
        nm->count = 0;
        nm->se = 0;
        nm->sp = 0;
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
        }
    }

    /* results and their pulse ten cycles after the error beat */
    for (k = MON_DLY - 1; k > 0; k--) {
        nm->valid_dly[k] = pm->valid_dly[k - 1];
        nm->mse_dly[k] = pm->mse_dly[k - 1];
        nm->pow_dly[k] = pm->pow_dly[k - 1];
        nm->snr_dly[k] = pm->snr_dly[k - 1];
    }
    nm->valid_dly[0] = done;
    nm->mse_dly[0] = mse;
    nm->pow_dly[0] = pw;
    nm->snr_dly[0] = snr;
    if (pm->valid_dly[MON_DLY - 2]) {
        nm->mse = pm->mse_dly[MON_DLY - 2];
        nm->power = pm->pow_dly[MON_DLY - 2];
        nm->snr = pm->snr_dly[MON_DLY - 2];
    }
}
