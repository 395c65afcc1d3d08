/* ============================================================================
 * urn_anchor.c
 * Long run of one zone's sectors on the reference model
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "urn_gen.h"
#include "urn_model.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

#define RUN_READERS_MAX 3
#define ANCHOR_LSB      28
#define TRACK_LSB       30
#define OFS_LIMIT_BIT   23
#define OFS_LOW         (-1.0)
#define OFS_HIGH        51.0
#define BIT_LIMIT       (1.0 / 16.0)
#define ANCHOR_GAP_DB   1.5

/* ============================================================================
 * Settings and results
 * ============================================================================
 */

typedef struct {
    int    readers;
    int    seed;
    int    sectors;
    int    batch;
    int    strongest;
    int    data_len;
    int    verbose;
    double ratio;
    double delay[RUN_READERS_MAX];
    double delay_error[RUN_READERS_MAX];
} run_cfg_t;

typedef struct {
    int    measured;
    int    started;
    int    synced;
    int    no_sync_count;
    int    sync;
    int    closed;
    int    anchor_wrong;
    int    track_wrong;
    int    limit_hits;
    int    ofs_limit;
    int    over;
    int    pairs;
    double sum_sq;
    double worst;
    int    worst_sector;
    int    first_bad;
} run_result_t;

static run_result_t res;

/* ============================================================================
 * Output beats
 * ============================================================================
 */

static void take_beat(void *ctx, urn_run_t *run, int64_t tdata, int tkeep, int tuser, int tlast)
{
    (void)ctx;
    (void)run;
    (void)tdata;
    (void)tkeep;
    if (tuser & 1) {
        res.started++;
        res.synced = 0;
    }
    if (tuser & 2) {
        res.sync++;
        res.synced = 1;
    }
    if (tlast) {
        res.closed += !((tuser >> 2) & 1);
        if (!res.synced && res.no_sync_count++ < 8) {
            printf("  sector %d closed without sync\n", res.started - 1);
        }
    }
}

/* ============================================================================
 * Channel: the anchor test's readers, the strongest 1.5 dB above the others
 * ============================================================================
 */

static void *make_channel(const run_cfg_t *c, int seed)
{
    urn_run_channel_t ch;
    urn_run_channel(&ch, c->ratio, c->delay);
    ch.filter = 0;
    for (int r = 0; r < c->readers; r++) {
        ch.centre[r] = r == c->strongest ? 1.0 : pow(10.0, -ANCHOR_GAP_DB / 20.0);
    }
    return urn_run_gen(c->readers, seed, &ch);
}

/* ============================================================================
 * Checks near the end of one sector's data
 * ============================================================================
 */

static void check_sector(void *ctx, urn_run_t *run, int sector, int gen_sector, int batch_last)
{
    const run_cfg_t *c = (const run_cfg_t *)ctx;
    void *g = run->gen;
    double ofs[RUN_READERS_MAX];
    (void)gen_sector;
    (void)batch_last;
    int bad = 0;
    for (int r = 0; r < c->readers; r++) {
        uint32_t v = urn_run_read(run, urn_prog_addr_name("OFFSET", r));
        int32_t x = (int32_t)(v << 13) >> 13;
        ofs[r] = (double)x / 4096.0;
        if (ofs[r] < OFS_LOW || ofs[r] > OFS_HIGH) {
            res.limit_hits++;
            bad = 1;
        }
    }
    for (int q = 0; q < c->readers; q++) {
        for (int r = q + 1; r < c->readers; r++) {
            double truth = urn_gen_delay(g, r) - urn_gen_delay(g, q);
            double e = (ofs[r] - ofs[q] - truth) * c->ratio;
            res.sum_sq += e * e;
            res.pairs++;
            if (fabs(e) > res.worst) {
                res.worst = fabs(e);
                res.worst_sector = sector;
            }
            if (fabs(e) >= BIT_LIMIT) {
                res.over++;
                bad = 1;
            }
        }
    }
    uint32_t status = urn_run_read(run, urn_prog_addr(URN_PROG_REG_STATUS));
    uint32_t sticky = urn_run_read(run, urn_prog_addr(URN_PROG_REG_STICKY));
    if ((int)((status >> ANCHOR_LSB) & 3) != c->strongest) {
        res.anchor_wrong++;
        bad = 1;
    }
    if ((int)((status >> TRACK_LSB) & 3) != c->strongest) {
        res.track_wrong++;
        bad = 1;
    }
    if ((sticky >> OFS_LIMIT_BIT) & 1) {
        res.ofs_limit++;
        bad = 1;
    }
    res.measured++;
    if (bad && res.first_bad < 0) {
        res.first_bad = sector;
    }
    if (c->verbose || (bad && res.first_bad == sector)) {
        printf("  sector %d: offsets", sector);
        for (int r = 0; r < c->readers; r++) {
            printf(" %.4f", ofs[r]);
        }
        printf(", STATUS %08x, STICKY %08x\n", status, sticky);
    }
}

/* ============================================================================
 * One run
 * ============================================================================
 */

static void *next_channel(void *ctx, int batch)
{
    const run_cfg_t *c = (const run_cfg_t *)ctx;
    return make_channel(c, c->seed + 7919 * batch);
}

/* the zone entry names the strongest reader first, as its calibration would */
static void rank_strongest(void *ctx, int zone)
{
    const run_cfg_t *c = ctx;
    for (int r = 0; r < c->readers; r++) {
        urn_prog_zone_field(zone, URN_PROG_ZF_READER_RANK, r, r == c->strongest ? 0 : 1);
    }
}

static int run(const run_cfg_t *c)
{
    urn_run_t r;
    urn_run_init(&r, c->readers, make_channel(c, c->seed), (void *)c);
    r.zone_in = 1;
    r.on_beat = take_beat;

    memset(&res, 0, sizeof(res));
    res.first_bad = -1;

    /* format, zone and presets as the top-level test programs them */
    urn_run_zone_t z = {
        .preamble_len = 160, .sync_tol = 2, .sync_window = 64, .data_len = c->data_len,
        .zone = 1, .preset = 1, .ratio = c->ratio, .clear_sticky = 1,
        .fields = rank_strongest
    };
    for (int k = 0; k < c->readers; k++) {
        z.delay[k] = c->delay[k] + c->delay_error[k];
    }

    /* Sectors in batches on fresh generators of the same channel, so the
     * stored bits and samples stay small. The gate is low between batches. */
    urn_run_plan_t plan = {
        .sectors = c->sectors, .batch = c->batch, .lead_bits = 16, .preamble_len = 160,
        .data_len = c->data_len, .first_gap = 200, .gap = 300, .check_bits = 160,
        .tail_beats = 100, .drain = 2000, .next_gen = next_channel, .sector = check_sector
    };
    urn_run_go(&r, &z, &plan);
    urn_run_free(&r);
    /* A sector without sync is counted and printed, not judged, because the
     * sync search is not what this run measures. */
    return res.over == 0 && res.limit_hits == 0 && res.anchor_wrong == 0 &&
           res.track_wrong == 0 && res.ofs_limit == 0 && res.measured == c->sectors;
}

/* ============================================================================
 * Command line: key=value pairs
 * ============================================================================
 */

int main(int argc, char **argv)
{
    run_cfg_t c;
    memset(&c, 0, sizeof(c));
    c.readers = 3;
    c.seed = 361;
    c.sectors = 5000;
    c.batch = 50;
    c.strongest = 1;
    c.data_len = 1024;
    c.ratio = 0.70;
    c.delay[0] = 4.0;
    c.delay[1] = 17.3;
    c.delay[2] = 38.6;
    c.delay_error[0] = 0.31;
    c.delay_error[2] = -0.27;
    for (int i = 1; i < argc; i++) {
        char key[64];
        double v;
        if (sscanf(argv[i], "%63[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "readers")) c.readers = (int)v;
        else if (!strcmp(key, "seed")) c.seed = (int)v;
        else if (!strcmp(key, "sectors")) c.sectors = (int)v;
        else if (!strcmp(key, "batch")) c.batch = (int)v;
        else if (!strcmp(key, "strongest")) c.strongest = (int)v;
        else if (!strcmp(key, "data")) c.data_len = (int)v;
        else if (!strcmp(key, "ratio")) c.ratio = v;
        else if (!strcmp(key, "verbose")) c.verbose = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (c.readers < 2 || c.readers > RUN_READERS_MAX || c.strongest >= c.readers ||
        c.batch < 1 || c.batch > URN_GEN_MAX_SECTORS) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }

    clock_t t0 = clock();
    int ok = run(&c);
    double secs = (double)(clock() - t0) / CLOCKS_PER_SEC;
    printf("ANCHOR urn_tdmr%d model, %d sectors of %d data bits at %.2f, reader %d strongest\n",
           c.readers, c.sectors, c.data_len, c.ratio, c.strongest);
    printf("ANCHOR sync found in %d, closed clean %d, checked %d (sync misses are not judged)\n",
           res.sync, res.closed, res.measured);
    printf("ANCHOR pair error %.4f bit RMS, %.4f bit worst (sector %d), %d of %d at or over "
           "%.4f\n",
           res.pairs ? sqrt(res.sum_sq / res.pairs) : 0.0, res.worst, res.worst_sector, res.over,
           res.pairs, BIT_LIMIT);
    printf("ANCHOR offsets within one sample of a limit %d, ANCHOR wrong %d, TRACK_ANCHOR wrong "
           "%d, OFS_LIMIT seen %d\n",
           res.limit_hits, res.anchor_wrong, res.track_wrong, res.ofs_limit);
    if (res.first_bad >= 0) {
        printf("ANCHOR first failing sector %d\n", res.first_bad);
    }
    printf("%s urn_anchor urn_tdmr%d: %.1f s\n", ok ? "PASS" : "FAIL", c.readers, secs);
    return ok ? 0 : 1;
}
