/* ============================================================================
 * urn_lock.c
 * Lock margin of acquisition on the reference model
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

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
#define SECTORS_RUN    25
#define JOBS_MAX       8192
#define TA_AMP         28.0
#define TA_TAU         2.0
#define TA_BIT         10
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
    {0.55, +0.01, 0, "55% + 1%"},
    {0.78, +0.01, 0, "78% + 1%"},
};

#define POINTS ((int)(sizeof(points) / sizeof(points[0])))

/* ============================================================================
 * Jobs and sector results
 * ============================================================================
 */

typedef struct {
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
    urn_run_job_t run;
    int    point;
    int    kind;
    double s_sum[S_BINS];  /* detector output per lane by timing error */
    int    s_cnt[S_BINS];
} job_t;

static urn_run_pool_t pool;
static int s_curve_mode;
static double forced_error;   /* loaded period error forced on every load, 0 for none */
static double forced_lever;   /* samples of phase error per unit of the forced error */

/* one zone of a job */
typedef struct {
    job_t        *job;
    sector_res_t *res;
    double        ratio;
    int           lone;
    int           reader_en;   /* zone READER_EN when nonzero */
    double        mmse;
    double        taps[5];
    int           centre;
    double       *z_sum;       /* detector output at the product stage, by cycle */
    int          *z_lanes;
    int           z_cap;
} zone_t;

/* ============================================================================
 * Detector output by beat, for the S-curve
 * ============================================================================
 */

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

/* Forced load, the sign alternating by sector. The phase moves by the error
 * times the lever, as an estimate extrapolated with that period would. */
static void force_load(zone_t *z, urn_run_t *rn)
{
    urn_model_t *m = rn->model;
    if (!m->s.align.acq_load || rn->nstart == 0) {
        return;
    }
    urn_run_start_t *st = &rn->start[rn->nstart - 1];
    double f = rn->nstart % 2 ? forced_error : -forced_error;
    double baud = 1.0 / z->ratio;
    m->s.align.acq_period = (uint32_t)llround(baud * (1.0 + f) * 4194304.0);
    m->s.align.acq_phase += llround(f * forced_lever * 4194304.0);
    st->acq_period = m->s.align.acq_period;
    st->acq_phase = m->s.align.acq_phase;
}

static void record_detector(zone_t *z, urn_run_t *rn)
{
    int64_t b = urn_gen_beat(rn->gen);
    while (b >= z->z_cap) {
        z->z_cap = z->z_cap ? 2 * z->z_cap : 65536;
        z->z_sum = realloc(z->z_sum, sizeof(double) * (size_t)z->z_cap);
        z->z_lanes = realloc(z->z_lanes, sizeof(int) * (size_t)z->z_cap);
    }
    detector_output(rn->model, &z->z_sum[b], &z->z_lanes[b]);
}

static void each_cycle(void *ctx, urn_run_t *rn, int traffic)
{
    zone_t *z = (zone_t *)ctx;
    if (forced_error != 0.0) {
        force_load(z, rn);
    }
    if (traffic && s_curve_mode) {
        record_detector(z, rn);
    }
}

/* Detector output per lane of every loaded beat against the timing error of
 * its first instant, taken against the bit instants of the medium */
static void s_curve_sector(zone_t *z, urn_run_t *rn, int s)
{
    static double pos[65536];
    static int beat_of[65536];
    const urn_run_start_t *st = &rn->start[s];
    job_t *j = z->job;
    double baud = 1.0 / z->ratio;
    double t0 = urn_gen_instant(rn->gen, 0);
    int fall = urn_gen_sector_beat(rn->gen, rn->gs[s], URN_GEN_SEC_FALL);
    int n = urn_run_instants(rn, st->sos_beat, fall, pos, beat_of, 65536);
    for (int k = 0; st->loaded && k < n; k++) {
        int b = beat_of[k];
        int c = b + PRODUCT_LAG;
        if (b < st->sos_beat + st->last + 24 || (k > 0 && beat_of[k - 1] == b) || c >= z->z_cap ||
            z->z_lanes[c] == 0) {
            continue;
        }
        double x = (pos[k] - t0) / baud;
        x -= floor(x + 0.5);
        int bin = (int)((x + 0.5) * S_BINS);
        bin = bin < 0 ? 0 : bin >= S_BINS ? S_BINS - 1 : bin;
        j->s_sum[bin] += z->z_sum[c] / z->z_lanes[c];
        j->s_cnt[bin]++;
    }
}

/* ============================================================================
 * Checks of one sector against the written bits
 * ============================================================================
 */

static void score_sector(const zone_t *z, urn_run_t *rn, int s, sector_res_t *res)
{
    static double pos[65536];
    static int beat_of[65536];
    const urn_run_sec_t *sc = &rn->sec[s];
    const urn_run_start_t *st = &rn->start[s];
    void *g = rn->gen;
    double baud = 1.0 / z->ratio;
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

    int fall = urn_gen_sector_beat(g, rn->gs[s], URN_GEN_SEC_FALL);
    int n = urn_run_instants(rn, st->sos_beat, fall, pos, beat_of, 65536);
    int d0 = sc->data_first;
    int end = sc->samples - 1;
    if (end >= n || end - SETTLED_BITS < d0) {
        res->slipped = 1;
        res->e_apply = res->e_first = res->e_max = NAN;
        return;
    }

    /* lock point from the settled data instants, then the no-loss count */
    double theta = urn_run_lock_point(rn, pos, end - SETTLED_BITS + 1, end + 1);
    if (!urn_run_no_loss(rn, s, pos, n, theta, z->centre)) {
        res->slipped = 1;
    }
    if (res->locked && !urn_run_bits_ok(rn, s, z->taps)) {
        res->slipped = 1;
    }

    /* apply beat: the first beat whose NCO phase is the loaded one */
    int apply = urn_run_apply_beat(rn, st);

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
 * One job: a zone of random delays and its sectors
 * ============================================================================
 */

static void enable_lone(void *ctx, int zone)
{
    const zone_t *z = (const zone_t *)ctx;
    if (z->reader_en) {
        urn_prog_zone_field(zone, URN_PROG_ZF_READER_EN, 0, z->reader_en);
    }
}

/* timing loop slowed for the S-curve */
static void slow_loop(void *ctx, int zone)
{
    (void)ctx;
    urn_prog_zone_field(zone, URN_PROG_ZF_TIMING_KP, 0, S_SHIFT);
    urn_prog_zone_field(zone, URN_PROG_ZF_TIMING_KI, 0, S_SHIFT);
}

static void measure(void *ctx, urn_run_t *rn, int s)
{
    zone_t *z = (zone_t *)ctx;
    sector_res_t *res = &z->res[s];
    memset(res, 0, sizeof(*res));
    res->seed = (uint16_t)z->job->run.seed;
    res->lone = (uint8_t)(z->lone < 0 ? 0 : 1 << z->lone);
    res->mmse_db = 10.0 * log10(z->mmse);
    if (s_curve_mode && s < rn->nstart) {
        s_curve_sector(z, rn, s);
        res->locked = 1;
    } else if (s < rn->nsec && s < rn->nstart) {
        score_sector(z, rn, s, res);
    } else {
        res->e_apply = res->e_first = res->e_max = NAN;
    }
}

static void run_job(void *ctx, void *job, void *result)
{
    job_t *j = (job_t *)job;
    const point_t *pt = &points[j->point];
    int readers = kind_readers(j->kind);
    int seed = j->run.seed;
    int masked = j->kind == KIND_MASK3 || j->kind == KIND_MASK2;
    double delay[READERS_MAX];
    urn_run_channel_t ch;
    urn_run_t rn;
    zone_t z;
    (void)ctx;

    memset(&z, 0, sizeof(z));
    z.job = j;
    z.res = (sector_res_t *)result;
    z.ratio = pt->nominal * (1.0 + pt->offset);
    z.lone = j->kind == KIND_CLEAN ? -1 : seed % readers;
    z.reader_en = masked ? 1 << z.lone : 0;
    urn_run_delays(seed, readers, DELAY_MAX, delay);
    urn_run_channel(&ch, z.ratio, delay);
    void *g = urn_run_gen(readers, seed, &ch);

    /* The gain target comes from every reader live. A masked reader then
     * carries noise alone, so that the presets suit the lone reader, and the
     * mean level of the noise does not pull the target down. */
    z.mmse = urn_gen_solve(g, 16, 3, 6000);
    double mean_abs = urn_gen_solve_mean_abs(g);
    if (masked) {
        for (int k = 0; k < readers; k++) {
            if (k != z.lone) {
                urn_gen_set_reader(g, k, delay[k], 0.0, 0.0, 0.0, 0.0);
            }
        }
        z.mmse = urn_gen_solve(g, 16, 3, 6000);
    }
    for (int k = 0; k < 5; k++) {
        z.taps[k] = urn_gen_solve_target(g, k);
    }
    z.centre = urn_gen_solve_centre(g);

    urn_run_init(&rn, readers, g, &z);
    rn.record = URN_RUN_REC_STREAM | URN_RUN_REC_LOOPS;
    rn.on_cycle = s_curve_mode || forced_error != 0.0 ? each_cycle : NULL;
    urn_run_zone_t zp = {
        .preamble_len = PREAMBLE_BITS, .sync_tol = SYNC_TOL, .sync_window = SYNC_WINDOW,
        .data_len = DATA_BITS, .ratio = pt->nominal, .solved = 1, .mean_abs = mean_abs,
        .freeze = s_curve_mode ? S_FREEZE : 0, .fields = enable_lone,
        .rewrite = s_curve_mode ? slow_loop : NULL
    };
    memcpy(zp.delay, delay, sizeof(zp.delay));
    int in_ta = j->kind == KIND_TA3 || j->kind == KIND_TA2;
    urn_run_plan_t plan = {
        .sectors = j->run.sectors, .lead_bits = LEAD_BITS, .preamble_len = PREAMBLE_BITS,
        .data_len = DATA_BITS, .gap_beats = GAP_BEATS,
        .ta_mask = in_ta ? ((1 << readers) - 1) & ~(1 << z.lone) : 0, .ta_bit = TA_BIT,
        .ta_amp = TA_AMP, .ta_tau = TA_TAU, .tail_beats = 400, .drain = 4000, .measure = measure
    };
    urn_run_go(&rn, &zp, &plan);

    urn_run_free(&rn);
    free(z.z_sum);
    free(z.z_lanes);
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
            const job_t *j = urn_run_job(&pool, k);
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
    int sectors = 10000, lone_sectors = 1000, base_seed = 1, verbose = 0, only = 0;
    pool.workers = 2;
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
        else if (!strcmp(key, "jobs")) pool.workers = (int)v;
        else if (!strcmp(key, "seed")) base_seed = (int)v;
        else if (!strcmp(key, "points")) point_mask = (unsigned)v;
        else if (!strcmp(key, "verbose")) verbose = (int)v;
        else if (!strcmp(key, "only")) only = (int)v;
        else if (!strcmp(key, "kinds")) kind_mask = (unsigned)v;
        else if (!strcmp(key, "scurve")) s_curve_mode = (int)v;
        else if (!strcmp(key, "force")) forced_error = v / 100.0;
        else if (!strcmp(key, "lever")) forced_lever = v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }

    /* job list: runs of SECTORS_RUN sectors, TA runs shorter because the
     * generator holds eight asperities */
    static job_t jobs[JOBS_MAX];
    pool.job = jobs;
    pool.max_jobs = JOBS_MAX;
    pool.job_size = sizeof(job_t);
    pool.result_size = sizeof(sector_res_t);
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
            int per_run = kind == KIND_TA3 || kind == KIND_TA2 ? URN_GEN_MAX_TA / (readers - 1)
                                                                : SECTORS_RUN;
            for (int k = urn_run_split(&pool, want, per_run, seed, only); k < pool.jobs; k++) {
                jobs[k].point = p;
                jobs[k].kind = kind;
            }
        }
    }
    if (urn_run_fan_out(&pool, run_job, NULL)) {
        return 2;
    }
    int njobs = pool.jobs;

    /* figures by rate point and kind, by period error and by lone reader */
    static stats_t st[POINTS][KINDS];
    static int bin_cnt[POINTS][6], bin_bad[POINTS][6], lone_cnt[KINDS][3], lone_bad[KINDS][3];
    static double lone_mm[KINDS][3];
    int missing = 0;
    for (int k = 0; k < njobs; k++) {
        const job_t *j = urn_run_job(&pool, k);
        st[j->point][j->kind].seconds += j->run.seconds;
        if (!j->run.done) {
            missing += j->run.sectors;
            continue;
        }
        for (int s = 0; s < j->run.sectors; s++) {
            const sector_res_t *r = urn_run_result(&pool, j->run.first + s);
            int fail = r->slipped || !r->locked;
            add_sector(&st[j->point][j->kind], r);
            if (r->loaded) {
                int bin = (int)(fabs(100.0 * r->period_err) / 0.05);
                bin = bin > 5 ? 5 : bin;
                bin_cnt[j->point][bin]++;
                bin_bad[j->point][bin] += fail;
            }
            if (j->kind != KIND_CLEAN && !points[j->point].stress) {
                int q = r->lone == 4 ? 2 : r->lone == 2 ? 1 : 0;
                lone_cnt[j->kind][q]++;
                lone_bad[j->kind][q] += fail;
                lone_mm[j->kind][q] += r->mmse_db;
            }
            if (verbose || r->slipped || !r->locked) {
                printf("  %-9s %s, seed %d sector %d: sync %s, load %d, period error %+.3f%%, "
                       "phase %+.3f bit at the apply beat, %+.3f at the first correction, "
                       "%.3f largest%s%s\n",
                       points[j->point].name, kind_name[j->kind], j->run.seed, s,
                       r->locked ? "and close" : "missing", r->loaded, 100.0 * r->period_err,
                       r->e_apply, r->e_first, r->e_max, r->slipped ? ", slipped" : "",
                       r->lone ? (r->lone == 1 ? ", reader 0" : r->lone == 2 ? ", reader 1" : ", reader 2") : "");
            }
        }
    }

    int failures = missing + pool.failed;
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
        int any = 0;
        for (int k = 0; k < 6; k++) {
            any |= bin_cnt[p][k] != 0;
        }
        if (!any) {
            continue;
        }
        printf("%-9s", points[p].name);
        for (int k = 0; k < 6; k++) {
            printf("  %5d of %6d", bin_bad[p][k], bin_cnt[p][k]);
        }
        printf("\n");
    }

    /* lone readers: sectors, failures and the solver's MMSE by reader */
    printf("\nOne clean reader, by reader: sectors, not locked or slipped, mean MMSE of the solver\n");
    for (int kind = 1; kind < KINDS; kind++) {
        const int *cnt = lone_cnt[kind];
        printf("%-48s", kind_name[kind]);
        for (int q = 0; q < kind_readers(kind); q++) {
            printf("  reader %d: %5d %4d %6.1f dB", q, cnt[q], lone_bad[kind][q],
                   cnt[q] ? lone_mm[kind][q] / cnt[q] : 0.0);
        }
        printf("\n");
    }
    printf("\n%d sectors in %.0f s of wall time with %d processes\n", pool.sectors, pool.wall,
           pool.workers);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
