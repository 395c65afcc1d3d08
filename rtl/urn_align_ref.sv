// =============================================================================
// urn_align_ref.sv
// Period refinement from the late preamble phasor
// =============================================================================

`include "urn_assert.svh"

module urn_align_ref
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned PROD_W      = 12,
  parameter int unsigned PART_W      = 15,
  parameter int unsigned BETA_W      = 33,
  parameter int unsigned NORM_W      = 15   // below 2^(NORM_W - 1) in magnitude
) (
  input logic clk_i,
  input logic rst_ni,
  input logic sos_i,
  input logic [11:0] preamble_len_i,  // taken with sos_i
  // sector constants, stable from cycle 1
  input rate_t rate_i,
  input logic wide_i,
  input period_t period_i,
  input logic [NUM_READERS-1:0][5:0] shift_i,  // D
  input logic [23:0] p6_i,  // P6
  // position of beat c in cycle c, and lane l's offset l R from it
  input logic [BETA_W-1:0] base_i,
  input logic [LANES-1:0][BETA_W-1:0] lane_rate_i,
  input logic last_i,  // cycle L
  input logic estimate_i,  // cycle L + 8
  // reader flags
  input logic [NUM_READERS-1:0] valid_i,
  input logic [NUM_READERS-1:0] ta_i,
  input logic [NUM_READERS-1:0] mask_i,
  input logic [NUM_READERS-1:0] invalid_i,
  input logic [NUM_READERS-1:0] ta_seen_i,
  input logic [NUM_READERS-1:0] qualified_i,
  input logic [NUM_READERS-1:0] member_i,  // present on cycle L + 4
  input logic [NUM_READERS-1:0] coherent_i,
  // late lanes of beat c, taken by gate_o in cycle c + 1, and the first two
  // sub-windows
  output logic [LANES-1:0] gate_o,
  input logic signed [NUM_READERS-1:0][LANES-1:0][PROD_W-1:0] prod_re_i,
  input logic signed [NUM_READERS-1:0][LANES-1:0][PROD_W-1:0] prod_im_i,
  input logic signed [NUM_READERS-1:0][PART_W-1:0] early_re_i,
  input logic signed [NUM_READERS-1:0][PART_W-1:0] early_im_i,
  // load, on cycle L + 11
  input logic load_i,
  input logic held_i,
  input logic [15:0] advance_i,
  input period_t t_est_i,
  input logic signed [17:0] lever_i,  // lambda of the anchor
  // frequency CORDIC input
  output logic select_o,
  output logic signed [2*PART_W+2:0] turned_re_o,  // W, complemented when negative
  output logic signed [2*PART_W+2:0] turned_im_o,
  output logic turn_o,
  output logic [2*PART_W-NORM_W+4:0] pick_o,  // normalization shift, one-hot
  output logic ref_load_o,
  output logic signed [24:0] ref_period_o,
  output logic signed [21:0] ref_phase_o
);

  // ===========================================================================
  // Word lengths and limits
  // ===========================================================================

  localparam int unsigned LATE_W = 24;
  localparam int unsigned BEAT_W = PROD_W + unsigned'($clog2(LANES));
  localparam int unsigned SHIFT = 9;
  localparam int unsigned WEIGHT_SHIFT = 3;  // weight 8
  localparam int unsigned TERM_W = 2 * PART_W;
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned SUM_W = PAIR_W + 2;
  localparam int unsigned PICKS = SUM_W - NORM_W + 2;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned SPAN_W = 5;
  localparam int unsigned SPAN_MIN = 4;
  localparam int unsigned SPAN_MAX = 16;
  localparam int unsigned SUB_WIDE = 32;
  localparam int unsigned SUB_NARROW = 35;
  localparam int unsigned STAGES = 9;  // V + 1 to V + 9
  localparam int unsigned CYC_SUM = 11;  // V is at least L + 11
  localparam int unsigned CYC_TA = 4;  // TA and mask count from L + 4
  localparam int unsigned APPLY_OFFSET = 4;  // V + 12 against L + 16

  typedef logic [BETA_W-1:0] beta_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic signed [LATE_W-1:0] late_t;
  typedef logic signed [BEAT_W-1:0] beat_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [PICKS-1:0] pick_t;
  typedef logic signed [15:0] angle_t;
  typedef logic [14:0] gain_t;

  localparam beta_t WinWide = beta_t'(3 * SUB_WIDE) << RATE_W;
  localparam beta_t WinNarrow = beta_t'(3 * SUB_NARROW) << RATE_W;
  localparam logic signed [16:0] Limit = 17'sd2048;  // of e2 against e
  localparam beta_t FirstSpan = beta_t'(SPAN_MIN * 4) << RATE_W;

  // round(2^15 S / (S + n))
  function automatic gain_t gain_of(input int unsigned sub_bits, input int unsigned span);
    return gain_t'((65536 * sub_bits + sub_bits + span) / (2 * (sub_bits + span)));
  endfunction

  function automatic gain_t gain_table(input logic wide, input span_t span);
    gain_t gain;
    gain = '0;
    for (int unsigned n = SPAN_MIN; n <= SPAN_MAX; n++) begin
      if (span == span_t'(n)) begin
        gain = wide ? gain_of(SUB_WIDE, n) : gain_of(SUB_NARROW, n);
      end
    end
    return gain;
  endfunction

  // ===========================================================================
  // Late cycles each reader's preamble allows
  // ===========================================================================

  logic  [           11:0]       preamble_len_q;
  logic  [NUM_READERS-1:0][29:0] delay_rate_q;  // D R
  span_t [NUM_READERS-1:0]       span_q;
  beta_t                         win_end;

  assign win_end = wide_i ? WinWide : WinNarrow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preamble_len_q <= '0;
      delay_rate_q   <= '0;
      span_q         <= '0;
    end else begin
      if (sos_i) begin
        preamble_len_q <= preamble_len_i;
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic signed [39:0] room;
        delay_rate_q[r] <= 30'(shift_i[r]) * 30'(rate_i);
        // (P_len - 4 - 3 S) 2^24 - D R
        room = 40'(signed'({2'b00, preamble_len_q})) - 40'sd4 - (wide_i ? 40'sd96 : 40'sd105);
        room = (room <<< RATE_W) - signed'(40'(delay_rate_q[r]));
        if (room < 0) begin
          span_q[r] <= '0;
        end else if (room >= (40'sd1 <<< 30)) begin
          span_q[r] <= span_t'(SPAN_MAX);
        end else begin
          span_q[r] <= span_t'(room[29:26]);
        end
      end
    end
  end

  // ===========================================================================
  // End of the late span (L to L + 2)
  // ===========================================================================

  logic                    after_q;
  logic  [     STEP_W-1:0] step_q;  // c - L from cycle L + 1
  logic  [NUM_READERS-1:0] cand_q;
  logic  [NUM_READERS-1:0] chosen_q;
  span_t                   cycles_q;
  logic                    on_q;
  beta_t                   end_q;  // E, from cycle L + 2
  beta_t                   ta_end_q;  // E + 40 R, reached on cycle F + 6

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q  <= 1'b0;
      step_q   <= '0;
      cand_q   <= '0;
      chosen_q <= '0;
      cycles_q <= '0;
      on_q     <= 1'b0;
      end_q    <= '0;
      ta_end_q <= '0;
    end else if (sos_i) begin
      after_q <= 1'b0;
      on_q    <= 1'b0;
    end else begin
      if (last_i) begin
        after_q <= 1'b1;
        step_q  <= STEP_W'(1);
        cand_q  <= qualified_i & mask_i & ~invalid_i & ~ta_seen_i;
      end else if (after_q && step_q != '1) begin
        step_q <= step_q + 1'b1;
      end

      // the longest lever wins, and readers with less preamble stay out
      if (after_q && step_q == 6'd1) begin
        span_t most;
        most = '0;
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (cand_q[r] && span_q[r] > most) begin
            most = span_q[r];
          end
        end
        if (most < span_t'(SPAN_MIN)) begin
          most = '0;
        end
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          chosen_q[r] <= cand_q[r] && span_q[r] >= most;
        end
        cycles_q <= most;
        end_q    <= win_end + (beta_t'(most) << (RATE_W + 2));
      end

      if (after_q && step_q == 6'd2) begin
        on_q     <= cycles_q != '0;
        ta_end_q <= end_q + (beta_t'(rate_i) << 5) + (beta_t'(rate_i) << 3);
      end
    end
  end

  // ===========================================================================
  // Late sums
  // ===========================================================================

  // The lanes of beat c are chosen in cycle c, so that the correlators take
  // the late products as they form them. Beats up to L + 1 end below bit
  // 3 S + 16, inside every span of four cycles or more, so their lanes are
  // taken before E is known.
  logic [LANES-1:0] gate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        beta_t beta;
        beta = base_i + lane_rate_i[l];
        gate_q[l] <= !sos_i && beta >= win_end && (beta < win_end + FirstSpan || beta < end_q);
      end
    end
  end

  assign gate_o = gate_q;

  late_t [NUM_READERS-1:0]      late_re_q;
  late_t [NUM_READERS-1:0]      late_im_q;
  beat_t [NUM_READERS-1:0]      beat_re_q;
  beat_t [NUM_READERS-1:0]      beat_im_q;
  term_t [NUM_READERS-1:0][3:0] term_q;
  pair_t [NUM_READERS-1:0]      pair_re_q;
  pair_t [NUM_READERS-1:0]      pair_im_q;
  logic  [NUM_READERS-1:0]      bad_q;
  logic                         in_span;
  logic                         in_ta_span;

  // beat c on adc_i lies at base_i = 8 c R
  assign in_span    = step_q <= 6'd2 || base_i < end_q;
  assign in_ta_span = base_i < ta_end_q;

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    beat_t beat_re_d;
    beat_t beat_im_d;
    part_t late_re;
    part_t late_im;

    always_comb begin
      beat_re_d = '0;
      beat_im_d = '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        beat_re_d = beat_re_d + beat_t'(signed'(prod_re_i[r][l]));
        beat_im_d = beat_im_d + beat_t'(signed'(prod_im_i[r][l]));
      end
    end

    assign late_re = part_t'(late_re_q[r] >>> SHIFT);
    assign late_im = part_t'(late_im_q[r] >>> SHIFT);

    // A beat's gated lanes are summed in a stage of their own, so the late
    // sums take each beat three cycles after it is on adc_i.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_re_q[r] <= '0;
        beat_im_q[r] <= '0;
        late_re_q[r] <= '0;
        late_im_q[r] <= '0;
        bad_q[r]     <= 1'b0;
      end else if (sos_i) begin
        beat_re_q[r] <= '0;
        beat_im_q[r] <= '0;
        late_re_q[r] <= '0;
        late_im_q[r] <= '0;
        bad_q[r]     <= 1'b0;
      end else begin
        beat_re_q[r] <= beat_re_d;
        beat_im_q[r] <= beat_im_d;
        late_re_q[r] <= late_re_q[r] + (late_t'(beat_re_q[r]) <<< WEIGHT_SHIFT);
        late_im_q[r] <= late_im_q[r] + (late_t'(beat_im_q[r]) <<< WEIGHT_SHIFT);
        if (after_q && in_span && !valid_i[r]) begin
          bad_q[r] <= 1'b1;
        end
        if (after_q && step_q >= STEP_W'(CYC_TA) && in_ta_span && (ta_i[r] || !mask_i[r])) begin
          bad_q[r] <= 1'b1;
        end
      end
    end

    // late phasor against the first two sub-windows
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        term_q[r]    <= '0;
        pair_re_q[r] <= '0;
        pair_im_q[r] <= '0;
      end else begin
        term_q[r][0] <= term_t'(late_re) * term_t'(signed'(early_re_i[r]));
        term_q[r][1] <= term_t'(late_im) * term_t'(signed'(early_im_i[r]));
        term_q[r][2] <= term_t'(late_im) * term_t'(signed'(early_re_i[r]));
        term_q[r][3] <= term_t'(late_re) * term_t'(signed'(early_im_i[r]));
        pair_re_q[r] <= pair_t'(term_q[r][0]) + pair_t'(term_q[r][1]);
        pair_im_q[r] <= pair_t'(term_q[r][2]) - pair_t'(term_q[r][3]);
      end
    end
  end

  // ===========================================================================
  // Sum over the refinement members and normalization (V)
  // ===========================================================================

  logic                    sum_now;
  logic                    done_q;
  logic  [     STAGES-1:0] stage_q;
  logic  [NUM_READERS-1:0] use_now;
  logic                    any_q;
  sum_t                    turned_re_q;
  sum_t                    turned_im_q;
  logic                    turn_q;
  pick_t                   pick_q;
  logic  [     STEP_W-1:0] beats_q;

  assign use_now = member_i & qualified_i & coherent_i & chosen_q & ~bad_q;
  assign sum_now = on_q && after_q && !done_q && step_q >= STEP_W'(CYC_SUM) && !in_ta_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      stage_q     <= '0;
      any_q       <= 1'b0;
      turned_re_q <= '0;
      turned_im_q <= '0;
      turn_q      <= 1'b0;
      pick_q      <= '0;
      beats_q     <= '0;
    end else if (sos_i) begin
      done_q  <= 1'b0;
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], sum_now};
      if (sum_now) begin
        sum_t        sum_re;
        sum_t        sum_im;
        sum_t        folded_re;
        sum_t        folded_im;
        int unsigned length;
        int unsigned shift;
        sum_re = '0;
        sum_im = '0;
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (use_now[r]) begin
            sum_re = sum_re + sum_t'(pair_re_q[r]);
            sum_im = sum_im + sum_t'(pair_im_q[r]);
          end
        end
        // as the frequency sum, the shift is made in the CORDIC's first stage
        folded_re = sum_t'(unsigned'(sum_re) ^ {SUM_W{sum_re[SUM_W-1]}});
        folded_im = sum_t'(unsigned'(sum_im) ^ {SUM_W{sum_im[SUM_W-1]}});
        length    = bit_length(64'(unsigned'(folded_re) | unsigned'(folded_im)));
        shift     = (length > NORM_W - 1) ? length - (NORM_W - 1) : 0;
        done_q      <= 1'b1;
        any_q       <= use_now != '0;
        turned_re_q <= folded_re;
        turned_im_q <= sum_t'(unsigned'(sum_im) ^ {SUM_W{sum_re[SUM_W-1]}});
        turn_q      <= sum_re < 0;
        pick_q      <= pick_t'(1) << shift;
        beats_q     <= step_q - STEP_W'(APPLY_OFFSET);
      end
    end
  end

  assign select_o    = stage_q[0];
  assign turned_re_o = turned_re_q;
  assign turned_im_o = turned_im_q;
  assign turn_o      = turn_q;
  assign pick_o      = pick_q;

  // ===========================================================================
  // Values of the load
  // ===========================================================================

  logic               ref_on_q;
  angle_t             e_q;
  period_t            t_load_q;
  logic signed [17:0] lever_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_on_q <= 1'b0;
      e_q      <= '0;
      t_load_q <= '0;
      lever_q  <= '0;
    end else begin
      if (sos_i) begin
        ref_on_q <= 1'b0;
      end else if (load_i) begin
        ref_on_q <= !held_i;
      end
      if (estimate_i) begin
        e_q <= signed'(advance_i);
      end
      if (load_i) begin
        t_load_q <= t_est_i;
        lever_q  <= lever_i;
      end
    end
  end

  // ===========================================================================
  // Refined period and its drift (V + 1 to V + 9)
  // ===========================================================================

  logic signed [19:0] bits_q;
  angle_t             e2_q;
  logic               near_q;
  logic signed [21:0] p1_q;
  logic signed [15:0] e6_q;
  logic signed [21:0] p2_q;
  period_t            t_lin_q;
  logic signed [24:0] dt_q;
  logic signed [32:0] low_q;
  logic signed [31:0] high_q;
  logic               load_q;
  logic signed [24:0] period_q;
  logic signed [21:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q   <= '0;
      e2_q     <= '0;
      near_q   <= 1'b0;
      p1_q     <= '0;
      e6_q     <= '0;
      p2_q     <= '0;
      t_lin_q  <= '0;
      dt_q     <= '0;
      low_q    <= '0;
      high_q   <= '0;
      load_q   <= 1'b0;
      period_q <= '0;
      phase_q  <= '0;
    end else begin
      // lever from the centre of the last sub-window, 2^-8 bit
      if (stage_q[0]) begin
        bits_q <= 20'(lever_q) + signed'(20'((30'(beats_q) * 30'(rate_i)) >> 13));
      end

      if (stage_q[3]) begin
        e2_q <= angle_t
          '((32'(signed'(advance_i)) * 32'(signed'({1'b0, gain_table(wide_i, cycles_q)}))) >>> 16);
      end

      if (stage_q[4]) begin
        logic signed [16:0] gap;
        gap = 17'(e2_q) - 17'(e_q);
        near_q <= gap <= Limit && gap >= -Limit;
        p1_q   <= 22'((42'(signed'({1'b0, p6_i})) * 42'(e2_q)) >>> 16);
        e6_q   <= 16'(per_cycles(48'(e2_q), wide_i) >>> 18);
      end

      if (stage_q[5]) begin
        p2_q    <= 22'((38'(p1_q) * 38'(e6_q)) >>> 16);
        t_lin_q <= period_i - period_t'(p1_q);
      end

      if (stage_q[6]) begin
        logic signed [25:0] sum;
        period_t            t_est;
        sum = signed'({2'b00, t_lin_q}) + 26'(p2_q);
        if (sum < 0) begin
          t_est = '0;
        end else if (sum > 26'sh0ff_ffff) begin
          t_est = '1;
        end else begin
          t_est = period_t'(sum);
        end
        dt_q <= signed'({1'b0, t_est}) - signed'({1'b0, t_load_q});
      end

      // b x dT in two halves
      if (stage_q[7]) begin
        low_q  <= 33'(bits_q) * 33'(signed'({1'b0, dt_q[12:0]}));
        high_q <= 32'(bits_q) * 32'(signed'(dt_q[24:13]));
      end

      load_q <= stage_q[8] && ref_on_q && any_q && near_q && !sos_i;
      if (stage_q[8]) begin
        logic signed [44:0] drift;
        drift = (45'(high_q) <<< 13) + 45'(low_q);
        drift = drift >>> 8;
        if (drift > 45'sd1048576) begin
          phase_q <= 22'sd1048576;
        end else if (drift < -45'sd1048576) begin
          phase_q <= -22'sd1048576;
        end else begin
          phase_q <= 22'(drift);
        end
        period_q <= dt_q;
      end
    end
  end

  assign ref_load_o   = load_q;
  assign ref_period_o = period_q;
  assign ref_phase_o  = phase_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(one_refinement, $onehot0(stage_q))
  `URN_ASSERT_KNOWN(ref_load_known, ref_load_o)
  `URN_ASSERT_IMPLY(gain_in_table, stage_q[3], gain_table(wide_i, cycles_q) != '0)

endmodule
