/* ============================================================================
 * urn_run.c
 * Reference model runs on the readback generator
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
#include "urn_gen_int.h"
#include "urn_m_int.h"
#include "urn_model.h"
#include "urn_run.h"
#include "../tb/urn_prog.h"

#define FE_GAIN     4.0
#define INT_ALL     0x00ffffff
#define NCO_CYCLES  (LAT_IN + LAT_FE + LAT_SKEW - 1)
#define SLIP_BLOCK  256
#define TARGET_TAPS 5
#define PI          3.141592653589793

/* ============================================================================
 * Records
 * ============================================================================
 */

static void grow_beats(urn_run_t *run, int64_t b)
{
    while (b >= run->beat_cap) {
        int old = run->beat_cap;
        int cap = old ? 2 * old : 65536;
        run->instants = realloc(run->instants, sizeof(int64_t) * (size_t)cap);
        run->phase = realloc(run->phase, sizeof(int64_t) * (size_t)cap);
        run->period = realloc(run->period, sizeof(int64_t) * (size_t)cap);
        memset(run->instants + old, 0, sizeof(int64_t) * (size_t)(cap - old));
        memset(run->phase + old, 0, sizeof(int64_t) * (size_t)(cap - old));
        memset(run->period + old, 0, sizeof(int64_t) * (size_t)(cap - old));
        run->beat_cap = cap;
    }
}

static void record_loops(urn_run_t *run)
{
    urn_model_t *m = run->model;
    int64_t b = urn_gen_beat(run->gen);
    grow_beats(run, b);
    run->instants[b] = urn_model_probe(m, URN_PROBE_NCO_INSTANTS);
    run->phase[b] = urn_model_probe(m, URN_PROBE_PHASE);
    run->period[b] = urn_model_probe(m, URN_PROBE_PERIOD);

    /* the sector-start beat was on adc_i in this cycle, driven one earlier */
    if (m->p.in.mark.sos && m->s.align.run && m->s.align.cyc == 0 &&
        run->nstart < URN_GEN_MAX_SECTORS) {
        urn_run_start_t *st = &run->start[run->nstart++];
        memset(st, 0, sizeof(*st));
        st->sos_beat = (int)b - 1;
        st->last = (int)m->s.align.last;
    }
    if (m->s.align.acq_load && run->nstart > 0) {
        urn_run_start_t *st = &run->start[run->nstart - 1];
        st->loaded = 1;
        st->acq_phase = m->s.align.acq_phase;
        st->acq_period = m->s.align.acq_period;
    }
    if (m->s.align.ref_load && run->nstart > 0)
        run->start[run->nstart - 1].acq_period += m->s.align.ref_period;
}

static void record_beat(urn_run_t *run, int64_t tdata, int tkeep, int tuser, int tlast)
{
    int n = __builtin_popcount((unsigned)tkeep);
    if ((tuser & 1) && run->nsec < URN_GEN_MAX_SECTORS) {
        memset(&run->sec[run->nsec], 0, sizeof(run->sec[0]));
        run->sec[run->nsec].first_sample = run->stream_len;
        run->nsec++;
        run->in_data = 0;
    }
    if (run->nsec == 0) {
        return;
    }
    urn_run_sec_t *sc = &run->sec[run->nsec - 1];
    if (tuser & 2) {
        sc->sync_found = 1;
        sc->data_first = run->stream_len - sc->first_sample;
        run->in_data = 1;
    }
    if (run->in_data) {
        sc->data_samples += n;
    }
    if (tlast) {
        sc->closed = 1;
        sc->erasure = (tuser >> 2) & 1;
        run->in_data = 0;
    }
    if (run->stream_len + n > run->stream_cap) {
        run->stream_cap = run->stream_cap ? 2 * run->stream_cap : 65536;
        run->stream = realloc(run->stream, (size_t)run->stream_cap);
    }
    for (int lane = 0; lane < n; lane++) {
        run->stream[run->stream_len++] = (int8_t)((tdata >> (8 * lane)) & 0xff);
    }
    sc->samples += n;
}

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
    free(run->stream);
    free(run->instants);
    free(run->phase);
    free(run->period);
    run->model = NULL;
    run->gen = NULL;
    run->stream = NULL;
    run->instants = run->phase = run->period = NULL;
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
    if (traffic && (run->record & URN_RUN_REC_LOOPS)) {
        record_loops(run);
    }
    if (run->on_cycle) {
        run->on_cycle(run->ctx, run, traffic);
    }

    int64_t tdata;
    int tkeep, tuser, tlast;
    while (urn_model_out(run->model, &tdata, &tkeep, &tuser, &tlast)) {
        if (run->record & URN_RUN_REC_STREAM) {
            record_beat(run, tdata, tkeep, tuser, tlast);
        }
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

static void reset(urn_run_t *run)
{
    urn_prog_clear();
    for (int i = 0; i < 6; i++) {
        urn_model_reset(run->model);
    }
    urn_run_idle(run, 4);
}

/* ============================================================================
 * Channel
 * ============================================================================
 */

void urn_run_channel(urn_run_channel_t *ch, double ratio, const double *delay)
{
    memset(ch, 0, sizeof(*ch));
    ch->ratio = ratio;
    ch->pw50 = 1.0;
    ch->shape = URN_GEN_LORENTZ;
    ch->amp = 18.0;
    ch->sigma = 0.8;
    ch->jitter = 0.02;
    ch->filter = 1;
    for (int r = 0; r < URN_GEN_READERS; r++) {
        ch->delay[r] = delay ? delay[r] : 0.0;
        ch->centre[r] = 1.0 - 0.05 * r;
        ch->side[r] = 1.0;
    }
}

void *urn_run_gen(int readers, int seed, const urn_run_channel_t *ch)
{
    void *g = urn_gen_create(readers, seed);
    urn_gen_set_channel(g, ch->ratio, ch->pw50, ch->shape);
    urn_gen_set_amplitude(g, ch->amp);
    urn_gen_set_noise(g, ch->sigma, ch->jitter);
    if (ch->filter) {
        urn_gen_set_filter(g, URN_GEN_CTF_ORDER, URN_GEN_CTF_CUTOFF, URN_GEN_CTF_CAP);
    }
    for (int r = 0; r < readers; r++) {
        double w_side = 0.06 + 0.08 * r;
        urn_gen_set_reader(g, r, ch->delay[r], ch->drift[r],
                           ch->side[r] * (r == 1 ? 0.04 : w_side), ch->centre[r],
                           ch->side[r] * (r == 1 ? w_side : 0.04));
    }
    return g;
}

void urn_run_delays(int seed, int readers, double max, double *delay)
{
    uint64_t s = 0x9e3779b97f4a7c15ull ^ ((uint64_t)seed << 20);
    for (int r = 0; r < URN_GEN_READERS; r++) {
        delay[r] = 0.0;
    }
    for (int r = 1; r < readers; r++) {
        s = s * 6364136223846793005ull + 1442695040888963407ull;
        delay[r] = max * ((double)(s >> 11) / 9007199254740992.0);
    }
}

/* ============================================================================
 * Zone programming
 * ============================================================================
 */

static void write_format(const urn_run_zone_t *z)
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
                        (int)floor(FE_GAIN * level + 0.5));
    urn_prog_preset_from_solver(run->gen, z->preset, z->zone, FE_GAIN);
    if (z->fields) {
        z->fields(run->ctx, z->zone);
    }
    urn_prog_zone_write(z->zone);
    urn_prog_preset_write(z->preset);
    return mse;
}

static void commit(urn_run_t *run, int settle)
{
    urn_prog_commit();
    urn_run_flush(run, 0);
    urn_run_idle(run, settle);
}

static double program(urn_run_t *run, const urn_run_zone_t *z)
{
    double mse = 0.0;
    write_format(z);
    if (!z->format_only) {
        mse = urn_run_zone(run, z);
    }
    urn_prog_int_enable(INT_ALL);
    if (z->rewrite) {
        z->rewrite(run->ctx, z->zone);
        urn_prog_zone_write(z->zone);
    }
    urn_prog_ctrl(1, z->freeze, 8);
    commit(run, z->format_only ? 0 : URN_RUN_SETTLE);
    if (z->clear_sticky) {
        urn_model_apb_write(run->model, urn_prog_addr(URN_PROG_REG_STICKY), -1, 0xf);
        urn_run_cycle(run, 0);
    }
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

static int place_sector(urn_run_t *run, const urn_run_plan_t *p, int i)
{
    void *g = run->gen;
    int gap = i == 0 ? p->first_gap : p->gap;
    if (p->gap_beats && i > 0) {
        int fall = urn_gen_sector_beat(g, run->gs[i - 1], URN_GEN_SEC_FALL);
        int64_t end_bit = urn_gen_sector_bit(g, run->gs[i - 1], URN_GEN_SEC_END);
        int64_t want = (int64_t)ceil((8.0 * (fall + p->gap_beats) - urn_gen_instant(g, 0)) *
                                     ((urn_gen_t *)g)->ratio);
        gap = (int)(want - end_bit) - p->lead_bits;
        urn_gen_add_gap(g, gap > 0 ? gap : 0);
    } else if (gap > 0) {
        urn_gen_add_gap(g, gap);
    }
    int sector = urn_gen_add_sector(g, p->lead_bits, p->preamble_len, URN_RUN_SYNC_PATTERN,
                                    URN_RUN_SYNC_LEN, p->data_len);
    if (p->ta_mask) {
        int64_t k = urn_gen_sector_bit(g, sector, URN_GEN_SEC_PREAMBLE) + p->ta_bit;
        int beat = (int)floor(urn_gen_instant(g, k) / 8.0);
        for (int r = 0; r < run->readers; r++) {
            if ((p->ta_mask >> r) & 1) {
                urn_gen_add_ta(g, r, beat, p->ta_amp, p->ta_tau);
            }
        }
    }
    return sector;
}

static void run_sectors(urn_run_t *run, const urn_run_plan_t *p)
{
    int batch = p->batch > 0 ? p->batch : p->sectors;
    int done = 0;
    int batch_index = 0;
    while (done < p->sectors) {
        int n = p->sectors - done < batch ? p->sectors - done : batch;
        if (batch_index > 0) {
            urn_gen_free(run->gen);
            run->gen = p->next_gen(run->ctx, batch_index);
        }
        if (p->batch_start) {
            p->batch_start(run->ctx, run, batch_index);
        }

        for (int i = 0; i < n; i++) {
            run->gs[i] = p->add_sector ? p->add_sector(run->ctx, run, i, n)
                                       : place_sector(run, p, i);
        }
        for (int i = 0; i < n && p->sector; i++) {
            run_to(run, check_beat(run, p, run->gs[i]));
            p->sector(run->ctx, run, done + i, run->gs[i], i + 1 == n);
        }

        int64_t end = urn_gen_sector_beat(run->gen, run->gs[n - 1], URN_GEN_SEC_FALL) +
                      p->tail_beats;
        while (urn_gen_beat(run->gen) < end &&
               (p->beat_limit == 0 || urn_gen_beat(run->gen) < p->beat_limit)) {
            urn_run_cycle(run, 1);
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

void urn_run_go(urn_run_t *run, const urn_run_zone_t *z, const urn_run_plan_t *p)
{
    int batch = p->batch > 0 ? p->batch : p->sectors;
    reset(run);
    if (z) {
        run->mse = program(run, z);
    }
    run_sectors(run, p);
    int last = p->sectors > 0 ? (p->sectors - 1) % batch + 1 : 0;
    for (int s = 0; p->measure && s < last; s++) {
        p->measure(run->ctx, run, s);
    }
}

/* ============================================================================
 * Sector checks against the written bits
 * ============================================================================
 */

/* Instants of beat b hold position 8 b + phase + k period - SKEW_BASE of a
 * reader with no delay, as the testbench's no-loss count takes them. */
int urn_run_instants(const urn_run_t *run, int sos, int fall, double *pos, int *beat_of, int cap)
{
    int n = 0;
    for (int b = sos; b < fall; b++) {
        int c = b + NCO_CYCLES;
        if (c >= run->beat_cap) {
            break;
        }
        int64_t cnt = run->instants[c] - run->instants[c - 1];
        double phase = (double)run->phase[c] / 4194304.0;
        double period = (double)run->period[c] / 4194304.0;
        for (int k = 0; k < cnt && n < cap; k++) {
            if (beat_of) {
                beat_of[n] = b;
            }
            pos[n++] = 8.0 * b + phase + k * period - SKEW_BASE;
        }
    }
    return n;
}

int urn_run_apply_beat(const urn_run_t *run, const urn_run_start_t *st)
{
    if (!st->loaded) {
        return -1;
    }
    for (int b = st->sos_beat + st->last; b < st->sos_beat + st->last + 24; b++) {
        if (run->phase[b + NCO_CYCLES] == st->acq_phase &&
            run->instants[b + NCO_CYCLES] != run->instants[b + NCO_CYCLES - 1]) {
            return b;
        }
    }
    fprintf(stderr, "sector-start beat %d: no beat carries the loaded phase\n", st->sos_beat);
    exit(3);
}

double urn_run_lock_point(const urn_run_t *run, const double *pos, int from, int to)
{
    double baud = 1.0 / ((urn_gen_t *)run->gen)->ratio;
    double t0 = urn_gen_instant(run->gen, 0);
    double sum_c = 0.0, sum_s = 0.0;
    for (int k = from; k < to; k++) {
        double a = 2.0 * PI * (pos[k] - t0) / baud;
        sum_c += cos(a);
        sum_s += sin(a);
    }
    return atan2(sum_s, sum_c) / (2.0 * PI);
}

int urn_run_no_loss(const urn_run_t *run, int s, const double *pos, int n, double theta,
                    int centre)
{
    const urn_run_sec_t *sc = &run->sec[s];
    void *g = run->gen;
    double baud = 1.0 / ((urn_gen_t *)g)->ratio;
    double t0 = urn_gen_instant(g, 0);
    int d0 = sc->data_first;
    int64_t first_bit = urn_gen_sector_bit(g, run->gs[s], URN_GEN_SEC_DATA) + centre;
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
    return sc->samples == through_end && d0 == n_before && breaks == 0;
}

/* output of the solver's target on the written bits, main tap 1 */
static double target_out(void *g, const double *taps, int64_t bit)
{
    double y = 0.0;
    for (int j = 0; j < TARGET_TAPS; j++) {
        y += taps[j] * (urn_gen_bit(g, bit - j) ? 1.0 : -1.0);
    }
    return y;
}

int urn_run_bits_ok(const urn_run_t *run, int s, const double *taps)
{
    const urn_run_sec_t *sc = &run->sec[s];
    const int8_t *o = run->stream + sc->first_sample;
    int64_t data_bit = urn_gen_sector_bit(run->gen, run->gs[s], URN_GEN_SEC_DATA);
    int d0 = sc->data_first;
    for (int b0 = d0; b0 + 32 <= sc->samples; b0 += SLIP_BLOCK) {
        int b1 = b0 + SLIP_BLOCK < sc->samples ? b0 + SLIP_BLOCK : sc->samples;
        double best = 1.0e30;
        int best_shift = 0;
        for (int shift = -3; shift <= 3; shift++) {
            double oo = 0.0, oy = 0.0, yy = 0.0;
            for (int k = b0; k < b1; k++) {
                double y = target_out(run->gen, taps, data_bit + k - d0 + shift);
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

/* ============================================================================
 * Fan-out to worker processes
 * ============================================================================
 */

void *urn_run_job(const urn_run_pool_t *pool, int k)
{
    return (char *)pool->job + pool->job_size * (size_t)k;
}

void *urn_run_result(const urn_run_pool_t *pool, int sector)
{
    return (char *)pool->result + pool->result_size * (size_t)sector;
}

static double seconds_since(const struct timespec *a)
{
    struct timespec b;
    clock_gettime(CLOCK_MONOTONIC, &b);
    return (double)(b.tv_sec - a->tv_sec) + 1e-9 * (b.tv_nsec - a->tv_nsec);
}

int urn_run_split(urn_run_pool_t *pool, int want, int per_run, int seed, int only)
{
    int first = pool->jobs;
    for (int done = 0; done < want && pool->jobs < pool->max_jobs; seed++) {
        int n = want - done < per_run ? want - done : per_run;
        if (!only || only == seed) {
            urn_run_job_t *j = urn_run_job(pool, pool->jobs++);
            memset(j, 0, pool->job_size);
            j->seed = seed;
            j->sectors = n;
        }
        done += n;
    }
    return first;
}

int urn_run_fan_out(urn_run_pool_t *pool, urn_run_job_fn fn, void *ctx)
{
    size_t job_bytes = pool->job_size * (size_t)pool->jobs;
    pool->sectors = 0;
    for (int k = 0; k < pool->jobs; k++) {
        urn_run_job_t *j = urn_run_job(pool, k);
        j->first = pool->sectors;
        pool->sectors += j->sectors;
    }

    /* the job counter, the jobs and the results, in one shared block */
    size_t bytes = 64 + job_bytes + pool->result_size * (size_t)(pool->sectors + 1);
    char *shared = mmap(NULL, bytes, PROT_READ | PROT_WRITE, MAP_SHARED | MAP_ANONYMOUS, -1, 0);
    if (shared == MAP_FAILED) {
        perror("mmap");
        return 1;
    }
    memcpy(shared + 64, pool->job, job_bytes);
    pool->next = (int *)shared;
    pool->job = shared + 64;
    pool->result = shared + 64 + job_bytes;

    struct timespec w0;
    clock_gettime(CLOCK_MONOTONIC, &w0);
    fflush(stdout);
    for (int w = 0; w < pool->workers; w++) {
        if (fork() == 0) {
            for (;;) {
                int k = __atomic_fetch_add(pool->next, 1, __ATOMIC_SEQ_CST);
                if (k >= pool->jobs) {
                    fflush(stdout);
                    _exit(0);
                }
                urn_run_job_t *j = urn_run_job(pool, k);
                struct timespec a;
                clock_gettime(CLOCK_MONOTONIC, &a);
                fn(ctx, j, urn_run_result(pool, j->first));
                j->seconds = seconds_since(&a);
                j->done = 1;
            }
        }
    }
    pool->failed = 0;
    for (int w = 0; w < pool->workers; w++) {
        int status;
        wait(&status);
        pool->failed += !WIFEXITED(status) || WEXITSTATUS(status) != 0;
    }
    pool->wall = seconds_since(&w0);
    return 0;
}
