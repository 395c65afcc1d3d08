// =============================================================================
// urn_obuf_pack.sv
// Packer of baud samples into eight-lane beats
// =============================================================================

module urn_obuf_pack
  import urn_tdmr_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  urn_out_beat_t  out_i,
  output urn_axis_beat_t beat0_o,
  output urn_axis_beat_t beat1_o
);

  `include "urn_assert.svh"

  localparam int unsigned HOLD = LANES - 1;
  localparam int unsigned SPAN = 2 * LANES;

  typedef logic [CNT_W:0] span_cnt_t;

  // one sample with its erasure flag
  typedef struct packed {
    logic                erase;
    out_sample_t sample;
  } lane_t;

  // ===========================================================================
  // Held samples
  // ===========================================================================

  lane_t [HOLD-1:0] hold_d;
  lane_t [HOLD-1:0] hold_q;
  cnt_t             hold_cnt_d;
  cnt_t             hold_cnt_q;
  logic             first_d;
  logic             first_q;
  logic             sync_d;
  logic             sync_q;

  // ===========================================================================
  // Sample alignment
  // ===========================================================================

  lane_t [LANES-1:0] in_lane;
  lane_t [ SPAN-1:0] joined;
  lane_t [LANES-1:0] data_lanes;
  cnt_t              held;
  logic              first;
  logic              sync_pending;

  always_comb begin
    held         = out_i.sos ? '0 : hold_cnt_q;
    first        = out_i.sos || first_q;
    sync_pending = !out_i.sos && sync_q;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_lane[lane].erase  = out_i.erase[lane];
      in_lane[lane].sample = out_i.sample[lane];
    end

    // held samples followed by the new ones
    joined = '0;
    for (int unsigned pos = 0; pos < SPAN; pos++) begin
      if (pos < HOLD && cnt_t'(pos) < held) begin
        joined[pos] = hold_q[pos];
      end else if (pos - 32'(held) < LANES) begin
        joined[pos] = in_lane[pos-32'(held)];
      end
    end

    // data lanes realigned to lane 0
    data_lanes = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane + 32'(out_i.data_lane) < LANES) begin
        data_lanes[lane] = in_lane[lane+32'(out_i.data_lane)];
      end
    end
  end

  // ===========================================================================
  // Beat forming
  // ===========================================================================

  // beat of the first count lanes, the rest zero
  function automatic urn_axis_beat_t make_beat(lane_t [LANES-1:0] lanes, span_cnt_t count,
                                               logic last, logic start, logic sync,
                                               logic close_err);
    urn_axis_beat_t beat;
    logic           erase;
    beat       = '0;
    erase      = close_err && last;
    beat.valid = 1'b1;
    beat.last  = last;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (span_cnt_t'(lane) < count) begin
        beat.keep[lane] = 1'b1;
        beat.data[lane] = lanes[lane].sample;
        erase           = erase || lanes[lane].erase;
      end
    end
    beat.user = {erase, sync, start};
    return beat;
  endfunction

  urn_axis_beat_t             beat0_d;
  urn_axis_beat_t             beat1_d;
  lane_t          [LANES-1:0] joined_low;
  lane_t          [LANES-1:0] joined_high;
  span_cnt_t                  total;
  span_cnt_t                  before_data;
  span_cnt_t                  data_cnt;
  logic                       two_before;
  logic                       one_before;

  assign joined_low  = joined[LANES-1:0];
  assign joined_high = joined[SPAN-1:LANES];

  always_comb begin
    total       = span_cnt_t'(held) + span_cnt_t'(out_i.n);
    before_data = span_cnt_t'(held) + span_cnt_t'(out_i.data_lane);
    data_cnt    = span_cnt_t'(out_i.n) - span_cnt_t'(out_i.data_lane);
    two_before  = before_data > span_cnt_t'(LANES);
    one_before  = before_data != '0;

    beat0_d    = '0;
    beat1_d    = '0;
    hold_d     = hold_q;
    hold_cnt_d = held;
    first_d    = first;
    sync_d     = sync_pending;

    if (out_i.data_start) begin
      // samples before the first data bit
      if (two_before) begin
        beat0_d = make_beat(joined_low, span_cnt_t'(LANES), 1'b0, first, 1'b0, 1'b0);
        beat1_d = make_beat(joined_high, before_data - span_cnt_t'(LANES), 1'b0, 1'b0, 1'b0, 1'b0);
      end else if (one_before) begin
        beat0_d = make_beat(joined_low, before_data, 1'b0, first, 1'b0, 1'b0);
      end

      // data from lane 0 of a new beat
      if (out_i.close || data_cnt == span_cnt_t'(LANES)) begin
        if (one_before) begin
          beat1_d = make_beat(data_lanes, data_cnt, out_i.close, 1'b0, 1'b1, out_i.close_err);
        end else begin
          beat0_d = make_beat(data_lanes, data_cnt, out_i.close, first, 1'b1, out_i.close_err);
        end
        hold_cnt_d = '0;
        sync_d     = 1'b0;
      end else begin
        for (int unsigned lane = 0; lane < HOLD; lane++) begin
          hold_d[lane] = data_lanes[lane];
        end
        hold_cnt_d = cnt_t'(data_cnt);
        sync_d     = 1'b1;
      end
      first_d = first && !one_before && !out_i.close && (data_cnt != span_cnt_t'(LANES));

    end else if (out_i.close) begin
      // closing beat, empty when nothing is left
      if (total > span_cnt_t'(LANES)) begin
        beat0_d = make_beat(joined_low, span_cnt_t'(LANES), 1'b0, first, sync_pending, 1'b0);
        beat1_d =
          make_beat(joined_high, total - span_cnt_t'(LANES), 1'b1, 1'b0, 1'b0, out_i.close_err);
      end else begin
        beat0_d = make_beat(joined_low, total, 1'b1, first, sync_pending, out_i.close_err);
      end
      hold_cnt_d = '0;
      first_d    = 1'b0;
      sync_d     = 1'b0;

    end else if (total >= span_cnt_t'(LANES)) begin
      // one full beat, the rest held
      beat0_d = make_beat(joined_low, span_cnt_t'(LANES), 1'b0, first, sync_pending, 1'b0);
      for (int unsigned lane = 0; lane < HOLD; lane++) begin
        hold_d[lane] = joined_high[lane];
      end
      hold_cnt_d = cnt_t'(total - span_cnt_t'(LANES));
      first_d    = 1'b0;
      sync_d     = 1'b0;

    end else begin
      for (int unsigned lane = 0; lane < HOLD; lane++) begin
        hold_d[lane] = joined_low[lane];
      end
      hold_cnt_d = cnt_t'(total);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_cnt_q <= '0;
      first_q    <= 1'b0;
      sync_q     <= 1'b0;
      beat0_o    <= '0;
      beat1_o    <= '0;
    end else begin
      hold_cnt_q <= hold_cnt_d;
      first_q    <= first_d;
      sync_q     <= sync_d;
      beat0_o    <= beat0_d;
      beat1_o    <= beat1_d;
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= hold_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(a_n_range, out_i.n <= CNT_W'(LANES))
  `URN_ASSERT(a_hold_range, hold_cnt_q < CNT_W'(LANES))
  `URN_ASSERT_IMPLY(a_start_lane, out_i.data_start, CNT_W'(out_i.data_lane) < out_i.n)
  `URN_ASSERT_IMPLY(a_start_close, out_i.data_start && out_i.close, out_i.data_lane == '0)
  `URN_ASSERT_IMPLY(a_beat_order, beat1_o.valid, beat0_o.valid)
  `URN_ASSERT_IMPLY(a_one_last, beat0_o.valid && beat0_o.last, !beat1_o.valid)
  `URN_ASSERT_KNOWN(a_beat_known, {beat0_o.valid, beat0_o.last, beat1_o.valid, beat1_o.last})

endmodule
