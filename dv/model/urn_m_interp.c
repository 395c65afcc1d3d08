/* ============================================================================
 * urn_m_interp.c
 * Farrow interpolator, section 4.2
 * ============================================================================
 */

#include "urn_m_int.h"

/* sub-filter coefficients, units of 2^-10 */
#define FARROW_PAIRS    10

static const int32_t farrow_coef[4][FARROW_PAIRS] = {
    {  652,  -211,   126,   -85,    65,   -48,    37,   -28,    17,   -13 },
    { 1298,  -140,    49,   -25,    14,   -10,     6,    -4,     2,    -2 },
    { -571,   867,  -526,   355,  -271,   201,  -155,   118,   -73,    55 },
    {-1107,   570,  -202,   102,   -59,    39,   -25,    18,    -9,     7 },
};

static int16_t farrow(const int16_t *w, int32_t pos, uint16_t comp)
{
    int32_t p = pos + comp;
    int32_t i = (int32_t)urn_clamp(urn_asr(p, 12), -2, 8);
    int32_t mu = p & 4095;
    int64_t mc = mu - 2048;
    int64_t v[4], a, b, m2, y;
    int k, q;

    for (k = 0; k < 4; k++) {
        int64_t acc = 0;
        for (q = 0; q < FARROW_PAIRS; q++) {
            int32_t av = w[i + 1 - WIN_FIRST + q], bv = w[i - WIN_FIRST - q];
            int32_t x = (k & 1) ? av - bv : av + bv;
            acc += (int64_t)farrow_coef[k][q] * x;
        }
        v[k] = urn_asr(acc + 16, 5);
    }
    a  = urn_asr(v[0] * 4096 + v[1] * mc + 2048, 12);
    b  = urn_asr(v[2] * 4096 + v[3] * mc + 2048, 12);
    m2 = urn_asr(mc * mc + 2048, 12);
    y  = a * 4096 + m2 * b;
    return (int16_t)urn_clamp(urn_asr(y + 16384, 15), -512, 511);
}

void urn_m_interp_cycle(urn_model_t *m)
{
    const urn_interp_t *pi = &m->p.interp;
    urn_interp_t *ni = &m->s.interp;
    const urn_nco_beat_t *nco = &m->p.timing.nco;
    urn_interp_out_t o;
    int r, k;

    memset(&o, 0, sizeof(o));
    o.ctl.mark = m->p.skew_mark[LAT_SKEW - 1];
    o.ctl.n = nco->n;
    for (r = 0; r < m->readers; r++) {
        const urn_win_t *w = &m->p.skew[r].r[LAT_SKEW - 1];
        o.erase[r] = w->erase;
        for (k = 0; k < LANES && k < nco->n; k++)
            o.sample[r][k] = farrow(w->sample, nco->pos[k], w->comp);
    }

    for (k = LAT_INTERP - 1; k > 0; k--)
        ni->r[k] = pi->r[k - 1];
    ni->r[0] = o;
}
