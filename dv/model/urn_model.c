/* ============================================================================
 * urn_model.c
 * Reference model top level, input registers and DPI calls
 * ============================================================================
 */

#include <stdlib.h>

#include "urn_model.h"
#include "urn_m_int.h"

#define OFS_LIMIT_LO    (-1 * 4096)
#define OFS_LIMIT_HI    (51 * 4096)

/* ============================================================================
 * Reset state
 * ============================================================================
 */

static void state_reset(urn_model_t *m)
{
    urn_state_t *s = &m->s;
    int r;

    urn_m_regs_reset(s);
    memset(&s->in, 0, sizeof(s->in));
    s->in.since_sos = PIPE_CLEAR;
    for (r = 0; r < MAX_READERS; r++) {
        urn_m_fe_reset(&s->fe[r]);
        memset(&s->skew[r], 0, sizeof(s->skew[r]));
    }
    memset(s->fe_mark, 0, sizeof(s->fe_mark));
    memset(s->skew_mark, 0, sizeof(s->skew_mark));
    urn_m_timing_reset(&s->timing);
    urn_m_align_reset(&s->align);
    urn_m_track_reset(&s->track);
    memset(&s->interp, 0, sizeof(s->interp));
    memset(&s->comb, 0, sizeof(s->comb));
    for (r = 0; r < MAX_READERS; r++) {
        s->comb.first_q[r] = 1;       /* no tap active before the first sos */
        s->comb.last_q[r] = 0;
    }
    urn_m_adapt_reset(&s->adapt);
    urn_m_pdet_reset(&s->pdet);
    memset(&s->seq, 0, sizeof(s->seq));
    memset(&s->obuf, 0, sizeof(s->obuf));
    memset(&s->mon, 0, sizeof(s->mon));
    memset(&s->ev, 0, sizeof(s->ev));
    s->cycles = 0;
}

void *urn_model_create(int num_readers)
{
    urn_model_t *m = calloc(1, sizeof(*m));
    if (!m)
        return NULL;
    m->readers = (num_readers == 2) ? 2 : 3;
    state_reset(m);
    m->p = m->s;
    m->rst_sync = 2;
    return m;
}

void urn_model_free(void *h)
{
    free(h);
}

void urn_model_reset(void *h)
{
    urn_model_t *m = h;
    /* probe counters count from the last reset, as urn_model.h states */
    state_reset(m);
    m->s.out_beats = 0;
    m->s.out_samples = 0;
    m->s.sectors = 0;
    m->rst_sync = 0;
    m->apb_n = 0;
    /* reads in the synchronizer's cycles see the reset state */
    m->p = m->s;
    /* expected beats not yet popped were never sent, since tvalid drops */
    m->outq_rd = m->outq_wr;
}

void urn_model_apb_write(void *h, int addr, int data, int strb)
{
    urn_model_t *m = h;
    if (m->apb_n < 4) {
        m->apb[m->apb_n].valid = 1;
        m->apb[m->apb_n].addr  = (uint32_t)addr & 0xFFFu;
        m->apb[m->apb_n].data  = (uint32_t)data;
        m->apb[m->apb_n].strb  = (uint8_t)(strb & 0xF);
        m->apb_n++;
    }
}

void urn_model_apb_decode(void *h, int addr, int data, int strb)
{
    urn_model_t *m = h;
    urn_apb_t w;

    w.valid = 1;
    w.addr  = (uint32_t)addr & 0xFFFu;
    w.data  = (uint32_t)data;
    w.strb  = (uint8_t)(strb & 0xF);
    urn_m_regs_decode(m, &w);
}

int urn_model_apb_read(void *h, int addr, int *data)
{
    uint32_t d;
    int err = urn_m_regs_read(h, (uint32_t)addr & 0xFFFu, &d);
    *data = (int)d;
    return err;
}

/* ============================================================================
 * Input registers and sector markers, section 1.4
 * ============================================================================
 */

void urn_m_inreg_cycle(urn_model_t *m)
{
    const urn_inreg_t *p = &m->p.in;
    urn_inreg_t *n = &m->s.in;
    const urn_regs_t *g = &m->p.regs;
    uint8_t rg = m->in.rd_gate, sg = m->in.servo_gate;
    uint8_t en = g->ctrl[1] & 1;
    uint8_t zone_ok = g->pf_valid && g->pf_tag == m->in.zone;
    uint8_t pending = p->pending;
    urn_mark_t mk;
    int r;

    memset(&mk, 0, sizeof(mk));
    n->start_now = 0;

    if (rg && !p->rg_prev && en && !p->in_sector) {
        pending = 1;
        if (!zone_ok)
            m->s.ev.zone_late = 1;
    }
    if (!rg || !en)
        pending = 0;

    if (p->in_sector) {
        if (rg && !sg && en) {
            mk.in_sector = 1;
            n->in_sector = 1;
        } else {
            mk.eos = 1;
            mk.eos_servo = sg && rg;
            n->in_sector = 0;
            pending = 0;
        }
    } else if (pending && rg && !sg && zone_ok && p->since_sos >= PIPE_CLEAR &&
               !g->pf_entry_valid) {
        /* entry never committed since reset: refused until the next rise */
        pending = 0;
        m->s.ev.zone_invalid = 1;
    } else if (pending && rg && !sg && zone_ok && p->since_sos >= PIPE_CLEAR) {
        mk.sos = 1;
        mk.in_sector = 1;
        n->in_sector = 1;
        n->start_now = 1;
        pending = 0;
    }
    mk.servo = sg;

    n->pending = pending;
    n->rg_prev = rg;
    if (n->start_now)
        n->since_sos = 1;
    else
        n->since_sos = p->since_sos < PIPE_CLEAR ? p->since_sos + 1 : PIPE_CLEAR;

    for (r = 0; r < MAX_READERS; r++)
        n->adc[r] = m->in.adc[r];
    n->mark = mk;
    m->s.ev.sector_start = n->start_now;
}

/* ============================================================================
 * One clock cycle
 * ============================================================================
 */

static void outq_push(urn_model_t *m, const urn_axi_beat_t *b)
{
    if (m->outq_wr - m->outq_rd < OUTQ_SIZE) {
        m->outq[m->outq_wr % OUTQ_SIZE] = *b;
        m->outq_wr++;
    }
}

static void unpack_adc(urn_adc_beat_t *a, int64_t word, int valid, int ovl)
{
    int k;
    a->valid = (uint8_t)valid;
    a->overload = (uint8_t)ovl;
    for (k = 0; k < LANES; k++)
        a->sample[k] = (int8_t)urn_sbits((uint64_t)word, ADC_W * k, ADC_W);
}

void urn_model_cycle(void *h, int64_t rdr0, int64_t rdr1, int64_t rdr2,
                     int valid_mask, int overload_mask, int rd_gate,
                     int servo_gate, int zone, int tready)
{
    urn_model_t *m = h;
    int r, i;

    /* reset synchronizer: two more cycles in reset */
    if (m->rst_sync < 2) {
        m->rst_sync++;
        m->apb_n = 0;
        return;
    }

    unpack_adc(&m->in.adc[0], rdr0, valid_mask & 1, overload_mask & 1);
    unpack_adc(&m->in.adc[1], rdr1, (valid_mask >> 1) & 1, (overload_mask >> 1) & 1);
    unpack_adc(&m->in.adc[2], rdr2, (valid_mask >> 2) & 1, (overload_mask >> 2) & 1);
    if (m->readers < 3)
        memset(&m->in.adc[2], 0, sizeof(m->in.adc[2]));
    m->in.rd_gate    = (uint8_t)(rd_gate & 1);
    m->in.servo_gate = (uint8_t)(servo_gate & 1);
    m->in.zone       = (uint8_t)(zone & (ZONES - 1));
    m->in.tready     = (uint8_t)(tready & 1);

    m->p = m->s;
    memset(&m->s.ev, 0, sizeof(m->s.ev));

    /* output handshake of this edge */
    if (m->p.obuf.out_valid && m->in.tready) {
        outq_push(m, &m->p.obuf.out);
        m->s.out_beats++;
        for (i = 0; i < LANES; i++)
            m->s.out_samples += (m->p.obuf.out.tkeep >> i) & 1;
    }

    for (i = 0; i < m->apb_n; i++)
        urn_m_regs_apb(m, &m->apb[i]);
    m->apb_n = 0;

    urn_m_inreg_cycle(m);
    urn_m_regs_cycle(m);
    for (r = 0; r < m->readers; r++)
        urn_m_fe_cycle(m, r);
    for (i = LAT_FE - 1; i > 0; i--)
        m->s.fe_mark[i] = m->p.fe_mark[i - 1];
    m->s.fe_mark[0] = m->p.in.mark;
    for (r = 0; r < m->readers; r++)
        urn_m_skew_cycle(m, r);
    for (i = LAT_SKEW - 1; i > 0; i--)
        m->s.skew_mark[i] = m->p.skew_mark[i - 1];
    m->s.skew_mark[0] = m->p.fe[0].r[LAT_FE - 1].mark;
    urn_m_align_cycle(m);
    urn_m_timing_cycle(m);
    urn_m_interp_cycle(m);
    urn_m_comb_cycle(m);
    urn_m_adapt_cycle(m);
    urn_m_track_cycle(m);
    urn_m_pdet_cycle(m);
    urn_m_seq_cycle(m);
    urn_m_obuf_cycle(m);
    urn_m_mon_cycle(m);

    /* events toward the register block, seen there on the next cycle */
    {
        urn_event_t *ev = &m->s.ev;
        const urn_seq_out_t *so = &m->s.seq.r[2];
        ev->sector_start |= 0;
        ev->sync_found  = so->sync_found;
        ev->sector_done = so->sector_done;
        ev->aborted     = so->abort;
        ev->servo       = so->servo;
        ev->no_sync     = so->no_sync;
        ev->overflow    = m->s.obuf.overflow_q;
        ev->drop        = m->s.obuf.drop_q;
        ev->comb_sat    = m->s.comb.r[LAT_COMB - 1].sat;
        for (r = 0; r < m->readers; r++) {
            ev->ta_start[r] = m->s.fe[r].r[LAT_FE - 1].ta_start;
            ev->dead[r]     = m->s.fe[r].r[LAT_FE - 1].dead;
            ev->coef_sat[r] = m->s.adapt.coef_sat_q[r];
        }
        ev->target_sat = m->s.adapt.target_sat_q;
        ev->period_held = m->s.align.period_held;
        ev->phase_unqual = m->s.align.phase_unqual;
        ev->no_load = m->s.align.no_load;

        /* offsets on ofs_o within one sample of the clamp */
        {
            uint8_t mask = urn_m_mask(&m->s, m->readers);
            for (r = 0; r < m->readers; r++)
                if (((mask >> r) & 1) && (m->s.align.ofs[r] < OFS_LIMIT_LO ||
                                          m->s.align.ofs[r] > OFS_LIMIT_HI))
                    ev->ofs_limit = 1;
        }
    }

    if (m->s.in.start_now)
        m->s.sectors++;
    m->s.cycles++;
}

/* ============================================================================
 * Expected output and probes
 * ============================================================================
 */

int urn_model_out(void *h, int64_t *tdata, int *tkeep, int *tuser, int *tlast)
{
    urn_model_t *m = h;
    const urn_axi_beat_t *b;

    if (m->outq_rd == m->outq_wr)
        return 0;
    b = &m->outq[m->outq_rd % OUTQ_SIZE];
    *tdata = (int64_t)b->tdata;
    *tkeep = b->tkeep;
    *tuser = b->tuser;
    *tlast = b->tlast;
    m->outq_rd++;
    return 1;
}

int64_t urn_model_probe(void *h, int what)
{
    urn_model_t *m = h;
    const urn_state_t *s = &m->s;
    int code = what & 0xFF;
    int r = (what >> 8) & 3;
    int tap = (what >> 12) & 0xF;
    int16_t coef[MAX_READERS][FIR_TAPS];

    switch (code) {
    case URN_PROBE_NCO_INSTANTS:
        return (int64_t)s->timing.instants;
    case URN_PROBE_OFFSET:
        return urn_m_align_offset(s, r);
    case URN_PROBE_PHASE:
        return s->timing.phase;
    case URN_PROBE_PERIOD:
        return s->timing.period;
    case URN_PROBE_SEQ_STATE:
        return s->seq.r[LAT_SEQ - LAT_PDET_DEEP - 1].state;
    case URN_PROBE_OUT_BEATS:
        return (int64_t)s->out_beats;
    case URN_PROBE_FIFO_LEVEL:
        return s->obuf.fifo_n;
    case URN_PROBE_SECTORS:
        return (int64_t)s->sectors;
    case URN_PROBE_STATUS:
        return s->regs.sticky;
    case URN_PROBE_COEF:
        urn_m_adapt_coef(m, coef);
        return coef[r][tap];
    case URN_PROBE_TARGET:
        return tap < TARGET_TAPS ? urn_m_adapt_target(s, tap) : 0;
    case URN_PROBE_MASK:
        return urn_m_mask(s, m->readers);
    case URN_PROBE_DROPPED:
        return s->regs.drop_count;
    case URN_PROBE_OUT_SAMPLES:
        return (int64_t)s->out_samples;
    case URN_PROBE_COMB_SAMPLES:
        return (int64_t)s->comb.r[LAT_COMB - 1].samples;
    case URN_PROBE_PENDING:
        return (int64_t)(m->outq_wr - m->outq_rd);
    case URN_PROBE_CYCLES:
        return (int64_t)s->cycles;
    case URN_PROBE_TA: {
        int64_t ta = 0;
        for (r = 0; r < m->readers; r++)
            ta |= (int64_t)(s->fe[r].r[LAT_FE - 1].ta & 1) << r;
        return ta;
    }
    case URN_PROBE_ANCHOR:
        return (int64_t)(s->track.anchor & 3u) | (int64_t)(urn_m_zone_anchor(&s->align) & 3u) << 2;
    case URN_PROBE_IRQ:
        return s->regs.irq;
    case URN_PROBE_QUAL: {
        urn_track_rank_t q;
        int64_t bits = 0;
        int o;
        urn_m_track_rank(&s->track, m->readers, &q);
        for (r = 0; r < m->readers; r++) {
            uint8_t qual = q.qual[r], back = q.back[r];
            for (o = 0; o < m->readers; o++) {
                if (o != r && q.known[o]) {
                    qual &= q.near[r][o];
                    back &= q.nearer[r][o];
                }
            }
            bits |= (int64_t)(qual & 1) << r | (int64_t)(back & 1) << (4 + r) |
                    (int64_t)(q.known[r] & 1) << (8 + r);
        }
        return bits;
    }
    case URN_PROBE_FIGURE:
        return s->track.figure[r];
    case URN_PROBE_WEIGHT:
        return s->track.weight[r];
    case URN_PROBE_REFINE: {
        int64_t bits = s->align.late_cycles & 0x1F;
        for (r = 0; r < m->readers; r++)
            bits |= (int64_t)(s->align.late_cand[r] & 1) << (8 + r) |
                    (int64_t)(s->align.late_bad[r] & 1) << (12 + r) |
                    (int64_t)(s->align.ref_member[r] & 1) << (16 + r);
        return bits | (int64_t)(s->align.ref_load & 1) << 20 | (int64_t)(s->timing.ref_req & 1) << 21;
    }
    case URN_PROBE_REF_PERIOD:
        return s->timing.ref_period;
    case URN_PROBE_REF_PHASE:
        return s->timing.ref_phase;
    case URN_PROBE_SLIP:
        return ((int64_t)s->mon.slip_sectors << 1) | s->mon.slip_raised;
    case URN_PROBE_COMB_IN: {
        const urn_interp_out_t *in = &s->interp.r[LAT_INTERP - 1];
        int64_t bits = (int64_t)(in->ctl.n & 0xF) | (int64_t)(in->ctl.mark.sos & 1) << 4 |
                       (int64_t)(in->ctl.mark.in_sector & 1) << 5 |
                       (int64_t)(urn_m_mask(s, m->readers) & 7) << 12;
        for (r = 0; r < m->readers; r++)
            bits |= (int64_t)(in->erase[r] & 1) << (8 + r);
        return bits;
    }
    case URN_PROBE_COMB_LANES: {
        const urn_comb_out_t *o = &s->comb.r[LAT_COMB - 1];
        int64_t bits = (int64_t)(o->beat.ctl.n & 0xF) << 16 |
                       (int64_t)(o->beat.ctl.mark.sos & 1) << 20 |
                       (int64_t)(o->beat.ctl.mark.in_sector & 1) << 21;
        int k;
        for (k = 0; k < LANES; k++)
            bits |= (int64_t)(o->beat.erase[k] & 1) << k | (int64_t)(o->empty[k] & 1) << (8 + k);
        return bits;
    }
    default:
        return 0;
    }
}
