/* ============================================================================
 * urn_m_obuf.c
 * Packer, admission, FIFO and AXI4-Stream, section 11
 * ============================================================================
 */

#include "urn_m_int.h"

enum { MODE_RESET = 0, MODE_NONE = 1, MODE_NORMAL = 2, MODE_OVERFLOWED = 3, MODE_LOST = 4 };

#define TUSER_SOS       1u
#define TUSER_SYNC      2u
#define TUSER_ERASE     4u
#define OWED_MAX        65535u

typedef struct {
    int8_t  s[2 * LANES];
    uint8_t e[2 * LANES];
    int     n;
} lanes_t;

static void emit(urn_obuf_t *o, const lanes_t *l, int from, int cnt, int last, int close_err)
{
    urn_axi_beat_t *b = &o->pk[o->pk_n++];
    int i;

    memset(b, 0, sizeof(*b));
    for (i = 0; i < cnt; i++) {
        b->tdata |= (uint64_t)(uint8_t)l->s[from + i] << (8 * i);
        b->tkeep |= (uint8_t)(1u << i);
        if (l->e[from + i])
            b->tuser |= TUSER_ERASE;
    }
    if (o->sos_pending) {
        b->tuser |= TUSER_SOS;
        b->first = 1;
        o->sos_pending = 0;
    }
    if (o->sync_pending) {
        b->tuser |= TUSER_SYNC;
        o->sync_pending = 0;
    }
    if (last) {
        b->tlast = 1;
        b->closing = 1;
        if (close_err)
            b->tuser |= TUSER_ERASE;
    }
}

/* flush a list as at most two beats, the second one closing when asked */
static void flush(urn_obuf_t *o, const lanes_t *l, int last, int close_err)
{
    if (l->n > LANES) {
        emit(o, l, 0, LANES, 0, 0);
        emit(o, l, LANES, l->n - LANES, last, close_err);
    } else if (l->n > 0 || last) {
        emit(o, l, 0, l->n, last, close_err);
    }
}

static void packer(urn_obuf_t *o, const urn_out_beat_t *in)
{
    lanes_t l;
    int n = in->n > LANES ? LANES : in->n;
    int start = 0, k;

    o->pk_n = 0;
    if (in->sos) {
        o->held_n = 0;
        o->sos_pending = 1;
        o->sync_pending = 0;
    }

    memset(&l, 0, sizeof(l));
    for (k = 0; k < o->held_n; k++) {
        l.s[l.n] = o->held[k];
        l.e[l.n++] = o->held_erase[k];
    }

    if (in->data_start) {
        for (k = 0; k < in->data_lane && k < n; k++) {
            l.s[l.n] = in->sample[k];
            l.e[l.n++] = in->erase[k];
        }
        flush(o, &l, 0, 0);
        o->sync_pending = 1;
        l.n = 0;
        start = in->data_lane;
    }

    for (k = start; k < n; k++) {
        l.s[l.n] = in->sample[k];
        l.e[l.n++] = in->erase[k];
    }

    if (in->close) {
        flush(o, &l, 1, in->close_err);
        o->held_n = 0;
    } else {
        int from = 0;
        if (l.n >= LANES) {
            emit(o, &l, 0, LANES, 0, 0);
            from = LANES;
        }
        o->held_n = (uint8_t)(l.n - from);
        for (k = 0; k < o->held_n; k++) {
            o->held[k] = l.s[from + k];
            o->held_erase[k] = l.e[from + k];
        }
    }
}

void urn_m_obuf_cycle(urn_model_t *m)
{
    const urn_obuf_t *po = &m->p.obuf;
    urn_obuf_t *no = &m->s.obuf;
    urn_axi_beat_t skid[6];
    int skid_n = po->skid_n, admitted = 0, i;
    uint32_t fifo_n = po->fifo_n;
    uint32_t dropped = 0;

    memcpy(skid, po->skid, sizeof(po->skid));
    no->overflow_q = 0;

    /* ---- admission of the beats the packer registered ---- */
    for (i = 0; i < po->pk_n; i++) {
        urn_axi_beat_t b = po->pk[i];
        int rf = FIFO_DEPTH - (skid_n + (int)fifo_n);
        int rs = 3 - skid_n;
        int follows = i + 1 < po->pk_n;
        int fits = rf >= 1 && rs >= 1;
        int reserve = rf >= 2 && rs >= (follows ? 2 : 1);
        int admit = 0;

        if (b.first) {
            if (no->owed == 0 && b.closing && fits) {
                admit = 1;
                no->mode = MODE_NONE;
            } else if (no->owed == 0 && !b.closing && reserve) {
                admit = 1;
                no->mode = MODE_NORMAL;
            } else if (no->owed == 0 && !b.closing && fits) {
                admit = 1;
                b.tlast = 1;
                b.tuser |= TUSER_ERASE;
                no->mode = MODE_OVERFLOWED;
                no->overflow_q = 1;
            } else {
                no->mode = b.closing ? MODE_NONE : MODE_LOST;
                no->owed = no->owed < OWED_MAX ? no->owed + 1 : OWED_MAX;
                no->overflow_q = 1;
            }
        } else if (no->mode == MODE_NORMAL) {
            if (b.closing) {
                admit = fits;
                no->mode = MODE_NONE;
            } else if (reserve) {
                admit = 1;
            } else if (fits) {
                admit = 1;
                b.tlast = 1;
                b.tuser |= TUSER_ERASE;
                no->mode = MODE_OVERFLOWED;
                no->overflow_q = 1;
            }
        } else if (no->mode == MODE_OVERFLOWED || no->mode == MODE_LOST) {
            if (b.closing)
                no->mode = MODE_NONE;
        } else if (no->mode == MODE_NONE) {
            admit = fits;
        }

        if (admit) {
            skid[skid_n++] = b;
            admitted++;
        } else {
            dropped++;
        }
    }

    /* ---- owed marker beat ---- */
    if (no->owed != 0 && admitted == 0 && FIFO_DEPTH - (skid_n + (int)fifo_n) >= 1) {
        urn_axi_beat_t b;
        memset(&b, 0, sizeof(b));
        b.tuser = TUSER_SOS | TUSER_ERASE;
        b.tlast = 1;
        skid[skid_n++] = b;
        no->owed--;
    }

    /* ---- dropped beats wait in a counter, drop_o while it is not zero ---- */
    no->drops = po->drops + dropped - (po->drops != 0 ? 1 : 0);
    no->drop_q = no->drops != 0;

    /* ---- FIFO read into the output register ---- */
    if (po->fifo_n > 0 && (!po->out_valid || m->in.tready)) {
        no->out = po->fifo[po->rd % FIFO_DEPTH];
        no->out_valid = 1;
        no->rd = po->rd + 1;
        fifo_n--;
    } else if (po->out_valid && m->in.tready) {
        no->out_valid = 0;
    }

    /* ---- oldest skid beat written to the FIFO ---- */
    if (skid_n > 0) {
        no->fifo[no->wr % FIFO_DEPTH] = skid[0];
        no->wr = po->wr + 1;
        fifo_n++;
        for (i = 1; i < skid_n; i++)
            skid[i - 1] = skid[i];
        skid_n--;
    }
    for (i = 0; i < skid_n && i < 3; i++)
        no->skid[i] = skid[i];
    no->skid_n = (uint8_t)skid_n;
    no->fifo_n = fifo_n;

    /* ---- packer on the sequencer beat of this cycle ---- */
    packer(no, &m->p.seq.r[2].beat);
}
