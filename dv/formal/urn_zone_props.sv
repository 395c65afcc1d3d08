// =============================================================================
// urn_zone_props.sv
// Prefetch and commit burst properties, bound into urn_zone
// =============================================================================

module urn_zone_props
  import urn_tdmr_pkg::*;
#(
  localparam int unsigned WORD_W = $clog2(ZONE_WORDS),
  localparam int unsigned ADDR_W = ZONE_W + WORD_W
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              burst_q,
  input logic              restart,
  input logic              fill_rd,
  input logic              fill_last,
  input logic              fill_busy_q,
  input logic              fill_pend_q,
  input logic              copy_valid_q,
  input logic              copy_committed_q,
  input logic [ZONES-1:0]  committed_q,
  input logic [ZONE_W-1:0] tag_q,
  input logic              ram_req,
  input logic              ram_we,
  input logic [ADDR_W-1:0] ram_addr,
  input logic              apb_rd_i,
  input logic              apb_rd_grant_o,
  input logic [WORD_W:0]   req_word_q
);

  `include "urn_assert.svh"

  // ===========================================================================
  // Fill history since the last restart
  // ===========================================================================

  logic [WORD_W:0] reads_q;
  logic            dirty_q;
  logic            fill_rd_q;
  logic            entry_write;

  // a table write into the entry being fetched
  assign entry_write = ram_req && ram_we && (ram_addr[ADDR_W-1:WORD_W] == tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      dirty_q   <= 1'b0;
      fill_rd_q <= 1'b0;
    end else begin
      fill_rd_q <= fill_rd;
      if (restart) begin
        reads_q <= '0;
        dirty_q <= 1'b0;
      end else begin
        if (fill_rd) begin
          reads_q <= reads_q + 1'b1;
        end
        if (fill_busy_q && entry_write) begin
          dirty_q <= 1'b1;
        end
      end
    end
  end

  // entries written by a commit burst since reset
  logic [ZONES-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (ram_req && ram_we) begin
      written_q[ram_addr[ADDR_W-1:WORD_W]] <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic p_no_read_in_burst;
  logic p_burst_writes;
  logic p_fill_address;
  logic p_fill_whole;
  logic p_fill_clean;
  logic p_copy_from_fill;
  logic p_copy_frozen;
  logic p_flag_current;
  logic p_flag_written;
  logic p_fill_steady;
  logic p_grant_free;

  assign p_no_read_in_burst = !(fill_rd && burst_q);
  assign p_burst_writes = !burst_q || !ram_req || ram_we;
  assign p_fill_address     = !fill_rd || (ram_req && !ram_we
                                           && (ram_addr == {tag_q, reads_q[WORD_W-1:0]})
                                           && !reads_q[WORD_W]);
  assign p_fill_whole = !(fill_last && !restart) || (reads_q == (WORD_W + 1)'(ZONE_WORDS));
  assign p_fill_clean = !(fill_last && !restart) || !dirty_q;
  assign p_copy_from_fill = fill_pend_q == fill_rd_q;
  assign p_copy_frozen = !copy_valid_q || !fill_pend_q;
  assign p_flag_current = !copy_valid_q || (copy_committed_q == committed_q[tag_q]);
  assign p_flag_written = (committed_q & ~written_q) == '0;
  // the prefetch reads every cycle it can, whatever APB asks for
  assign p_fill_steady = !(fill_busy_q && !req_word_q[WORD_W] && !burst_q && !restart) || fill_rd;
  assign p_grant_free  = !apb_rd_grant_o || (apb_rd_i && !fill_rd && !burst_q && ram_req
                                             && !ram_we);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_no_read_in_burst : assert (p_no_read_in_burst);
      f_burst_writes : assert (p_burst_writes);
      f_fill_address : assert (p_fill_address);
      f_fill_whole : assert (p_fill_whole);
      f_fill_clean : assert (p_fill_clean);
      f_copy_from_fill : assert (p_copy_from_fill);
      f_copy_frozen : assert (p_copy_frozen);
      f_flag_current : assert (p_flag_current);
      f_flag_written : assert (p_flag_written);
      f_fill_steady : assert (p_fill_steady);
      f_grant_free : assert (p_grant_free);
    end
  end
`else
  `URN_ASSERT(s_no_read_in_burst, burst_q |-> !fill_rd)
  `URN_ASSERT(s_burst_writes, burst_q && ram_req |-> ram_we)
  `URN_ASSERT_IMPLY(
    s_fill_address, fill_rd,
    ram_req && !ram_we && ram_addr == {tag_q, reads_q[WORD_W-1:0]} && !reads_q[WORD_W])
  `URN_ASSERT_IMPLY(s_fill_whole, fill_last && !restart, reads_q == (WORD_W + 1)'(ZONE_WORDS))
  `URN_ASSERT_IMPLY(s_fill_clean, fill_last && !restart, !dirty_q)
  `URN_ASSERT(s_copy_from_fill, fill_pend_q == fill_rd_q)
  `URN_ASSERT_IMPLY(s_copy_frozen, copy_valid_q, !fill_pend_q)
  `URN_ASSERT_IMPLY(s_flag_current, copy_valid_q, copy_committed_q == committed_q[tag_q])
  `URN_ASSERT(s_flag_written, (committed_q & ~written_q) == '0)
  `URN_ASSERT(s_fill_steady, p_fill_steady)
  `URN_ASSERT(s_grant_free, p_grant_free)
`endif

endmodule
