/* ============================================================================
 * urn_m_seq.c
 * Sector sequencer and sync search, section 10
 * ============================================================================
 */

#include "urn_m_int.h"

enum { SEQ_IDLE = 0, SEQ_ACQUIRE = 1, SEQ_SYNC_SEARCH = 2, SEQ_DATA = 3, SEQ_END = 4 };

static int popcount32(uint32_t x)
{
    int c = 0;
    while (x) {
        c += (int)(x & 1u);
        x >>= 1;
    }
    return c;
}

static int8_t out_round(int32_t c)
{
    return (int8_t)urn_sat(urn_asr(c + 8, 4), OUT_W);
}

void urn_m_seq_cycle(urn_model_t *m)
{
    const urn_seq_t *ps = &m->p.seq;
    urn_seq_t *ns = &m->s.seq;
    const urn_deep_dec_t *deep = &m->p.pdet.deep[LAT_PDET_DEEP - 3];
    const urn_comb_beat_t *cb = &ps->comb_dly[LAT_PDET_DEEP - 1];
    uint8_t any = ps->any_dly[LAT_PDET_DEEP - 1];
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    const urn_mark_t *mk = &deep->ctl.mark;
    int n = deep->ctl.n > LANES ? LANES : deep->ctl.n;
    urn_seq_out_t o;
    int k;

    /* ---- delay of the combined stream to its deep decisions ---- */
    for (k = LAT_PDET_DEEP - 1; k > 0; k--) {
        ns->comb_dly[k] = ps->comb_dly[k - 1];
        ns->any_dly[k] = ps->any_dly[k - 1];
    }
    ns->comb_dly[0] = m->p.comb.r[LAT_COMB - 1].beat;
    ns->any_dly[0] = urn_m_mask(&m->p, m->readers) != 0;

    memset(&o, 0, sizeof(o));
    for (k = 0; k < LANES; k++) {
        o.beat.sample[k] = out_round(cb->sample[k]);
        o.beat.erase[k] = cb->erase[k];
    }

    /* ---- sector fields ---- */
    if (mk->sos) {
        const urn_glb_cfg_t *g = &cfg->glb;
        ns->pre_len = g->preamble_len;
        ns->pattern = g->sync_pattern;
        ns->sync_len = g->sync_len == 0 ? 1 : (g->sync_len > 32 ? 32 : g->sync_len);
        ns->sync_tol = g->sync_tol;
        ns->window = g->sync_window == 0 ? 1 : g->sync_window;
        ns->data_len = g->data_len < 8 ? 8 : g->data_len;
        ns->open = 1;
        ns->in_data = 0;
        ns->start_pending = 0;
        ns->bitpos = 0;
        ns->hist = 0;
        ns->count = ns->data_len;
        o.beat.sos = 1;
    }

    /* ---- state update, in priority order ---- */
    if (mk->eos) {
        o.beat.n = 0;
        if (ns->open) {
            o.beat.close = 1;
            o.beat.close_err = 1;
            if (mk->eos_servo)
                o.servo = 1;
            else
                o.abort = 1;
        }
        ns->open = 0;
        ns->state = SEQ_IDLE;
    } else if (!mk->in_sector) {
        o.beat.n = 0;
        ns->state = SEQ_IDLE;
    } else if (ns->open && !any) {
        o.beat.n = 0;
        o.beat.close = 1;
        o.beat.close_err = 1;
        o.abort = 1;
        ns->open = 0;
        ns->state = SEQ_END;
    } else if (!ns->open) {
        o.beat.n = 0;
        ns->state = SEQ_END;
    } else if (!ns->in_data) {
        uint32_t lmask = ns->sync_len >= 32 ? 0xFFFFFFFFu : ((1u << ns->sync_len) - 1u);
        uint32_t wfirst = ns->pre_len, wlast = ns->pre_len + ns->window - 1;
        int match = -1, end = -1;
        for (k = 0; k < n; k++) {
            uint32_t bit = ns->bitpos + (uint32_t)k;
            ns->hist = (ns->hist << 1) | (deep->bits[k] & 1u);
            if (match < 0 && end < 0 && bit >= wfirst && bit <= wlast &&
                popcount32((ns->hist ^ ns->pattern) & lmask) <= ns->sync_tol)
                match = k;
            if (match < 0 && end < 0 && bit == wlast)
                end = k;
        }
        if (match >= 0) {
            o.beat.n = (uint8_t)n;
            o.sync_found = 1;
            if (match + 1 < n) {
                o.beat.data_start = 1;
                o.beat.data_lane = (uint8_t)(match + 1);
            } else {
                ns->start_pending = 1;
            }
            ns->count = ns->data_len - (uint32_t)(n - match - 1);
            ns->in_data = 1;
            ns->state = SEQ_DATA;
        } else if (end >= 0) {
            o.beat.n = (uint8_t)(end + 1);
            o.beat.close = 1;
            o.no_sync = 1;
            ns->open = 0;
            ns->state = SEQ_END;
        } else {
            o.beat.n = (uint8_t)n;
            ns->state = (ns->bitpos + (uint32_t)n <= ns->pre_len) ? SEQ_ACQUIRE : SEQ_SYNC_SEARCH;
        }
    } else {
        if (ns->start_pending && n > 0) {
            o.beat.data_start = 1;
            o.beat.data_lane = 0;
            ns->start_pending = 0;
        }
        if (ns->count <= (uint32_t)n) {
            o.beat.n = (uint8_t)ns->count;
            o.beat.close = 1;
            o.sector_done = 1;
            ns->open = 0;
            ns->state = SEQ_END;
        } else {
            ns->count -= (uint32_t)n;
            o.beat.n = (uint8_t)n;
            ns->state = SEQ_DATA;
        }
    }
    if (mk->in_sector)
        ns->bitpos += (uint32_t)n;
    o.state = ns->state;

    ns->r[2] = ps->r[1];
    ns->r[1] = ps->r[0];
    ns->r[0] = o;
}
