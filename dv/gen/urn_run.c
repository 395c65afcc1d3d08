/* ============================================================================
 * urn_run.c
 * Reference model runs on the readback generator
 * ============================================================================
 */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "urn_gen.h"
#include "urn_model.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

/* ============================================================================
 * Stepping
 * ============================================================================
 */

void urn_run_init(urn_run_t *run, int readers, void *gen, void *ctx)
{
    memset(run, 0, sizeof(*run));
    run->model = urn_model_create(readers);
    run->gen = gen;
    run->readers = readers;
    run->ctx = ctx;
}

void urn_run_free(urn_run_t *run)
{
    urn_model_free(run->model);
    urn_gen_free(run->gen);
    run->model = NULL;
    run->gen = NULL;
}

void urn_run_cycle(urn_run_t *run, int traffic)
{
    int64_t sample[URN_GEN_READERS] = {0, 0, 0};
    int valid = 0;
    int overload = 0;
    int gate = 0;
    if (traffic) {
        urn_gen_step(run->gen);
        for (int r = 0; r < URN_GEN_READERS; r++) {
            sample[r] = urn_gen_sample(run->gen, r);
            valid |= urn_gen_valid(run->gen, r) << r;
            overload |= urn_gen_overload(run->gen, r) << r;
        }
        gate = urn_gen_gate(run->gen);
    }
    urn_model_cycle(run->model, sample[0], sample[1], sample[2], valid, overload, gate, 0,
                    run->zone_in, 1);
    if (run->on_cycle) {
        run->on_cycle(run->ctx, run, traffic);
    }

    int64_t tdata;
    int tkeep, tuser, tlast;
    while (urn_model_out(run->model, &tdata, &tkeep, &tuser, &tlast)) {
        if (run->on_beat) {
            run->on_beat(run->ctx, run, tdata, tkeep, tuser, tlast);
        }
    }
}

void urn_run_idle(urn_run_t *run, int cycles)
{
    for (int i = 0; i < cycles; i++) {
        urn_run_cycle(run, 0);
    }
}

/* two cycles per queued transfer, the write ahead of the second */
void urn_run_flush(urn_run_t *run, int traffic)
{
    int op, addr, data, strb, expect_err;
    while (urn_prog_next(&op, &addr, &data, &strb, &expect_err)) {
        urn_run_cycle(run, traffic);
        if (op == URN_PROG_WRITE) {
            urn_model_apb_write(run->model, addr, data, strb);
        }
        urn_run_cycle(run, traffic);
    }
}

uint32_t urn_run_read(urn_run_t *run, int addr)
{
    int data = 0;
    urn_model_apb_read(run->model, addr, &data);
    return (uint32_t)data;
}

void urn_run_reset(urn_run_t *run)
{
    urn_prog_clear();
    for (int i = 0; i < 6; i++) {
        urn_model_reset(run->model);
    }
    urn_run_idle(run, 4);
}

/* ============================================================================
 * Zone programming
 * ============================================================================
 */

void urn_run_format(const urn_run_zone_t *z)
{
    urn_prog_sector_fmt(z->preamble_len, URN_RUN_SYNC_PATTERN, URN_RUN_SYNC_LEN, z->sync_tol,
                        z->sync_window, z->data_len);
}

double urn_run_zone(urn_run_t *run, const urn_run_zone_t *z)
{
    double mse = 0.0;
    urn_prog_zone_defaults(z->zone, z->ratio, run->readers);
    for (int r = 0; r < run->readers; r++) {
        urn_prog_zone_delay(z->zone, r, z->delay[r]);
    }
    if (z->target_len) {
        urn_prog_zone_field(z->zone, URN_PROG_ZF_TARGET_LEN, 0, z->target_len);
    }
    if (!z->solved) {
        mse = urn_gen_solve(run->gen, URN_GEN_FIR_TAPS, z->target_len ? z->target_len : 3, 6000);
    }
    double level = z->mean_abs > 0.0 ? z->mean_abs : urn_gen_solve_mean_abs(run->gen);
    urn_prog_zone_field(z->zone, URN_PROG_ZF_GAIN_TARGET, 0,
                        (int)floor(URN_RUN_FE_GAIN * level + 0.5));
    urn_prog_preset_from_solver(run->gen, z->preset, z->zone, URN_RUN_FE_GAIN);
    if (z->fields) {
        z->fields(run->ctx, z->zone);
    }
    urn_prog_zone_write(z->zone);
    urn_prog_preset_write(z->preset);
    return mse;
}

void urn_run_commit(urn_run_t *run, int settle)
{
    urn_prog_commit();
    urn_run_flush(run, 0);
    urn_run_idle(run, settle);
}

double urn_run_program(urn_run_t *run, const urn_run_zone_t *z)
{
    urn_run_format(z);
    double mse = urn_run_zone(run, z);
    urn_prog_int_enable(URN_RUN_INT_ALL);
    urn_prog_ctrl(1, z->freeze, 8);
    urn_run_commit(run, URN_RUN_SETTLE);
    return mse;
}

/* ============================================================================
 * Sectors
 * ============================================================================
 */

static void run_to(urn_run_t *run, int64_t beat)
{
    while (urn_gen_beat(run->gen) < beat) {
        urn_run_cycle(run, 1);
    }
}

static int check_beat(const urn_run_t *run, const urn_run_plan_t *p, int gen_sector)
{
    if (p->check_bits) {
        int64_t k = urn_gen_sector_bit(run->gen, gen_sector, URN_GEN_SEC_END) - p->check_bits;
        return (int)floor(urn_gen_instant(run->gen, k) / 8.0);
    }
    return urn_gen_sector_beat(run->gen, gen_sector, URN_GEN_SEC_FALL) + p->check_beats;
}

void urn_run_sectors(urn_run_t *run, const urn_run_plan_t *p, int *gen_sectors)
{
    int batch = p->batch > 0 ? p->batch : p->sectors;
    int done = 0;
    int batch_index = 0;
    while (done < p->sectors) {
        int n = p->sectors - done < batch ? p->sectors - done : batch;
        int sec[URN_GEN_MAX_SECTORS];
        if (batch_index > 0) {
            urn_gen_free(run->gen);
            run->gen = p->next_gen(run->ctx, batch_index);
        }
        if (p->batch_start) {
            p->batch_start(run->ctx, run, batch_index);
        }

        for (int i = 0; i < n; i++) {
            if (p->add_sector) {
                sec[i] = p->add_sector(run->ctx, run, i, n);
                continue;
            }
            int gap = i == 0 ? p->first_gap : p->gap;
            if (gap > 0) {
                urn_gen_add_gap(run->gen, gap);
            }
            sec[i] = urn_gen_add_sector(run->gen, p->lead_bits, p->preamble_len,
                                        URN_RUN_SYNC_PATTERN, URN_RUN_SYNC_LEN, p->data_len);
        }
        for (int i = 0; i < n && p->sector; i++) {
            run_to(run, check_beat(run, p, sec[i]));
            p->sector(run->ctx, run, done + i, sec[i], i + 1 == n);
        }

        int64_t end = urn_gen_sector_beat(run->gen, sec[n - 1], URN_GEN_SEC_FALL) + p->tail_beats;
        while (urn_gen_beat(run->gen) < end &&
               (p->beat_limit == 0 || urn_gen_beat(run->gen) < p->beat_limit)) {
            urn_run_cycle(run, 1);
        }
        if (gen_sectors) {
            memcpy(gen_sectors, sec, sizeof(int) * (size_t)n);
        }
        done += n;
        batch_index++;
        if (p->batch_end) {
            p->batch_end(run->ctx, run, done);
        }
    }
    for (int i = 0; i < p->drain && urn_model_probe(run->model, URN_PROBE_FIFO_LEVEL) != 0; i++) {
        urn_run_cycle(run, 0);
    }
}
