/* ============================================================================
 * urn_run.h
 * Reference model runs on the readback generator
 * ============================================================================
 */

#ifndef URN_RUN_H
#define URN_RUN_H

#include <stddef.h>
#include <stdint.h>

#include "urn_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

#define URN_RUN_SYNC_PATTERN 0x000b4c73
#define URN_RUN_SYNC_LEN     20
#define URN_RUN_SETTLE       24

/* records kept by the runner */
#define URN_RUN_REC_STREAM   1
#define URN_RUN_REC_LOOPS    2

typedef struct urn_run urn_run_t;

/* output beat of the model, in the cycle that produced it */
typedef void (*urn_run_beat_fn)(void *ctx, urn_run_t *run, int64_t tdata, int tkeep, int tuser,
                                int tlast);

/* after every model cycle, ahead of its output beats */
typedef void (*urn_run_cycle_fn)(void *ctx, urn_run_t *run, int traffic);

/* output of one sector, from its start beat on */
typedef struct {
    int first_sample;    /* in the stream */
    int samples;
    int sync_found;
    int data_first;      /* from first_sample */
    int data_samples;
    int closed;
    int erasure;
} urn_run_sec_t;

/* sector start as acquisition saw it */
typedef struct {
    int     sos_beat;
    int     last;
    int     loaded;
    int64_t acq_phase;
    int64_t acq_period;
} urn_run_start_t;

struct urn_run {
    void            *model;
    void            *gen;
    int              readers;
    int              zone_in;
    void            *ctx;
    urn_run_beat_fn  on_beat;
    urn_run_cycle_fn on_cycle;
    int              record;      /* URN_RUN_REC_ flags */
    double           mse;         /* solver's, from the zone programming */
    int              gs[URN_GEN_MAX_SECTORS];  /* generator sectors of the batch */

    /* output stream */
    int8_t          *stream;
    int              stream_len;
    int              stream_cap;
    urn_run_sec_t    sec[URN_GEN_MAX_SECTORS];
    int              nsec;
    int              in_data;

    /* loops by generator beat, after the cycle that took the beat */
    int64_t         *instants;
    int64_t         *phase;
    int64_t         *period;
    int              beat_cap;
    urn_run_start_t  start[URN_GEN_MAX_SECTORS];
    int              nstart;
};

/* ============================================================================
 * Stepping
 * ============================================================================
 */

void     urn_run_init(urn_run_t *run, int readers, void *gen, void *ctx);
void     urn_run_free(urn_run_t *run);
void     urn_run_cycle(urn_run_t *run, int traffic);
void     urn_run_idle(urn_run_t *run, int cycles);
void     urn_run_flush(urn_run_t *run, int traffic);
uint32_t urn_run_read(urn_run_t *run, int addr);

/* ============================================================================
 * Channel
 * ============================================================================
 */

typedef struct {
    double ratio;
    double pw50;
    int    shape;
    double amp;
    double sigma;
    double jitter;
    int    filter;        /* analog low-pass ahead of the ADC */
    double delay[URN_GEN_READERS];
    double drift[URN_GEN_READERS];
    double centre[URN_GEN_READERS];
    double side[URN_GEN_READERS];   /* scale of both side tracks */
} urn_run_channel_t;

/* the accuracy test's channel at the given delays, filter included */
void  urn_run_channel(urn_run_channel_t *ch, double ratio, const double *delay);
void *urn_run_gen(int readers, int seed, const urn_run_channel_t *ch);

/* reader 0 at zero, the others uniform up to max, from the seed alone */
void  urn_run_delays(int seed, int readers, double max, double *delay);

/* ============================================================================
 * Zone programming as the top-level tests do it
 * ============================================================================
 */

typedef struct {
    int    preamble_len;
    int    sync_tol;
    int    sync_window;
    int    data_len;
    int    zone;
    int    preset;
    double ratio;        /* nominal, for the zone defaults */
    double delay[3];     /* zone delays, samples */
    int    target_len;   /* written to the zone when nonzero, else 3 */
    int    freeze;
    int    solved;       /* the generator holds the solution already */
    double mean_abs;     /* gain target level when positive, else the solver's */
    int    format_only;  /* no zone and no settling, the batches program theirs */
    int    clear_sticky;
    void (*fields)(void *ctx, int zone);  /* further fields before the write */
    void (*rewrite)(void *ctx, int zone); /* fields written again after the presets */
} urn_run_zone_t;

/* zone defaults, delays, gain target and presets, written; returns the
 * solver's MSE unless the generator holds the solution already */
double urn_run_zone(urn_run_t *run, const urn_run_zone_t *z);

/* ============================================================================
 * Sectors
 * ============================================================================
 *
 * Sectors run in batches, each batch on its own generator from next_gen after
 * the first. A sector follows the previous one by gap bits, or starts
 * gap_beats after its fall when that is nonzero, and the readers of ta_mask
 * take an asperity at preamble bit ta_bit. The sector callback runs
 * check_bits before a sector's end, or check_beats after its fall when
 * check_bits is zero, and not at all when it is NULL. The last fall of a batch
 * is followed by tail_beats, stopping short of beat_limit when it is nonzero,
 * and the run ends with up to drain idle cycles while the output FIFO holds
 * beats. The measure callback then takes every sector of the last batch.
 */

typedef struct {
    int     sectors;
    int     batch;        /* sectors per generator, 0 for one batch */
    int     lead_bits;
    int     data_len;
    int     preamble_len;
    int     first_gap;    /* bits ahead of a batch's first sector */
    int     gap;          /* bits between sectors */
    int     gap_beats;
    int     ta_mask;
    int     ta_bit;
    double  ta_amp;
    double  ta_tau;
    int     check_bits;
    int     check_beats;
    int     tail_beats;
    int64_t beat_limit;
    int     drain;
    void   *(*next_gen)(void *ctx, int batch);
    void    (*batch_start)(void *ctx, urn_run_t *run, int batch);
    int     (*add_sector)(void *ctx, urn_run_t *run, int index, int count);
    void    (*sector)(void *ctx, urn_run_t *run, int sector, int gen_sector, int batch_last);
    void    (*batch_end)(void *ctx, urn_run_t *run, int done);
    void    (*measure)(void *ctx, urn_run_t *run, int sector);
} urn_run_plan_t;

/* Programming queue cleared, six reset cycles and four idle ones, then the
 * format, zone, interrupts, CTRL and commit of z when it is given, the
 * sectors and their measurement. The solver's MSE goes to run->mse. */
void urn_run_go(urn_run_t *run, const urn_run_zone_t *z, const urn_run_plan_t *p);

/* ============================================================================
 * Sector checks against the written bits
 * ============================================================================
 */

/* raw positions of the NCO instants from beat sos to fall, with their beats
 * when beat_of is given */
int    urn_run_instants(const urn_run_t *run, int sos, int fall, double *pos, int *beat_of,
                        int cap);

/* phase of instants [from, to) against the bit grid, in bits */
double urn_run_lock_point(const urn_run_t *run, const double *pos, int from, int to);

/* the no-loss count of the top-level tests, 1 when exact */
int    urn_run_no_loss(const urn_run_t *run, int s, const double *pos, int n, double theta,
                       int centre);

/* every data block fits the target best at shift zero */
int    urn_run_bits_ok(const urn_run_t *run, int s, const double *taps);

/* the apply beat of a loaded sector start: the first beat whose NCO phase is
 * the loaded one, -1 when the start had no load */
int    urn_run_apply_beat(const urn_run_t *run, const urn_run_start_t *st);

/* ============================================================================
 * Fan-out to worker processes
 * ============================================================================
 *
 * A job is one zone of sectors. The program's job records begin with
 * urn_run_job_t, in its own table until the fan-out moves them to shared
 * memory, and its results take result_size bytes per sector, zeroed. Job
 * fn(ctx, job, result) fills the results of its own sectors.
 */

typedef struct {
    int    seed;
    int    sectors;
    int    first;        /* its first sector result */
    int    done;
    double seconds;
} urn_run_job_t;

typedef void (*urn_run_job_fn)(void *ctx, void *job, void *result);

typedef struct {
    int     workers;
    int     jobs;
    int     max_jobs;
    size_t  job_size;
    size_t  result_size;
    void   *job;
    void   *result;
    int    *next;
    int     sectors;
    int     failed;       /* workers that did not exit cleanly */
    double  wall;
} urn_run_pool_t;

/* Jobs of up to per_run sectors, want in all, with seeds counting up from
 * seed, and only the job of seed only when that is nonzero. Returns the first
 * new job. */
int   urn_run_split(urn_run_pool_t *pool, int want, int per_run, int seed, int only);

/* runs the jobs and waits; nonzero when shared memory fails */
int   urn_run_fan_out(urn_run_pool_t *pool, urn_run_job_fn fn, void *ctx);
void *urn_run_job(const urn_run_pool_t *pool, int k);
void *urn_run_result(const urn_run_pool_t *pool, int sector);

#ifdef __cplusplus
}
#endif

#endif
