/* ============================================================================
 * urn_gen_int.h
 * Generator state shared by the generator and the solver
 * ============================================================================
 */

#ifndef URN_GEN_INT_H
#define URN_GEN_INT_H

#include <stdint.h>

#include "urn_gen.h"

#define URN_GEN_CTF_MAX   10
#define URN_GEN_CTF_STEP  32
#define URN_GEN_SINC_TAPS 64
#define URN_GEN_SINC_BETA 7.0

typedef struct {
    uint64_t  rng;
    double    offset;  /* write phase against the centre track, bits */
    int64_t   count;
    int64_t   cap;
    uint8_t  *bit;
    double   *jit;     /* transition jitter, bits */
} urn_gen_track_t;

typedef struct {
    int       kind;
    int64_t   len;
    int64_t   done;
    uint32_t  pattern;
} urn_gen_seg_t;

typedef struct {
    int       reader;
    int       beat;
    double    amp;
    double    tau;
} urn_gen_ta_t;

typedef struct {
    int       reader;
    int       first;
    int       last;
    double    lsb;
} urn_gen_offset_t;

typedef struct {
    int64_t   bit[URN_GEN_SEC_END + 1];
    int64_t   slot_end;    /* first bit after the preamble */
    double    side_phase;  /* adjacent-track preamble behind the centre's, bits */
    int       beat_rise;
    int       beat_fall;
} urn_gen_sector_t;

typedef struct {
    double    re;
    double    im;
} urn_gen_cplx_t;

/* continuous-time low-pass ahead of every ADC, in modal form: the upper
 * half-plane poles of an even-order Butterworth response and their residues */
typedef struct {
    int             order;        /* 0: no filter */
    double          cutoff;       /* -3 dB point, fraction of the baud rate */
    double          cap;          /* largest cutoff, fraction of the sample rate */
    double          fc;           /* cutoff in use, cycles per sample */
    int             dirty;
    int             pairs;
    urn_gen_cplx_t  pole[URN_GEN_CTF_MAX / 2];
    urn_gen_cplx_t  resid[URN_GEN_CTF_MAX / 2];
    urn_gen_cplx_t  decay[URN_GEN_CTF_MAX / 2];
    double          advance;      /* group delay at DC, samples */
    double          ring;         /* impulse response length kept, samples */
    int             window;       /* transitions summed either side, bits */

    /* transition response through the filter, URN_GEN_CTF_STEP points a sample,
     * for the channel's PW50 and for every reader with a PW50 of its own */
    double         *table;
    double         *reader_table[URN_GEN_READERS];
    int             table_len;
    double          table_t0;

    /* filtered noise: state per reader, exact sampled covariance */
    double          noise_rms;    /* filtered RMS of a unit white density */
    double          noise_chol[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX];
    double          start_chol[URN_GEN_CTF_MAX][URN_GEN_CTF_MAX];
    urn_gen_cplx_t  noise_z[URN_GEN_READERS][URN_GEN_CTF_MAX / 2];
    int             noise_live[URN_GEN_READERS];
} urn_gen_ctf_t;

typedef struct {
    int       taps;
    int       target_len;
    int       centre;
    double    mse;
    double    mean_abs;  /* mean absolute ADC sample on the sample grid, LSB */
    double    coef[URN_GEN_READERS][URN_GEN_FIR_TAPS];
    double    target[URN_GEN_TARGET_TAPS];
} urn_gen_solution_t;

typedef struct {
    int               num_readers;
    uint64_t          seed;
    uint64_t          rng_bits;
    uint64_t          rng_noise;
    uint64_t          rng_side;

    /* channel */
    double            ratio;
    double            pw50;
    int               shape;
    double            amp;
    double            sigma;
    double            jitter;
    double            phase;
    double            delay[URN_GEN_READERS];
    double            drift[URN_GEN_READERS];
    double            reader_pw50[URN_GEN_READERS];  /* 0: the channel's PW50 */
    int64_t           step_beat[URN_GEN_READERS];
    double            step[URN_GEN_READERS];         /* delay step from step_beat on */
    double            weight[URN_GEN_READERS][3];
    double            side_preamble[URN_GEN_READERS];  /* adjacent-track preamble weight */
    double            noise_scale[URN_GEN_READERS];    /* of sigma, 1.0 by default */
    int               dead_beat[URN_GEN_READERS];
    int               dead_mode[URN_GEN_READERS];
    int               ta_count;
    urn_gen_ta_t      ta[URN_GEN_MAX_TA];
    int               offset_count;
    urn_gen_offset_t  offset[URN_GEN_MAX_OFFSETS];
    urn_gen_ctf_t     ctf;

    /* every ADC sample since beat 0, per reader */
    int8_t           *adc[URN_GEN_READERS];
    int64_t           adc_len;
    int64_t           adc_cap;

    /* bits: left, centre and right track */
    urn_gen_track_t   track[3];
    urn_gen_seg_t    *seg;
    int               seg_count;
    int               seg_cap;
    int               seg_head;
    int               sector_count;
    urn_gen_sector_t  sector[URN_GEN_MAX_SECTORS];
    int               gate_rise;
    int               gate_fall;

    /* current beat */
    int64_t           beat;
    uint64_t          word[URN_GEN_READERS];
    int               valid[URN_GEN_READERS];
    int               overload[URN_GEN_READERS];

    urn_gen_solution_t solution;
} urn_gen_t;

uint64_t urn_gen_rand(uint64_t *state);
double   urn_gen_uniform(uint64_t *state);
double   urn_gen_gauss(uint64_t *state);
void     urn_gen_init(urn_gen_t *g, int num_readers, int seed);
void     urn_gen_materialize(urn_gen_t *g, int64_t k);
double   urn_gen_track_value(urn_gen_t *g, int trk, double x);
double   urn_gen_reader_value(urn_gen_t *g, int r, double x);
double   urn_gen_delay_at(const urn_gen_t *g, int r, double m);
void     urn_gen_ctf_update(urn_gen_t *g);
void     urn_gen_copy_channel(urn_gen_t *dst, const urn_gen_t *src);
double   urn_gen_sinc_interp(const urn_gen_t *g, int r, double m);
double   urn_gen_ta_value(const urn_gen_t *g, int r, double m);

#endif
