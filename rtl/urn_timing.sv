// =============================================================================
// urn_timing.sv
// NCO and Mueller-Muller timing loop
// =============================================================================

`include "urn_assert.svh"

module urn_timing
  import urn_tdmr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  // only sos, the period, the loop gains, the timing freeze bit, the combined
  // samples with their erase flags and the reference levels are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_mark_t       mark_i,
  input  urn_sector_cfg_t cfg_i,
  input  urn_comb_beat_t  comb_i,
  input  urn_fast_dec_t   fast_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic            acq_load_i,
  input  phase_t          acq_phase_i,
  input  period_t         acq_period_i,
  output urn_nco_beat_t   nco_o
);

  // ===========================================================================
  // Word lengths and limits
  // ===========================================================================

  localparam int unsigned CANDS     = 2 * LANES;         // candidates j = 0..15
  localparam int unsigned CAND_W    = PHASE_W + 2;       // Q7.22
  localparam int unsigned ACC_EXT   = 8;                 // integrator bits below T
  localparam int unsigned ACC_W     = PERIOD_W + ACC_EXT;  // Q2.30
  localparam int unsigned PROD_W    = 2 * COMB_W;
  localparam int unsigned TERM_W    = 16;                // shifted product, saturated
  localparam int unsigned TAG_DEPTH = LAT_INTERP + LAT_COMB + LAT_PDET_FAST + 1;

  typedef logic signed [CAND_W-1:0] cand_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [1:0][ACC_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [PROD_W-1:0] mask_t;
  typedef logic [CNT_W-1:0] count_t;

  localparam period_t     TMin       = period_t'(24'h41_0000);  // 1 + 1/64
  localparam period_t     TMax       = period_t'(24'hB0_0000);  // 2.75
  localparam period_t     TReset     = period_t'(24'h80_0000);  // 2.0
  localparam acc_t        StepMax    = acc_t'(1 << 19);
  localparam acc_t        AccHoldUp  = {TMax, 8'h00} - StepMax;
  localparam acc_t        AccHoldDn  = {TMin, 8'h00} + StepMax;
  localparam cand_t       Eight      = cand_t'(8 << NCO_FRAC_W);
  localparam acc_t        NegCount   = acc_t'(LANES);           // +1 of each inverted term
  localparam acc_t        CandConst  = NegCount - acc_t'(8 << NCO_FRAC_W);
  localparam int unsigned CandReset0 = 32'hFE00_0000;           // -8 in Q7.22, period 2

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic period_t clamp_period(input period_t value);
    if (value < TMin) begin
      return TMin;
    end
    if (value > TMax) begin
      return TMax;
    end
    return value;
  endfunction

  // one 3:2 compressor row
  function automatic pair_t csa(input logic [ACC_W-1:0] x,
                                                input logic [ACC_W-1:0] y,
                                                input logic [ACC_W-1:0] z);
    pair_t row;
    row[0] = x ^ y ^ z;
    row[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return row;
  endfunction

  // sixteen operands to a carry-save pair in six compressor levels
  function automatic pair_t reduce16(input logic [15:0][ACC_W-1:0] ops);
    logic [10:0][ACC_W-1:0] l1;
    logic [7:0][ACC_W-1:0]  l2;
    logic [5:0][ACC_W-1:0]  l3;
    logic [3:0][ACC_W-1:0]  l4;
    logic [2:0][ACC_W-1:0]  l5;
    for (int unsigned g = 0; g < 5; g++) begin
      {l1[2*g+1], l1[2*g]} = 64'(csa(ops[3*g], ops[3*g+1], ops[3*g+2]));
    end
    l1[10] = ops[15];
    for (int unsigned g = 0; g < 3; g++) begin
      {l2[2*g+1], l2[2*g]} = 64'(csa(l1[3*g], l1[3*g+1], l1[3*g+2]));
    end
    l2[6] = l1[9];
    l2[7] = l1[10];
    for (int unsigned g = 0; g < 2; g++) begin
      {l3[2*g+1], l3[2*g]} = 64'(csa(l2[3*g], l2[3*g+1], l2[3*g+2]));
    end
    l3[4] = l2[6];
    l3[5] = l2[7];
    for (int unsigned g = 0; g < 2; g++) begin
      {l4[2*g+1], l4[2*g]} = 64'(csa(l3[3*g], l3[3*g+1], l3[3*g+2]));
    end
    {l5[1], l5[0]} = 64'(csa(l4[0], l4[1], l4[2]));
    l5[2] = l4[3];
    return csa(l5[0], l5[1], l5[2]);
  endfunction

  // shifted product saturated to s16, so sixteen terms stay within 2^19; the
  // overflow test runs on the unshifted product beside the shifter
  function automatic term_t shift_sat(input prod_t value, input logic [3:0] shift,
                                      input mask_t over_mask);
    mask_t folded;
    folded = unsigned'(value) ^ {PROD_W{value[PROD_W-1]}};
    if ((folded & over_mask) != '0) begin
      return value[PROD_W-1] ? term_t'(-32768) : term_t'(32767);
    end
    return term_t'(value >>> shift);
  endfunction

  // bits of the product above the s16 range after the shift
  function automatic mask_t over_bits(input logic [3:0] shift);
    return {PROD_W{1'b1}} << (TERM_W - 1 + 32'(shift));
  endfunction

  // ===========================================================================
  // Sector configuration and reload
  // ===========================================================================

  logic [3:0] kp_q;
  logic [3:0] ki_q;
  mask_t      kp_over_q;
  mask_t      ki_over_q;
  logic       freeze_q;
  logic       track_q;
  logic       sos_q;
  logic       load_q;
  phase_t     load_phase_q;
  period_t    sos_period_q;
  period_t    load_period_q;
  logic       reload;
  phase_t     reload_phase;
  period_t    reload_period;

  // both reload requests are registered first, so no input port reaches the
  // candidate tree; a sector start outranks a load on the same cycle
  assign reload        = sos_q || load_q;
  assign reload_phase  = sos_q ? phase_t'(0) : load_phase_q;
  assign reload_period = sos_q ? sos_period_q : load_period_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_q          <= '0;
      ki_q          <= '0;
      kp_over_q     <= over_bits('0);
      ki_over_q     <= over_bits('0);
      freeze_q      <= 1'b0;
      track_q       <= 1'b0;
      sos_q         <= 1'b0;
      load_q        <= 1'b0;
      load_phase_q  <= '0;
      sos_period_q  <= TReset;
      load_period_q <= TReset;
    end else begin
      sos_q  <= mark_i.sos;
      load_q <= acq_load_i;
      if (mark_i.sos) begin
        kp_q         <= cfg_i.zone.timing_kp;
        ki_q         <= cfg_i.zone.timing_ki;
        kp_over_q    <= over_bits(cfg_i.zone.timing_kp);
        ki_over_q    <= over_bits(cfg_i.zone.timing_ki);
        freeze_q     <= cfg_i.glb.freeze.timing;
        sos_period_q <= clamp_period(cfg_i.zone.period);
      end
      if (acq_load_i) begin
        load_phase_q  <= acq_phase_i;
        load_period_q <= clamp_period(acq_period_i);
      end
      if (sos_q) begin
        track_q <= 1'b0;
      end else if (load_q) begin
        track_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tracked flags and combined samples toward the decisions
  // ===========================================================================

  logic [TAG_DEPTH-1:0] tag_q;
  urn_comb_beat_t [LAT_PDET_FAST-1:0] comb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q  <= '0;
      comb_q <= '0;
    end else begin
      if (reload) begin
        tag_q <= '0;
      end else begin
        tag_q <= {tag_q[TAG_DEPTH-2:0], track_q};
      end
      comb_q[0] <= comb_i;
      for (int unsigned stage = 1; stage < LAT_PDET_FAST; stage++) begin
        comb_q[stage] <= comb_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Mueller-Muller products
  // ===========================================================================

  urn_comb_beat_t     comb_d;
  logic               beat_tag;
  comb_sample_t [LANES-1:0] y_prev;
  comb_sample_t [LANES-1:0] d_prev;
  logic [LANES-1:0]   e_prev;
  logic [LANES-1:0]   lane_valid;
  logic [LANES-1:0]   contrib;
  logic               beat_erased;
  logic               integrate;
  prod_t [LANES-1:0]  prod_a;
  prod_t [LANES-1:0]  prod_b;
  term_t [LANES-1:0]  pa_d;
  term_t [LANES-1:0]  pb_d;
  term_t [LANES-1:0]  ia_d;
  term_t [LANES-1:0]  ib_d;
  term_t [LANES-1:0]  pa_q;
  term_t [LANES-1:0]  pb_q;
  term_t [LANES-1:0]  ia_q;
  term_t [LANES-1:0]  ib_q;
  comb_sample_t       hist_y_q;
  comb_sample_t       hist_d_q;
  logic               hist_e_q;
  logic               hist_v_q;

  assign comb_d   = comb_q[LAT_PDET_FAST-1];
  assign beat_tag = tag_q[TAG_DEPTH-1] && !reload;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_valid[k] = cnt_t'(k) < fast_i.n;
      if (k == 0) begin
        y_prev[k] = hist_y_q;
        d_prev[k] = hist_d_q;
        e_prev[k] = hist_e_q || !hist_v_q;
      end else begin
        y_prev[k] = comb_d.sample[k-1];
        d_prev[k] = fast_i.level[k-1];
        e_prev[k] = comb_d.erase[k-1];
      end
      contrib[k] = beat_tag && lane_valid[k] && !comb_d.erase[k] && !e_prev[k];
    end
    beat_erased = |(comb_d.erase & lane_valid);
    integrate   = !beat_erased && !freeze_q;

    for (int unsigned k = 0; k < LANES; k++) begin
      prod_a[k] = prod_t'(comb_d.sample[k]) * prod_t'(d_prev[k]);
      prod_b[k] = prod_t'(y_prev[k]) * prod_t'(fast_i.level[k]);
      pa_d[k]   = '0;
      pb_d[k]   = '0;
      ia_d[k]   = '0;
      ib_d[k]   = '0;
      if (contrib[k]) begin
        pa_d[k] = shift_sat(prod_a[k], kp_q, kp_over_q);
        pb_d[k] = shift_sat(prod_b[k], kp_q, kp_over_q);
        if (integrate) begin
          ia_d[k] = shift_sat(prod_a[k], ki_q, ki_over_q);
          ib_d[k] = shift_sat(prod_b[k], ki_q, ki_over_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pa_q     <= '0;
      pb_q     <= '0;
      ia_q     <= '0;
      ib_q     <= '0;
      hist_y_q <= '0;
      hist_d_q <= '0;
      hist_e_q <= 1'b0;
      hist_v_q <= 1'b0;
    end else begin
      pa_q <= pa_d;
      pb_q <= pb_d;
      ia_q <= ia_d;
      ib_q <= ib_d;

      // last valid lane of the beat
      if (!beat_tag) begin
        hist_v_q <= 1'b0;
      end else if (fast_i.n != '0) begin
        hist_y_q <= comb_d.sample[fast_i.n-1];
        hist_d_q <= fast_i.level[fast_i.n-1];
        hist_e_q <= comb_d.erase[fast_i.n-1];
        hist_v_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Candidates and period
  // ===========================================================================

  logic [15:0][ACC_W-1:0] p_ops;
  logic [15:0][ACC_W-1:0] i_ops;
  pair_t                  p_pair;
  pair_t                  i_pair;
  pair_t                  delta_pair;
  pair_t                  step_pair;
  pair_t                  next_pair;
  acc_t                   delta;
  acc_t                   t_acc_q;
  period_t                period_now;
  period_t                period_sel;
  cand_t [CANDS-1:0]      cand_d;
  cand_t [CANDS-1:0]      cand_q;
  logic                   hold_step;

  assign period_now = t_acc_q[ACC_W-1:ACC_EXT];
  assign period_sel = reload ? reload_period : period_now;

  // b terms enter inverted, and their +1 each joins a constant
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      p_ops[k]       = reload ? '0 : unsigned'(ACC_W'(pa_q[k]));
      p_ops[LANES+k] = reload ? '1 : ~unsigned'(ACC_W'(pb_q[k]));
      i_ops[k]       = unsigned'(ACC_W'(ia_q[k]));
      i_ops[LANES+k] = ~unsigned'(ACC_W'(ib_q[k]));
    end
  end

  assign p_pair = reduce16(p_ops);
  assign i_pair = reduce16(i_ops);

  // candidate j: binary multiples of T, the constant -8 + 8 and the error pair
  always_comb begin
    logic [3:0][ACC_W-1:0] t_ops;
    pair_t                 row1;
    pair_t                 row2;
    pair_t                 row3;
    pair_t                 row4;
    pair_t                 row5;
    for (int unsigned j = 0; j < CANDS; j++) begin
      for (int unsigned bit_idx = 0; bit_idx < 4; bit_idx++) begin
        t_ops[bit_idx] = j[bit_idx] ? ACC_W'(period_sel) << bit_idx : '0;
      end
      row1      = csa(t_ops[0], t_ops[1], t_ops[2]);
      row2      = csa(row1[0], row1[1], t_ops[3]);
      row3      = csa(row2[0], row2[1], CandConst);
      row4      = csa(row3[0], row3[1], p_pair[0]);
      row5      = csa(row4[0], row4[1], p_pair[1]);
      cand_d[j] = cand_t'(row5[0] + row5[1]);
    end
  end

  // integrator step and the period it would give
  assign delta_pair = csa(i_pair[0], i_pair[1], NegCount);
  assign delta      = delta_pair[0] + delta_pair[1];
  assign step_pair  = csa(t_acc_q, i_pair[0], i_pair[1]);
  assign next_pair  = csa(step_pair[0], step_pair[1], NegCount);

  // the step holds where it could carry the period past a bound
  assign hold_step = delta[ACC_W-1] ? (t_acc_q < AccHoldDn) : (t_acc_q >= AccHoldUp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_acc_q <= {TReset, 8'h00};
      for (int unsigned j = 0; j < CANDS; j++) begin
        cand_q[j] <= cand_t'(CandReset0 + (j << (NCO_FRAC_W + 1)));
      end
    end else begin
      cand_q <= cand_d;
      if (reload) begin
        t_acc_q <= {reload_period, 8'h00};
      end else if (!hold_step) begin
        t_acc_q <= next_pair[0] + next_pair[1];
      end
    end
  end

  // ===========================================================================
  // Phase stage
  // ===========================================================================

  phase_t            phi_q;
  count_t            n_q;
  cand_t [CANDS-1:0] sum;
  cand_t [LANES-1:0] lane_sum;
  logic  [LANES-1:0] below;
  count_t            n_next;
  urn_nco_beat_t     nco_d;

  always_comb begin
    for (int unsigned j = 0; j < CANDS; j++) begin
      sum[j] = cand_t'(phi_q) + cand_q[j];
    end

    // nine-way select of each lane by the count of the beat before
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_sum[k] = sum[k];
      for (int unsigned m = 1; m <= LANES; m++) begin
        if (n_q == count_t'(m)) begin
          lane_sum[k] = sum[m+k];
        end
      end
      // below 8 when negative or bits 27:25 clear
      below[k] = lane_sum[k][CAND_W-1] || (lane_sum[k][CAND_W-2:NCO_FRAC_W+3] == '0);
    end

    n_next = '0;
    nco_d  = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (below[k]) begin
        n_next       = count_t'(k + 1);
        nco_d.pos[k] = pos_t'(lane_sum[k] >>> (NCO_FRAC_W - POS_FRAC_W));
      end
    end
    nco_d.n = n_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phi_q <= phase_t'(Eight);
      n_q   <= '0;
      nco_o <= '0;
    end else begin
      nco_o <= nco_d;
      if (reload) begin
        phi_q <= reload_phase + phase_t'(Eight);
        n_q   <= '0;
      end else begin
        phi_q <= phase_t'(lane_sum[0]);
        n_q   <= n_next;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(count_max, nco_o.n <= cnt_t'(LANES))
  `URN_ASSERT(period_in_range, period_now >= TMin && period_now <= TMax)
  `URN_ASSERT(decisions_meet_samples, fast_i.n == comb_d.ctl.n)
  `URN_ASSERT_KNOWN(nco_known, nco_o)

  for (genvar k = 0; k < LANES; k++) begin : g_lane_assert
    if (k > 0) begin : g_rise
      `URN_ASSERT_IMPLY(positions_rise, below[k], below[k-1])
    end
    `URN_ASSERT_IMPLY(idle_lane_zero, cnt_t'(k) >= nco_o.n, nco_o.pos[k] == '0)
    `URN_ASSERT_IMPLY(position_range, cnt_t'(k) < nco_o.n,
                      $signed(nco_o.pos[k]) >= $signed(-pos_t'(2 << POS_FRAC_W)))
  end

endmodule
