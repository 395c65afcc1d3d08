/* ============================================================================
 * urn_m_loops.h
 * Timing recovery and alignment state
 * ============================================================================
 */

#ifndef URN_M_LOOPS_H
#define URN_M_LOOPS_H

/* ============================================================================
 * Timing recovery, section 5
 * ============================================================================
 */

#define TED_FLAG_LEN    (LAT_INTERP + LAT_COMB + LAT_PDET_FAST + 1)
#define CAND_N          16

typedef struct {
    int64_t         phase;            /* phi, Q5.22 */
    uint8_t         n_reg;
    uint32_t        t_acc;            /* Q2.30 */
    uint32_t        period;           /* T_acc >> 8, for probes */
    int64_t         cand[CAND_N];
    urn_nco_beat_t  nco;
    uint64_t        instants;
    uint8_t         tracking;
    uint8_t         flag[TED_FLAG_LEN];
    uint8_t         hist_e;
    uint8_t         hist_valid;
    int64_t         delta;            /* 2^-30 sample, registered for the period */
    uint8_t         kp;
    uint8_t         ki;
    uint8_t         freeze;
    uint32_t        gear;             /* acquisition gear count G */
    uint8_t         req;              /* reload on the next cycle */
    uint8_t         req_sos;
    uint32_t        per_sos;          /* clamped zone period of the last sos */
    int64_t         acq_phase;        /* loaded phase and period of the last load */
    uint32_t        acq_per;
    uint8_t         ref_req;          /* refinement on the next cycle */
    int32_t         ref_period;       /* period difference, 2^-22 sample */
    int32_t         ref_phase;        /* phase step, 2^-22 sample */
} urn_timing_t;

/* ============================================================================
 * Alignment estimator, section 6
 * ============================================================================
 */

#define SUBWIN_N        3
#define PERIODS_N       28

typedef struct {
    int32_t  ofs[MAX_READERS];        /* ofs_o, Q7.12 */
    int32_t  ofs_next[MAX_READERS];   /* offsets formed on cycle 0 */
    int32_t  ofs_dly[4][MAX_READERS];
    uint8_t  ofs_dly_vld[4];
    uint8_t  run;                     /* acquisition in progress */
    uint8_t  steps_on;                /* step_i added from cycle L + 14 */
    uint32_t cyc;                     /* cycles since the sector-start beat */
    uint32_t last;                    /* last window beat L */
    int32_t  dint[MAX_READERS];       /* D */
    int32_t  cfrac[MAX_READERS];      /* c */
    uint32_t rate;
    uint32_t per;
    int32_t  zero_phase;
    uint16_t corr_thr;
    int64_t  acc_i[MAX_READERS][SUBWIN_N];
    int64_t  acc_q[MAX_READERS][SUBWIN_N];
    int64_t  pre_i[MAX_READERS][SUBWIN_N];     /* sums before the last window beat */
    int64_t  pre_q[MAX_READERS][SUBWIN_N];
    int64_t  period_i[MAX_READERS][PERIODS_N]; /* short phasors, one per preamble period */
    int64_t  period_q[MAX_READERS][PERIODS_N];
    int32_t  period_end[PERIODS_N];            /* beat holding the period's last sample */
    uint8_t  coherent[MAX_READERS];            /* coherence test, from cycle L + 4 */
    uint8_t  not_member[MAX_READERS];
    uint8_t  not_clean[MAX_READERS];
    int32_t  ofs_est[MAX_READERS];    /* offsets estimated on L + 12 */
    uint8_t  est_vld;
    uint8_t  acq_load;
    int64_t  acq_phase;
    uint32_t acq_period;
    uint8_t  load_preset;             /* of the running sector */
    uint8_t  anchor_est;              /* acquisition anchor p, anchor_o */
    uint8_t  anchor_qual;             /* p qualified at this sector's estimate */
    uint8_t  anchor_load;             /* anchor_load_o, cycle L + 13 */
    uint8_t  home;
    uint8_t  away;                    /* home handed over on its quality */
    uint8_t  standin;                 /* p of the last load, shown while away */
    uint8_t  home_ok;                 /* home passed at this sector's estimate */
    uint8_t  home_present;             /* home a member and free of TA */
    uint8_t  use_rank;                /* zone entry's order stands in */
    uint8_t  fig_known[MAX_READERS];  /* tracker's figures at sector start, live readers */
    uint8_t  fig_qual[MAX_READERS];
    uint8_t  fig_back[MAX_READERS];
    uint8_t  fig_better[MAX_READERS][MAX_READERS];
    uint8_t  fig_near[MAX_READERS][MAX_READERS];
    uint8_t  fig_nearer[MAX_READERS][MAX_READERS];
    uint8_t  rank[MAX_READERS];
    uint32_t held_period;             /* zone's last tracked period */
    uint8_t  held;                    /* no member in the frequency sum */
    uint8_t  period_held;             /* period_held_o */
    uint8_t  phase_unqual;            /* phase_unqual_o */
    int64_t  late_i[MAX_READERS];     /* late phasor after the window */
    int64_t  late_q[MAX_READERS];
    uint16_t pre_len;                 /* preamble length P, bits */
    int64_t  late_end;                /* end of the late phasor, 2^-24 bit */
    uint32_t late_cycles;             /* its length in preamble cycles, 0 if none */
    uint32_t late_last;               /* last late beat */
    uint32_t late_n[MAX_READERS];     /* late cycles that the reader's preamble allows */
    uint8_t  late_cand[MAX_READERS];  /* reader sets the end of the late phasor */
    uint8_t  late_bad[MAX_READERS];   /* TA or valid low after the window */
    uint8_t  ref_member[MAX_READERS]; /* member of the frequency sum */
    uint8_t  ref_on;                  /* load issued, refinement pending */
    int64_t  ref_e;                   /* e of the load */
    uint32_t ref_t_est;               /* T_est of the load */
    int64_t  ref_lambda;              /* lambda of the acquisition anchor */
    uint8_t  ref_load;                /* refinement pulse to timing recovery */
    int32_t  ref_period;
    int32_t  ref_phase;
    uint8_t  no_load;                 /* no_load_o */
} urn_align_t;

/* anchor of the zone as read in STATUS.ANCHOR */
static inline uint8_t urn_m_zone_anchor(const urn_align_t *a)
{
    return a->away ? a->standin : a->home;
}

/* ============================================================================
 * Offset tracking, section 6.10
 * ============================================================================
 */

#define TRACK_HIST      15
#define TRACK_LAGS      16
#define TRACK_STEP_LAT  21
#define TRACK_QUAL_LAT  21
#define TRACK_MIN_LANES 64    /* contributing lanes of a block that is measured */
#define TRACK_RESP_LAT  3     /* closing beat on deep_i to resp_valid_o */

typedef struct {
    uint8_t  valid;
    int64_t  energy[MAX_READERS];              /* scaled E_r of the block */
    int64_t  weight[MAX_READERS];              /* scaled M_r, zero if not measured */
} urn_track_qual_t;

typedef struct {
    int16_t  hist[MAX_READERS][TRACK_HIST];    /* h_r[0..14], newest last */
    uint8_t  hist_erase[TRACK_HIST];           /* e[0..14], common to every reader */
    int64_t  acc[MAX_READERS][TRACK_LAGS];     /* R_r(i) of the open block */
    uint8_t  count;                            /* data-phase beats of the block */
    uint8_t  ta_seen[MAX_READERS];             /* TA since the sector start */
    uint8_t  live_run[MAX_READERS];            /* cycles in the mask out of TA, to 63 */
    uint8_t  anchor;                           /* tracking anchor a */
    uint8_t  align_mu;
    uint8_t  freeze;
    int64_t  residue[MAX_READERS];
    int64_t  noise[MAX_READERS];                /* N_r, block-to-block noise */
    int64_t  curvature[MAX_READERS];            /* U_r */
    int64_t  slope_old[MAX_READERS];            /* Pold_r */
    uint8_t  slope_seen[MAX_READERS];           /* v_r */
    int32_t  pend[TRACK_STEP_LAT - 1][MAX_READERS];
    int32_t  step[MAX_READERS];                /* step_o */
    int64_t  power[MAX_READERS];               /* sum of x^2 of the open block */
    uint32_t lanes;                            /* contributing lanes of the open block */
    urn_track_qual_t qpend[TRACK_QUAL_LAT];
    int64_t  figure[MAX_READERS];              /* Q_r */
    int64_t  weight[MAX_READERS];              /* W_r */
    uint8_t  known[MAX_READERS];
    int64_t  figure_dly[3][MAX_READERS];       /* as on the comparison stages */
    int64_t  weight_dly[3][MAX_READERS];
    uint8_t  known_dly[3][MAX_READERS];
    int16_t  resp_dly[TRACK_RESP_LAT][MAX_READERS][TRACK_LAGS];   /* R'_r(i) to resp_o */
    uint8_t  resp_valid[TRACK_RESP_LAT];
} urn_track_t;

/* quality outputs of the tracking unit */
typedef struct {
    uint8_t qual[MAX_READERS];
    uint8_t back[MAX_READERS];
    uint8_t known[MAX_READERS];
    uint8_t better[MAX_READERS][MAX_READERS];
    uint8_t near[MAX_READERS][MAX_READERS];
    uint8_t nearer[MAX_READERS][MAX_READERS];
} urn_track_rank_t;

#endif
