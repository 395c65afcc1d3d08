/* ============================================================================
 * urn_sir.c
 * Acquisition against interference on the reference model
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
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
#define SECTORS_RUN    25
#define TA_AMP         28.0
#define TA_TAU         2.0
#define TA_BIT         10
#define HELD_BIT       (1u << 15)
#define JOBS_MAX       16384

enum { CASE_SIR0, CASE_SIR5, CASE_SIDE, CASE_CLEAN, CASE_LONE, CASES };

static const char *const case_name[CASES] = {
    "reader 1 at 0 dB",
    "reader 1 at 5 dB",
    "adjacent-track preamble on the last reader",
    "every reader clean",
    "reader 0 alone, the others in TA to the mark"
};

typedef struct {
    double nominal;
    double offset;
    const char *name;
} rate_t;

static const rate_t rates[] = {
    {0.40, 0.00, "40%"},
    {0.70, 0.00, "70%"},
    {0.97, +0.01, "97% + 1%"},
};

#define RATES ((int)(sizeof(rates) / sizeof(rates[0])))
#define RATE_TOP (RATES - 1)

/* ============================================================================
 * Jobs and sector results
 * ============================================================================
 */

typedef struct {
    uint8_t synced;
    uint8_t complete;    /* clean close and the exact data count */
    uint8_t slipped;
    uint8_t held;        /* PERIOD_HELD set by the sector */
    uint8_t anchor;
} sector_res_t;

typedef struct {
    urn_run_job_t run;
    int rate;
    int kase;
} job_t;

static urn_run_pool_t pool;
static int readers_run = 3;
static double side_weight = 0.5;

/* one zone of a job */
typedef struct {
    sector_res_t *res;
    double        taps[5];
    int           centre;
} zone_t;

/* ============================================================================
 * One job: a zone of random delays and its sectors
 * ============================================================================
 */

/* the no-loss count of the top-level tests and the written-bit blocks */
static int slipped(const zone_t *z, urn_run_t *rn, int s)
{
    static double pos[65536];
    const urn_run_sec_t *sc = &rn->sec[s];
    int fall = urn_gen_sector_beat(rn->gen, rn->gs[s], URN_GEN_SEC_FALL);
    int n = urn_run_instants(rn, rn->start[s].sos_beat, fall, pos, NULL, 65536);
    int d0 = sc->data_first;
    if (sc->samples > n || d0 >= sc->samples) {
        return 1;
    }
    double theta = urn_run_lock_point(rn, pos, d0, sc->samples);
    if (!urn_run_no_loss(rn, s, pos, n, theta, z->centre)) {
        return 1;
    }
    return !urn_run_bits_ok(rn, s, z->taps);
}

/* PERIOD_HELD of the sector just closed, then cleared for the next */
static void sector_done(void *ctx, urn_run_t *rn, int sector, int gen_sector, int batch_last)
{
    zone_t *z = (zone_t *)ctx;
    sector_res_t *res = &z->res[sector];
    (void)gen_sector;
    (void)batch_last;
    res->held = (urn_model_probe(rn->model, URN_PROBE_STATUS) & HELD_BIT) != 0;
    res->anchor = (uint8_t)((urn_model_probe(rn->model, URN_PROBE_ANCHOR) >> 2) & 3);
    if (res->held) {
        urn_prog_raw(URN_PROG_WRITE, urn_prog_addr_name("STICKY", 0), (int)HELD_BIT, 0xf, 0);
        urn_run_flush(rn, 1);
    }
}

static void measure(void *ctx, urn_run_t *rn, int s)
{
    zone_t *z = (zone_t *)ctx;
    sector_res_t *res = &z->res[s];
    if (s < rn->nsec && s < rn->nstart) {
        const urn_run_sec_t *sc = &rn->sec[s];
        res->synced = (uint8_t)sc->sync_found;
        res->complete = sc->sync_found && sc->closed && !sc->erasure &&
                        sc->data_samples == DATA_BITS;
        res->slipped = sc->sync_found && slipped(z, rn, s);
    }
}

static void run_job(void *ctx, void *job, void *result)
{
    const job_t *j = (const job_t *)job;
    const rate_t *rt = &rates[j->rate];
    int readers = readers_run;
    double delay[READERS_MAX];
    urn_run_channel_t ch;
    urn_run_t rn;
    zone_t z;
    (void)ctx;

    memset(&z, 0, sizeof(z));
    z.res = (sector_res_t *)result;
    urn_run_delays(j->run.seed, readers, DELAY_MAX, delay);
    urn_run_channel(&ch, rt->nominal * (1.0 + rt->offset), delay);
    void *g = urn_run_gen(readers, j->run.seed, &ch);
    if (j->kase == CASE_SIR0 || j->kase == CASE_SIR5) {
        urn_gen_set_reader_sir(g, 1, j->kase == CASE_SIR0 ? 0.0 : 5.0);
    }
    if (j->kase == CASE_SIDE) {
        urn_gen_set_side_preamble(g, readers - 1, side_weight);
    }
    urn_gen_solve(g, 16, 3, 6000);
    double mean_abs = urn_gen_solve_mean_abs(g);
    for (int k = 0; k < 5; k++) {
        z.taps[k] = urn_gen_solve_target(g, k);
    }
    z.centre = urn_gen_solve_centre(g);

    urn_run_init(&rn, readers, g, &z);
    rn.record = URN_RUN_REC_STREAM | URN_RUN_REC_LOOPS;
    urn_run_zone_t zp = {
        .preamble_len = PREAMBLE_BITS, .sync_tol = SYNC_TOL, .sync_window = SYNC_WINDOW,
        .data_len = DATA_BITS, .ratio = rt->nominal, .solved = 1, .mean_abs = mean_abs
    };
    memcpy(zp.delay, delay, sizeof(zp.delay));
    urn_run_plan_t plan = {
        .sectors = j->run.sectors, .lead_bits = LEAD_BITS, .preamble_len = PREAMBLE_BITS,
        .data_len = DATA_BITS, .gap_beats = GAP_BEATS,
        .ta_mask = j->kase == CASE_LONE ? ((1 << readers) - 1) & ~1 : 0, .ta_bit = TA_BIT,
        .ta_amp = TA_AMP, .ta_tau = TA_TAU, .check_beats = 2, .tail_beats = 400, .drain = 4000,
        .sector = sector_done, .measure = measure
    };
    urn_run_go(&rn, &zp, &plan);
    urn_run_free(&rn);
}

/* ============================================================================
 * Table
 * ============================================================================
 */

typedef struct {
    int run, synced, complete, slipped, held, lost;
} stats_t;

int main(int argc, char **argv)
{
    int sectors = 10000, lone_sectors = 0, base_seed = 1, verbose = 0;
    pool.workers = 2;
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
        else if (!strcmp(key, "readers")) readers_run = (int)v;
        else if (!strcmp(key, "side")) side_weight = v;
        else if (!strcmp(key, "verbose")) verbose = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (readers_run < 2 || readers_run > READERS_MAX || pool.workers < 1 || sectors < 0 ||
        lone_sectors < 0) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }

    /* jobs of SECTORS_RUN sectors, TA runs shorter because the generator holds
     * eight asperities */
    static job_t jobs[JOBS_MAX];
    pool.job = jobs;
    pool.max_jobs = JOBS_MAX;
    pool.job_size = sizeof(job_t);
    pool.result_size = sizeof(sector_res_t);
    for (int kase = 0; kase < CASES; kase++) {
        for (int p = 0; p < RATES; p++) {
            int lone = kase == CASE_LONE;
            int want = lone ? (p == RATE_TOP ? lone_sectors : 0) : sectors;
            int per_run = lone ? URN_GEN_MAX_TA / (readers_run - 1) : SECTORS_RUN;
            int seed = base_seed * 100000 + p * 20000 + kase * 4000;
            for (int k = urn_run_split(&pool, want, per_run, seed, 0); k < pool.jobs; k++) {
                jobs[k].rate = p;
                jobs[k].kase = kase;
            }
        }
    }
    if (pool.jobs == JOBS_MAX) {
        fprintf(stderr, "too many runs for the job table\n");
        return 2;
    }
    if (urn_run_fan_out(&pool, run_job, NULL)) {
        return 2;
    }
    int njobs = pool.jobs;

    /* figures by case and rate */
    stats_t st[CASES][RATES];
    memset(st, 0, sizeof(st));
    int missing = 0;
    for (int k = 0; k < njobs; k++) {
        const job_t *j = urn_run_job(&pool, k);
        if (!j->run.done) {
            missing += j->run.sectors;
            continue;
        }
        for (int s = 0; s < j->run.sectors; s++) {
            const sector_res_t *r = urn_run_result(&pool, j->run.first + s);
            stats_t *t = &st[j->kase][j->rate];
            t->run++;
            t->synced += r->synced;
            t->complete += r->complete;
            t->slipped += r->slipped;
            t->held += r->held;
            t->lost += !r->complete || r->slipped;
            if (verbose || !r->complete || r->slipped) {
                printf("  %-9s %s, seed %d sector %d: sync %d, complete %d, slipped %d, "
                       "period held %d, zone anchor %d\n",
                       rates[j->rate].name, case_name[j->kase], j->run.seed, s, r->synced,
                       r->complete, r->slipped, r->held, r->anchor);
            }
        }
    }

    int failures = missing + pool.failed;
    printf("\nurn_tdmr%d model, %d data bits a sector, adjacent-track preamble weight %.2f\n",
           readers_run, DATA_BITS, side_weight);
    printf("%-44s %-9s %7s %7s %7s %7s %7s\n", "Case", "Rate", "Sectors", "Sync", "Slipped",
           "Held", "Lost");
    for (int kase = 0; kase < CASES; kase++) {
        for (int p = 0; p < RATES; p++) {
            const stats_t *t = &st[kase][p];
            const stats_t *c = &st[CASE_CLEAN][p];
            int bad;
            if (t->run == 0) {
                continue;
            }
            if (kase == CASE_LONE) {
                bad = t->synced != t->run;
            } else {
                bad = t->lost > c->lost || c->run == 0;
            }
            printf("%-44s %-9s %7d %7d %7d %7d %7d%s\n", case_name[kase], rates[p].name, t->run,
                   t->synced, t->slipped, t->held, t->lost, bad ? "  FAIL" : "");
            failures += bad;
        }
    }
    printf("\n%d sectors in %.0f s of wall time with %d processes\n", pool.sectors, pool.wall,
           pool.workers);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
