// =============================================================================
// urn_align.sv
// Preamble acquisition of reader offsets, phase and period
// =============================================================================

`include "urn_assert.svh"

module urn_align
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  // overload flags and most of the configuration are unused
  // verilator lint_off UNUSEDSIGNAL
  input  urn_adc_beat_t   [NUM_READERS-1:0]                  adc_i,
  input  urn_mark_t                                          mark_i,
  input  urn_sector_cfg_t                                    cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic            [NUM_READERS-1:0]                  ta_i,
  input  logic            [NUM_READERS-1:0]                  mask_i,
  input  ofs_t            [NUM_READERS-1:0]                  step_i,
  input  logic            [NUM_READERS-1:0]                  qual_i,
  input  logic            [NUM_READERS-1:0]                  qual_back_i,
  input  logic            [NUM_READERS-1:0]                  qual_known_i,
  input  logic            [NUM_READERS-1:0][NUM_READERS-1:0] qual_better_i,
  input  logic            [NUM_READERS-1:0][NUM_READERS-1:0] qual_near_i,
  input  logic            [NUM_READERS-1:0][NUM_READERS-1:0] qual_nearer_i,
  input  period_t                                            period_i,
  output ofs_t            [NUM_READERS-1:0]                  ofs_o,
  output logic                                               acq_load_o,
  output phase_t                                             acq_phase_o,
  output period_t                                            acq_period_o,
  output logic                                               anchor_load_o,
  output logic            [   READER_W-1:0]                  anchor_o,
  output logic            [   READER_W-1:0]                  home_o,
  output logic                                               period_held_o,
  output logic                                               phase_unqual_o,
  output logic                                               no_load_o,
  output logic                                               ofs_limit_o,
  output logic                                               ref_load_o,
  output logic signed     [           24:0]                  ref_period_o,
  output logic signed     [           21:0]                  ref_phase_o
);

  // ===========================================================================
  // Schedule and word lengths
  // ===========================================================================

  localparam int unsigned REF_W = 7;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned SUB_W = 23;
  localparam int unsigned WHOLE_W = 25;
  localparam int unsigned CONJ_W = 28;
  localparam int unsigned SUM_W = 31;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned FREQ_W = 15;  // frequency CORDIC input, below 2^14 in magnitude
  localparam int unsigned FREQ_PICKS = SUM_W - FREQ_W + 2;  // shifts 0 to 17
  localparam int unsigned REF_SUM_W = 2 * (SUB_W - 8) + 3;  // refinement sum W
  localparam int unsigned REF_PICKS = REF_SUM_W - FREQ_W + 2;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned MAG_W = WHOLE_W + 2;
  localparam int unsigned BETA_W = 33;  // bit position, 2^-24 bit, to bit 256
  localparam int unsigned BEAT_W = 6;
  localparam int unsigned SUBS = 3;  // sub-windows
  localparam int unsigned SLOTS = 4;  // preamble periods held at once
  localparam int unsigned PERIOD_LSB = RATE_W + 2;  // preamble period of 4 bits
  localparam int unsigned SUB_WIDE = 32;  // sub-window length in bits from 79%
  localparam int unsigned SUB_NARROW = 35;  // and below
  localparam int unsigned D_MAX = 52;
  localparam int unsigned OFS_LOAD = LAT_FE - 1;
  localparam int unsigned EVENTS = 12;  // L to L + 11
  localparam int unsigned TA_FIRST = LAT_FE;
  localparam rate_t WIDE_RATE = 24'hCA3D71;  // 79%
  localparam logic [1:0] RANK_OUT = 2'd3;  // left out of the first-sector order

  localparam logic [BETA_W-1:0] WinWide = (3 * SUB_WIDE) << RATE_W;
  localparam logic [BETA_W-1:0] WinNarrow = (3 * SUB_NARROW) << RATE_W;
  localparam logic [BETA_W-1:0] Idle = {1'b1, {(BETA_W - 1) {1'b0}}};

  typedef logic signed [REF_W-1:0] ref_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [BETA_W-1:0] beta_t;
  typedef logic [5:0] shift_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [CONJ_W-1:0] conj_t;
  typedef logic [SHIFT_W-1:0] norm_shift_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic [FREQ_PICKS-1:0] freq_pick_t;

  localparam ofs_t OfsMin = ofs_t'(-(2 <<< OFS_FRAC_W));
  localparam ofs_t OfsMax = ofs_t'(D_MAX <<< OFS_FRAC_W);

  // ===========================================================================
  // Tables
  // ===========================================================================

  // quarter wave of 63 cos(2 pi (j + 0.5) / 256), entry j = 0 last
  // rows kept by hand, because the formatter puts each entry on a line of its own
  // verilog_format: off
  localparam ref_t [63:0] Quarter = {
    7'sd1, 7'sd2, 7'sd4, 7'sd5, 7'sd7, 7'sd8, 7'sd10, 7'sd12,
    7'sd13, 7'sd15, 7'sd16, 7'sd18, 7'sd19, 7'sd20, 7'sd22, 7'sd23,
    7'sd25, 7'sd26, 7'sd28, 7'sd29, 7'sd30, 7'sd32, 7'sd33, 7'sd34,
    7'sd36, 7'sd37, 7'sd38, 7'sd39, 7'sd41, 7'sd42, 7'sd43, 7'sd44,
    7'sd45, 7'sd46, 7'sd47, 7'sd48, 7'sd49, 7'sd50, 7'sd51, 7'sd52,
    7'sd53, 7'sd54, 7'sd54, 7'sd55, 7'sd56, 7'sd57, 7'sd57, 7'sd58,
    7'sd58, 7'sd59, 7'sd60, 7'sd60, 7'sd61, 7'sd61, 7'sd61, 7'sd62,
    7'sd62, 7'sd62, 7'sd62, 7'sd63, 7'sd63, 7'sd63, 7'sd63, 7'sd63
  };
  // verilog_format: on

  // half of 15 sin^2(pi (j + 0.5) / 64), entry j = 0 last
  // rows kept by hand, because the formatter puts each entry on a line of its own
  // verilog_format: off
  localparam weight_t [31:0] HalfTaper = {
    4'd15, 4'd15, 4'd15, 4'd15, 4'd14, 4'd14, 4'd14, 4'd13,
    4'd13, 4'd12, 4'd11, 4'd11, 4'd10, 4'd9, 4'd9, 4'd8,
    4'd7, 4'd6, 4'd6, 4'd5, 4'd4, 4'd4, 4'd3, 4'd2,
    4'd2, 4'd1, 4'd1, 4'd1, 4'd0, 4'd0, 4'd0, 4'd0
  };
  // verilog_format: on

  // lane l of a beat: (l (R >> 12)) << 12
  function automatic logic [BETA_W-1:0] lane_term(input logic [2:0] l,
                                                  input logic [RATE_W-13:0] rate_top);
    return BETA_W'({(15'(l) * 15'(rate_top)), 12'b0});
  endfunction

  // 63 cos(2 pi (k + 0.5) / 256) by quarter-wave symmetry
  function automatic ref_t cos_table(input logic [7:0] k);
    ref_t value;
    value = Quarter[k[6] ? ~k[5:0] : k[5:0]];
    // quadrants 1 and 2 are negative
    return (k[7] ^ k[6]) ? -value : value;
  endfunction

  // weight at 64 (m + f) / S of a sub-window, m whole bits and f in 64ths;
  // floor(x / 35) is (x 1873) >> 16 for every x below 2240
  function automatic weight_t taper_weight(input logic [5:0] m, input logic [5:0] f,
                                           input logic wide);
    logic [11:0] x;
    logic [ 5:0] j;
    x = {m, f};
    j = wide ? 6'(x >> 5) : 6'((23'(x) * 23'd1873) >> 16);
    return HalfTaper[j[5] ? ~j[4:0] : j[4:0]];
  endfunction

  // ===========================================================================
  // Configuration and offsets formed at sector start
  // ===========================================================================

  rate_t                         rate_q;
  logic                          wide_q;
  period_t                       period_q;
  logic        [           11:0] thr_q;
  logic signed [           11:0] zero_q;
  logic                          preset_q;
  ofs_t        [NUM_READERS-1:0] ofs_q;
  ofs_t        [NUM_READERS-1:0] ofs_new_q;
  shift_t      [NUM_READERS-1:0] shift_q;
  frac_t       [NUM_READERS-1:0] comp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q    <= '0;
      wide_q    <= 1'b0;
      period_q  <= '0;
      thr_q     <= '0;
      zero_q    <= '0;
      preset_q  <= 1'b0;
      ofs_new_q <= '0;
      shift_q   <= '0;
      comp_q    <= '0;
    end else if (mark_i.sos) begin
      rate_q   <= cfg_i.zone.rate;
      wide_q   <= cfg_i.zone.rate >= WIDE_RATE;
      period_q <= cfg_i.zone.period;
      thr_q    <= cfg_i.zone.corr_thr;
      zero_q   <= cfg_i.zone.zero_phase;
      preset_q <= cfg_i.load_preset;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        ofs_t offset;
        logic under;
        logic over;
        offset = cfg_i.load_preset ? ofs_t'({cfg_i.zone.delay[r], 6'b0}) : ofs_q[r];
        // in range, D x 4096 - d is the negated fraction, so the clamps are
        // decided beside it from the offset alone
        under  = offset < -ofs_t'(4095);
        over   = offset > OfsMax;
        if (under) begin
          shift_q[r] <= '0;
          comp_q[r]  <= '1;
        end else if (over) begin
          shift_q[r] <= shift_t'(D_MAX);
          comp_q[r]  <= '0;
        end else begin
          shift_q[r] <= shift_t'(((OFS_W + 1)'(offset) + 20'sd4095) >>> OFS_FRAC_W);
          comp_q[r]  <= -frac_t'(offset[OFS_FRAC_W-1:0]);
        end
        ofs_new_q[r] <= over ? OfsMax : offset;
      end
    end
  end

  // ===========================================================================
  // Reader qualification and order, taken at sector start
  // ===========================================================================

  // The tracker's figures stand for the zone only after a sector of it has
  // been measured. Until then the zone entry's order is used, and every
  // reader but one of rank 3 counts as qualified.
  logic    [NUM_READERS-1:0]                  figured;
  logic    [NUM_READERS-1:0]                  fig_qual;
  logic    [NUM_READERS-1:0]                  fig_back;
  logic                                       use_rank_q;
  logic    [NUM_READERS-1:0]                  fig_qual_q;
  logic    [NUM_READERS-1:0]                  fig_back_q;
  logic    [NUM_READERS-1:0][NUM_READERS-1:0] fig_better_q;
  logic    [NUM_READERS-1:0][            1:0] rank_q;
  period_t                                    held_period_q;
  logic    [NUM_READERS-1:0]                  qualified_q;
  logic    [NUM_READERS-1:0]                  back_q;
  logic    [NUM_READERS-1:0][NUM_READERS-1:0] before_q;

  // The ports show a figure for four cycles after its mask drops, so a reader
  // that the new zone entry leaves out still has one here. The mask of the
  // sector-start cycle keeps such figures out. A reader far below another
  // live one fails whatever its own figure, because the decisions that both
  // figures rest on move them together.
  always_comb begin
    figured = qual_known_i & mask_i;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      fig_qual[r] = figured[r] && qual_i[r];
      fig_back[r] = figured[r] && qual_back_i[r];
      for (int unsigned o = 0; o < NUM_READERS; o++) begin
        if (o != r && figured[o]) begin
          fig_qual[r] &= qual_near_i[r][o];
          fig_back[r] &= qual_nearer_i[r][o];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_rank_q    <= 1'b1;
      fig_qual_q    <= '0;
      fig_back_q    <= '0;
      fig_better_q  <= '0;
      rank_q        <= '0;
      held_period_q <= '0;
    end else if (mark_i.sos) begin
      use_rank_q <= cfg_i.load_preset || figured == '0;
      fig_qual_q <= fig_qual;
      fig_back_q <= fig_back;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned o = 0; o < NUM_READERS; o++) begin
          fig_better_q[r][o] <= figured[r] && figured[o] && qual_better_i[r][o];
        end
      end
      rank_q        <= cfg_i.zone.reader_rank[NUM_READERS-1:0];
      held_period_q <= cfg_i.load_preset ? cfg_i.zone.period : period_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qualified_q <= '0;
      back_q      <= '0;
      before_q    <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        qualified_q[r] <= use_rank_q ? rank_q[r] != RANK_OUT : fig_qual_q[r];
        back_q[r]      <= use_rank_q ? rank_q[r] != RANK_OUT : fig_back_q[r];
        for (int unsigned o = 0; o < NUM_READERS; o++) begin
          logic ahead;
          if (use_rank_q) begin
            ahead = rank_q[r] < rank_q[o] || (rank_q[r] == rank_q[o] && r < o);
          end else if (fig_qual_q[r] != fig_qual_q[o]) begin
            ahead = fig_qual_q[r];
          end else begin
            ahead = fig_better_q[r][o] || (!fig_better_q[o][r] && r < o);
          end
          before_q[r][o] <= (r != o) && ahead;
        end
      end
    end
  end

  // ===========================================================================
  // Bit positions of the beat on adc_i
  // ===========================================================================

  beta_t              base_q;  // 8 b R of the beat on adc_i
  beta_t [ LANES-1:0] lane_rate_q;  // l R
  beta_t [ LANES-1:0] beta;
  beta_t              base_next;
  logic  [BEAT_W-1:0] beat_q;
  logic  [BEAT_W-1:0] last_q;
  logic               window_beat;
  logic               last_beat;
  beta_t              win_end;

  assign win_end = wide_q ? WinWide : WinNarrow;

  // The lane term uses the rate's upper 12 bits, so the sector-start beat,
  // whose rate comes straight from the configuration port, needs only a short
  // product before its register. Both beats are formed in full and the
  // sector-start marker only chooses between them, because it arrives late and
  // reaches every unit.
  always_comb begin
    beta_t base_run;
    beta_t base_sos;
    beta_t win_end_sos;
    logic  window_run;
    logic  window_sos;
    for (int unsigned l = 0; l < LANES; l++) begin
      beta[l] = mark_i.sos ? lane_term(3'(l), cfg_i.zone.rate[RATE_W-1:12]) :
        base_q + lane_rate_q[l];
    end
    base_run = base_q + (beta_t'(rate_q) << 3);
    base_sos = beta_t'(cfg_i.zone.rate) << 3;
    win_end_sos = (cfg_i.zone.rate >= WIDE_RATE) ? WinWide : WinNarrow;
    window_run = base_q + lane_rate_q[0] < win_end;
    window_sos = lane_term(3'(0), cfg_i.zone.rate[RATE_W-1:12]) < win_end_sos;
    base_next = mark_i.sos ? base_sos : base_run;
    window_beat = mark_i.sos ? window_sos : window_run;
    last_beat   = mark_i.sos ? window_sos && base_sos >= win_end_sos
                             : window_run && base_run >= win_end;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= Idle;
      lane_rate_q <= '0;
      beat_q      <= '0;
      last_q      <= '0;
    end else begin
      if (mark_i.sos) begin
        base_q <= base_next;
        for (int unsigned l = 0; l < LANES; l++) begin
          lane_rate_q[l] <= lane_term(3'(l), cfg_i.zone.rate[RATE_W-1:12]);
        end
      end else if (!base_q[BETA_W-1]) begin
        // parks past the window until the next sector start
        base_q <= base_next;
      end
      if (mark_i.sos) begin
        beat_q <= 6'd1;
      end else if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end
      if (last_beat) begin
        last_q <= mark_i.sos ? '0 : beat_q;
      end
    end
  end

  // ===========================================================================
  // Reference values and taper weights
  // ===========================================================================

  urn_adc_beat_t [NUM_READERS-1:0]            adc_q;
  beta_t         [      LANES-1:0]            beta_q;
  ref_t          [      LANES-1:0]            ref_re;
  ref_t          [      LANES-1:0]            ref_im;
  weight_t       [      LANES-1:0][ SUBS-1:0] weight_q;
  weight_t       [      LANES-1:0]            whole_weight_q;
  weight_t       [      LANES-1:0][SLOTS-1:0] period_weight_q;
  logic          [      SLOTS-1:0]            fresh_q;
  logic          [      SLOTS-1:0]            closed_q;
  logic          [     EVENTS-1:0]            event_q;
  logic          [     EVENTS-1:0]            event_now;
  logic                                       prev_odd_q;
  logic                                       prev_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        beta_q[l] <= Idle;
      end
    end else begin
      adc_q  <= adc_i;
      beta_q <= beta;
    end
  end

  // reference values meet the samples in the product stage, weights one
  // cycle later in the accumulation
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      ref_re[l] = cos_table(beta_q[l][RATE_W+1:RATE_W-6]);
      ref_im[l] = cos_table(beta_q[l][RATE_W+1:RATE_W-6] + 8'd64);
    end
  end

  // Each lane's weight is given to its own sub-window and is zero in the
  // others, which keeps the lane selection off the accumulator sums. A copy
  // for the whole window lets its sum finish with the sub-windows.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q        <= '0;
      whole_weight_q  <= '0;
      period_weight_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        logic    [6:0] whole;
        logic    [6:0] sub_bits;
        logic    [1:0] sub;
        logic    [5:0] offset_bits;
        logic          in_window;
        weight_t       weight;
        whole    = beta_q[l][RATE_W+6:RATE_W];
        sub_bits = wide_q ? 7'(SUB_WIDE) : 7'(SUB_NARROW);
        if (whole >= 7'(2 * sub_bits)) begin
          sub         = 2'd2;
          offset_bits = 6'(whole - 7'(2 * sub_bits));
        end else if (whole >= sub_bits) begin
          sub         = 2'd1;
          offset_bits = 6'(whole - sub_bits);
        end else begin
          sub         = 2'd0;
          offset_bits = 6'(whole);
        end
        in_window = beta_q[l] < win_end;
        weight    = taper_weight(offset_bits, beta_q[l][RATE_W-1:RATE_W-6], wide_q);
        for (int unsigned k = 0; k < SUBS; k++) begin
          weight_q[l][k] <= (in_window && sub == 2'(k)) ? weight : '0;
        end
        whole_weight_q[l] <= in_window ? weight : '0;
        for (int unsigned s = 0; s < SLOTS; s++) begin
          period_weight_q[l][s] <= (in_window && beta_q[l][PERIOD_LSB+1:PERIOD_LSB] == 2'(s))
                                   ? weight : '0;
        end
      end
    end
  end

  // A period starts on a sample whose period differs from the sample before
  // and ends on one whose next sample differs or leaves the window. Neighbouring
  // samples lie less than one period apart, so the lowest bit of the period
  // index tells them apart. No end is flagged on the last window beat, where
  // the short last period below 79% can end beside two others and the test no
  // longer takes products.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q    <= '0;
      closed_q   <= '0;
      prev_odd_q <= 1'b0;
      prev_in_q  <= 1'b0;
    end else begin
      logic [LANES:0] odd;
      logic [LANES:0] in_span;
      odd[LANES]     = base_q[PERIOD_LSB];
      in_span[LANES] = base_q < win_end;
      for (int unsigned l = 0; l < LANES; l++) begin
        odd[l]     = beta_q[l][PERIOD_LSB];
        in_span[l] = beta_q[l] < win_end;
      end
      fresh_q  <= '0;
      closed_q <= '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        logic [1:0] slot;
        logic       starts;
        slot   = beta_q[l][PERIOD_LSB+1:PERIOD_LSB];
        starts = (l == 0) ? !prev_in_q || prev_odd_q != odd[0] : odd[l-1] != odd[l];
        if (in_span[l] && starts) begin
          fresh_q[slot] <= 1'b1;
        end
        if (in_span[l] && !event_q[1] && (!in_span[l+1] || odd[l+1] != odd[l])) begin
          closed_q[slot] <= 1'b1;
        end
      end
      prev_odd_q <= odd[LANES-1];
      prev_in_q  <= in_span[LANES-1];
    end
  end

  // ===========================================================================
  // Pipeline strobes: event[t] is high on cycle L + t
  // ===========================================================================

  assign event_now = {event_q[EVENTS-1:1], last_beat && !mark_i.sos};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (mark_i.sos) begin
      event_q <= '0;
    end else begin
      event_q <= {event_now[EVENTS-2:0], 1'b0};
    end
  end

  // ===========================================================================
  // Reader flags
  // ===========================================================================

  logic [            2:0] cyc_q;  // cycles since sector start, to 7
  logic                   open_q;  // TA counts toward membership
  logic [NUM_READERS-1:0] invalid_q;
  logic [NUM_READERS-1:0] ta_seen_q;
  logic [NUM_READERS-1:0] late_ta_q;
  logic [NUM_READERS-1:0] member_q;
  logic [NUM_READERS-1:0] member_now;
  logic [NUM_READERS-1:0] present;
  logic [NUM_READERS-1:0] mask_q;
  logic [NUM_READERS-1:0] coherent;
  logic                   held_q;
  logic                   period_held_q;
  logic                   phase_unqual_q;

  // the mask is taken a cycle early to keep the port off the frequency sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else begin
      mask_q <= mask_i;
    end
  end

  // Only qualified readers enter the frequency sum, but every present reader
  // may still give the zero phase and hold its offset.
  assign present    = mask_q & ~invalid_q & ~ta_seen_q;
  assign member_now = present & qualified_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cyc_q     <= '0;
      open_q    <= 1'b0;
      invalid_q <= '0;
      ta_seen_q <= '0;
      late_ta_q <= '0;
      member_q  <= '0;
      held_q    <= 1'b0;
    end else if (mark_i.sos) begin
      cyc_q     <= 3'd1;
      open_q    <= 1'b1;
      late_ta_q <= '0;
      ta_seen_q <= '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        invalid_q[r] <= !adc_i[r].valid;
      end
    end else begin
      if (cyc_q != 3'd7) begin
        cyc_q <= cyc_q + 1'b1;
      end
      if (event_now[4]) begin
        open_q   <= 1'b0;
        member_q <= present;
        held_q   <= (member_now & coherent) == '0;
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (window_beat && !adc_i[r].valid) begin
          invalid_q[r] <= 1'b1;
        end
        if (open_q && 32'(cyc_q) >= TA_FIRST && ta_i[r]) begin
          ta_seen_q[r] <= 1'b1;
        end
        if ((event_now[4] || event_now[5]) && ta_i[r]) begin
          late_ta_q[r] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Correlators and reader CORDICs
  // ===========================================================================

  norm_t       [NUM_READERS-1:0]            whole_re;
  norm_t       [NUM_READERS-1:0]            whole_im;
  norm_shift_t [NUM_READERS-1:0]            whole_shift;
  norm_t       [NUM_READERS-1:0]            last_re;
  norm_t       [NUM_READERS-1:0]            last_im;
  norm_shift_t [NUM_READERS-1:0]            last_shift;
  logic        [NUM_READERS-1:0][     15:0] psi_last;
  conj_t       [NUM_READERS-1:0][      7:0] conj;
  logic        [NUM_READERS-1:0][     15:0] psi;
  logic        [NUM_READERS-1:0][MAG_W-1:0] mag;

  // toward the period refinement
  logic        [      LANES-1:0]                             late_gate;
  logic signed [NUM_READERS-1:0][LANES-1:0][ADC_W+REF_W-2:0] late_prod_re;
  logic signed [NUM_READERS-1:0][LANES-1:0][ADC_W+REF_W-2:0] late_prod_im;
  logic signed [NUM_READERS-1:0][SUB_W-9:0]                  early_re;
  logic signed [NUM_READERS-1:0][SUB_W-9:0]                  early_im;

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_reader
    urn_align_corr #(
      .REF_W   (REF_W),
      .WEIGHT_W(WEIGHT_W),
      .SUB_W   (SUB_W),
      .WHOLE_W (WHOLE_W),
      .CONJ_W  (CONJ_W),
      .NORM_W  (NORM_W),
      .SHIFT_W (SHIFT_W),
      .SUBS    (SUBS),
      .SLOTS   (SLOTS)
    ) u_corr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (mark_i.sos),
      .sample_i       (adc_q[r].sample),
      .ref_re_i       (ref_re),
      .ref_im_i       (ref_im),
      .weight_i       (weight_q),
      .whole_weight_i (whole_weight_q),
      .period_weight_i(period_weight_q),
      .fresh_i        (fresh_q),
      .closed_i       (closed_q),
      .take_i         (event_now[3]),
      .late_i         (late_gate),
      .whole_re_o     (whole_re[r]),
      .whole_im_o     (whole_im[r]),
      .whole_shift_o  (whole_shift[r]),
      .last_re_o      (last_re[r]),
      .last_im_o      (last_im[r]),
      .last_shift_o   (last_shift[r]),
      .conj_o         (conj[r]),
      .coherent_o     (coherent[r]),
      .prod_re_o      (late_prod_re[r]),
      .prod_im_o      (late_prod_im[r]),
      .early_re_o     (early_re[r]),
      .early_im_o     (early_im[r])
    );

    urn_align_cordic #(
      .IN_W   (NORM_W),
      .SHIFT_W(SHIFT_W),
      .MAG_W  (MAG_W)
    ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (whole_re[r]),
      .im_i   (whole_im[r]),
      .turn_i (1'b0),
      .shift_i(whole_shift[r]),
      .phase_o(psi[r]),
      .mag_o  (mag[r])
    );

    // the zero phase is taken nearer the apply beat
    // verilator lint_off UNUSEDSIGNAL
    logic [NORM_W+1:0] last_mag;
    // verilator lint_on UNUSEDSIGNAL

    urn_align_cordic #(
      .IN_W   (NORM_W),
      .SHIFT_W(SHIFT_W)
    ) u_last_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (last_re[r]),
      .im_i   (last_im[r]),
      .turn_i (1'b0),
      .shift_i(last_shift[r]),
      .phase_o(psi_last[r]),
      .mag_o  (last_mag)
    );
  end

  // ===========================================================================
  // Frequency sum over the members, normalization and its CORDIC
  // ===========================================================================

  sum_t       turned_re_q;
  sum_t       turned_im_q;
  logic       turn_q;
  freq_pick_t pick_q;

  // The sum over the members is registered with its normalization shift as a
  // one-hot pick, and the shift is made in the first CORDIC stage. The sum
  // shares its stage with the bit length, because the members are known only on
  // cycle L + 4 and the advance is due on L + 8. The bit length is taken on the
  // one's complement of negative parts, and the complement by the real part's
  // sign is also the CORDIC's prerotation, which commutes with the shift.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turned_re_q <= '0;
      turned_im_q <= '0;
      turn_q      <= 1'b0;
      pick_q      <= '0;
    end else begin
      sum_t        sum_re;
      sum_t        sum_im;
      sum_t        folded_re;
      sum_t        folded_im;
      int unsigned length;
      int unsigned shift;
      sum_re = '0;
      sum_im = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (member_now[r] && coherent[r]) begin
          sum_re = sum_re + sum_t'(conj[r][0]) + sum_t'(conj[r][1])
                   + sum_t'(conj[r][4]) + sum_t'(conj[r][5]);
          sum_im = sum_im + sum_t'(conj[r][2]) - sum_t'(conj[r][3])
                   + sum_t'(conj[r][6]) - sum_t'(conj[r][7]);
        end
      end

      folded_re = sum_t'(unsigned'(sum_re) ^ {SUM_W{sum_re[SUM_W-1]}});
      folded_im = sum_t'(unsigned'(sum_im) ^ {SUM_W{sum_im[SUM_W-1]}});
      length    = bit_length(64'(unsigned'(folded_re) | unsigned'(folded_im)));
      shift     = (length > FREQ_W - 1) ? length - (FREQ_W - 1) : 0;
      turned_re_q <= folded_re;
      turned_im_q <= sum_t'(unsigned'(sum_im) ^ {SUM_W{sum_re[SUM_W-1]}});
      turn_q      <= sum_re < 0;
      pick_q      <= freq_pick_t'(1) << shift;
    end
  end

  freq_t                       freq_re;
  freq_t                       freq_im;
  logic                        ref_select;
  logic signed [REF_SUM_W-1:0] ref_turned_re;
  logic signed [REF_SUM_W-1:0] ref_turned_im;
  logic                        ref_turn;
  logic        [REF_PICKS-1:0] ref_pick;
  freq_t                       refined_re;
  freq_t                       refined_im;

  always_comb begin
    logic [FREQ_W-1:0] picked_re;
    logic [FREQ_W-1:0] picked_im;
    picked_re = '0;
    picked_im = '0;
    for (int unsigned k = 0; k < FREQ_PICKS; k++) begin
      picked_re |= {FREQ_W{pick_q[k]}} & unsigned'(freq_t'(turned_re_q >>> k));
      picked_im |= {FREQ_W{pick_q[k]}} & unsigned'(freq_t'(turned_im_q >>> k));
    end
    freq_re = signed'(picked_re);
    freq_im = signed'(picked_im);

    picked_re = '0;
    picked_im = '0;
    for (int unsigned k = 0; k < REF_PICKS; k++) begin
      picked_re |= {FREQ_W{ref_pick[k]}} & unsigned'(freq_t'(ref_turned_re >>> k));
      picked_im |= {FREQ_W{ref_pick[k]}} & unsigned'(freq_t'(ref_turned_im >>> k));
    end
    refined_re = signed'(picked_re);
    refined_im = signed'(picked_im);
  end

  logic [      15:0] advance;
  // the magnitude of the frequency sum is not used
  // verilator lint_off UNUSEDSIGNAL
  logic [FREQ_W+1:0] advance_mag;
  // verilator lint_on UNUSEDSIGNAL

  // three iterations in the first two stages and four in the last
  urn_align_cordic #(
    .IN_W   (FREQ_W),
    .SHIFT_W(1),
    .STAGES (3),
    .SPLIT  (20'h00433),
    .TURNED (1'b1)
  ) u_freq_cordic (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (ref_select ? refined_re : freq_re),
    .im_i   (ref_select ? refined_im : freq_im),
    .turn_i (ref_select ? ref_turn : turn_q),
    .shift_i(1'b0),
    .phase_o(advance),
    .mag_o  (advance_mag)
  );

  // ===========================================================================
  // Estimates
  // ===========================================================================

  logic                      est_load;
  phase_t                    est_phase;
  period_t                   est_period;
  logic    [NUM_READERS-1:0] est_move;
  ofs_t    [NUM_READERS-1:0] est_ofs;

  logic signed [17:0] anchor_lever;
  logic        [23:0] p6;

  urn_align_est #(
    .NUM_READERS(NUM_READERS),
    .MAG_W      (MAG_W),
    .BEAT_W     (BEAT_W)
  ) u_est (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rate_i       (rate_q),
    .wide_i       (wide_q),
    .period_i     (period_q),
    .thr_i        (thr_q),
    .zero_i       (zero_q),
    .preset_i     (preset_q),
    .ofs_i        (ofs_new_q),
    .shift_i      (shift_q),
    .comp_i       (comp_q),
    .last_i       (last_q),
    .load_cycle_i (event_now[10]),
    .write_cycle_i(event_now[11]),
    .psi_i        (psi),
    .psi_last_i   (psi_last),
    .mag_i        (mag),
    .member_i     (member_q),
    .late_ta_i    (late_ta_q),
    .coherent_i   (coherent),
    .qualified_i  (qualified_q),
    .back_i       (back_q),
    .before_i     (before_q),
    .held_i       (held_q),
    .held_period_i(held_period_q),
    .advance_i    (advance),
    .load_o       (est_load),
    .phase_o      (est_phase),
    .period_o     (est_period),
    .move_o       (est_move),
    .ofs_o        (est_ofs),
    .anchor_o     (anchor_o),
    .home_o       (home_o),
    .lever_o      (anchor_lever),
    .p6_o         (p6)
  );

  assign anchor_load_o = est_load;

  // ===========================================================================
  // Period refinement
  // ===========================================================================

  logic [NUM_READERS-1:0] adc_valid;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      adc_valid[r] = adc_i[r].valid;
    end
  end

  // The refinement takes the frequency CORDIC after the load, from cycle
  // L + 12 on, so the estimates of the load are not disturbed.
  urn_align_ref #(
    .NUM_READERS(NUM_READERS),
    .PROD_W     (ADC_W + REF_W - 1),
    .PART_W     (SUB_W - 8),
    .BETA_W     (BETA_W),
    .NORM_W     (FREQ_W)
  ) u_ref (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sos_i         (mark_i.sos),
    .preamble_len_i(cfg_i.glb.preamble_len),
    .rate_i        (rate_q),
    .wide_i        (wide_q),
    .period_i      (period_q),
    .shift_i       (shift_q),
    .p6_i          (p6),
    .base_i        (base_q),
    .lane_rate_i   (lane_rate_q),
    .last_i        (event_now[0]),
    .estimate_i    (event_now[8]),
    .valid_i       (adc_valid),
    .ta_i          (ta_i),
    .mask_i        (mask_i),
    .invalid_i     (invalid_q),
    .ta_seen_i     (ta_seen_q),
    .qualified_i   (qualified_q),
    .member_i      (member_q),
    .coherent_i    (coherent),
    .gate_o        (late_gate),
    .prod_re_i     (late_prod_re),
    .prod_im_i     (late_prod_im),
    .early_re_i    (early_re),
    .early_im_i    (early_im),
    .load_i        (est_load),
    .held_i        (held_q),
    .advance_i     (advance),
    .t_est_i       (est_period),
    .lever_i       (anchor_lever),
    .select_o      (ref_select),
    .turned_re_o   (ref_turned_re),
    .turned_im_o   (ref_turned_im),
    .turn_o        (ref_turn),
    .pick_o        (ref_pick),
    .ref_load_o    (ref_load_o),
    .ref_period_o  (ref_period_o),
    .ref_phase_o   (ref_phase_o)
  );

  // held period and unqualified anchor with the load, or no load at all
  logic anchor_qualified;
  logic no_load_q;

  always_comb begin
    anchor_qualified = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (anchor_o == READER_W'(r)) begin
        anchor_qualified = qualified_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_held_q  <= 1'b0;
      phase_unqual_q <= 1'b0;
      no_load_q      <= 1'b0;
    end else begin
      period_held_q  <= est_load && held_q && !mark_i.sos;
      phase_unqual_q <= est_load && !anchor_qualified && !mark_i.sos;
      no_load_q      <= event_now[11] && !est_load && !mark_i.sos;
    end
  end

  assign period_held_o  = period_held_q;
  assign phase_unqual_o = phase_unqual_q;
  assign no_load_o      = no_load_q;

  // ===========================================================================
  // Offset registers
  // ===========================================================================

  logic [   OFS_LOAD-1:0] sos_q;
  logic                   track_q;
  ofs_t [NUM_READERS-1:0] stepped;

  // the step arrives late, so both clamp tests are formed beside the sum
  // rather than from it
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      ofs_t                    sum;
      logic signed [OFS_W+1:0] below;
      logic signed [OFS_W+1:0] above;
      sum   = ofs_q[r] + step_i[r];
      below = (OFS_W + 2)'(ofs_q[r]) + (OFS_W + 2)'(step_i[r]) - (OFS_W + 2)'(OfsMin);
      above = (OFS_W + 2)'(ofs_q[r]) + (OFS_W + 2)'(step_i[r]) - (OFS_W + 2)'(OfsMax) - 1'sb1;
      if (below[OFS_W+1]) begin
        stepped[r] = OfsMin;
      end else if (!above[OFS_W+1]) begin
        stepped[r] = OfsMax;
      end else begin
        stepped[r] = sum;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sos_q   <= '0;
      track_q <= 1'b0;
      ofs_q   <= '0;
    end else begin
      sos_q <= {sos_q[OFS_LOAD-2:0], mark_i.sos};
      if (mark_i.sos) begin
        track_q <= 1'b0;
      end else if (event_now[11]) begin
        track_q <= 1'b1;
      end

      // the new sector's offsets meet its first beat at the skew buffers
      if (sos_q[OFS_LOAD-1]) begin
        ofs_q <= ofs_new_q;
      end else begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (est_move[r]) begin
            ofs_q[r] <= est_ofs[r];
          end else if (track_q && !mark_i.sos) begin
            ofs_q[r] <= stepped[r];
          end
        end
      end
    end
  end

  // The loaded NCO reaches the interpolator three cycles after the load, and an
  // offset on ofs_o reaches it LAT_SKEW cycles later, so the load waits for the
  // skew buffer to keep both on the apply beat.
  localparam int unsigned LOAD_DELAY = LAT_SKEW - 2;

  if (LOAD_DELAY == 0) begin : g_load_now
    assign acq_load_o   = est_load;
    assign acq_phase_o  = est_phase;
    assign acq_period_o = est_period;
  end else begin : g_load_late
    logic    [LOAD_DELAY-1:0] late_load_q;
    phase_t  [LOAD_DELAY-1:0] late_phase_q;
    period_t [LOAD_DELAY-1:0] late_period_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_load_q   <= '0;
        late_phase_q  <= '0;
        late_period_q <= '0;
      end else begin
        late_load_q[0]   <= est_load && !mark_i.sos;
        late_phase_q[0]  <= est_phase;
        late_period_q[0] <= est_period;
        for (int unsigned k = 1; k < LOAD_DELAY; k++) begin
          late_load_q[k]   <= late_load_q[k-1] && !mark_i.sos;
          late_phase_q[k]  <= late_phase_q[k-1];
          late_period_q[k] <= late_period_q[k-1];
        end
      end
    end

    assign acq_load_o   = late_load_q[LOAD_DELAY-1];
    assign acq_phase_o  = late_phase_q[LOAD_DELAY-1];
    assign acq_period_o = late_period_q[LOAD_DELAY-1];
  end

  assign ofs_o = ofs_q;

  // ===========================================================================
  // Offsets near the clamp
  // ===========================================================================

  always_comb begin
    ofs_limit_o = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (mask_i[r] && ($signed(
          ofs_q[r]
        ) < $signed(
          ofs_t'(OFS_LIMIT_LOW)
        ) || $signed(
          ofs_q[r]
        ) > $signed(
          ofs_t'(OFS_LIMIT_HIGH)
        ))) begin
        ofs_limit_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(skew_not_shorter, LAT_SKEW >= 2)
  `URN_ASSERT_KNOWN(ofs_known, ofs_o)
  `URN_ASSERT(one_last_beat, $onehot0(event_q))
  `URN_ASSERT_IMPLY(no_step_in_acquisition, event_now[11], !track_q)
  `URN_ASSERT_IMPLY(anchor_with_offsets, anchor_load_o, event_now[11])
  `URN_ASSERT_KNOWN(ofs_limit_known, ofs_limit_o)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_ofs_assert
    `URN_ASSERT(offset_range, $signed(ofs_o[r]) >= $signed(OfsMin) && $signed(ofs_o[r]) <= $signed(
                OfsMax))
  end

endmodule
