// =============================================================================
// urn_tdmr_pkg.sv
// Shared types, widths and latencies of the combiner
// =============================================================================

package urn_tdmr_pkg;

  // ===========================================================================
  // Dimensions
  // ===========================================================================

  localparam int unsigned MAX_READERS = 3;
  localparam int unsigned LANES = 8;
  localparam int unsigned CNT_W = 4;  // baud count per beat, 0 to 8
  localparam int unsigned LANE_IDX_W = 3;
  localparam int unsigned ZONES = 32;
  localparam int unsigned ZONE_W = 5;
  localparam int unsigned ZONE_WORDS = 16;
  localparam int unsigned PRESETS = 4;
  localparam int unsigned PRESET_W = 2;

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  // samples along the path
  localparam int unsigned ADC_W = 6;
  localparam int unsigned FE_W = 8;
  localparam int unsigned INTERP_W = 10;
  localparam int unsigned COMB_W = 12;
  localparam int unsigned OUT_W = 8;
  localparam int unsigned ERR_W = 13;
  localparam int unsigned TED_W = 2 * COMB_W + 1;  // Mueller-Muller output

  // equalizer and target
  localparam int unsigned FIR_TAPS = 16;
  localparam int unsigned TAPCNT_W = 5;
  localparam int unsigned COEF_W = 12;
  localparam int unsigned COEF_ACC_W = 24;
  localparam int unsigned TARGET_TAPS = 5;
  localparam int unsigned TAP_W = 10;
  localparam int unsigned TAP_ACC_W = 22;
  localparam int unsigned TARGET_LEAK = 16;  // leak of the target toward the zone's, right shift
  localparam int unsigned SHARE_SCALE_W = 10;  // erased-lane scale, u4.6
  localparam int unsigned SHARE_SCALE_FRAC = 6;

  // active FIR taps: N clamped to 8..16, window of N taps centred on tap 8 (comb, adapt)
  function automatic logic [FIR_TAPS-1:0] fir_window(input logic [TAPCNT_W-1:0] taps);
    int unsigned count;
    int unsigned first;
    count = 32'(taps);
    if (count < 32'd8) begin
      count = 32'd8;
    end else if (count > 32'd16) begin
      count = 32'd16;
    end
    first = FIR_TAPS / 2 - count / 2;
    for (int unsigned t = 0; t < FIR_TAPS; t++) begin
      fir_window[t] = (t >= first) && (t < first + count);
    end
  endfunction

  // preliminary detector (pdet)
  localparam int unsigned PDET_WINDOWS = 32;  // 5-bit decision windows
  localparam int unsigned PDET_REF_W = 11;  // reference level in quarter LSBs
  localparam int unsigned PDET_BM_W = 8;
  localparam int unsigned PDET_PAIR_W = 9;
  localparam int unsigned PDET_HALF_W = 10;
  localparam int unsigned PDET_BLOCK_W = 11;
  localparam int unsigned PDET_METRIC_W = 14;  // modulo path metric

  // preliminary detector: winner of four candidates from later[i][j], set when
  // candidate j > i is strictly better than i, so ties go to the lowest index
  function automatic logic [1:0] pdet_winner(input logic [2:0][3:0] later);
    logic [1:0] best;
    best = 2'd0;
    if (later[0][1] && !later[1][2] && !later[1][3]) begin
      best = 2'd1;
    end
    if (later[0][2] && later[1][2] && !later[2][3]) begin
      best = 2'd2;
    end
    if (later[0][3] && later[1][3] && later[2][3]) begin
      best = 2'd3;
    end
    return best;
  endfunction

  // timing: period Q2.22 unsigned, phase Q5.22 signed
  localparam int unsigned NCO_FRAC_W = 22;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned PHASE_W = 27;
  localparam int unsigned RATE_W = 24;  // baud per sample, Q0.24

  // lane position handed to the interpolator, Q5.12 signed
  localparam int unsigned POS_FRAC_W = 12;
  localparam int unsigned POS_W = 17;

  // reader offset Q7.12 signed, programmed delay Q6.6 unsigned
  localparam int unsigned OFS_FRAC_W = 12;
  localparam int unsigned OFS_W = 19;
  localparam int unsigned DELAY_W = 12;

  // reader index: acquisition and tracking anchors
  localparam int unsigned READER_W = 2;

  // offset limits of the OFS_LIMIT event, one sample inside the clamp
  localparam int OFS_LIMIT_LOW = -(1 << OFS_FRAC_W);
  localparam int OFS_LIMIT_HIGH = 51 * (1 << OFS_FRAC_W);

  // decision-directed offset tracking
  localparam int unsigned TRACK_HIST = 15;  // history samples per reader
  localparam int unsigned TRACK_LAGS = 16;  // lags 0 to 15
  localparam int unsigned TRACK_BLOCK = 31;  // data beats per block
  localparam int unsigned TRACK_BLOCK_W = 5;
  localparam int unsigned TRACK_CORR_SHIFT = 4;  // R to R'
  localparam int unsigned TRACK_RESP_W = 16;  // R'_r(i), s16
  localparam int unsigned TRACK_STEP_LAT = 21;  // closing beat on deep_i to step_o

  // The estimation noise of the 14 lag sums adds about 13 / m to a block's
  // figure, so a block of fewer contributing lanes (a full one holds 90 to 248)
  // updates neither the own-track figures nor the noise measure.
  localparam int unsigned TRACK_MIN_LANES = 64;

  // acquisition: x round(2^18 / C) with C of 8 or 8.75 preamble cycles per
  // sub-window (align)
  localparam int unsigned SCALE_NARROW = 29959;  // 2^18 / 8.75, and 2^15 for 8

  function automatic logic signed [47:0] per_cycles(input logic signed [47:0] x, input logic wide);
    return wide ? (x <<< 15) : x * signed'(48'(SCALE_NARROW));
  endfunction

  // bit length of a folded magnitude, the highest set bit plus one (align)
  function automatic int unsigned bit_length(input logic [63:0] folded);
    bit_length = 0;
    for (int unsigned b = 0; b < 64; b++) begin
      if (folded[b]) begin
        bit_length = b + 1;
      end
    end
  endfunction

  // interpolator window: samples WIN_FIRST to WIN_FIRST + WIN_LEN - 1 of the beat
  localparam int WIN_FIRST = -11;
  localparam int unsigned WIN_LEN = 30;

  // Farrow sub-filter outputs at base positions -2 to 8 (interp)
  localparam int FARROW_BASE_FIRST = -2;
  localparam int unsigned FARROW_BASES = 11;
  localparam int unsigned FARROW_SUBFILTERS = 4;
  localparam int unsigned FARROW_V_W = 16;
  localparam int unsigned FARROW_V_FRAC = 5;

  // ===========================================================================
  // Pipeline latencies in cycles
  // ===========================================================================

  localparam int unsigned LAT_IN = 1;  // input registers
  localparam int unsigned LAT_FE = 5;  // front end after the input registers
  localparam int unsigned LAT_SKEW = 4;  // skew buffer with look-ahead
  localparam int unsigned SKEW_BASE = 13;  // skew base delay in samples
  localparam int unsigned LAT_INTERP = 4;  // lane select, Estrin in three stages
  localparam int unsigned LAT_COMB = 3;  // products, tree, branch sum
  localparam int unsigned LAT_PDET_FAST = 5;   // detector to fast decisions and Mueller-Muller outputs
  localparam int unsigned LAT_NCO = 2;  // error sum with candidates, phase register
  localparam int unsigned LAT_PDET_DEEP = 7;  // detector to deep decisions
  localparam int unsigned LAT_SEQ_SEARCH = 3;  // sync search after deep decisions
  localparam int unsigned LAT_SEQ = LAT_PDET_DEEP + LAT_SEQ_SEARCH;  // comb_o to out beat
  localparam int unsigned LAT_TIMING_LOOP = LAT_INTERP + LAT_COMB + LAT_PDET_FAST + LAT_NCO;
  localparam int unsigned PIPE_CLEAR = 64;  // beats between sector starts

  // ===========================================================================
  // Sample and coefficient types
  // ===========================================================================

  typedef logic signed [ADC_W-1:0] adc_sample_t;
  typedef logic signed [FE_W-1:0] fe_sample_t;
  typedef logic signed [INTERP_W-1:0] interp_sample_t;
  typedef logic signed [FARROW_V_W-1:0] farrow_v_t;  // (interp)
  typedef logic signed [COMB_W-1:0] comb_sample_t;
  typedef logic signed [TED_W-1:0] ted_t;
  typedef logic signed [OUT_W-1:0] out_sample_t;
  typedef logic signed [ERR_W-1:0] err_sample_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [SHARE_SCALE_W-1:0] share_scale_t;
  typedef logic signed [TAP_W-1:0] tap_t;
  typedef logic [PERIOD_W-1:0] period_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic [RATE_W-1:0] rate_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [OFS_W-1:0] ofs_t;
  typedef logic [OFS_FRAC_W-1:0] frac_t;
  typedef logic [DELAY_W-1:0] delay_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // ===========================================================================
  // Sector markers
  // ===========================================================================

  // Markers ride with the beat on which read gate and servo gate were sampled.
  typedef struct packed {
    logic in_sector;  // beat belongs to a sector
    logic sos;        // first beat of a sector
    logic eos;        // first beat after a sector
    logic eos_servo;  // with eos: closed by servo gate
    logic servo;      // servo gate high on this beat
  } urn_mark_t;

  // ===========================================================================
  // Beats between units
  // ===========================================================================

  // one reader at the ports
  typedef struct packed {
    logic                            valid;
    logic                            overload;
    adc_sample_t [LANES-1:0] sample;
  } urn_adc_beat_t;

  // one reader after its front end
  typedef struct packed {
    logic                           erase;  // TA, valid low or dead
    fe_sample_t [LANES-1:0] sample;
  } urn_fe_beat_t;

  // one reader's interpolator window
  typedef struct packed {
    logic                                                erase;
    frac_t                                               comp;   // ceil(d) - d, Q0.12
    farrow_v_t [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] v;      // sub-filter outputs (interp)
  } urn_win_t;

  // baud instants of one beat from the NCO
  typedef struct packed {
    cnt_t             n;
    pos_t [LANES-1:0] pos;  // phi + kT, Q5.12 samples
  } urn_nco_beat_t;

  // baud-rate beat control, shared by every reader
  typedef struct packed {
    urn_mark_t mark;
    cnt_t      n;
  } urn_baud_ctl_t;

  // combined stream
  typedef struct packed {
    urn_baud_ctl_t                    ctl;
    logic [LANES-1:0]                 erase;
    comb_sample_t [LANES-1:0] sample;
  } urn_comb_beat_t;

  // fast decisions and Mueller-Muller outputs for the timing loop
  typedef struct packed {
    cnt_t             n;
    logic [LANES-1:0] erase;
    logic [LANES-1:0] bits;   // 1 is +1
    ted_t [LANES-1:0] ted;    // y[k] r[k-1] - y[k-1] r[k]
  } urn_fast_dec_t;

  // deep decisions for adaptation, alignment, monitor and sync search
  typedef struct packed {
    urn_baud_ctl_t    ctl;
    logic [LANES-1:0] erase;
    logic [LANES-1:0] bits;
  } urn_deep_dec_t;

  // equalizer error against the target on deep decisions
  typedef struct packed {
    urn_baud_ctl_t                    ctl;
    logic [LANES-1:0]                 erase;
    err_sample_t [LANES-1:0]          err;
    comb_sample_t [LANES-1:0] sample;
  } urn_err_beat_t;

  // output beat from the sequencer to the packer
  typedef struct packed {
    cnt_t                            n;           // lanes 0 to n-1 belong to the sector
    logic                            sos;         // lane 0 is the first sample of the sector
    logic                            data_start;  // lane data_lane is the first data bit
    logic [LANE_IDX_W-1:0]           data_lane;
    logic                            close;       // sector closes after lane n-1
    logic                            close_err;   // closing beat carries erasure
    logic [LANES-1:0]                erase;
    out_sample_t [LANES-1:0] sample;
  } urn_out_beat_t;

  // packed output beat inside the output buffer
  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic [2:0]              user;   // sector start, sync found, erasure
    logic [LANES-1:0]        keep;
    out_sample_t [LANES-1:0] data;
  } urn_axis_beat_t;

  // ===========================================================================
  // Sector sequence
  // ===========================================================================

  typedef enum logic [2:0] {
    SEQ_IDLE        = 3'd0,
    SEQ_ACQUIRE     = 3'd1,
    SEQ_SYNC_SEARCH = 3'd2,
    SEQ_DATA        = 3'd3,
    SEQ_END         = 3'd4
  } urn_seq_state_e;

  typedef enum logic [1:0] {
    CLOSE_DONE    = 2'd0,
    CLOSE_ABORT   = 2'd1,
    CLOSE_SERVO   = 2'd2,
    CLOSE_NO_SYNC = 2'd3
  } urn_close_e;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // one zone table entry, decoded
  typedef struct packed {
    period_t                              period;         // nominal T, Q2.22
    rate_t                                rate;           // nominal 1/T, Q0.24
    delay_t [MAX_READERS-1:0]             delay;          // Q6.6 samples
    logic [MAX_READERS-1:0]               reader_en;
    logic [MAX_READERS-1:0][TAPCNT_W-1:0] fir_taps;       // 8 to 16
    logic [2:0]                           target_len;     // 3 to 5
    tap_t [TARGET_TAPS-1:0]               target;         // tap 0 is the main tap
    logic [PRESET_W-1:0]                  preset_sel;
    logic [3:0]                           coef_mu;        // step sizes, right shifts
    logic [3:0]                           target_mu;
    logic [3:0]                           align_mu;
    logic [3:0]                           timing_kp;      // loop gains, right shifts
    logic [3:0]                           timing_ki;
    logic [3:0]                           dc_mu;
    logic [3:0]                           gain_mu_acq;
    logic [3:0]                           gain_mu_trk;
    logic [7:0]                           gain_target;    // mean absolute value
    logic [MAX_READERS-1:0][7:0]          asym;           // signed, per reader
    logic [9:0]                           ta_sum_thr;
    logic [3:0]                           ta_ovl_thr;
    logic [7:0]                           ta_hang;
    logic [11:0]                          ta_max;         // beats before the DC loop resumes
    logic [11:0]                          ta_dead;        // further beats before dead
    logic [7:0]                           dead_level;
    logic [11:0]                          dead_beats;
    logic [11:0]                          corr_thr;       // correlation magnitude
    logic signed [11:0]                   zero_phase;     // Q2.10 samples
    logic [4:0]                           coef_mu_trk;    // step sizes after mu_switch
    logic [4:0]                           target_mu_trk;
    logic [15:0]                          mu_switch;      // adapted bits before the switch
    logic [MAX_READERS-1:0][1:0]          reader_rank;    // first-sector order, 0 best
  } urn_zone_cfg_t;

  // adaptation and loop freeze bits
  typedef struct packed {
    logic coef;
    logic target;
    logic align;
    logic timing;
    logic gain;
    logic dc;
  } urn_freeze_t;

  // sector format and global controls
  typedef struct packed {
    logic        enable;
    logic [11:0] preamble_len;  // bits
    logic [31:0] sync_pattern;
    logic [5:0]  sync_len;      // 1 to 32 bits
    logic [4:0]  sync_tol;
    logic [11:0] sync_window;   // bits after the preamble
    logic [19:0] data_len;      // bits
    urn_freeze_t freeze;
    logic [3:0]  mon_window;    // log2 bits
  } urn_glb_cfg_t;

  // configuration taken by every unit with the sector-start marker
  typedef struct packed {
    urn_zone_cfg_t     zone;
    urn_glb_cfg_t      glb;
    logic [ZONE_W-1:0] zone_idx;
    logic              load_preset;  // zone changed or requested
  } urn_sector_cfg_t;

  // ===========================================================================
  // Events and status toward the register block
  // ===========================================================================

  // one-cycle events
  typedef struct packed {
    logic                   sector_start;
    logic                   sync_found;
    logic                   sector_done;
    logic                   aborted;
    logic                   servo;
    logic                   no_sync;
    logic                   overflow;
    logic                   drop;          // one beat dropped
    logic                   zone_late;
    logic                   zone_invalid;  // start refused, entry never committed
    logic                   comb_sat;      // one sample saturated
    logic [MAX_READERS-1:0] ta_start;
    logic [MAX_READERS-1:0] dead;
    logic [MAX_READERS-1:0] coef_sat;
    logic                   target_sat;
    logic                   ofs_limit;     // an active offset near the clamp
    logic                   period_held;   // no qualified reader at acquisition
    logic                   phase_unqual;  // zero phase from an unqualified reader
    logic                   no_load;       // no clean reader at acquisition
    logic                   slip;          // two blocks in a row over the slip limit
  } urn_event_t;

  // monitor results
  typedef struct packed {
    logic               valid;   // updated this cycle
    logic [31:0]        mse;     // mean err^2 over the window
    logic [31:0]        power;   // mean sample^2
    logic signed [15:0] snr_db;  // Q8.8 dB
  } urn_mon_result_t;

  // ===========================================================================
  // Capture buffer
  // ===========================================================================

  localparam int unsigned CAP_DEPTH = 2048;
  localparam int unsigned CAP_ADDR_W = 11;
  localparam int unsigned CAP_W = 156;  // four 39-bit macros side by side
  localparam int unsigned CAP_SEL_W = 5;
  localparam int unsigned EVENT_W = 26;  // bits of STICKY and INT_STATUS

  typedef enum logic [1:0] {
    CAP_IDLE    = 2'd0,
    CAP_ARMED   = 2'd1,
    CAP_RUNNING = 2'd2,
    CAP_STOPPED = 2'd3
  } urn_cap_state_e;

  // CAP_CTRL, taken by the capture at arm
  typedef struct packed {
    logic                 source;     // 0 input beats, 1 output side
    logic                 wrap;
    logic [2:0]           err_shift;
    logic                 start_en;
    logic [CAP_SEL_W-1:0] start_sel;  // event bit position
    logic                 stop_en;
    logic [CAP_SEL_W-1:0] stop_sel;
  } urn_cap_cfg_t;

  // register block to capture
  typedef struct packed {
    urn_cap_cfg_t          cfg;
    logic                  arm;      // CMD.CAP_ARM completes
    logic                  stop;     // CMD.CAP_STOP completes
    logic [EVENT_W-1:0]    events;   // event bits of the previous cycle
    logic                  rd;       // APB read of one beat
    logic [CAP_ADDR_W-1:0] rd_addr;
  } urn_cap_ctl_t;

  // capture to register block
  typedef struct packed {
    urn_cap_state_e        state;
    logic                  wrapped;
    logic [CAP_ADDR_W:0]   count;    // beats stored, 0 to 2048
    logic [CAP_ADDR_W-1:0] oldest;
  } urn_cap_status_t;

endpackage
