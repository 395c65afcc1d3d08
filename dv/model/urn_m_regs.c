/* ============================================================================
 * urn_m_regs.c
 * Register block, zone table and prefetch, section 2
 * ============================================================================
 */

#include "urn_m_int.h"

/* ============================================================================
 * Addresses and bits
 * ============================================================================
 */

#define A_INFO          0x000
#define A_CTRL          0x004
#define A_CMD           0x008
#define A_STICKY        0x010
#define A_INT_STATUS    0x014
#define A_INT_ENABLE    0x018
#define A_SECTOR_FMT    0x020
#define A_SYNC_PATTERN  0x024
#define A_SYNC_WINDOW   0x028
#define A_DATA_LEN      0x02C
#define A_STATUS        0x00C
#define A_STAGE         0x01C
#define A_TA_COUNT0     0x040
#define A_DROP_COUNT    0x04C
#define A_COMB_SAT      0x050
#define A_MON_MSE       0x060
#define A_MON_POWER     0x064
#define A_MON_SNR       0x068
#define A_OFFSET0       0x070
#define A_COEF_SNAP     0x600
#define A_COEF_SNAP_END 0x660
#define A_TARGET_SNAP   0x680
#define A_TARGET_END    0x68C
#define A_CAP_CTRL      0x080
#define A_CAP_STATUS    0x084
#define A_CAP_ADDR      0x088
#define A_CAP_DATA0     0x08C
#define A_CAP_DATA4     0x09C
#define A_PRESET        0x400
#define A_PRESET_END    0x600
#define A_ZONE          0x800

#define CTRL_MASK       0x000F3F01u
#define CAP_CTRL_MASK   0x009F9F73u
#define CAP_ADDR_MASK   0x000007FFu
#define FMT_MASK        0x1F3F0FFFu
#define INT_MASK        0x03FFFFFFu
#define INT_R2_BITS     0x00444000u
#define STICKY_MASK     0x03FFFFF0u

#define ST_ABORT        (1u << 4)
#define ST_SERVO        (1u << 5)
#define ST_NO_SYNC      (1u << 6)
#define ST_OVERFLOW     (1u << 7)
#define ST_ZONE_LATE    (1u << 8)
#define ST_TARGET_SAT   (1u << 9)
#define ST_COMB_SAT     (1u << 10)
#define ST_ZONE_INVALID (1u << 11)
#define ST_COEF_SAT(r)  (1u << (12 + (r)))
#define ST_PERIOD_HELD  (1u << 15)
#define ST_DEAD(r)      (1u << (16 + (r)))
#define ST_PHASE_UNQUAL (1u << 19)
#define ST_TA(r)        (1u << (20 + (r)))
#define ST_OFS_LIMIT    (1u << 23)
#define ST_NO_LOAD      (1u << 24)
#define ST_SLIP         (1u << 25)

#define BURST_CYCLES    16

static uint32_t strb_mask(uint8_t strb)
{
    uint32_t m = 0;
    int b;
    for (b = 0; b < 4; b++)
        if ((strb >> b) & 1)
            m |= 0xFFu << (8 * b);
    return m;
}

static uint32_t merge(uint32_t old, uint32_t data, uint8_t strb, uint32_t fields)
{
    uint32_t m = strb_mask(strb) & fields;
    return (old & ~m) | (data & m);
}

/* ============================================================================
 * Zone entry decode
 * ============================================================================
 */

static void zone_decode(urn_zone_cfg_t *z, const uint32_t *w, int readers)
{
    int r;
    memset(z, 0, sizeof(*z));
    z->period       = urn_bits(w[0], 0, 24);
    z->rate         = urn_bits(w[1], 0, 24);
    z->delay[0]     = (uint16_t)urn_bits(w[2], 0, 12);
    z->delay[1]     = (uint16_t)urn_bits(w[2], 16, 12);
    z->delay[2]     = (uint16_t)urn_bits(w[3], 0, 12);
    z->reader_en    = (uint8_t)urn_bits(w[3], 16, 3);
    z->preset_sel   = (uint8_t)urn_bits(w[3], 24, 2);
    z->target_len   = (uint8_t)urn_bits(w[3], 28, 3);
    z->fir_taps[0]  = (uint8_t)urn_bits(w[4], 0, 5);
    z->fir_taps[1]  = (uint8_t)urn_bits(w[4], 8, 5);
    z->fir_taps[2]  = (uint8_t)urn_bits(w[4], 16, 5);
    for (r = 0; r < MAX_READERS; r++)
        z->reader_rank[r] = (uint8_t)urn_bits(w[4], 24 + 2 * r, 2);
    z->target[0]    = (int16_t)urn_sbits(w[5], 0, 10);
    z->target[1]    = (int16_t)urn_sbits(w[5], 16, 10);
    z->target[2]    = (int16_t)urn_sbits(w[6], 0, 10);
    z->target[3]    = (int16_t)urn_sbits(w[6], 16, 10);
    z->target[4]    = (int16_t)urn_sbits(w[7], 0, 10);
    z->coef_mu      = (uint8_t)urn_bits(w[8], 0, 4);
    z->target_mu    = (uint8_t)urn_bits(w[8], 4, 4);
    z->align_mu     = (uint8_t)urn_bits(w[8], 8, 4);
    z->timing_kp    = (uint8_t)urn_bits(w[8], 16, 4);
    z->timing_ki    = (uint8_t)urn_bits(w[8], 20, 4);
    z->dc_mu        = (uint8_t)urn_bits(w[9], 0, 4);
    z->gain_mu_acq  = (uint8_t)urn_bits(w[9], 4, 4);
    z->gain_mu_trk  = (uint8_t)urn_bits(w[9], 8, 4);
    z->gain_target  = (uint8_t)urn_bits(w[9], 16, 8);
    z->asym[0]      = (int8_t)urn_sbits(w[10], 0, 8);
    z->asym[1]      = (int8_t)urn_sbits(w[10], 8, 8);
    z->asym[2]      = (int8_t)urn_sbits(w[10], 16, 8);
    z->ta_sum_thr   = (uint16_t)urn_bits(w[11], 0, 10);
    z->ta_ovl_thr   = (uint8_t)urn_bits(w[11], 16, 4);
    z->ta_hang      = (uint8_t)urn_bits(w[11], 24, 8);
    z->ta_max       = (uint16_t)urn_bits(w[12], 0, 12);
    z->ta_dead      = (uint16_t)urn_bits(w[12], 16, 12);
    z->dead_level   = (uint8_t)urn_bits(w[13], 0, 8);
    z->dead_beats   = (uint16_t)urn_bits(w[13], 16, 12);
    z->corr_thr     = (uint16_t)urn_bits(w[14], 0, 12);
    z->zero_phase   = (int16_t)urn_sbits(w[14], 16, 12);
    z->coef_mu_trk  = (uint8_t)urn_bits(w[15], 0, 5);
    z->target_mu_trk = (uint8_t)urn_bits(w[15], 8, 5);
    z->mu_switch    = (uint16_t)urn_bits(w[15], 16, 16);

    /* fields of an absent reader are zero */
    for (r = readers; r < MAX_READERS; r++) {
        z->delay[r] = 0;
        z->fir_taps[r] = 0;
        z->reader_rank[r] = 0;
        z->asym[r] = 0;
        z->reader_en &= (uint8_t)~(1u << r);
    }
}

static void glb_decode(urn_glb_cfg_t *g, const urn_regs_t *p)
{
    uint32_t ctrl = p->ctrl[1];
    memset(g, 0, sizeof(*g));
    g->enable        = ctrl & 1;
    g->freeze.dc     = (ctrl >> 8) & 1;
    g->freeze.gain   = (ctrl >> 9) & 1;
    g->freeze.timing = (ctrl >> 10) & 1;
    g->freeze.align  = (ctrl >> 11) & 1;
    g->freeze.target = (ctrl >> 12) & 1;
    g->freeze.coef   = (ctrl >> 13) & 1;
    g->mon_window    = (uint8_t)urn_bits(ctrl, 16, 4);
    g->preamble_len  = (uint16_t)urn_bits(p->sector_fmt[1], 0, 12);
    g->sync_len      = (uint8_t)urn_bits(p->sector_fmt[1], 16, 6);
    g->sync_tol      = (uint8_t)urn_bits(p->sector_fmt[1], 24, 5);
    g->sync_pattern  = p->sync_pattern[1];
    g->sync_window   = (uint16_t)urn_bits(p->sync_window[1], 0, 12);
    g->data_len      = urn_bits(p->data_len[1], 0, 20);
}

/* ============================================================================
 * Reset and mask
 * ============================================================================
 */

void urn_m_regs_reset(urn_state_t *s)
{
    urn_regs_t *g = &s->regs;
    uint32_t table[ZONES][ZONE_WORDS];

    /* the zone table keeps its contents through reset */
    memcpy(table, g->table, sizeof(table));
    memset(g, 0, sizeof(*g));
    memcpy(g->table, table, sizeof(table));
    g->pf_restart = 1;
}

uint8_t urn_m_mask(const urn_state_t *p, int readers)
{
    uint8_t dead = (uint8_t)((p->regs.sticky >> 16) & 7u);
    return (uint8_t)(p->regs.active.zone.reader_en & ~dead & ((1u << readers) - 1u));
}

/* ============================================================================
 * APB writes, applied on the edge of the access cycle
 * ============================================================================
 */

static void do_commit_copy(urn_regs_t *n, const urn_regs_t *p)
{
    n->ctrl[1]         = p->ctrl[0];
    n->sector_fmt[1]   = p->sector_fmt[0];
    n->sync_pattern[1] = p->sync_pattern[0];
    n->sync_window[1]  = p->sync_window[0];
    n->data_len[1]     = p->data_len[0];
    memcpy(n->preset[1], p->preset[0], sizeof(n->preset[1]));
}

void urn_m_regs_apb(urn_model_t *m, const urn_apb_t *w)
{
    urn_regs_t *n = &m->s.regs;
    uint32_t a = w->addr & 0xFFCu;
    uint32_t d = w->data;

    if (a == A_CTRL) {
        n->ctrl[0] = merge(n->ctrl[0], d, w->strb, CTRL_MASK);
    } else if (a == A_CMD) {
        if (!(w->strb & 1))
            return;
        if (d & (1u << 4)) {
            n->stage_mask = 0;
        }
        if (d & 1u) {
            int wd;
            if (n->stage_mask != 0)
                n->zone_valid |= 1u << n->stage_zone;
            for (wd = 0; wd < ZONE_WORDS; wd++)
                if ((n->stage_mask >> wd) & 1)
                    n->table[n->stage_zone][wd] = n->stage_words[wd];
            n->stage_mask = 0;
            n->commit_now = 1;
            n->commit_late = 1;
        }
        if (d & (1u << 1)) {
            /* values held by the engine during the access cycle */
            int16_t coef[MAX_READERS][FIR_TAPS];
            int r, t;
            urn_m_adapt_coef(m, coef);
            for (r = 0; r < MAX_READERS; r++)
                for (t = 0; t < FIR_TAPS; t++)
                    n->snap_coef[r][t] = r < m->readers ? coef[r][t] : 0;
            for (t = 0; t < TARGET_TAPS; t++)
                n->snap_target[t] = (int16_t)urn_m_adapt_target(&m->p, t);
        }
        if (d & (1u << 2))
            n->preset_pending = 2;    /* kept past a start on this edge */
        if (d & (1u << 5))
            n->cap_arm = 1;
        if (d & (1u << 6))
            n->cap_stop = 1;
        if (d & (1u << 3)) {
            memset(n->ta_count, 0, sizeof(n->ta_count));
            n->drop_count = 0;
            n->comb_sat_count = 0;
        }
    } else if (a == A_STICKY) {
        n->sticky &= ~(d & strb_mask(w->strb) & STICKY_MASK);
    } else if (a == A_INT_STATUS) {
        n->int_status &= ~(d & strb_mask(w->strb) & INT_MASK);
    } else if (a == A_INT_ENABLE) {
        n->int_enable = merge(n->int_enable, d, w->strb,
                              m->readers < 3 ? INT_MASK & ~INT_R2_BITS : INT_MASK);
    } else if (a == A_SECTOR_FMT) {
        n->sector_fmt[0] = merge(n->sector_fmt[0], d, w->strb, FMT_MASK);
    } else if (a == A_SYNC_PATTERN) {
        n->sync_pattern[0] = merge(n->sync_pattern[0], d, w->strb, 0xFFFFFFFFu);
    } else if (a == A_SYNC_WINDOW) {
        n->sync_window[0] = merge(n->sync_window[0], d, w->strb, 0xFFFu);
    } else if (a == A_DATA_LEN) {
        n->data_len[0] = merge(n->data_len[0], d, w->strb, 0xFFFFFu);
    } else if (a == A_CAP_CTRL) {
        n->cap_ctrl = merge(n->cap_ctrl, d, w->strb, CAP_CTRL_MASK);
    } else if (a == A_CAP_ADDR) {
        n->cap_addr = merge(n->cap_addr, d, w->strb, CAP_ADDR_MASK);
    } else if (a >= A_PRESET && a < A_PRESET_END) {
        uint32_t off = a - A_PRESET;
        uint32_t set = off / 128, in = off % 128;
        uint32_t r = in / 32, pr = (in % 32) / 4;
        if (in >= 96 || (int)r >= m->readers)
            return;
        n->preset[0][(set * MAX_READERS + r) * 8 + pr] =
            merge(n->preset[0][(set * MAX_READERS + r) * 8 + pr], d, w->strb, 0x0FFF0FFFu);
    } else if (a >= A_ZONE) {
        uint32_t e = (a - A_ZONE) / 64, wd = ((a - A_ZONE) % 64) / 4;
        if (w->strb != 0xF)
            return;
        if (n->stage_mask != 0 && e != n->stage_zone)
            return;
        n->stage_words[wd] = d;
        n->stage_mask |= 1u << wd;
        n->stage_zone = (uint8_t)e;
    }
}

/* a CMD write decoded with staged words has the table from the next cycle */
void urn_m_regs_decode(urn_model_t *m, const urn_apb_t *w)
{
    const urn_regs_t *p = &m->p.regs;

    if ((w->addr & 0xFFCu) == A_CMD && (w->strb & 1) && (w->data & 1u) &&
        !(w->data & (1u << 4)) && p->stage_mask != 0)
        m->s.regs.burst = BURST_CYCLES;
}

/* ============================================================================
 * One cycle: commit, prefetch, events, sector start
 * ============================================================================
 */

static void sticky_set(urn_regs_t *n, uint32_t bits)
{
    n->sticky |= bits & STICKY_MASK;
    n->int_status |= bits & INT_MASK;
}

static uint32_t sat_inc(uint32_t v, uint32_t max)
{
    return v < max ? v + 1 : max;
}

void urn_m_regs_cycle(urn_model_t *m)
{
    const urn_regs_t *p = &m->p.regs;
    urn_regs_t *n = &m->s.regs;
    const urn_event_t *ev = &m->p.ev;
    uint8_t zone = m->in.zone;
    uint32_t ev_bits = 0;
    int r, i;

    /* committed copy, one edge after the commit write */
    if (p->commit_late) {
        do_commit_copy(n, p);
        n->commit_late = 0;
    }

    /* committed enable low: next sector loads presets */
    if (!(p->ctrl[1] & 1))
        n->started_since_enable = 0;

    /* prefetch of the entry for zone_i (restarted by a commit in urn_m_regs_apb) */
    if (p->pf_restart || n->commit_now || zone != p->pf_tag) {
        n->pf_restart = 0;
        n->commit_now = 0;
        n->pf_tag = zone;
        n->pf_count = 0;
        n->pf_valid = 0;
    } else if (!p->pf_valid && p->pf_count < ZONE_WORDS) {
        /* a commit burst has the RAM, so the word waits */
        if (!p->burst)
            n->pf_count = (uint8_t)(p->pf_count + 1);
    } else if (!p->pf_valid) {
        n->pf_valid = 1;
        n->pf_entry_valid = (uint8_t)((p->zone_valid >> p->pf_tag) & 1u);
        zone_decode(&n->copy, p->table[p->pf_tag], m->readers);
    }
    n->burst = p->burst ? (uint8_t)(p->burst - 1) : 0;

    /* sector start issued on this edge */
    if (m->s.in.start_now) {
        urn_sector_cfg_t *a = &n->active;
        int sel;
        a->zone = p->copy;
        glb_decode(&a->glb, p);
        a->zone_idx = p->pf_tag;
        a->load_preset = (p->pf_tag != p->prev_zone) || (p->preset_pending == 1) ||
                         !p->started_since_enable;
        sel = a->zone.preset_sel;
        for (r = 0; r < MAX_READERS; r++)
            for (i = 0; i < FIR_TAPS; i++) {
                uint32_t wd = p->preset[1][(sel * MAX_READERS + r) * 8 + i / 2];
                n->active_preset[r][i] =
                    (int16_t)urn_sbits(wd, (i & 1) ? 16 : 0, 12);
            }
        n->prev_zone = p->pf_tag;
        n->started_since_enable = 1;
        if (p->preset_pending == 1 && n->preset_pending == 1)
            n->preset_pending = 0;
    }
    if (n->preset_pending == 2)
        n->preset_pending = 1;

    /* events of this cycle */
    if (ev->aborted)    ev_bits |= ST_ABORT;
    if (ev->servo)      ev_bits |= ST_SERVO;
    if (ev->no_sync)    ev_bits |= ST_NO_SYNC;
    if (ev->overflow)   ev_bits |= ST_OVERFLOW;
    if (ev->zone_late)  ev_bits |= ST_ZONE_LATE;
    if (ev->target_sat) ev_bits |= ST_TARGET_SAT;
    if (ev->comb_sat)   ev_bits |= ST_COMB_SAT;
    if (ev->zone_invalid) ev_bits |= ST_ZONE_INVALID;
    if (ev->ofs_limit)  ev_bits |= ST_OFS_LIMIT;
    if (ev->period_held) ev_bits |= ST_PERIOD_HELD;
    if (ev->phase_unqual) ev_bits |= ST_PHASE_UNQUAL;
    if (ev->no_load)    ev_bits |= ST_NO_LOAD;
    if (ev->sector_start) ev_bits |= 1u << 0;
    if (ev->sync_found)   ev_bits |= 1u << 1;
    if (ev->sector_done)  ev_bits |= 1u << 2;
    for (r = 0; r < m->readers; r++) {
        if (ev->coef_sat[r]) ev_bits |= ST_COEF_SAT(r);
        if (ev->dead[r])     ev_bits |= ST_DEAD(r);
        if (ev->ta_start[r]) {
            ev_bits |= ST_TA(r);
            n->ta_count[r] = sat_inc(n->ta_count[r] , 0xFFFF);
        }
    }
    if (m->p.mon.valid_dly[9])
        ev_bits |= 1u << 3;
    if (m->p.mon.slip_dly[9])
        ev_bits |= ST_SLIP;
    if (ev->drop)
        n->drop_count = sat_inc(n->drop_count, 0xFFFFFFFFu);
    if (ev->comb_sat)
        n->comb_sat_count = sat_inc(n->comb_sat_count, 0xFFFFFFFFu);
    sticky_set(n, ev_bits);

    /* irq_o is registered from the bits of this cycle, so it follows them by one edge */
    n->irq = (p->int_status & p->int_enable) != 0;

    urn_m_cap_cycle(m, ev_bits);
}

/* ============================================================================
 * APB reads: registers as they are on the decode cycle (m->p), zone_i of it
 * ============================================================================
 */

/* stored bits of each table word, reader 2 fields last */
static const uint32_t zone_word_mask[ZONE_WORDS] = {
    0x00FFFFFFu, 0x00FFFFFFu, 0x0FFF0FFFu, 0x73070FFFu,
    0x3F1F1F1Fu, 0x03FF03FFu, 0x03FF03FFu, 0x000003FFu,
    0x00FF0FFFu, 0x00FF0FFFu, 0x00FFFFFFu, 0xFF0F03FFu,
    0x0FFF0FFFu, 0x0FFF00FFu, 0x0FFF0FFFu, 0xFFFF1F1Fu
};

static const uint32_t zone_word_r2[ZONE_WORDS] = {
    0, 0, 0, 0x00040FFFu, 0x301F0000u, 0, 0, 0,
    0, 0, 0x00FF0000u, 0, 0, 0, 0, 0
};

static uint32_t pair(int32_t even, int32_t odd, int width)
{
    uint32_t m = (1u << width) - 1u;
    return ((uint32_t)even & m) | (((uint32_t)odd & m) << 16);
}

int urn_m_regs_read(const urn_model_t *m, uint32_t addr, uint32_t *data)
{
    const urn_state_t *s = &m->p;
    const urn_regs_t *g = &s->regs;
    uint32_t a = addr & 0xFFCu;
    uint32_t d = 0;
    int r;

    *data = 0;
    switch (a) {
    case A_INFO:
        d = (uint32_t)m->readers | (PRESETS << 4) | (ZONES << 8) | (1u << 16);
        break;
    case A_CTRL:         d = g->ctrl[0]; break;
    case A_CMD:          d = 0; break;
    case A_STATUS:
        d = (uint32_t)(s->seq.r[2].state & 7u);
        d |= (uint32_t)(g->pf_valid && g->pf_tag == m->in.zone) << 4;
        d |= (uint32_t)(g->pf_valid != 0) << 5;
        d |= (uint32_t)(s->in.rg_prev & 1u) << 6;
        d |= (g->ctrl[1] & 1u) << 7;
        d |= (uint32_t)(g->pf_tag & 31u) << 8;
        d |= (uint32_t)(g->active.zone_idx & 31u) << 16;
        d |= (uint32_t)(g->preset_pending != 0) << 24;
        d |= (uint32_t)(urn_m_zone_anchor(&s->align) & 3u) << 28;
        d |= (uint32_t)(s->track.anchor & 3u) << 30;
        break;
    case A_STICKY:       d = g->sticky & STICKY_MASK; break;
    case A_INT_STATUS:   d = g->int_status & INT_MASK; break;
    case A_INT_ENABLE:   d = g->int_enable & INT_MASK; break;
    case A_STAGE:        d = (uint32_t)(g->stage_zone & 31u) | (g->stage_mask << 16); break;
    case A_SECTOR_FMT:   d = g->sector_fmt[0]; break;
    case A_SYNC_PATTERN: d = g->sync_pattern[0]; break;
    case A_SYNC_WINDOW:  d = g->sync_window[0]; break;
    case A_DATA_LEN:     d = g->data_len[0]; break;
    case A_TA_COUNT0:
    case A_TA_COUNT0 + 4:
    case A_TA_COUNT0 + 8:
        r = (int)(a - A_TA_COUNT0) / 4;
        d = r < m->readers ? g->ta_count[r] & 0xFFFFu : 0;
        break;
    case A_DROP_COUNT:   d = g->drop_count; break;
    case A_COMB_SAT:     d = g->comb_sat_count; break;
    case A_MON_MSE:      d = s->mon.mse; break;
    case A_MON_POWER:    d = s->mon.power; break;
    case A_MON_SNR:      d = (uint32_t)s->mon.snr & 0xFFFFu; break;
    case A_CAP_CTRL:     d = g->cap_ctrl; break;
    case A_CAP_ADDR:     d = g->cap_addr; break;
    case A_CAP_STATUS:
        d = (uint32_t)s->mon.cap.state | ((uint32_t)s->mon.cap.wrapped << 3) |
            ((uint32_t)s->mon.cap.oldest << 4) | ((uint32_t)s->mon.cap.count << 16);
        break;
    case A_CAP_DATA0:
    case A_CAP_DATA0 + 4:
    case A_CAP_DATA0 + 8:
    case A_CAP_DATA0 + 12:
    case A_CAP_DATA4:
        /* the capture has the RAM while armed or running */
        if (s->mon.cap.state == CAP_ARMED || s->mon.cap.state == CAP_RUNNING)
            return 1;
        d = m->cap_ram[g->cap_addr & (CAP_DEPTH - 1)][(a - A_CAP_DATA0) / 4];
        break;
    case A_OFFSET0:
    case A_OFFSET0 + 4:
    case A_OFFSET0 + 8:
        r = (int)(a - A_OFFSET0) / 4;
        d = r < m->readers ? (uint32_t)urn_m_align_offset(s, r) & 0x7FFFFu : 0;
        break;
    default:
        if (a >= A_PRESET && a < A_PRESET_END) {
            uint32_t off = a - A_PRESET;
            uint32_t set = off / 128, in = off % 128;
            uint32_t pr = (in % 32) / 4;
            r = (int)(in / 32);
            if (in >= 96)
                return 1;
            d = r < m->readers ? g->preset[0][(set * MAX_READERS + (uint32_t)r) * 8 + pr] : 0;
        } else if (a >= A_COEF_SNAP && a < A_COEF_SNAP_END) {
            uint32_t pr = ((a - A_COEF_SNAP) % 32) / 4;
            r = (int)((a - A_COEF_SNAP) / 32);
            d = pair(g->snap_coef[r][2 * pr], g->snap_coef[r][2 * pr + 1], COEF_W);
        } else if (a >= A_TARGET_SNAP && a < A_TARGET_END) {
            uint32_t pr = (a - A_TARGET_SNAP) / 4;
            d = pair(g->snap_target[2 * pr], pr < 2 ? g->snap_target[2 * pr + 1] : 0, TAP_W);
        } else if (a >= A_ZONE) {
            uint32_t e = (a - A_ZONE) / 64, wd = ((a - A_ZONE) % 64) / 4;
            uint32_t mask = zone_word_mask[wd];
            if (m->readers < 3)
                mask &= ~zone_word_r2[wd];
            d = g->table[e][wd] & mask;
        } else {
            return 1;
        }
        break;
    }
    *data = d;
    return 0;
}
