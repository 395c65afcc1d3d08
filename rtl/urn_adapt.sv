// =============================================================================
// urn_adapt.sv
// Live coefficients and target, error and joint LMS
// =============================================================================

`include "urn_assert.svh"

module urn_adapt
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                                 cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef_i,
  input  logic            [NUM_READERS-1:0]               mask_i,
  input  urn_mark_t                                       win_mark_i,
  input  urn_baud_ctl_t                                   interp_ctl_i,
  input  interp_sample_t  [NUM_READERS-1:0][   LANES-1:0] interp_i,
  // verilator lint_off UNUSEDSIGNAL
  input  logic            [NUM_READERS-1:0]               interp_erase_i,
  // verilator lint_on UNUSEDSIGNAL
  input  urn_comb_beat_t                                  comb_i,
  input  urn_deep_dec_t                                   deep_i,
  input  urn_seq_state_e                                  seq_state_i,
  output coef_t           [NUM_READERS-1:0][FIR_TAPS-1:0] coef_o,
  output tap_t            [TARGET_TAPS-1:0]               target_o,
  output urn_err_beat_t                                   err_o,
  output interp_sample_t  [NUM_READERS-1:0][   LANES-1:0] x_deep_o,
  output logic            [NUM_READERS-1:0]               coef_sat_o,
  output logic                                            target_sat_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned HIST_LEN   = FIR_TAPS - 1;
  localparam int unsigned SEQ_LEN    = HIST_LEN + LANES;
  localparam int unsigned DEC_HIST   = TARGET_TAPS - 1;
  localparam int unsigned DEC_LEN    = DEC_HIST + LANES;
  localparam int unsigned PAIRS      = LANES / 2;
  localparam int unsigned GRAD_W     = ERR_W + INTERP_W + 3;
  localparam int unsigned TSUM_W     = ERR_W + 3;
  localparam int unsigned TSTEP_W    = TSUM_W + 8;
  localparam int unsigned REF_W      = ERR_W;
  localparam int unsigned DELAY_X    = LAT_COMB + LAT_PDET_DEEP;
  localparam int unsigned DELAY_C    = LAT_PDET_DEEP;
  localparam int unsigned MOMENT_W   = 20;
  localparam int unsigned CORR_W     = MOMENT_W + 4;
  localparam int unsigned STEP_W     = COEF_ACC_W + 2;
  localparam int unsigned RAWSTEP_W  = GRAD_W + 1;
  localparam int unsigned ACC_FRAC_W = COEF_ACC_W - COEF_W;
  localparam int unsigned TAP_FRAC_W = TAP_ACC_W - TAP_W;
  localparam int unsigned AHEAD      = LAT_INTERP - 1;
  localparam int unsigned BITS_W     = 16;
  localparam int unsigned SHIFT_W    = 5;
  localparam int unsigned LCOUNT_W   = $clog2(LANES + 1);
  localparam int unsigned LEAK_W     = TAP_ACC_W + 2;
  localparam int unsigned SPLIT      = 13;

  typedef logic signed [GRAD_W-1:0]     grad_t;
  typedef logic signed [TSUM_W-1:0]     tsum_t;
  typedef logic signed [TSTEP_W-1:0]    tstep_t;
  typedef logic signed [REF_W+1:0]      ediff_t;
  typedef logic signed [COEF_ACC_W-1:0] coef_acc_t;
  typedef logic signed [TAP_ACC_W-1:0]  tap_acc_t;
  typedef logic signed [MOMENT_W-1:0]   moment_t;
  typedef logic signed [CORR_W-1:0]     corr_t;
  typedef logic signed [STEP_W-1:0]     step_t;
  typedef logic signed [RAWSTEP_W-1:0]  rawstep_t;
  typedef logic signed [STEP_W:0]       coef_sum_t;
  typedef logic signed [TSTEP_W:0]      tap_sum_t;
  typedef logic        [FIR_TAPS-1:0]   tap_mask_t;
  typedef logic        [BITS_W-1:0]     bits_t;
  typedef logic        [SHIFT_W-1:0]    shift_t;
  typedef logic        [LCOUNT_W-1:0]   lcount_t;
  typedef logic signed [LEAK_W-1:0]     leak_t;

  localparam rawstep_t  StepMax    = rawstep_t'((1 << (STEP_W - 1)) - 1);
  localparam rawstep_t  StepMin    = rawstep_t'(-(1 << (STEP_W - 1)));
  localparam coef_sum_t CoefAccMax = coef_sum_t'((1 << (COEF_ACC_W - 1)) - 1);
  localparam coef_sum_t CoefAccMin = coef_sum_t'(-(1 << (COEF_ACC_W - 1)));
  localparam tap_sum_t  TapAccMax  = tap_sum_t'((1 << (TAP_ACC_W - 1)) - 1);
  localparam tap_sum_t  TapAccMin  = tap_sum_t'(-(1 << (TAP_ACC_W - 1)));
  localparam ediff_t    ErrMax     = ediff_t'((1 << (ERR_W - 1)) - 1);
  localparam ediff_t    ErrMin     = ediff_t'(-(1 << (ERR_W - 1)));

  // ===========================================================================
  // Split adders
  // ===========================================================================

  // Synthesis builds a plain sum as one ripple chain, which is too slow at the
  // step and accumulator widths. These form the upper part for both carries
  // at once and select it with the carry of the lower part. The two upper
  // sums are written in different forms so that they are not shared.
  function automatic rawstep_t add_split(input logic [RAWSTEP_W-1:0] a,
                                         input logic [RAWSTEP_W-1:0] b);
    logic [SPLIT:0]             low;
    logic [RAWSTEP_W-SPLIT-1:0] high;
    logic [RAWSTEP_W-SPLIT-1:0] high_carry;
    low        = {1'b0, a[SPLIT-1:0]} + {1'b0, b[SPLIT-1:0]};
    high       = a[RAWSTEP_W-1:SPLIT] + b[RAWSTEP_W-1:SPLIT];
    high_carry = a[RAWSTEP_W-1:SPLIT] - ~b[RAWSTEP_W-1:SPLIT];
    add_split  = $signed({low[SPLIT] ? high_carry : high, low[SPLIT-1:0]});
  endfunction

  function automatic coef_sum_t sub_split(input logic [STEP_W:0] a, input logic [STEP_W:0] b);
    logic [SPLIT:0]             low;
    logic [STEP_W+1-SPLIT-1:0]  high;
    logic [STEP_W+1-SPLIT-1:0]  high_borrow;
    low         = {1'b0, a[SPLIT-1:0]} - {1'b0, b[SPLIT-1:0]};
    high        = a[STEP_W:SPLIT] - b[STEP_W:SPLIT];
    high_borrow = a[STEP_W:SPLIT] + ~b[STEP_W:SPLIT];
    sub_split   = $signed({low[SPLIT] ? high_borrow : high, low[SPLIT-1:0]});
  endfunction

  // ===========================================================================
  // Sector start, one cycle ahead of the combiner input
  // ===========================================================================

  // The marker at the interpolator input is delayed to the cycle before its
  // beat reaches the combiner, so a preset is live for the sos beat itself.
  // The load is decided a cycle earlier still, from the same delay line,
  // which keeps the configuration port off the accumulator path. cfg_i is
  // stable for PIPE_CLEAR beats around a start.
  urn_mark_t [AHEAD-1:0] mark_ahead_q;
  urn_mark_t             mark_check_q;
  logic                  sector_start;
  logic                  load_q;
  logic                  load;
  logic                  gen_q;
  logic                  gen_d;

  assign sector_start = mark_ahead_q[AHEAD-1].sos;
  assign load         = load_q;
  assign gen_d        = sector_start ? !gen_q : gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_ahead_q <= '0;
      mark_check_q <= '0;
      load_q       <= 1'b0;
      gen_q        <= 1'b0;
    end else begin
      mark_ahead_q[0] <= win_mark_i;
      for (int unsigned s = 1; s < AHEAD; s++) begin
        mark_ahead_q[s] <= mark_ahead_q[s-1];
      end
      mark_check_q <= mark_ahead_q[AHEAD-1];
      load_q       <= mark_ahead_q[AHEAD-2].sos && cfg_i.load_preset;
      gen_q        <= gen_d;
    end
  end

  // sector fields, registered on the start cycle
  tap_mask_t [NUM_READERS-1:0] tap_en_q;
  logic      [            2:0] target_len_q;
  logic      [            2:0] target_len_d;
  shift_t                      coef_mu_q;
  shift_t                      target_mu_q;
  shift_t                      coef_mu_trk_q;
  shift_t                      target_mu_trk_q;
  bits_t                       mu_switch_q;
  logic                        freeze_coef_q;
  logic                        freeze_target_q;
  shift_t                      coef_mu_d;
  shift_t                      target_mu_d;
  shift_t                      coef_mu_trk_d;
  shift_t                      target_mu_trk_d;
  bits_t                       mu_switch_d;
  leak_t [TARGET_TAPS-1:1]     leak_offset_q;

  assign coef_mu_d       = sector_start ? shift_t'(cfg_i.zone.coef_mu) : coef_mu_q;
  assign target_mu_d     = sector_start ? shift_t'(cfg_i.zone.target_mu) : target_mu_q;
  assign coef_mu_trk_d   = sector_start ? cfg_i.zone.coef_mu_trk : coef_mu_trk_q;
  assign target_mu_trk_d = sector_start ? cfg_i.zone.target_mu_trk : target_mu_trk_q;
  assign mu_switch_d     = sector_start ? cfg_i.zone.mu_switch : mu_switch_q;
  assign target_len_d    = sector_start ? cfg_i.zone.target_len : target_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_en_q        <= '0;
      target_len_q    <= '0;
      coef_mu_q       <= '0;
      target_mu_q     <= '0;
      coef_mu_trk_q   <= '0;
      target_mu_trk_q <= '0;
      mu_switch_q     <= '0;
      freeze_coef_q   <= 1'b1;
      freeze_target_q <= 1'b1;
      leak_offset_q   <= '0;
    end else begin
      coef_mu_q       <= coef_mu_d;
      target_mu_q     <= target_mu_d;
      coef_mu_trk_q   <= coef_mu_trk_d;
      target_mu_trk_q <= target_mu_trk_d;
      mu_switch_q     <= mu_switch_d;
      target_len_q    <= target_len_d;
      if (sector_start) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          tap_en_q[r] <= fir_window(cfg_i.zone.fir_taps[r]);
        end
        freeze_coef_q   <= cfg_i.glb.freeze.coef;
        freeze_target_q <= cfg_i.glb.freeze.target;
        // the leak's rounding half less the zone's tap, as accumulator values
        for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
          leak_offset_q[j] <= leak_t'(1 << (TARGET_LEAK - 1))
                            - leak_t'($signed({cfg_i.zone.target[j], TAP_FRAC_W'(0)}));
        end
      end
    end
  end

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
      gen_pipe_q[0]  <= gen_q;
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
      branch_en_e_q <= (|lane_upd && !freeze_coef_q) ? mask_i : '0;
      lanes_e_q     <= (freeze_coef_q && freeze_target_q) ? lcount_t'(0) : lane_count;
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
  tsum_t [TARGET_TAPS-1:1][PAIRS-1:0] tpair_d;
  tsum_t [TARGET_TAPS-1:1][PAIRS-1:0] tpair_q;
  tsum_t [TARGET_TAPS-1:1]            tsum_d;
  tsum_t [TARGET_TAPS-1:1]            tsum_s2_q;
  tsum_t [TARGET_TAPS-1:1]            tsum_s3_q;
  logic  [NUM_READERS-1:0]            branch_en_s1_q;
  logic  [NUM_READERS-1:0]            branch_en_s2_q;
  logic  [NUM_READERS-1:0]            branch_en_s3_q;
  lcount_t                            lanes_s1_q;
  lcount_t                            lanes_s2_q;
  lcount_t                            lanes_s3_q;
  logic                               gen_s1_q;
  logic                               gen_s2_q;
  logic                               gen_s3_q;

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
  // Branch centroid
  // ===========================================================================

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_TAPS = FIR_TAPS / GROUPS;

  // coefficients of the accumulators, for the moment and the live copies
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef;

  // first moment about tap 8 of the active taps in one group
  function automatic moment_t moment(input coef_t [FIR_TAPS-1:0] taps, input tap_mask_t active,
                                     input int unsigned first, input int unsigned count);
    moment = moment_t'(0);
    for (int unsigned t = first; t < first + count; t++) begin
      if (active[t]) begin
        moment = moment + moment_t'(taps[t]) * (moment_t'(t) - moment_t'(FIR_TAPS / 2));
      end
    end
  endfunction

  // The moment is summed over two cycles, in groups of four taps. The
  // reference is taken from the same sum two cycles after a preset load,
  // when it covers the preset, rather than from the preset port.
  moment_t [NUM_READERS-1:0]               moment_ref_q;
  moment_t [NUM_READERS-1:0][  GROUPS-1:0] moment_part_q;
  moment_t [NUM_READERS-1:0]               moment_sum;
  moment_t [NUM_READERS-1:0]               moment_q;
  corr_t   [NUM_READERS-1:0]               moment_diff_q;
  corr_t   [NUM_READERS-1:0][FIR_TAPS-1:0] corr_q;
  logic    [            1:0]               ref_take_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      moment_sum[r] = moment_t'(0);
      for (int unsigned g = 0; g < GROUPS; g++) begin
        moment_sum[r] = moment_sum[r] + moment_part_q[r][g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_take_q    <= '0;
      moment_ref_q  <= '0;
      moment_part_q <= '0;
      moment_q      <= '0;
      moment_diff_q <= '0;
      corr_q        <= '0;
    end else begin
      ref_take_q <= {ref_take_q[0], load};
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (ref_take_q[1]) begin
          moment_ref_q[r] <= moment_sum[r];
        end
        for (int unsigned g = 0; g < GROUPS; g++) begin
          moment_part_q[r][g] <= moment(coef[r], tap_en_q[r], g * GROUP_TAPS, GROUP_TAPS);
        end
        moment_q[r]      <= moment_sum[r];
        moment_diff_q[r] <= corr_t'(moment_q[r]) - corr_t'(moment_ref_q[r]);
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          corr_q[r][t] <= (moment_diff_q[r] * (corr_t'(t) - corr_t'(FIR_TAPS / 2))) <<< 1;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: step-size shifts
  // ===========================================================================

  // Every tap has its own copy of the coefficient shift, chosen from the
  // adapted-bit count of stage 6. One shared register drove 48 shifters and
  // was the longest path of the unit.
  (* keep *) shift_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_shift_q;
  shift_t                                            target_shift_q;

  // Both shifts round to nearest. The half is bit shift - 1 of the unshifted
  // value, registered beside the shifted one and added in stage 5.
  localparam int unsigned SHIFT_SPAN = 1 << SHIFT_W;

  typedef logic signed [SHIFT_SPAN-1:0] span_t;

  function automatic logic round_bit(input span_t value, input shift_t shift);
    round_bit = (shift != '0) && value[shift-shift_t'(1)];
  endfunction

  grad_t  [NUM_READERS-1:0][FIR_TAPS-1:0] coef_shifted_q;
  logic   [NUM_READERS-1:0][FIR_TAPS-1:0] coef_round_q;
  tstep_t [TARGET_TAPS-1:1]               tap_shifted_q;
  logic   [TARGET_TAPS-1:1]               tap_round_q;
  logic   [NUM_READERS-1:0]               branch_en_s4_q;
  lcount_t                                lanes_s4_q;
  logic                                   gen_s4_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        coef_shifted_q[r][t] <= grad_q[r][t] >>> coef_shift_q[r][t];
        coef_round_q[r][t]   <= round_bit(span_t'(grad_q[r][t]), coef_shift_q[r][t]);
      end
    end
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      tap_shifted_q[j] <= (tstep_t'(tsum_s3_q[j]) <<< 8) >>> target_shift_q;
      tap_round_q[j]   <= round_bit(span_t'(tstep_t'(tsum_s3_q[j]) <<< 8), target_shift_q);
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
  // Stage 5: rounding, centroid correction, step limit and target leak
  // ===========================================================================

  step_t    [NUM_READERS-1:0][FIR_TAPS-1:0] coef_step_q;
  tstep_t   [TARGET_TAPS-1:0]               tap_step_q;
  tap_acc_t [TARGET_TAPS-1:0]               tap_acc_q;
  logic     [NUM_READERS-1:0]               branch_en_s5_q;
  lcount_t                                  lanes_s5_q;
  logic                                     gen_s5_q;

  // Whether stage 6 writes the count and the target is decided a cycle
  // ahead. The next cycle's sector start is already in the marker delay line,
  // so the discard of section 8.3 stays off those paths.
  logic                                     upd_ok_d;
  logic                                     upd_ok_q;
  logic     [TARGET_TAPS-1:0]               tap_upd_q;

  assign upd_ok_d = (gen_s4_q == (mark_ahead_q[AHEAD-2].sos ? !gen_d : gen_d));

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        rawstep_t raw;
        // the correction is even, so the rounding bit fills its LSB
        raw = add_split($unsigned(rawstep_t'(coef_shifted_q[r][t])),
                        $unsigned(rawstep_t'(corr_t'({corr_q[r][t][CORR_W-1:1],
                                                      coef_round_q[r][t]}))));
        // A step beyond 26 bits always clamps, so limiting it here changes no
        // result and keeps the accumulator add short.
        if (raw > StepMax) begin
          coef_step_q[r][t] <= step_t'(StepMax);
        end else if (raw < StepMin) begin
          coef_step_q[r][t] <= step_t'(StepMin);
        end else begin
          coef_step_q[r][t] <= step_t'(raw);
        end
      end
    end
    // the main tap has no step
    tap_step_q[0] <= '0;
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      leak_t leak;
      leak          = (leak_t'(tap_acc_q[j]) + leak_offset_q[j]) >>> TARGET_LEAK;
      tap_step_q[j] <= tap_shifted_q[j] + tstep_t'(tap_round_q[j])
                     - ((lanes_s4_q != '0) ? tstep_t'(leak) : tstep_t'(0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_en_s5_q <= '0;
      lanes_s5_q     <= '0;
      gen_s5_q       <= 1'b0;
      upd_ok_q       <= 1'b1;
      tap_upd_q      <= '0;
    end else begin
      branch_en_s5_q <= branch_en_s4_q;
      lanes_s5_q     <= lanes_s4_q;
      gen_s5_q       <= gen_s4_q;
      upd_ok_q       <= upd_ok_d;
      // the main tap never adapts
      tap_upd_q[0] <= 1'b0;
      for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
        tap_upd_q[j] <= upd_ok_d && !freeze_target_q && (3'(j) < target_len_q);
      end
    end
  end

  // ===========================================================================
  // Stage 6: accumulate and clamp
  // ===========================================================================

  coef_acc_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_acc_d;
  coef_acc_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_acc_q;
  tap_acc_t  [TARGET_TAPS-1:0]               tap_acc_d;
  logic      [NUM_READERS-1:0][FIR_TAPS-1:0] clamp_d;
  logic      [NUM_READERS-1:0][FIR_TAPS-1:0] clamp_q;
  logic      [TARGET_TAPS-1:0]               tap_clamp_d;
  logic      [TARGET_TAPS-1:0]               tap_clamp_q;
  logic                                      upd_ok;

  // a sector start discards the updates of earlier beats
  assign upd_ok = (gen_s5_q == gen_d);

  // adapted bits of the zone, saturating, and the shifts they select
  bits_t            bits_q;
  bits_t            bits_d;
  logic  [BITS_W:0] bits_sum;
  logic             tracking_d;

  assign bits_sum   = {1'b0, bits_q} + (BITS_W + 1)'(lanes_s5_q);
  assign tracking_d = (bits_d >= mu_switch_d);

  always_comb begin
    if (load) begin
      bits_d = '0;
    end else if (upd_ok_q) begin
      bits_d = bits_sum[BITS_W] ? '1 : bits_sum[BITS_W-1:0];
    end else begin
      bits_d = bits_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q         <= '0;
      coef_shift_q   <= '0;
      target_shift_q <= '0;
    end else begin
      bits_q         <= bits_d;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          coef_shift_q[r][t] <= tracking_d ? coef_mu_trk_d : coef_mu_d;
        end
      end
      target_shift_q <= tracking_d ? target_mu_trk_d : target_mu_d;
    end
  end

  always_comb begin
    coef_acc_d = coef_acc_q;
    clamp_d    = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        coef_sum_t sum;
        sum = sub_split($unsigned(coef_sum_t'(coef_acc_q[r][t])),
                        $unsigned(coef_sum_t'(coef_step_q[r][t])));
        if (load) begin
          coef_acc_d[r][t] = $signed({preset_coef_i[r][t], ACC_FRAC_W'(0)});
        end else if (upd_ok && branch_en_s5_q[r] && tap_en_q[r][t]) begin
          if (sum > CoefAccMax) begin
            coef_acc_d[r][t] = coef_acc_t'(CoefAccMax);
            clamp_d[r][t]    = 1'b1;
          end else if (sum < CoefAccMin) begin
            coef_acc_d[r][t] = coef_acc_t'(CoefAccMin);
            clamp_d[r][t]    = 1'b1;
          end else begin
            coef_acc_d[r][t] = coef_acc_t'(sum);
          end
        end
      end
    end
  end

  always_comb begin
    tap_acc_d   = tap_acc_q;
    tap_clamp_d = '0;
    for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
      tap_sum_t sum;
      sum = tap_sum_t'(tap_acc_q[j]) + tap_sum_t'(tap_step_q[j]);
      if (load) begin
        if (3'(j) < cfg_i.zone.target_len) begin
          tap_acc_d[j] = $signed({cfg_i.zone.target[j], TAP_FRAC_W'(0)});
        end else begin
          tap_acc_d[j] = '0;
        end
      end else if (tap_upd_q[j]) begin
        if (sum > TapAccMax) begin
          tap_acc_d[j]   = tap_acc_t'(TapAccMax);
          tap_clamp_d[j] = 1'b1;
        end else if (sum < TapAccMin) begin
          tap_acc_d[j]   = tap_acc_t'(TapAccMin);
          tap_clamp_d[j] = 1'b1;
        end else begin
          tap_acc_d[j] = tap_acc_t'(sum);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_acc_q  <= '0;
      tap_acc_q   <= '0;
      clamp_q     <= '0;
      tap_clamp_q <= '0;
    end else begin
      coef_acc_q  <= coef_acc_d;
      tap_acc_q   <= tap_acc_d;
      clamp_q     <= clamp_d;
      tap_clamp_q <= tap_clamp_d;
    end
  end

  // ===========================================================================
  // Stage 7: live copies, one beside each load
  // ===========================================================================

  // Each load of the live values has its own register, and every copy takes
  // the accumulators as they stand, a cycle after their update. A preset load
  // goes into the copies directly on the same edge as into the accumulators,
  // so the sos beat is still filtered with the preset. The keep attribute
  // stops synthesis from merging the copies.
  (* keep *) coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_live_q;
  (* keep *) tap_t  [TARGET_TAPS-1:0]               target_live_q;
  coef_t            [NUM_READERS-1:0][FIR_TAPS-1:0] coef_live_d;
  tap_t             [TARGET_TAPS-1:0]               target_d;

  // the target length changes with the sector fields
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        coef[r][t]        = coef_acc_q[r][t][COEF_ACC_W-1-:COEF_W];
        coef_live_d[r][t] = load ? preset_coef_i[r][t] : coef[r][t];
      end
    end
    for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
      if (3'(j) >= target_len_d) begin
        target_d[j] = tap_t'(0);
      end else if (load) begin
        target_d[j] = cfg_i.zone.target[j];
      end else begin
        target_d[j] = tap_acc_q[j][TAP_ACC_W-1-:TAP_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_live_q   <= '0;
      target_live_q <= '0;
      target_err_q  <= '0;
    end else begin
      coef_live_q   <= coef_live_d;
      target_live_q <= target_d;
      target_err_q  <= target_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // clamp flags leave with the clamped value, off the accumulator path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_sat_o   <= '0;
      target_sat_o <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        coef_sat_o[r] <= |clamp_q[r];
      end
      target_sat_o <= |tap_clamp_q;
    end
  end

  assign coef_o   = coef_live_q;
  assign target_o = target_live_q;
  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef URN_NO_ASSERT
  // updates whose exact result leaves the accumulator range
  logic [NUM_READERS-1:0] coef_overflow;
  logic                   tap_overflow;

  always_comb begin
    coef_overflow = '0;
    tap_overflow  = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        coef_sum_t exact;
        exact = coef_sum_t'(coef_acc_q[r][t]) - coef_sum_t'(coef_step_q[r][t]);
        if (!load && upd_ok && branch_en_s5_q[r] && tap_en_q[r][t]
            && (exact != coef_sum_t'(coef_acc_t'(exact)))) begin
          coef_overflow[r] = 1'b1;
        end
      end
    end
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      tap_sum_t exact;
      exact = tap_sum_t'(tap_acc_q[j]) + tap_sum_t'(tap_step_q[j]);
      if (!load && tap_upd_q[j] && (exact != tap_sum_t'(tap_acc_t'(exact)))) begin
        tap_overflow = 1'b1;
      end
    end
  end

  // live values as the accumulators of the cycle before give them, copies of
  // the shift that differ, and the LSBs of the centroid correction
  logic                                    load_past_q;
  coef_t    [NUM_READERS-1:0][FIR_TAPS-1:0] coef_past_q;
  tap_t     [TARGET_TAPS-1:0]              target_past_q;
  coef_t    [NUM_READERS-1:0][FIR_TAPS-1:0] coef_master;
  tap_t     [TARGET_TAPS-1:0]              target_master;
  logic                                    shift_split;
  logic     [NUM_READERS-1:0][FIR_TAPS-1:0] corr_lsb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_past_q    <= 1'b0;
      coef_past_q    <= '0;
      target_past_q  <= '0;
    end else begin
      load_past_q    <= load;
      coef_past_q    <= coef;
      for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
        target_past_q[j] <= tap_acc_q[j][TAP_ACC_W-1-:TAP_W];
      end
    end
  end

  always_comb begin
    coef_master = load_past_q ? coef : coef_past_q;
    for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
      tap_t past;
      past             = load_past_q ? tap_acc_q[j][TAP_ACC_W-1-:TAP_W] : target_past_q[j];
      target_master[j] = (3'(j) < target_len_q) ? past : tap_t'(0);
    end
    shift_split = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        shift_split    = shift_split || (coef_shift_q[r][t] != coef_shift_q[0][0]);
        corr_lsb[r][t] = (corr_q[r][t][0] != 1'b0);
      end
    end
  end
`endif

  `URN_ASSERT(deep_meets_comb_a, deep_i.ctl == comb_d.ctl)
  `URN_ASSERT(deep_meets_input_a, deep_i.ctl == x_ctl)
  `URN_ASSERT(mark_ahead_a, mark_check_q == interp_ctl_i.mark)
  `URN_ASSERT(main_tap_fixed_a, !$past(load) |-> $stable(tap_acc_q[0]))
  `URN_ASSERT(coef_clamp_flagged_a, coef_sat_o == $past(coef_overflow, 2))
  `URN_ASSERT(target_clamp_flagged_a, target_sat_o == $past(tap_overflow, 2))
  `URN_ASSERT(bits_only_grow_a, $past(load) || (bits_q >= $past(bits_q)))
  `URN_ASSERT(discard_ahead_a, upd_ok_q == upd_ok)
  `URN_ASSERT(x_deep_copy_a, x_deep_o == x_lanes)
  `URN_ASSERT(coef_copy_a, coef_o == coef_master)
  `URN_ASSERT(target_copies_a, (target_o == target_master) && (target_err_q == target_master))
  `URN_ASSERT(shift_copies_a, !shift_split)
  `URN_ASSERT(corr_even_a, corr_lsb == '0)
  `URN_ASSERT_KNOWN(coef_known_a, coef_o)
  `URN_ASSERT_KNOWN(target_known_a, target_o)
  `URN_COVER(coef_sat_c, |coef_sat_o)
  `URN_COVER(target_sat_c, target_sat_o)
  `URN_COVER(bits_saturated_c, bits_q == '1)
  `URN_COVER(tracking_c, (bits_q >= mu_switch_q) && (mu_switch_q != '0))
  `URN_STATIC_ASSERT(delay_depth_a, (DELAY_X >= 2) && (DELAY_C >= 1))
  `URN_STATIC_ASSERT(mark_ahead_depth_a, AHEAD >= 2)

endmodule
