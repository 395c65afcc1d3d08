// =============================================================================
// urn_adapt_step.sv
// Error, gradients and steps of the joint LMS
// =============================================================================

`include "urn_assert.svh"

module urn_adapt_step
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned SHIFT_W     = 5,
  parameter int unsigned CORR_W      = 24,
  parameter int unsigned LEAK_W      = TAP_ACC_W + 2,
  parameter int unsigned STEP_W      = COEF_ACC_W + 2,
  parameter int unsigned TSTEP_W     = ERR_W + 11,
  parameter int unsigned LCOUNT_W    = $clog2(LANES + 1),
  parameter int unsigned PSHIFT_W    = 4
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  logic           [NUM_READERS-1:0]                             mask_i,
  input  urn_baud_ctl_t                                                interp_ctl_i,
  input  interp_sample_t [NUM_READERS-1:0][    LANES-1:0]              interp_i,
  input  urn_comb_beat_t                                               comb_i,
  input  urn_deep_dec_t                                                deep_i,
  input  urn_seq_state_e                                               seq_state_i,
  input  logic                                                         gen_i,
  input  logic                                                         gen_next_i,
  input  logic                                                         start_ahead_i,
  input  logic                                                         freeze_coef_i,
  input  logic                                                         freeze_target_i,
  input  logic           [            2:0]                             target_len_i,
  input  tap_t           [TARGET_TAPS-1:0]                             target_next_i,
  input  logic           [NUM_READERS-1:0][ FIR_TAPS-1:0][SHIFT_W-1:0] coef_shift_i,
  input  logic           [    SHIFT_W-1:0]                             target_shift_i,
  input  logic signed    [NUM_READERS-1:0][ FIR_TAPS-1:0][ CORR_W-1:0] corr_i,
  input  logic           [NUM_READERS-1:0][ FIR_TAPS-1:0]              tap_en_i,
  input  logic           [NUM_READERS-1:0][ PSHIFT_W-1:0]              proj_shift_i,
  input  logic signed    [TARGET_TAPS-1:0][TAP_ACC_W-1:0]              tap_acc_i,
  input  logic signed    [TARGET_TAPS-1:1][   LEAK_W-1:0]              leak_offset_i,
  output urn_err_beat_t                                                err_o,
  output interp_sample_t [NUM_READERS-1:0][    LANES-1:0]              x_deep_o,
  output logic signed    [NUM_READERS-1:0][ FIR_TAPS-1:0][ STEP_W-1:0] coef_step_o,
  output logic signed    [TARGET_TAPS-1:0][  TSTEP_W-1:0]              tap_step_o,
  output logic           [NUM_READERS-1:0]                             branch_en_o,
  output logic           [   LCOUNT_W-1:0]                             lanes_o,
  output logic                                                         gen_o,
  output logic                                                         upd_ok_o,
  output logic           [TARGET_TAPS-1:0]                             tap_upd_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned HIST_LEN = FIR_TAPS - 1;
  localparam int unsigned SEQ_LEN = HIST_LEN + LANES;
  localparam int unsigned DEC_HIST = TARGET_TAPS - 1;
  localparam int unsigned DEC_LEN = DEC_HIST + LANES;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned GRAD_W = ERR_W + INTERP_W + 3;
  localparam int unsigned TSUM_W = ERR_W + 3;
  localparam int unsigned REF_W = ERR_W;
  localparam int unsigned DELAY_X = LAT_COMB + LAT_PDET_DEEP;
  localparam int unsigned DELAY_C = LAT_PDET_DEEP;
  localparam int unsigned RAWSTEP_W = GRAD_W + 1;
  localparam int unsigned SPLIT = 13;
  localparam int unsigned MSTEP_W = GRAD_W + 8;
  localparam int unsigned MWORDS = 2 * FIR_TAPS + 1;
  localparam int unsigned SPLIT_WIDE = 17;

  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [TSUM_W-1:0] tsum_t;
  typedef logic signed [TSTEP_W-1:0] tstep_t;
  typedef logic signed [REF_W+1:0] ediff_t;
  typedef logic signed [TAP_ACC_W-1:0] tap_acc_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [RAWSTEP_W-1:0] rawstep_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [LCOUNT_W-1:0] lcount_t;
  typedef logic signed [LEAK_W-1:0] leak_t;
  typedef logic signed [MSTEP_W-1:0] mstep_t;
  typedef logic [MSTEP_W-1:0] mword_t;

  localparam rawstep_t StepMax = rawstep_t'((1 << (STEP_W - 1)) - 1);
  localparam rawstep_t StepMin = rawstep_t'(-(1 << (STEP_W - 1)));
  localparam mstep_t StepMaxWide = mstep_t'(StepMax);
  localparam mstep_t StepMinWide = mstep_t'(StepMin);
  localparam ediff_t ErrMax = ediff_t'((1 << (ERR_W - 1)) - 1);
  localparam ediff_t ErrMin = ediff_t'(-(1 << (ERR_W - 1)));

  // ===========================================================================
  // Split adder
  // ===========================================================================

  // Synthesis builds a plain sum as one ripple chain, which is too slow at the
  // step width. This forms the upper part for both carries at once and
  // selects it with the carry of the lower part. The two upper sums are
  // written in different forms so that they are not shared.
  function automatic rawstep_t add_split(input logic [RAWSTEP_W-1:0] a,
                                         input logic [RAWSTEP_W-1:0] b);
    logic [            SPLIT:0] low;
    logic [RAWSTEP_W-SPLIT-1:0] high;
    logic [RAWSTEP_W-SPLIT-1:0] high_carry;
    low        = {1'b0, a[SPLIT-1:0]} + {1'b0, b[SPLIT-1:0]};
    high       = a[RAWSTEP_W-1:SPLIT] + b[RAWSTEP_W-1:SPLIT];
    high_carry = a[RAWSTEP_W-1:SPLIT] - ~b[RAWSTEP_W-1:SPLIT];
    add_split  = $signed({low[SPLIT] ? high_carry : high, low[SPLIT-1:0]});
  endfunction

  // the same for the moment words, with a carry-in
  function automatic mstep_t add_wide(input logic [MSTEP_W-1:0] a, input logic [MSTEP_W-1:0] b,
                                      input logic carry);
    logic [          SPLIT_WIDE:0] low;
    logic [MSTEP_W-SPLIT_WIDE-1:0] high;
    logic [MSTEP_W-SPLIT_WIDE-1:0] high_carry;
    low        = {1'b0, a[SPLIT_WIDE-1:0]} + {1'b0, b[SPLIT_WIDE-1:0]} + (SPLIT_WIDE + 1)'(carry);
    high       = a[MSTEP_W-1:SPLIT_WIDE] + b[MSTEP_W-1:SPLIT_WIDE];
    high_carry = a[MSTEP_W-1:SPLIT_WIDE] - ~b[MSTEP_W-1:SPLIT_WIDE];
    add_wide   = $signed({low[SPLIT_WIDE] ? high_carry : high, low[SPLIT_WIDE-1:0]});
  endfunction

  // ===========================================================================
  // Tap weights as two signed powers of two
  // ===========================================================================

  // The weight t - 8 is sign(t, 0) x 2^shift(t, 0) + sign(t, 1) x 2^shift(t, 1).
  // The functions take constant arguments only, so their lines are kept out
  // of line coverage.
  /* verilator coverage_off */
  function automatic int term_sign(input int unsigned t, input int unsigned i);
    int weight;
    weight = int'(t) - int'(FIR_TAPS / 2);
    case (weight)
      -8, -4, -2, -1: term_sign = (i == 0) ? -1 : 0;
      -7, -6, -3:     term_sign = (i == 0) ? -1 : 1;
      -5:             term_sign = -1;
      1, 2, 4:        term_sign = (i == 0) ? 1 : 0;
      3, 6, 7:        term_sign = (i == 0) ? 1 : -1;
      5:              term_sign = 1;
      default:        term_sign = 0;
    endcase
  endfunction

  function automatic int unsigned term_shift(input int unsigned t, input int unsigned i);
    int weight;
    weight = int'(t) - int'(FIR_TAPS / 2);
    case (weight)
      -8, -7, -6, 6, 7:    term_shift = (i == 0) ? 3 : ((weight == -6 || weight == 6) ? 1 : 0);
      -5, -4, -3, 3, 4, 5: term_shift = (i == 0) ? 2 : 0;
      -2, 2:               term_shift = (i == 0) ? 1 : 0;
      default:             term_shift = 0;
    endcase
  endfunction

  function automatic int unsigned negated_terms();
    negated_terms = 0;
    for (int unsigned t = 0; t < FIR_TAPS; t++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (term_sign(t, i) < 0) negated_terms++;
      end
    end
  endfunction

  /* verilator coverage_on */

  localparam int unsigned NegTerms = negated_terms();

  // ===========================================================================
  // Delay lines to the deep decisions
  // ===========================================================================

  interp_sample_t [DELAY_X-1:0][NUM_READERS-1:0][LANES-1:0] x_pipe_q;
  urn_baud_ctl_t  [DELAY_X-1:0]                             xctl_pipe_q;
  logic           [DELAY_X-1:0]                             gen_pipe_q;
  urn_comb_beat_t [DELAY_C-1:0]                             comb_pipe_q;

  always_ff @(posedge clk_i) begin
    x_pipe_q[0] <= interp_i;
    for (int unsigned s = 1; s < DELAY_X; s++) begin
      x_pipe_q[s] <= x_pipe_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xctl_pipe_q <= '0;
      gen_pipe_q  <= '0;
      comb_pipe_q <= '0;
    end else begin
      xctl_pipe_q[0] <= interp_ctl_i;
      gen_pipe_q[0]  <= gen_i;
      comb_pipe_q[0] <= comb_i;
      for (int unsigned s = 1; s < DELAY_X; s++) begin
        xctl_pipe_q[s] <= xctl_pipe_q[s-1];
        gen_pipe_q[s]  <= gen_pipe_q[s-1];
      end
      for (int unsigned s = 1; s < DELAY_C; s++) begin
        comb_pipe_q[s] <= comb_pipe_q[s-1];
      end
    end
  end

  interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_lanes;
  urn_baud_ctl_t                               x_ctl;
  urn_comb_beat_t                              comb_d;
  logic                                        gen_e;

  assign x_lanes = x_pipe_q[DELAY_X-1];
  assign x_ctl   = xctl_pipe_q[DELAY_X-1];
  assign gen_e   = gen_pipe_q[DELAY_X-1];
  assign comb_d  = comb_pipe_q[DELAY_C-1];

  // The offset tracker takes the delayed samples from a register of its own,
  // so the cross-unit wire does not load the window of stage E.
  (* keep *) interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_deep_q;

  always_ff @(posedge clk_i) begin
    x_deep_q <= x_pipe_q[DELAY_X-2];
  end

  assign x_deep_o = x_deep_q;

  // ===========================================================================
  // Stage E: input window, decisions, error
  // ===========================================================================

  // input history, seq[0] oldest, seq[HIST_LEN + k] lane k
  interp_sample_t [NUM_READERS-1:0][HIST_LEN-1:0] xhist_q;
  interp_sample_t [NUM_READERS-1:0][HIST_LEN-1:0] xhist_d;
  interp_sample_t [NUM_READERS-1:0][ SEQ_LEN-1:0] xseq;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned i = 0; i < HIST_LEN; i++) begin
        xseq[r][i] = x_ctl.mark.sos ? interp_sample_t'(0) : xhist_q[r][HIST_LEN-1-i];
      end
      for (int unsigned k = 0; k < LANES; k++) begin
        xseq[r][HIST_LEN+k] = x_lanes[r][k];
      end
      for (int unsigned i = 0; i < HIST_LEN; i++) begin
        xhist_d[r][i] = '0;
        for (int unsigned n = 0; n <= LANES; n++) begin
          if (x_ctl.n == cnt_t'(n)) begin
            xhist_d[r][i] = xseq[r][HIST_LEN-1+n-i];
          end
        end
      end
    end
  end

  // decision history, dseq[0] oldest, dseq[DEC_HIST + k] lane k
  logic [DEC_HIST-1:0] dhist_q;
  logic [DEC_HIST-1:0] dhist_d;
  logic [ DEC_LEN-1:0] dseq;

  always_comb begin
    for (int unsigned i = 0; i < DEC_HIST; i++) begin
      dseq[i] = deep_i.ctl.mark.sos ? 1'b0 : dhist_q[DEC_HIST-1-i];
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      dseq[DEC_HIST+k] = deep_i.bits[k];
    end
    dhist_d = '0;
    for (int unsigned i = 0; i < DEC_HIST; i++) begin
      for (int unsigned n = 0; n <= LANES; n++) begin
        if (deep_i.ctl.n == cnt_t'(n)) begin
          dhist_d[i] = dseq[DEC_HIST-1+n-i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xhist_q <= '0;
      dhist_q <= '0;
    end else begin
      xhist_q <= xhist_d;
      dhist_q <= dhist_d;
    end
  end

  // error against the target on the decisions, from its own target copy
  (* keep *) tap_t [TARGET_TAPS-1:0] target_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_err_q <= '0;
    end else begin
      target_err_q <= target_next_i;
    end
  end

  err_sample_t [LANES-1:0] err;
  logic        [LANES-1:0] lane_erase;
  logic        [LANES-1:0] lane_upd;
  logic                    data_phase;
  lcount_t                 lane_count;

  assign data_phase = deep_i.ctl.mark.in_sector && (seq_state_i == SEQ_DATA);

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      ediff_t level;
      ediff_t diff;
      level = ediff_t'(0);
      for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
        if (dseq[DEC_HIST+k-j]) begin
          level = level + ediff_t'(target_err_q[j]);
        end else begin
          level = level - ediff_t'(target_err_q[j]);
        end
      end
      diff = ediff_t'(comb_d.sample[k]) - level;
      if (diff > ErrMax) begin
        err[k] = err_sample_t'(ErrMax);
      end else if (diff < ErrMin) begin
        err[k] = err_sample_t'(ErrMin);
      end else begin
        err[k] = err_sample_t'(diff);
      end
      lane_erase[k] = (cnt_t'(k) < deep_i.ctl.n) && (deep_i.erase[k] || comb_d.erase[k]);
      lane_upd[k]   = (cnt_t'(k) < deep_i.ctl.n) && !lane_erase[k] && data_phase;
    end
    lane_count = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_count = lane_count + lcount_t'(lane_upd[k]);
    end
  end

  // error toward the monitor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o     <= '0;
      err_o.ctl <= deep_i.ctl;
      for (int unsigned k = 0; k < LANES; k++) begin
        if (cnt_t'(k) < deep_i.ctl.n) begin
          err_o.erase[k]  <= lane_erase[k];
          err_o.err[k]    <= err[k];
          err_o.sample[k] <= comb_d.sample[k];
        end
      end
    end
  end

  // error and conditions toward the update pipeline
  err_sample_t [      LANES-1:0] e_upd;
  err_sample_t [      LANES-1:0] e_upd_q;
  logic        [    DEC_LEN-1:0] dseq_q;
  logic        [NUM_READERS-1:0] branch_en_e_q;
  lcount_t                       lanes_e_q;
  logic                          gen_e_q;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      e_upd[k] = lane_upd[k] ? err[k] : err_sample_t'(0);
    end
  end

  always_ff @(posedge clk_i) begin
    e_upd_q <= e_upd;
    dseq_q  <= dseq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_e_q <= '0;
      lanes_e_q     <= '0;
      gen_e_q       <= 1'b0;
    end else begin
      branch_en_e_q <= (|lane_upd && !freeze_coef_i) ? mask_i : '0;
      lanes_e_q     <= (freeze_coef_i && freeze_target_i) ? lcount_t'(0) : lane_count;
      gen_e_q       <= gen_e;
    end
  end

  // ===========================================================================
  // Stages 1 to 3: coefficient gradients, target sums
  // ===========================================================================

  grad_t [NUM_READERS-1:0][FIR_TAPS-1:0] grad_q;

  urn_adapt_grad #(
    .NUM_READERS(NUM_READERS),
    .SEQ_LEN    (SEQ_LEN),
    .GRAD_W     (GRAD_W)
  ) u_grad (
    .clk_i (clk_i),
    .xseq_i(xseq),
    .err_i (e_upd),
    .grad_o(grad_q)
  );

  // target products are sums and differences of the error, in lane pairs
  tsum_t   [TARGET_TAPS-1:1][PAIRS-1:0] tpair_d;
  tsum_t   [TARGET_TAPS-1:1][PAIRS-1:0] tpair_q;
  tsum_t   [TARGET_TAPS-1:1]            tsum_d;
  tsum_t   [TARGET_TAPS-1:1]            tsum_s2_q;
  tsum_t   [TARGET_TAPS-1:1]            tsum_s3_q;
  logic    [NUM_READERS-1:0]            branch_en_s1_q;
  logic    [NUM_READERS-1:0]            branch_en_s2_q;
  logic    [NUM_READERS-1:0]            branch_en_s3_q;
  lcount_t                              lanes_s1_q;
  lcount_t                              lanes_s2_q;
  lcount_t                              lanes_s3_q;
  logic                                 gen_s1_q;
  logic                                 gen_s2_q;
  logic                                 gen_s3_q;

  always_comb begin
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      for (int unsigned m = 0; m < PAIRS; m++) begin
        tpair_d[j][m] = tsum_t'(0);
        for (int unsigned k = 2 * m; k < 2 * m + 2; k++) begin
          if (dseq_q[DEC_HIST+k-j]) begin
            tpair_d[j][m] = tpair_d[j][m] + tsum_t'(e_upd_q[k]);
          end else begin
            tpair_d[j][m] = tpair_d[j][m] - tsum_t'(e_upd_q[k]);
          end
        end
      end
      tsum_d[j] = tsum_t'(0);
      for (int unsigned m = 0; m < PAIRS; m++) begin
        tsum_d[j] = tsum_d[j] + tpair_q[j][m];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tpair_q   <= tpair_d;
    tsum_s2_q <= tsum_d;
    tsum_s3_q <= tsum_s2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_s1_q <= '0;
      branch_en_s2_q <= '0;
      branch_en_s3_q <= '0;
      lanes_s1_q     <= '0;
      lanes_s2_q     <= '0;
      lanes_s3_q     <= '0;
      gen_s1_q       <= 1'b0;
      gen_s2_q       <= 1'b0;
      gen_s3_q       <= 1'b0;
    end else begin
      branch_en_s1_q <= branch_en_e_q;
      branch_en_s2_q <= branch_en_s1_q;
      branch_en_s3_q <= branch_en_s2_q;
      lanes_s1_q     <= lanes_e_q;
      lanes_s2_q     <= lanes_s1_q;
      lanes_s3_q     <= lanes_s2_q;
      gen_s1_q       <= gen_e_q;
      gen_s2_q       <= gen_s1_q;
      gen_s3_q       <= gen_s2_q;
    end
  end

  // ===========================================================================
  // Accumulator values and centroid correction from the store
  // ===========================================================================

  // A select of a signed packed port is unsigned, so the ports are copied
  // into arrays of signed words for the sign extension and shifts below.
  corr_t    [NUM_READERS-1:0][FIR_TAPS-1:0] corr;
  tap_acc_t [TARGET_TAPS-1:0]               tap_acc;
  leak_t    [TARGET_TAPS-1:1]               leak_offset;

  assign corr        = corr_i;
  assign tap_acc     = tap_acc_i;
  assign leak_offset = leak_offset_i;

  // ===========================================================================
  // Stage 4: step-size shifts
  // ===========================================================================

  // Both shifts round to nearest. The half is bit shift - 1 of the unshifted
  // value, registered beside the shifted one and added in stage 5.
  localparam int unsigned SHIFT_SPAN = 1 << SHIFT_W;

  typedef logic signed [SHIFT_SPAN-1:0] span_t;

  function automatic logic round_bit(input span_t value, input shift_t shift);
    round_bit = (shift != '0) && value[shift-shift_t'(1)];
  endfunction

  grad_t   [NUM_READERS-1:0][FIR_TAPS-1:0] coef_shifted_q;
  logic    [NUM_READERS-1:0][FIR_TAPS-1:0] coef_round_q;
  tstep_t  [TARGET_TAPS-1:1]               tap_shifted_q;
  logic    [TARGET_TAPS-1:1]               tap_round_q;
  logic    [NUM_READERS-1:0]               branch_en_s4_q;
  lcount_t                                 lanes_s4_q;
  logic                                    gen_s4_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        coef_shifted_q[r][t] <= grad_q[r][t] >>> coef_shift_i[r][t];
        coef_round_q[r][t]   <= round_bit(span_t'(grad_q[r][t]), coef_shift_i[r][t]);
      end
    end
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      tap_shifted_q[j] <= (tstep_t'(tsum_s3_q[j]) <<< 8) >>> target_shift_i;
      tap_round_q[j]   <= round_bit(span_t'(tstep_t'(tsum_s3_q[j]) <<< 8), target_shift_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_s4_q <= '0;
      lanes_s4_q     <= '0;
      gen_s4_q       <= 1'b0;
    end else begin
      branch_en_s4_q <= branch_en_s3_q;
      lanes_s4_q     <= lanes_s3_q;
      gen_s4_q       <= gen_s3_q;
    end
  end

  // ===========================================================================
  // Stage 5: rounding, centroid correction, target leak, step moment
  // ===========================================================================

  rawstep_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_raw_q;
  mstep_t   [NUM_READERS-1:0]               step_moment_q;
  tstep_t   [TARGET_TAPS-1:0]               tap_step_s5_q;
  logic     [NUM_READERS-1:0]               branch_en_s5_q;
  lcount_t                                  lanes_s5_q;
  logic                                     gen_s5_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        // the correction is even, so the rounding bit fills its LSB
        coef_raw_q[r][t] <= add_split(
          $unsigned(
            rawstep_t'(coef_shifted_q[r][t])
          ),
          $unsigned(
            rawstep_t'(corr_t'({corr[r][t][CORR_W-1:1], coef_round_q[r][t]})))
        );
      end
    end
    // the main tap has no step
    tap_step_s5_q[0] <= '0;
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      leak_t leak;
      leak = (leak_t'(tap_acc[j]) + leak_offset[j]) >>> TARGET_LEAK;
      tap_step_s5_q[j] <= tap_shifted_q[j] + tstep_t'(tap_round_q[j])
                        - ((lanes_s4_q != '0) ? tstep_t'(leak) : tstep_t'(0));
    end
  end

  // The first moment of the shifted gradient over the active taps is a
  // carry-save tree of the weights' signed power-of-two terms. The negated
  // terms' ones and the half for the rounding of stage 6 enter as one word.
  mword_t [NUM_READERS-1:0][MWORDS-1:0] moment_words;
  mword_t [NUM_READERS-1:0][       1:0] moment_pair;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        mstep_t step;
        step = tap_en_i[r][t] ? mstep_t'(coef_shifted_q[r][t]) : mstep_t'(0);
        for (int unsigned i = 0; i < 2; i++) begin
          mstep_t term;
          term = step <<< term_shift(t, i);
          if (term_sign(t, i) < 0) begin
            moment_words[r][2*t+i] = ~$unsigned(term);
          end else if (term_sign(t, i) > 0) begin
            moment_words[r][2*t+i] = $unsigned(term);
          end else begin
            moment_words[r][2*t+i] = mword_t'(0);
          end
        end
      end
      moment_words[r][MWORDS-1] = mword_t'(NegTerms) + (mword_t'(1) << (proj_shift_i[r] - 1'b1));
    end
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_moment
    urn_csa_tree #(
      .WIDTH(MSTEP_W),
      .WORDS(MWORDS),
      .KEEP (2)
    ) u_moment_tree (
      .words_i(moment_words[r]),
      .words_o(moment_pair[r])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      step_moment_q[r] <= add_wide(moment_pair[r][0], moment_pair[r][1], 1'b0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_s5_q <= '0;
      lanes_s5_q     <= '0;
      gen_s5_q       <= 1'b0;
    end else begin
      branch_en_s5_q <= branch_en_s4_q;
      lanes_s5_q     <= lanes_s4_q;
      gen_s5_q       <= gen_s4_q;
    end
  end

  // ===========================================================================
  // Stage 6: step moment removed, step limit
  // ===========================================================================

  step_t   [NUM_READERS-1:0][FIR_TAPS-1:0] coef_step_q;
  tstep_t  [TARGET_TAPS-1:0]               tap_step_q;
  logic    [NUM_READERS-1:0]               branch_en_s6_q;
  lcount_t                                 lanes_s6_q;
  logic                                    gen_s6_q;

  // Whether stage 7 writes the count and the target is decided a cycle
  // ahead. The next cycle's sector start is already in the marker delay line,
  // so the discard of section 8.3 stays off those paths.
  logic                   upd_ok_d;
  logic                   upd_ok_q;
  logic [TARGET_TAPS-1:0] tap_upd_q;

  assign upd_ok_d = (gen_s5_q == (start_ahead_i ? !gen_next_i : gen_next_i));

  // The weight times the rounded moment is subtracted as up to two shifted
  // terms. Each term that is added to the negative step takes its one as the
  // free carry LSB or the carry-in of the sum.
  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      mstep_t share;
      share = step_moment_q[r] >>> proj_shift_i[r];
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        mstep_t [1:0] term;
        logic   [1:0] plus;
        mstep_t       raw;
        mstep_t       half_sum;
        mword_t       half_carry;
        for (int unsigned i = 0; i < 2; i++) begin
          plus[i] = (term_sign(t, i) > 0);
          if (term_sign(t, i) > 0) begin
            term[i] = ~(share <<< term_shift(t, i));
          end else if (term_sign(t, i) < 0) begin
            term[i] = share <<< term_shift(t, i);
          end else begin
            term[i] = mstep_t'(0);
          end
        end
        raw = mstep_t'(coef_raw_q[r][t]);
        half_sum = raw ^ term[0] ^ term[1];
        half_carry = {
          (raw[MSTEP_W-2:0] & term[0][MSTEP_W-2:0])
                      | (raw[MSTEP_W-2:0] & term[1][MSTEP_W-2:0])
                      | (term[0][MSTEP_W-2:0] & term[1][MSTEP_W-2:0]),
          plus[0]
        };
        raw = add_wide($unsigned(half_sum), half_carry, plus[1]);
        // A step beyond 26 bits always clamps, so limiting it here changes no
        // result and keeps the accumulator add short.
        if (raw > StepMaxWide) begin
          coef_step_q[r][t] <= step_t'(StepMax);
        end else if (raw < StepMinWide) begin
          coef_step_q[r][t] <= step_t'(StepMin);
        end else begin
          coef_step_q[r][t] <= step_t'(raw);
        end
      end
    end
    tap_step_q <= tap_step_s5_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_s6_q <= '0;
      lanes_s6_q     <= '0;
      gen_s6_q       <= 1'b0;
      upd_ok_q       <= 1'b1;
      tap_upd_q      <= '0;
    end else begin
      branch_en_s6_q <= branch_en_s5_q;
      lanes_s6_q     <= lanes_s5_q;
      gen_s6_q       <= gen_s5_q;
      upd_ok_q       <= upd_ok_d;
      // the main tap never adapts
      tap_upd_q[0]   <= 1'b0;
      for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
        tap_upd_q[j] <= upd_ok_d && !freeze_target_i && (3'(j) < target_len_i);
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign coef_step_o = coef_step_q;
  assign tap_step_o  = tap_step_q;
  assign branch_en_o = branch_en_s6_q;
  assign lanes_o     = lanes_s6_q;
  assign gen_o       = gen_s6_q;
  assign upd_ok_o    = upd_ok_q;
  assign tap_upd_o   = tap_upd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(deep_meets_comb_a, deep_i.ctl == comb_d.ctl)
  `URN_ASSERT(deep_meets_input_a, deep_i.ctl == x_ctl)
  `URN_ASSERT(x_deep_copy_a, x_deep_o == x_lanes)
  `URN_ASSERT(target_err_copy_a, target_err_q == $past(target_next_i))
  `URN_STATIC_ASSERT(delay_depth_a, (DELAY_X >= 2) && (DELAY_C >= 1))

endmodule
