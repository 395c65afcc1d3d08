/* ============================================================================
 * urn_gen.h
 * Multi-reader readback generator and MMSE solver
 * ============================================================================
 */

#ifndef URN_GEN_H
#define URN_GEN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define URN_GEN_READERS      3
#define URN_GEN_LANES        8
#define URN_GEN_ADC_MAX      31
#define URN_GEN_ADC_MIN      (-32)
#define URN_GEN_MAX_TA       8
#define URN_GEN_MAX_OFFSETS  64
#define URN_GEN_MAX_SECTORS  256
#define URN_GEN_FIR_TAPS     16
#define URN_GEN_TARGET_TAPS  5

/* analog low-pass ahead of every ADC: Butterworth order, -3 dB cutoff as a
 * fraction of the baud rate, and its largest value as a fraction of the
 * sample rate */
#define URN_GEN_CTF_ORDER    8
#define URN_GEN_CTF_CUTOFF   0.5
#define URN_GEN_CTF_CAP      0.37

/* pulse shapes */
enum urn_gen_shape_e {
    URN_GEN_LORENTZ = 0,  /* transition response 1 / (1 + (2t / PW50)^2) */
    URN_GEN_ERF     = 1   /* transition response erf(2 sqrt(ln 2) t / PW50) */
};

/* dead-reader modes */
enum urn_gen_dead_e {
    URN_GEN_ALIVE     = 0,
    URN_GEN_NO_SIGNAL = 1,  /* noise only */
    URN_GEN_NO_VALID  = 2   /* valid held low */
};

/* sector segment kinds */
enum urn_gen_seg_e {
    URN_GEN_SEG_RANDOM   = 0,
    URN_GEN_SEG_PREAMBLE = 1,
    URN_GEN_SEG_PATTERN  = 2,
    URN_GEN_SEG_DATA     = 3
};

/* ============================================================================
 * Generator
 * ============================================================================
 *
 * Time is counted in ADC samples from sample 0 of beat 0. Bit k of the centre
 * track is written at t_k = phase + k * T, with T = 1 / ratio samples, and a
 * reader with delay d sees the medium at t + d, so it leads reader 0 by the
 * delay that the skew buffer adds back. All draws come from one seeded
 * generator, so a seed and a call sequence give the same samples everywhere.
 */

void   *urn_gen_create(int num_readers, int seed);
void    urn_gen_free(void *g);

/* channel: ratio in baud per sample, PW50 in bits */
void    urn_gen_set_channel(void *g, double ratio, double pw50, int shape);
void    urn_gen_set_amplitude(void *g, double peak_lsb);
/* sigma is the RMS of the white noise per sample before the filter */
void    urn_gen_set_noise(void *g, double sigma_lsb, double jitter_bits);
/* analog low-pass: even order up to 10, order 0 for none */
void    urn_gen_set_filter(void *g, int order, double cutoff_baud, double cap_sample);
double  urn_gen_filter_cutoff(void *g);
double  urn_gen_filter_db(void *g, double cycles_per_sample);
double  urn_gen_filter_advance(void *g);
double  urn_gen_filter_noise_rms(void *g);
/* reader r: delay in samples, drift in samples per 1000 beats, track weights */
void    urn_gen_set_reader(void *g, int r, double delay, double drift,
                           double w_left, double w_centre, double w_right);
/* reader r: a PW50 of its own in bits (0 for the channel's), the power of its
 * centre track over that of both side tracks in dB, and a delay step of
 * step samples from beat on */
void    urn_gen_set_reader_pw50(void *g, int r, double pw50);
void    urn_gen_set_reader_sir(void *g, int r, double sir_db);
void    urn_gen_set_delay_step(void *g, int r, int beat, double step);
/* reader r: its white noise as a multiple of sigma */
void    urn_gen_set_reader_noise(void *g, int r, double scale);
/* reader r: an adjacent-track preamble of the given weight in the slot of
 * every sector's lead-in and preamble, at a random phase per sector, and that
 * phase in bits (0 to 4) behind the centre track's preamble */
void    urn_gen_set_side_preamble(void *g, int r, double weight);
double  urn_gen_side_phase(void *g, int sector);
void    urn_gen_add_ta(void *g, int r, int beat, double amp_lsb,
                       double tau_beats);
/* reader r: a DC offset of lsb added to every sample of beats first_beat to
 * last_beat after the filter and the noise, before the ADC clips */
void    urn_gen_add_offset(void *g, int r, int first_beat, int last_beat, double lsb);
void    urn_gen_set_dead(void *g, int r, int beat, int mode);

/* sector plan: appended after every bit already placed; a decoy pattern and
 * decoy_gap random bits may sit between the preamble and the sync mark */
int     urn_gen_add_gap(void *g, int bits);
int     urn_gen_add_sector(void *g, int lead_bits, int preamble_bits,
                           int sync_pattern, int sync_len, int data_bits);
int     urn_gen_add_sector_ext(void *g, int lead_bits, int preamble_bits,
                               int decoy_pattern, int decoy_len, int decoy_gap,
                               int sync_pattern, int sync_len, int data_bits);
int     urn_gen_add_pattern(void *g, int pattern, int len);
void    urn_gen_set_gate_margin(void *g, int rise_beats, int fall_beats);

/* sector figures, in bits and beats */
int64_t urn_gen_sector_bit(void *g, int sector, int what);
int     urn_gen_sector_beat(void *g, int sector, int what);

/* one beat */
void    urn_gen_step(void *g);
int64_t urn_gen_beat(void *g);
int64_t urn_gen_sample(void *g, int r);
int     urn_gen_valid(void *g, int r);
int     urn_gen_overload(void *g, int r);
int     urn_gen_gate(void *g);
double  urn_gen_delay(void *g, int r);
int     urn_gen_bits_in_beat(void *g, int64_t *first);
int     urn_gen_bit(void *g, int64_t k);
double  urn_gen_instant(void *g, int64_t k);

/* every ADC sample from beat 0 on is kept: sample m of reader r, the sample
 * position at which reader r sees bit k, the noiseless filtered readback there
 * before quantization, and a long windowed-sinc interpolation of the ADC
 * samples */
int     urn_gen_adc(void *g, int r, int64_t m);
int64_t urn_gen_adc_len(void *g);
double  urn_gen_reader_instant(void *g, int r, int64_t k);
double  urn_gen_clean(void *g, int r, double m);
double  urn_gen_ideal(void *g, int r, double m);

/* what codes of urn_gen_sector_bit and urn_gen_sector_beat */
enum urn_gen_sector_e {
    URN_GEN_SEC_LEAD     = 0,  /* first lead-in preamble bit */
    URN_GEN_SEC_PREAMBLE = 1,  /* first preamble bit */
    URN_GEN_SEC_SYNC     = 2,  /* first sync-mark bit */
    URN_GEN_SEC_DATA     = 3,  /* first data bit */
    URN_GEN_SEC_END      = 4,  /* first bit after the data */
    URN_GEN_SEC_RISE     = 5,  /* beat of the read-gate rise */
    URN_GEN_SEC_FALL     = 6   /* first beat with read gate low again */
};

/* ============================================================================
 * Solver
 * ============================================================================
 *
 * Ideal combiner with a monic target, regressed on the quantized ADC samples
 * interpolated in double precision at the true bit instants and reader delays.
 * urn_gen_solve draws a private stream of the same channel; urn_gen_solve_sector
 * takes the second half of the data of a sector already generated, and
 * urn_gen_solve_bits any span of bits. Coefficients are in units of the
 * target's main tap per ADC LSB, and the MSE is relative to a main tap of 1.
 * A span whose samples are not all generated returns 0.
 */

double  urn_gen_solve(void *g, int taps, int target_len, int nbits);
double  urn_gen_solve_sector(void *g, int sector, int taps, int target_len);
double  urn_gen_solve_bits(void *g, int64_t first_bit, int nbits, int taps, int target_len);
/* the same regression on samples from another interpolator */
typedef double (*urn_gen_sample_fn)(void *ctx, int r, double m);
double  urn_gen_solve_custom(void *g, int64_t first_bit, int nbits, int taps, int target_len,
                             urn_gen_sample_fn sample, void *ctx);
/* as urn_gen_solve and urn_gen_solve_sector for the fixed target 1, t1, t2 */
double  urn_gen_solve_fixed(void *g, int taps, int nbits, double t1, double t2);
double  urn_gen_solve_sector_fixed(void *g, int sector, int taps, double t1, double t2);
double  urn_gen_solve_coef(void *g, int r, int tap);
double  urn_gen_solve_target(void *g, int tap);
int     urn_gen_solve_centre(void *g);
double  urn_gen_solve_mean_abs(void *g);

#ifdef __cplusplus
}
#endif

#endif
