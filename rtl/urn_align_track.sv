// =============================================================================
// urn_align_track.sv
// Decision-directed tracking of the reader offsets
// =============================================================================

`include "urn_assert.svh"

module urn_align_track
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  // only the offset step size and the alignment freeze bit are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                             cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic          [NUM_READERS-1:0]             mask_i,
  input  logic          [NUM_READERS-1:0]             ta_i,
  input  logic                                        fe_sos_i,
  input  urn_seq_state_e                              seq_state_i,
  // the end-of-sector markers are not used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_deep_dec_t                               deep_i,
  // verilator lint_on UNUSEDSIGNAL
  input  interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_deep_i,
  input  logic                                        anchor_load_i,
  input  logic          [READER_W-1:0]                anchor_i,
  output ofs_t          [NUM_READERS-1:0]             step_o,
  output logic          [READER_W-1:0]                anchor_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned SEQ_LEN  = TRACK_HIST + LANES;
  localparam int unsigned BEAT_W   = 14;   // p_r(i)
  localparam int unsigned SUM_W    = 23;   // A
  localparam int unsigned MOM_W    = 25;   // M
  localparam int unsigned ASH_W    = SUM_W - TRACK_SUM_SHIFT;
  localparam int unsigned MSH_W    = MOM_W - TRACK_SUM_SHIFT;
  localparam int unsigned PROD_W   = ASH_W + MSH_W;
  localparam int unsigned CROSS_W  = PROD_W + 1;   // P, s37
  localparam int unsigned TOTAL_W  = CROSS_W + 1;  // t, s38
  localparam int unsigned RES_W    = 15;
  localparam int unsigned SHIFT_W  = 4;
  localparam ofs_t        STEP_MAX = ofs_t'(255);
  localparam ofs_t        STEP_MIN = ofs_t'(-256);

  typedef logic signed [BEAT_W-1:0]  beat_t;
  typedef logic signed [SUM_W-1:0]   sum_t;
  typedef logic signed [MOM_W-1:0]   mom_t;
  typedef logic signed [ASH_W-1:0]   ash_t;
  typedef logic signed [MSH_W-1:0]   msh_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic        [RES_W-1:0]   res_t;
  typedef logic        [SHIFT_W-1:0] shift_t;
  typedef logic        [READER_W-1:0] reader_t;
  typedef logic        [TRACK_BLOCK_W-1:0] count_t;

  // ===========================================================================
  // Clean readers and the tracking anchor
  // ===========================================================================

  logic    [NUM_READERS-1:0] ta_seen_q;
  logic    [NUM_READERS-1:0] clean;
  reader_t                   anchor_q;
  reader_t                   anchor_d;
  logic                      anchor_clean;
  logic                      any_ta;

  // TA since the sector start, the flags and the marker both as at the
  // front-end output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_seen_q <= '0;
    end else if (fe_sos_i) begin
      ta_seen_q <= ta_i;
    end else begin
      ta_seen_q <= ta_seen_q | ta_i;
    end
  end

  assign clean  = mask_i & ~ta_i & ~ta_seen_q;
  assign any_ta = |(mask_i & ta_i);

  always_comb begin
    anchor_clean = 1'b0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (reader_t'(r) == anchor_q) begin
        anchor_clean = clean[r];
      end
    end
  end

  // first clean reader after the anchor in cyclic order
  always_comb begin
    logic found;
    found    = 1'b0;
    anchor_d = anchor_q;
    if (anchor_load_i) begin
      anchor_d = anchor_i;
    end else if (!anchor_clean) begin
      for (int unsigned step = 1; step < NUM_READERS; step++) begin
        if (clean[(32'(anchor_q) + step) % NUM_READERS] && !found) begin
          anchor_d = reader_t'((32'(anchor_q) + step) % NUM_READERS);
          found    = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      anchor_q <= '0;
    end else begin
      anchor_q <= anchor_d;
    end
  end

  assign anchor_o = anchor_q;

  // ===========================================================================
  // Sector fields, blocks and reader enables (D)
  // ===========================================================================

  logic                   sos;
  logic                   data_beat;
  logic                   close;
  logic                   freeze_q;
  shift_t                 shift_q;
  logic                   freeze;
  shift_t                 shift;
  count_t                 count_q;
  logic [NUM_READERS-1:0] enable;
  logic [LANES-1:0]       lane_on;

  assign sos       = deep_i.ctl.mark.sos;
  assign data_beat = deep_i.ctl.mark.in_sector && (seq_state_i == SEQ_DATA) && !sos;
  assign close     = data_beat && (count_q == count_t'(TRACK_BLOCK - 1));

  // the sector's fields apply from its own sos beat on
  assign freeze = sos ? cfg_i.glb.freeze.align : freeze_q;
  assign shift  = sos ? shift_t'(cfg_i.zone.align_mu) : shift_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      enable[r] = mask_i[r] && (reader_t'(r) != anchor_q) && anchor_clean && !any_ta
                  && !freeze;
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_on[k] = data_beat && (cnt_t'(k) < deep_i.ctl.n) && !deep_i.erase[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q <= 1'b0;
      shift_q  <= '0;
      count_q  <= '0;
    end else begin
      freeze_q <= freeze;
      shift_q  <= shift;
      if (sos || close) begin
        count_q <= '0;
      end else if (data_beat) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // The beat is registered as it arrives, because the decisions come from
  // the far side of the core.
  interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_q;
  logic           [LANES-1:0]                  lane_on_q;
  logic           [LANES-1:0]                  bits_q;
  cnt_t                                        count_n_q;
  logic                                        close1_q;
  logic                                        sos1_q;
  logic           [NUM_READERS-1:0]            enable1_q;
  shift_t                                      shift1_q;
  reader_t                                     anchor1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q       <= '0;
      lane_on_q <= '0;
      bits_q    <= '0;
      count_n_q <= '0;
      close1_q  <= 1'b0;
      sos1_q    <= 1'b0;
      enable1_q <= '0;
      shift1_q  <= '0;
      anchor1_q <= '0;
    end else begin
      x_q       <= x_deep_i;
      lane_on_q <= lane_on;
      bits_q    <= deep_i.bits;
      count_n_q <= deep_i.ctl.n;
      close1_q  <= close;
      sos1_q    <= sos;
      enable1_q <= enable;
      shift1_q  <= shift;
      anchor1_q <= anchor_q;
    end
  end

  // ===========================================================================
  // Beat correlations and history (D + 1)
  // ===========================================================================

  interp_sample_t [NUM_READERS-1:0][TRACK_HIST-1:0] hist_q;
  interp_sample_t [NUM_READERS-1:0][SEQ_LEN-1:0]    seq;
  interp_sample_t [NUM_READERS-1:0][TRACK_HIST-1:0] hist_d;
  beat_t          [NUM_READERS-1:0][TRACK_LAGS-1:0] beat_d;
  beat_t          [NUM_READERS-1:0][TRACK_LAGS-1:0] beat_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned j = 0; j < TRACK_HIST; j++) begin
        seq[r][j] = sos1_q ? interp_sample_t'(0) : hist_q[r][j];
      end
      for (int unsigned k = 0; k < LANES; k++) begin
        seq[r][TRACK_HIST+k] = x_q[r][k];
      end
    end

    // sample at lag i of lane k is seq[10 + k - i]
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
        beat_t sum;
        sum = '0;
        for (int unsigned k = 0; k < LANES; k++) begin
          beat_t sample;
          sample = beat_t'(seq[r][TRACK_HIST+k-TRACK_LAG_FIRST-lag]);
          if (lane_on_q[k]) begin
            sum = bits_q[k] ? sum + sample : sum - sample;
          end
        end
        beat_d[r][lag] = sum;
      end
    end

    // newest ten samples after the beat
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned j = 0; j < TRACK_HIST; j++) begin
        hist_d[r][j] = seq[r][j];
        for (int unsigned n = 1; n <= LANES; n++) begin
          if (count_n_q == cnt_t'(n)) begin
            hist_d[r][j] = seq[r][j+n];
          end
        end
      end
    end
  end

  logic                   close2_q;
  logic                   sos2_q;
  logic [NUM_READERS-1:0] enable2_q;
  shift_t                 shift2_q;
  reader_t                anchor2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q    <= '0;
      beat_q    <= '0;
      close2_q  <= 1'b0;
      sos2_q    <= 1'b0;
      enable2_q <= '0;
      shift2_q  <= '0;
      anchor2_q <= '0;
    end else begin
      hist_q    <= hist_d;
      beat_q    <= beat_d;
      close2_q  <= close1_q;
      sos2_q    <= sos1_q;
      enable2_q <= enable1_q;
      shift2_q  <= shift1_q;
      anchor2_q <= anchor1_q;
    end
  end

  // ===========================================================================
  // Block sum and moment (D + 2)
  // ===========================================================================

  // A and M are linear in R_r(i), so each beat adds its own lag sum and
  // moment, and no accumulator is kept per lag. Lag i sits at index i - 3 and
  // its weight 2i - 13 runs -7, -5, ..., 7.
  sum_t   [NUM_READERS-1:0] sum_q;
  mom_t   [NUM_READERS-1:0] mom_q;
  logic                     close3_q;
  logic                     sos3_q;
  logic   [NUM_READERS-1:0] enable3_q;
  shift_t                   shift3_q;
  reader_t                  anchor3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q     <= '0;
      mom_q     <= '0;
      close3_q  <= 1'b0;
      sos3_q    <= 1'b0;
      enable3_q <= '0;
      shift3_q  <= '0;
      anchor3_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        sum_t beat_sum;
        mom_t beat_mom;
        beat_sum = '0;
        for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
          beat_sum = beat_sum + sum_t'(beat_q[r][lag]);
        end
        beat_mom = 7 * (mom_t'(beat_q[r][7]) - mom_t'(beat_q[r][0]))
                   + 5 * (mom_t'(beat_q[r][6]) - mom_t'(beat_q[r][1]))
                   + 3 * (mom_t'(beat_q[r][5]) - mom_t'(beat_q[r][2]))
                   + (mom_t'(beat_q[r][4]) - mom_t'(beat_q[r][3]));
        if (sos2_q || close3_q) begin
          sum_q[r] <= beat_sum;
          mom_q[r] <= beat_mom;
        end else begin
          sum_q[r] <= sum_q[r] + beat_sum;
          mom_q[r] <= mom_q[r] + beat_mom;
        end
      end
      close3_q  <= close2_q;
      sos3_q    <= sos2_q;
      enable3_q <= enable2_q;
      shift3_q  <= shift2_q;
      anchor3_q <= anchor2_q;
    end
  end

  // ===========================================================================
  // Partial cross products (D + 3)
  // ===========================================================================

  // The block values stay in the accumulators for this one cycle. A' is cut
  // into a signed high and an unsigned low part, so each multiply of the
  // block close spans two stages.
  localparam int unsigned LOW_W  = 9;
  localparam int unsigned HIGH_W = ASH_W - LOW_W;

  typedef logic signed [MSH_W+LOW_W:0]    part_low_t;
  typedef logic signed [MSH_W+HIGH_W-1:0] part_high_t;

  ash_t       [NUM_READERS-1:0] sum_scaled;
  msh_t       [NUM_READERS-1:0] mom_scaled;
  part_low_t  [NUM_READERS-1:0] lead_low_q;    // M'_r A'_a, low part
  part_high_t [NUM_READERS-1:0] lead_high_q;
  part_low_t  [NUM_READERS-1:0] lag_low_q;     // M'_a A'_r, low part
  part_high_t [NUM_READERS-1:0] lag_high_q;
  logic                         close4_q;
  logic                         sos4_q;
  logic       [NUM_READERS-1:0] enable4_q;
  shift_t                       shift4_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      sum_scaled[r] = ash_t'(sum_q[r] >>> TRACK_SUM_SHIFT);
      mom_scaled[r] = msh_t'(mom_q[r] >>> TRACK_SUM_SHIFT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_low_q  <= '0;
      lead_high_q <= '0;
      lag_low_q   <= '0;
      lag_high_q  <= '0;
      close4_q    <= 1'b0;
      sos4_q      <= 1'b0;
      enable4_q   <= '0;
      shift4_q    <= '0;
    end else begin
      ash_t anchor_sum;
      msh_t anchor_mom;
      anchor_sum = '0;
      anchor_mom = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (reader_t'(r) == anchor3_q) begin
          anchor_sum = sum_scaled[r];
          anchor_mom = mom_scaled[r];
        end
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        lead_low_q[r]  <= part_low_t'(mom_scaled[r])
                          * part_low_t'($signed({1'b0, anchor_sum[LOW_W-1:0]}));
        lead_high_q[r] <= part_high_t'(mom_scaled[r])
                          * part_high_t'($signed(anchor_sum[ASH_W-1:LOW_W]));
        lag_low_q[r]   <= part_low_t'(anchor_mom)
                          * part_low_t'($signed({1'b0, sum_scaled[r][LOW_W-1:0]}));
        lag_high_q[r]  <= part_high_t'(anchor_mom)
                          * part_high_t'($signed(sum_scaled[r][ASH_W-1:LOW_W]));
        enable4_q[r]   <= enable3_q[r] && sum_scaled[r] > ash_t'(0)
                          && anchor_sum > ash_t'(0);
      end
      close4_q <= close3_q;
      sos4_q   <= sos3_q;
      shift4_q <= shift3_q;
    end
  end

  // ===========================================================================
  // Cross products (D + 4)
  // ===========================================================================

  cross_t [NUM_READERS-1:0] cross_q;   // P_r
  logic                     close5_q;
  logic                     sos5_q;
  logic   [NUM_READERS-1:0] enable5_q;
  shift_t                   shift5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_q   <= '0;
      close5_q  <= 1'b0;
      sos5_q    <= 1'b0;
      enable5_q <= '0;
      shift5_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        cross_q[r] <= (cross_t'(lead_high_q[r]) <<< LOW_W) + cross_t'(lead_low_q[r])
                      - (cross_t'(lag_high_q[r]) <<< LOW_W) - cross_t'(lag_low_q[r]);
      end
      close5_q  <= close4_q;
      sos5_q    <= sos4_q;
      enable5_q <= enable4_q;
      shift5_q  <= shift4_q;
    end
  end

  // ===========================================================================
  // Residue, shift and clamp (D + 5)
  // ===========================================================================

  res_t [NUM_READERS-1:0] res_q;
  res_t [NUM_READERS-1:0] res_d;
  ofs_t [NUM_READERS-1:0] step_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      total_t total;
      total_t quot;
      total_t low_mask;
      total    = total_t'(cross_q[r]) + total_t'($signed({1'b0, res_q[r]}));
      quot     = total >>> shift5_q;
      low_mask = ~(total_t'(-1) << shift5_q);
      res_d[r]  = res_q[r];
      step_d[r] = '0;
      if (sos5_q) begin
        res_d[r] = '0;
      end else if (close5_q && enable5_q[r]) begin
        res_d[r] = res_t'(total & low_mask);
        if (quot > total_t'(STEP_MAX)) begin
          step_d[r] = STEP_MAX;
        end else if (quot < total_t'(STEP_MIN)) begin
          step_d[r] = STEP_MIN;
        end else begin
          step_d[r] = ofs_t'(quot);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q  <= '0;
      step_o <= '0;
    end else begin
      res_q  <= res_d;
      step_o <= step_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(reader_index_fits, NUM_READERS <= (1 << READER_W))
  `URN_STATIC_ASSERT(block_count_fits, TRACK_BLOCK < (1 << TRACK_BLOCK_W))
  `URN_STATIC_ASSERT(lags_in_history, TRACK_LAG_FIRST + TRACK_LAGS <= TRACK_HIST + 1)
  `URN_ASSERT(anchor_range, anchor_q < reader_t'(NUM_READERS))
  `URN_ASSERT_IMPLY(anchor_load_range, anchor_load_i, anchor_i < reader_t'(NUM_READERS))
  `URN_ASSERT(lane_count_range, deep_i.ctl.n <= cnt_t'(LANES))
  `URN_ASSERT(count_range, count_q < count_t'(TRACK_BLOCK))
  `URN_ASSERT(close_not_sos, !(close5_q && sos5_q))
  `URN_ASSERT_IMPLY(step_only_at_close, !close5_q, step_d == '0)
  `URN_ASSERT_IMPLY(handover_to_clean, !anchor_load_i && !anchor_clean && (clean != '0),
                    anchor_d != anchor_q)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_anchor_assert
    `URN_ASSERT_IMPLY(anchor_held, anchor1_q == reader_t'(r), !enable1_q[r])
    `URN_ASSERT_IMPLY(handover_clean, anchor_d == reader_t'(r) && anchor_d != anchor_q
                      && !anchor_load_i, clean[r])
  end
  `URN_ASSERT_IMPLY(step_after_close, step_o != '0, $past(close, TRACK_STEP_LAT))
  `URN_ASSERT_KNOWN(step_known, step_o)
  `URN_ASSERT_KNOWN(anchor_known, anchor_o)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_step_assert
    `URN_ASSERT(step_range, step_o[r] >= STEP_MIN && step_o[r] <= STEP_MAX)
  end

endmodule
