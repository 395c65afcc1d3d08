/* ============================================================================
 * urn_lock.c
 * Lock margin of acquisition on the reference model
 * ============================================================================
 */

#define _DEFAULT_SOURCE

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/mman.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#include "urn_gen.h"
#include "urn_m_int.h"
#include "urn_model.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

#define READERS_MAX    3
#define DATA_BITS      2000
#define PREAMBLE_BITS  160
#define LEAD_BITS      16
#define SYNC_TOL       2
#define SYNC_WINDOW    64
#define GAP_BEATS      40
#define DELAY_MAX      48.0
#define NCO_CYCLES     (LAT_IN + LAT_FE + LAT_SKEW - 1)
#define BLIND_BEATS    14
#define TRANSIENT_BITS 512
#define SETTLED_BITS   1024
#define SLIP_BLOCK     256
#define SECTORS_RUN    25
#define TA_AMP         28.0
#define TA_TAU         2.0
#define TA_BIT         10
#define PI             3.141592653589793
#define S_BINS         40
#define S_SHIFT        15
#define S_FREEZE       0x34
#define PRODUCT_LAG    (NCO_CYCLES + 1 + LAT_INTERP + LAT_COMB + LAT_PDET_FAST)

enum { KIND_CLEAN, KIND_MASK3, KIND_TA3, KIND_MASK2, KIND_TA2, KINDS };

static const char *const kind_name[KINDS] = {
    "Every reader clean, urn_tdmr3",
    "One reader enabled, urn_tdmr3",
    "Other readers in TA over the window, urn_tdmr3",
    "One reader enabled, urn_tdmr2",
    "Other reader in TA over the window, urn_tdmr2"
};

static int kind_readers(int kind)
{
    return kind == KIND_MASK2 || kind == KIND_TA2 ? 2 : 3;
}

typedef struct {
    double nominal;
    double offset;
    int    stress;  /* outside the rate range, reported apart */
    const char *name;
} point_t;

static const point_t points[] = {
    {0.40, -0.01, 0, "40% - 1%"},
    {0.40, +0.01, 0, "40% + 1%"},
    {0.70, 0.00, 0, "70%"},
    {0.96, 0.00, 0, "96%"},
    {0.97, -0.01, 0, "97% - 1%"},
    {0.97, +0.01, 0, "97% + 1%"},
    {0.98, 0.00, 1, "98%"},
    {0.79, -0.01, 0, "79% - 1%"},
};

#define POINTS ((int)(sizeof(points) / sizeof(points[0])))

/* ============================================================================
 * Results shared by the worker processes
 * ============================================================================
 */

typedef struct {
    uint8_t done;
    uint8_t started;      /* the model issued the sector start */
    uint8_t loaded;
    uint8_t locked;       /* sync, clean close and the exact data count */
    uint8_t slipped;
    uint8_t lone;         /* lone reader as a mask */
    uint16_t seed;
    double  period_err;   /* loaded period against the true one */
    double  mmse_db;      /* solver on the readers in use */
    double  e_apply;      /* bits, against the settled lock point */
    double  e_first;
    double  e_max;
} sector_res_t;

typedef struct {
    int    point;
    int    kind;
    int    sectors;
    int    first;         /* index of its first sector result */
    int    seed;
    double seconds;
    double s_sum[S_BINS];  /* detector output per lane by timing error */
    int    s_cnt[S_BINS];
} job_t;

typedef struct {
    int          next_job;
    int          jobs;
    job_t        job[8192];
    sector_res_t res[1];
} shared_t;

static shared_t *shared;
static int s_curve_mode;

/* ============================================================================
 * Model stepping with the loop state of every beat
 * ============================================================================
 */

typedef struct {
    int first_sample;
    int samples;
    int sync_found;
    int data_first;
    int data_samples;
    int closed;
    int erasure;
} stream_sec_t;

typedef struct {
    int     sos_beat;
    int     last;
    int     loaded;
    int64_t acq_phase;
    int64_t acq_period;
} start_t;

typedef struct {
    urn_run_t rn;
    double   ratio;
    int      lone;
    int      in_ta;
    int      reader_en;   /* zone READER_EN when nonzero */
    int      gs[URN_GEN_MAX_SECTORS];
    int8_t  *stream;
    int      stream_len;
    int      stream_cap;
    stream_sec_t sec[URN_GEN_MAX_SECTORS];
    int      nsec;
    int      in_data;
    start_t  start[URN_GEN_MAX_SECTORS];
    int      nstart;
    int64_t  sectors_seen;
    int64_t *instants;
    int64_t *phase;
    int64_t *period;
    double  *z_sum;       /* detector output at the product stage, by cycle */
    int     *z_lanes;
    int      beat_cap;
} run_t;

static void grow_beats(run_t *r, int64_t b)
{
    while (b >= r->beat_cap) {
        int cap = r->beat_cap ? 2 * r->beat_cap : 65536;
        r->instants = realloc(r->instants, sizeof(int64_t) * (size_t)cap);
        r->phase = realloc(r->phase, sizeof(int64_t) * (size_t)cap);
        r->period = realloc(r->period, sizeof(int64_t) * (size_t)cap);
        r->z_sum = realloc(r->z_sum, sizeof(double) * (size_t)cap);
        r->z_lanes = realloc(r->z_lanes, sizeof(int) * (size_t)cap);
        r->beat_cap = cap;
    }
}

/* Mueller-Muller output of the lanes that the term stage of this cycle
 * takes, as the detector hands it over before the shifts (section 5.4) */
static void detector_output(const urn_model_t *m, double *sum, int *lanes)
{
    const urn_timing_t *pt = &m->p.timing;
    const urn_fast_dec_t *fast = &m->p.pdet.fast[LAT_PDET_FAST - 1];
    int tracked = pt->flag[TED_FLAG_LEN - 1] && !pt->req;
    uint8_t pe = pt->hist_e, pv = pt->hist_valid;
    int n = fast->n > LANES ? LANES : fast->n;
    *sum = 0.0;
    *lanes = 0;
    for (int k = 0; k < n; k++) {
        uint8_t e = fast->erase[k];
        if (tracked && !e && !pe && (k > 0 || pv)) {
            *sum += (double)fast->ted[k];
            (*lanes)++;
        }
        pe = e;
        pv = 1;
    }
}

static void record_loops(void *ctx, urn_run_t *rn, int traffic)
{
    run_t *r = (run_t *)ctx;
    urn_model_t *m = rn->model;
    if (!traffic) {
        return;
    }
    int64_t b = urn_gen_beat(rn->gen);
    grow_beats(r, b);
    r->instants[b] = urn_model_probe(m, URN_PROBE_NCO_INSTANTS);
    r->phase[b] = urn_model_probe(m, URN_PROBE_PHASE);
    r->period[b] = urn_model_probe(m, URN_PROBE_PERIOD);
    if (s_curve_mode) {
        detector_output(m, &r->z_sum[b], &r->z_lanes[b]);
    }

    /* the sector-start beat was on adc_i in this cycle, driven one earlier */
    if (m->p.in.mark.sos && m->s.align.run && m->s.align.cyc == 0 &&
        r->nstart < URN_GEN_MAX_SECTORS) {
        start_t *st = &r->start[r->nstart++];
        memset(st, 0, sizeof(*st));
        st->sos_beat = (int)b - 1;
        st->last = (int)m->s.align.last;
    }
    if (m->s.align.acq_load && r->nstart > 0) {
        start_t *st = &r->start[r->nstart - 1];
        st->loaded = 1;
        st->acq_phase = m->s.align.acq_phase;
        st->acq_period = m->s.align.acq_period;
    }
}

static void take_beat(void *ctx, urn_run_t *rn, int64_t tdata, int tkeep, int tuser, int tlast)
{
    run_t *r = (run_t *)ctx;
    int n = __builtin_popcount((unsigned)tkeep);
    (void)rn;
    if ((tuser & 1) && r->nsec < URN_GEN_MAX_SECTORS) {
        memset(&r->sec[r->nsec], 0, sizeof(r->sec[0]));
        r->sec[r->nsec].first_sample = r->stream_len;
        r->nsec++;
        r->in_data = 0;
    }
    if (r->nsec == 0) {
        return;
    }
    stream_sec_t *sc = &r->sec[r->nsec - 1];
    if (tuser & 2) {
        sc->sync_found = 1;
        sc->data_first = r->stream_len - sc->first_sample;
        r->in_data = 1;
    }
    if (r->in_data) {
        sc->data_samples += n;
    }
    if (tlast) {
        sc->closed = 1;
        sc->erasure = (tuser >> 2) & 1;
        r->in_data = 0;
    }
    if (r->stream_len + n > r->stream_cap) {
        r->stream_cap = r->stream_cap ? 2 * r->stream_cap : 65536;
        r->stream = realloc(r->stream, (size_t)r->stream_cap);
    }
    for (int lane = 0; lane < n; lane++) {
        r->stream[r->stream_len++] = (int8_t)((tdata >> (8 * lane)) & 0xff);
    }
    sc->samples += n;
}

/* ============================================================================
 * Checks of one sector against the written bits
 * ============================================================================
 */

static double gen_rand(uint64_t *s)
{
    *s = *s * 6364136223846793005ull + 1442695040888963407ull;
    return (double)(*s >> 11) / 9007199254740992.0;
}

/* output of the solver's target on the written bits, main tap 1 */
static double target_out(void *g, const double *taps, int64_t bit)
{
    double y = 0.0;
    for (int j = 0; j < 5; j++) {
        y += taps[j] * (urn_gen_bit(g, bit - j) ? 1.0 : -1.0);
    }
    return y;
}

/* every block of the data must fit the target best at shift zero */
static int bits_ok(const run_t *r, const stream_sec_t *sc, int64_t data_bit, const double *taps)
{
    const int8_t *o = r->stream + sc->first_sample;
    int d0 = sc->data_first;
    for (int b0 = d0; b0 + 32 <= sc->samples; b0 += SLIP_BLOCK) {
        int b1 = b0 + SLIP_BLOCK < sc->samples ? b0 + SLIP_BLOCK : sc->samples;
        double best = 1.0e30;
        int best_shift = 0;
        for (int shift = -3; shift <= 3; shift++) {
            double oo = 0.0, oy = 0.0, yy = 0.0;
            for (int k = b0; k < b1; k++) {
                double y = target_out(r->rn.gen, taps, data_bit + k - d0 + shift);
                oo += (double)o[k] * o[k];
                oy += (double)o[k] * y;
                yy += y * y;
            }
            double res = oy > 0.0 ? (oo - oy * oy / yy) / oo : 1.0e30;
            if (res < best) {
                best = res;
                best_shift = shift;
            }
        }
        if (best_shift != 0) {
            return 0;
        }
    }
    return 1;
}

/* Raw positions of the NCO instants from the sector-start beat to the fall,
 * as the testbench's no-loss count takes them. Instants of beat b hold
 * position 8 b + phase + k period - SKEW_BASE of a reader with no delay. */
static int sector_instants(const run_t *r, int sos, int fall, double *pos, int *beat_of, int cap)
{
    int n = 0;
    for (int b = sos; b < fall; b++) {
        int c = b + NCO_CYCLES;
        if (c >= r->beat_cap) {
            break;
        }
        int64_t cnt = r->instants[c] - r->instants[c - 1];
        double phase = (double)r->phase[c] / 4194304.0;
        double period = (double)r->period[c] / 4194304.0;
        for (int k = 0; k < cnt && n < cap; k++) {
            beat_of[n] = b;
            pos[n++] = 8.0 * b + phase + k * period - SKEW_BASE;
        }
    }
    return n;
}

/* Detector output per lane of every loaded beat against the timing error of
 * its first instant, taken against the bit instants of the medium */
static void s_curve_sector(run_t *r, int s, int gs, double ratio, job_t *j)
{
    static double pos[65536];
    static int beat_of[65536];
    const start_t *st = &r->start[s];
    double baud = 1.0 / ratio;
    double t0 = urn_gen_instant(r->rn.gen, 0);
    int fall = urn_gen_sector_beat(r->rn.gen, gs, URN_GEN_SEC_FALL);
    int n = sector_instants(r, st->sos_beat, fall, pos, beat_of, 65536);
    for (int k = 0; st->loaded && k < n; k++) {
        int b = beat_of[k];
        int c = b + PRODUCT_LAG;
        if (b < st->sos_beat + st->last + 24 || (k > 0 && beat_of[k - 1] == b) || c >= r->beat_cap ||
            r->z_lanes[c] == 0) {
            continue;
        }
        double x = (pos[k] - t0) / baud;
        x -= floor(x + 0.5);
        int bin = (int)((x + 0.5) * S_BINS);
        bin = bin < 0 ? 0 : bin >= S_BINS ? S_BINS - 1 : bin;
        j->s_sum[bin] += r->z_sum[c] / r->z_lanes[c];
        j->s_cnt[bin]++;
    }
}

static void score_sector(run_t *r, int s, int gs, double ratio, const double *taps, int centre,
                         sector_res_t *res)
{
    static double pos[65536];
    static int beat_of[65536];
    const stream_sec_t *sc = &r->sec[s];
    const start_t *st = &r->start[s];
    void *g = r->rn.gen;
    double baud = 1.0 / ratio;
    double t0 = urn_gen_instant(g, 0);

    res->started = 1;
    res->loaded = (uint8_t)st->loaded;
    res->period_err = ((double)st->acq_period / 4194304.0 - baud) / baud;
    res->locked = sc->sync_found && sc->closed && !sc->erasure && sc->data_samples == DATA_BITS;
    res->slipped = 0;
    if (!sc->sync_found) {
        res->e_apply = res->e_first = res->e_max = NAN;
        return;
    }

    int fall = urn_gen_sector_beat(g, gs, URN_GEN_SEC_FALL);
    int n = sector_instants(r, st->sos_beat, fall, pos, beat_of, 65536);
    int d0 = sc->data_first;
    int end = sc->samples - 1;
    if (end >= n || end - SETTLED_BITS < d0) {
        res->slipped = 1;
        res->e_apply = res->e_first = res->e_max = NAN;
        return;
    }

    /* lock point: mean phase of the settled data instants */
    double sum_c = 0.0, sum_s = 0.0;
    for (int k = end - SETTLED_BITS + 1; k <= end; k++) {
        double a = 2.0 * PI * (pos[k] - t0) / baud;
        sum_c += cos(a);
        sum_s += sin(a);
    }
    double theta = atan2(sum_s, sum_c) / (2.0 * PI);

    /* the no-loss count of the top-level tests */
    int64_t first_bit = urn_gen_sector_bit(g, gs, URN_GEN_SEC_DATA) + centre;
    int64_t last_bit = first_bit + sc->data_samples - 1;
    int n_before = 0, through_end = 0, breaks = 0;
    int64_t prev = 0;
    for (int k = 0; k < n; k++) {
        int64_t m = (int64_t)floor((pos[k] - t0) / baud - theta + 0.5);
        n_before += m < first_bit;
        through_end += m <= last_bit;
        if (k > d0 && k < sc->samples && m != prev + 1) {
            breaks++;
        }
        prev = m;
    }
    if (sc->samples != through_end || d0 != n_before || breaks != 0) {
        res->slipped = 1;
    }
    if (res->locked &&
        !bits_ok(r, sc, urn_gen_sector_bit(g, gs, URN_GEN_SEC_DATA), taps)) {
        res->slipped = 1;
    }

    /* apply beat: the first beat whose NCO phase is the loaded one */
    int apply = -1;
    for (int b = st->sos_beat + st->last; st->loaded && b < st->sos_beat + st->last + 24; b++) {
        if (r->phase[b + NCO_CYCLES] == st->acq_phase &&
            r->instants[b + NCO_CYCLES] != r->instants[b + NCO_CYCLES - 1]) {
            apply = b;
            break;
        }
    }
    if (st->loaded && apply < 0) {
        fprintf(stderr, "sector-start beat %d: no beat carries the loaded phase\n", st->sos_beat);
        exit(3);
    }

    /* phase error of every instant from the apply beat, each instant taking
     * the bit after its predecessor's, so that a slip shows as a whole bit */
    int i_apply = -1, i_first = -1;
    for (int k = 0; k < n; k++) {
        if (beat_of[k] >= apply && i_apply < 0) {
            i_apply = k;
        }
        if (beat_of[k] < apply + BLIND_BEATS) {
            i_first = k;
        }
    }
    double m_apply = i_apply < 0 ? 0.0 : floor((pos[i_apply] - t0) / baud - theta + 0.5);
    res->e_max = 0.0;
    for (int k = i_apply; k >= 0 && k < n && k < i_apply + TRANSIENT_BITS; k++) {
        double e = (pos[k] - t0) / baud - theta - (m_apply + (k - i_apply));
        if (k == i_apply) {
            res->e_apply = e;
        }
        if (k == i_first) {
            res->e_first = e;
        }
        if (fabs(e) > res->e_max) {
            res->e_max = fabs(e);
        }
    }
    if (i_apply < 0 || !st->loaded) {
        res->e_apply = res->e_first = res->e_max = NAN;
        res->slipped = 1;
        return;
    }
    if (res->e_max >= 0.5) {
        res->slipped = 1;
    }
}

/* ============================================================================
 * One run: a zone of random delays and its sectors
 * ============================================================================
 */

static void enable_lone(void *ctx, int zone)
{
    const run_t *r = (const run_t *)ctx;
    if (r->reader_en) {
        urn_prog_zone_field(zone, URN_PROG_ZF_READER_EN, 0, r->reader_en);
    }
}

/* sectors, each starting GAP_BEATS after the previous fall */
static int place_sector(void *ctx, urn_run_t *rn, int s, int count)
{
    run_t *r = (run_t *)ctx;
    void *g = rn->gen;
    (void)count;
    if (s > 0) {
        int fall = urn_gen_sector_beat(g, r->gs[s - 1], URN_GEN_SEC_FALL);
        int64_t end_bit = urn_gen_sector_bit(g, r->gs[s - 1], URN_GEN_SEC_END);
        int64_t want = (int64_t)ceil((8.0 * (fall + GAP_BEATS) - urn_gen_instant(g, 0)) *
                                     r->ratio);
        int gap = (int)(want - end_bit) - LEAD_BITS;
        urn_gen_add_gap(g, gap > 0 ? gap : 0);
    }
    r->gs[s] = urn_gen_add_sector(g, LEAD_BITS, PREAMBLE_BITS, URN_RUN_SYNC_PATTERN,
                                  URN_RUN_SYNC_LEN, DATA_BITS);
    if (r->in_ta) {
        int64_t k = urn_gen_sector_bit(g, r->gs[s], URN_GEN_SEC_PREAMBLE) + TA_BIT;
        int beat = (int)floor(urn_gen_instant(g, k) / 8.0);
        for (int q = 0; q < rn->readers; q++) {
            if (q != r->lone) {
                urn_gen_add_ta(g, q, beat, TA_AMP, TA_TAU);
            }
        }
    }
    return r->gs[s];
}

static void run_job(const job_t *j)
{
    const point_t *pt = &points[j->point];
    int readers = kind_readers(j->kind);
    double ratio = pt->nominal * (1.0 + pt->offset);
    uint64_t rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)j->seed << 20);
    double delay[READERS_MAX] = {0.0, 0.0, 0.0};
    int lone = j->kind == KIND_CLEAN ? -1 : j->seed % readers;
    int masked = j->kind == KIND_MASK3 || j->kind == KIND_MASK2;
    void *g = urn_gen_create(readers, j->seed);
    run_t r;

    memset(&r, 0, sizeof(r));
    r.ratio = ratio;
    r.lone = lone;
    r.in_ta = j->kind == KIND_TA3 || j->kind == KIND_TA2;
    r.reader_en = masked ? 1 << lone : 0;
    for (int k = 1; k < readers; k++) {
        delay[k] = DELAY_MAX * gen_rand(&rng);
    }

    urn_gen_set_channel(g, ratio, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.8, 0.02);
    urn_gen_set_filter(g, URN_GEN_CTF_ORDER, URN_GEN_CTF_CUTOFF, URN_GEN_CTF_CAP);
    for (int k = 0; k < readers; k++) {
        double w_side = 0.06 + 0.08 * k;
        urn_gen_set_reader(g, k, delay[k], 0.0, k == 1 ? 0.04 : w_side, 1.0 - 0.05 * k,
                           k == 1 ? w_side : 0.04);
    }

    /* The gain target comes from every reader live. A masked reader then
     * carries noise alone, so that the presets suit the lone reader, and the
     * mean level of the noise does not pull the target down. */
    double mmse = urn_gen_solve(g, 16, 3, 6000);
    double mean_abs = urn_gen_solve_mean_abs(g);
    if (masked) {
        for (int k = 0; k < readers; k++) {
            if (k != lone) {
                urn_gen_set_reader(g, k, delay[k], 0.0, 0.0, 0.0, 0.0);
            }
        }
        mmse = urn_gen_solve(g, 16, 3, 6000);
    }

    urn_run_init(&r.rn, readers, g, &r);
    r.rn.on_cycle = record_loops;
    r.rn.on_beat = take_beat;
    urn_run_reset(&r.rn);
    urn_run_zone_t z = {
        .preamble_len = PREAMBLE_BITS, .sync_tol = SYNC_TOL, .sync_window = SYNC_WINDOW,
        .data_len = DATA_BITS, .ratio = pt->nominal, .solved = 1, .mean_abs = mean_abs,
        .fields = enable_lone
    };
    memcpy(z.delay, delay, sizeof(z.delay));
    urn_run_format(&z);
    urn_run_zone(&r.rn, &z);
    urn_prog_int_enable(URN_RUN_INT_ALL);
    if (s_curve_mode) {
        urn_prog_zone_field(z.zone, URN_PROG_ZF_TIMING_KP, 0, S_SHIFT);
        urn_prog_zone_field(z.zone, URN_PROG_ZF_TIMING_KI, 0, S_SHIFT);
        urn_prog_zone_write(z.zone);
    }
    urn_prog_ctrl(1, s_curve_mode ? S_FREEZE : 0, 8);
    urn_run_commit(&r.rn, URN_RUN_SETTLE);

    double taps[5];
    for (int k = 0; k < 5; k++) {
        taps[k] = urn_gen_solve_target(g, k);
    }
    int centre = urn_gen_solve_centre(g);

    int sectors = j->sectors;
    urn_run_plan_t plan = {
        .sectors = sectors, .tail_beats = 400, .drain = 4000, .add_sector = place_sector
    };
    urn_run_sectors(&r.rn, &plan, NULL);

    for (int s = 0; s < sectors; s++) {
        sector_res_t *res = &shared->res[j->first + s];
        memset(res, 0, sizeof(*res));
        res->seed = (uint16_t)j->seed;
        res->lone = (uint8_t)(lone < 0 ? 0 : 1 << lone);
        res->mmse_db = 10.0 * log10(mmse);
        if (s_curve_mode && s < r.nstart) {
            s_curve_sector(&r, s, r.gs[s], ratio, (job_t *)j);
            res->locked = 1;
        } else if (s < r.nsec && s < r.nstart) {
            score_sector(&r, s, r.gs[s], ratio, taps, centre, res);
        } else {
            res->e_apply = res->e_first = res->e_max = NAN;
        }
        res->done = 1;
    }

    urn_run_free(&r.rn);
    free(r.stream);
    free(r.instants);
    free(r.phase);
    free(r.period);
    free(r.z_sum);
    free(r.z_lanes);
}

/* ============================================================================
 * Table
 * ============================================================================
 */

typedef struct {
    int    run, locked, slipped, loaded, measured;
    double sum[2], sq[2], worst[2];
    double per_sq, per_max;
    double seconds;
} stats_t;

static void add_sector(stats_t *st, const sector_res_t *r)
{
    st->run++;
    st->loaded += r->loaded;
    st->locked += r->locked && !r->slipped;
    st->slipped += r->slipped;
    if (r->loaded) {
        st->per_sq += r->period_err * r->period_err;
        st->per_max = fmax(st->per_max, fabs(r->period_err));
    }
    if (!isnan(r->e_first)) {
        st->measured++;
        double v[2] = {r->e_first, r->e_max};
        for (int i = 0; i < 2; i++) {
            st->sum[i] += v[i];
            st->sq[i] += v[i] * v[i];
            st->worst[i] = fmax(st->worst[i], fabs(v[i]));
        }
    }
}

static double mean_of(const stats_t *st, int i, int n)
{
    return n ? st->sum[i] / n : 0.0;
}

static double sigma_of(const stats_t *st, int i, int n)
{
    if (n < 2) {
        return 0.0;
    }
    double m = st->sum[i] / n;
    return sqrt(fmax(0.0, (st->sq[i] - n * m * m) / (n - 1)));
}

/* S-curve by rate point in units of the main tap squared, its zero crossing
 * and slope, and its two lobes */
static int s_curve_report(int njobs)
{
    const double main_sq = 384.0 * 384.0;
    printf("S-curve of the detector, output per lane in units of the main tap squared,\n"
           "by timing error in bits against the bit instants (early negative)\n");
    for (int p = 0; p < POINTS; p++) {
        double sum[S_BINS] = {0.0}, v[S_BINS];
        int cnt[S_BINS] = {0}, any = 0;
        for (int k = 0; k < njobs; k++) {
            const job_t *j = &shared->job[k];
            for (int b = 0; j->point == p && b < S_BINS; b++) {
                sum[b] += j->s_sum[b];
                cnt[b] += j->s_cnt[b];
                any |= j->s_cnt[b] != 0;
            }
        }
        if (!any) {
            continue;
        }
        int hi = 0, lo = 0;
        for (int b = 0; b < S_BINS; b++) {
            v[b] = cnt[b] ? sum[b] / cnt[b] / main_sq : 0.0;
            hi = v[b] > v[hi] ? b : hi;
            lo = v[b] < v[lo] ? b : lo;
        }
        double zero = NAN, slope = NAN;
        for (int b = hi; b < lo; b++) {
            if (v[b] >= 0.0 && v[b + 1] < 0.0) {
                double f = v[b] / (v[b] - v[b + 1]);
                zero = -0.5 + (b + 0.5 + f) / S_BINS;
                slope = (v[b + 1] - v[b]) * S_BINS;
                break;
            }
        }
        printf("%-9s zero %+.3f bit, slope %.2f per bit, lobes %+.3f at %+.3f and %+.3f at %+.3f, "
               "%d beats\n  ", points[p].name, zero, -slope, v[hi], -0.5 + (hi + 0.5) / S_BINS,
               v[lo], -0.5 + (lo + 0.5) / S_BINS, cnt[0]);
        for (int b = 0; b < S_BINS; b++) {
            printf("%.3f%s", v[b], b + 1 < S_BINS ? ", " : "\n");
        }
    }
    printf("PASS\n");
    return 0;
}

int main(int argc, char **argv)
{
    int sectors = 10000, lone_sectors = 1000, workers = 2, base_seed = 1, verbose = 0, only = 0;
    unsigned point_mask = 0x7f, kind_mask = (1u << KINDS) - 1;
    for (int i = 1; i < argc; i++) {
        char key[32];
        double v;
        if (sscanf(argv[i], "%31[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "sectors")) sectors = (int)v;
        else if (!strcmp(key, "lone")) lone_sectors = (int)v;
        else if (!strcmp(key, "jobs")) workers = (int)v;
        else if (!strcmp(key, "seed")) base_seed = (int)v;
        else if (!strcmp(key, "points")) point_mask = (unsigned)v;
        else if (!strcmp(key, "verbose")) verbose = (int)v;
        else if (!strcmp(key, "only")) only = (int)v;
        else if (!strcmp(key, "kinds")) kind_mask = (unsigned)v;
        else if (!strcmp(key, "scurve")) s_curve_mode = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }

    /* job list: runs of SECTORS_RUN sectors, TA runs shorter because the
     * generator holds eight asperities */
    static job_t jobs[8192];
    int njobs = 0, total = 0;
    for (int p = 0; p < POINTS; p++) {
        if (!((point_mask >> p) & 1)) {
            continue;
        }
        for (int kind = 0; kind < KINDS; kind++) {
            if (!((kind_mask >> kind) & 1)) {
                continue;
            }
            int want = kind == KIND_CLEAN ? sectors : lone_sectors / 4;
            int readers = kind_readers(kind);
            int seed = base_seed * 100000 + p * 10000 + kind * 2000;
            for (int done = 0; done < want && njobs < 8192;) {
                int per_run = kind == KIND_TA3 || kind == KIND_TA2 ? URN_GEN_MAX_TA / (readers - 1)
                                                                    : SECTORS_RUN;
                int n = want - done < per_run ? want - done : per_run;
                if (!only || only == seed) {
                    memset(&jobs[njobs], 0, sizeof(jobs[0]));
                    jobs[njobs].point = p;
                    jobs[njobs].kind = kind;
                    jobs[njobs].sectors = n;
                    jobs[njobs].first = total;
                    jobs[njobs].seed = seed;
                    njobs++;
                    total += n;
                }
                done += n;
                seed++;
            }
        }
    }

    size_t bytes = sizeof(shared_t) + sizeof(sector_res_t) * (size_t)total;
    shared = mmap(NULL, bytes, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
    if (shared == MAP_FAILED) {
        perror("mmap");
        return 2;
    }
    memcpy(shared->job, jobs, sizeof(job_t) * (size_t)njobs);
    shared->jobs = njobs;

    struct timespec w0, w1;
    clock_gettime(CLOCK_MONOTONIC, &w0);
    for (int w = 0; w < workers; w++) {
        if (fork() == 0) {
            for (;;) {
                int k = __atomic_fetch_add(&shared->next_job, 1, __ATOMIC_SEQ_CST);
                if (k >= shared->jobs) {
                    fflush(stdout);
                    _exit(0);
                }
                struct timespec a, b;
                clock_gettime(CLOCK_MONOTONIC, &a);
                run_job(&shared->job[k]);
                clock_gettime(CLOCK_MONOTONIC, &b);
                shared->job[k].seconds = (double)(b.tv_sec - a.tv_sec) + 1e-9 * (b.tv_nsec - a.tv_nsec);
            }
        }
    }
    int failed_workers = 0;
    for (int w = 0; w < workers; w++) {
        int status;
        wait(&status);
        failed_workers += !WIFEXITED(status) || WEXITSTATUS(status) != 0;
    }
    clock_gettime(CLOCK_MONOTONIC, &w1);

    /* ---- figures by rate point and kind ---- */
    stats_t st[POINTS][KINDS];
    memset(st, 0, sizeof(st));
    int missing = 0;
    for (int k = 0; k < njobs; k++) {
        const job_t *j = &shared->job[k];
        st[j->point][j->kind].seconds += j->seconds;
        for (int s = 0; s < j->sectors; s++) {
            const sector_res_t *r = &shared->res[j->first + s];
            if (!r->done) {
                missing++;
                continue;
            }
            add_sector(&st[j->point][j->kind], r);
            if (verbose || r->slipped || !r->locked) {
                printf("  %-9s %s, seed %d sector %d: sync %s, load %d, period error %+.3f%%, "
                       "phase %+.3f bit at the apply beat, %+.3f at the first correction, "
                       "%.3f largest%s%s\n",
                       points[j->point].name, kind_name[j->kind], j->seed, s,
                       r->locked ? "and close" : "missing", r->loaded, 100.0 * r->period_err,
                       r->e_apply, r->e_first, r->e_max, r->slipped ? ", slipped" : "",
                       r->lone ? (r->lone == 1 ? ", reader 0" : r->lone == 2 ? ", reader 1" : ", reader 2") : "");
            }
        }
    }

    int failures = missing + failed_workers;
    if (s_curve_mode) {
        return s_curve_report(njobs) + failures;
    }
    for (int kind = 0; kind < KINDS; kind++) {
        printf("\n%s: errors in bits against the settled lock point\n", kind_name[kind]);
        printf("%-9s %7s %6s %7s  %-26s %-26s %7s %7s %8s\n", "Rate", "Sectors", "Locked",
               "Slipped", "First correction", "Largest in transient", "Per RMS", "Per max",
               "Time");
        printf("%-9s %7s %6s %7s  %-26s %-26s %7s %7s %8s\n", "", "", "", "",
               "mean    sigma   m+5s", "mean    sigma   m+5s", "%", "%", "s");
        for (int p = 0; p < POINTS; p++) {
            const stats_t *s = &st[p][kind];
            int n = s->measured;
            if (s->run == 0) {
                continue;
            }
            double m0 = mean_of(s, 0, n), s0 = sigma_of(s, 0, n);
            double m1 = mean_of(s, 1, n), s1 = sigma_of(s, 1, n);
            double lim0 = fabs(m0) + 5.0 * s0, lim1 = m1 + 5.0 * s1;
            int bad = s->locked != s->run || s->slipped != 0;
            if (kind == KIND_CLEAN) {
                bad |= lim0 >= 0.5 || lim1 >= 0.5;
            }
            printf("%-9s %7d %6d %7d  %+6.3f  %6.3f  %6.3f  %6.3f  %6.3f  %6.3f  %7.3f %7.3f %8.0f%s\n",
                   points[p].name, s->run, s->locked, s->slipped, m0, s0, lim0, m1, s1, lim1,
                   s->loaded ? 100.0 * sqrt(s->per_sq / s->loaded) : 0.0, 100.0 * s->per_max,
                   s->seconds, bad ? (points[p].stress ? "  (stress, not counted)" : "  FAIL") : "");
            if (bad && !points[p].stress) {
                failures++;
            }
        }
    }
    /* failures by the loaded period error, every kind of a rate pooled */
    printf("\nSectors not locked or slipped, by the loaded period error\n");
    printf("%-9s", "Rate");
    for (int k = 0; k < 5; k++) {
        printf("  %4.2f%% to %4.2f%%", 0.05 * k, 0.05 * (k + 1));
    }
    printf("  %4.2f%% and more", 0.25);
    printf("\n");
    for (int p = 0; p < POINTS; p++) {
        int cnt[6] = {0}, bad[6] = {0}, any = 0;
        for (int k = 0; k < njobs; k++) {
            const job_t *j = &shared->job[k];
            for (int s = 0; j->point == p && s < j->sectors; s++) {
                const sector_res_t *r = &shared->res[j->first + s];
                int bin = (int)(fabs(100.0 * r->period_err) / 0.05);
                if (!r->done || !r->loaded) {
                    continue;
                }
                bin = bin > 5 ? 5 : bin;
                cnt[bin]++;
                bad[bin] += r->slipped || !r->locked;
                any = 1;
            }
        }
        if (!any) {
            continue;
        }
        printf("%-9s", points[p].name);
        for (int k = 0; k < 6; k++) {
            printf("  %5d of %6d", bad[k], cnt[k]);
        }
        printf("\n");
    }

    /* lone readers: sectors, failures and the solver's MMSE by reader */
    printf("\nOne clean reader, by reader: sectors, not locked or slipped, mean MMSE of the solver\n");
    for (int kind = 1; kind < KINDS; kind++) {
        int cnt[READERS_MAX] = {0, 0, 0}, bad[READERS_MAX] = {0, 0, 0};
        double mm[READERS_MAX] = {0.0, 0.0, 0.0};
        for (int k = 0; k < njobs; k++) {
            const job_t *j = &shared->job[k];
            if (j->kind != kind) {
                continue;
            }
            for (int s = 0; s < j->sectors; s++) {
                const sector_res_t *r = &shared->res[j->first + s];
                int q = r->lone == 4 ? 2 : r->lone == 2 ? 1 : 0;
                if (!r->done || points[j->point].stress) {
                    continue;
                }
                cnt[q]++;
                bad[q] += r->slipped || !r->locked;
                mm[q] += r->mmse_db;
            }
        }
        printf("%-48s", kind_name[kind]);
        for (int q = 0; q < kind_readers(kind); q++) {
            printf("  reader %d: %5d %4d %6.1f dB", q, cnt[q], bad[q], cnt[q] ? mm[q] / cnt[q] : 0.0);
        }
        printf("\n");
    }
    printf("\n%d sectors in %.0f s of wall time with %d processes\n", total,
           (double)(w1.tv_sec - w0.tv_sec) + 1e-9 * (w1.tv_nsec - w0.tv_nsec), workers);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
