// =============================================================================
// urn_seq.sv
// Sector sequencer, sync search and output delay
// =============================================================================

module urn_seq
  import urn_tdmr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_sector_cfg_t cfg_i,
  input  urn_comb_beat_t  comb_i,
  input  urn_deep_dec_t   deep_i,
  input  logic            any_reader_i,
  output urn_out_beat_t   out_o,
  output urn_seq_state_e  state_o,
  output logic            sync_found_o,
  output logic            sector_done_o,
  output logic            abort_o,
  output logic            servo_o,
  output logic            no_sync_o
);

  `include "urn_assert.svh"

  localparam int unsigned HIST_W = 32;
  localparam int unsigned DIST_W = 6;
  localparam int unsigned BITPOS_W = 13;
  localparam int unsigned DATA_W = 20;
  localparam int unsigned SAMPLE_DLY = LAT_SEQ - 1;
  localparam int unsigned READER_DLY = LAT_PDET_DEEP;
  localparam int unsigned MIN_DATA = 8;

  typedef logic [HIST_W-1:0] hist_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [BITPOS_W-1:0] bitpos_t;
  typedef logic [DATA_W-1:0] data_cnt_t;

  // sector format as the search uses it
  typedef struct packed {
    hist_t      pattern;
    hist_t      mask;
    logic [4:0] tol;
    bitpos_t    window_open;
    bitpos_t    window_end;
    data_cnt_t  data_len;
  } search_cfg_t;

  // sample lanes on their way to the output
  typedef struct packed {
    urn_baud_ctl_t                   ctl;
    logic [LANES-1:0]                erase;
    out_sample_t [LANES-1:0] sample;
  } out_lanes_t;

  // ===========================================================================
  // Sector format
  // ===========================================================================

  // The format is formed one cycle ahead from cfg_i, which is stable for many
  // cycles before the start marker reaches this unit, so the sos beat can use
  // it without an adder on its path.
  search_cfg_t       next_cfg_d;
  search_cfg_t       next_cfg_q;
  search_cfg_t       sector_cfg_q;
  hist_t             use_pattern;
  hist_t             use_mask;
  bitpos_t           use_window_open;
  bitpos_t           use_window_end;
  logic        [5:0] sync_len;
  logic              unused_cfg;

  always_comb begin
    sync_len = cfg_i.glb.sync_len;
    if (sync_len == '0) begin
      sync_len = 6'd1;
    end else if (sync_len > 6'(HIST_W)) begin
      sync_len = 6'(HIST_W);
    end

    next_cfg_d.pattern = cfg_i.glb.sync_pattern;
    next_cfg_d.mask = hist_t'({HIST_W{1'b1}}) >> (6'(HIST_W) - sync_len);
    next_cfg_d.tol = cfg_i.glb.sync_tol;
    next_cfg_d.window_open = bitpos_t'(cfg_i.glb.preamble_len) + bitpos_t'(1'b1);
    next_cfg_d.window_end  = bitpos_t'(cfg_i.glb.preamble_len)
                             + ((cfg_i.glb.sync_window == '0) ? bitpos_t'(1'b1)
                                                              : bitpos_t'(cfg_i.glb.sync_window));
    next_cfg_d.data_len    = (cfg_i.glb.data_len < data_cnt_t'(MIN_DATA)) ? data_cnt_t'(MIN_DATA)
                                                                           : cfg_i.glb.data_len;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_cfg_q   <= '0;
      sector_cfg_q <= '0;
    end else begin
      next_cfg_q <= next_cfg_d;
      if (deep_i.ctl.mark.sos) begin
        sector_cfg_q <= next_cfg_q;
      end
    end
  end

  assign use_pattern     = deep_i.ctl.mark.sos ? next_cfg_q.pattern : sector_cfg_q.pattern;
  assign use_mask        = deep_i.ctl.mark.sos ? next_cfg_q.mask : sector_cfg_q.mask;
  assign use_window_open = deep_i.ctl.mark.sos ? next_cfg_q.window_open : sector_cfg_q.window_open;
  assign use_window_end  = deep_i.ctl.mark.sos ? next_cfg_q.window_end : sector_cfg_q.window_end;

  assign unused_cfg = ^{cfg_i.zone, cfg_i.zone_idx, cfg_i.load_preset, cfg_i.glb.enable,
                        cfg_i.glb.freeze, cfg_i.glb.mon_window, deep_i.erase};

  // ===========================================================================
  // Output sample delay
  // ===========================================================================

  out_lanes_t                  comb_round;
  out_lanes_t [SAMPLE_DLY-1:0] lanes_q;
  logic       [READER_DLY-1:0] any_reader_q;

  // round half up and saturate
  always_comb begin
    comb_round.ctl   = comb_i.ctl;
    comb_round.erase = comb_i.erase;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic signed [COMB_W:0] rounded;
      rounded = ((COMB_W + 1)'(comb_i.sample[lane]) + (COMB_W + 1)'(signed'(9'sd8)))
                >>> (COMB_W - OUT_W);
      if (rounded > (COMB_W + 1)'(signed'(9'sd127))) begin
        comb_round.sample[lane] = out_sample_t'(signed'(9'sd127));
      end else begin
        comb_round.sample[lane] = out_sample_t'(rounded);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lanes_q[0] <= comb_round;
    for (int unsigned stage = 1; stage < SAMPLE_DLY; stage++) begin
      lanes_q[stage] <= lanes_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_reader_q <= '0;
    end else begin
      any_reader_q <= {any_reader_q[READER_DLY-2:0], any_reader_i};
    end
  end

  // ===========================================================================
  // S1: history, pattern comparison, window counters
  // ===========================================================================

  urn_baud_ctl_t                    s1_ctl;
  logic          [HIST_W+LANES-1:0] s1_ext;
  hist_t                            hist_base;
  hist_t                            hist_d;
  hist_t                            hist_q;
  hist_t         [       LANES-1:0] mismatch_d;
  bitpos_t                          open_base;
  bitpos_t                          close_base;
  bitpos_t                          open_left_d;
  bitpos_t                          open_left_q;
  bitpos_t                          close_left_d;
  bitpos_t                          close_left_q;
  logic          [       LANES-1:0] in_window_d;
  logic                             window_end_d;
  logic          [  LANE_IDX_W-1:0] window_lane_d;
  logic                             acquire_d;

  assign s1_ctl = deep_i.ctl;

  // decisions in time order behind the history, newest at bit 0
  always_comb begin
    hist_base = s1_ctl.mark.sos ? '0 : hist_q;
    s1_ext    = {hist_base, {LANES{1'b0}}};
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      s1_ext[LANES-1-lane] = deep_i.bits[lane];
    end

    hist_d = hist_q;
    if (s1_ctl.mark.in_sector) begin
      hist_d = hist_base;
      for (int unsigned count = 1; count <= LANES; count++) begin
        if (s1_ctl.n == CNT_W'(count)) begin
          hist_d = s1_ext[LANES-count+:HIST_W];
        end
      end
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mismatch_d[lane] = (s1_ext[LANES-1-lane+:HIST_W] ^ use_pattern) & use_mask;
    end
  end

  // window counters, the open count runs one bit past the preamble
  always_comb begin
    open_base  = s1_ctl.mark.sos ? use_window_open : open_left_q;
    close_base = s1_ctl.mark.sos ? use_window_end : close_left_q;

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_window_d[lane] = (open_base <= bitpos_t'(lane + 1)) && (close_base > bitpos_t'(lane))
                          && (CNT_W'(lane) < s1_ctl.n);
    end

    window_end_d  = (close_base != '0) && (close_base <= bitpos_t'(s1_ctl.n));
    window_lane_d = LANE_IDX_W'(close_base - bitpos_t'(1));
    acquire_d     = open_base > bitpos_t'(s1_ctl.n);

    open_left_d  = open_left_q;
    close_left_d = close_left_q;
    if (s1_ctl.mark.in_sector) begin
      open_left_d  = (open_base > bitpos_t'(s1_ctl.n)) ? open_base - bitpos_t'(s1_ctl.n) : '0;
      close_left_d = (close_base > bitpos_t'(s1_ctl.n)) ? close_base - bitpos_t'(s1_ctl.n) : '0;
    end
  end

  urn_baud_ctl_t                  s2_ctl_q;
  logic                           s2_any_reader_q;
  hist_t         [     LANES-1:0] s2_mismatch_q;
  logic          [     LANES-1:0] s2_in_window_q;
  logic                           s2_window_end_q;
  logic          [LANE_IDX_W-1:0] s2_window_lane_q;
  logic                           s2_acquire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q           <= '0;
      open_left_q      <= '0;
      close_left_q     <= '0;
      s2_ctl_q         <= '0;
      s2_any_reader_q  <= 1'b0;
      s2_in_window_q   <= '0;
      s2_window_end_q  <= 1'b0;
      s2_window_lane_q <= '0;
      s2_acquire_q     <= 1'b0;
    end else begin
      hist_q           <= hist_d;
      open_left_q      <= open_left_d;
      close_left_q     <= close_left_d;
      s2_ctl_q         <= s1_ctl;
      s2_any_reader_q  <= any_reader_q[LAT_PDET_DEEP-1];
      s2_in_window_q   <= in_window_d;
      s2_window_end_q  <= window_end_d && s1_ctl.mark.in_sector;
      s2_window_lane_q <= window_lane_d;
      s2_acquire_q     <= acquire_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_mismatch_q <= mismatch_d;
  end

  // ===========================================================================
  // S2: distances and data counts
  // ===========================================================================

  dist_t     [LANES-1:0] dist_d;
  data_cnt_t [LANES-1:0] remain_d;

  // remain_d[j] is the data count left after a beat whose sync ends in lane j
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      dist_d[lane]   = DIST_W'(unsigned'($countones(s2_mismatch_q[lane])));
      remain_d[lane] = sector_cfg_q.data_len - data_cnt_t'(s2_ctl_q.n) + data_cnt_t'(lane + 1);
    end
  end

  urn_baud_ctl_t                  s3_ctl_q;
  logic                           s3_any_reader_q;
  dist_t         [     LANES-1:0] s3_dist_q;
  data_cnt_t     [     LANES-1:0] s3_remain_q;
  logic          [     LANES-1:0] s3_in_window_q;
  logic                           s3_window_end_q;
  logic          [LANE_IDX_W-1:0] s3_window_lane_q;
  logic                           s3_acquire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ctl_q         <= '0;
      s3_any_reader_q  <= 1'b0;
      s3_in_window_q   <= '0;
      s3_window_end_q  <= 1'b0;
      s3_window_lane_q <= '0;
      s3_acquire_q     <= 1'b0;
    end else begin
      s3_ctl_q         <= s2_ctl_q;
      s3_any_reader_q  <= s2_any_reader_q;
      s3_in_window_q   <= s2_in_window_q;
      s3_window_end_q  <= s2_window_end_q;
      s3_window_lane_q <= s2_window_lane_q;
      s3_acquire_q     <= s2_acquire_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_dist_q   <= dist_d;
    s3_remain_q <= remain_d;
  end

  // ===========================================================================
  // S3: match, state and marks
  // ===========================================================================

  urn_seq_state_e                  state_d;
  urn_seq_state_e                  state_q;
  data_cnt_t                       data_left_d;
  data_cnt_t                       data_left_q;
  logic                            pending_d;
  logic                            pending_q;
  logic           [     LANES-1:0] match;
  logic                            found;
  logic           [LANE_IDX_W-1:0] found_lane;
  logic                            searching;
  logic                            in_data;
  urn_out_beat_t                   out_d;
  logic                            sync_found_d;
  logic                            sector_done_d;
  logic                            abort_d;
  logic                            servo_d;
  logic                            no_sync_d;
  out_lanes_t                      s3_lanes;

  assign s3_lanes = lanes_q[SAMPLE_DLY-1];

  // first lane within tolerance
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      match[lane] = s3_in_window_q[lane] && (s3_dist_q[lane] <= dist_t'(sector_cfg_q.tol));
    end

    found      = |match;
    found_lane = '0;
    for (int unsigned lane = LANES; lane > 0; lane--) begin
      if (match[lane-1]) begin
        found_lane = LANE_IDX_W'(lane - 1);
      end
    end
  end

  always_comb begin
    searching = s3_ctl_q.mark.sos || (state_q == SEQ_ACQUIRE) || (state_q == SEQ_SYNC_SEARCH);
    in_data   = !s3_ctl_q.mark.sos && (state_q == SEQ_DATA);

    state_d       = state_q;
    data_left_d   = data_left_q;
    pending_d     = pending_q;
    sync_found_d  = 1'b0;
    sector_done_d = 1'b0;
    abort_d       = 1'b0;
    servo_d       = 1'b0;
    no_sync_d     = 1'b0;

    out_d        = '0;
    out_d.sos    = s3_ctl_q.mark.sos;
    out_d.erase  = s3_lanes.erase;
    out_d.sample = s3_lanes.sample;

    if (!s3_ctl_q.mark.in_sector) begin
      // read gate or servo gate closed the sector
      if (s3_ctl_q.mark.eos && (searching || in_data)) begin
        out_d.close     = 1'b1;
        out_d.close_err = 1'b1;
        servo_d         = s3_ctl_q.mark.eos_servo;
        abort_d         = !s3_ctl_q.mark.eos_servo;
      end
      state_d   = SEQ_IDLE;
      pending_d = 1'b0;

    end else if (!s3_any_reader_q) begin
      // no reader left
      if (searching || in_data) begin
        out_d.close     = 1'b1;
        out_d.close_err = 1'b1;
        abort_d         = 1'b1;
      end
      state_d   = SEQ_END;
      pending_d = 1'b0;

    end else if (searching) begin
      out_d.n = s3_ctl_q.n;
      if (found) begin
        sync_found_d = 1'b1;
        state_d      = SEQ_DATA;
        data_left_d  = s3_remain_q[found_lane];
        if (CNT_W'(found_lane) + CNT_W'(1'b1) < s3_ctl_q.n) begin
          out_d.data_start = 1'b1;
          out_d.data_lane  = found_lane + LANE_IDX_W'(1'b1);
          pending_d        = 1'b0;
        end else begin
          pending_d = 1'b1;
        end
      end else if (s3_window_end_q) begin
        out_d.n     = CNT_W'(s3_window_lane_q) + CNT_W'(1'b1);
        out_d.close = 1'b1;
        no_sync_d   = 1'b1;
        state_d     = SEQ_END;
      end else begin
        state_d = s3_acquire_q ? SEQ_ACQUIRE : SEQ_SYNC_SEARCH;
      end

    end else if (in_data) begin
      out_d.n = s3_ctl_q.n;
      if (pending_q && (s3_ctl_q.n != '0)) begin
        out_d.data_start = 1'b1;
        out_d.data_lane  = '0;
        pending_d        = 1'b0;
      end
      if (data_left_q <= data_cnt_t'(s3_ctl_q.n)) begin
        out_d.n       = CNT_W'(data_left_q);
        out_d.close   = 1'b1;
        sector_done_d = 1'b1;
        state_d       = SEQ_END;
      end else begin
        data_left_d = data_left_q - data_cnt_t'(s3_ctl_q.n);
      end

    end else begin
      // closed, waiting for the end marker
      state_d = SEQ_END;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SEQ_IDLE;
      data_left_q   <= '0;
      pending_q     <= 1'b0;
      out_o         <= '0;
      sync_found_o  <= 1'b0;
      sector_done_o <= 1'b0;
      abort_o       <= 1'b0;
      servo_o       <= 1'b0;
      no_sync_o     <= 1'b0;
    end else begin
      state_q       <= state_d;
      data_left_q   <= data_left_d;
      pending_q     <= pending_d;
      out_o         <= out_d;
      sync_found_o  <= sync_found_d;
      sector_done_o <= sector_done_d;
      abort_o       <= abort_d;
      servo_o       <= servo_d;
      no_sync_o     <= no_sync_d;
    end
  end

  assign state_o = state_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT_KNOWN(a_state_known, state_q)
  `URN_ASSERT_KNOWN(a_out_ctl_known, {out_o.n, out_o.sos, out_o.data_start, out_o.close})
  `URN_ASSERT(a_out_n_range, out_o.n <= CNT_W'(LANES))
  `URN_ASSERT(a_one_event, $onehot0({sector_done_o, abort_o, servo_o, no_sync_o}))
  `URN_ASSERT_IMPLY(a_close_with_start, out_o.close && out_o.data_start, out_o.data_lane == '0)
  `URN_ASSERT_IMPLY(a_start_in_beat, out_o.data_start, CNT_W'(out_o.data_lane) < out_o.n)
  `URN_ASSERT_IMPLY(a_close_event, out_o.close, sector_done_o || abort_o || servo_o || no_sync_o)
  `URN_ASSERT_IMPLY(a_n_only_in_sector, out_o.n != '0, (state_q != SEQ_IDLE) || out_o.close)
  `URN_ASSERT_IMPLY(a_marker_aligned, s3_ctl_q.mark.in_sector, s3_lanes.ctl == s3_ctl_q)

endmodule
