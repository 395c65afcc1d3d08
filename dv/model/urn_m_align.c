/* ============================================================================
 * urn_m_align.c
 * Preamble correlators, CORDIC and one-shot estimates, section 6
 * ============================================================================
 */

#include "urn_m_int.h"

#define OFS_MIN         (-2 * 4096)
#define OFS_MAX         (52 * 4096)
#define OFS_DLY         4
#define WIDE_RATE       0xCA3D71
#define APPLY_AFTER     7
#define CYC_MASK        3
#define CYC_MEMBER      4
#define CYC_CLEAN_LAST  5
#define CYC_EST         10
#define CYC_OFS         11
#define CYC_LOAD        (8 + LAT_SKEW)
#define READER_CORDIC_W 18
#define NORM_IN_W       14
#define NORM_FLOOR      4
#define FREQ_CORDIC_W   17
#define FREQ_IN_W       14
#define Z_SHIFT         9
#define CYC_COHERENT    3
#define PERIOD_SHIFT    26
#define PHASOR_SHIFT    6
#define COHERENCE_SHIFT 2
#define COHERENCE_NUM   3
#define RANK_OUT        3
#define LATE_MARGIN     4
#define LATE_MIN        4
#define LATE_MAX        16
#define LATE_WEIGHT     8
#define REF_SUM         6
#define REF_FIRST       11
#define REF_LOAD        9
#define REF_LIMIT       2048
#define REF_STEP_MAX    (1 << 20)
#define APPLY_NCO       16
#define S_GAIN_ONE      (1 << 16)

/* reference quarter wave, round(63 cos(2 pi (k + 0.5) / 256)) for k = 0 to 63 */
static const int32_t cos_tab[64] = {
    63, 63, 63, 63, 63, 62, 62, 62, 62, 61, 61, 61, 60, 60, 59, 58,
    58, 57, 57, 56, 55, 54, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45,
    44, 43, 42, 41, 39, 38, 37, 36, 34, 33, 32, 30, 29, 28, 26, 25,
    23, 22, 20, 19, 18, 16, 15, 13, 12, 10,  8,  7,  5,  4,  2,  1
};

/* sub-window taper, round(15 sin^2(pi (j + 0.5) / 64)) for j = 0 to 31 */
static const int32_t taper_half[32] = {
    0, 0, 0, 0, 1, 1, 1, 2, 2, 3, 4, 4, 5, 6, 6, 7,
    8, 9, 9, 10, 11, 11, 12, 13, 13, 14, 14, 14, 15, 15, 15, 15
};

static const int32_t atan_tab[10] = {
    8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20
};

/* sub-window length by band, 32 bits from 79% up and 35 below */
static int64_t subwin_bits(uint32_t rate)
{
    return (int64_t)(rate >= WIDE_RATE ? 32 : 35) << 24;
}

/* round(2^18 / preamble cycles of a sub-window) */
static int64_t subwin_cycles(uint32_t rate)
{
    return rate >= WIDE_RATE ? 32768 : 29959;
}

/* centre of the last sub-window, 2^-8 bit */
static int64_t lever_centre(uint32_t rate)
{
    return rate >= WIDE_RATE ? 20480 : 22400;
}

static int32_t ref_cos(int k)
{
    k &= 255;
    if (k < 64)
        return cos_tab[k];
    if (k < 128)
        return -cos_tab[127 - k];
    if (k < 192)
        return -cos_tab[k - 128];
    return cos_tab[255 - k];
}

static int32_t taper(int j)
{
    j &= 63;
    return j < 32 ? taper_half[j] : taper_half[63 - j];
}

void urn_m_align_reset(urn_align_t *a)
{
    memset(a, 0, sizeof(*a));
}

int32_t urn_m_align_offset(const urn_state_t *p, int r)
{
    return p->align.ofs[r];
}

/* x, y in a w-bit datapath: phase u16 and magnitude */
static void cordic(int64_t x_in, int64_t y_in, int w, uint32_t *psi, uint64_t *mag)
{
    int64_t x = urn_wrap(x_in, w), y = urn_wrap(y_in, w);
    int64_t z = 0;
    int n;

    if (x < 0) {
        x = urn_wrap(~x, w);
        y = urn_wrap(~y, w);
        z = 32768;
    }
    for (n = 0; n < 10; n++) {
        int64_t xs = urn_asr(x, n), ys = urn_asr(y, n);
        if (y >= 0) {
            x = urn_wrap(x + ys, w);
            y = urn_wrap(y - xs, w);
            z += atan_tab[n];
        } else {
            x = urn_wrap(x - ys, w);
            y = urn_wrap(y + xs, w);
            z -= atan_tab[n];
        }
    }
    *psi = (uint32_t)urn_wrapu(z, 16);
    *mag = urn_wrapu(x, w);
}

static int bit_length(uint64_t v)
{
    int n = 0;
    while (v) {
        n++;
        v >>= 1;
    }
    return n;
}

static uint64_t fold(int64_t v)
{
    return (uint64_t)(v < 0 ? -v - 1 : v);
}

/* Block-normalized CORDIC: the shift comes from the sum before the last
 * window beat, and the magnitude is scaled back by it. */
static void norm_cordic(int64_t pre_i, int64_t pre_q, int64_t v_i, int64_t v_q,
                        uint32_t *psi, uint64_t *mag)
{
    int n = bit_length(fold(pre_i) | fold(pre_q));
    int sh = (n > NORM_IN_W + NORM_FLOOR ? n : NORM_IN_W + NORM_FLOOR) - NORM_IN_W;
    uint64_t m;

    cordic(urn_asr(v_i, sh), urn_asr(v_q, sh), READER_CORDIC_W, psi, &m);
    *mag = m << sh;
}

/* Phase and magnitude of the whole window and phase of the last sub-window */
static void reader_phase(const urn_align_t *pa, int r, uint32_t *psi, uint32_t *psi2,
                         uint64_t *mag)
{
    int64_t i_sum = 0, q_sum = 0, i_pre = 0, q_pre = 0;
    uint64_t mag2;
    int k;

    for (k = 0; k < SUBWIN_N; k++) {
        i_sum += pa->acc_i[r][k];
        q_sum += pa->acc_q[r][k];
        i_pre += pa->pre_i[r][k];
        q_pre += pa->pre_q[r][k];
    }
    norm_cordic(i_pre, q_pre, i_sum, q_sum, psi, mag);
    norm_cordic(pa->pre_i[r][SUBWIN_N - 1], pa->pre_q[r][SUBWIN_N - 1],
                pa->acc_i[r][SUBWIN_N - 1], pa->acc_q[r][SUBWIN_N - 1], psi2, &mag2);
}

/* Coherence test over the short phasors of the periods that end by beat L - 1 */
static int coherence(const urn_align_t *pa, int r)
{
    int64_t test = 0, prev_i = 0, prev_q = 0;
    int m;

    for (m = 0; m < PERIODS_N; m++) {
        int64_t now_i = urn_asr(pa->period_i[r][m], PHASOR_SHIFT);
        int64_t now_q = urn_asr(pa->period_q[r][m], PHASOR_SHIFT);
        if (pa->period_end[m] < 0 || pa->period_end[m] >= (int32_t)pa->last)
            break;
        test += (now_i * prev_i + now_q * prev_q) * (1 << COHERENCE_SHIFT) -
                COHERENCE_NUM * (now_i * now_i + now_q * now_q);
        prev_i = now_i;
        prev_q = now_q;
    }
    return test >= 0;
}

/* ============================================================================
 * Estimates, section 6.6
 * ============================================================================
 */

/* Qualified readers and the order of section 6.6.1: before[r][o] when r is
 * ahead. Only readers with a figure in the sector are compared. */
static void reader_order(const urn_model_t *m, const urn_align_t *a, uint8_t *qualified,
                         uint8_t *back, uint8_t before[MAX_READERS][MAX_READERS])
{
    int r, o;

    for (r = 0; r < m->readers; r++) {
        if (a->use_rank) {
            qualified[r] = a->rank[r] != RANK_OUT;
            back[r] = a->rank[r] != RANK_OUT;
            continue;
        }
        qualified[r] = a->fig_known[r] && a->fig_qual[r];
        back[r] = a->fig_known[r] && a->fig_back[r];
        for (o = 0; o < m->readers; o++) {
            if (o == r || !a->fig_known[o])
                continue;
            qualified[r] &= a->fig_near[r][o];
            back[r] &= a->fig_nearer[r][o];
        }
    }
    for (r = 0; r < m->readers; r++) {
        for (o = 0; o < m->readers; o++) {
            int ahead;
            if (a->use_rank) {
                ahead = a->rank[r] < a->rank[o] || (a->rank[r] == a->rank[o] && r < o);
            } else if (qualified[r] != qualified[o]) {
                ahead = qualified[r];
            } else {
                int both = a->fig_known[r] && a->fig_known[o];
                ahead = (both && a->fig_better[r][o]) || (!(both && a->fig_better[o][r]) && r < o);
            }
            before[r][o] = r != o && ahead;
        }
    }
}

static void estimate(urn_model_t *m, urn_align_t *na, const urn_align_t *pa)
{
    int64_t rr = pa->rate, pp = pa->per;
    int64_t g[MAX_READERS], g6[MAX_READERS], h[MAX_READERS], lam6[MAX_READERS];
    int64_t adj[MAX_READERS], xx[MAX_READERS], rel[MAX_READERS], lam_all[MAX_READERS];
    uint32_t psi[MAX_READERS], psi2[MAX_READERS];
    uint64_t mag[MAX_READERS];
    uint8_t qualified[MAX_READERS], back[MAX_READERS], before[MAX_READERS][MAX_READERS];
    int clean[MAX_READERS], coherent[MAX_READERS];
    int64_t s_re = 0, s_im = 0, e;
    int r, k, p = -1, home_ok;

    reader_order(m, pa, qualified, back, before);
    for (r = 0; r < m->readers; r++) {
        int64_t big_g = (pa->dint[r] * rr) >> 10;
        int64_t nn = 8 * ((int64_t)pa->last + APPLY_AFTER) - SKEW_BASE - pa->dint[r];
        int64_t c = pa->cfrac[r];
        int64_t lam, str;

        g[r] = urn_wrapu(-big_g, 16);
        g6[r] = (big_g * subwin_cycles(pa->rate)) >> 18;
        h[r] = urn_wrapu(((nn * rr) >> 8) + ((c * rr) >> 20), 16);
        lam = ((nn * rr) >> 16) + ((c * rr) >> 28) - lever_centre(pa->rate);
        lam6[r] = urn_asr(lam * subwin_cycles(pa->rate), 18);
        lam_all[r] = lam;

        /* reader phases and strength */
        reader_phase(pa, r, &psi[r], &psi2[r], &mag[r]);
        coherent[r] = pa->coherent[r];
        str = (int64_t)((mag[r] * (uint64_t)(rr >> 12)) >> 21);
        clean[r] = !pa->not_member[r] && coherent[r] && !pa->not_clean[r] &&
                   str >= (int64_t)pa->corr_thr;

        /* sub-window products of the members */
        na->ref_member[r] = !pa->not_member[r] && qualified[r] && coherent[r];
        if (!pa->not_member[r] && qualified[r] && coherent[r]) {
            int64_t sub_re[SUBWIN_N], sub_im[SUBWIN_N];
            for (k = 0; k < SUBWIN_N; k++) {
                sub_re[k] = urn_asr(pa->acc_i[r][k], Z_SHIFT);
                sub_im[k] = urn_asr(pa->acc_q[r][k], Z_SHIFT);
            }
            for (k = 1; k < SUBWIN_N; k++) {
                s_re += sub_re[k] * sub_re[k - 1] + sub_im[k] * sub_im[k - 1];
                s_im += sub_im[k] * sub_re[k - 1] - sub_re[k] * sub_im[k - 1];
            }
        }
    }

    /* acquisition anchor: the first clean reader in the order on a preset
     * load, otherwise home while it passes, else the next qualified clean
     * reader after it, else the first clean reader from home on */
    home_ok = clean[pa->home] && (pa->away ? back[pa->home] : qualified[pa->home]);
    if (pa->load_preset) {
        for (r = 0; r < m->readers && p < 0; r++) {
            int o, first = clean[r];
            for (o = 0; o < m->readers; o++)
                if (o != r && clean[o] && before[o][r])
                    first = 0;
            if (first)
                p = r;
        }
    } else if (home_ok) {
        p = pa->home;
    } else {
        for (k = 1; k < m->readers && p < 0; k++) {
            r = (pa->home + k) % m->readers;
            if (clean[r] && qualified[r])
                p = r;
        }
        for (k = 0; k < m->readers && p < 0; k++) {
            r = (pa->home + k) % m->readers;
            if (clean[r])
                p = r;
        }
    }
    if (p < 0)
        return;
    na->anchor_est = (uint8_t)p;
    na->anchor_qual = qualified[p];
    na->home_ok = (uint8_t)home_ok;
    na->home_present = (uint8_t)(!pa->not_member[pa->home] && !pa->not_clean[pa->home]);

    /* frequency: normalized sum through its CORDIC */
    {
        uint64_t ar = (uint64_t)(s_re < 0 ? -s_re - 1 : s_re);
        uint64_t ai = (uint64_t)(s_im < 0 ? -s_im - 1 : s_im);
        int n = bit_length(ar > ai ? ar : ai);
        int sh = n > FREQ_IN_W ? n - FREQ_IN_W : 0;
        uint32_t fz;
        uint64_t fm;
        cordic(urn_asr(s_re, sh), urn_asr(s_im, sh), FREQ_CORDIC_W, &fz, &fm);
        e = pa->held ? 0 : urn_wrap(fz, 16);
    }

    for (r = 0; r < m->readers; r++) {
        adj[r] = urn_wrapu((int64_t)psi[r] + g[r], 16);
        xx[r] = g6[r] * e;
    }

    {
        int64_t p6 = (pp * subwin_cycles(pa->rate)) >> 18;
        int64_t p1 = urn_asr(p6 * e, 16);
        int64_t e6 = urn_asr(e * subwin_cycles(pa->rate), 18);
        int64_t p2 = urn_asr(p1 * e6, 16);
        int64_t t_lin = (int64_t)urn_wrapu((pa->held ? (int64_t)pa->held_period : pp) - p1, PERIOD_W);
        int64_t t_est = urn_clamp(t_lin + p2, 0, ((int64_t)1 << PERIOD_W) - 1);
        int64_t kd = urn_wrapu(urn_asr(lam6[p] * e, 8), 16);
        int64_t zr = urn_wrapu(urn_asr((int64_t)pa->zero_phase * rr, 18), 16);
        int64_t u = urn_wrapu(zr - h[p] - ((int64_t)psi2[p] << 2) - kd, 16);

        for (r = 0; r < MAX_READERS; r++)
            na->ofs_est[r] = pa->ofs_next[r];
        for (r = 0; r < m->readers; r++) {
            int64_t corr, d;
            if (!clean[r] || !qualified[r] || r == p)
                continue;
            rel[r] = urn_wrap(adj[r] - adj[p] - urn_asr(xx[r] - xx[p], 16), 16);
            corr = urn_asr((t_lin >> 8) * rel[r], 16);
            d = (int64_t)pa->ofs_next[p] + (int64_t)(pa->dint[r] - pa->dint[p]) * 4096 + corr;
            na->ofs_est[r] = (int32_t)urn_clamp(d, OFS_MIN, OFS_MAX);
        }
        na->acq_phase = ((t_lin >> 8) * u) >> 8;
        na->acq_period = (uint32_t)t_est;
        na->est_vld = 1;
        na->ref_on = !pa->held;
        na->ref_e = e;
        na->ref_t_est = (uint32_t)t_est;
        na->ref_lambda = lam_all[p];
    }
}

/* ============================================================================
 * Period refinement from the late phasor
 * ============================================================================
 */

static void refine(urn_model_t *m, urn_align_t *na)
{
    int64_t rr = na->rate, pp = na->per, s_re = 0, s_im = 0, adv, e2, gain;
    int64_t sub_bits = na->rate >= WIDE_RATE ? 32 : 35;
    int r, any = 0;

    /* late phasor against the first two sub-windows of every member */
    na->ref_on = 0;
    for (r = 0; r < m->readers; r++) {
        int64_t e_re, e_im, l_re, l_im;
        if (!na->ref_member[r] || !na->late_cand[r] || na->late_bad[r])
            continue;
        e_re = urn_asr(na->acc_i[r][0] + na->acc_i[r][1], Z_SHIFT);
        e_im = urn_asr(na->acc_q[r][0] + na->acc_q[r][1], Z_SHIFT);
        l_re = urn_asr(na->late_i[r], Z_SHIFT);
        l_im = urn_asr(na->late_q[r], Z_SHIFT);
        s_re += l_re * e_re + l_im * e_im;
        s_im += l_im * e_re - l_re * e_im;
        any = 1;
    }
    if (!any)
        return;
    {
        uint64_t ar = fold(s_re), ai = fold(s_im);
        int n = bit_length(ar > ai ? ar : ai);
        int sh = n > FREQ_IN_W ? n - FREQ_IN_W : 0;
        uint32_t fz;
        uint64_t fm;
        cordic(urn_asr(s_re, sh), urn_asr(s_im, sh), FREQ_CORDIC_W, &fz, &fm);
        adv = urn_wrap(fz, 16);
    }

    /* The lever runs from bit S to bit 3 S + 2 n, which is 2 (S + n) / S
     * sub-windows, and gain = round(2^15 S / (S + n)). */
    gain = ((int64_t)S_GAIN_ONE * sub_bits + sub_bits + na->late_cycles) /
           (2 * (sub_bits + na->late_cycles));
    e2 = urn_asr(adv * gain, 16);
    if (e2 - na->ref_e > REF_LIMIT || na->ref_e - e2 > REF_LIMIT)
        return;

    /* period as in the load, and the drift of the difference since the
     * centre of the last sub-window */
    {
        int64_t p6 = (pp * subwin_cycles(na->rate)) >> 18;
        int64_t p1 = urn_asr(p6 * e2, 16);
        int64_t e6 = urn_asr(e2 * subwin_cycles(na->rate), 18);
        int64_t p2 = urn_asr(p1 * e6, 16);
        int64_t t_lin = (int64_t)urn_wrapu(pp - p1, PERIOD_W);
        int64_t t_est = urn_clamp(t_lin + p2, 0, ((int64_t)1 << PERIOD_W) - 1);
        int64_t dt = t_est - (int64_t)na->ref_t_est;
        int64_t beats = (int64_t)na->cyc + REF_LOAD + 3 - ((int64_t)na->last + APPLY_NCO);
        int64_t bits = na->ref_lambda + ((8 * beats * rr) >> 16);
        na->ref_period = (int32_t)dt;
        na->ref_phase = (int32_t)urn_clamp(urn_asr(bits * dt, 8), -REF_STEP_MAX, REF_STEP_MAX);
        na->ref_on = 1;
    }
}

/* ============================================================================
 * One cycle
 * ============================================================================
 */

void urn_m_align_cycle(urn_model_t *m)
{
    const urn_align_t *pa = &m->p.align;
    urn_align_t *na = &m->s.align;
    const urn_mark_t *mk = &m->p.in.mark;
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint8_t mask = urn_m_mask(&m->p, m->readers);
    uint32_t cyc, last;
    int64_t sub_len;
    int r, k;

    na->acq_load = 0;
    na->ref_load = 0;
    na->anchor_load = 0;
    na->period_held = 0;
    na->phase_unqual = 0;
    na->no_load = 0;

    /* ---- tracking steps, cycle L + 12 to the next sector start ---- */
    if (pa->steps_on && !mk->sos) {
        for (r = 0; r < m->readers; r++)
            na->ofs[r] = (int32_t)urn_clamp((int64_t)pa->ofs[r] + m->p.track.step[r],
                                            OFS_MIN, OFS_MAX);
    }

    /* ---- offsets to the skew buffers, LAT_FE after the start ---- */
    for (k = OFS_DLY - 1; k > 0; k--) {
        memcpy(na->ofs_dly[k], pa->ofs_dly[k - 1], sizeof(na->ofs_dly[k]));
        na->ofs_dly_vld[k] = pa->ofs_dly_vld[k - 1];
    }
    na->ofs_dly_vld[0] = 0;
    if (pa->ofs_dly_vld[OFS_DLY - 1])
        memcpy(na->ofs, pa->ofs_dly[OFS_DLY - 1], sizeof(na->ofs));

    /* ---- sector start, cycle 0 ---- */
    if (mk->sos) {
        for (r = 0; r < MAX_READERS; r++) {
            int64_t d = cfg->load_preset ? (int64_t)cfg->zone.delay[r] << 6 : pa->ofs[r];
            int32_t dint;
            d = urn_clamp(d, OFS_MIN, OFS_MAX);
            dint = (int32_t)urn_clamp(urn_asr(d + 4095, 12), 0, 52);
            na->ofs_next[r] = (int32_t)d;
            na->ofs_dly[0][r] = (int32_t)d;
            na->dint[r] = dint;
            na->cfrac[r] = (int32_t)urn_clamp((int64_t)dint * 4096 - d, 0, 4095);
            for (k = 0; k < SUBWIN_N; k++) {
                na->acc_i[r][k] = 0;
                na->acc_q[r][k] = 0;
            }
            for (k = 0; k < PERIODS_N; k++) {
                na->period_i[r][k] = 0;
                na->period_q[r][k] = 0;
            }
            na->not_member[r] = 0;
            na->not_clean[r] = 0;
        }
        for (k = 0; k < PERIODS_N; k++)
            na->period_end[k] = -1;
        na->est_vld = 0;
        na->ofs_dly_vld[0] = 1;
        na->rate = cfg->zone.rate;
        na->last = cfg->zone.rate ? (uint32_t)((SUBWIN_N * subwin_bits(cfg->zone.rate) - 1) /
                                               (8 * (int64_t)cfg->zone.rate))
                                  : 1u << 24;
        na->per = cfg->zone.period;
        na->zero_phase = cfg->zone.zero_phase;
        na->corr_thr = cfg->zone.corr_thr;
        na->load_preset = cfg->load_preset;
        {
            urn_track_rank_t q;
            uint8_t any_known = 0;
            urn_m_track_rank(&m->p.track, m->readers, &q);
            for (r = 0; r < m->readers; r++) {
                int o;
                /* the outputs of cycle 0 still show a figure cleared on it */
                na->fig_known[r] = q.known[r] && ((mask >> r) & 1);
                any_known |= na->fig_known[r];
                na->fig_qual[r] = q.qual[r];
                na->fig_back[r] = q.back[r];
                na->rank[r] = cfg->zone.reader_rank[r];
                for (o = 0; o < m->readers; o++) {
                    na->fig_better[r][o] = q.better[r][o];
                    na->fig_near[r][o] = q.near[r][o];
                    na->fig_nearer[r][o] = q.nearer[r][o];
                }
            }
            na->use_rank = cfg->load_preset || !any_known;
            na->held_period = cfg->load_preset ? cfg->zone.period
                                               : (uint32_t)(m->p.timing.t_acc >> 8);
        }
        for (r = 0; r < MAX_READERS; r++) {
            na->late_bad[r] = 0;
            na->late_i[r] = 0;
            na->late_q[r] = 0;
        }
        na->late_cycles = 0;
        na->pre_len = cfg->glb.preamble_len;
        na->late_end = 0;
        na->late_last = 0;
        na->ref_on = 0;
        na->run = 1;
        na->steps_on = 0;
        na->cyc = 0;
        cyc = 0;
    } else if (pa->run) {
        cyc = pa->cyc + 1;
        na->cyc = cyc;
    } else {
        return;
    }
    last = na->last;
    sub_len = subwin_bits(na->rate);

    /* ---- end of the late phasor, on the readers still free of TA ---- */
    if (cyc == last) {
        uint8_t qualified[MAX_READERS], back[MAX_READERS], before[MAX_READERS][MAX_READERS];
        int64_t start = SUBWIN_N * sub_len, n = 0;
        reader_order(m, na, qualified, back, before);
        for (r = 0; r < m->readers; r++) {
            int64_t end = ((int64_t)na->pre_len - LATE_MARGIN) * ((int64_t)1 << 24) -
                          (int64_t)na->dint[r] * na->rate;
            int64_t n_r = end < start ? 0 : (end - start) >> 26;
            na->late_n[r] = (uint32_t)(n_r > LATE_MAX ? LATE_MAX : n_r);
            na->late_cand[r] = qualified[r] && ((mask >> r) & 1) && !na->not_member[r];
            if (na->late_cand[r] && na->late_n[r] > n)
                n = na->late_n[r];
        }

        /* the longest lever wins, and readers with less preamble stay out */
        for (r = 0; r < m->readers; r++)
            na->late_cand[r] = na->late_cand[r] && na->late_n[r] >= n;
        if (n < LATE_MIN)
            n = 0;
        na->late_cycles = (uint32_t)n;
        na->late_end = start + n * ((int64_t)1 << 26);
        na->late_last = n ? (uint32_t)((na->late_end - 1) / (8 * (int64_t)na->rate)) : 0;
    }

    /* ---- late phasor after the window ---- */
    if (na->late_cycles && cyc <= na->late_last) {
        for (r = 0; r < m->readers; r++) {
            const urn_adc_beat_t *adc = &m->p.in.adc[r];
            for (k = 0; k < LANES; k++) {
                int64_t beta = 8 * (int64_t)cyc * na->rate +
                               (((int64_t)k * (na->rate >> 12)) << 12);
                int bin;
                if (beta < SUBWIN_N * sub_len || beta >= na->late_end)
                    continue;
                bin = (int)((beta >> 18) & 255);
                na->late_i[r] += adc->sample[k] * ref_cos(bin) * LATE_WEIGHT;
                na->late_q[r] += adc->sample[k] * ref_cos(bin + 64) * LATE_WEIGHT;
            }
            if (cyc > last && !adc->valid)
                na->late_bad[r] = 1;
        }
    }

    /* ---- correlators on the raw samples of beat cyc ---- */
    if (cyc <= last) {
        if (cyc == last) {
            memcpy(na->pre_i, na->acc_i, sizeof(na->pre_i));
            memcpy(na->pre_q, na->acc_q, sizeof(na->pre_q));
        }
        for (k = 0; k < LANES; k++) {
            int64_t beta = 8 * (int64_t)cyc * na->rate + (((int64_t)k * (na->rate >> 12)) << 12);
            int64_t next = k < LANES - 1
                               ? 8 * (int64_t)cyc * na->rate +
                                     (((int64_t)(k + 1) * (na->rate >> 12)) << 12)
                               : 8 * ((int64_t)cyc + 1) * na->rate;
            if (beta >= SUBWIN_N * sub_len)
                continue;
            if (next >= SUBWIN_N * sub_len || (next >> PERIOD_SHIFT) != (beta >> PERIOD_SHIFT))
                na->period_end[beta >> PERIOD_SHIFT] = (int32_t)cyc;
        }
        for (r = 0; r < m->readers; r++) {
            const urn_adc_beat_t *adc = &m->p.in.adc[r];
            for (k = 0; k < LANES; k++) {
                int64_t beta = 8 * (int64_t)cyc * na->rate +
                               (((int64_t)k * (na->rate >> 12)) << 12);
                int bin, sub, j;
                int64_t ti, tq;
                if (beta >= SUBWIN_N * sub_len)
                    continue;
                sub = (int)(beta / sub_len);
                j = (int)(64 * (beta - sub * sub_len) / sub_len);
                bin = (int)((beta >> 18) & 255);
                ti = adc->sample[k] * ref_cos(bin) * taper(j);
                tq = adc->sample[k] * ref_cos(bin + 64) * taper(j);
                na->acc_i[r][sub] += ti;
                na->acc_q[r][sub] += tq;
                na->period_i[r][beta >> PERIOD_SHIFT] += ti;
                na->period_q[r][beta >> PERIOD_SHIFT] += tq;
            }
            if (!adc->valid)
                na->not_member[r] = 1;
        }
    }

    /* ---- coherence of the short phasors, held from cycle L + 4 ---- */
    if (cyc == last + CYC_COHERENT) {
        for (r = 0; r < m->readers; r++)
            na->coherent[r] = (uint8_t)coherence(na, r);
    }

    /* ---- member and clean flags ---- */
    for (r = 0; r < m->readers; r++) {
        uint8_t ta = m->p.fe[r].r[LAT_FE - 1].erase;
        if (cyc >= LAT_FE && cyc <= last + CYC_MEMBER - 1 && ta)
            na->not_member[r] = 1;
        if (cyc == last + CYC_MASK && !((mask >> r) & 1))
            na->not_member[r] = 1;
        if (cyc >= last + CYC_MEMBER && cyc <= last + CYC_CLEAN_LAST && ta)
            na->not_clean[r] = 1;
        if (na->late_cycles && cyc >= last + CYC_MEMBER && cyc <= na->late_last + LAT_FE &&
            (ta || !((mask >> r) & 1)))
            na->late_bad[r] = 1;
    }

    /* ---- frequency sum without members: the period is held ---- */
    if (cyc == last + CYC_MEMBER) {
        uint8_t qualified[MAX_READERS], back[MAX_READERS], before[MAX_READERS][MAX_READERS];
        reader_order(m, na, qualified, back, before);
        na->held = 1;
        for (r = 0; r < m->readers; r++)
            if (!na->not_member[r] && qualified[r] && na->coherent[r])
                na->held = 0;
    }

    /* ---- estimates on L + 10, offsets and steps on L + 12, load on L + 9 + LAT_SKEW ---- */
    if (cyc == last + CYC_EST) {
        estimate(m, na, na);
        na->anchor_load = na->est_vld;
    }
    if (cyc == last + CYC_OFS) {
        if (na->est_vld)
            memcpy(na->ofs, na->ofs_est, sizeof(na->ofs));
        if (na->est_vld)
            na->standin = na->anchor_est;
        if (na->est_vld && na->load_preset) {
            na->home = na->anchor_est;
            na->away = 0;
        } else if (na->est_vld && na->home_present) {
            na->away = !na->home_ok;
        }
        na->period_held = na->est_vld && na->held;
        na->phase_unqual = na->est_vld && !na->anchor_qual;
        na->no_load = !na->est_vld;
        na->steps_on = 1;
    }
    if (cyc == last + CYC_LOAD)
        na->acq_load = na->est_vld;

    /* ---- period refinement ---- */
    {
        uint32_t ref_cyc = na->late_last + REF_SUM > last + REF_FIRST ? na->late_last + REF_SUM
                                                                      : last + REF_FIRST;
        if (na->late_cycles && na->ref_on && cyc == ref_cyc)
            refine(m, na);
        if (na->late_cycles && na->ref_on && cyc == ref_cyc + REF_LOAD)
            na->ref_load = 1;
        if (cyc >= last + CYC_OFS && cyc >= last + CYC_LOAD &&
            (!na->late_cycles || cyc >= ref_cyc + REF_LOAD))
            na->run = 0;
    }
}
