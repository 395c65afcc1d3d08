// =============================================================================
// urn_align_est.sv
// Estimator reader, zero phase, period and offset corrections
// =============================================================================

`include "urn_assert.svh"

module urn_align_est
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned MAG_W       = 26,
  parameter int unsigned BEAT_W      = 6
) (
  input logic clk_i,
  input logic rst_ni,
  // sector constants, stable from cycle 1
  input rate_t rate_i,
  input logic wide_i,  // sub-windows of 32 bits
  input period_t period_i,
  input logic [11:0] thr_i,
  input logic signed [11:0] zero_i,
  input logic preset_i,  // load_preset of the sector
  input ofs_t [NUM_READERS-1:0] ofs_i,  // offsets formed on cycle 0
  input logic [NUM_READERS-1:0][5:0] shift_i,  // D
  input frac_t [NUM_READERS-1:0] comp_i,  // c
  input logic [BEAT_W-1:0] last_i,  // L, stable from cycle L + 1
  input logic load_cycle_i,  // L + 10
  input logic write_cycle_i,  // L + 11
  // reader CORDICs, valid on cycle L + 8
  input logic [NUM_READERS-1:0][15:0] psi_i,
  input logic [NUM_READERS-1:0][15:0] psi_last_i,
  input logic [NUM_READERS-1:0][MAG_W-1:0] mag_i,
  input logic [NUM_READERS-1:0] member_i,  // taken on cycle L + 4
  input logic [NUM_READERS-1:0] late_ta_i,  // TA on cycles L + 4, L + 5
  input logic [NUM_READERS-1:0] coherent_i,
  // reader order and qualification, stable from cycle 2
  input logic [NUM_READERS-1:0] qualified_i,
  input logic [NUM_READERS-1:0] back_i,  // at the hand-back level
  input logic [NUM_READERS-1:0][NUM_READERS-1:0] before_i,  // [r][o]: r ahead of o
  input logic held_i,  // no member in the sum, from L + 5
  input period_t held_period_i,
  // frequency CORDIC, valid on cycle L + 8
  input logic [15:0] advance_i,
  output logic load_o,
  output phase_t phase_o,
  output period_t period_o,
  output logic [NUM_READERS-1:0] move_o,  // with ofs_o, on cycle L + 11
  output ofs_t [NUM_READERS-1:0] ofs_o,
  output logic [READER_W-1:0] anchor_o,  // p, on cycle L + 11
  output logic [READER_W-1:0] home_o,
  output logic signed [17:0] lever_o,  // lambda[p], on cycle L + 11
  output logic [23:0] p6_o
);

  localparam int unsigned CENTRE_WIDE = 20480;  // bit 80 in 2^-8 bit
  localparam int unsigned CENTRE_NARROW = 22400;  // bit 87.5
  localparam int unsigned APPLY = 7;  // apply beat after the last window beat
  localparam int unsigned D_MAX = 52;

  typedef logic [15:0] angle_t;
  typedef logic signed [15:0] sangle_t;
  typedef logic signed [17:0] lever_t;
  typedef logic signed [17:0] corr_t;

  localparam ofs_t OfsMin = ofs_t'(-(2 <<< OFS_FRAC_W));
  localparam ofs_t OfsMax = ofs_t'(D_MAX <<< OFS_FRAC_W);

  // ===========================================================================
  // Sector constants
  // ===========================================================================

  logic    [NUM_READERS-1:0][19:0] delay_phase_q;  // G
  angle_t  [NUM_READERS-1:0]       g_q;
  logic    [NUM_READERS-1:0][17:0] g6_q;
  logic    [           23:0]       p6_q;
  angle_t                          zr_q;
  logic    [NUM_READERS-1:0][35:0] comp_rate_q;  // c R
  logic    [NUM_READERS-1:0][33:0] apply_rate_q;  // N R
  angle_t  [NUM_READERS-1:0]       h_q;
  lever_t  [NUM_READERS-1:0]       lever_q;
  sangle_t [NUM_READERS-1:0]       lever6_q;
  lever_t                          centre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_phase_q <= '0;
      g_q           <= '0;
      g6_q          <= '0;
      p6_q          <= '0;
      zr_q          <= '0;
      centre_q      <= '0;
      comp_rate_q   <= '0;
      apply_rate_q  <= '0;
      h_q           <= '0;
      lever_q       <= '0;
      lever6_q      <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic [9:0] apply_sample;
        delay_phase_q[r] <= 20'((36'(shift_i[r]) * 36'(rate_i)) >> 10);
        g_q[r] <= angle_t'(-delay_phase_q[r]);
        g6_q[r] <= 18'(unsigned'(per_cycles(signed'(48'(delay_phase_q[r])), wide_i) >>> 18));
        comp_rate_q[r] <= 36'(comp_i[r]) * 36'(rate_i);

        // raw sample of the apply beat's first position, less D
        apply_sample = 10'(8 * (32'(last_i) + APPLY) - SKEW_BASE) - 10'(shift_i[r]);
        apply_rate_q[r] <= 34'(apply_sample) * 34'(rate_i);
        h_q[r]          <= angle_t'((apply_rate_q[r] >> 8) + 34'(comp_rate_q[r] >> 20));
        lever_q[r]      <= lever_t'((apply_rate_q[r] >> 16) + 34'(comp_rate_q[r] >> 28)) - centre_q;
        lever6_q[r]     <= 16'(per_cycles(48'(lever_q[r]), wide_i) >>> 18);
      end
      p6_q     <= 24'(unsigned'(per_cycles(signed'(48'(period_i)), wide_i) >>> 18));
      centre_q <= wide_i ? lever_t'(CENTRE_WIDE) : lever_t'(CENTRE_NARROW);
      zr_q     <= angle_t'((37'(zero_i) * signed'(37'(rate_i))) >>> 18);
    end
  end

  // ===========================================================================
  // Strength and phases (L + 8)
  // ===========================================================================

  angle_t [NUM_READERS-1:0]       adj_q;
  angle_t [NUM_READERS-1:0]       base_q;
  logic   [NUM_READERS-1:0][17:0] strength_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adj_q      <= '0;
      base_q     <= '0;
      strength_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        adj_q[r]      <= psi_i[r] + g_q[r];
        base_q[r]     <= zr_q - h_q[r] - {psi_last_i[r][13:0], 2'b00};
        strength_q[r] <= 18'(((MAG_W + 12)'(mag_i[r]) * (MAG_W + 12)'(rate_i[RATE_W-1:12])) >> 21);
      end
    end
  end

  // ===========================================================================
  // Clean readers and the acquisition anchor (L + 9)
  // ===========================================================================

  typedef logic [READER_W-1:0] reader_t;

  logic    [NUM_READERS-1:0] clean_q;
  logic    [NUM_READERS-1:0] pick_q;
  logic                      any_q;
  logic                      home_ok_q;
  logic                      home_present_q;
  reader_t                   anchor_q;
  logic                      preset_q;
  reader_t                   home_q;
  logic                      away_q;  // home handed over, back only at the higher level
  logic    [NUM_READERS-1:0] clean_d;
  logic    [NUM_READERS-1:0] first;
  logic    [NUM_READERS-1:0] after_home;
  logic    [NUM_READERS-1:0] from_home;
  logic    [NUM_READERS-1:0] pick_d;
  logic                      home_ok;
  logic                      home_present;
  reader_t                   anchor_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      clean_d[r] = member_i[r] && coherent_i[r] && !late_ta_i[r] && strength_q[r] >= 18'(thr_i);
    end

    // first clean reader in the order, qualified readers ahead
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      first[r] = clean_d[r];
      for (int unsigned q = 0; q < NUM_READERS; q++) begin
        if (q != r && clean_d[q] && before_i[q][r]) begin
          first[r] = 1'b0;
        end
      end
    end

    // home while it passes, else the next qualified clean reader after it,
    // else the first clean reader from home on
    home_ok      = 1'b0;
    home_present = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (reader_t'(r) == home_q) begin
        home_ok      = clean_d[r] && (away_q ? back_i[r] : qualified_i[r]);
        home_present = member_i[r] && !late_ta_i[r];
      end
    end
    after_home = '0;
    from_home  = '0;
    for (int unsigned step = 0; step < NUM_READERS; step++) begin
      logic [NUM_READERS-1:0] next_after;
      logic [NUM_READERS-1:0] next_from;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic at_step;
        at_step       = (32'(home_q) + step) % NUM_READERS == r;
        next_after[r] = at_step && step != 0 && clean_d[r] && qualified_i[r];
        next_from[r]  = at_step && clean_d[r];
      end
      if (after_home == '0) begin
        after_home = next_after;
      end
      if (from_home == '0) begin
        from_home = next_from;
      end
    end

    if (preset_i) begin
      pick_d = first;
    end else if (home_ok) begin
      pick_d = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        pick_d[r] = reader_t'(r) == home_q;
      end
    end else if (after_home != '0) begin
      pick_d = after_home;
    end else begin
      pick_d = from_home;
    end
    anchor_d = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (pick_d[r]) begin
        anchor_d = reader_t'(r);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_q        <= '0;
      pick_q         <= '0;
      any_q          <= 1'b0;
      home_ok_q      <= 1'b0;
      home_present_q <= 1'b0;
      anchor_q       <= '0;
      preset_q       <= 1'b0;
    end else begin
      clean_q        <= clean_d;
      pick_q         <= pick_d;
      any_q          <= |clean_d;
      home_ok_q      <= home_ok;
      home_present_q <= home_present;
      anchor_q       <= anchor_d;
      preset_q       <= preset_i;
    end
  end

  // ===========================================================================
  // Products of the advance (L + 8)
  // ===========================================================================

  sangle_t                             advance;
  logic signed [           21:0]       p1_q;
  logic signed [           15:0]       e6_q;
  angle_t      [NUM_READERS-1:0]       kd_q;
  logic        [NUM_READERS-1:0][31:0] cross_q;  // X, low 32 bits

  // a sum without members gives no frequency, and the period is held
  assign advance = held_i ? sangle_t'(0) : sangle_t'(advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_q    <= '0;
      e6_q    <= '0;
      kd_q    <= '0;
      cross_q <= '0;
    end else begin
      p1_q <= 22'((42'(signed'({1'b0, p6_q})) * 42'(advance)) >>> 16);
      e6_q <= 16'(per_cycles(48'(advance), wide_i) >>> 18);
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        kd_q[r]    <= angle_t'((32'(lever6_q[r]) * 32'(advance)) >>> 8);
        cross_q[r] <= 32'(unsigned'(36'(signed'({1'b0, g6_q[r]})) * 36'(advance)));
      end
    end
  end

  // ===========================================================================
  // Baud fraction, relative phases, period (L + 9)
  // ===========================================================================

  angle_t                        frac_q;
  sangle_t     [NUM_READERS-1:0] rel_q;
  period_t                       t_lin_q;
  logic signed [           21:0] p2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q  <= '0;
      rel_q   <= '0;
      t_lin_q <= '0;
      p2_q    <= '0;
    end else begin
      angle_t        base_pick;
      angle_t        kd_pick;
      angle_t        adj_pick;
      logic   [31:0] cross_pick;
      base_pick  = '0;
      kd_pick    = '0;
      adj_pick   = '0;
      cross_pick = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (pick_d[r]) begin
          base_pick  = base_q[r];
          kd_pick    = kd_q[r];
          adj_pick   = adj_q[r];
          cross_pick = cross_q[r];
        end
      end
      frac_q <= base_pick - kd_pick;
      // only bits 31:16 of X[r] - X[p] are kept, so the borrow of the low half
      // is formed apart to keep a 32-bit subtraction off this stage
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic borrow;
        borrow = cross_q[r][15:0] < cross_pick[15:0];
        rel_q[r] <= sangle_t'(adj_q[r] - adj_pick - cross_q[r][31:16] + cross_pick[31:16]
                              + 16'(borrow));
      end
      t_lin_q <= (held_i ? held_period_i : period_i) - period_t'(p1_q);
      p2_q    <= 22'((38'(p1_q) * 38'(e6_q)) >>> 16);
    end
  end

  // ===========================================================================
  // Phase, period and offset corrections (L + 10)
  // ===========================================================================

  logic                      load_q;
  phase_t                    phase_q;
  period_t                   period_q;
  corr_t   [NUM_READERS-1:0] corr_q;
  ofs_t    [NUM_READERS-1:0] ofs_q;
  ofs_t    [NUM_READERS-1:0] base_ofs_q;
  logic    [NUM_READERS-1:0] move_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q     <= 1'b0;
      phase_q    <= '0;
      period_q   <= '0;
      corr_q     <= '0;
      base_ofs_q <= '0;
      move_q     <= '0;
    end else begin
      logic signed [25:0] period_sum;
      ofs_t               ofs_pick;
      logic        [ 5:0] shift_pick;
      ofs_pick   = '0;
      shift_pick = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (pick_q[r]) begin
          ofs_pick   = ofs_i[r];
          shift_pick = shift_i[r];
        end
      end
      load_q  <= load_cycle_i && any_q;
      phase_q <= phase_t'((32'(t_lin_q[PERIOD_W-1:8]) * 32'(frac_q)) >> 8);
      period_sum = signed'({2'b00, t_lin_q}) + 26'(p2_q);
      if (period_sum < 0) begin
        period_q <= '0;
      end else if (period_sum > 26'sh0ff_ffff) begin
        period_q <= '1;
      end else begin
        period_q <= period_t'(period_sum);
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        corr_q[r] <= 18'((33'(signed'({1'b0, t_lin_q[PERIOD_W-1:8]})) * 33'(rel_q[r])) >>> 16);
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        base_ofs_q[r] <= ofs_pick + ofs_t'((signed'(ofs_t'(shift_i[r]))
                                            - signed'(ofs_t'(shift_pick))) <<< OFS_FRAC_W);
        move_q[r] <= any_q && clean_q[r] && qualified_i[r] && !pick_q[r];
      end
    end
  end

  // new offsets of the movers (L + 11)
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      logic signed [OFS_W+1:0] next;
      next = (OFS_W + 2)'(base_ofs_q[r]) + (OFS_W + 2)'(corr_q[r]);
      if (next < (OFS_W + 2)'(OfsMin)) begin
        ofs_q[r] = OfsMin;
      end else if (next > (OFS_W + 2)'(OfsMax)) begin
        ofs_q[r] = OfsMax;
      end else begin
        ofs_q[r] = ofs_t'(next);
      end
    end
  end

  // The zone's anchor moves only on a preset load. A stand-in chosen while
  // home is in TA, masked or below the quality threshold must not keep the
  // zone, or home is never handed back. While home is away on its quality
  // the stand-in of the last load is reported in its place.
  reader_t anchor_late_q;  // L + 11
  reader_t standin_q;
  logic    preset_late_q;
  logic    home_ok_late_q;
  logic    home_present_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_late_q       <= '0;
      preset_late_q       <= 1'b0;
      home_ok_late_q      <= 1'b0;
      home_present_late_q <= 1'b0;
      home_q              <= '0;
      away_q              <= 1'b0;
      standin_q           <= '0;
    end else begin
      anchor_late_q       <= anchor_q;
      preset_late_q       <= preset_q;
      home_ok_late_q      <= home_ok_q;
      home_present_late_q <= home_present_q;
      if (load_q) begin
        standin_q <= anchor_late_q;
      end
      if (load_q && preset_late_q) begin
        home_q <= anchor_late_q;
        away_q <= 1'b0;
      end else if (load_q && home_present_late_q) begin
        away_q <= !home_ok_late_q;
      end
    end
  end

  // lever of the anchor toward the period refinement
  lever_t lever_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lever_pick_q <= '0;
    end else begin
      lever_t lever_pick;
      lever_pick = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (pick_q[r]) begin
          lever_pick = lever_q[r];
        end
      end
      lever_pick_q <= lever_pick;
    end
  end

  assign lever_o  = lever_pick_q;
  assign p6_o     = p6_q;
  assign anchor_o = anchor_late_q;
  assign home_o   = away_q ? standin_q : home_q;
  assign load_o   = load_q;
  assign phase_o  = phase_q;
  assign period_o = period_q;
  assign move_o   = move_q & {NUM_READERS{write_cycle_i}};
  assign ofs_o    = ofs_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(load_one_cycle, load_o |=> !load_o)
  `URN_ASSERT(one_estimator, $onehot0(pick_q))
  `URN_ASSERT_IMPLY(estimator_clean, any_q, (pick_q & ~clean_q) == '0 && pick_q != '0)
  `URN_ASSERT_KNOWN(load_known, load_o)
  `URN_ASSERT(home_range, home_q < reader_t'(NUM_READERS))
  `URN_ASSERT(standin_range, standin_q < reader_t'(NUM_READERS))
  `URN_ASSERT_IMPLY(home_kept_while_fit, any_q && !preset_q && home_ok_q, anchor_q == home_q)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_anchor_assert
    `URN_ASSERT_IMPLY(anchor_is_pick, any_q && anchor_q == reader_t'(r), pick_q[r])
  end

endmodule
