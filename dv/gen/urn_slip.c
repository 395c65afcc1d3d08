/* ============================================================================
 * urn_slip.c
 * Slipped sectors against the slip event on the model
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
#define PREAMBLE_BITS  160
#define LEAD_BITS      16
#define SYNC_WINDOW    64
#define GAP_BEATS      40
#define TRANSIENT_BITS 512
#define SETTLED_BITS   1024
#define JOBS_MAX       8192
#define SAMPLES_MAX    24576
#define BLOCK          1024

typedef struct {
    double nominal;
    double offset;
    int    random_delays;  /* up to 48 samples by seed, else the fixed delays */
    double sigma;          /* noise before the filter, LSB RMS */
    double force;          /* loaded period error forced on every load, 0 for none */
    double lever;          /* samples of phase error per unit of the forced error */
    int    data_bits;
    int    zone_sectors;
    const char *name;
} point_t;

static const point_t points[] = {
    {0.40, 0.00, 0, 1.2, 0.0, 0.0, 8192, 8, "40%, -16 dB"},
    {0.40, 0.00, 0, 0.8, 0.0, 0.0, 8192, 8, "40%"},
    {0.70, 0.00, 0, 0.8, 0.0, 0.0, 8192, 8, "70%"},
    {0.97, 0.01, 0, 0.8, 0.0, 0.0, 8192, 8, "97% + 1%"},
    {0.40, -0.01, 1, 0.8, 0.0, 0.0, 8192, 8, "40% - 1%, lock"},
    {0.70, 0.00, 1, 0.8, 0.0, 0.0, 8192, 8, "70%, lock"},
    {0.96, 0.00, 1, 0.8, 0.0, 0.0, 8192, 8, "96%, lock"},
    {0.97, 0.01, 1, 0.8, 0.0, 0.0, 8192, 8, "97% + 1%, lock"},
    {0.40, 0.00, 0, 1.2, 0.0070, 78.0, 8192, 8, "40%, 0.70% off"},
    {0.70, 0.00, 0, 0.8, 0.0045, 65.0, 8192, 8, "70%, 0.45% off"},
    {0.97, 0.01, 0, 0.8, 0.0030, 57.0, 8192, 8, "97% + 1%, 0.30% off"},
    {0.40, 0.00, 0, 1.2, 0.0050, 78.0, 8192, 8, "40%, 0.50% off"},
    {0.70, 0.00, 0, 0.8, 0.0035, 65.0, 8192, 8, "70%, 0.35% off"},
    {0.97, 0.01, 0, 0.8, 0.0024, 57.0, 8192, 8, "97% + 1%, 0.24% off"},
};

#define POINTS ((int)(sizeof(points) / sizeof(points[0])))

static const double fixed_delay[READERS_MAX] = {0.0, 6.3, 12.7};

/* ============================================================================
 * Jobs and sector results
 * ============================================================================
 */

typedef struct {
    uint8_t loaded;
    uint8_t locked;
    uint8_t slipped;
    uint8_t event;        /* SLIP raised in the sector */
    int     slips;        /* whole-bit steps of the instants against the bits */
    double  period_err;
    double  e_max;
    double  mse_db;       /* whole sector, against the main tap squared */
    double  pair_db;      /* largest lower error of two blocks in a row after block 0 */
} sector_res_t;

typedef struct {
    urn_run_job_t run;
    int point;
    int readers;
} job_t;

static urn_run_pool_t pool;
static double step_samples;   /* delay step of every reader in the third sector of a zone */
static int step_bit = 64;     /* preamble bit of the step */
static int zone_override;     /* sectors per zone when nonzero */
static int sync_tol = 2;

typedef struct {
    job_t        *job;
    const point_t *point;
    sector_res_t *res;
    double        ratio;
    double        taps[5];
    int           centre;
    int           sector;            /* sos seen on the error beat */
    int16_t      *err;               /* counted errors by sector */
    int          *count;
    uint8_t       raised[URN_GEN_MAX_SECTORS];  /* SLIP by the slip check's sector count */
} zone_t;

static void take_error_beat(zone_t *z, urn_run_t *rn)
{
    urn_model_t *m = rn->model;
    const urn_err_beat_t *eb = &m->p.adapt.err_q;
    int n = eb->ctl.n > LANES ? LANES : eb->ctl.n;
    if (eb->ctl.mark.sos) {
        z->sector++;
    }
    if (!eb->ctl.mark.in_sector || z->sector < 1 || z->sector > z->job->run.sectors) {
        return;
    }
    int s = z->sector - 1;
    for (int k = 0; k < n; k++) {
        if (eb->erase[k] || z->count[s] >= SAMPLES_MAX) {
            continue;
        }
        z->err[(size_t)s * SAMPLES_MAX + z->count[s]++] = eb->err[k];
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
    double f = rn->nstart % 2 ? z->point->force : -z->point->force;
    double baud = 1.0 / z->ratio;
    m->s.align.acq_period = (uint32_t)llround(baud * (1.0 + f) * 4194304.0);
    m->s.align.acq_phase += llround(f * z->point->lever * 4194304.0);
    st->acq_period = m->s.align.acq_period;
    st->acq_phase = m->s.align.acq_phase;
}

static void each_cycle(void *ctx, urn_run_t *rn, int traffic)
{
    zone_t *z = (zone_t *)ctx;
    (void)traffic;
    if (z->point->force != 0.0) {
        force_load(z, rn);
    }
    take_error_beat(z, rn);
    int64_t slip = urn_model_probe(rn->model, URN_PROBE_SLIP);
    int sector = (int)(slip >> 1) - 1;
    if ((slip & 1) && sector >= 0 && sector < z->job->run.sectors) {
        z->raised[sector] = 1;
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

    res->loaded = (uint8_t)st->loaded;
    res->period_err = ((double)st->acq_period / 4194304.0 - baud) / baud;
    res->locked = sc->sync_found && sc->closed && !sc->erasure && sc->data_samples == z->point->data_bits;
    res->slipped = 0;
    if (!sc->sync_found) {
        res->e_max = NAN;
        return;
    }

    int fall = urn_gen_sector_beat(g, rn->gs[s], URN_GEN_SEC_FALL);
    int n = urn_run_instants(rn, st->sos_beat, fall, pos, beat_of, 65536);
    int d0 = sc->data_first;
    int end = sc->samples - 1;
    if (end >= n || end - SETTLED_BITS < d0) {
        res->slipped = 1;
        res->e_max = NAN;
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
    int i_apply = -1;
    for (int k = 0; k < n && i_apply < 0; k++) {
        if (beat_of[k] >= apply) {
            i_apply = k;
        }
    }
    double m_apply = i_apply < 0 ? 0.0 : floor((pos[i_apply] - t0) / baud - theta + 0.5);
    res->e_max = 0.0;
    for (int k = i_apply; k >= 0 && k < n && k < i_apply + TRANSIENT_BITS; k++) {
        double e = (pos[k] - t0) / baud - theta - (m_apply + (k - i_apply));
        if (fabs(e) > res->e_max) {
            res->e_max = fabs(e);
        }
    }
    if (i_apply < 0 || !st->loaded) {
        res->e_max = NAN;
        res->slipped = 1;
        return;
    }
    if (res->e_max >= 0.5) {
        res->slipped = 1;
    }

    /* Slips from the apply beat to the last sample: the error of each
     * instant steps a level by a whole bit when it leaves the current level
     * by 0.75 bit, so that noise about half a bit counts once. */
    double level = 0.0;
    for (int k = i_apply; k <= end && k < n; k++) {
        double e = (pos[k] - t0) / baud - theta - (m_apply + (k - i_apply));
        while (e - level > 0.75) {
            level += 1.0;
            res->slips++;
        }
        while (level - e > 0.75) {
            level -= 1.0;
            res->slips++;
        }
    }
    if (res->slips) {
        res->slipped = 1;
    }
}

/* Error of the sector and the figure that the slip check compares: the
 * lower mean squared error of two blocks in a row, block 0 left out, at its
 * largest over the sector, both against the main tap squared */
static void block_figures(const zone_t *z, int s, double main_tap, sector_res_t *res)
{
    const int16_t *e = &z->err[(size_t)s * SAMPLES_MAX];
    int n = z->count[s];
    double all = 0.0, prev = -1.0, best = -1.0;
    double scale = main_tap * main_tap;
    for (int i = 0; i < n; i++) {
        all += (double)e[i] * e[i];
    }
    for (int from = BLOCK; from + BLOCK <= n; from += BLOCK) {
        double sq = 0.0;
        for (int i = from; i < from + BLOCK; i++) {
            sq += (double)e[i] * e[i];
        }
        sq /= BLOCK;
        if (prev >= 0.0) {
            best = fmax(best, fmin(prev, sq));
        }
        prev = sq;
    }
    res->mse_db = n ? 10.0 * log10(all / n / scale) : NAN;
    res->pair_db = best >= 0.0 ? 10.0 * log10(best / scale) : NAN;
}

static void measure(void *ctx, urn_run_t *rn, int s)
{
    zone_t *z = (zone_t *)ctx;
    sector_res_t *res = &z->res[s];
    memset(res, 0, sizeof(*res));
    if (s < rn->nsec && s < rn->nstart) {
        score_sector(z, rn, s, res);
    } else {
        res->e_max = NAN;
    }
    res->event = z->raised[s];
    block_figures(z, s, (double)urn_model_probe(rn->model, URN_PROBE_TARGET), res);
}

/* Sectors gap_beats apart, the third of the zone with a delay step of every
 * reader inside its preamble */
static int add_sector(void *ctx, urn_run_t *rn, int i, int count)
{
    zone_t *z = (zone_t *)ctx;
    void *g = rn->gen;
    (void)count;
    if (i > 0) {
        int fall = urn_gen_sector_beat(g, rn->gs[i - 1], URN_GEN_SEC_FALL);
        int64_t end_bit = urn_gen_sector_bit(g, rn->gs[i - 1], URN_GEN_SEC_END);
        int64_t want = (int64_t)ceil((8.0 * (fall + GAP_BEATS) - urn_gen_instant(g, 0)) * z->ratio);
        int gap = (int)(want - end_bit) - LEAD_BITS;
        urn_gen_add_gap(g, gap > 0 ? gap : 0);
    }
    int sector = urn_gen_add_sector(g, LEAD_BITS, PREAMBLE_BITS, URN_RUN_SYNC_PATTERN,
                                    URN_RUN_SYNC_LEN, z->point->data_bits);
    if (i == 2 && step_samples != 0.0) {
        int64_t k = urn_gen_sector_bit(g, sector, URN_GEN_SEC_PREAMBLE) + step_bit;
        int beat = (int)floor(urn_gen_instant(g, k) / 8.0);
        for (int r = 0; r < rn->readers; r++) {
            urn_gen_set_delay_step(g, r, beat, step_samples);
        }
    }
    return sector;
}

/* ============================================================================
 * One job: a zone of sectors
 * ============================================================================
 */

static void run_job(void *ctx, void *job, void *result)
{
    job_t *j = (job_t *)job;
    const point_t *pt = &points[j->point];
    int seed = j->run.seed;
    double delay[READERS_MAX];
    urn_run_channel_t ch;
    urn_run_t rn;
    zone_t z;
    (void)ctx;

    memset(&z, 0, sizeof(z));
    z.job = j;
    z.point = pt;
    z.res = (sector_res_t *)result;
    z.ratio = pt->nominal * (1.0 + pt->offset);
    if (pt->random_delays) {
        urn_run_delays(seed, j->readers, 48.0, delay);
    } else {
        memcpy(delay, fixed_delay, sizeof(delay));
    }
    urn_run_channel(&ch, z.ratio, delay);
    ch.sigma = pt->sigma;
    void *g = urn_run_gen(j->readers, seed, &ch);
    urn_gen_solve(g, 16, 3, 6000);
    double mean_abs = urn_gen_solve_mean_abs(g);
    for (int k = 0; k < 5; k++) {
        z.taps[k] = urn_gen_solve_target(g, k);
    }
    z.centre = urn_gen_solve_centre(g);
    z.err = malloc(sizeof(int16_t) * SAMPLES_MAX * (size_t)j->run.sectors);
    z.count = calloc((size_t)j->run.sectors + 1, sizeof(int));

    urn_run_init(&rn, j->readers, g, &z);
    rn.record = URN_RUN_REC_STREAM | URN_RUN_REC_LOOPS;
    rn.on_cycle = each_cycle;
    urn_run_zone_t zp = {
        .preamble_len = PREAMBLE_BITS, .sync_tol = sync_tol, .sync_window = SYNC_WINDOW,
        .data_len = pt->data_bits, .ratio = pt->nominal, .solved = 1, .mean_abs = mean_abs,
        .clear_sticky = 1
    };
    memcpy(zp.delay, delay, sizeof(zp.delay));
    urn_run_plan_t plan = {
        .sectors = j->run.sectors, .lead_bits = LEAD_BITS, .preamble_len = PREAMBLE_BITS,
        .data_len = pt->data_bits, .gap_beats = GAP_BEATS, .tail_beats = 400, .drain = 4000,
        .add_sector = add_sector, .measure = measure
    };
    urn_run_go(&rn, &zp, &plan);

    urn_run_free(&rn);
    free(z.err);
    free(z.count);
}

/* ============================================================================
 * Table
 * ============================================================================
 */

int main(int argc, char **argv)
{
    int sectors = 600, base_seed = 1, dump = 0, only = 0, readers = 3;
    unsigned point_mask = (1u << POINTS) - 1;
    pool.workers = 2;
    /* step, step_bit, zone and tol search the case of the slipflag test: a
     * delay step of every reader in the third sector of each zone */
    for (int i = 1; i < argc; i++) {
        char key[32];
        double v;
        if (sscanf(argv[i], "%31[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "sectors")) sectors = (int)v;
        else if (!strcmp(key, "jobs")) pool.workers = (int)v;
        else if (!strcmp(key, "seed")) base_seed = (int)v;
        else if (!strcmp(key, "points")) point_mask = (unsigned)v;
        else if (!strcmp(key, "readers")) readers = (int)v;
        else if (!strcmp(key, "dump")) dump = (int)v;
        else if (!strcmp(key, "only")) only = (int)v;
        else if (!strcmp(key, "step")) step_samples = v;
        else if (!strcmp(key, "step_bit")) step_bit = (int)v;
        else if (!strcmp(key, "zone")) zone_override = (int)v;
        else if (!strcmp(key, "tol")) sync_tol = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (readers < 2 || readers > READERS_MAX) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }

    static job_t jobs[JOBS_MAX];
    pool.job = jobs;
    pool.max_jobs = JOBS_MAX;
    pool.job_size = sizeof(job_t);
    pool.result_size = sizeof(sector_res_t);
    for (int p = 0; p < POINTS; p++) {
        if (!((point_mask >> p) & 1)) {
            continue;
        }
        int seed = base_seed * 100000 + p * 10000 + readers * 1000;
        for (int k = urn_run_split(&pool, sectors, zone_override ? zone_override : points[p].zone_sectors, seed, only); k < pool.jobs; k++) {
            jobs[k].point = p;
            jobs[k].readers = readers;
        }
    }
    if (urn_run_fan_out(&pool, run_job, NULL)) {
        return 2;
    }

    /* by point: locked sectors and their events, slipped sectors with sync
     * and without, and their events */
    int run[POINTS] = {0}, locked[POINTS] = {0}, false_ev[POINTS] = {0};
    int slipped[POINTS] = {0}, caught[POINTS] = {0}, lost[POINTS] = {0}, lost_ev[POINTS] = {0};
    int few[POINTS][2] = {{0}}, few_ev[POINTS][2] = {{0}};
    double lock_top[POINTS], slip_low[POINTS];
    int missing = 0;
    for (int p = 0; p < POINTS; p++) {
        lock_top[p] = -INFINITY;
        slip_low[p] = INFINITY;
    }
    for (int k = 0; k < pool.jobs; k++) {
        const job_t *j = urn_run_job(&pool, k);
        if (!j->run.done) {
            missing += j->run.sectors;
            continue;
        }
        for (int s = 0; s < j->run.sectors; s++) {
            const sector_res_t *r = urn_run_result(&pool, j->run.first + s);
            int p = j->point;
            int good = r->locked && !r->slipped;
            run[p]++;
            if (good) {
                locked[p]++;
                false_ev[p] += r->event;
                if (!isnan(r->pair_db)) {
                    lock_top[p] = fmax(lock_top[p], r->pair_db);
                }
            } else if (r->locked) {
                slipped[p]++;
                caught[p] += r->event;
                if (r->slips == 1 || r->slips == 2) {
                    few[p][r->slips - 1]++;
                    few_ev[p][r->slips - 1] += r->event;
                }
                if (!isnan(r->pair_db)) {
                    slip_low[p] = fmin(slip_low[p], r->pair_db);
                }
            } else {
                lost[p]++;
                lost_ev[p] += r->event;
            }
            if (dump || !good || r->event) {
                printf("  %-20s seed %6d sector %2d: %s%s, load %d, period error %+.3f%%, "
                       "largest %.3f bit, %d slips, error %+.1f dB, pair %+.1f dB, SLIP %d\n",
                       points[p].name, j->run.seed, s, r->locked ? "sync and close" : "no sync",
                       r->slipped ? ", slipped" : "", r->loaded, 100.0 * r->period_err,
                       r->e_max, r->slips, r->mse_db, r->pair_db, r->event);
            }
        }
    }

    printf("\nSLIP on the model, urn_tdmr%d. Pair: the lower error of two blocks in a row after\n"
           "block 0 at its largest, against M2 in dB (limit -9.0), the largest of the locked\n"
           "sectors and the smallest of the slipped ones\n", readers);
    printf("%-20s %7s %7s %7s %7s %7s %7s %7s %9s %9s %7s %7s\n", "Point", "Sectors", "Locked",
           "SLIP", "Slipped", "SLIP", "No sync", "SLIP", "Pair lock", "Pair slip", "1 slip",
           "2 slips");
    int failures = missing + pool.failed;
    for (int p = 0; p < POINTS; p++) {
        if (!run[p]) {
            continue;
        }
        int bad = false_ev[p] != 0 || caught[p] != slipped[p];
        printf("%-20s %7d %7d %7d %7d %7d %7d %7d %9.1f %9.1f %3d/%-3d %3d/%-3d%s\n",
               points[p].name, run[p], locked[p], false_ev[p], slipped[p], caught[p], lost[p],
               lost_ev[p], lock_top[p], slip_low[p], few_ev[p][0], few[p][0], few_ev[p][1],
               few[p][1], bad ? "  FAIL" : "");
        failures += bad;
    }
    printf("\n%d sectors in %.0f s of wall time with %d processes\n", pool.sectors, pool.wall,
           pool.workers);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
