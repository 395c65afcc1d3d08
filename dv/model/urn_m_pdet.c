/* ============================================================================
 * urn_m_pdet.c
 * Four-state reduced-state Viterbi detector, section 9
 * ============================================================================
 */

#include "urn_m_int.h"

#define MET_W           14
#define MET_MOD         (1 << MET_W)

typedef struct {
    int32_t metric;
    uint8_t exists;
    uint8_t older;
    uint8_t bits;                    /* lane bits of the half, lane 4h + i in bit i */
} half_t;

typedef struct {
    int32_t metric;
    uint8_t exists;
    uint8_t older;
    uint8_t bits;                    /* lane bits of the block, lane k in bit k */
} block_t;

void urn_m_pdet_reset(urn_pdet_t *d)
{
    memset(d, 0, sizeof(*d));
    d->len = 3;
}

static int32_t ref_level(const int32_t *h, int len, int w)
{
    int32_t r = 0;
    int j;
    for (j = 0; j < len; j++)
        r += h[j] * (((w >> j) & 1) ? 1 : -1);
    return r;
}

/* a beats b when (a - b) mod 2^14 is negative */
static int beats(int32_t a, int32_t b)
{
    return urn_wrap((int64_t)a - b, MET_W) < 0;
}

/* lane bits of a half from its end context C = 4 q + e */
static uint8_t half_bits(int v, int ctx)
{
    uint8_t b = 0;
    int i;
    for (i = 0; i < v; i++)
        b |= (uint8_t)(((ctx >> (v - 1 - i)) & 1) << i);
    return b;
}

void urn_m_pdet_cycle(urn_model_t *m)
{
    const urn_pdet_t *pd = &m->p.pdet;
    urn_pdet_t *nd = &m->s.pdet;
    const urn_comb_beat_t *cb = &m->p.comb.r[LAT_COMB - 1].beat;
    const uint8_t *empty = m->p.comb.r[LAT_COMB - 1].empty;
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    int32_t h[TARGET_TAPS], q[32], bm[LANES][32], pair[4][64];
    half_t th[2][16][4];
    block_t blk[16][4];
    int n = cb->ctl.n > LANES ? LANES : cb->ctl.n;
    int len, k, w, p, hh, H, e, j, s;
    int32_t newm[4];
    uint8_t newo[4], newctx[4], newbits[4][3];
    urn_fast_dec_t fo;
    urn_deep_dec_t dout;
    int best;

    /* ---- target of cycle c - 2 and length ---- */
    for (j = 0; j < TARGET_TAPS; j++)
        nd->tgt_dly[0][j] = (int16_t)urn_m_adapt_target(&m->p, j);
    memcpy(nd->tgt_dly[1], pd->tgt_dly[0], sizeof(nd->tgt_dly[1]));
    if (cb->ctl.mark.sos) {
        len = cfg->zone.target_len <= 3 ? 3 : (cfg->zone.target_len == 4 ? 4 : 5);
        nd->len = (uint8_t)len;
    } else {
        len = pd->len;
    }
    for (j = 0; j < TARGET_TAPS; j++)
        h[j] = j < len ? pd->tgt_dly[1][j] : 0;
    for (w = 0; w < 32; w++)
        q[w] = (int32_t)urn_asr(ref_level(h, len, w) + 2, 2);

    /* ---- stage 1: branch metrics and pair sums ---- */
    for (k = 0; k < LANES; k++) {
        int32_t y = (int32_t)urn_asr(cb->sample[k], 2);
        for (w = 0; w < 32; w++) {
            int32_t dd = y - q[w];
            int32_t mag = dd >= 0 ? dd : -dd - 1;
            bm[k][w] = (k >= n || empty[k]) ? 0 : (mag > 255 ? 255 : mag);
        }
    }
    for (p = 0; p < 4; p++)
        for (w = 0; w < 64; w++)
            pair[p][w] = bm[2 * p + 1][w % 32] + bm[2 * p][w / 2];

    /* ---- stage 2: half-beat tables ---- */
    for (hh = 0; hh < 2; hh++) {
        int v = hh == 0 ? (n < 4 ? n : 4) : (n > 4 ? n - 4 : 0);
        for (H = 0; H < 16; H++)
            for (e = 0; e < 4; e++) {
                half_t *t = &th[hh][H][e];
                int nc = 0, cand[4], cq[4];
                memset(t, 0, sizeof(*t));
                if (v == 4) {
                    for (j = 0; j < 4; j++) {
                        cand[nc] = 16 * H + 4 * j + e;
                        cq[nc++] = j;
                    }
                } else if (v == 3) {
                    for (j = 0; j < 2; j++) {
                        cand[nc] = 16 * H + 8 * j + 2 * e;
                        cq[nc++] = 2 * (H & 1) + j;
                    }
                } else if (v == 2) {
                    cand[nc] = 16 * H + 4 * e;
                    cq[nc++] = H % 4;
                } else if (v == 1) {
                    if (((e >> 1) & 1) == (H & 1)) {
                        cand[nc] = 16 * H + 8 * (e & 1);
                        cq[nc++] = (H / 2) % 4;
                    }
                } else {
                    if (e == H % 4) {
                        t->exists = 1;
                        t->metric = 0;
                        t->older = (uint8_t)(H / 4);
                        t->bits = 0;
                    }
                }
                for (j = 0; j < nc; j++) {
                    int X = cand[j];
                    int32_t pm = pair[2 * hh][X / 4] + pair[2 * hh + 1][X % 64];
                    if (!t->exists || pm < t->metric) {
                        t->exists = 1;
                        t->metric = pm;
                        t->older = (uint8_t)cq[j];
                    }
                }
                if (t->exists && v > 0)
                    t->bits = half_bits(v, 4 * t->older + e);
            }
    }

    /* ---- stage 3: block table ---- */
    for (H = 0; H < 16; H++)
        for (e = 0; e < 4; e++) {
            block_t *b = &blk[H][e];
            int mm;
            memset(b, 0, sizeof(*b));
            for (mm = 0; mm < 4; mm++) {
                const half_t *a0 = &th[0][H][mm];
                const half_t *a1;
                int32_t met;
                if (!a0->exists)
                    continue;
                a1 = &th[1][4 * a0->older + mm][e];
                if (!a1->exists)
                    continue;
                met = a0->metric + a1->metric;
                if (!b->exists || met < b->metric) {
                    b->exists = 1;
                    b->metric = met;
                    b->older = a1->older;
                    b->bits = (uint8_t)(a0->bits | (a1->bits << 4));
                }
            }
        }

    /* ---- stage 4: add-compare-select ---- */
    {
        int32_t m0[4];
        uint8_t o0[4];
        /* sos history continues the ++-- preamble */
        for (s = 0; s < 4; s++) {
            m0[s] = cb->ctl.mark.sos ? 0 : pd->metric[s];
            o0[s] = cb->ctl.mark.sos ? (uint8_t)(3 - s) : pd->older[s];
        }
        for (e = 0; e < 4; e++) {
            int32_t c[4];
            int ex[4], win = -1;
            for (s = 0; s < 4; s++) {
                const block_t *b = &blk[4 * o0[s] + s][e];
                ex[s] = b->exists;
                c[s] = (int32_t)urn_wrapu((int64_t)m0[s] + b->metric, MET_W);
            }
            for (s = 0; s < 4 && win < 0; s++) {
                int beaten = 0, s2;
                if (!ex[s])
                    continue;
                for (s2 = 0; s2 < 4; s2++)
                    if (s2 != s && ex[s2] && beats(c[s2], c[s]))
                        beaten = 1;
                if (!beaten)
                    win = s;
            }
            if (win < 0) {
                for (s = 0; s < 4 && win < 0; s++)
                    if (ex[s])
                        win = s;
            }
            if (win < 0)
                win = 0;
            {
                const block_t *b = &blk[4 * o0[win] + win][e];
                newm[e] = c[win];
                newo[e] = b->older;
                newctx[e] = (uint8_t)(4 * o0[win] + win);
                newbits[e][0] = b->bits;
                if (cb->ctl.mark.sos) {
                    newbits[e][1] = pd->best_latest;
                    newbits[e][2] = pd->best_previous;
                } else {
                    newbits[e][1] = pd->bits[win][0];
                    newbits[e][2] = pd->bits[win][1];
                }
            }
        }
        for (e = 0; e < 4; e++) {
            nd->metric[e] = newm[e];
            nd->older[e] = newo[e];
            nd->start_ctx[e] = newctx[e];
            memcpy(nd->bits[e], newbits[e], 3);
        }
    }

    /* ---- stage 5: best state and outputs ---- */
    best = 0;
    for (s = 0; s < 4; s++) {
        int beaten = 0, s2;
        for (s2 = 0; s2 < 4; s2++)
            if (s2 != s && beats(newm[s2], newm[s]))
                beaten = 1;
        if (!beaten) {
            best = s;
            break;
        }
    }
    nd->best_latest = newbits[best][0];
    nd->best_previous = newbits[best][1];

    memset(&fo, 0, sizeof(fo));
    fo.n = (uint8_t)n;
    memcpy(fo.erase, cb->erase, LANES);
    {
        /* path bits, newest in bit 0: start context then lanes */
        uint32_t path = newctx[best];
        int32_t r_prev = ref_level(pd->last_h, TARGET_TAPS, pd->last_window);
        int32_t y_prev = pd->last_y;
        int wnd = 0;
        for (k = 0; k < n; k++) {
            int32_t r;
            path = (path << 1) | ((newbits[best][0] >> k) & 1);
            wnd = (int)(path & 31);
            r = ref_level(h, len, wnd);
            fo.bits[k] = (newbits[best][0] >> k) & 1;
            fo.ted[k] = (int32_t)((int64_t)cb->sample[k] * r_prev - (int64_t)y_prev * r);
            r_prev = r;
            y_prev = cb->sample[k];
        }
        if (n > 0) {
            nd->last_y = cb->sample[n - 1];
            memcpy(nd->last_h, h, sizeof(nd->last_h));
            nd->last_window = (uint8_t)wnd;
        }
    }

    /* deep decisions of the beat two beats older */
    memset(&dout, 0, sizeof(dout));
    dout.ctl = pd->ctl[1].ctl;
    memcpy(dout.erase, pd->ctl[1].erase, LANES);
    for (k = 0; k < LANES && k < dout.ctl.n; k++)
        dout.bits[k] = (newbits[best][2] >> k) & 1;

    nd->ctl[1] = pd->ctl[0];
    nd->ctl[0].ctl = cb->ctl;
    memcpy(nd->ctl[0].erase, cb->erase, LANES);

    for (k = LAT_PDET_FAST - 1; k > 0; k--) {
        nd->fast[k] = pd->fast[k - 1];
        nd->deep[k] = pd->deep[k - 1];
    }
    nd->fast[0] = fo;
    nd->deep[0] = dout;
}
