// =============================================================================
// urn_timing.sv
// NCO and Mueller-Muller timing loop
// =============================================================================

`include "urn_assert.svh"

module urn_timing
  import urn_tdmr_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // only sos, the period, the loop gains, the timing freeze bit, the count,
  // the erase flags and the Mueller-Muller outputs are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_mark_t              mark_i,
  input  urn_sector_cfg_t        cfg_i,
  input  urn_fast_dec_t          fast_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                   acq_load_i,
  input  phase_t                 acq_phase_i,
  input  period_t                acq_period_i,
  input  logic                   ref_load_i,
  input  logic signed     [24:0] ref_period_i,
  input  logic signed     [21:0] ref_phase_i,
  output urn_nco_beat_t          nco_o,
  output period_t                period_o
);

  // ===========================================================================
  // Word lengths and limits
  // ===========================================================================

  localparam int unsigned CANDS = 2 * LANES;  // candidates j = 0..15
  localparam int unsigned CAND_W = PHASE_W + 2;  // Q7.22
  localparam int unsigned ACC_EXT = 8;  // integrator bits below T
  localparam int unsigned ACC_W = PERIOD_W + ACC_EXT;  // Q2.30
  localparam int unsigned DIFF_W = TED_W;  // a - b
  localparam int unsigned TERM_W = 17;  // shifted difference, saturated
  localparam int unsigned TAG_DEPTH = LAT_INTERP + LAT_COMB + LAT_PDET_FAST + 1;
  localparam int unsigned GEAR_BITS = 1024;  // bits at raised gain after a load
  localparam int unsigned GEAR_W = 11;
  localparam int unsigned GEAR_WIDE = 6;  // integral shifts from here drop by two

  typedef logic signed [CAND_W-1:0] cand_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [1:0][ACC_W-1:0] pair_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic [DIFF_W-1:0] mask_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [GEAR_W-1:0] gear_t;

  localparam period_t TMin = period_t'(24'h41_0000);  // 1 + 1/64
  localparam period_t TMax = period_t'(24'hB0_0000);  // 2.75
  localparam period_t TReset = period_t'(24'h80_0000);  // 2.0
  localparam acc_t StepMax = acc_t'(1 << 19);
  localparam acc_t AccHoldUp = {TMax, 8'h00} - StepMax;
  localparam acc_t AccHoldDn = {TMin, 8'h00} + StepMax;
  localparam cand_t Eight = cand_t'(8 << NCO_FRAC_W);
  localparam acc_t CandConst = -acc_t'(8 << NCO_FRAC_W);
  localparam int unsigned CandReset0 = 32'hFE00_0000;  // -8 in Q7.22, period 2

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
  function automatic pair_t csa(input logic [ACC_W-1:0] x, input logic [ACC_W-1:0] y,
                                input logic [ACC_W-1:0] z);
    pair_t row;
    row[0] = x ^ y ^ z;
    row[1] = ((x & y) | (x & z) | (y & z)) << 1;
    return row;
  endfunction

  // eight operands to four words in two compressor levels
  function automatic logic [3:0][ACC_W-1:0] reduce8to4(input logic [LANES-1:0][ACC_W-1:0] ops);
    logic [5:0][ACC_W-1:0] l1;
    logic [3:0][ACC_W-1:0] l2;
    {l1[1], l1[0]} = 64'(csa(ops[0], ops[1], ops[2]));
    {l1[3], l1[2]} = 64'(csa(ops[3], ops[4], ops[5]));
    l1[4]          = ops[6];
    l1[5]          = ops[7];
    {l2[1], l2[0]} = 64'(csa(l1[0], l1[1], l1[2]));
    {l2[3], l2[2]} = 64'(csa(l1[3], l1[4], l1[5]));
    return l2;
  endfunction

  // eight operands to a carry-save pair in four compressor levels
  function automatic pair_t reduce8(input logic [LANES-1:0][ACC_W-1:0] ops);
    logic [5:0][ACC_W-1:0] l1;
    logic [3:0][ACC_W-1:0] l2;
    logic [2:0][ACC_W-1:0] l3;
    {l1[1], l1[0]} = 64'(csa(ops[0], ops[1], ops[2]));
    {l1[3], l1[2]} = 64'(csa(ops[3], ops[4], ops[5]));
    l1[4]          = ops[6];
    l1[5]          = ops[7];
    {l2[1], l2[0]} = 64'(csa(l1[0], l1[1], l1[2]));
    {l2[3], l2[2]} = 64'(csa(l1[3], l1[4], l1[5]));
    {l3[1], l3[0]} = 64'(csa(l2[0], l2[1], l2[2]));
    l3[2]          = l2[3];
    return csa(l3[0], l3[1], l3[2]);
  endfunction

  // shifted difference saturated to s17, so eight terms stay within 2^19
  // The overflow test runs on the unshifted value beside the shifter.
  function automatic term_t shift_sat(input diff_t value, input logic [3:0] shift,
                                      input mask_t over_mask);
    mask_t folded;
    folded = unsigned'(value) ^ {DIFF_W{value[DIFF_W-1]}};
    if ((folded & over_mask) != '0) begin
      return value[DIFF_W-1] ? term_t'(-65536) : term_t'(65535);
    end
    return term_t'(value >>> shift);
  endfunction

  // bits of the difference above the s17 range after the shift
  function automatic mask_t over_bits(input logic [3:0] shift);
    return {DIFF_W{1'b1}} << (TERM_W - 1 + 32'(shift));
  endfunction

  // ===========================================================================
  // Sector configuration and reload
  // ===========================================================================

  logic    [3:0] kp_q;
  logic    [3:0] ki_q;
  logic    [3:0] kp_next;
  logic    [3:0] ki_next;
  logic    [3:0] kp_use;
  logic    [3:0] ki_use;
  logic    [3:0] kp_act_q;
  logic    [3:0] ki_act_q;
  mask_t         kp_over_q;
  mask_t         ki_over_q;
  gear_t         gear_q;
  gear_t         gear_next;
  logic          beat_tag;
  logic          freeze_q;
  logic          track_q;
  logic          sos_q;
  logic          load_q;
  logic          reload_next;
  phase_t        load_phase_q;
  logic          reload;
  phase_t        reload_phase;
  period_t       reload_period_next;

  // both reload requests are registered first, so no input port reaches the
  // candidate tree; a sector start outranks a load on the same cycle
  assign reload_next = mark_i.sos || acq_load_i;
  assign reload_period_next = mark_i.sos ? clamp_period(
    cfg_i.zone.period
  ) : clamp_period(
    acq_period_i
  );
  assign reload = sos_q || load_q;
  assign reload_phase = sos_q ? phase_t'(0) : load_phase_q;

  // ===========================================================================
  // Period refinement
  // ===========================================================================

  // The phase step rides on the constant operand of the candidate tree, which
  // is registered for it, so the tree keeps its depth.
  logic               ref_next;
  logic               ref_q;
  logic signed [24:0] ref_period_q;
  acc_t               cand_const_q;

  assign ref_next = ref_load_i && track_q && !mark_i.sos && !reload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q        <= 1'b0;
      ref_period_q <= '0;
      cand_const_q <= CandConst;
    end else begin
      ref_q        <= ref_next;
      ref_period_q <= ref_period_i;
      cand_const_q <= (ref_next && !reload_next) ? CandConst + acc_t'(ref_phase_i) : CandConst;
    end
  end

  // ===========================================================================
  // Acquisition gear
  // ===========================================================================

  // For the first GEAR_BITS tracked bits after a load both shifts drop by
  // one, and an integral shift from GEAR_WIDE up by two.
  // The shifts in use are registered, so the product path sees no select.
  always_comb begin
    kp_next   = mark_i.sos ? cfg_i.zone.timing_kp : kp_q;
    ki_next   = mark_i.sos ? cfg_i.zone.timing_ki : ki_q;
    gear_next = gear_q;
    if (reload) begin
      gear_next = sos_q ? '0 : gear_t'(GEAR_BITS);
    end else if (beat_tag) begin
      gear_next = (gear_q > gear_t'(fast_i.n)) ? gear_q - gear_t'(fast_i.n) : '0;
    end
    kp_use = kp_next;
    ki_use = ki_next;
    if (gear_next != '0) begin
      kp_use = (kp_next != '0) ? kp_next - 4'd1 : '0;
      if (ki_next >= 4'(GEAR_WIDE)) begin
        ki_use = ki_next - 4'd2;
      end else begin
        ki_use = (ki_next != '0) ? ki_next - 4'd1 : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kp_q         <= '0;
      ki_q         <= '0;
      kp_act_q     <= '0;
      ki_act_q     <= '0;
      gear_q       <= '0;
      kp_over_q    <= over_bits('0);
      ki_over_q    <= over_bits('0);
      freeze_q     <= 1'b0;
      track_q      <= 1'b0;
      sos_q        <= 1'b0;
      load_q       <= 1'b0;
      load_phase_q <= '0;
    end else begin
      sos_q     <= mark_i.sos;
      load_q    <= acq_load_i;
      kp_q      <= kp_next;
      ki_q      <= ki_next;
      kp_act_q  <= kp_use;
      ki_act_q  <= ki_use;
      kp_over_q <= over_bits(kp_use);
      ki_over_q <= over_bits(ki_use);
      gear_q    <= gear_next;
      if (mark_i.sos) begin
        freeze_q <= cfg_i.glb.freeze.timing;
      end
      if (acq_load_i) begin
        load_phase_q <= acq_phase_i;
      end
      if (sos_q) begin
        track_q <= 1'b0;
      end else if (load_q) begin
        track_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tracked flags toward the decisions
  // ===========================================================================

  logic [TAG_DEPTH-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (reload || ref_next || ref_q) begin
      // cleared a cycle early too, so the refinement cycle sees no tracked beat
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TAG_DEPTH-2:0], track_q};
    end
  end

  assign beat_tag = tag_q[TAG_DEPTH-1] && !reload;

  // ===========================================================================
  // Mueller-Muller terms
  // ===========================================================================

  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] erase_prev;
  logic [LANES-1:0] contrib;
  logic             beat_erased;
  logic             integrate;
  logic             hist_e_q;
  logic             hist_v_q;
  logic             last_e;

  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_valid[k] = cnt_t'(k) < fast_i.n;
      if (k == 0) begin
        erase_prev[k] = hist_e_q || !hist_v_q;
      end else begin
        erase_prev[k] = fast_i.erase[k-1];
      end
      contrib[k] = beat_tag && lane_valid[k] && !fast_i.erase[k] && !erase_prev[k];
    end
    beat_erased = |(fast_i.erase & lane_valid);
    integrate   = !beat_erased && !freeze_q;
  end

  // erase flag of the last valid lane
  always_comb begin
    last_e = fast_i.erase[0];
    for (int unsigned k = 1; k < LANES; k++) begin
      if (lane_valid[k]) begin
        last_e = fast_i.erase[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_e_q <= 1'b0;
      hist_v_q <= 1'b0;
    end else if (!beat_tag) begin
      hist_v_q <= 1'b0;
    end else if (fast_i.n != '0) begin
      hist_e_q <= last_e;
      hist_v_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Candidates and period
  // ===========================================================================

  term_t   [LANES-1:0]            prop_term;
  term_t   [LANES-1:0]            intg_term;
  logic    [LANES-1:0][ACC_W-1:0] p_ops;
  logic    [LANES-1:0][ACC_W-1:0] i_ops;
  logic    [      3:0][ACC_W-1:0] p_part;
  pair_t                          i_pair;
  pair_t                          i_pair_q;
  pair_t                          step_pair;
  acc_t                           delta;
  acc_t                           t_acc_d;
  acc_t                           t_acc_q;
  period_t                        period_now;
  period_t                        period_sel_d;
  period_t                        period_sel_q;
  cand_t   [CANDS-1:0]            cand_sum_d;
  cand_t   [CANDS-1:0]            cand_carry_d;
  cand_t   [CANDS-1:0]            cand_sum_q;
  cand_t   [CANDS-1:0]            cand_carry_q;
  logic                           hold_step;

  assign period_now = t_acc_q[ACC_W-1:ACC_EXT];
  assign period_o   = period_now;

  // shifts of the gear in force on this cycle
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      prop_term[k] = '0;
      intg_term[k] = '0;
      if (contrib[k]) begin
        prop_term[k] = shift_sat(fast_i.ted[k], kp_act_q, kp_over_q);
      end
      if (contrib[k] && integrate) begin
        intg_term[k] = shift_sat(fast_i.ted[k], ki_act_q, ki_over_q);
      end
      p_ops[k] = unsigned'(ACC_W'(prop_term[k]));
      i_ops[k] = unsigned'(ACC_W'(intg_term[k]));
    end
  end

  assign p_part = reduce8to4(p_ops);
  assign i_pair = reduce8(i_ops);

  // Candidate j: binary multiples of T, the constant -8 and the four words of
  // the proportional terms. The terms join each candidate two levels early,
  // so the port-to-candidate path holds five levels rather than six. It is
  // registered as a sum and a carry word, and the phase stage adds both.
  always_comb begin
    logic  [3:0][ACC_W-1:0] t_ops;
    pair_t                  row1;
    pair_t                  row2;
    pair_t                  row3;
    pair_t                  row4;
    pair_t                  row5;
    pair_t                  row6;
    pair_t                  row7;
    for (int unsigned j = 0; j < CANDS; j++) begin
      for (int unsigned bit_idx = 0; bit_idx < 4; bit_idx++) begin
        t_ops[bit_idx] = j[bit_idx] ? ACC_W'(period_sel_q) << bit_idx : '0;
      end
      row1            = csa(t_ops[0], t_ops[1], t_ops[2]);
      row2            = csa(row1[0], row1[1], t_ops[3]);
      row3            = csa(row2[0], row2[1], cand_const_q);
      row4            = csa(row3[0], row3[1], p_part[0]);
      row5            = csa(p_part[1], p_part[2], p_part[3]);
      row6            = csa(row4[0], row4[1], row5[0]);
      row7            = csa(row6[0], row6[1], row5[1]);
      cand_sum_d[j]   = cand_t'(row7[0]);
      cand_carry_d[j] = cand_t'(row7[1]);
    end
  end

  // The integrator step is registered as a sum and a carry word and taken on
  // the next cycle, which the integral path is allowed over the proportional.
  assign delta     = i_pair_q[0] + i_pair_q[1];
  assign step_pair = csa(t_acc_q, i_pair_q[0], i_pair_q[1]);

  // the step holds where it could carry the period past a bound
  assign hold_step = delta[ACC_W-1] ? (t_acc_q < AccHoldDn) : (t_acc_q >= AccHoldUp);

  // The refinement's sum is clamped to the bounds rather than held.
  always_comb begin
    logic signed [ACC_W+2:0] refined;
    refined = signed'((ACC_W + 3)'(t_acc_q)) + (ACC_W + 3)'(signed'(delta))
              + ((ACC_W + 3)'(ref_period_q) <<< ACC_EXT);
    t_acc_d = t_acc_q;
    if (reload) begin
      t_acc_d = {period_sel_q, 8'h00};
    end else if (ref_q) begin
      if (refined < signed'((ACC_W + 3)'({TMin, 8'h00}))) begin
        t_acc_d = {TMin, 8'h00};
      end else if (refined > signed'((ACC_W + 3)'({TMax, 8'h00}))) begin
        t_acc_d = {TMax, 8'h00};
      end else begin
        t_acc_d = acc_t'(refined);
      end
    end else if (!hold_step) begin
      t_acc_d = step_pair[0] + step_pair[1];
    end
  end

  // period of the next cycle's candidates
  // The reload choice is made a cycle ahead, so the candidate tree starts
  // from a register.
  assign period_sel_d = reload_next ? reload_period_next : t_acc_d[ACC_W-1:ACC_EXT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_acc_q      <= {TReset, 8'h00};
      period_sel_q <= TReset;
      i_pair_q     <= '0;
      for (int unsigned j = 0; j < CANDS; j++) begin
        cand_sum_q[j]   <= cand_t'(CandReset0 + (j << (NCO_FRAC_W + 1)));
        cand_carry_q[j] <= '0;
      end
    end else begin
      cand_sum_q   <= cand_sum_d;
      cand_carry_q <= cand_carry_d;
      i_pair_q     <= i_pair;
      t_acc_q      <= t_acc_d;
      period_sel_q <= period_sel_d;
    end
  end

  // ===========================================================================
  // Phase stage
  // ===========================================================================

  phase_t                    phi_q;
  count_t                    n_q;
  cand_t         [CANDS-1:0] sum;
  cand_t         [LANES-1:0] lane_sum;
  logic          [LANES-1:0] below;
  count_t                    n_next;
  urn_nco_beat_t             nco_d;

  always_comb begin
    for (int unsigned j = 0; j < CANDS; j++) begin
      sum[j] = cand_t'(phi_q) + cand_sum_q[j] + cand_carry_q[j];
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
  `URN_ASSERT(gear_max, gear_q <= gear_t'(GEAR_BITS))
  `URN_ASSERT(period_in_range, period_now >= TMin && period_now <= TMax)
  `URN_ASSERT_IMPLY(period_select, !reload, period_sel_q == period_now)
  `URN_ASSERT_KNOWN(nco_known, nco_o)

  for (genvar k = 0; k < LANES; k++) begin : g_lane_assert
    if (k > 0) begin : g_rise
      `URN_ASSERT_IMPLY(positions_rise, below[k], below[k-1])
    end
    `URN_ASSERT_IMPLY(idle_lane_zero, cnt_t'(k) >= nco_o.n, nco_o.pos[k] == '0)
    `URN_ASSERT_IMPLY(position_range, cnt_t'(k) < nco_o.n, $signed(nco_o.pos[k]) >= $signed(
                      -pos_t'(2 << POS_FRAC_W)))
  end

endmodule
