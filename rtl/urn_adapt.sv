// =============================================================================
// urn_adapt.sv
// Sector control, coefficient store and live copies of the joint LMS
// =============================================================================

`include "urn_assert.svh"

module urn_adapt
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned NUM_READERS = 3,
  localparam int unsigned SUBSETS     = 1 << NUM_READERS
) (
  input  logic                                                                clk_i,
  input  logic                                                                rst_ni,
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                                                     cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  coef_t           [NUM_READERS-1:0][  FIR_TAPS-1:0]                   preset_coef_i,
  input  logic            [NUM_READERS-1:0]                                   mask_i,
  input  urn_mark_t                                                           win_mark_i,
  input  urn_baud_ctl_t                                                       interp_ctl_i,
  input  interp_sample_t  [NUM_READERS-1:0][     LANES-1:0]                   interp_i,
  // verilator lint_off UNUSEDSIGNAL
  input  logic            [NUM_READERS-1:0]                                   interp_erase_i,
  // verilator lint_on UNUSEDSIGNAL
  input  urn_comb_beat_t                                                      comb_i,
  input  urn_deep_dec_t                                                       deep_i,
  input  urn_seq_state_e                                                      seq_state_i,
  input  logic            [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_i,
  input  logic                                                                resp_valid_i,
  output coef_t           [NUM_READERS-1:0][  FIR_TAPS-1:0]                   coef_o,
  output tap_t            [TARGET_TAPS-1:0]                                   target_o,
  output urn_err_beat_t                                                       err_o,
  output interp_sample_t  [NUM_READERS-1:0][     LANES-1:0]                   x_deep_o,
  output logic            [NUM_READERS-1:0]                                   coef_sat_o,
  output logic                                                                target_sat_o,
  output share_scale_t    [    SUBSETS-1:0]                                   scale_o,
  output logic            [NUM_READERS-1:0]                                   scale_mask_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned TSUM_W = ERR_W + 3;
  localparam int unsigned TSTEP_W = TSUM_W + 8;
  localparam int unsigned MOMENT_W = 20;
  localparam int unsigned CORR_W = MOMENT_W + 4;
  localparam int unsigned STEP_W = COEF_ACC_W + 2;
  localparam int unsigned ACC_FRAC_W = COEF_ACC_W - COEF_W;
  localparam int unsigned TAP_FRAC_W = TAP_ACC_W - TAP_W;
  localparam int unsigned AHEAD = LAT_INTERP - 1;
  localparam int unsigned BITS_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned LCOUNT_W = $clog2(LANES + 1);
  localparam int unsigned LEAK_W = TAP_ACC_W + 2;
  localparam int unsigned SPLIT = 13;
  localparam int unsigned PSHIFT_W = 4;

  typedef logic signed [TSTEP_W-1:0] tstep_t;
  typedef logic signed [COEF_ACC_W-1:0] coef_acc_t;
  typedef logic signed [TAP_ACC_W-1:0] tap_acc_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [STEP_W:0] coef_sum_t;
  typedef logic signed [TSTEP_W:0] tap_sum_t;
  typedef logic [FIR_TAPS-1:0] tap_mask_t;
  typedef logic [BITS_W-1:0] bits_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [LCOUNT_W-1:0] lcount_t;
  typedef logic signed [LEAK_W-1:0] leak_t;
  typedef logic [PSHIFT_W-1:0] pshift_t;

  localparam coef_sum_t CoefAccMax = coef_sum_t'((1 << (COEF_ACC_W - 1)) - 1);
  localparam coef_sum_t CoefAccMin = coef_sum_t'(-(1 << (COEF_ACC_W - 1)));
  localparam tap_sum_t TapAccMax = tap_sum_t'((1 << (TAP_ACC_W - 1)) - 1);
  localparam tap_sum_t TapAccMin = tap_sum_t'(-(1 << (TAP_ACC_W - 1)));

  // ===========================================================================
  // Split adder
  // ===========================================================================

  // Synthesis builds a plain sum as one ripple chain, which is too slow at the
  // accumulator width. This forms the upper part for both borrows at once and
  // selects it with the borrow of the lower part. The two upper differences
  // are written in different forms so that they are not shared.
  function automatic coef_sum_t sub_split(input logic [STEP_W:0] a, input logic [STEP_W:0] b);
    logic [           SPLIT:0] low;
    logic [STEP_W+1-SPLIT-1:0] high;
    logic [STEP_W+1-SPLIT-1:0] high_borrow;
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
  leak_t     [TARGET_TAPS-1:1] leak_offset_q;
  pshift_t   [NUM_READERS-1:0] proj_shift_q;

  // right shift for the divide by the sum of (t - 8)^2 over the window
  function automatic pshift_t proj_shift(input logic [TAPCNT_W-1:0] taps);
    if (32'(taps) <= 32'd8) begin
      proj_shift = pshift_t'(5);
    end else if (32'(taps) <= 32'd10) begin
      proj_shift = pshift_t'(6);
    end else if (32'(taps) <= 32'd13) begin
      proj_shift = pshift_t'(7);
    end else begin
      proj_shift = pshift_t'(8);
    end
  endfunction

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
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        proj_shift_q[r] <= pshift_t'(5);
      end
    end else begin
      coef_mu_q       <= coef_mu_d;
      target_mu_q     <= target_mu_d;
      coef_mu_trk_q   <= coef_mu_trk_d;
      target_mu_trk_q <= target_mu_trk_d;
      mu_switch_q     <= mu_switch_d;
      target_len_q    <= target_len_d;
      if (sector_start) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          tap_en_q[r]     <= fir_window(cfg_i.zone.fir_taps[r]);
          proj_shift_q[r] <= proj_shift(cfg_i.zone.fir_taps[r]);
        end
        freeze_coef_q   <= cfg_i.glb.freeze.coef;
        freeze_target_q <= cfg_i.glb.freeze.target;
        // the leak's rounding half less the zone's tap, as accumulator values
        for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
          leak_offset_q[j] <= leak_t'(1 << (TARGET_LEAK - 1)) -
            leak_t'($signed({cfg_i.zone.target[j], TAP_FRAC_W'(0)}));
        end
      end
    end
  end

  // ===========================================================================
  // Stages E to 6: error, gradients and steps
  // ===========================================================================

  // Every tap has its own copy of the coefficient shift, chosen from the
  // adapted-bit count of stage 7. One shared register drove 48 shifters and
  // was the longest path of the unit.
  (* keep *)shift_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_shift_q;
  shift_t                                 target_shift_q;

  // store values toward the steps, and the steps back
  corr_t    [NUM_READERS-1:0][FIR_TAPS-1:0] corr_q;
  tap_acc_t [TARGET_TAPS-1:0]               tap_acc_q;
  tap_t     [TARGET_TAPS-1:0]               target_d;
  step_t    [NUM_READERS-1:0][FIR_TAPS-1:0] coef_step;
  tstep_t   [TARGET_TAPS-1:0]               tap_step;
  logic     [NUM_READERS-1:0]               branch_en_s6;
  lcount_t                                  lanes_s6;
  logic                                     gen_s6;
  logic                                     upd_ok_ahead;
  logic     [TARGET_TAPS-1:0]               tap_upd;

  urn_adapt_step #(
    .NUM_READERS(NUM_READERS),
    .SHIFT_W    (SHIFT_W),
    .CORR_W     (CORR_W),
    .LEAK_W     (LEAK_W),
    .STEP_W     (STEP_W),
    .TSTEP_W    (TSTEP_W),
    .LCOUNT_W   (LCOUNT_W),
    .PSHIFT_W   (PSHIFT_W)
  ) u_step (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mask_i         (mask_i),
    .interp_ctl_i   (interp_ctl_i),
    .interp_i       (interp_i),
    .comb_i         (comb_i),
    .deep_i         (deep_i),
    .seq_state_i    (seq_state_i),
    .gen_i          (gen_q),
    .gen_next_i     (gen_d),
    .start_ahead_i  (mark_ahead_q[AHEAD-2].sos),
    .freeze_coef_i  (freeze_coef_q),
    .freeze_target_i(freeze_target_q),
    .target_len_i   (target_len_q),
    .target_next_i  (target_d),
    .coef_shift_i   (coef_shift_q),
    .target_shift_i (target_shift_q),
    .corr_i         (corr_q),
    .tap_en_i       (tap_en_q),
    .proj_shift_i   (proj_shift_q),
    .tap_acc_i      (tap_acc_q),
    .leak_offset_i  (leak_offset_q),
    .err_o          (err_o),
    .x_deep_o       (x_deep_o),
    .coef_step_o    (coef_step),
    .tap_step_o     (tap_step),
    .branch_en_o    (branch_en_s6),
    .lanes_o        (lanes_s6),
    .gen_o          (gen_s6),
    .upd_ok_o       (upd_ok_ahead),
    .tap_upd_o      (tap_upd)
  );

  // gain restore, written in place of the updates of stage 7
  localparam int unsigned GROUP = 4;

  logic [NUM_READERS-1:0][  FIR_TAPS-1:0]                   restore_write;
  logic [NUM_READERS-1:0][     GROUP-1:0][  COEF_ACC_W-1:0] restore_value;
  logic [NUM_READERS-1:0][     GROUP-1:0]                   restore_clamp;
  logic                                                     restore_done;
  logic                                                     restore_busy;
  logic [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_avg;

  // ===========================================================================
  // Branch centroid
  // ===========================================================================

  // coefficients of the accumulators, for the moment and the live copies
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef;

  urn_adapt_centroid #(
    .NUM_READERS(NUM_READERS),
    .MOMENT_W   (MOMENT_W),
    .CORR_W     (CORR_W)
  ) u_centroid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .coef_i  (coef),
    .tap_en_i(tap_en_q),
    .take_i  (load || restore_done),
    .corr_o  (corr_q)
  );

  // ===========================================================================
  // Stage 7: accumulate and clamp
  // ===========================================================================

  coef_acc_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_acc_d;
  coef_acc_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_acc_q;
  tap_acc_t  [TARGET_TAPS-1:0]               tap_acc_d;
  logic      [NUM_READERS-1:0][FIR_TAPS-1:0] clamp_d;
  logic      [NUM_READERS-1:0][FIR_TAPS-1:0] clamp_q;
  logic      [TARGET_TAPS-1:0]               tap_clamp_d;
  logic      [TARGET_TAPS-1:0]               tap_clamp_q;
  logic                                      upd_ok;

  urn_adapt_restore #(
    .NUM_READERS(NUM_READERS),
    .GROUP      (GROUP)
  ) u_restore (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mask_i       (mask_i),
    .load_i       (load),
    .freeze_coef_i(cfg_i.glb.freeze.coef),
    .tap_en_i     (tap_en_q),
    .acc_i        ($unsigned(coef_acc_q)),
    .resp_i       (resp_i),
    .resp_valid_i (resp_valid_i),
    .write_o      (restore_write),
    .value_o      (restore_value),
    .clamp_o      (restore_clamp),
    .done_o       (restore_done),
    .busy_o       (restore_busy),
    .resp_avg_o   (resp_avg)
  );

  urn_adapt_share #(
    .NUM_READERS(NUM_READERS)
  ) u_share (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .mask_i        (mask_i),
    .load_i        (load),
    .restore_busy_i(restore_busy),
    .tap_en_i      (tap_en_q),
    .acc_i         ($unsigned(coef_acc_q)),
    .resp_i        (resp_avg),
    .scale_o       (scale_o),
    .scale_mask_o  (scale_mask_o)
  );

  // a sector start discards the updates of earlier beats
  assign upd_ok = (gen_s6 == gen_d);

  // adapted bits of the zone, saturating, and the shifts they select
  bits_t            bits_q;
  bits_t            bits_d;
  logic  [BITS_W:0] bits_sum;
  logic             tracking_d;

  assign bits_sum   = {1'b0, bits_q} + (BITS_W + 1)'(lanes_s6);
  assign tracking_d = (bits_d >= mu_switch_d);

  always_comb begin
    if (load || restore_done) begin
      bits_d = '0;
    end else if (upd_ok_ahead) begin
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
      bits_q <= bits_d;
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
                        $unsigned(coef_sum_t'(coef_step[r][t])));
        if (load) begin
          coef_acc_d[r][t] = $signed({preset_coef_i[r][t], ACC_FRAC_W'(0)});
        end else if (restore_write[r][t]) begin
          coef_acc_d[r][t] = $signed(restore_value[r][t%GROUP]);
          clamp_d[r][t]    = restore_clamp[r][t%GROUP];
        end else if (upd_ok && branch_en_s6[r] && tap_en_q[r][t]) begin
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
      sum = tap_sum_t'(tap_acc_q[j]) + tap_sum_t'(tap_step[j]);
      if (load) begin
        if (3'(j) < cfg_i.zone.target_len) begin
          tap_acc_d[j] = $signed({cfg_i.zone.target[j], TAP_FRAC_W'(0)});
        end else begin
          tap_acc_d[j] = '0;
        end
      end else if (tap_upd[j]) begin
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
  // Stage 8: live copies, one beside each load
  // ===========================================================================

  // Each load of the live values has its own register, and every copy takes
  // the accumulators as they stand, a cycle after their update. A preset load
  // goes into the copies directly on the same edge as into the accumulators,
  // so the sos beat is still filtered with the preset. The keep attribute
  // stops synthesis from merging the copies.
  (* keep *)coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_live_q;
  (* keep *)tap_t  [TARGET_TAPS-1:0]               target_live_q;
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_live_d;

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
    end else begin
      coef_live_q   <= coef_live_d;
      target_live_q <= target_d;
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
        exact = coef_sum_t'(coef_acc_q[r][t]) - coef_sum_t'(coef_step[r][t]);
        if (!load && !restore_write[r][t] && upd_ok && branch_en_s6[r] && tap_en_q[r][t]
            && (exact != coef_sum_t'(coef_acc_t'(exact)))) begin
          coef_overflow[r] = 1'b1;
        end
        if (!load && restore_write[r][t] && restore_clamp[r][t%GROUP]) begin
          coef_overflow[r] = 1'b1;
        end
      end
    end
    for (int unsigned j = 1; j < TARGET_TAPS; j++) begin
      tap_sum_t exact;
      exact = tap_sum_t'(tap_acc_q[j]) + tap_sum_t'(tap_step[j]);
      if (!load && tap_upd[j] && (exact != tap_sum_t'(tap_acc_t'(exact)))) begin
        tap_overflow = 1'b1;
      end
    end
  end

  // live values as the accumulators of the cycle before give them, copies of
  // the shift that differ, and the LSBs of the centroid correction
  logic                                  load_past_q;
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_past_q;
  tap_t  [TARGET_TAPS-1:0]               target_past_q;
  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0] coef_master;
  tap_t  [TARGET_TAPS-1:0]               target_master;
  logic                                  shift_split;
  logic  [NUM_READERS-1:0][FIR_TAPS-1:0] corr_lsb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_past_q   <= 1'b0;
      coef_past_q   <= '0;
      target_past_q <= '0;
    end else begin
      load_past_q <= load;
      coef_past_q <= coef;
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

  `URN_ASSERT(mark_ahead_a, mark_check_q == interp_ctl_i.mark)
  `URN_ASSERT(main_tap_fixed_a, !$past(load) |-> $stable(tap_acc_q[0]))
  `URN_ASSERT(coef_clamp_flagged_a, coef_sat_o == $past(coef_overflow, 2))
  `URN_ASSERT(target_clamp_flagged_a, target_sat_o == $past(tap_overflow, 2))
  `URN_ASSERT(bits_only_grow_a, $past(load) || $past(restore_done) || (bits_q >= $past(bits_q)))
  `URN_ASSERT(discard_ahead_a, upd_ok_ahead == upd_ok)
  `URN_ASSERT(coef_copy_a, coef_o == coef_master)
  `URN_ASSERT(target_copy_a, target_o == target_master)
  `URN_ASSERT(shift_copies_a, !shift_split)
  `URN_ASSERT(corr_even_a, corr_lsb == '0)
  `URN_ASSERT_KNOWN(coef_known_a, coef_o)
  `URN_ASSERT_KNOWN(target_known_a, target_o)
  `URN_COVER(coef_sat_c, |coef_sat_o)
  `URN_COVER(target_sat_c, target_sat_o)
  `URN_COVER(bits_saturated_c, bits_q == '1)
  `URN_COVER(tracking_c, (bits_q >= mu_switch_q) && (mu_switch_q != '0))
  `URN_STATIC_ASSERT(mark_ahead_depth_a, AHEAD >= 2)

endmodule
