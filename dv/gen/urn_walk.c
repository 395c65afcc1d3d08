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
#include "../model/urn_model.h"
#include "../tb/urn_prog.h"

#define RUN_READERS_MAX 3
#define ANCHOR_LSB      28
#define TRACK_LSB       30
#define OFS_LIMIT_BIT   23
#define OFS_LOW         (-1.0)
#define OFS_HIGH        51.0
#define BIT_LIMIT       (1.0 / 16.0)
#define ANCHOR_GAP_DB   1.5
#define SYNC_PATTERN    0x000b4c73
#define SYNC_LEN        20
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
 * Model stepping
 * ============================================================================
 */

static void cycle(void *m, void *g, int traffic)
{
    int64_t s[RUN_READERS_MAX] = {0, 0, 0};
    int valid = 0;
    int ovl = 0;
    int gate = 0;
    if (traffic) {
        urn_gen_step(g);
        for (int r = 0; r < RUN_READERS_MAX; r++) {
            s[r] = urn_gen_sample(g, r);
            valid |= urn_gen_valid(g, r) << r;
            ovl |= urn_gen_overload(g, r) << r;
        }
        gate = urn_gen_gate(g);
    }
    urn_model_cycle(m, s[0], s[1], s[2], valid, ovl, gate, 0, 1, 1);

    int64_t tdata;
    int tkeep, tuser, tlast;
    while (urn_model_out(m, &tdata, &tkeep, &tuser, &tlast)) {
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
}

static void flush_prog(void *m, void *g)
{
    int op, addr, data, strb, expect_err;
    while (urn_prog_next(&op, &addr, &data, &strb, &expect_err)) {
        cycle(m, g, 0);
        if (op == URN_PROG_WRITE) {
            urn_model_apb_write(m, addr, data, strb);
        }
        cycle(m, g, 0);
    }
}

static uint32_t reg_read(void *m, int addr)
{
    int data = 0;
    urn_model_apb_read(m, addr, &data);
    return (uint32_t)data;
}

/* ============================================================================
 * Channel: the anchor test's readers, the strongest 1.5 dB above the others
 * ============================================================================
 */

static void *make_channel(const run_cfg_t *c, int seed)
{
    void *g = urn_gen_create(c->readers, seed);
    urn_gen_set_channel(g, c->ratio, 1.0, URN_GEN_LORENTZ);
    urn_gen_set_amplitude(g, 18.0);
    urn_gen_set_noise(g, 0.8, 0.02);
    for (int r = 0; r < c->readers; r++) {
        double centre = r == c->strongest ? 1.0 : pow(10.0, -ANCHOR_GAP_DB / 20.0);
        double side = 0.06 + 0.08 * r;
        urn_gen_set_reader(g, r, c->delay[r], 0.0, r == 1 ? 0.04 : side, centre,
                           r == 1 ? side : 0.04);
    }
    return g;
}

/* ============================================================================
 * Checks near the end of one sector's data
 * ============================================================================
 */

static void check_sector(void *m, void *g, const run_cfg_t *c, int sector)
{
    double ofs[RUN_READERS_MAX];
    int bad = 0;
    for (int r = 0; r < c->readers; r++) {
        uint32_t v = reg_read(m, urn_prog_addr_name("OFFSET", r));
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
    uint32_t status = reg_read(m, urn_prog_addr(URN_PROG_REG_STATUS));
    uint32_t sticky = reg_read(m, urn_prog_addr(URN_PROG_REG_STICKY));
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

static void preset_request(void *m, void *g)
{
    urn_prog_clear();
    urn_prog_cmd(0, 0, 1, 0, 0);
    flush_prog(m, g);
}

/* ============================================================================
 * One run
 * ============================================================================
 */

static int run(const run_cfg_t *c)
{
    void *m = urn_model_create(c->readers);
    void *g = make_channel(c, c->seed);
    int zone = 1;

    memset(&res, 0, sizeof(res));
    res.first_bad = -1;
    urn_prog_clear();
    for (int i = 0; i < 6; i++) {
        urn_model_reset(m);
    }
    for (int i = 0; i < 4; i++) {
        cycle(m, g, 0);
    }

    /* format, zone and presets as the top-level test programs them */
    urn_prog_sector_fmt(160, SYNC_PATTERN, SYNC_LEN, 2, 64, c->data_len);
    urn_prog_zone_defaults(zone, c->ratio, c->readers);
    for (int r = 0; r < c->readers; r++) {
        urn_prog_zone_delay(zone, r, c->delay[r] + c->delay_error[r]);
    }
    urn_gen_solve(g, 16, 3, 6000);
    urn_prog_zone_field(zone, URN_PROG_ZF_GAIN_TARGET, 0,
                        (int)floor(4.0 * urn_gen_solve_mean_abs(g) + 0.5));
    urn_prog_preset_from_solver(g, 1, zone, 4.0);
    urn_prog_zone_write(zone);
    urn_prog_preset_write(1);
    urn_prog_int_enable(0x00ffffff);
    urn_prog_ctrl(1, 0, 8);
    urn_prog_commit();
    flush_prog(m, g);
    for (int i = 0; i < 24; i++) {
        cycle(m, g, 0);
    }
    urn_model_apb_write(m, urn_prog_addr(URN_PROG_REG_STICKY), -1, 0xf);
    cycle(m, g, 0);

    /* Sectors in batches on fresh generators of the same channel, so the
     * stored bits and samples stay small. The gate is low between batches. */
    int done = 0;
    int batch_index = 0;
    while (done < c->sectors) {
        int n = c->sectors - done < c->batch ? c->sectors - done : c->batch;
        int sec[URN_GEN_MAX_SECTORS];
        if (batch_index == 1 && c->freeze_after) {
            urn_prog_clear();
            urn_prog_ctrl(1, c->freeze_after, 8);
            urn_prog_commit();
            flush_prog(m, g);
        }
        if (batch_index > 0) {
            urn_gen_free(g);
            g = make_channel(c, c->seed + 7919 * batch_index);
        }
        urn_gen_add_gap(g, 200);
        for (int i = 0; i < n; i++) {
            if (i > 0) {
                urn_gen_add_gap(g, 300);
            }
            sec[i] = urn_gen_add_sector(g, 16, 160, SYNC_PATTERN, SYNC_LEN, c->data_len);
        }
        for (int i = 0; i < n; i++) {
            int64_t k = urn_gen_sector_bit(g, sec[i], URN_GEN_SEC_END) - 160;
            int at = (int)floor(urn_gen_instant(g, k) / 8.0);
            while (urn_gen_beat(g) < at) {
                cycle(m, g, 1);
            }
            check_sector(m, g, c, done + i);
            if (c->preset_every) {
                preset_request(m, g);
            }
        }
        int fall = urn_gen_sector_beat(g, sec[n - 1], URN_GEN_SEC_FALL);
        while (urn_gen_beat(g) < fall + 100) {
            cycle(m, g, 1);
        }
        done += n;
        batch_index++;
        if (done == n || done % c->report == 0 || done == c->sectors) {
            print_state(m, c, done - 1);
        }
    }
    for (int i = 0; i < 2000 && urn_model_probe(m, URN_PROBE_FIFO_LEVEL) != 0; i++) {
        cycle(m, g, 0);
    }
    urn_model_free(m);
    urn_gen_free(g);
    /* A sector without sync is counted and printed, not judged, because the
     * sync search is not what this run measures. */
    for (int r = 0; r < c->readers && c->sectors > 1; r++) {
        double centroid_mean = fabs(res.centroid_last[r] - res.centroid_first[r]) / (c->sectors - 1);
        double delay_mean = fabs(res.delay_last[r] - res.delay_first[r]) / (c->sectors - 1);
        res.drift_over += centroid_mean >= DRIFT_MEAN || res.centroid_worst[r] >= DRIFT_MAX ||
                          delay_mean >= DRIFT_MEAN || res.delay_worst[r] >= DRIFT_MAX;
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
