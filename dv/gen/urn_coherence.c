/* ============================================================================
 * urn_coherence.c
 * Short-phasor coherence of readers on the reference model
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
#include "urn_m_int.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

#define RUN_READERS_MAX 3
#define PREAMBLE_LEN    160
#define LEAD_BITS       16
#define NO_SIR          (-99.0)
#ifndef SHOW_LIMIT
#define SHOW_LIMIT      12
#endif
#define TWO_PI          6.283185307179586
#define RATIO_STEPS     10

enum { CH_STANDARD = 0, CH_SIR_READER1 = 1, CH_SIR_READER0 = 2, CH_ANCHOR = 3 };

static const char *channel_name[] = {
    "standard channel (70%)",
    "mixed case 2 (70%, reader 1 at 0 dB)",
    "mixed case 3 (40%, reader 0 at 0 dB)",
    "anchor channel (70%, reader 1 1.5 dB above)"
};

/* ============================================================================
 * Settings and results
 * ============================================================================
 */

typedef struct {
    int    channel;
    int    readers;
    int    seed;
    int    sectors;
    int    batch;
    int    preset_each;
    int    oracle;
    int    data_len;
    int    verbose;
    double ratio;
    double sigma;
    double period_bias;
    double rate_offset;
    double delay[RUN_READERS_MAX];
    double delay_error[RUN_READERS_MAX];
    double centre[RUN_READERS_MAX];
    double sir[RUN_READERS_MAX];
} run_cfg_t;

/* one acquisition as the model formed it */
typedef struct {
    int      valid;
    int      anchor;
    int      clean[RUN_READERS_MAX];
    double   mag[RUN_READERS_MAX];
    double   coherence[RUN_READERS_MAX];
    double   short_ratio[RUN_READERS_MAX];
    int      coherent[RUN_READERS_MAX];
    double   ofs_error[RUN_READERS_MAX];
    double   period_error;
} acq_t;

typedef struct {
    int    started;
    int    synced;
    int    sync;
    int    no_sync;
    int    no_load;
    int    anchor_count[RUN_READERS_MAX];
    int    anchor_fail[RUN_READERS_MAX];
    double ofs_sq[2][RUN_READERS_MAX];
    double ofs_worst[2][RUN_READERS_MAX];
    int    ofs_n[2][RUN_READERS_MAX];
    double per_sq[2];
    double per_worst[2];
    int    per_n[2];
    double coh_min[2][RUN_READERS_MAX];
    double coh_sum[2][RUN_READERS_MAX];
    int    passed[RUN_READERS_MAX];
    int    tested;
    int    above[RUN_READERS_MAX][RATIO_STEPS];
    double ratio_min[RUN_READERS_MAX];
    int    shown;
} run_result_t;

#define FREQ_WAYS 5

static const char *freq_way[FREQ_WAYS] = {
    "power-weighted sum of every member (as built)",
    "members with coherence of at least 0.99",
    "every member at unit weight",
    "the most coherent member alone",
    "unit weight over 1 - coherence"
};

/* phase statistics per reader pair and frequency variants, in floating point */
typedef struct {
    double pair_sq[2][RUN_READERS_MAX][RUN_READERS_MAX];
    double rate_sq[FREQ_WAYS];
    int    n;
} study_t;

static run_result_t res;
static study_t      study;
static acq_t        acq;
static void        *gen_now;
static run_cfg_t    cfg_now;

/* ============================================================================
 * Acquisition readout at the load
 * ============================================================================
 */

static double mag_of(int64_t i, int64_t q)
{
    return sqrt((double)i * (double)i + (double)q * (double)q);
}

/* Re(sum s[m] s*[m-1]) / sum |s[m]|^2 over the periods of the coherence test */
static double short_ratio(const urn_align_t *a, int r)
{
    double dot = 0.0, energy = 0.0, pi = 0.0, pq = 0.0;
    for (int m = 0; m < PERIODS_N; m++) {
        double ni, nq;
        if (a->period_end[m] < 0 || a->period_end[m] >= (int32_t)a->last) {
            break;
        }
        ni = (double)(a->period_i[r][m] >> 6);
        nq = (double)(a->period_q[r][m] >> 6);
        dot += ni * pi + nq * pq;
        energy += ni * ni + nq * nq;
        pi = ni;
        pq = nq;
    }
    return energy > 0.0 ? dot / energy : 0.0;
}

static void take_acq(urn_model_t *mm)
{
    const urn_align_t *a = &mm->s.align;
    const run_cfg_t *c = &cfg_now;
    int p = a->anchor_est;
    double true_period = 4194304.0 / (c->ratio * (1.0 + c->rate_offset));

    memset(&acq, 0, sizeof(acq));
    acq.valid = 1;
    acq.anchor = p;
    for (int r = 0; r < c->readers; r++) {
        int64_t i_sum = 0, q_sum = 0;
        double parts = 0.0;
        for (int k = 0; k < SUBWIN_N; k++) {
            i_sum += a->acc_i[r][k];
            q_sum += a->acc_q[r][k];
            parts += mag_of(a->acc_i[r][k], a->acc_q[r][k]);
        }
        acq.mag[r] = mag_of(i_sum, q_sum);
        acq.coherence[r] = parts > 0.0 ? acq.mag[r] / parts : 0.0;
        acq.clean[r] = !a->not_member[r] && !a->not_clean[r];
        acq.coherent[r] = a->coherent[r];
        acq.short_ratio[r] = short_ratio(a, r);
    }
    for (int r = 0; r < c->readers; r++) {
        double truth = urn_gen_delay(gen_now, r) - urn_gen_delay(gen_now, p);
        double got = (a->ofs[r] - a->ofs[p]) / 4096.0;
        acq.ofs_error[r] = (got - truth) * c->ratio * (1.0 + c->rate_offset);
    }
    acq.period_error = (a->acq_period - true_period) / true_period;

    /* phases less the true delays, whole window and last sub-window, in bits */
    {
        double ph[2][RUN_READERS_MAX];
        for (int r = 0; r < c->readers; r++) {
            int64_t i_sum = a->acc_i[r][0] + a->acc_i[r][1] + a->acc_i[r][2];
            int64_t q_sum = a->acc_q[r][0] + a->acc_q[r][1] + a->acc_q[r][2];
            double d = urn_gen_delay(gen_now, r) * c->ratio * (1.0 + c->rate_offset) / 4.0;
            ph[0][r] = atan2((double)q_sum, (double)i_sum) / TWO_PI - d;
            ph[1][r] = atan2((double)a->acc_q[r][2], (double)a->acc_i[r][2]) / TWO_PI - d;
        }
        for (int w = 0; w < 2; w++) {
            for (int q = 0; q < c->readers; q++) {
                for (int r = q + 1; r < c->readers; r++) {
                    double e = ph[w][r] - ph[w][q];
                    e = 4.0 * (e - floor(e + 0.5));
                    study.pair_sq[w][q][r] += e * e;
                }
            }
        }
    }

    /* rate error of each way of forming the frequency sum */
    {
        double sr[RUN_READERS_MAX], si[RUN_READERS_MAX], m[RUN_READERS_MAX];
        int best = 0, any = 0;
        for (int r = 0; r < c->readers; r++) {
            sr[r] = si[r] = 0.0;
            for (int k = 1; k < SUBWIN_N; k++) {
                double ar = (double)a->acc_i[r][k], ai = (double)a->acc_q[r][k];
                double br = (double)a->acc_i[r][k - 1], bi = (double)a->acc_q[r][k - 1];
                sr[r] += ar * br + ai * bi;
                si[r] += ai * br - ar * bi;
            }
            m[r] = sqrt(sr[r] * sr[r] + si[r] * si[r]) + 1e-9;
            if (acq.coherence[r] > acq.coherence[best]) {
                best = r;
            }
            any |= acq.coherence[r] >= 0.99;
        }
        for (int way = 0; way < FREQ_WAYS; way++) {
            double xr = 0.0, xi = 0.0;
            for (int r = 0; r < c->readers; r++) {
                double w = 1.0;
                if (a->not_member[r]) {
                    continue;
                }
                switch (way) {
                case 1: w = acq.coherence[r] >= 0.99 || !any ? 1.0 : 0.0; break;
                case 2: w = 1.0 / m[r]; break;
                case 3: w = r == best ? 1.0 : 0.0; break;
                case 4: w = 1.0 / (m[r] * (1.0 - acq.coherence[r] + 1e-3)); break;
                default: break;
                }
                xr += w * sr[r];
                xi += w * si[r];
            }
            double e = atan2(xi, xr) / TWO_PI / 6.75 - c->rate_offset;
            study.rate_sq[way] += e * e;
        }
        study.n++;
    }

}

/* Oracle: the offsets of the load replaced by the true delays from the anchor
 * reader, to tell offset errors from the rest */
static void oracle_offsets(urn_model_t *mm)
{
    urn_align_t *a = &mm->s.align;
    int p = a->anchor_est;
    for (int r = 0; r < cfg_now.readers; r++) {
        if (r == p) {
            continue;
        }
        double d = a->ofs[p] / 4096.0 + urn_gen_delay(gen_now, r) - urn_gen_delay(gen_now, p);
        a->ofs[r] = (int32_t)lround(d * 4096.0);
    }
}

/* ============================================================================
 * Model stepping
 * ============================================================================
 */

static void close_sector(void)
{
    int ok = res.synced;
    int idx = ok ? 0 : 1;
    if (!acq.valid) {
        res.no_load++;
    } else {
        res.anchor_count[acq.anchor]++;
        res.anchor_fail[acq.anchor] += !ok;
        for (int r = 0; r < cfg_now.readers; r++) {
            double e = fabs(acq.ofs_error[r]);
            if (r != acq.anchor) {
                res.ofs_sq[idx][r] += e * e;
                res.ofs_n[idx][r]++;
                res.ofs_worst[idx][r] = e > res.ofs_worst[idx][r] ? e : res.ofs_worst[idx][r];
            }
            res.coh_sum[idx][r] += acq.coherence[r];
            res.passed[r] += acq.coherent[r];
            for (int t = 0; t < RATIO_STEPS; t++) {
                res.above[r][t] += acq.short_ratio[r] >= 0.6 + 0.025 * t;
            }
            if (res.tested == 0 || acq.short_ratio[r] < res.ratio_min[r]) {
                res.ratio_min[r] = acq.short_ratio[r];
            }
            if (res.per_n[idx] == 0 || acq.coherence[r] < res.coh_min[idx][r]) {
                res.coh_min[idx][r] = acq.coherence[r];
            }
        }
        res.tested++;
        res.per_sq[idx] += acq.period_error * acq.period_error;
        res.per_worst[idx] = fabs(acq.period_error) > res.per_worst[idx] ? fabs(acq.period_error)
                                                                        : res.per_worst[idx];
        res.per_n[idx]++;
    }
    if (!ok) {
        res.no_sync++;
    }
    if (cfg_now.verbose || (!ok && res.shown < SHOW_LIMIT)) {
        res.shown += !ok;
        printf("  sector %4d %s: anchor %d, mag", res.started - 1, ok ? "sync   " : "NO SYNC",
               acq.anchor);
        for (int r = 0; r < cfg_now.readers; r++) {
            printf(" %7.0f", acq.mag[r]);
        }
        printf(", coherence");
        for (int r = 0; r < cfg_now.readers; r++) {
            printf(" %.3f", acq.coherence[r]);
        }
        printf(", offset error");
        for (int r = 0; r < cfg_now.readers; r++) {
            printf(" %+.3f", acq.ofs_error[r]);
        }
        printf(" bit, period %+.3f%%\n", 100.0 * acq.period_error);
    }
    acq.valid = 0;
}

static void watch_acq(void *ctx, urn_run_t *run, int traffic)
{
    urn_model_t *mm = (urn_model_t *)run->model;
    (void)ctx;
    (void)traffic;
    /* the cycle that writes the acquisition offsets, one ahead of the load */
    if (mm->s.align.steps_on && !mm->p.align.steps_on && mm->s.align.est_vld) {
        take_acq(mm);
        if (cfg_now.oracle & 1) {
            oracle_offsets(mm);
        }
        if (cfg_now.oracle & 2) {
            mm->s.align.acq_period =
                (uint32_t)lround(4194304.0 / (cfg_now.ratio * (1.0 + cfg_now.rate_offset)) *
                                 (1.0 + cfg_now.period_bias));
        }
    }
}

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
        close_sector();
    }
}

/* ============================================================================
 * Channels: the standard readers of the top-level tests, the mixed cases at
 * 0 dB and the anchor run's readers
 * ============================================================================
 */

static void *make_channel(const run_cfg_t *c, int seed)
{
    urn_run_channel_t ch;
    urn_run_channel(&ch, c->ratio * (1.0 + c->rate_offset), c->delay);
    ch.sigma = c->sigma;
    for (int r = 0; r < c->readers; r++) {
        /* the anchor run keeps its side tracks at full weight */
        ch.centre[r] = c->centre[r];
        ch.side[r] = c->channel == CH_ANCHOR ? 1.0 : c->centre[r];
    }
    void *g = urn_run_gen(c->readers, seed, &ch);
    for (int r = 0; r < c->readers; r++) {
        if (c->sir[r] != NO_SIR) {
            urn_gen_set_reader_sir(g, r, c->sir[r]);
        }
    }
    return g;
}

static void channel_defaults(run_cfg_t *c)
{
    static const double delays[4][3] = {
        {0.0, 13.4, 29.8}, {0.0, 22.6, 41.1}, {0.0, 6.5, 18.3}, {4.0, 17.3, 38.6}
    };
    static const double sirs[4][3] = {
        {NO_SIR, NO_SIR, NO_SIR}, {10.0, 0.0, 10.0}, {0.0, 10.0, 10.0}, {NO_SIR, NO_SIR, NO_SIR}
    };
    c->ratio = c->channel == CH_SIR_READER0 ? 0.40 : 0.70;
    for (int r = 0; r < RUN_READERS_MAX; r++) {
        c->delay[r] = delays[c->channel][r];
        c->sir[r] = sirs[c->channel][r];
        c->centre[r] = 1.0 - 0.05 * r;
        if (c->channel == CH_ANCHOR) {
            c->centre[r] = r == 1 ? 1.0 : pow(10.0, -1.5 / 20.0);
        }
    }
}

/* random zone delay errors of up to 0.4 sample, none on reader 0 */
static void draw_errors(run_cfg_t *c, unsigned *state)
{
    for (int r = 0; r < RUN_READERS_MAX; r++) {
        *state = *state * 1103515245u + 12345u;
        c->delay_error[r] = r == 0 ? 0.0 : 0.4 * ((double)((*state >> 8) % 201) / 100.0 - 1.0);
    }
    if (c->channel == CH_ANCHOR) {
        c->delay_error[0] = 0.31;
        c->delay_error[1] = 0.0;
        c->delay_error[2] = -0.27;
    }
}

/* ============================================================================
 * One run
 * ============================================================================
 */

typedef struct {
    run_cfg_t *c;
    unsigned   draw;
    double     mse_sum;
    int        solves;
} sir_run_t;

static void *next_channel(void *ctx, int batch)
{
    sir_run_t *sr = (sir_run_t *)ctx;
    gen_now = make_channel(sr->c, sr->c->seed + 7919 * batch);
    return gen_now;
}

/* Every batch enters a new zone with fresh delay errors, so its first sector
 * loads the presets as the first sector of a zone does. */
static void start_batch(void *ctx, urn_run_t *run, int batch)
{
    sir_run_t *sr = (sir_run_t *)ctx;
    run_cfg_t *c = sr->c;
    if (batch > 0) {
        if (c->channel != CH_ANCHOR) {
            draw_errors(c, &sr->draw);
        }
        cfg_now = *c;
    }
    if (batch > 0 && c->channel == CH_ANCHOR) {
        return;
    }
    urn_run_zone_t z = {.zone = 1 + (batch & 1), .ratio = c->ratio};
    z.preset = z.zone;
    for (int r = 0; r < c->readers; r++) {
        z.delay[r] = c->delay[r] + c->delay_error[r];
    }
    sr->mse_sum += urn_run_zone(run, &z);
    sr->solves++;
    urn_prog_commit();
    urn_run_flush(run, 0);
    run->zone_in = z.zone;
    urn_run_idle(run, URN_RUN_SETTLE);
}

static void sector_done(void *ctx, urn_run_t *run, int sector, int gen_sector, int batch_last)
{
    sir_run_t *sr = (sir_run_t *)ctx;
    (void)sector;
    (void)gen_sector;
    if (sr->c->preset_each && !batch_last) {
        urn_prog_cmd(0, 0, 1, 0, 0);
        urn_run_flush(run, 1);
    }
}

static void end_batch(void *ctx, urn_run_t *run, int done)
{
    sir_run_t *sr = (sir_run_t *)ctx;
    if (sr->c->verbose <= 1) {
        return;
    }
    printf("  after sector %d: FIR centre", done - 1);
    for (int r = 0; r < sr->c->readers; r++) {
        double num = 0.0, den = 0.0;
        for (int t = 0; t < URN_GEN_FIR_TAPS; t++) {
            double v = (double)urn_model_probe(run->model, URN_PROBE_COEF | (r << 8) | (t << 12));
            num += t * v * v;
            den += v * v;
        }
        printf(" %.3f", den > 0.0 ? num / den : 0.0);
    }
    printf(" taps, target");
    for (int t = 0; t < URN_GEN_TARGET_TAPS; t++) {
        printf(" %lld", (long long)urn_model_probe(run->model, URN_PROBE_TARGET | (t << 12)));
    }
    printf("\n");
}

static int run(run_cfg_t *c)
{
    sir_run_t sr = {c, (unsigned)c->seed * 2654435761u + 1u, 0.0, 0};
    urn_run_t r;

    memset(&res, 0, sizeof(res));
    memset(&study, 0, sizeof(study));
    memset(&acq, 0, sizeof(acq));
    draw_errors(c, &sr.draw);
    cfg_now = *c;
    gen_now = make_channel(c, c->seed);
    urn_run_init(&r, c->readers, gen_now, &sr);
    r.zone_in = 1;
    r.on_cycle = watch_acq;
    r.on_beat = take_beat;

    /* the format alone, each batch programs a zone of its own */
    urn_run_zone_t fmt = {
        .preamble_len = PREAMBLE_LEN, .sync_tol = 2, .sync_window = 64, .data_len = c->data_len,
        .format_only = 1
    };
    urn_run_plan_t plan = {
        .sectors = c->sectors, .batch = c->batch, .lead_bits = LEAD_BITS,
        .preamble_len = PREAMBLE_LEN, .data_len = c->data_len, .first_gap = 200, .gap = 300,
        .check_beats = 2, .tail_beats = 100, .drain = 2000, .next_gen = next_channel,
        .batch_start = start_batch, .sector = sector_done, .batch_end = end_batch
    };
    urn_run_go(&r, &fmt, &plan);
    urn_run_free(&r);
    printf("SIR solver MMSE %.2f dB (mean over %d zones)\n", 10.0 * log10(sr.mse_sum / sr.solves),
           sr.solves);
    return res.no_sync;
}

/* ============================================================================
 * Report
 * ============================================================================
 */

static void report(const run_cfg_t *c, double secs)
{
    static const char *kind[2] = {"with sync", "without sync"};
    printf("SIR urn_tdmr%d model, %s, %d sectors of %d data bits, presets %s, oracle %d\n",
           c->readers, channel_name[c->channel], c->sectors, c->data_len,
           c->preset_each ? "on every sector" : "on the first sector of a zone", c->oracle);
    printf("SIR sync found in %d of %d started, no sync %d (%.2f%%), no load %d\n", res.sync,
           res.started, res.no_sync, res.started ? 100.0 * res.no_sync / res.started : 0.0,
           res.no_load);
    for (int r = 0; r < c->readers; r++) {
        printf("SIR anchor %d in %d sectors, %d of them without sync\n", r, res.anchor_count[r],
               res.anchor_fail[r]);
    }
    for (int r = 0; r < c->readers; r++) {
        printf("SIR reader %d coherent in %d of %d loads, short-phasor ratio least %.3f, "
               "share at or above 0.600 to 0.825:", r, res.passed[r], res.tested, res.ratio_min[r]);
        for (int t = 0; t < RATIO_STEPS; t++) {
            printf(" %.3f", res.tested ? (double)res.above[r][t] / res.tested : 0.0);
        }
        printf("\n");
    }
    for (int k = 0; k < 2; k++) {
        if (res.per_n[k] == 0) {
            continue;
        }
        printf("SIR %-12s period error %.3f%% RMS, %.3f%% worst over %d\n", kind[k],
               100.0 * sqrt(res.per_sq[k] / res.per_n[k]), 100.0 * res.per_worst[k],
               res.per_n[k]);
        for (int r = 0; r < c->readers; r++) {
            printf("SIR %-12s reader %d offset error %.4f bit RMS, %.4f worst (%d), "
                   "coherence mean %.3f, least %.3f\n",
                   kind[k], r,
                   res.ofs_n[k][r] ? sqrt(res.ofs_sq[k][r] / res.ofs_n[k][r]) : 0.0,
                   res.ofs_worst[k][r], res.ofs_n[k][r], res.coh_sum[k][r] / res.per_n[k],
                   res.coh_min[k][r]);
        }
    }
    for (int w = 0; w < 2; w++) {
        for (int q = 0; q < c->readers; q++) {
            for (int r = q + 1; r < c->readers; r++) {
                printf("SIR phase of readers %d-%d less the true delays, %s: %.4f bit RMS\n", q, r,
                       w ? "last sub-window" : "whole window",
                       sqrt(study.pair_sq[w][q][r] / study.n));
            }
        }
        if (c->readers == 3) {
            for (int r = 0; r < 3; r++) {
                int q = (r + 1) % 3, t = (r + 2) % 3;
                double v_rq = study.pair_sq[w][r < q ? r : q][r < q ? q : r];
                double v_rt = study.pair_sq[w][r < t ? r : t][r < t ? t : r];
                double v_qt = study.pair_sq[w][q < t ? q : t][q < t ? t : q];
                double v = (v_rq + v_rt - v_qt) / 2.0 / study.n;
                printf("SIR reader %d phase error alone, %s: %.4f bit RMS\n", r,
                       w ? "last sub-window" : "whole window", v > 0 ? sqrt(v) : 0.0);
            }
        }
    }
    for (int way = 0; way < FREQ_WAYS; way++) {
        printf("SIR rate error %.3f%% RMS with %s\n", 100.0 * sqrt(study.rate_sq[way] / study.n),
               freq_way[way]);
    }
    printf("SIR done in %.1f s\n", secs);
}

/* ============================================================================
 * Command line: key=value pairs
 * ============================================================================
 */

int main(int argc, char **argv)
{
    run_cfg_t c;
    double rate = 0.0;
    memset(&c, 0, sizeof(c));
    c.channel = CH_SIR_READER1;
    c.readers = 3;
    c.seed = 401;
    c.sectors = 1000;
    c.batch = 20;
    c.preset_each = 1;
    c.data_len = 256;
    c.sigma = 0.8;
    for (int i = 1; i < argc; i++) {
        char key[64];
        double v;
        if (sscanf(argv[i], "%63[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "channel")) c.channel = (int)v;
        else if (!strcmp(key, "readers")) c.readers = (int)v;
        else if (!strcmp(key, "seed")) c.seed = (int)v;
        else if (!strcmp(key, "sectors")) c.sectors = (int)v;
        else if (!strcmp(key, "batch")) c.batch = (int)v;
        else if (!strcmp(key, "preset")) c.preset_each = (int)v;
        else if (!strcmp(key, "oracle")) c.oracle = (int)v;
        else if (!strcmp(key, "data")) c.data_len = (int)v;
        else if (!strcmp(key, "verbose")) c.verbose = (int)v;
        else if (!strcmp(key, "sigma")) c.sigma = v;
        else if (!strcmp(key, "period")) c.period_bias = v / 100.0;
        else if (!strcmp(key, "offset")) c.rate_offset = v / 100.0;
        else if (!strcmp(key, "rate")) rate = v / 100.0;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (c.readers < 2 || c.readers > RUN_READERS_MAX || c.channel < 0 || c.channel > 3 ||
        c.batch < 1 || c.batch > URN_GEN_MAX_SECTORS) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }
    channel_defaults(&c);
    if (rate > 0.0) {
        c.ratio = rate;
    }

    clock_t t0 = clock();
    run(&c);
    report(&c, (double)(clock() - t0) / CLOCKS_PER_SEC);
    return 0;
}
