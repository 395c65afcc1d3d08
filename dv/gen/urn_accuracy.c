/* ============================================================================
 * urn_accuracy.c
 * Accuracy test settings on the reference model alone
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_run.h"

#define DATA_BITS    8192
#define MAX_BEATS    16384
#define TAPS         16
#define TARGET_LEN   3
#define LIMIT_DB     0.5
#define SEEDS        3
#define RATES        3
#define SKEWS        5

static const double rates[RATES] = {0.40, 0.70, 0.97};
static const double skews[SKEWS][3] = {
    {0.0, 0.0, 0.0}, {0.0, 6.3, 12.7}, {0.0, 18.4, 35.1}, {0.0, 31.6, 9.2}, {0.0, 47.5, 24.8}
};

typedef struct {
    int    readers;
    int    seed;
    int    rate;
    int    skew;
} setting_t;

typedef struct {
    int    locked;
    double mmse_db;
    double output_db;
    int    lag;
} result_t;

/* Output MSE over the second half of the data against the preset's target on
 * the written bits, after a least-squares gain at the best lag, relative to a
 * main tap of 1. The testbench scores the sector the same way. */
static double output_mse(const urn_run_t *run, const double *target, int *lag_out)
{
    void *g = run->gen;
    const urn_run_sec_t *sc = &run->sec[0];
    int64_t bit0 = urn_gen_sector_bit(g, run->gs[0], URN_GEN_SEC_DATA) + DATA_BITS / 2;
    const int8_t *o = run->stream + sc->first_sample + sc->data_first + DATA_BITS / 2;
    double power = 0.0, best = 1.0e30;
    for (int j = 0; j < TARGET_LEN; j++) {
        power += target[j] * target[j];
    }
    for (int lag = -4; lag <= 24; lag++) {
        double oo = 0.0, oy = 0.0, yy = 0.0;
        for (int k = 0; k < DATA_BITS / 2; k++) {
            double y = 0.0;
            for (int j = 0; j < TARGET_LEN; j++) {
                y += target[j] * (urn_gen_bit(g, bit0 + k - lag - j) ? 1.0 : -1.0);
            }
            oo += (double)o[k] * o[k];
            oy += (double)o[k] * y;
            yy += y * y;
        }
        if (yy > 0.0 && oy > 0.0) {
            double gain = oy / yy;
            double mse = (oo - gain * oy) / (gain * gain * yy);
            if (mse < best) {
                best = mse;
                *lag_out = lag;
            }
        }
    }
    return best * power;
}

/* The channel, zone and generator seed of the accuracy test's setting,
 * including the seed's offset of the testbench. */
static result_t run_setting(const setting_t *s)
{
    result_t res = {0, 0.0, 0.0, 0};
    int zone = 1 + SKEWS * s->rate + s->skew;
    double target[TARGET_LEN];
    urn_run_channel_t ch;
    urn_run_t rn;

    urn_run_channel(&ch, rates[s->rate], skews[s->skew]);
    urn_run_init(&rn, s->readers, urn_run_gen(s->readers, 131 + zone + 7919 * (s->seed - 1), &ch),
                 NULL);
    rn.zone_in = zone;
    rn.record = URN_RUN_REC_STREAM;
    urn_run_zone_t z = {
        .preamble_len = 160, .sync_tol = 2, .sync_window = 64, .data_len = DATA_BITS,
        .zone = zone, .preset = zone % 4, .ratio = rates[s->rate]
    };
    for (int r = 0; r < s->readers; r++) {
        z.delay[r] = skews[s->skew][r];
    }
    urn_run_plan_t plan = {
        .sectors = 1, .lead_bits = 16, .preamble_len = 160, .data_len = DATA_BITS,
        .tail_beats = 400, .beat_limit = MAX_BEATS - 1, .drain = 2000
    };
    urn_run_go(&rn, &z, &plan);
    for (int j = 0; j < TARGET_LEN; j++) {
        target[j] = urn_gen_solve_target(rn.gen, j);
    }

    const urn_run_sec_t *sc = &rn.sec[0];
    res.locked = sc->sync_found && sc->closed && sc->data_samples == DATA_BITS;
    res.mmse_db = 10.0 * log10(urn_gen_solve_sector(rn.gen, rn.gs[0], TAPS, TARGET_LEN));
    if (res.locked) {
        res.output_db = 10.0 * log10(output_mse(&rn, target, &res.lag));
    }
    urn_run_free(&rn);
    return res;
}

/* ============================================================================
 * Main: every seed and reader count, or the one given
 * ============================================================================
 */

int main(int argc, char **argv)
{
    int seed_lo = 1, seed_hi = SEEDS;
    int builds[2] = {3, 2}, nbuilds = 2;
    int failures = 0;
    double gap[2][SEEDS][RATES][SKEWS];

    if (argc > 1) {
        seed_lo = seed_hi = atoi(argv[1]);
    }
    if (argc > 2) {
        builds[0] = atoi(argv[2]);
        nbuilds = 1;
    }
    if (seed_lo < 1 || seed_hi > SEEDS || (builds[0] != 2 && builds[0] != 3)) {
        fprintf(stderr, "usage: urn_accuracy [seed 1 to %d [readers 2 or 3]]\n", SEEDS);
        return 2;
    }

    for (int b = 0; b < nbuilds; b++) {
        for (int seed = seed_lo; seed <= seed_hi; seed++) {
            for (int i = 0; i < RATES; i++) {
                for (int j = 0; j < SKEWS; j++) {
                    setting_t s = {builds[b], seed, i, j};
                    result_t res = run_setting(&s);
                    double d = res.output_db - res.mmse_db;
                    int ok = res.locked && d <= LIMIT_DB;
                    gap[b][seed - 1][i][j] = res.locked ? d : 99.0;
                    printf("%s urn_tdmr%d seed %d rate %2.0f%% skew %d: solver %.2f dB, output "
                           "%.2f dB, gap %.2f dB%s\n", ok ? "ok  " : "FAIL", builds[b], seed,
                           100.0 * rates[i], j, res.mmse_db, res.output_db, d,
                           res.locked ? "" : ", lock or sample count lost");
                    failures += !ok;
                }
            }
        }
    }

    /* gap table, one column per build and seed */
    printf("     gap in dB, second half of %d data bits\n     rate  skew", DATA_BITS);
    for (int b = 0; b < nbuilds; b++) {
        for (int seed = seed_lo; seed <= seed_hi; seed++) {
            printf("  r%d/s%d", builds[b], seed);
        }
    }
    printf("\n");
    for (int i = 0; i < RATES; i++) {
        for (int j = 0; j < SKEWS; j++) {
            double skew = fmax(skews[j][1], skews[j][2]);
            printf("     %3.0f%%  %4.1f", 100.0 * rates[i], skew);
            for (int b = 0; b < nbuilds; b++) {
                for (int seed = seed_lo; seed <= seed_hi; seed++) {
                    printf("  %5.2f", gap[b][seed - 1][i][j]);
                }
            }
            printf("\n");
        }
    }
    printf("%s urn_accuracy: %d failures\n", failures ? "FAIL" : "PASS", failures);
    return failures ? 1 : 0;
}
