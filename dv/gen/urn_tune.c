/* ============================================================================
 * urn_tune.c
 * Zone settings run on the reference model alone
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

#define TUNE_READERS_MAX 3
#define TUNE_MAX_OVERRIDE 32
#define TUNE_SEQ_DATA     3

/* ============================================================================
 * Settings of one run
 * ============================================================================
 */

typedef struct {
    int    readers;
    int    seed;
    int    sectors;
    double ratio;
    double offset;
    double sigma;
    double jitter;
    double amp;
    double pw50;
    double side;
    int    shape;
    double delay[TUNE_READERS_MAX];
    double drift[TUNE_READERS_MAX];
    int    step_reader;
    double step_at;
    double step;
    int    preamble_len;
    int    sync_tol;
    int    sync_window;
    int    data_len;
    int    target_len;
    int    freeze;
    int    verbose;
    int    trace;
    int    overrides;
    int    ovr_field[TUNE_MAX_OVERRIDE];
    int    ovr_arg[TUNE_MAX_OVERRIDE];
    int    ovr_value[TUNE_MAX_OVERRIDE];
} tune_cfg_t;

typedef struct {
    int    sync_found;
    int    closed;
    int    close_erasure;
    int    samples;
    int    data_samples;
    double chunk_db[16];
    int    chunks;
    double solver_db;  /* solver on the second half of this sector's data */
} tune_sector_t;

static tune_sector_t rec[URN_GEN_MAX_SECTORS];
static int           rec_count;

/* offset error against the tracking anchor in the data phase, samples */
static double        ofs_sum[TUNE_READERS_MAX];
static double        ofs_sq[TUNE_READERS_MAX];
static double        ofs_worst[TUNE_READERS_MAX];
static long          ofs_count;
static int           ofs_near_limit;

/* ============================================================================
 * Data samples against the solver's target on the true bits
 * ============================================================================
 */

/* residual after a least-squares gain at the best lag, in dB of the main tap */
static double fit(void *g, const int8_t *o, int n, int64_t bit0, double *gain_out)
{
    double taps[URN_GEN_TARGET_TAPS];
    double tp = 0.0;
    double best = 1.0e30;
    for (int j = 0; j < URN_GEN_TARGET_TAPS; j++) {
        taps[j] = urn_gen_solve_target(g, j);
        tp += taps[j] * taps[j];
    }
    for (int lag = -12; lag <= 12; lag++) {
        double oo = 0.0, oy = 0.0, yy = 0.0;
        for (int k = 0; k < n; k++) {
            double y = 0.0;
            for (int j = 0; j < URN_GEN_TARGET_TAPS; j++) {
                y += taps[j] * (urn_gen_bit(g, bit0 + k - lag - j) ? 1.0 : -1.0);
            }
            oo += (double)o[k] * o[k];
            oy += (double)o[k] * y;
            yy += y * y;
        }
        if (yy > 0.0 && oy > 0.0) {
            double gn = oy / yy;
            double sum = (oo - gn * oy) / (gn * gn * yy);
            if (sum < best) {
                best = sum;
                *gain_out = gn * tp / 24.0 / tp;
            }
        }
    }
    return best < 1.0e29 ? 10.0 * log10(best * tp + 1.0e-12) : 999.0;
}

static void data_mse(const urn_run_t *rn, int s, int target_len)
{
    tune_sector_t *r = &rec[s];
    void *g = rn->gen;
    const int8_t *o = rn->stream + rn->sec[s].first_sample + rn->sec[s].data_first;
    int64_t bit0 = urn_gen_sector_bit(g, rn->gs[s], URN_GEN_SEC_DATA);
    double gn;
    r->solver_db = 10.0 * log10(urn_gen_solve_sector(g, rn->gs[s], 16, target_len));
    r->chunks = 0;
    for (int c = 0; c < 16 && (c + 1) * 256 <= r->data_samples; c++) {
        r->chunk_db[c] = fit(g, o + 256 * c, 256, bit0 + 256 * c, &gn);
        r->chunks++;
    }
}

/* ============================================================================
 * One run: bring-up as the testbench does it, then the sectors
 * ============================================================================
 */

/* offset error against the tracking anchor in the data phase, and the trace */
static void watch_offsets(void *ctx, urn_run_t *run, int traffic)
{
    const tune_cfg_t *c = (const tune_cfg_t *)ctx;
    void *m = run->model;
    void *g = run->gen;
    if (!traffic) {
        return;
    }
    if (urn_model_probe(m, URN_PROBE_SEQ_STATE) == TUNE_SEQ_DATA) {
        int a = (int)(urn_model_probe(m, URN_PROBE_ANCHOR) & 3);
        double ofs_a = (double)urn_model_probe(m, URN_PROBE_OFFSET | (a << 8)) / 4096.0;
        for (int r = 0; r < c->readers; r++) {
            double ofs = (double)urn_model_probe(m, URN_PROBE_OFFSET | (r << 8)) / 4096.0;
            double e = (ofs - ofs_a) - (urn_gen_delay(g, r) - urn_gen_delay(g, a));
            ofs_sum[r] += e;
            ofs_sq[r] += e * e;
            if (fabs(e) > ofs_worst[r])
                ofs_worst[r] = fabs(e);
            if (ofs < -1.0 || ofs > 51.0)
                ofs_near_limit = 1;
        }
        ofs_count++;
    }
    if (c->trace && urn_gen_beat(g) % c->trace == 0) {
        double truth = 4194304.0 / (c->ratio * (1.0 + c->offset));
        int a = (int)(urn_model_probe(m, URN_PROBE_ANCHOR) & 3);
        double ofs_a = (double)urn_model_probe(m, URN_PROBE_OFFSET | (a << 8)) / 4096.0;
        printf("   error against anchor %d:", a);
        for (int r = 0; r < c->readers; r++)
            printf(" %+.3f", (double)urn_model_probe(m, URN_PROBE_OFFSET | (r << 8)) / 4096.0 -
                                 ofs_a - (urn_gen_delay(g, r) - urn_gen_delay(g, a)));
        printf("\n");
        printf("   beat %ld state %ld period %ld (%.1f ppm) phase %.4f ofs %.3f %.3f %.3f "
               "instants %ld\n",
               (long)urn_gen_beat(g), (long)urn_model_probe(m, URN_PROBE_SEQ_STATE),
               (long)urn_model_probe(m, URN_PROBE_PERIOD),
               1e6 * ((double)urn_model_probe(m, URN_PROBE_PERIOD) - truth) / truth,
               (double)urn_model_probe(m, URN_PROBE_PHASE) / 4194304.0,
               (double)urn_model_probe(m, URN_PROBE_OFFSET) / 4096.0,
               (double)urn_model_probe(m, URN_PROBE_OFFSET | (1 << 8)) / 4096.0,
               (double)urn_model_probe(m, URN_PROBE_OFFSET | (2 << 8)) / 4096.0,
               (long)urn_model_probe(m, URN_PROBE_NCO_INSTANTS));
    }
}

static void zone_overrides(void *ctx, int zone)
{
    const tune_cfg_t *c = (const tune_cfg_t *)ctx;
    for (int i = 0; i < c->overrides; i++) {
        urn_prog_zone_field(zone, c->ovr_field[i], c->ovr_arg[i], c->ovr_value[i]);
    }
}

/* sectors 300 bits apart, and the delay step in the first sector's data */
static int add_sector(void *ctx, urn_run_t *run, int index, int count)
{
    static int first_sector;
    const tune_cfg_t *c = (const tune_cfg_t *)ctx;
    void *g = run->gen;
    if (index != 0) {
        urn_gen_add_gap(g, 300);
    }
    int sector = urn_gen_add_sector(g, 16, c->preamble_len, URN_RUN_SYNC_PATTERN,
                                    URN_RUN_SYNC_LEN, c->data_len);
    if (index == 0) {
        first_sector = sector;
    }
    if (index == count - 1 && c->step != 0.0) {
        int first = urn_gen_sector_beat(g, first_sector, URN_GEN_SEC_DATA);
        int end = urn_gen_sector_beat(g, first_sector, URN_GEN_SEC_END);
        urn_gen_set_delay_step(g, c->step_reader, first + (int)(c->step_at * (end - first)),
                               c->step);
    }
    return sector;
}

static int run(const tune_cfg_t *c, double *solver_db)
{
    urn_run_channel_t ch;
    urn_run_t rn;
    int found = 0;

    memset(ofs_sum, 0, sizeof(ofs_sum));
    memset(ofs_sq, 0, sizeof(ofs_sq));
    memset(ofs_worst, 0, sizeof(ofs_worst));
    ofs_count = 0;
    ofs_near_limit = 0;
    urn_run_channel(&ch, c->ratio * (1.0 + c->offset), c->delay);
    ch.pw50 = c->pw50;
    ch.shape = c->shape;
    ch.amp = c->amp;
    ch.sigma = c->sigma;
    ch.jitter = c->jitter;
    ch.filter = 0;
    for (int r = 0; r < c->readers; r++) {
        ch.drift[r] = c->drift[r];
        ch.side[r] = c->side;
    }
    urn_run_init(&rn, c->readers, urn_run_gen(c->readers, c->seed, &ch), (void *)c);
    rn.record = URN_RUN_REC_STREAM;
    rn.on_cycle = watch_offsets;

    urn_run_zone_t z = {
        .preamble_len = c->preamble_len, .sync_tol = c->sync_tol, .sync_window = c->sync_window,
        .data_len = c->data_len, .ratio = c->ratio, .target_len = c->target_len,
        .freeze = c->freeze, .fields = zone_overrides
    };
    for (int r = 0; r < c->readers; r++) {
        z.delay[r] = c->delay[r];
    }
    urn_run_plan_t plan = {
        .sectors = c->sectors, .tail_beats = 400, .drain = 2000, .add_sector = add_sector
    };
    urn_run_go(&rn, &z, &plan);
    *solver_db = 10.0 * log10(rn.mse);

    rec_count = rn.nsec;
    for (int s = 0; s < rec_count && s < c->sectors; s++) {
        tune_sector_t *r = &rec[s];
        const urn_run_sec_t *sc = &rn.sec[s];
        memset(r, 0, sizeof(*r));
        r->sync_found = sc->sync_found;
        r->closed = sc->closed;
        r->close_erasure = sc->erasure;
        r->samples = sc->samples;
        r->data_samples = sc->data_samples;
        if (r->sync_found) {
            data_mse(&rn, s, c->target_len);
        }
        if (r->sync_found && r->closed && !r->close_erasure && r->data_samples == c->data_len) {
            found++;
        }
        if (c->verbose) {
            printf("  sector %d: samples %d data %d sync %d tlast %d erasure %d solver %.2f dB\n",
                   s, r->samples, r->data_samples, r->sync_found, r->closed, r->close_erasure,
                   r->sync_found ? r->solver_db : 999.0);
            printf("   chunks:");
            for (int k = 0; k < r->chunks; k++) {
                printf(" %.1f", r->chunk_db[k]);
            }
            printf("\n");
        }
    }
    urn_run_free(&rn);
    return found;
}

/* align_mu of the run, the last override of its field */
static int mu_of(const tune_cfg_t *c)
{
    int mu = -1;
    for (int i = 0; i < c->overrides; i++)
        if (c->ovr_field[i] == URN_PROG_ZF_ALIGN_MU)
            mu = c->ovr_value[i];
    return mu;
}

/* ============================================================================
 * Command line: key=value pairs, zone fields as zf<code>[.<arg>]=value
 * ============================================================================
 */

int main(int argc, char **argv)
{
    tune_cfg_t c;
    memset(&c, 0, sizeof(c));
    c.readers = 3;
    c.seed = 11;
    c.sectors = 4;
    c.ratio = 0.70;
    c.sigma = 0.8;
    c.jitter = 0.02;
    c.amp = 18.0;
    c.pw50 = 1.0;
    c.side = 1.0;
    c.delay[1] = 13.4;
    c.delay[2] = 29.8;
    c.preamble_len = 160;
    c.sync_tol = 2;
    c.sync_window = 48;
    c.data_len = 2048;
    c.target_len = 3;
    c.verbose = 1;
    int seeds = 1;
    for (int i = 1; i < argc; i++) {
        char key[64];
        double v;
        if (sscanf(argv[i], "%63[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "readers")) c.readers = (int)v;
        else if (!strcmp(key, "seed")) c.seed = (int)v;
        else if (!strcmp(key, "seeds")) seeds = (int)v;
        else if (!strcmp(key, "sectors")) c.sectors = (int)v;
        else if (!strcmp(key, "ratio")) c.ratio = v;
        else if (!strcmp(key, "offset")) c.offset = v;
        else if (!strcmp(key, "sigma")) c.sigma = v;
        else if (!strcmp(key, "jitter")) c.jitter = v;
        else if (!strcmp(key, "amp")) c.amp = v;
        else if (!strcmp(key, "side")) c.side = v;
        else if (!strcmp(key, "pw50")) c.pw50 = v;
        else if (!strcmp(key, "shape")) c.shape = (int)v;
        else if (!strcmp(key, "d1")) c.delay[1] = v;
        else if (!strcmp(key, "d2")) c.delay[2] = v;
        else if (!strcmp(key, "mu") && c.overrides < TUNE_MAX_OVERRIDE) {
            c.ovr_field[c.overrides] = URN_PROG_ZF_ALIGN_MU;
            c.ovr_arg[c.overrides] = 0;
            c.ovr_value[c.overrides] = (int)v;
            c.overrides++;
        }
        else if (!strcmp(key, "dr1")) c.drift[1] = v;
        else if (!strcmp(key, "stepr")) c.step_reader = (int)v;
        else if (!strcmp(key, "stepat")) c.step_at = v;
        else if (!strcmp(key, "step")) c.step = v;
        else if (!strcmp(key, "dr2")) c.drift[2] = v;
        else if (!strcmp(key, "preamble")) c.preamble_len = (int)v;
        else if (!strcmp(key, "tol")) c.sync_tol = (int)v;
        else if (!strcmp(key, "window")) c.sync_window = (int)v;
        else if (!strcmp(key, "data")) c.data_len = (int)v;
        else if (!strcmp(key, "tlen")) c.target_len = (int)v;
        else if (!strcmp(key, "freeze")) c.freeze = (int)v;
        else if (!strcmp(key, "verbose")) c.verbose = (int)v;
        else if (!strcmp(key, "trace")) c.trace = (int)v;
        else if (!strncmp(key, "zf", 2) && c.overrides < TUNE_MAX_OVERRIDE) {
            int f = 0, a = 0;
            sscanf(key + 2, "%d.%d", &f, &a);
            c.ovr_field[c.overrides] = f;
            c.ovr_arg[c.overrides] = a;
            c.ovr_value[c.overrides] = (int)v;
            c.overrides++;
        } else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    int total = 0, found = 0;
    double all_mse = 0.0, all_solver = 0.0;
    int all_n = 0;
    int within1 = 0, within3 = 0, ngap = 0;
    static double gap[1024];
    for (int s = 0; s < seeds; s++) {
        double solver_db;
        int seed = c.seed + s;
        tune_cfg_t cs = c;
        cs.seed = seed;
        int f = run(&cs, &solver_db);
        double sum_mse = 0.0;
        double sum_solver = 0.0;
        int n_mse = 0;
        /* second half of the data, linear mean over the blocks */
        for (int i = 0; i < rec_count && i < cs.sectors; i++) {
            if (rec[i].data_samples == cs.data_len) {
                double sector_sum = 0.0;
                int sector_n = 0;
                for (int k = rec[i].chunks / 2; k < rec[i].chunks; k++) {
                    sum_mse += pow(10.0, rec[i].chunk_db[k] / 10.0);
                    n_mse++;
                    sector_sum += pow(10.0, rec[i].chunk_db[k] / 10.0);
                    sector_n++;
                }
                if (sector_n) {
                    double db = 10.0 * log10(sector_sum / sector_n) - rec[i].solver_db;
                    sum_solver += pow(10.0, rec[i].solver_db / 10.0) * sector_n;
                    within1 += db <= 1.0;
                    within3 += db <= 3.0;
                    if (ngap < 1024) {
                        gap[ngap++] = db;
                    }
                }
            }
        }
        all_mse += sum_mse;
        all_n += n_mse;
        all_solver += sum_solver;
        if (n_mse) {
            sum_mse = 10.0 * log10(sum_mse / n_mse);
            sum_solver = 10.0 * log10(sum_solver / n_mse);
        }
        printf("RUN ratio %.4f seed %d: %d of %d sectors found sync, solver %.2f dB before the "
               "run and %.2f dB on the scored bits, output %.2f dB\n",
               cs.ratio * (1.0 + cs.offset), seed, f, cs.sectors, solver_db,
               n_mse ? sum_solver : 999.0, n_mse ? sum_mse : 999.0);
        if (ofs_count) {
            double bits = cs.ratio * (1.0 + cs.offset);
            printf("OFS ratio %.4f seed %d mu %d: %ld data cycles%s", bits, seed, mu_of(&cs),
                   ofs_count, ofs_near_limit ? ", near the clamp" : "");
            for (int r = 0; r < cs.readers; r++) {
                double mean = ofs_sum[r] / ofs_count;
                double rms = sqrt(ofs_sq[r] / ofs_count);
                double spread = sqrt(fmax(rms * rms - mean * mean, 0.0));
                printf(" | r%d mean %+.4f rms %.4f sd %.4f worst %.3f sample, rms %.4f bit", r,
                       mean, rms, spread, ofs_worst[r], rms * bits);
            }
            printf("\n");
        }
        total += cs.sectors;
        found += f;
    }
    for (int i = 1; i < ngap; i++) {
        for (int j = i; j > 0 && gap[j - 1] > gap[j]; j--) {
            double t = gap[j];
            gap[j] = gap[j - 1];
            gap[j - 1] = t;
        }
    }
    printf("TOTAL %d of %d, solver %.2f dB, output %.2f dB, within 1 dB %d, within 3 dB %d, "
           "median gap %.2f dB\n",
           found, total, all_n ? 10.0 * log10(all_solver / all_n) : 999.0,
           all_n ? 10.0 * log10(all_mse / all_n) : 999.0,
           within1, within3, ngap ? gap[ngap / 2] : 999.0);
    return 0;
}
