/* ============================================================================
 * urn_m_skew.c
 * Skew buffer, section 4.1
 * ============================================================================
 */

#include "urn_m_int.h"

/* sample number i of the reader, zero below zero */
static int16_t skew_sample(const urn_skew_t *k, int64_t i)
{
    if (i < 0)
        return 0;
    return k->x[(i >> 3) % SKEW_BEATS][i & 7];
}

void urn_m_skew_cycle(urn_model_t *m, int r)
{
    const urn_skew_t *pk = &m->p.skew[r];
    urn_skew_t *nk = &m->s.skew[r];
    const urn_fe_stage_t *fe = &m->p.fe[r].r[LAT_FE - 1];
    int32_t d = urn_m_align_offset(&m->p, r);
    int64_t b = pk->beat;
    int64_t s, first, last, bb;
    urn_win_t w;
    int j, l;

    /* write beat b, erased samples as zero */
    for (l = 0; l < LANES; l++)
        nk->x[b % SKEW_BEATS][l] = fe->erase ? 0 : (int16_t)fe->w[l];
    nk->erase[b % SKEW_BEATS] = fe->erase;
    nk->beat = (uint32_t)(b + 1);

    /* shift and complement from the offset of this beat */
    s = urn_clamp(urn_asr((int64_t)d + 4095, 12), -2, 52);
    w.comp = (uint16_t)urn_wrapu(-(int64_t)d, 12);
    for (j = 0; j < WIN_LEN; j++)
        w.sample[j] = skew_sample(nk, 8 * b + WIN_FIRST - SKEW_BASE + j - s);

    /* erase flag of every beat the window touches */
    w.erase = 0;
    first = 8 * b + WIN_FIRST - SKEW_BASE - s;
    last = 8 * b + WIN_FIRST + WIN_LEN - 1 - SKEW_BASE - s;
    for (bb = (first < 0 ? 0 : first >> 3); bb <= (last >> 3) && last >= 0; bb++)
        w.erase |= nk->erase[bb % SKEW_BEATS];

    for (j = LAT_SKEW - 1; j > 0; j--)
        nk->r[j] = pk->r[j - 1];
    nk->r[0] = w;
}
