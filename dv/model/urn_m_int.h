/* ============================================================================
 * urn_m_int.h
 * Reference model state, beats and unit steps
 * ============================================================================
 */

#ifndef URN_M_INT_H
#define URN_M_INT_H

#include <stdint.h>
#include <string.h>

#include "urn_m_util.h"

/* ============================================================================
 * Dimensions and word lengths (urn_tdmr_pkg)
 * ============================================================================
 */

#define MAX_READERS     3
#define LANES           8
#define ZONES           32
#define ZONE_WORDS      16
#define PRESETS         4

#define ADC_W           6
#define FE_W            8
#define INTERP_W        10
#define COMB_W          12
#define OUT_W           8
#define ERR_W           13

#define FIR_TAPS        16
#define COEF_W          12
#define COEF_ACC_W      24
#define TARGET_TAPS     5
#define TAP_W           10
#define TAP_ACC_W       22

#define NCO_FRAC_W      22
#define PERIOD_W        24
#define PHASE_W         27
#define RATE_W          24
#define POS_FRAC_W      12
#define POS_W           17
#define OFS_FRAC_W      12
#define OFS_W           19
#define DELAY_W         12

#define WIN_FIRST       (-11)
#define WIN_LEN         30
#define SKEW_BASE       13

#define LAT_IN          1
#define LAT_FE          5
#define LAT_SKEW        4
#define LAT_INTERP      4
#define LAT_COMB        3
#define LAT_PDET_FAST   5
#define LAT_NCO         2
#define LAT_PDET_DEEP   7
#define PIPE_CLEAR      64

/* longest fixed delay line kept in the state */
#define MAX_PIPE        64

/* ============================================================================
 * Beats between units
 * ============================================================================
 */

typedef struct {
    uint8_t in_sector;
    uint8_t sos;
    uint8_t eos;
    uint8_t eos_servo;
    uint8_t servo;
} urn_mark_t;

typedef struct {
    uint8_t valid;
    uint8_t overload;
    int8_t  sample[LANES];
} urn_adc_beat_t;

typedef struct {
    uint8_t erase;
    int16_t sample[LANES];
} urn_fe_beat_t;

typedef struct {
    uint8_t  erase;
    uint16_t comp;                 /* ceil(d) - d, Q0.12 */
    int16_t  sample[WIN_LEN];      /* sample WIN_FIRST + i of the beat */
} urn_win_t;

typedef struct {
    uint8_t n;
    int32_t pos[LANES];            /* Q5.12 samples */
} urn_nco_beat_t;

typedef struct {
    urn_mark_t mark;
    uint8_t    n;
} urn_baud_ctl_t;

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[LANES];
    int16_t        sample[LANES];
} urn_comb_beat_t;

typedef struct {
    uint8_t n;
    uint8_t erase[LANES];
    uint8_t bits[LANES];
    int32_t ted[LANES];            /* y[k] r[k-1] - y[k-1] r[k] */
} urn_fast_dec_t;

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[LANES];
    uint8_t        bits[LANES];
} urn_deep_dec_t;

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[LANES];
    int16_t        err[LANES];
    int16_t        sample[LANES];
} urn_err_beat_t;

typedef struct {
    uint8_t n;
    uint8_t sos;
    uint8_t data_start;
    uint8_t data_lane;
    uint8_t close;
    uint8_t close_err;
    uint8_t erase[LANES];
    int8_t  sample[LANES];
} urn_out_beat_t;

/* ============================================================================
 * Configuration (urn_zone_cfg_t, urn_glb_cfg_t, urn_sector_cfg_t)
 * ============================================================================
 */

typedef struct {
    uint32_t period;               /* Q2.22 */
    uint32_t rate;                 /* Q0.24 */
    uint16_t delay[MAX_READERS];   /* Q6.6 */
    uint8_t  reader_en;
    uint8_t  fir_taps[MAX_READERS];
    uint8_t  target_len;
    int16_t  target[TARGET_TAPS];
    uint8_t  preset_sel;
    uint8_t  coef_mu;
    uint8_t  target_mu;
    uint8_t  align_mu;
    uint8_t  timing_kp;
    uint8_t  timing_ki;
    uint8_t  dc_mu;
    uint8_t  gain_mu_acq;
    uint8_t  gain_mu_trk;
    uint8_t  gain_target;
    int8_t   asym[MAX_READERS];
    uint16_t ta_sum_thr;
    uint8_t  ta_ovl_thr;
    uint8_t  ta_hang;
    uint16_t ta_max;
    uint16_t ta_dead;
    uint8_t  dead_level;
    uint16_t dead_beats;
    uint16_t corr_thr;
    int16_t  zero_phase;           /* Q2.10 */
    uint8_t  coef_mu_trk;          /* step sizes after mu_switch */
    uint8_t  target_mu_trk;
    uint16_t mu_switch;            /* adapted bits before the switch */
    uint8_t  reader_rank[MAX_READERS]; /* first-sector order, 0 best */
} urn_zone_cfg_t;

typedef struct {
    uint8_t coef;
    uint8_t target;
    uint8_t align;
    uint8_t timing;
    uint8_t gain;
    uint8_t dc;
} urn_freeze_t;

typedef struct {
    uint8_t      enable;
    uint16_t     preamble_len;
    uint32_t     sync_pattern;
    uint8_t      sync_len;
    uint8_t      sync_tol;
    uint16_t     sync_window;
    uint32_t     data_len;
    urn_freeze_t freeze;
    uint8_t      mon_window;
} urn_glb_cfg_t;

typedef struct {
    urn_zone_cfg_t zone;
    urn_glb_cfg_t  glb;
    uint8_t        zone_idx;
    uint8_t        load_preset;
} urn_sector_cfg_t;

/* one-cycle events toward the register block */
typedef struct {
    uint8_t sector_start;
    uint8_t sync_found;
    uint8_t sector_done;
    uint8_t aborted;
    uint8_t servo;
    uint8_t no_sync;
    uint8_t overflow;
    uint8_t drop;
    uint8_t zone_late;
    uint8_t zone_invalid;
    uint8_t comb_sat;
    uint8_t ta_start[MAX_READERS];
    uint8_t dead[MAX_READERS];
    uint8_t coef_sat[MAX_READERS];
    uint8_t target_sat;
    uint8_t ofs_limit;
    uint8_t period_held;
    uint8_t phase_unqual;
    uint8_t no_load;
} urn_event_t;

/* ============================================================================
 * Register block and zone prefetch
 * ============================================================================
 */

#define PRESET_WORDS    (PRESETS * MAX_READERS * 8)

typedef struct {
    /* shadow and committed registers */
    uint32_t ctrl[2];
    uint32_t sector_fmt[2];
    uint32_t sync_pattern[2];
    uint32_t sync_window[2];
    uint32_t data_len[2];
    uint32_t preset[2][PRESET_WORDS];
    uint8_t  commit_now;             /* commit write completes on this edge */
    uint8_t  commit_late;            /* shadows go to committed at the next edge */

    uint32_t int_enable;
    uint32_t sticky;
    uint32_t int_status;
    uint8_t  irq;
    uint32_t ta_count[MAX_READERS];
    uint32_t drop_count;
    uint32_t comb_sat_count;
    uint8_t  preset_pending;

    /* zone staging and table */
    uint32_t stage_words[ZONE_WORDS];
    uint32_t stage_mask;
    uint8_t  stage_zone;
    uint32_t table[ZONES][ZONE_WORDS];

    /* prefetch */
    uint8_t  pf_restart;             /* restart on the next edge (reset) */
    uint8_t  pf_tag;
    uint8_t  pf_count;               /* words read */
    uint8_t  burst;                  /* commit burst cycles left, RAM taken */
    uint8_t  pf_valid;
    urn_zone_cfg_t copy;

    /* active configuration */
    urn_sector_cfg_t active;
    int16_t  active_preset[MAX_READERS][FIR_TAPS];
    uint8_t  prev_zone;
    uint8_t  started_since_enable;

    /* coefficient and target snapshot */
    int16_t  snap_coef[MAX_READERS][FIR_TAPS];
    int16_t  snap_target[TARGET_TAPS];

    /* entries committed since reset, and the flag of the prefetched copy */
    uint32_t zone_valid;
    uint8_t  pf_entry_valid;

    /* capture registers and the commands of this cycle */
    uint32_t cap_ctrl;
    uint32_t cap_addr;
    uint8_t  cap_arm;
    uint8_t  cap_stop;
} urn_regs_t;

/* ============================================================================
 * Input registers
 * ============================================================================
 */

typedef struct {
    urn_adc_beat_t adc[MAX_READERS];
    urn_mark_t     mark;
    uint8_t        rg_prev;
    uint8_t        in_sector;
    uint8_t        pending;
    uint8_t        start_now;         /* an sos is issued on this edge */
    uint32_t       since_sos;
} urn_inreg_t;

/* ============================================================================
 * Front end
 * ============================================================================
 */

typedef struct {
    uint8_t  dc_mu;
    uint8_t  gain_mu_acq;
    uint8_t  gain_mu_trk;
    uint8_t  gain_target;
    int8_t   asym;
    uint16_t ta_sum_thr;
    uint8_t  ta_ovl_thr;
    uint8_t  ta_hang;
    uint16_t ta_max;
    uint16_t ta_dead;
    uint8_t  dead_level;
    uint16_t dead_beats;
    uint32_t rate;
    uint16_t preamble_len;
    uint8_t  freeze_dc;
    uint8_t  freeze_gain;
} urn_fe_cfg_t;

typedef struct {
    urn_mark_t   mark;
    urn_fe_cfg_t cfg;
    uint8_t      valid;
    uint8_t      overload;
    uint8_t      active;
    uint8_t      kill;
    uint8_t      pre;
    int32_t      u[LANES];
    int32_t      p[LANES];
    int32_t      wg[LANES];
    int32_t      w[LANES];
    int32_t      sum;
    int32_t      level;
    int32_t      l_val;
    int32_t      o_val;
    int32_t      d_step;
    int32_t      ga_step;
    uint8_t      ta;
    uint8_t      erase;
    uint8_t      ta_start;
    uint8_t      dead;
} urn_fe_stage_t;

typedef struct {
    urn_fe_cfg_t   cfg_q;
    int32_t        dc;
    int32_t        ga;
    int32_t        lp;
    int32_t        ovl;
    uint8_t        ta_on;
    int32_t        hang;
    int32_t        ta_beats;
    int32_t        quiet;
    uint8_t        quiet_fired;
    uint32_t       bits;
    urn_fe_stage_t r[LAT_FE];
} urn_fe_t;

/* ============================================================================
 * Skew buffer
 * ============================================================================
 */

#define SKEW_BEATS      16

typedef struct {
    uint32_t  beat;                   /* number of the next beat */
    int16_t   x[SKEW_BEATS][LANES];
    uint8_t   erase[SKEW_BEATS];
    urn_win_t r[LAT_SKEW];
} urn_skew_t;

/* ============================================================================
 * Interpolator
 * ============================================================================
 */

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[MAX_READERS];
    int16_t        sample[MAX_READERS][LANES];
} urn_interp_out_t;

typedef struct {
    urn_interp_out_t r[LAT_INTERP];
} urn_interp_t;

/* ============================================================================
 * Combiner
 * ============================================================================
 */

typedef struct {
    urn_comb_beat_t beat;
    uint8_t         empty[LANES];
    int16_t         branch[MAX_READERS][LANES];
    uint8_t         sat;
    uint64_t        samples;
} urn_comb_out_t;

typedef struct {
    int16_t        hist[MAX_READERS][FIR_TAPS - 1];   /* newest first */
    uint8_t        hist_erase[MAX_READERS][FIR_TAPS - 1]; /* erasure flag of each */
    uint8_t        first_q[MAX_READERS];
    uint8_t        last_q[MAX_READERS];
    urn_comb_out_t r[LAT_COMB];
} urn_comb_t;

/* ============================================================================
 * Adaptation engine
 * ============================================================================
 */

#define ADAPT_ACC_LAT   7    /* err_o to the accumulators */
#define ADAPT_UPD_LAT   (ADAPT_ACC_LAT + 1)   /* err_o to coef_o and target_o */
#define TARGET_LEAK     16
#define RESCALE_GROUP   4    /* taps read or scaled per cycle */
#define RESCALE_READS   (FIR_TAPS / RESCALE_GROUP)
#define RESCALE_READ    22   /* restore count of the first scaled read */
#define RESCALE_WRITE   4    /* read to write of a scaled tap */
#define RESCALE_DONE    (RESCALE_READ + RESCALE_READS - 1 + RESCALE_WRITE)
#define RESCALE_FRAC    8
#define RESCALE_GAIN    8    /* restore count with both gains formed */
#define RESCALE_MAX     4095
#define SHARE_FRAC      6    /* erased-lane scale, u4.6 */
#define SHARE_ONE       (1 << SHARE_FRAC)
#define SHARE_MAX       1023
#define SHARE_SUBSETS   (1 << MAX_READERS)
#define SHARE_READS     (FIR_TAPS / RESCALE_GROUP)  /* sweep steps reading four taps */
#define SHARE_PUBLISH   (SHARE_READS + 15)          /* sweep step that publishes the table */

typedef struct {
    uint8_t  valid;
    uint32_t epoch;
    int64_t  g[MAX_READERS][FIR_TAPS];
    int64_t  h[TARGET_TAPS];
    uint8_t  coef_en[MAX_READERS][FIR_TAPS];
    uint8_t  tap_en[TARGET_TAPS];
    uint8_t  contributes;            /* v, a lane of the beat contributes */
    int64_t  leak[TARGET_TAPS];      /* leak toward the zone's target, stage 5 */
    int64_t  mdiff[MAX_READERS];     /* M_r(D + 1) - R_r */
    uint8_t  lanes;                  /* L, adapted bits of the beat */
    uint8_t  mu_c;                   /* step sizes chosen in stage 4 */
    uint8_t  mu_t;
} urn_adapt_upd_t;

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[MAX_READERS];
    int16_t        sample[MAX_READERS][LANES];
    uint32_t       epoch;
} urn_adapt_in_t;

typedef struct {
    /* sector fields */
    uint8_t         first[MAX_READERS];
    uint8_t         last[MAX_READERS];
    uint8_t         target_len;
    uint8_t         coef_mu;
    uint8_t         target_mu;
    uint8_t         coef_mu_trk;
    uint8_t         target_mu_trk;
    uint16_t        mu_switch;
    uint8_t         freeze_coef;
    uint8_t         freeze_target;
    int16_t         zone_target[TARGET_TAPS];
    uint32_t        epoch;
    uint16_t        bits;              /* adapted-bit count B */

    int32_t         acc[MAX_READERS][FIR_TAPS];
    int32_t         tacc[TARGET_TAPS];
    int16_t         live[MAX_READERS][FIR_TAPS];   /* coef_o */
    int16_t         live_target[TARGET_TAPS];      /* target_o */
    int64_t         mref[MAX_READERS];  /* centroid reference R_r */

    /* delay lines to cycle D */
    urn_adapt_in_t  in_dly[LAT_COMB + LAT_PDET_DEEP];
    urn_comb_beat_t comb_dly[LAT_PDET_DEEP];
    int16_t         hist[MAX_READERS][FIR_TAPS - 1];
    uint8_t         dec_hist;          /* four newest decisions, newest in bit 0 */

    urn_adapt_upd_t upd[ADAPT_ACC_LAT];
    urn_err_beat_t  err_q;
    uint8_t         coef_sat_d[MAX_READERS];
    uint8_t         target_sat_d;
    uint8_t         coef_sat_q[MAX_READERS];
    uint8_t         target_sat_q;

    /* gain restore after a reader leaves, section 8.9 */
    uint8_t         live_set;          /* readers the coefficients are scaled for */
    uint8_t         rescale_busy;
    uint8_t         rescale_count;
    uint8_t         rescale_old;       /* live set before the loss */
    uint8_t         rescale_keep;      /* readers still live */
    int64_t         gain_all;
    int64_t         gain_keep;
    uint16_t        scale;
    int32_t         scale_in[FIR_TAPS][MAX_READERS];   /* accumulators read for scaling */
    uint8_t         undo;              /* this pass undoes a restore */
    int64_t         gain_branch[MAX_READERS];           /* g_r of the pass */
    uint8_t         rec_valid;         /* readers out with a record */
    int64_t         rec_v[MAX_READERS];
    int64_t         rec_w[MAX_READERS];
    int16_t         resp_q[MAX_READERS][FIR_TAPS];      /* Q_r(i), newest block */
    int32_t         resp_u[MAX_READERS][FIR_TAPS];      /* U_r(i), average */

    /* erased-lane scales from the branch shares */
    uint8_t         share_step;
    uint8_t         share_sweep_mask;  /* live set of the sweep */
    uint8_t         share_clean;
    int64_t         share_gain[MAX_READERS];
    int64_t         share_coef[MAX_READERS];        /* coefficient sums */
    uint16_t        share_scale[SHARE_SUBSETS];        /* scale_o */
    uint8_t         share_mask;                        /* scale_mask_o */
} urn_adapt_t;

/* ============================================================================
 * Preliminary detector
 * ============================================================================
 */

typedef struct {
    urn_baud_ctl_t ctl;
    uint8_t        erase[LANES];
} urn_pdet_ctl_t;

typedef struct {
    uint8_t        len;
    int16_t        tgt_dly[2][TARGET_TAPS];
    int32_t        metric[4];
    uint8_t        older[4];
    uint8_t        start_ctx[4];
    uint8_t        bits[4][3];        /* latest, previous, oldest block */
    urn_fast_dec_t fast[LAT_PDET_FAST];
    urn_pdet_ctl_t ctl[3];            /* beat, one before, two before */
    urn_deep_dec_t deep[LAT_PDET_DEEP - 2];
    uint8_t        best_latest;
    uint8_t        best_previous;
    int16_t        last_y;            /* last lane of the latest beat with lanes */
    int32_t        last_h[TARGET_TAPS];
    uint8_t        last_window;
} urn_pdet_t;

/* ============================================================================
 * Sector sequencer
 * ============================================================================
 */

#define LAT_SEQ         (LAT_PDET_DEEP + 3)

typedef struct {
    urn_out_beat_t beat;
    uint8_t        state;
    uint8_t        sync_found;
    uint8_t        sector_done;
    uint8_t        abort;
    uint8_t        servo;
    uint8_t        no_sync;
} urn_seq_out_t;

typedef struct {
    urn_comb_beat_t comb_dly[LAT_PDET_DEEP];
    uint8_t         any_dly[LAT_PDET_DEEP];
    uint16_t        pre_len;
    uint32_t        pattern;
    uint8_t         sync_len;
    uint8_t         sync_tol;
    uint16_t        window;
    uint32_t        data_len;
    uint8_t         open;
    uint8_t         in_data;
    uint8_t         start_pending;
    uint32_t        bitpos;
    uint32_t        hist;
    uint32_t        count;
    uint8_t         state;
    urn_seq_out_t   r[3];
} urn_seq_t;

/* ============================================================================
 * Output buffer
 * ============================================================================
 */

#define FIFO_DEPTH      128

typedef struct {
    uint64_t tdata;
    uint8_t  tkeep;
    uint8_t  tuser;
    uint8_t  tlast;
    uint8_t  first;                  /* first beat of a sector */
    uint8_t  closing;                /* closing beat of a sector */
} urn_axi_beat_t;

typedef struct {
    /* packer */
    int8_t         held[LANES];
    uint8_t        held_erase[LANES];
    uint8_t        held_n;
    uint8_t        sos_pending;
    uint8_t        sync_pending;
    urn_axi_beat_t pk[2];
    uint8_t        pk_n;

    /* admission */
    uint8_t        mode;             /* 0 none, 1 normal, 2 overflowed, 3 lost */
    uint32_t       owed;
    uint32_t       drops;
    urn_axi_beat_t skid[3];
    uint8_t        skid_n;
    urn_axi_beat_t fifo[FIFO_DEPTH];
    uint32_t       rd;
    uint32_t       wr;
    uint32_t       fifo_n;
    uint8_t        out_valid;
    urn_axi_beat_t out;
    uint8_t        overflow_q;
    uint8_t        drop_q;
} urn_obuf_t;

/* ============================================================================
 * Monitor
 * ============================================================================
 */

#define CAP_DEPTH       2048
#define CAP_WORDS       5

enum { CAP_IDLE = 0, CAP_ARMED = 1, CAP_RUNNING = 2, CAP_STOPPED = 3 };

typedef struct {
    uint8_t  eng;                    /* state that decides the beat of this cycle */
    uint32_t ctrl;                   /* CAP_CTRL taken at the arm */
    uint32_t taken;
    uint16_t wr_addr;
    uint8_t  pend;                   /* beat written on the next cycle */
    uint8_t  pend_last;
    uint16_t pend_addr;
    uint32_t pend_rec[CAP_WORDS];
    uint8_t  state;                  /* CAP_STATUS */
    uint8_t  wrapped;
    uint16_t oldest;
    uint16_t count;
    uint8_t  dec[LANES];             /* deep decisions on deep_i last cycle */
} urn_cap_t;

typedef struct {
    urn_cap_t cap;
    uint8_t  win;
    uint64_t count;
    uint64_t se;
    uint64_t sp;
    uint8_t  valid_dly[10];
    uint32_t mse_dly[10];
    uint32_t pow_dly[10];
    int32_t  snr_dly[10];
    uint32_t mse;
    uint32_t power;
    int32_t  snr;
    uint32_t slip_limit;             /* slip check, section 12.10: L */
    uint16_t slip_count;             /* C */
    uint8_t  slip_checked;           /* B */
    uint8_t  slip_over;              /* V */
    uint8_t  slip_raised;            /* R */
    uint64_t slip_se;                /* E */
    uint32_t slip_sectors;           /* sos markers seen, for the probe */
    uint8_t  slip_dly[10];
} urn_mon_t;

/* ============================================================================
 * Timing recovery and alignment (filled from sections 5 and 6)
 * ============================================================================
 */

#include "urn_m_loops.h"

/* ============================================================================
 * Whole state
 * ============================================================================
 */

typedef struct {
    urn_regs_t   regs;
    urn_inreg_t  in;
    urn_fe_t     fe[MAX_READERS];
    urn_mark_t   fe_mark[LAT_FE];
    urn_skew_t   skew[MAX_READERS];
    urn_mark_t   skew_mark[LAT_SKEW];
    urn_timing_t timing;
    urn_align_t  align;
    urn_track_t  track;
    urn_interp_t interp;
    urn_comb_t   comb;
    urn_adapt_t  adapt;
    urn_pdet_t   pdet;
    urn_seq_t    seq;
    urn_obuf_t   obuf;
    urn_mon_t    mon;
    urn_event_t  ev;
    uint64_t     cycles;
    uint64_t     sectors;
    uint64_t     out_beats;
    uint64_t     out_samples;
} urn_state_t;

/* pending APB write of this cycle */
typedef struct {
    uint8_t  valid;
    uint32_t addr;
    uint32_t data;
    uint8_t  strb;
} urn_apb_t;

/* port values of this cycle */
typedef struct {
    urn_adc_beat_t adc[MAX_READERS];
    uint8_t        rd_gate;
    uint8_t        servo_gate;
    uint8_t        zone;
    uint8_t        tready;
} urn_ports_t;

#define OUTQ_SIZE       4096

typedef struct {
    int            readers;
    int            rst_sync;
    urn_state_t    s;                /* next state, written by the units */
    urn_state_t    p;                /* state at the start of the cycle */
    urn_ports_t    in;
    urn_apb_t      apb[4];
    int            apb_n;
    urn_axi_beat_t outq[OUTQ_SIZE];
    uint32_t       outq_rd;
    uint32_t       outq_wr;
    uint32_t       cap_ram[CAP_DEPTH][CAP_WORDS];  /* kept through reset */
} urn_model_t;

/* ============================================================================
 * Unit steps: read m->p and m->in, write m->s
 * ============================================================================
 */

void urn_m_regs_reset(urn_state_t *s);
void urn_m_regs_cycle(urn_model_t *m);
void urn_m_regs_apb(urn_model_t *m, const urn_apb_t *w);
uint8_t urn_m_mask(const urn_state_t *p, int readers);
int urn_m_regs_read(const urn_model_t *m, uint32_t addr, uint32_t *data);
void urn_m_regs_decode(urn_model_t *m, const urn_apb_t *w);

void urn_m_inreg_cycle(urn_model_t *m);

void urn_m_fe_reset(urn_fe_t *f);
void urn_m_fe_cycle(urn_model_t *m, int r);

void urn_m_skew_cycle(urn_model_t *m, int r);
void urn_m_interp_cycle(urn_model_t *m);
void urn_m_timing_reset(urn_timing_t *t);
void urn_m_timing_cycle(urn_model_t *m);
void urn_m_align_reset(urn_align_t *a);
void urn_m_align_cycle(urn_model_t *m);
int32_t urn_m_align_offset(const urn_state_t *p, int r);
void urn_m_track_reset(urn_track_t *t);
void urn_m_track_cycle(urn_model_t *m);
void urn_m_track_rank(const urn_track_t *t, int readers, urn_track_rank_t *out);

void urn_m_comb_cycle(urn_model_t *m);
void urn_m_adapt_reset(urn_adapt_t *a);
void urn_m_adapt_cycle(urn_model_t *m);
void urn_m_adapt_coef(const urn_model_t *m, int16_t coef[MAX_READERS][FIR_TAPS]);
int urn_m_share_even(int live, int clean);
int32_t urn_m_adapt_target(const urn_state_t *p, int j);
void urn_m_pdet_reset(urn_pdet_t *d);
void urn_m_pdet_cycle(urn_model_t *m);
void urn_m_seq_cycle(urn_model_t *m);
void urn_m_obuf_cycle(urn_model_t *m);
void urn_m_mon_cycle(urn_model_t *m);
void urn_m_cap_cycle(urn_model_t *m, uint32_t events);

#endif
