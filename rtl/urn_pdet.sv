// =============================================================================
// urn_pdet.sv
// Preliminary detector, four-state reduced-state Viterbi
// =============================================================================

`include "urn_assert.svh"

module urn_pdet
  import urn_tdmr_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // only the target length of the configuration is used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                   cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  urn_comb_beat_t                    comb_i,
  input  logic            [      LANES-1:0] empty_i,
  input  tap_t            [TARGET_TAPS-1:0] target_i,
  output urn_fast_dec_t                     fast_o,
  output urn_deep_dec_t                     deep_o
);

  localparam int unsigned Halves = 2;

  // target length codes
  localparam logic [1:0] Len3 = 2'd0;
  localparam logic [1:0] Len4 = 2'd1;
  localparam logic [1:0] Len5 = 2'd2;

  // ===========================================================================
  // Target length, taken with the sector start
  // ===========================================================================

  // The length code is registered beside the branch metrics on every cycle, so
  // the configuration must be steady on the cycle before the sos beat. It
  // changes only at sector starts, far ahead of the beat reaching the detector.
  logic [1:0] len_q;
  logic [1:0] len_cfg_d;
  logic [1:0] len_cfg_q;
  logic [1:0] len_beat;

  always_comb begin
    if (cfg_i.zone.target_len <= 3'd3) begin
      len_cfg_d = Len3;
    end else if (cfg_i.zone.target_len == 3'd4) begin
      len_cfg_d = Len4;
    end else begin
      len_cfg_d = Len5;
    end
  end

  assign len_beat = comb_i.ctl.mark.sos ? len_cfg_q : len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q     <= Len3;
      len_cfg_q <= Len3;
    end else begin
      len_q     <= len_beat;
      len_cfg_q <= len_cfg_d;
    end
  end

  // ===========================================================================
  // Beat control down the pipeline
  // ===========================================================================

  // index k holds the beat k+1 cycles after it entered
  urn_baud_ctl_t [LAT_PDET_DEEP-1:0]            ctl_q;
  logic          [LAT_PDET_DEEP-1:0][LANES-1:0] erase_q;
  logic          [              1:0][      1:0] len_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q      <= '0;
      erase_q    <= '0;
      len_pipe_q <= '0;
    end else begin
      ctl_q[0]   <= comb_i.ctl;
      erase_q[0] <= comb_i.erase;
      for (int unsigned i = 1; i < LAT_PDET_DEEP; i++) begin
        ctl_q[i]   <= ctl_q[i-1];
        erase_q[i] <= erase_q[i-1];
      end
      len_pipe_q[0] <= len_beat;
      len_pipe_q[1] <= len_pipe_q[0];
    end
  end

  // steps of each half for stages 2 and 3
  function automatic logic [2:0] half_steps(input cnt_t n, input int unsigned half);
    if (half == 0) begin
      return (n >= cnt_t'(4)) ? 3'd4 : n[2:0];
    end
    return (n > cnt_t'(4)) ? 3'(n - cnt_t'(4)) : 3'd0;
  endfunction

  // ===========================================================================
  // Reference levels
  // ===========================================================================

  logic [             7:0][PDET_REF_W-1:0] ref3;
  logic [            15:0][PDET_REF_W-1:0] ref4;
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref5;
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref_hold;
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref_start;
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref_beat;
  tap_t [ TARGET_TAPS-1:0]                 beat_taps;

  urn_pdet_ref u_ref (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .target_i  (target_i),
    .hold_len_i(len_beat),
    .taps_len_i(len_pipe_q[1]),
    .ref3_o    (ref3),
    .ref4_o    (ref4),
    .ref5_o    (ref5),
    .ref_hold_o(ref_hold),
    .taps_o    (beat_taps)
  );

  // ref_hold already follows len_q, a start selects the configured length
  always_comb begin
    for (int unsigned w = 0; w < PDET_WINDOWS; w++) begin
      case (len_cfg_q)
        Len3:    ref_start[w] = ref3[w[2:0]];
        Len4:    ref_start[w] = ref4[w[3:0]];
        default: ref_start[w] = ref5[w];
      endcase
    end
  end

  assign ref_beat = comb_i.ctl.mark.sos ? ref_start : ref_hold;

  // ===========================================================================
  // Stage 1: branch metrics
  // ===========================================================================

  logic [LANES-1:0] lane_on;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_on[k] = (cnt_t'(k) < comb_i.ctl.n) && !empty_i[k];
    end
  end

  logic [LANES-1:0][PDET_WINDOWS-1:0][PDET_BM_W-1:0] bm;

  urn_pdet_bm u_bm (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .sample_i (comb_i.sample),
    .lane_on_i(lane_on),
    .ref_i    (ref_beat),
    .bm_o     (bm)
  );

  // ===========================================================================
  // Stage 2: pair sums and half-beat tables
  // ===========================================================================

  logic [Halves-1:0][15:0][3:0][PDET_HALF_W-1:0] half_metric;
  logic [Halves-1:0][15:0][3:0][            1:0] half_older;

  for (genvar h = 0; h < Halves; h++) begin : g_half
    urn_pdet_half u_half (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .bm_i    (bm[4*h+:4]),
      .steps_i (half_steps(ctl_q[0].n, h)),
      .metric_o(half_metric[h]),
      .older_o (half_older[h])
    );
  end

  // ===========================================================================
  // Stage 3: block table
  // ===========================================================================

  logic [63:0][PDET_BLOCK_W-1:0] block_metric;
  logic [63:0][             1:0] block_older;
  logic [63:0][       LANES-1:0] block_bits;

  urn_pdet_block u_block (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .first_metric_i (half_metric[0]),
    .first_older_i  (half_older[0]),
    .second_metric_i(half_metric[1]),
    .second_older_i (half_older[1]),
    .first_steps_i  (half_steps(ctl_q[1].n, 0)),
    .second_steps_i (half_steps(ctl_q[1].n, 1)),
    .metric_o       (block_metric),
    .older_o        (block_older),
    .bits_o         (block_bits)
  );

  // ===========================================================================
  // Stages 4 and 5: add-compare-select and decisions
  // ===========================================================================

  logic [      3:0][LANES+3:0] path;
  logic [      1:0]            best_state;
  logic [LANES-1:0]            fast_bits;
  logic [LANES-1:0]            deep_bits;

  urn_pdet_acs u_acs (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .block_i    (block_metric),
    .older_i    (block_older),
    .bits_i     (block_bits),
    .next_n_i   (ctl_q[1].n),
    .next_sos_i (ctl_q[1].mark.sos),
    .path_o     (path),
    .best_o     (best_state),
    .fast_bits_o(fast_bits),
    .deep_bits_o(deep_bits)
  );

  // ===========================================================================
  // Stages 4 and 5: Mueller-Muller outputs
  // ===========================================================================

  // samples of the beat, registered up to stage 4
  comb_sample_t [2:0][LANES-1:0] sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q[0] <= comb_i.sample;
      sample_q[1] <= sample_q[0];
      sample_q[2] <= sample_q[1];
    end
  end

  ted_t [LANES-1:0] ted;

  urn_pdet_ted u_ted (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .sample_i   (sample_q[2]),
    .taps_i     (beat_taps),
    .product_n_i(ctl_q[2].n),
    .out_n_i    (ctl_q[3].n),
    .path_i     (path),
    .best_i     (best_state),
    .ted_o      (ted)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign fast_o.n     = ctl_q[LAT_PDET_FAST-1].n;
  assign fast_o.erase = erase_q[LAT_PDET_FAST-1];
  assign fast_o.bits  = fast_bits;
  assign fast_o.ted   = ted;

  assign deep_o.ctl   = ctl_q[LAT_PDET_DEEP-1];
  assign deep_o.erase = erase_q[LAT_PDET_DEEP-1];
  assign deep_o.bits  = deep_bits;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(pdet_fast_latency, LAT_PDET_FAST == 5)
  `URN_STATIC_ASSERT(pdet_deep_latency, LAT_PDET_DEEP == LAT_PDET_FAST + 2)

  `URN_ASSERT(pdet_n_range, comb_i.ctl.n <= cnt_t'(LANES))
  `URN_ASSERT(pdet_len_code, len_q != 2'd3)
  `URN_ASSERT(pdet_fast_idle_lanes, (fast_o.bits >> fast_o.n) == '0)
  `URN_ASSERT(pdet_deep_idle_lanes, (deep_o.bits >> deep_o.ctl.n) == '0)
  `URN_ASSERT_KNOWN(pdet_fast_known, fast_o)
  `URN_ASSERT_KNOWN(pdet_deep_known, deep_o)
  `URN_COVER(pdet_cover_sos, comb_i.ctl.mark.sos)
  `URN_COVER(pdet_cover_empty_beat, comb_i.ctl.n == '0)
  `URN_COVER(pdet_cover_single_step, comb_i.ctl.n == cnt_t'(1))
  `URN_COVER(pdet_cover_erased_lane, comb_i.erase[0] && (comb_i.ctl.n != '0))
  `URN_COVER(pdet_cover_erased_live_lane, comb_i.erase[0] && !empty_i[0] && (comb_i.ctl.n != '0))

endmodule
