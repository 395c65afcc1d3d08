/* ============================================================================
 * urn_sir.c
 * Acquisition against interference on the reference model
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
#define SLIP_BLOCK     256
#define SECTORS_RUN    25
#define TA_AMP         28.0
#define TA_TAU         2.0
#define TA_BIT         10
#define HELD_BIT       (1u << 15)
#define JOBS_MAX       16384
#define PI             3.141592653589793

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
 * Results shared by the worker processes
 * ============================================================================
 */

typedef struct {
    uint8_t done;
    uint8_t synced;
    uint8_t complete;    /* clean close and the exact data count */
    uint8_t slipped;
    uint8_t held;        /* PERIOD_HELD set by the sector */
    uint8_t anchor;
} sector_res_t;

typedef struct {
    int rate;
    int kase;
    int sectors;
    int first;
    int seed;
} job_t;

typedef struct {
    int          next_job;
    int          jobs;
    job_t        job[JOBS_MAX];
    sector_res_t res[1];
} shared_t;

static shared_t *shared;
static int readers_run = 3;
static double side_weight = 0.5;

/* ============================================================================
 * Model stepping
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
    urn_run_t    rn;
    double       ratio;
    int          in_ta;
    int          gs[URN_GEN_MAX_SECTORS];
    int          sos_beat[URN_GEN_MAX_SECTORS];
    int          nstart;
    int          held[URN_GEN_MAX_SECTORS];
    int          anchor[URN_GEN_MAX_SECTORS];
    int8_t      *stream;
    int          stream_len;
    int          stream_cap;
    stream_sec_t sec[URN_GEN_MAX_SECTORS];
    int          nsec;
    int          in_data;
    int64_t     *instants;
    int64_t     *phase;
    int64_t     *period;
    int          beat_cap;
} run_t;

static void grow_beats(run_t *r, int64_t b)
{
    while (b >= r->beat_cap) {
        int cap = r->beat_cap ? 2 * r->beat_cap : 65536;
        r->instants = realloc(r->instants, sizeof(int64_t) * (size_t)cap);
        r->phase = realloc(r->phase, sizeof(int64_t) * (size_t)cap);
        r->period = realloc(r->period, sizeof(int64_t) * (size_t)cap);
        r->beat_cap = cap;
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

    /* the sector-start beat was on adc_i in this cycle, driven one earlier */
    if (m->p.in.mark.sos && m->s.align.run && m->s.align.cyc == 0 &&
        r->nstart < URN_GEN_MAX_SECTORS) {
        r->sos_beat[r->nstart++] = (int)b - 1;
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
 * Slips against the written bits
 * ============================================================================
 */

static double gen_rand(uint64_t *s)
{
    *s = *s * 6364136223846793005ull + 1442695040888963407ull;
    return (double)(*s >> 11) / 9007199254740992.0;
}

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
 * as the testbench's no-loss count takes them */
static int sector_instants(const run_t *r, int sos, int fall, double *pos, int cap)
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
            pos[n++] = 8.0 * b + phase + k * period - SKEW_BASE;
        }
    }
    return n;
}

/* the no-loss count of the top-level tests and the written-bit blocks */
static int slipped(run_t *r, int s, int gs, const double *taps, int centre)
{
    static double pos[65536];
    const stream_sec_t *sc = &r->sec[s];
    void *g = r->rn.gen;
    double baud = 1.0 / r->ratio;
    double t0 = urn_gen_instant(g, 0);
    int fall = urn_gen_sector_beat(g, gs, URN_GEN_SEC_FALL);
    int n = sector_instants(r, r->sos_beat[s], fall, pos, 65536);
    int d0 = sc->data_first;
    if (sc->samples > n || d0 >= sc->samples) {
        return 1;
    }

    double sum_c = 0.0, sum_s = 0.0;
    for (int k = d0; k < sc->samples; k++) {
        double a = 2.0 * PI * (pos[k] - t0) / baud;
        sum_c += cos(a);
        sum_s += sin(a);
    }
    double theta = atan2(sum_s, sum_c) / (2.0 * PI);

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
        return 1;
    }
    return !bits_ok(r, sc, urn_gen_sector_bit(g, gs, URN_GEN_SEC_DATA), taps);
}

/* ============================================================================
 * One run: a zone of random delays and its sectors
 * ============================================================================
 */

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
        for (int q = 1; q < rn->readers; q++) {
            urn_gen_add_ta(g, q, beat, TA_AMP, TA_TAU);
        }
    }
    return r->gs[s];
}

/* PERIOD_HELD of the sector just closed, then cleared for the next */
static void sector_done(void *ctx, urn_run_t *rn, int sector, int gen_sector, int batch_last)
{
    run_t *r = (run_t *)ctx;
    (void)gen_sector;
    (void)batch_last;
    r->held[sector] = (urn_model_probe(rn->model, URN_PROBE_STATUS) & HELD_BIT) != 0;
    r->anchor[sector] = (int)((urn_model_probe(rn->model, URN_PROBE_ANCHOR) >> 2) & 3);
    if (r->held[sector]) {
        urn_prog_raw(URN_PROG_WRITE, urn_prog_addr_name("STICKY", 0), (int)HELD_BIT, 0xf, 0);
        urn_run_flush(rn, 1);
    }
}

static void run_job(const job_t *j)
{
    const rate_t *rt = &rates[j->rate];
    int readers = readers_run;
    double ratio = rt->nominal * (1.0 + rt->offset);
    uint64_t rng = 0x9e3779b97f4a7c15ull ^ ((uint64_t)j->seed << 20);
    double delay[READERS_MAX] = {0.0, 0.0, 0.0};
    void *g = urn_gen_create(readers, j->seed);
    run_t r;

    memset(&r, 0, sizeof(r));
    r.ratio = ratio;
    r.in_ta = j->kase == CASE_LONE;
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
    if (j->kase == CASE_SIR0 || j->kase == CASE_SIR5) {
        urn_gen_set_reader_sir(g, 1, j->kase == CASE_SIR0 ? 0.0 : 5.0);
    }
    if (j->kase == CASE_SIDE) {
        urn_gen_set_side_preamble(g, readers - 1, side_weight);
    }
    double mean_abs = 0.0;
    urn_gen_solve(g, 16, 3, 6000);
    mean_abs = urn_gen_solve_mean_abs(g);

    urn_run_init(&r.rn, readers, g, &r);
    r.rn.on_cycle = record_loops;
    r.rn.on_beat = take_beat;
    urn_run_reset(&r.rn);
    urn_run_zone_t z = {
        .preamble_len = PREAMBLE_BITS, .sync_tol = SYNC_TOL, .sync_window = SYNC_WINDOW,
        .data_len = DATA_BITS, .ratio = rt->nominal, .solved = 1, .mean_abs = mean_abs
    };
    memcpy(z.delay, delay, sizeof(z.delay));
    urn_run_program(&r.rn, &z);

    double taps[5];
    for (int k = 0; k < 5; k++) {
        taps[k] = urn_gen_solve_target(g, k);
    }
    int centre = urn_gen_solve_centre(g);

    urn_run_plan_t plan = {
        .sectors = j->sectors, .check_beats = 2, .tail_beats = 400, .drain = 4000,
        .add_sector = place_sector, .sector = sector_done
    };
    urn_run_sectors(&r.rn, &plan, NULL);

    for (int s = 0; s < j->sectors; s++) {
        sector_res_t *res = &shared->res[j->first + s];
        memset(res, 0, sizeof(*res));
        if (s < r.nsec && s < r.nstart) {
            const stream_sec_t *sc = &r.sec[s];
            res->synced = (uint8_t)sc->sync_found;
            res->complete = sc->sync_found && sc->closed && !sc->erasure &&
                            sc->data_samples == DATA_BITS;
            res->slipped = sc->sync_found && slipped(&r, s, r.gs[s], taps, centre);
        }
        res->held = (uint8_t)r.held[s];
        res->anchor = (uint8_t)r.anchor[s];
        res->done = 1;
    }

    urn_run_free(&r.rn);
    free(r.stream);
    free(r.instants);
    free(r.phase);
    free(r.period);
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
    int sectors = 10000, lone_sectors = 0, workers = 2, base_seed = 1, verbose = 0;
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
        else if (!strcmp(key, "readers")) readers_run = (int)v;
        else if (!strcmp(key, "side")) side_weight = v;
        else if (!strcmp(key, "verbose")) verbose = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (readers_run < 2 || readers_run > READERS_MAX || workers < 1 || sectors < 0 ||
        lone_sectors < 0) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }

    /* jobs of SECTORS_RUN sectors, TA runs shorter because the generator holds
     * eight asperities */
    static job_t jobs[JOBS_MAX];
    int njobs = 0, total = 0;
    for (int kase = 0; kase < CASES; kase++) {
        for (int p = 0; p < RATES; p++) {
            int lone = kase == CASE_LONE;
            int want = lone ? (p == RATE_TOP ? lone_sectors : 0) : sectors;
            int per_run = lone ? URN_GEN_MAX_TA / (readers_run - 1) : SECTORS_RUN;
            int seed = base_seed * 100000 + p * 20000 + kase * 4000;
            for (int done = 0; done < want && njobs < JOBS_MAX;) {
                int n = want - done < per_run ? want - done : per_run;
                jobs[njobs].rate = p;
                jobs[njobs].kase = kase;
                jobs[njobs].sectors = n;
                jobs[njobs].first = total;
                jobs[njobs].seed = seed++;
                njobs++;
                total += n;
                done += n;
            }
        }
    }
    if (njobs == JOBS_MAX) {
        fprintf(stderr, "too many runs for the job table\n");
        return 2;
    }

    size_t bytes = sizeof(shared_t) + sizeof(sector_res_t) * (size_t)(total + 1);
    shared = mmap(NULL, bytes, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
    if (shared == MAP_FAILED) {
        perror("mmap");
        return 2;
    }
    memcpy(shared->job, jobs, sizeof(job_t) * (size_t)njobs);
    shared->jobs = njobs;

    struct timespec w0, w1;
    clock_gettime(CLOCK_MONOTONIC, &w0);
    fflush(stdout);
    for (int w = 0; w < workers; w++) {
        if (fork() == 0) {
            for (;;) {
                int k = __atomic_fetch_add(&shared->next_job, 1, __ATOMIC_SEQ_CST);
                if (k >= shared->jobs) {
                    fflush(stdout);
                    _exit(0);
                }
                run_job(&shared->job[k]);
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

    /* figures by case and rate */
    stats_t st[CASES][RATES];
    memset(st, 0, sizeof(st));
    int missing = 0;
    for (int k = 0; k < njobs; k++) {
        const job_t *j = &shared->job[k];
        for (int s = 0; s < j->sectors; s++) {
            const sector_res_t *r = &shared->res[j->first + s];
            stats_t *t = &st[j->kase][j->rate];
            if (!r->done) {
                missing++;
                continue;
            }
            t->run++;
            t->synced += r->synced;
            t->complete += r->complete;
            t->slipped += r->slipped;
            t->held += r->held;
            t->lost += !r->complete || r->slipped;
            if (verbose || !r->complete || r->slipped) {
                printf("  %-9s %s, seed %d sector %d: sync %d, complete %d, slipped %d, "
                       "period held %d, zone anchor %d\n",
                       rates[j->rate].name, case_name[j->kase], j->seed, s, r->synced,
                       r->complete, r->slipped, r->held, r->anchor);
            }
        }
    }

    int failures = missing + failed_workers;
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
    printf("\n%d sectors in %.0f s of wall time with %d processes\n", total,
           (double)(w1.tv_sec - w0.tv_sec) + 1e-9 * (w1.tv_nsec - w0.tv_nsec), workers);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
