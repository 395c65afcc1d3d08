/* ============================================================================
 * urn_run.h
 * Reference model runs on the readback generator
 * ============================================================================
 */

#ifndef URN_RUN_H
#define URN_RUN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define URN_RUN_SYNC_PATTERN 0x000b4c73
#define URN_RUN_SYNC_LEN     20
#define URN_RUN_FE_GAIN      4.0
#define URN_RUN_INT_ALL      0x00ffffff
#define URN_RUN_SETTLE       24

typedef struct urn_run urn_run_t;

/* output beat of the model, in the cycle that produced it */
typedef void (*urn_run_beat_fn)(void *ctx, urn_run_t *run, int64_t tdata, int tkeep, int tuser,
                                int tlast);

/* after every model cycle, ahead of its output beats */
typedef void (*urn_run_cycle_fn)(void *ctx, urn_run_t *run, int traffic);

struct urn_run {
    void            *model;
    void            *gen;
    int              readers;
    int              zone_in;
    void            *ctx;
    urn_run_beat_fn  on_beat;
    urn_run_cycle_fn on_cycle;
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

/* programming queue cleared, six reset cycles and four idle ones */
void     urn_run_reset(urn_run_t *run);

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
    void (*fields)(void *ctx, int zone);  /* further fields before the write */
} urn_run_zone_t;

void   urn_run_format(const urn_run_zone_t *z);
double urn_run_zone(urn_run_t *run, const urn_run_zone_t *z);
void   urn_run_commit(urn_run_t *run, int settle);

/* format, zone, interrupts, CTRL and commit; returns the solver's MSE */
double urn_run_program(urn_run_t *run, const urn_run_zone_t *z);

/* ============================================================================
 * Sectors
 * ============================================================================
 *
 * Sectors run in batches, each batch on its own generator from next_gen after
 * the first. The sector callback runs check_bits before a sector's end, or
 * check_beats after its fall when check_bits is zero, and not at all when it
 * is NULL. The last fall of a batch is followed by tail_beats, stopping short
 * of beat_limit when it is nonzero, and the run ends with up to drain idle
 * cycles while the output FIFO holds beats.
 */

typedef struct {
    int     sectors;
    int     batch;        /* sectors per generator, 0 for one batch */
    int     lead_bits;
    int     data_len;
    int     preamble_len;
    int     first_gap;    /* bits ahead of a batch's first sector */
    int     gap;          /* bits between sectors */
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
} urn_run_plan_t;

/* generator sector numbers of the last batch go to gen_sectors when given */
void urn_run_sectors(urn_run_t *run, const urn_run_plan_t *p, int *gen_sectors);

#ifdef __cplusplus
}
#endif

#endif
