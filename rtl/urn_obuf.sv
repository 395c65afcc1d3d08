// =============================================================================
// urn_obuf.sv
// Output buffer with packer, FIFO and AXI4-Stream master
// =============================================================================

module urn_obuf
  import urn_tdmr_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  urn_out_beat_t        out_i,
  output logic                 m_axis_tvalid_o,
  input  logic                 m_axis_tready_i,
  output logic          [63:0] m_axis_tdata_o,
  output logic          [ 7:0] m_axis_tkeep_o,
  output logic          [ 2:0] m_axis_tuser_o,
  output logic                 m_axis_tlast_o,
  output logic                 overflow_o,
  output logic                 drop_o
);

  `include "urn_assert.svh"

  localparam int unsigned DEPTH = 128;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OCC_W = ADDR_W + 1;
  localparam int unsigned DATA_W = LANES * OUT_W;
  localparam int unsigned SIDE_W = LANES + 3 + 1;
  localparam int unsigned SKID = 2;
  localparam int unsigned SKID_W = 2;
  localparam int unsigned OWED_W = 16;
  localparam int unsigned DROP_W = 4;
  localparam int unsigned USER_SOS = 0;
  localparam int unsigned USER_ERR = 2;

  typedef logic [OCC_W-1:0] occ_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SIDE_W-1:0] side_t;

  `URN_STATIC_ASSERT(g_data_width, DATA_W == 64)

  // ===========================================================================
  // Packer
  // ===========================================================================

  urn_axis_beat_t beat0;
  urn_axis_beat_t beat1;

  urn_obuf_pack u_pack (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .out_i  (out_i),
    .beat0_o(beat0),
    .beat1_o(beat1)
  );

  // ===========================================================================
  // Admission
  // ===========================================================================

  urn_axis_beat_t [  SKID-1:0] skid_d;
  urn_axis_beat_t [  SKID-1:0] skid_q;
  logic           [SKID_W-1:0] skid_cnt_d;
  logic           [SKID_W-1:0] skid_cnt_q;
  occ_t                        ram_cnt_d;
  occ_t                        ram_cnt_q;
  logic                        dropping_d;
  logic                        dropping_q;
  logic           [OWED_W-1:0] owed_d;
  logic           [OWED_W-1:0] owed_q;
  logic           [DROP_W-1:0] drop_cnt_d;
  logic           [DROP_W-1:0] drop_cnt_q;
  logic                        overflow_d;

  urn_axis_beat_t [1:0] arrive;
  urn_axis_beat_t [1:0] admit;
  logic           [1:0] admit_cnt;
  logic           [1:0] drop_now;
  occ_t                 fifo_room;
  occ_t                 skid_room;
  occ_t                 fifo_left;
  occ_t                 skid_left;
  logic                 fits_close;
  logic                 fits_open;
  urn_axis_beat_t       marker;

  // items in write order: skid, then admitted beats
  urn_axis_beat_t [SKID:0] queue;
  logic           [   2:0] queue_cnt;
  logic                    write;
  logic                    read;

  always_comb begin
    marker                = '0;
    marker.valid          = 1'b1;
    marker.last           = 1'b1;
    marker.user[USER_SOS] = 1'b1;
    marker.user[USER_ERR] = 1'b1;
  end

  always_comb begin
    arrive     = {beat1, beat0};
    admit      = '0;
    admit_cnt  = '0;
    drop_now   = '0;
    dropping_d = dropping_q;
    owed_d     = owed_q;
    overflow_d = 1'b0;

    fifo_room = occ_t'(DEPTH) - ram_cnt_q - occ_t'(skid_cnt_q);
    skid_room = occ_t'(SKID + 1) - occ_t'(skid_cnt_q);

    // The last FIFO entry is kept for a closing beat. The skid queue drains
    // every cycle, so it needs no reserve, only space for every beat of the cycle.
    for (int unsigned i = 0; i < 2; i++) begin
      fifo_left  = fifo_room - occ_t'(admit_cnt);
      skid_left  = skid_room - occ_t'(admit_cnt);
      fits_close = (fifo_left != '0) && (skid_left != '0);
      fits_open  = (fifo_left > occ_t'(1)) && (skid_left > occ_t'((i == 0) && arrive[1].valid));

      if (arrive[i].valid) begin
        if (arrive[i].user[USER_SOS]) begin
          // a sector is decided on its first beat
          if (owed_d != '0 || !fits_close) begin
            dropping_d  = 1'b1;
            drop_now[i] = 1'b1;
            overflow_d  = 1'b1;
            if (owed_d != '1) begin
              owed_d = owed_d + OWED_W'(1'b1);
            end
          end else if (!fits_open && !arrive[i].last) begin
            dropping_d                      = 1'b1;
            overflow_d                      = 1'b1;
            admit[admit_cnt]                = arrive[i];
            admit[admit_cnt].last           = 1'b1;
            admit[admit_cnt].user[USER_ERR] = 1'b1;
            admit_cnt                       = admit_cnt + 2'd1;
          end else begin
            dropping_d       = 1'b0;
            admit[admit_cnt] = arrive[i];
            admit_cnt        = admit_cnt + 2'd1;
          end

        end else if (dropping_d) begin
          drop_now[i] = 1'b1;

        end else if (!fits_open && !arrive[i].last) begin
          // close early with the kept entry
          dropping_d                      = 1'b1;
          overflow_d                      = 1'b1;
          admit[admit_cnt]                = arrive[i];
          admit[admit_cnt].last           = 1'b1;
          admit[admit_cnt].user[USER_ERR] = 1'b1;
          admit_cnt                       = admit_cnt + 2'd1;

        end else begin
          admit[admit_cnt] = arrive[i];
          admit_cnt        = admit_cnt + 2'd1;
        end
      end
    end

    // owed marker of a lost sector
    if (owed_q != '0 && admit_cnt == '0 && fifo_room != '0) begin
      admit[0]  = marker;
      admit_cnt = 2'd1;
      owed_d    = owed_d - OWED_W'(1'b1);
    end
  end

  // ===========================================================================
  // Skid queue and FIFO write
  // ===========================================================================

  always_comb begin
    queue     = '0;
    queue_cnt = 3'(skid_cnt_q) + 3'(admit_cnt);
    for (int unsigned i = 0; i < SKID; i++) begin
      if (SKID_W'(i) < skid_cnt_q) begin
        queue[i] = skid_q[i];
      end
    end
    for (int unsigned i = 0; i < 2; i++) begin
      if (2'(i) < admit_cnt && 32'(skid_cnt_q) + i <= SKID) begin
        queue[32'(skid_cnt_q)+i] = admit[i];
      end
    end

    write      = queue_cnt != '0;
    skid_d     = queue[SKID:1];
    skid_cnt_d = write ? SKID_W'(queue_cnt - 3'd1) : '0;
  end

  // ===========================================================================
  // FIFO
  // ===========================================================================

  addr_t              waddr_q;
  addr_t              raddr_q;
  side_t [ DEPTH-1:0] side_mem_q;
  side_t              side_q;
  side_t              side_in;
  logic  [DATA_W-1:0] rdata;
  logic  [DATA_W-1:0] wdata;
  logic               tvalid_q;

  assign side_in   = {queue[0].keep, queue[0].user, queue[0].last};
  assign wdata     = unsigned'(DATA_W'(queue[0].data));
  assign read      = (ram_cnt_q != '0) && (!tvalid_q || m_axis_tready_i);
  assign ram_cnt_d = ram_cnt_q + occ_t'(write) - occ_t'(read);

  urn_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(DATA_W)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (write),
    .waddr_i(waddr_q),
    .wdata_i(wdata),
    .re_i   (read),
    .raddr_i(raddr_q),
    .rdata_o(rdata)
  );

  always_ff @(posedge clk_i) begin
    if (write) begin
      side_mem_q[waddr_q] <= side_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else if (read) begin
      side_q <= side_mem_q[raddr_q];
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  always_comb begin
    drop_cnt_d = drop_cnt_q + DROP_W'(drop_now[0]) + DROP_W'(drop_now[1])
                 - DROP_W'(drop_cnt_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q     <= '0;
      skid_cnt_q <= '0;
      ram_cnt_q  <= '0;
      waddr_q    <= '0;
      raddr_q    <= '0;
      tvalid_q   <= 1'b0;
      dropping_q <= 1'b1;
      owed_q     <= '0;
      drop_cnt_q <= '0;
      overflow_o <= 1'b0;
    end else begin
      skid_q     <= skid_d;
      skid_cnt_q <= skid_cnt_d;
      ram_cnt_q  <= ram_cnt_d;
      waddr_q    <= waddr_q + addr_t'(write);
      raddr_q    <= raddr_q + addr_t'(read);
      tvalid_q   <= read || (tvalid_q && !m_axis_tready_i);
      dropping_q <= dropping_d;
      owed_q     <= owed_d;
      drop_cnt_q <= drop_cnt_d;
      overflow_o <= overflow_d;
    end
  end

  // drop flag registered from the next count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_o <= 1'b0;
    end else begin
      drop_o <= drop_cnt_d != '0;
    end
  end

  // ===========================================================================
  // AXI4-Stream
  // ===========================================================================

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o  = rdata;

  assign {m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o} = side_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT_STABLE(a_axis_stable, m_axis_tvalid_o, m_axis_tready_i, {
                     m_axis_tdata_o, m_axis_tkeep_o, m_axis_tuser_o, m_axis_tlast_o})
  `URN_ASSERT_KNOWN(a_axis_valid_known, m_axis_tvalid_o)
  `URN_ASSERT_IMPLY(a_axis_known, m_axis_tvalid_o, !$isunknown({m_axis_tdata_o, m_axis_tkeep_o,
                                                                m_axis_tuser_o, m_axis_tlast_o}))
  `URN_ASSERT_IMPLY(a_no_write_full, write, ram_cnt_q < occ_t'(DEPTH))
  `URN_ASSERT_IMPLY(a_no_read_empty, read, ram_cnt_q != '0)
  `URN_ASSERT(a_occupancy, ram_cnt_q + occ_t'(skid_cnt_q) <= occ_t'(DEPTH))
  `URN_ASSERT(a_skid_range, skid_cnt_q <= SKID_W'(SKID))
  `URN_ASSERT(a_one_write, queue_cnt <= 3'(SKID + 1))
  `URN_ASSERT(a_admit_room, ram_cnt_q + occ_t'(skid_cnt_q) + occ_t'(admit_cnt) <= occ_t'(DEPTH))
  `URN_ASSERT_IMPLY(
    a_reserved_last,
    admit_cnt != '0 && ram_cnt_q + occ_t'(skid_cnt_q) + occ_t'(admit_cnt) == occ_t'(DEPTH),
    admit[admit_cnt-2'd1].last)
  `URN_ASSERT_IMPLY(a_owed_dropping, owed_q != '0, dropping_q)
  `URN_ASSERT_IMPLY(a_close_fits, beat0.valid && beat0.last && !beat0.user[USER_SOS] && !dropping_q,
                    fifo_room != '0)
  `URN_ASSERT_IMPLY(a_marker_alone, owed_q != '0 && admit_cnt != '0,
                    admit_cnt == 2'd1 && admit[0] == marker)
  `URN_ASSERT(a_owed_no_wrap, owed_q != '1)
  `URN_ASSERT(a_drop_no_wrap, drop_cnt_q != '1)
  `URN_ASSERT(a_drop_follows_count, drop_o == (drop_cnt_q != '0))
  `URN_ASSERT_IMPLY(a_keep_packed, m_axis_tvalid_o,
                    ((m_axis_tkeep_o + 8'd1) & m_axis_tkeep_o) == '0)

endmodule
