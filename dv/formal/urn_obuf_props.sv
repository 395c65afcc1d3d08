// =============================================================================
// urn_obuf_props.sv
// Output buffer FIFO and AXI properties, bound into urn_obuf
// =============================================================================

module urn_obuf_props
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned SKID   = 2,
  localparam int unsigned ADDR_W = $clog2(DEPTH),
  localparam int unsigned OCC_W  = ADDR_W + 1,
  localparam int unsigned CNT_W2 = ADDR_W + 3,
  localparam int unsigned BOUND  = DEPTH + SKID + 3,
  localparam int unsigned SIDE_W = LANES + 3 + 1
) (
  input logic                                    clk_i,
  input logic                                    rst_ni,
  input urn_out_beat_t                           out_i,
  input urn_axis_beat_t [       1:0]             admit,
  input logic           [       1:0]             admit_cnt,
  input logic           [       1:0]             skid_cnt_q,
  input logic           [ OCC_W-1:0]             ram_cnt_q,
  input logic           [ADDR_W-1:0]             waddr_q,
  input logic           [ADDR_W-1:0]             raddr_q,
  input logic                                    write,
  input logic                                    read,
  input logic                                    m_axis_tvalid_o,
  input logic                                    m_axis_tready_i,
  input logic           [      63:0]             m_axis_tdata_o,
  input logic           [       7:0]             m_axis_tkeep_o,
  input logic           [       2:0]             m_axis_tuser_o,
  input logic                                    m_axis_tlast_o,
  input urn_axis_beat_t [  SKID-1:0]             skid_q,
  input logic           [ DEPTH-1:0][SIDE_W-1:0] side_mem_q,
  input logic           [      63:0]             data_mem_q     [DEPTH]
);

  `include "urn_assert.svh"

  typedef logic [CNT_W2-1:0] count_t;

  typedef struct packed {
    logic        last;
    logic [2:0]  user;
    logic [7:0]  keep;
    logic [63:0] data;
  } item_t;

  // ===========================================================================
  // Tracked beat
  // ===========================================================================

  // One admitted beat is picked at random and followed through skid queue,
  // FIFO and output register. Every beat ahead of it leaves first, so it must
  // leave on the handshake that finds no beat ahead, with its own content.
  logic pick;
  logic pick_slot;

`ifdef FORMAL
  // left undriven on purpose, so the proof script turns them into free inputs
  logic pick_free;
  logic slot_free;
  assign pick      = pick_free;
  assign pick_slot = slot_free;
`else
  logic pick_q;
  logic slot_q;
  always_ff @(posedge clk_i) begin
    pick_q <= ($urandom_range(7) == 0);
    slot_q <= 1'($urandom_range(1));
  end
  assign pick      = pick_q;
  assign pick_slot = slot_q;
`endif

  logic   handshake;
  count_t occupancy;
  count_t occupancy_q;
  logic   occupancy_valid_q;
  logic   start_track;
  logic   tracking_q;
  count_t ahead_q;
  item_t  tracked_q;
  item_t  output_item;
  logic   tracked_out;
  count_t run_q;

  assign handshake   = m_axis_tvalid_o && m_axis_tready_i;
  assign occupancy   = count_t'(m_axis_tvalid_o) + count_t'(ram_cnt_q) + count_t'(skid_cnt_q);
  assign start_track = !tracking_q && pick && (2'(pick_slot) < admit_cnt);
  assign tracked_out = tracking_q && handshake && (ahead_q == '0);
  assign output_item = {m_axis_tlast_o, m_axis_tuser_o, m_axis_tkeep_o, m_axis_tdata_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q        <= 1'b0;
      ahead_q           <= '0;
      tracked_q         <= '0;
      run_q             <= '0;
      occupancy_q       <= '0;
      occupancy_valid_q <= 1'b0;
    end else begin
      occupancy_q       <= occupancy + count_t'(admit_cnt) - count_t'(handshake);
      occupancy_valid_q <= 1'b1;
      if (start_track) begin
        tracking_q <= 1'b1;
        ahead_q <= occupancy + count_t'(pick_slot) - count_t'(handshake);
        tracked_q <= {
          admit[pick_slot].last, admit[pick_slot].user, admit[pick_slot].keep, admit[pick_slot].data
        };
      end else if (tracked_out) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        ahead_q <= ahead_q - count_t'(handshake);
      end

      // consecutive cycles with ready held high while the beat waits
      if (tracking_q && !tracked_out && m_axis_tready_i) begin
        run_q <= (run_q == '1) ? run_q : run_q + 1'b1;
      end else begin
        run_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Where the tracked beat is stored
  // ===========================================================================

  // Beats wait in the output register first, then in the FIFO from the read
  // address, then in the skid queue.
  count_t              stored_pos;
  count_t              skid_pos;
  logic   [ADDR_W-1:0] ram_index;
  logic                in_output;
  logic                in_ram;
  logic                in_skid;
  item_t               ram_item;
  item_t               skid_item;
  logic   [SIDE_W-1:0] ram_side;

  assign in_output = tracking_q && m_axis_tvalid_o && (ahead_q == '0);
  assign stored_pos = ahead_q - count_t'(m_axis_tvalid_o);
  assign in_ram = tracking_q && !in_output && (stored_pos < count_t'(ram_cnt_q));
  assign skid_pos = stored_pos - count_t'(ram_cnt_q);
  assign in_skid = tracking_q && !in_output && !in_ram;
  assign ram_index = raddr_q + ADDR_W'(stored_pos);
  assign ram_side = side_mem_q[ram_index];
  assign ram_item = {ram_side[0], ram_side[3:1], ram_side[SIDE_W-1:4], data_mem_q[ram_index]};
  assign skid_item = {
    skid_q[skid_pos[0]].last,
    skid_q[skid_pos[0]].user,
    skid_q[skid_pos[0]].keep,
    skid_q[skid_pos[0]].data
  };

  // ===========================================================================
  // AXI history
  // ===========================================================================

  logic  stall_q;
  item_t stall_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q      <= 1'b0;
      stall_item_q <= '0;
    end else begin
      stall_q      <= m_axis_tvalid_o && !m_axis_tready_i;
      stall_item_q <= output_item;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic p_order;
  logic p_inside;
  logic p_conserve;
  logic p_no_write_full;
  logic p_no_read_empty;
  logic p_pointers;
  logic p_stable;
  logic p_progress;
  logic p_held_output;
  logic p_occupancy;
  logic p_skid_range;
  logic p_held_ram;
  logic p_held_skid;

  assign p_order         = !tracked_out || (output_item == tracked_q);
  assign p_inside        = !tracking_q || (ahead_q < occupancy);
  assign p_conserve      = !occupancy_valid_q || (occupancy == occupancy_q);
  assign p_no_write_full = !write || (ram_cnt_q < OCC_W'(DEPTH));
  assign p_no_read_empty = !read || (ram_cnt_q != '0);
  assign p_pointers      = ADDR_W'(waddr_q - raddr_q) == ADDR_W'(ram_cnt_q);
  assign p_stable        = !stall_q || (m_axis_tvalid_o && (output_item == stall_item_q));
  assign p_progress      = run_q <= count_t'(BOUND);
  assign p_occupancy     = count_t'(ram_cnt_q) + count_t'(skid_cnt_q) <= count_t'(DEPTH);
  assign p_skid_range    = skid_cnt_q <= 2'(SKID);
  assign p_held_output   = !in_output || (output_item == tracked_q);
  assign p_held_ram      = !in_ram || (ram_item == tracked_q);
  assign p_held_skid     = !in_skid || (skid_item == tracked_q);

`ifdef FORMAL
  logic init_q = 1'b1;
  logic sector_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // sequencer's sector, from sos to close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sector_q <= 1'b0;
    end else if (out_i.sos || out_i.close) begin
      sector_q <= !out_i.close;
    end
  end

  // environment: reset first, and the sequencer's beat rules
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (out_i.n <= CNT_W'(LANES));
    if (out_i.data_start) begin
      assume (CNT_W'(out_i.data_lane) < out_i.n);
    end
    if (out_i.data_start && out_i.close) begin
      assume (out_i.data_lane == '0);
    end
    if (sector_q) begin
      assume (!out_i.sos);
    end else if (!out_i.sos) begin
      assume ((out_i.n == '0) && !out_i.data_start && !out_i.close);
    end
  end

  // The order proof takes the control properties, proven in their own task,
  // as assumptions, so that its induction starts from reachable counts only.
  always_comb begin
    if (rst_ni && !init_q) begin
`ifdef URN_FORMAL_ORDER
      f_order : assert (p_order);
      f_held_output : assert (p_held_output);
      f_held_ram : assert (p_held_ram);
      f_held_skid : assert (p_held_skid);
      f_inside : assert (p_inside);
      assume (p_conserve && p_no_write_full && p_no_read_empty && p_pointers && p_occupancy
              && p_skid_range);
`else
      f_conserve : assert (p_conserve);
      f_no_write_full : assert (p_no_write_full);
      f_no_read_empty : assert (p_no_read_empty);
      f_pointers : assert (p_pointers);
      f_occupancy : assert (p_occupancy);
      f_skid_range : assert (p_skid_range);
      f_stable : assert (p_stable);
      f_progress : assert (p_progress);
`endif
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      c_tracked_out : cover (tracked_out && ahead_q == '0 && run_q > count_t'(2));
      c_full : cover (ram_cnt_q == OCC_W'(DEPTH));
    end
  end
`else
  `URN_ASSERT(s_order, tracked_out |-> output_item == tracked_q)
  `URN_ASSERT_IMPLY(s_held_output, in_output, output_item == tracked_q)
  `URN_ASSERT_IMPLY(s_held_ram, in_ram, ram_item == tracked_q)
  `URN_ASSERT_IMPLY(s_held_skid, in_skid, skid_item == tracked_q)
  `URN_ASSERT(s_inside, tracking_q |-> ahead_q < occupancy)
  `URN_ASSERT(s_conserve, occupancy_valid_q |-> occupancy == occupancy_q)
  `URN_ASSERT_IMPLY(s_no_write_full, write, ram_cnt_q < OCC_W'(DEPTH))
  `URN_ASSERT_IMPLY(s_no_read_empty, read, ram_cnt_q != '0)
  `URN_ASSERT(s_occupancy, count_t'(ram_cnt_q) + count_t'(skid_cnt_q) <= count_t'(DEPTH))
  `URN_ASSERT(s_skid_range, skid_cnt_q <= 2'(SKID))
  `URN_ASSERT(s_pointers, ADDR_W'(waddr_q - raddr_q) == ADDR_W'(ram_cnt_q))
  `URN_ASSERT(s_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                        (output_item))
  `URN_ASSERT(s_progress, run_q <= count_t'(BOUND))
  `URN_COVER(s_tracked_out, tracked_out)
`endif

endmodule
