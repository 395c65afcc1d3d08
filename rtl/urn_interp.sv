// =============================================================================
// urn_interp.sv
// Farrow interpolator for every reader and baud lane
// =============================================================================

module urn_interp
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  urn_win_t       [NUM_READERS-1:0]            win_i,
  input  urn_mark_t                                   mark_i,
  input  urn_nco_beat_t                               nco_i,
  output urn_baud_ctl_t                               ctl_o,
  output interp_sample_t [NUM_READERS-1:0][LANES-1:0] sample_o,
  output logic           [NUM_READERS-1:0]            erase_o
);

  `include "urn_assert.svh"

  // ===========================================================================
  // Beat control and erase flags
  // ===========================================================================

  urn_baud_ctl_t                                   ctl_d;
  urn_baud_ctl_t [LAT_INTERP-1:0]                  ctl_q;
  logic          [LAT_INTERP-1:0][NUM_READERS-1:0] erase_q;

  always_comb begin
    ctl_d      = '0;
    ctl_d.mark = mark_i;
    ctl_d.n    = nco_i.n;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q   <= '0;
      erase_q <= '0;
    end else begin
      ctl_q[0] <= ctl_d;
      for (int unsigned reader = 0; reader < NUM_READERS; reader++) begin
        erase_q[0][reader] <= win_i[reader].erase;
      end
      for (int unsigned stage = 1; stage < LAT_INTERP; stage++) begin
        ctl_q[stage]   <= ctl_q[stage-1];
        erase_q[stage] <= erase_q[stage-1];
      end
    end
  end

  assign ctl_o   = ctl_q[LAT_INTERP-1];
  assign erase_o = erase_q[LAT_INTERP-1];

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [LANES-1:0] lane_valid;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_valid[lane] = cnt_t'(lane) < nco_i.n;
    end
  end

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      urn_interp_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (lane_valid[lane]),
        .pos_i   (nco_i.pos[lane]),
        .comp_i  (win_i[reader].comp),
        .v_i     (win_i[reader].v),
        .sample_o(sample_o[reader][lane])
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(latency_matches, LAT_INTERP == 4)

  `URN_ASSERT(count_in_range, nco_i.n <= CNT_W'(LANES))

  // lane positions from timing recovery stay in [-2, 8)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pos_check
    `URN_ASSERT_IMPLY(pos_in_range, lane_valid[lane],
                      (nco_i.pos[lane] >= pos_t'(-2 * (2 ** POS_FRAC_W)))
                      && (nco_i.pos[lane] < pos_t'(LANES * (2 ** POS_FRAC_W))))
  end

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_reader_check
    `URN_ASSERT(erase_follows_window,
                ##LAT_INTERP(erase_o[reader] == $past(win_i[reader].erase, LAT_INTERP)))

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
      `URN_ASSERT_IMPLY(unused_lane_zero, cnt_t'(lane) >= ctl_o.n, sample_o[reader][lane] == '0)
    end
  end

  `URN_ASSERT(mark_follows_beat, ##LAT_INTERP(ctl_o.mark == $past(mark_i, LAT_INTERP)))
  `URN_ASSERT(count_follows_beat, ##LAT_INTERP(ctl_o.n == $past(nco_i.n, LAT_INTERP)))

  `URN_ASSERT_KNOWN(ctl_known, ctl_o)
  `URN_ASSERT_KNOWN(sample_known, sample_o)

endmodule
