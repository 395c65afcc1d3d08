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
  input  logic                                                                 clk_i,
  input  logic                                                                 rst_ni,
  // only the offset step size, the alignment freeze bit and the preset flag are used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_sector_cfg_t                                                      cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic            [NUM_READERS-1:0]                                    mask_i,
  input  logic            [NUM_READERS-1:0]                                    ta_i,
  input  logic                                                                 fe_sos_i,
  input  urn_seq_state_e                                                       seq_state_i,
  // the end-of-sector markers are not used
  // verilator lint_off UNUSEDSIGNAL
  input  urn_deep_dec_t                                                        deep_i,
  // verilator lint_on UNUSEDSIGNAL
  input  interp_sample_t  [NUM_READERS-1:0][      LANES-1:0]                   x_deep_i,
  input  logic                                                                 anchor_load_i,
  input  logic            [   READER_W-1:0]                                    anchor_i,
  output ofs_t            [NUM_READERS-1:0]                                    step_o,
  output logic            [   READER_W-1:0]                                    anchor_o,
  output logic            [NUM_READERS-1:0]                                    qual_o,
  output logic            [NUM_READERS-1:0]                                    qual_back_o,
  output logic            [NUM_READERS-1:0]                                    qual_known_o,
  output logic            [NUM_READERS-1:0][NUM_READERS-1:0]                   qual_better_o,
  output logic            [NUM_READERS-1:0][NUM_READERS-1:0]                   qual_near_o,
  output logic            [NUM_READERS-1:0][NUM_READERS-1:0]                   qual_nearer_o,
  output logic            [NUM_READERS-1:0][ TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_o,
  output logic                                                                 resp_valid_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned BEAT_W = 14;  // p_r(i)
  localparam int unsigned CORR_W = 20;  // R_r(i)
  localparam int unsigned SNAP_W = CORR_W - TRACK_CORR_SHIFT;  // R'_r(i), s16
  localparam int unsigned SLOPE_W = SNAP_W + 1;  // g(i), s17
  localparam int unsigned LOW_W = 9;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned QUARTER_W = 20;
  localparam int unsigned PRODUCT_W = 2 * SLOPE_W;  // g_r(i) x g(i), s34
  localparam int unsigned CROSS_W = 37;  // P_r
  localparam int unsigned TOTAL_W = CROSS_W + 1;  // t_r, s38
  localparam int unsigned CURVE_W = 38;  // U'_r
  localparam int unsigned NOISE_W = 38;  // N_r
  localparam int unsigned LIMIT_W = NOISE_W + 8;  // noise and curvature compared
  localparam int unsigned EXTRA_MAX = 15;
  localparam int unsigned RES_W = 15;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SLOPE_N = TRACK_LAGS - 2;  // lags 1 to 14
  localparam int unsigned ISSUE_W = $clog2(SLOPE_N + 1);
  localparam int unsigned ENERGY_W = 35;  // E_r
  localparam int unsigned QUIET_W = 6;  // 64 cycles that cover a block's samples
  localparam int unsigned SEQ_LEN = TRACK_HIST + LANES;
  localparam ofs_t STEP_MAX = ofs_t'(255);
  localparam ofs_t STEP_MIN = ofs_t'(-256);

  typedef logic signed [SNAP_W-1:0] snap_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [CURVE_W-1:0] curve_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic [RES_W-1:0] res_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [READER_W-1:0] reader_t;
  typedef logic [ISSUE_W-1:0] issue_t;

  // ===========================================================================
  // Clean readers and the tracking anchor
  // ===========================================================================

  logic    [NUM_READERS-1:0]              ta_seen_q;
  logic    [NUM_READERS-1:0]              clean;
  logic    [NUM_READERS-1:0][QUIET_W-1:0] quiet_q;
  logic    [NUM_READERS-1:0]              block_clean;
  reader_t                                anchor_q;
  reader_t                                anchor_d;
  logic                                   anchor_clean;
  logic                                   any_ta;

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

  // Cycles in a row live and out of TA, to 63. The quality takes a block from
  // a reader that stayed so over the 64 cycles up to the close, which hold the
  // front-end beats of the block's samples, so a short TA costs a few blocks
  // and not the rest of the sector.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (!mask_i[r] || ta_i[r]) begin
          quiet_q[r] <= '0;
        end else if (quiet_q[r] != '1) begin
          quiet_q[r] <= quiet_q[r] + 1'b1;
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_block_clean
    assign block_clean[r] = mask_i[r] && !ta_i[r] && quiet_q[r] == '1;
  end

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
  // Input registers (D)
  // ===========================================================================

  logic                     sos_in;
  logic                     freeze;
  shift_t                   shift;
  logic                     freeze_q;
  shift_t                   shift_q;
  logic                     data_in;
  logic   [NUM_READERS-1:0] enable;
  logic   [      LANES-1:0] lane_in;

  // erasure flags of the history and the beat, oldest first
  logic [TRACK_HIST-1:0] flag_hist_q;
  logic [TRACK_HIST-1:0] flag_hist_d;
  logic [   SEQ_LEN-1:0] flag_seq;
  logic [     LANES-1:0] flagged;

  assign sos_in  = deep_i.ctl.mark.sos;
  assign data_in = deep_i.ctl.mark.in_sector && (seq_state_i == SEQ_DATA) && !sos_in;

  // the sector's fields apply from its own sos beat on
  assign freeze = sos_in ? cfg_i.glb.freeze.align : freeze_q;
  assign shift  = sos_in ? shift_t'(cfg_i.zone.align_mu) : shift_q;

  // Keep the flags of the history here, because the combiner flags a lane
  // only over the reach of its active taps, which can be shorter than the 16
  // lags. On an sos beat the history is taken as clear.
  always_comb begin
    flag_seq    = {deep_i.erase, sos_in ? TRACK_HIST'(0) : flag_hist_q};
    flag_hist_d = flag_seq[TRACK_HIST-1:0];
    for (int unsigned n = 1; n <= LANES; n++) begin
      if (deep_i.ctl.n == cnt_t'(n)) begin
        flag_hist_d = flag_seq[n+:TRACK_HIST];
      end
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      flagged[k] = |flag_seq[k+:TRACK_LAGS];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_hist_q <= '0;
    end else begin
      flag_hist_q <= flag_hist_d;
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      enable[r] = mask_i[r] && (reader_t'(r) != anchor_q) && anchor_clean && !any_ta && !freeze;
    end
    for (int unsigned k = 0; k < LANES; k++) begin
      lane_in[k] = data_in && (cnt_t'(k) < deep_i.ctl.n) && !flagged[k];
    end
  end

  interp_sample_t [NUM_READERS-1:0][LANES-1:0] x_q;
  logic           [      LANES-1:0]            lane_on_q;
  logic           [      LANES-1:0]            bits_q;
  cnt_t                                        count_n_q;
  logic                                        data_q;
  logic                                        sos1_q;
  logic           [NUM_READERS-1:0]            enable1_q;
  shift_t                                      shift1_q;
  reader_t                                     anchor1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q  <= 1'b0;
      shift_q   <= '0;
      x_q       <= '0;
      lane_on_q <= '0;
      bits_q    <= '0;
      count_n_q <= '0;
      data_q    <= 1'b0;
      sos1_q    <= 1'b0;
      enable1_q <= '0;
      shift1_q  <= '0;
      anchor1_q <= '0;
    end else begin
      freeze_q  <= freeze;
      shift_q   <= shift;
      x_q       <= x_deep_i;
      lane_on_q <= lane_in;
      bits_q    <= deep_i.bits;
      count_n_q <= deep_i.ctl.n;
      data_q    <= data_in;
      sos1_q    <= sos_in;
      enable1_q <= enable;
      shift1_q  <= shift;
      anchor1_q <= anchor_q;
    end
  end

  // ===========================================================================
  // Lag correlations and snapshot (D + 1 and D + 2)
  // ===========================================================================

  logic                           close;
  logic                           close2;
  snap_t   [NUM_READERS-1:0][2:0] snap;
  issue_t                         issue_q;
  logic    [NUM_READERS-1:0]      enable2_q;
  shift_t                         shift2_q;
  reader_t                        anchor2_q;
  logic    [NUM_READERS-1:0]      block_enable_q;
  shift_t                         block_shift_q;
  reader_t                        block_anchor_q;

  urn_align_track_lags #(
    .NUM_READERS(NUM_READERS),
    .BEAT_W     (BEAT_W),
    .CORR_W     (CORR_W)
  ) u_lags (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .x_i       (x_q),
    .lane_on_i (lane_on_q),
    .bits_i    (bits_q),
    .count_n_i (count_n_q),
    .data_i    (data_q),
    .sos_beat_i(sos1_q),
    .sos_i     (sos_in),
    .advance_i (issue_q != '0),
    .close_o   (close),
    .close2_o  (close2),
    .snap_o    (snap),
    .resp_o    (resp_o)
  );

  // the snapshot holds every lag of the block on the cycle after close2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_o <= 1'b0;
    end else begin
      resp_valid_o <= close2;
    end
  end

  // reader enables and fields beside the correlations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable2_q <= '0;
      shift2_q  <= '0;
      anchor2_q <= '0;
    end else begin
      enable2_q <= enable1_q;
      shift2_q  <= shift1_q;
      anchor2_q <= anchor1_q;
    end
  end

  // lag issue and block fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q        <= '0;
      block_enable_q <= '0;
      block_shift_q  <= '0;
      block_anchor_q <= '0;
    end else if (close2) begin
      issue_q        <= issue_t'(SLOPE_N);
      block_enable_q <= enable2_q;
      block_shift_q  <= shift2_q;
      block_anchor_q <= anchor2_q;
    end else if (issue_q != '0) begin
      issue_q <= issue_q - 1'b1;
    end
  end

  // ===========================================================================
  // Operands, one lag per cycle (D + 3 to D + 16)
  // ===========================================================================

  snap_t  [NUM_READERS-1:0] operand_q;
  slope_t [NUM_READERS-1:0] own_slope_q;  // g_r(i)
  slope_t                   slope_q;
  logic                     operand_valid_q;
  logic                     operand_first_q;
  logic                     operand_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q       <= '0;
      own_slope_q     <= '0;
      slope_q         <= '0;
      operand_valid_q <= 1'b0;
      operand_first_q <= 1'b0;
      operand_last_q  <= 1'b0;
    end else begin
      snap_t anchor_next;
      snap_t anchor_prev;
      anchor_next = '0;
      anchor_prev = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        operand_q[r]   <= snap[r][1];
        own_slope_q[r] <= slope_t'(snap[r][2]) - slope_t'(snap[r][0]);
        if (reader_t'(r) == block_anchor_q) begin
          anchor_next = snap[r][2];
          anchor_prev = snap[r][0];
        end
      end
      slope_q         <= slope_t'(anchor_next) - slope_t'(anchor_prev);
      operand_valid_q <= (issue_q != '0);
      operand_first_q <= (issue_q == issue_t'(SLOPE_N));
      operand_last_q  <= (issue_q == issue_t'(1));
    end
  end

  // ===========================================================================
  // Quarter products (D + 4 to D + 17)
  // ===========================================================================

  // Both factors are cut at a byte boundary and g(i) also at bit 9, so each
  // multiply is four narrow products here and their sum in the next stage.
  typedef logic signed [QUARTER_W-1:0] quarter_t;
  typedef quarter_t [3:0] quarters_t;  // ll, lh, hl, hh

  quarters_t [NUM_READERS-1:0] cross_part_q;
  quarters_t [NUM_READERS-1:0] curve_part_q;
  logic                        part_valid_q;
  logic                        part_first_q;
  logic                        part_last_q;

  function automatic quarters_t quarters(input slope_t a, input slope_t g);
    quarters_t q;
    quarter_t  a_lo;
    quarter_t  a_hi;
    quarter_t  g_lo;
    quarter_t  g_hi;
    a_lo = quarter_t'($signed({1'b0, a[BYTE_W-1:0]}));
    a_hi = quarter_t'($signed(a[SLOPE_W-1:BYTE_W]));
    g_lo = quarter_t'($signed({1'b0, g[LOW_W-1:0]}));
    g_hi = quarter_t'($signed(g[SLOPE_W-1:LOW_W]));
    q[0] = a_lo * g_lo;
    q[1] = a_lo * g_hi;
    q[2] = a_hi * g_lo;
    q[3] = a_hi * g_hi;
    return q;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_part_q <= '0;
      curve_part_q <= '0;
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        cross_part_q[r] <= quarters(slope_t'(operand_q[r]), slope_q);
        curve_part_q[r] <= quarters(own_slope_q[r], slope_q);
      end
      part_valid_q <= operand_valid_q;
      part_first_q <= operand_first_q;
      part_last_q  <= operand_last_q;
    end
  end

  // ===========================================================================
  // Products (D + 5 to D + 18)
  // ===========================================================================

  product_t [NUM_READERS-1:0] cross_prod_q;
  product_t [NUM_READERS-1:0] curve_prod_q;
  logic                       prod_valid_q;
  logic                       prod_first_q;
  logic                       prod_last_q;

  function automatic product_t combine(input quarters_t q);
    return (product_t'(q[3]) <<< (BYTE_W + LOW_W)) + (product_t'(q[2]) <<< BYTE_W)
           + (product_t'(q[1]) <<< LOW_W) + product_t'(q[0]);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_prod_q <= '0;
      curve_prod_q <= '0;
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q  <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        cross_prod_q[r] <= combine(cross_part_q[r]);
        curve_prod_q[r] <= combine(curve_part_q[r]);
      end
      prod_valid_q <= part_valid_q;
      prod_first_q <= part_first_q;
      prod_last_q  <= part_last_q;
    end
  end

  // ===========================================================================
  // Slope sums (D + 6 to D + 19)
  // ===========================================================================

  cross_t [NUM_READERS-1:0] cross_q;  // P_r
  curve_t [NUM_READERS-1:0] curve_q;  // U'_r
  logic                     cross_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_q      <= '0;
      curve_q      <= '0;
      cross_done_q <= 1'b0;
    end else begin
      if (prod_valid_q) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          cross_q[r] <= (prod_first_q ? cross_t'(0) : cross_q[r]) + cross_t'(cross_prod_q[r]);
          curve_q[r] <= (prod_first_q ? curve_t'(0) : curve_q[r]) + curve_t'(curve_prod_q[r]);
        end
      end
      cross_done_q <= prod_valid_q && prod_last_q;
    end
  end

  // ===========================================================================
  // Cancellation by a new sector (D + 1 to D + 20)
  // ===========================================================================

  // An sos beat behind the closing beat clears the residues, so the block's
  // steps and residues must never land after it.
  logic block_live_q;
  logic block_live;

  assign block_live = block_live_q && !sos_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_live_q <= 1'b0;
    end else if (close) begin
      block_live_q <= !sos_in;
    end else begin
      block_live_q <= block_live;
    end
  end

  // ===========================================================================
  // Residue, sign, shift and clamp (D + 20)
  // ===========================================================================

  res_t   [NUM_READERS-1:0] res_q;
  res_t   [NUM_READERS-1:0] res_d;
  ofs_t   [NUM_READERS-1:0] step_d;
  shift_t [NUM_READERS-1:0] reader_shift_q;  // h_r

  // the loop sign is negative: t = Res - P
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      total_t total;
      total_t quot;
      total_t low_mask;
      total     = total_t'($signed({1'b0, res_q[r]})) - total_t'(cross_q[r]);
      quot      = total >>> reader_shift_q[r];
      low_mask  = ~(total_t'(-1) << reader_shift_q[r]);
      res_d[r]  = res_q[r];
      step_d[r] = '0;
      if (sos_in) begin
        res_d[r] = '0;
      end else if (cross_done_q && block_live && block_enable_q[r]) begin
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
  // Noise shift (D + 20 to D + 23, and every cycle for the next block)
  // ===========================================================================

  noise_t [NUM_READERS-1:0]            noise_q;  // N_r
  curve_t [NUM_READERS-1:0]            stored_q;  // U_r
  cross_t [NUM_READERS-1:0]            prev_q;  // Pold_r
  logic   [NUM_READERS-1:0]            seen_q;  // v_r
  noise_t [NUM_READERS-1:0]            change_q;  // P_r - Pold_r
  noise_t [NUM_READERS-1:0]            size_q;  // abs(P_r - Pold_r)
  logic   [NUM_READERS-1:0][NOISE_W:0] gap_q;  // abs(P_r - Pold_r) - N_r
  logic   [NUM_READERS-1:0]            change_valid_q;
  logic   [NUM_READERS-1:0]            size_valid_q;
  logic   [NUM_READERS-1:0]            gap_valid_q;
  logic                                enough_lanes;

  // The noise average takes one wide add per cycle: the change of the slope
  // term, its magnitude, the gap to N_r and then N_r itself. No block reads
  // N_r before its own close, and an sos beat clears every stage.
  // A block below TRACK_MIN_LANES still steps but leaves N_r, U_r, Pold_r and
  // v_r as they are, because its slope terms scale with the square of m.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q       <= '0;
      prev_q         <= '0;
      seen_q         <= '0;
      change_q       <= '0;
      change_valid_q <= '0;
    end else if (sos_in) begin
      stored_q       <= '0;
      prev_q         <= '0;
      seen_q         <= '0;
      change_valid_q <= '0;
    end else begin
      change_valid_q <= '0;
      if (cross_done_q && block_live && enough_lanes) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if (block_enable_q[r]) begin
            change_q[r]       <= $unsigned(NOISE_W'(cross_q[r]) - NOISE_W'(prev_q[r]));
            change_valid_q[r] <= seen_q[r];
            prev_q[r]         <= cross_q[r];
            stored_q[r]       <= curve_q[r];
            seen_q[r]         <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      size_q       <= '0;
      gap_q        <= '0;
      size_valid_q <= '0;
      gap_valid_q  <= '0;
    end else if (sos_in) begin
      size_valid_q <= '0;
      gap_valid_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic signed [NOISE_W-1:0] change;
        change = $signed(change_q[r]);
        size_q[r] <= $unsigned(change[NOISE_W-1] ? -change : change);
        gap_q[r]  <= $unsigned($signed({1'b0, size_q[r]}) - $signed({1'b0, noise_q[r]}));
      end
      size_valid_q <= change_valid_q;
      gap_valid_q  <= size_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_q <= '0;
    end else if (sos_in) begin
      noise_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (gap_valid_q[r]) begin
          noise_q[r] <= noise_t'($signed({1'b0, noise_q[r]}) + ($signed(gap_q[r]) >>> 4));
        end
      end
    end
  end

  // The shift is formed ahead from the stored values over three cycles, so
  // the step stage keeps only the barrel shift. Its inputs are not aligned
  // in time, because they settle by D + 26 and the next close reads the
  // shift on D + 51 at the earliest.
  limit_t [NUM_READERS-1:0]      curve5_q;
  limit_t [NUM_READERS-1:0]      curve3_q;
  logic   [NUM_READERS-1:0][1:0] extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve5_q       <= '0;
      curve3_q       <= '0;
      extra_q        <= '0;
      reader_shift_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        limit_t       noise;
        limit_t       curve;
        logic   [4:0] sum;
        noise = limit_t'($signed({1'b0, noise_q[r]}));
        curve = limit_t'(stored_q[r]);
        curve5_q[r] <= curve * 5;
        curve3_q[r] <= curve * 3;
        extra_q[r]  <= '0;
        if (curve > 0) begin
          extra_q[r] <= 2'(noise <<< 5 >= curve) + 2'(noise <<< 7 >= curve5_q[r])
                        + 2'(noise <<< 6 >= curve3_q[r]);
        end
        sum = 5'(block_shift_q) + 5'(extra_q[r]);
        reader_shift_q[r] <= sum > 5'(EXTRA_MAX) ? shift_t'(EXTRA_MAX) : shift_t'(sum);
      end
    end
  end

  `URN_STATIC_ASSERT(shift_before_next_close, TRACK_BLOCK > 5)

  // ===========================================================================
  // Energy of the responses (D + 4 to D + 19)
  // ===========================================================================

  typedef logic [ENERGY_W-1:0] energy_t;

  quarters_t [NUM_READERS-1:0] energy_part_q;
  product_t  [NUM_READERS-1:0] energy_prod_q;
  energy_t   [NUM_READERS-1:0] energy_q;  // E_r

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_part_q <= '0;
      energy_prod_q <= '0;
      energy_q      <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        energy_part_q[r] <= quarters(slope_t'(operand_q[r]), slope_t'(operand_q[r]));
        energy_prod_q[r] <= combine(energy_part_q[r]);
        if (prod_valid_q) begin
          energy_q[r] <= (prod_first_q ? energy_t'(0) : energy_q[r])
                         + energy_t'(unsigned'(energy_prod_q[r]));
        end
      end
    end
  end

  // ===========================================================================
  // Own-track quality (D + 1 to D + 25)
  // ===========================================================================

  logic block_done;

  assign block_done = cross_done_q && block_live;

  urn_align_qual #(
    .NUM_READERS(NUM_READERS),
    .ENERGY_W   (ENERGY_W)
  ) u_qual (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .x_i           (x_q),
    .lane_on_i     (lane_on_q),
    .close_i       (close),
    .sos_beat_i    (sos1_q),
    .clean_i       (block_clean),
    .mask_i        (mask_i),
    .close2_i      (close2),
    .energy_i      (energy_q),
    .live_i        (block_done),
    .sos_i         (sos_in),
    .load_preset_i (cfg_i.load_preset),
    .qual_o        (qual_o),
    .qual_back_o   (qual_back_o),
    .qual_known_o  (qual_known_o),
    .qual_better_o (qual_better_o),
    .qual_near_o   (qual_near_o),
    .qual_nearer_o (qual_nearer_o),
    .enough_lanes_o(enough_lanes)
  );
  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(reader_index_fits, NUM_READERS <= (1 << READER_W))
  `URN_STATIC_ASSERT(slope_before_next_block, TRACK_STEP_LAT < TRACK_BLOCK)
  `URN_ASSERT(anchor_range, anchor_q < reader_t'(NUM_READERS))
  `URN_ASSERT_IMPLY(anchor_load_range, anchor_load_i, anchor_i < reader_t'(NUM_READERS))
  `URN_ASSERT(lane_count_range, deep_i.ctl.n <= cnt_t'(LANES))
  `URN_ASSERT_IMPLY(
    close_while_idle, close2,
    issue_q == '0 && !operand_valid_q && !part_valid_q && !prod_valid_q && !cross_done_q)
  `URN_ASSERT_IMPLY(step_only_at_end, !cross_done_q, step_d == '0)
  `URN_ASSERT_IMPLY(handover_to_clean, !anchor_load_i && !anchor_clean && (clean != '0),
                    anchor_d != anchor_q)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_anchor_assert
    `URN_ASSERT_IMPLY(anchor_held, anchor1_q == reader_t'(r), !enable1_q[r])
    `URN_ASSERT_IMPLY(handover_clean,
                      anchor_d == reader_t'(r) && anchor_d != anchor_q && !anchor_load_i, clean[r])
  end
  `URN_ASSERT_IMPLY(step_after_done, step_o != '0, $past(cross_done_q))
  `URN_ASSERT_IMPLY(done_after_last, cross_done_q, $past(prod_valid_q && prod_last_q))
  `URN_ASSERT_IMPLY(issue_after_close, issue_q == issue_t'(SLOPE_N), $past(close2))
  `URN_ASSERT_KNOWN(step_known, step_o)
  `URN_ASSERT_KNOWN(anchor_known, anchor_o)

  for (genvar r = 0; r < NUM_READERS; r++) begin : g_step_assert
    `URN_ASSERT(step_range, step_o[r] >= STEP_MIN && step_o[r] <= STEP_MAX)
  end

endmodule
