/* ============================================================================
 * urn_walk.c
 * Equalizer and target drift over one zone's sectors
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
#define DRIFT_MEAN      0.02
#define DRIFT_MAX       0.25
#define DRIFT_SUM_MIN   128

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
    int    report;
    int    freeze_after;
    int    preset_every;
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
    int    lost;
    int    drift_over;
    double centroid_first[RUN_READERS_MAX];
    double centroid_last[RUN_READERS_MAX];
    double centroid_worst[RUN_READERS_MAX];
    double delay_first[RUN_READERS_MAX];
    double delay_last[RUN_READERS_MAX];
    double delay_worst[RUN_READERS_MAX];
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
        if (!res.synced) {
            res.no_sync_count++;
            res.lost++;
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
    void *m = run->model;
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
    /* centroid and delay in taps, datasheet section 8.8 */
    for (int r = 0; r < c->readers; r++) {
        double sum = 0.0, moment = 0.0;
        for (int t = 0; t < URN_GEN_FIR_TAPS; t++) {
            double v = (double)urn_model_probe(m, URN_PROBE_COEF | (r << 8) | (t << 12));
            sum += v;
            moment += (t - 8) * v;
        }
        if (sum < DRIFT_SUM_MIN) {
            continue;
        }
        double centroid = moment / sum;
        double delay = ofs[r] * c->ratio;
        if (sector == 0) {
            res.centroid_first[r] = centroid;
            res.delay_first[r] = delay;
        }
        res.centroid_last[r] = centroid;
        res.delay_last[r] = delay;
        if (fabs(centroid - res.centroid_first[r]) > res.centroid_worst[r]) {
            res.centroid_worst[r] = fabs(centroid - res.centroid_first[r]);
        }
        if (fabs(delay - res.delay_first[r]) > res.delay_worst[r]) {
            res.delay_worst[r] = fabs(delay - res.delay_first[r]);
        }
    }
    res.measured++;
    if (bad && res.first_bad < 0) {
        res.first_bad = sector;
    }
    if (c->verbose) {
        printf("  sector %d: offsets", sector);
        for (int r = 0; r < c->readers; r++) {
            printf(" %.4f", ofs[r]);
        }
        printf(", STATUS %08x, STICKY %08x\n", status, sticky);
    }
    if (c->preset_every) {
        urn_prog_clear();
        urn_prog_cmd(0, 0, 1, 0, 0);
        urn_run_flush(run, 0);
    }
}

/* ============================================================================
 * Equalizer and target state between batches
 * ============================================================================
 */

/* C tap sum, M moment about tap 8, P centroid, E energy centre, d offset in bits */
static void print_state(void *m, const run_cfg_t *c, int sector)
{
    printf("WALK %5d lost %3d", sector, res.lost);
    res.lost = 0;
    for (int r = 0; r < c->readers; r++) {
        double sum = 0.0, moment = 0.0, energy = 0.0, weighted = 0.0;
        for (int t = 0; t < URN_GEN_FIR_TAPS; t++) {
            double v = (double)urn_model_probe(m, URN_PROBE_COEF | (r << 8) | (t << 12));
            sum += v;
            moment += (t - 8) * v;
            energy += v * v;
            weighted += t * v * v;
        }
        double ofs = (double)urn_model_probe(m, URN_PROBE_OFFSET | (r << 8)) / 4096.0;
        printf(" | r%d C %5.0f M %6.0f P %6.2f E %5.2f d %7.3f", r, sum, moment,
               sum != 0.0 ? 8.0 + moment / sum : 0.0, energy > 0.0 ? weighted / energy : 0.0,
               ofs * c->ratio);
    }
    double tenergy = 0.0, tweighted = 0.0;
    printf(" | g");
    for (int j = 0; j < URN_GEN_TARGET_TAPS; j++) {
        double v = (double)urn_model_probe(m, URN_PROBE_TARGET | (j << 12));
        tenergy += v * v;
        tweighted += j * v * v;
        printf(" %4.0f", v);
    }
    printf(" Eg %4.2f\n", tenergy > 0.0 ? tweighted / tenergy : 0.0);
    fflush(stdout);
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

static int batch_now;

static void start_batch(void *ctx, urn_run_t *run, int batch)
{
    const run_cfg_t *c = (const run_cfg_t *)ctx;
    batch_now = batch;
    if (batch == 1 && c->freeze_after) {
        urn_prog_clear();
        urn_prog_ctrl(1, c->freeze_after, 8);
        urn_prog_commit();
        urn_run_flush(run, 0);
    }
}

static void end_batch(void *ctx, urn_run_t *run, int done)
{
    const run_cfg_t *c = (const run_cfg_t *)ctx;
    if (batch_now == 0 || done % c->report == 0 || done == c->sectors) {
        print_state(run->model, c, done - 1);
    }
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
        .tail_beats = 100, .drain = 2000, .next_gen = next_channel, .batch_start = start_batch,
        .sector = check_sector, .batch_end = end_batch
    };
    urn_run_go(&r, &z, &plan);
    urn_run_free(&r);
    /* A sector without sync is counted and printed, not judged, because the
     * sync search is not what this run measures. */
    for (int k = 0; k < c->readers && c->sectors > 1; k++) {
        double centroid_mean = fabs(res.centroid_last[k] - res.centroid_first[k]) / (c->sectors - 1);
        double delay_mean = fabs(res.delay_last[k] - res.delay_first[k]) / (c->sectors - 1);
        res.drift_over += centroid_mean >= DRIFT_MEAN || res.centroid_worst[k] >= DRIFT_MAX ||
                          delay_mean >= DRIFT_MEAN || res.delay_worst[k] >= DRIFT_MAX;
    }
    return res.drift_over == 0 && res.over == 0 && res.limit_hits == 0 && res.anchor_wrong == 0 &&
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
    c.report = 250;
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
        else if (!strcmp(key, "report")) c.report = (int)v;
        else if (!strcmp(key, "freeze")) c.freeze_after = (int)v;
        else if (!strcmp(key, "preset")) c.preset_every = (int)v;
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
    printf("WALK urn_tdmr%d model, %d sectors of %d data bits at %.2f, reader %d strongest\n",
           c.readers, c.sectors, c.data_len, c.ratio, c.strongest);
    printf("WALK sync found in %d, closed clean %d, checked %d (sync misses are not judged)\n",
           res.sync, res.closed, res.measured);
    printf("WALK pair error %.4f bit RMS, %.4f bit worst (sector %d), %d of %d at or over "
           "%.4f\n",
           res.pairs ? sqrt(res.sum_sq / res.pairs) : 0.0, res.worst, res.worst_sector, res.over,
           res.pairs, BIT_LIMIT);
    printf("WALK offsets within one sample of a limit %d, ANCHOR wrong %d, TRACK_ANCHOR wrong "
           "%d, OFS_LIMIT seen %d\n",
           res.limit_hits, res.anchor_wrong, res.track_wrong, res.ofs_limit);
    for (int r = 0; r < c.readers; r++) {
        printf("WALK reader %d centroid %.3f to %.3f tap, worst move %.3f, delay worst move %.3f "
               "tap\n",
               r, res.centroid_first[r], res.centroid_last[r], res.centroid_worst[r],
               res.delay_worst[r]);
    }
    printf("WALK sync missed in %d of %d sectors, readers over the drift limits %d\n",
           c.sectors - res.sync, c.sectors, res.drift_over);
    if (res.first_bad >= 0) {
        printf("WALK first failing sector %d\n", res.first_bad);
    }
    printf("%s urn_walk urn_tdmr%d: %.1f s\n", ok ? "PASS" : "FAIL", c.readers, secs);
    return ok ? 0 : 1;
}
