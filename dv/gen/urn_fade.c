/* ============================================================================
 * urn_fade.c
 * A fading anchor's branch on the reference model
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

#define READERS_MAX 3
#define FADING      1
#define BATCH       250
#define SECTORS_MAX 1000
#define DATA_BITS   2048
#define SIR_FIRST   20.0
#define SIR_LAST    0.0
#define REPORT      50

/* ============================================================================
 * Settings and results
 * ============================================================================
 */

typedef struct {
    int readers;
    int sectors;
    int seed;
    int coef_mu_trk;   /* zone's tracking shift, negative for the default */
} fade_cfg_t;

static const double delays[READERS_MAX] = {4.0, 17.3, 38.6};
static const double delay_errors[READERS_MAX] = {0.25, 0.0, -0.31};

static fade_cfg_t cfg;
static uint8_t synced[SECTORS_MAX];
static int closed;

static double sir_of(int i)
{
    return SIR_FIRST + (SIR_LAST - SIR_FIRST) * i / (cfg.sectors > 1 ? cfg.sectors - 1 : 1);
}

/* ============================================================================
 * Channel: the anchorfade test's readers, the fading one at the given SIR
 * ============================================================================
 */

static void *make_channel(int seed, double sir, int silent)
{
    urn_run_channel_t ch;
    urn_run_channel(&ch, 0.70, delays);
    ch.centre[FADING] = 0.95;
    ch.side[FADING] = 0.95;
    void *g = urn_run_gen(cfg.readers, seed, &ch);
    urn_gen_set_reader_sir(g, FADING, sir);
    urn_gen_set_reader_pw50(g, FADING, 1.0);
    if (silent) {
        urn_gen_set_dead(g, FADING, 0, URN_GEN_NO_SIGNAL);
    }
    return g;
}

static void *next_channel(void *ctx, int batch)
{
    (void)ctx;
    return make_channel(cfg.seed + batch, sir_of(batch * BATCH), 0);
}

/* the fading reader first in the zone entry, the others after it */
static void rank_fading(void *ctx, int zone)
{
    int rank = 1;
    (void)ctx;
    for (int r = 0; r < cfg.readers; r++) {
        urn_prog_zone_field(zone, URN_PROG_ZF_READER_RANK, r, r == FADING ? 0 : rank++);
    }
    if (cfg.coef_mu_trk >= 0) {
        urn_prog_zone_field(zone, URN_PROG_ZF_COEF_MU_TRK, 0, cfg.coef_mu_trk);
    }
}

/* ============================================================================
 * Sectors
 * ============================================================================
 */

static void take_beat(void *ctx, urn_run_t *run, int64_t tdata, int tkeep, int tuser, int tlast)
{
    (void)ctx;
    (void)run;
    (void)tdata;
    (void)tkeep;
    if ((tuser & 2) && closed < SECTORS_MAX) {
        synced[closed] = 1;
    }
    closed += tlast;
}

/* energy of the fading branch over that of the others, live and solved */
static double branch_ratio(void *model, void *gen, int solved)
{
    double fading = 0.0, others = 0.0;
    for (int r = 0; r < cfg.readers; r++) {
        for (int t = 0; t < URN_GEN_FIR_TAPS; t++) {
            double c = solved ? urn_gen_solve_coef(gen, r, t)
                              : (double)urn_model_probe(model, URN_PROBE_COEF | (r << 8) |
                                                                   (t << 12));
            if (r == FADING) {
                fading += c * c;
            } else {
                others += c * c;
            }
        }
    }
    return others > 0.0 ? fading / others : 0.0;
}

/* Near the end of each sector's data: the live branch ratio against the
 * solver's at the same SIR, then the next sector's SIR. */
static void check_sector(void *ctx, urn_run_t *run, int sector, int gen_sector, int batch_last)
{
    (void)ctx;
    (void)gen_sector;
    (void)batch_last;
    if (sector == 0) {
        printf("urn_tdmr%d model, reader %d fading from %.0f dB to %.0f dB over %d sectors, "
               "coef_mu_trk %d\n",
               cfg.readers, FADING, SIR_FIRST, SIR_LAST, cfg.sectors,
               urn_prog_zone_value(1, URN_PROG_ZF_COEF_MU_TRK, 0));
        printf("%6s %8s %10s %10s %10s %10s\n", "Sector", "SIR dB", "Branch", "Solved",
               "MMSE dB", "Alone dB");
    }
    if (sector % REPORT == 0 || sector == cfg.sectors - 1) {
        double sir = sir_of(sector);
        void *with = make_channel(cfg.seed, sir, 0);
        void *without = make_channel(cfg.seed, sir, 1);
        double mmse = urn_gen_solve(with, URN_GEN_FIR_TAPS, 3, 6000);
        double solved = branch_ratio(NULL, with, 1);
        double alone = urn_gen_solve(without, URN_GEN_FIR_TAPS, 3, 6000);
        printf("%6d %8.2f %10.4f %10.4f %10.2f %10.2f\n", sector, sir,
               branch_ratio(run->model, NULL, 0), solved, 10.0 * log10(mmse),
               10.0 * log10(alone));
        urn_gen_free(with);
        urn_gen_free(without);
    }
    if (sector + 1 < cfg.sectors) {
        urn_gen_set_reader_sir(run->gen, FADING, sir_of(sector + 1));
    }
}

/* ============================================================================
 * Command line: key=value pairs
 * ============================================================================
 */

int main(int argc, char **argv)
{
    cfg.readers = 2;
    cfg.sectors = 500;
    cfg.seed = 472;
    cfg.coef_mu_trk = -1;
    for (int i = 1; i < argc; i++) {
        char key[32];
        double v;
        if (sscanf(argv[i], "%31[^=]=%lf", key, &v) != 2) {
            fprintf(stderr, "bad argument %s\n", argv[i]);
            return 2;
        }
        if (!strcmp(key, "readers")) cfg.readers = (int)v;
        else if (!strcmp(key, "sectors")) cfg.sectors = (int)v;
        else if (!strcmp(key, "seed")) cfg.seed = (int)v;
        else if (!strcmp(key, "coef_mu_trk")) cfg.coef_mu_trk = (int)v;
        else {
            fprintf(stderr, "unknown key %s\n", key);
            return 2;
        }
    }
    if (cfg.readers < 2 || cfg.readers > READERS_MAX || cfg.sectors < 2 ||
        cfg.sectors > SECTORS_MAX) {
        fprintf(stderr, "bad settings\n");
        return 2;
    }

    /* zone and presets from the solver at the first SIR */
    void *g = make_channel(cfg.seed, sir_of(0), 0);
    urn_gen_solve(g, URN_GEN_FIR_TAPS, 3, 6000);
    urn_run_t rn;
    urn_run_init(&rn, cfg.readers, g, NULL);
    rn.zone_in = 1;
    rn.on_beat = take_beat;
    urn_run_zone_t z = {
        .preamble_len = 160, .sync_tol = 2, .sync_window = 64, .data_len = DATA_BITS,
        .zone = 1, .preset = 1, .ratio = 0.70, .solved = 1, .clear_sticky = 1,
        .fields = rank_fading
    };
    for (int r = 0; r < READERS_MAX; r++) {
        z.delay[r] = delays[r] + delay_errors[r];
    }
    urn_run_plan_t plan = {
        .sectors = cfg.sectors, .batch = BATCH, .lead_bits = 16, .preamble_len = 160,
        .data_len = DATA_BITS, .first_gap = 200, .gap_beats = 40, .check_bits = 160,
        .tail_beats = 100, .drain = 2000, .next_gen = next_channel, .sector = check_sector
    };

    urn_run_go(&rn, &z, &plan);
    urn_run_free(&rn);

    int lost = 0;
    for (int s = 0; s < closed && s < cfg.sectors; s++) {
        if (!synced[s]) {
            printf("sector %d at %.2f dB found no sync\n", s, sir_of(s));
            lost++;
        }
    }
    printf("%d of %d sectors closed, %d without sync\n", closed, cfg.sectors, lost);
    return closed == cfg.sectors ? 0 : 1;
}
