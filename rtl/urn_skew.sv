// =============================================================================
// urn_skew.sv
// Per-reader skew buffer and Farrow sub-filters
// =============================================================================

module urn_skew
  import urn_tdmr_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  urn_fe_beat_t fe_i,
  input  ofs_t         ofs_i,
  output urn_win_t     win_o
);

  `include "urn_assert.svh"

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int SHIFT_MIN = -2;
  localparam int SHIFT_MAX = 52;
  localparam int unsigned SLOTS = 11;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int ROWS = 5;
  localparam int unsigned INT_W = OFS_W - OFS_FRAC_W;
  localparam int unsigned SHIFT_W = INT_W + 1;
  localparam int unsigned LOOK_W = 7;
  localparam int unsigned LANE_SEL_W = 3;
  localparam int NLANES = int'(LANES);
  localparam int NSLOTS = int'(SLOTS);
  localparam int NWIN = int'(WIN_LEN);
  localparam int OFS_ONE = 1 << OFS_FRAC_W;

  // the base delay keeps a window at s = -2 inside the newest beat
  localparam int BASE_DELAY = int'(SKEW_BASE);

  // window sample j reads sample 8b - 24 + j - s, so the look-back is s + 24
  localparam int LOOK_OFFSET = BASE_DELAY - WIN_FIRST;
  localparam int NEWEST = WIN_FIRST + NWIN - 1 - BASE_DELAY;

  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef fe_sample_t [LANES-1:0] beat_samples_t;

  // ===========================================================================
  // Storage, written every beat
  // ===========================================================================

  slot_t                     wr_slot_q;
  beat_samples_t [SLOTS-1:0] mem_q;
  logic          [SLOTS-1:0] mem_erase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q   <= '0;
      mem_q       <= '0;
      mem_erase_q <= '0;
    end else begin
      wr_slot_q              <= (wr_slot_q == slot_t'(SLOTS - 1)) ? '0 : wr_slot_q + 1'b1;
      mem_erase_q[wr_slot_q] <= fe_i.erase;
      if (fe_i.erase) begin
        mem_q[wr_slot_q] <= '0;
      end else begin
        mem_q[wr_slot_q] <= fe_i.sample;
      end
    end
  end

  // ===========================================================================
  // Read shift, complement and rows
  // ===========================================================================

  shift_t              ceil_ofs;
  shift_t              shift;
  logic   [LOOK_W-1:0] look;
  slot_t               oldest_age;
  logic   [  SLOT_W:0] oldest_sum;
  logic   [ SLOTS-1:0] oldest_hot;
  logic   [ SLOTS-1:0] row_hot    [ROWS];
  frac_t               comp;

  always_comb begin
    ceil_ofs = shift_t'($signed(ofs_i[OFS_W-1:OFS_FRAC_W])) +
      shift_t'($signed({1'b0, |ofs_i[OFS_FRAC_W-1:0]}));

    if (ceil_ofs < shift_t'(SHIFT_MIN)) begin
      shift = shift_t'(SHIFT_MIN);
    end else if (ceil_ofs > shift_t'(SHIFT_MAX)) begin
      shift = shift_t'(SHIFT_MAX);
    end else begin
      shift = ceil_ofs;
    end

    comp = frac_t'(-ofs_i[OFS_FRAC_W-1:0]);

    // row 0 is the beat of age floor(look / 8) + 1, the other rows follow it
    look       = LOOK_W'($unsigned(shift + shift_t'(LOOK_OFFSET)));
    oldest_age = slot_t'(look[LOOK_W-1:LANE_SEL_W]) + 1'b1;
    oldest_sum = {1'b0, wr_slot_q} + (SLOT_W + 1)'(SLOTS) - {1'b0, oldest_age};
    if (oldest_sum >= (SLOT_W + 1)'(SLOTS)) begin
      oldest_sum = oldest_sum - (SLOT_W + 1)'(SLOTS);
    end

    // the later rows are the oldest row's slot rotated, which is wiring only
    oldest_hot = SLOTS'(1'b1) << slot_t'(oldest_sum);
    for (int row = 0; row < ROWS; row++) begin
      row_hot[row] = (oldest_hot << row) | (oldest_hot >> (NSLOTS - row));
    end
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================

  logic  [     SLOTS-1:0] row_hot_q    [ROWS];
  logic  [LANE_SEL_W-1:0] lane_shift_q;
  frac_t                  comp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < ROWS; row++) begin
        row_hot_q[row] <= '0;
      end
      lane_shift_q <= '0;
      comp_q       <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        row_hot_q[row] <= row_hot[row];
      end
      lane_shift_q <= look[LANE_SEL_W-1:0];
      comp_q       <= comp;
    end
  end

  // ===========================================================================
  // Window read
  // ===========================================================================

  fe_sample_t [ROWS*NLANES-1:0] rows;
  logic       [       ROWS-1:0] row_erase;
  logic       [       ROWS-1:0] row_used;
  fe_sample_t [    WIN_LEN-1:0] window;
  logic                         window_erase;

  always_comb begin
    rows      = '0;
    row_erase = '0;
    for (int row = 0; row < ROWS; row++) begin
      for (int slot = 0; slot < NSLOTS; slot++) begin
        if (row_hot_q[row][slot]) begin
          rows[row*NLANES+:NLANES] = rows[row*NLANES+:NLANES] | mem_q[slot];
          row_erase[row]           = row_erase[row] | mem_erase_q[slot];
        end
      end
    end

    for (int j = 0; j < NWIN; j++) begin
      window[j] = rows[j+NLANES-int'(lane_shift_q)];
    end

    // Only rows that hold window samples count. Under a large lane shift the
    // last row points one beat past the newest, at the slot of the oldest.
    for (int row = 0; row < ROWS; row++) begin
      row_used[row] = (row * NLANES + NLANES - 1 >= NLANES - int'(lane_shift_q))
                    && (row * NLANES <= NWIN + NLANES - 1 - int'(lane_shift_q));
    end
    window_erase = |(row_erase & row_used);
  end

  // ===========================================================================
  // Sub-filters of the window, ahead of the NCO result
  // ===========================================================================

  // The bank registers the pair sums of the window and then two partial sums
  // of each sub-filter, so the complement and erase flag wait two cycles
  // beside it.
  farrow_v_t [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] v;
  logic                                                window_erase_q;
  logic                                                window_erase3_q;
  frac_t                                               comp2_q;
  frac_t                                               comp3_q;
  urn_win_t                                            win_d;

  urn_interp_bank u_bank (
    .clk_i(clk_i),
    .win_i(window),
    .v_o  (v)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_erase_q  <= 1'b0;
      window_erase3_q <= 1'b0;
      comp2_q         <= '0;
      comp3_q         <= '0;
    end else begin
      window_erase_q  <= window_erase;
      window_erase3_q <= window_erase_q;
      comp2_q         <= comp_q;
      comp3_q         <= comp2_q;
    end
  end

  always_comb begin
    win_d       = '0;
    win_d.comp  = comp3_q;
    win_d.v     = v;
    win_d.erase = window_erase3_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_o <= '0;
    end else begin
      win_o <= win_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(win_fits_rows, NWIN + NLANES - 1 <= ROWS * NLANES)
  `URN_STATIC_ASSERT(slots_hold_span, int'(SLOTS) * NLANES >= SHIFT_MAX - SHIFT_MIN + NWIN)
  `URN_STATIC_ASSERT(latency_matches, LAT_SKEW == 4)
  `URN_STATIC_ASSERT(base_delay_matches, BASE_DELAY == WIN_FIRST + NWIN - NLANES - SHIFT_MIN)

  // offset inside the range the buffer covers, -3 < d <= 52
  `URN_ASSERT(ofs_in_range,
              (ofs_i > ofs_t'((SHIFT_MIN - 1) * OFS_ONE)) && (ofs_i <= ofs_t'(SHIFT_MAX * OFS_ONE)))

  // an erased beat reaches the window whenever the window touches it
  `URN_ASSERT_IMPLY(erase_reaches_window, fe_i.erase && (shift <= shift_t'(NEWEST)),
                    ##LAT_SKEW win_o.erase)

  // complement in [0, 1) and offset plus complement lands on ceil(d)
  logic signed [OFS_W:0] ofs_plus_comp;

  assign ofs_plus_comp = (OFS_W + 1)'(ofs_i) + (OFS_W + 1)'($signed({1'b0, comp}));

  `URN_ASSERT(
    comp_completes_ceil,
    (ofs_plus_comp[OFS_FRAC_W-1:0] == '0) && ((ofs_plus_comp >>> OFS_FRAC_W) == (OFS_W + 1)'(ceil_ofs)))

  `URN_COVER(shift_steps_up, shift > $past(shift))
  `URN_COVER(shift_steps_down, shift < $past(shift))
  `URN_COVER(erased_window, win_o.erase)

  // complement matches the offset of its beat
  `URN_ASSERT(comp_follows_offset, ##LAT_SKEW(win_o.comp == frac_t'(-$past(ofs_i[OFS_FRAC_W-1:0],
                                                                           LAT_SKEW))))

  `URN_ASSERT_KNOWN(win_known, win_o)

endmodule
