/* ============================================================================
 * urn_m_align.c
 * Preamble correlators, CORDIC and one-shot estimates, section 6
 * ============================================================================
 */

#include "urn_m_int.h"

#define WIN_START       56
#define WIN_SAMPLES     32
#define OFS_DLY         4
#define CYC_MASK        19
#define CYC_OUT         (ALIGN_LOAD - 1)
#define CORDIC_W        22

/* reference quarter wave, round(63 cos(2 pi (k + 0.5) / 256)) for k = 0 to 63 */
static const int32_t cos_tab[64] = {
    63, 63, 63, 63, 63, 62, 62, 62, 62, 61, 61, 61, 60, 60, 59, 58,
    58, 57, 57, 56, 55, 54, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45,
    44, 43, 42, 41, 39, 38, 37, 36, 34, 33, 32, 30, 29, 28, 26, 25,
    23, 22, 20, 19, 18, 16, 15, 13, 12, 10,  8,  7,  5,  4,  2,  1
};

/* half-window taper, round(15 sin^2(pi (j + 0.5) / 16)) */
static const int32_t taper[16] = {
    0, 1, 3, 6, 9, 12, 14, 15, 15, 14, 12, 9, 6, 3, 1, 0
};

static const int32_t atan_tab[10] = {
    8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20
};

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

void urn_m_align_reset(urn_align_t *a)
{
    memset(a, 0, sizeof(*a));
}

int32_t urn_m_align_offset(const urn_state_t *p, int r)
{
    return p->align.ofs[r];
}

/* one half through the CORDIC: phase u16 and magnitude u22 */
static void cordic(int64_t i_acc, int64_t q_acc, uint32_t *psi, uint32_t *mag)
{
    int64_t x = urn_wrap(i_acc, CORDIC_W), y = urn_wrap(q_acc, CORDIC_W);
    int64_t z = 0;
    int k;

    if (x < 0) {
        x = urn_wrap(~x, CORDIC_W);
        y = urn_wrap(~y, CORDIC_W);
        z = 32768;
    }
    for (k = 0; k < 10; k++) {
        int64_t xs = urn_asr(x, k), ys = urn_asr(y, k);
        if (y >= 0) {
            x = urn_wrap(x + ys, CORDIC_W);
            y = urn_wrap(y - xs, CORDIC_W);
            z += atan_tab[k];
        } else {
            x = urn_wrap(x - ys, CORDIC_W);
            y = urn_wrap(y + xs, CORDIC_W);
            z -= atan_tab[k];
        }
    }
    *psi = (uint32_t)urn_wrapu(z, 16);
    *mag = (uint32_t)urn_wrapu(x, CORDIC_W);
}

static void estimate(urn_model_t *m, urn_align_t *na, const urn_align_t *pa)
{
    int32_t adj[MAX_READERS], q[MAX_READERS], dlt[MAX_READERS];
    uint32_t mag[MAX_READERS];
    int clean[MAX_READERS];
    int64_t rr = pa->rate, pp = pa->per, dmean;
    int r, e = -1;

    for (r = 0; r < m->readers; r++) {
        uint32_t psi1, psi2, m1, m2;
        int64_t g;
        cordic(pa->acc_i[r][0], pa->acc_q[r][0], &psi1, &m1);
        cordic(pa->acc_i[r][1], pa->acc_q[r][1], &psi2, &m2);
        dlt[r] = (int32_t)urn_wrap((int64_t)psi2 - psi1, 16);
        q[r] = (int32_t)urn_wrapu((int64_t)psi1 + urn_asr(dlt[r], 1), 16);
        g = (int64_t)urn_wrapu(-(((int64_t)pa->dint[r] * rr) >> 10), 16);
        adj[r] = (int32_t)urn_wrapu(q[r] + g, 16);
        mag[r] = m1 + m2;
        clean[r] = pa->bad[r] == 0 && (int64_t)(mag[r] >> 8) >= (int64_t)pa->corr_thr;
        if (clean[r] && (e < 0 || mag[r] > mag[e]))
            e = r;
    }

    if (e < 0)
        return;

    for (r = 0; r < MAX_READERS; r++)
        na->ofs_est[r] = pa->ofs[r];
    na->ofs_est_vld = 1;

    for (r = 0; r < m->readers; r++) {
        int64_t rel, corr, d;
        if (!clean[r] || r == e)
            continue;
        rel = urn_wrap((int64_t)adj[r] - adj[e], 16);
        corr = urn_asr((pp >> 8) * rel, 16);
        d = (int64_t)pa->ofs_next[e] + (int64_t)(pa->dint[r] - pa->dint[e]) * 4096 + corr;
        na->ofs_est[r] = (int32_t)urn_clamp(d, -2 * 4096, 52 * 4096);
    }

    /* mean phase advance over the clean readers of similar strength */
    {
        int64_t sum = 0;
        int cnt = 0, o, member;
        for (r = 0; r < m->readers; r++) {
            if (!clean[r])
                continue;
            member = 1;
            for (o = 0; o < m->readers; o++)
                if (clean[o] && 4 * (int64_t)mag[r] < 3 * (int64_t)mag[o])
                    member = 0;
            if (member) {
                sum += dlt[r];
                cnt++;
            }
        }
        if (cnt == 1)
            dmean = sum;
        else if (cnt == 2)
            dmean = urn_asr(sum, 1);
        else
            dmean = urn_asr(sum * 21846 + 32768, 16);
    }

    {
        int64_t dint = pa->dint[e], c = pa->cfrac[e];
        int64_t h = urn_wrapu((((137 - dint) * rr) >> 8) + ((c * rr) >> 20), 16);
        int64_t kk = 16768 + urn_asr(c, 4);
        int64_t zr = urn_wrapu(urn_asr((int64_t)pa->zero_phase * rr, 18), 16);
        int64_t t2 = (((pp >> 10) * (pp >> 10)) >> 12) & 0xFFFF;
        int64_t kd = urn_wrapu(urn_asr(dmean * kk, 10), 16);
        int64_t u = urn_wrapu(zr - h - ((int64_t)q[e] << 2) - kd, 16);
        int64_t t_est = (int64_t)urn_wrapu(pp - urn_asr(t2 * dmean, 8), PERIOD_W);
        na->acq_phase = ((t_est >> 8) * u) >> 8;
        na->acq_period = (uint32_t)urn_wrapu(t_est, PERIOD_W);
        na->acq_load = 1;
    }
}

void urn_m_align_cycle(urn_model_t *m)
{
    const urn_align_t *pa = &m->p.align;
    urn_align_t *na = &m->s.align;
    const urn_mark_t *mk = &m->p.in.mark;
    const urn_sector_cfg_t *cfg = &m->p.regs.active;
    uint32_t cyc;
    int r, k;

    na->acq_load = 0;

    /* ---- estimated offsets, one cycle after acq_load_o ---- */
    na->ofs_est_vld = 0;
    if (pa->ofs_est_vld)
        memcpy(na->ofs, pa->ofs_est, sizeof(na->ofs));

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
            int32_t d = cfg->load_preset ? (int32_t)cfg->zone.delay[r] << 6 : pa->ofs[r];
            int32_t dint = (int32_t)urn_clamp(urn_asr((int64_t)d + 4095, 12), 0, 52);
            na->ofs_next[r] = d;
            na->ofs_dly[0][r] = d;
            na->dint[r] = dint;
            na->cfrac[r] = (int32_t)urn_clamp((int64_t)dint * 4096 - d, 0, 4095);
            na->acc_i[r][0] = na->acc_i[r][1] = 0;
            na->acc_q[r][0] = na->acc_q[r][1] = 0;
            na->bad[r] = 0;
        }
        na->ofs_dly_vld[0] = 1;
        na->rate = cfg->zone.rate;
        na->per = cfg->zone.period;
        na->zero_phase = cfg->zone.zero_phase;
        na->corr_thr = cfg->zone.corr_thr;
        na->run = 1;
        na->cyc = 0;
        cyc = 0;
    } else if (pa->run) {
        cyc = pa->cyc + 1;
        na->cyc = cyc;
    } else {
        return;
    }

    /* ---- correlators on the raw samples of beat cyc ---- */
    for (r = 0; r < m->readers; r++) {
        int32_t s = WIN_START - na->dint[r];
        const urn_adc_beat_t *adc = &m->p.in.adc[r];
        uint32_t rr = na->rate;
        uint32_t beat_ph = (uint32_t)urn_wrapu(2 * (int64_t)cyc * rr, 24);
        int32_t b_first = s >> 3, b_last = (s + WIN_SAMPLES - 1) >> 3;

        for (k = 0; k < LANES; k++) {
            int32_t i = 8 * (int32_t)cyc + k;
            uint32_t th = (uint32_t)urn_wrapu(beat_ph + (((uint64_t)k * rr) >> 2), 24);
            int bin = (int)(th >> 16);
            int half;
            if (i < s || i >= s + WIN_SAMPLES)
                continue;
            half = i >= s + 16;
            na->acc_i[r][half] += adc->sample[k] * ref_cos(bin) * taper[(i - s) & 15];
            na->acc_q[r][half] += adc->sample[k] * ref_cos(bin + 64) * taper[(i - s) & 15];
        }
        if ((int32_t)cyc >= b_first && (int32_t)cyc <= b_last && !adc->valid)
            na->bad[r] |= 1;

        /* ta_i of beat cyc - LAT_FE */
        {
            int32_t bt = (int32_t)cyc - LAT_FE;
            if (bt >= b_first && bt <= b_last && m->p.fe[r].r[LAT_FE - 1].erase)
                na->bad[r] |= 2;
        }
        if (cyc == CYC_MASK && !((urn_m_mask(&m->p, m->readers) >> r) & 1))
            na->bad[r] |= 4;
    }

    /* ---- estimates leave on cycle 23 ---- */
    if (cyc == CYC_OUT) {
        estimate(m, na, na);
        na->run = 0;
    }
}
