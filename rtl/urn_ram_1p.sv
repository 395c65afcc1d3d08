// =============================================================================
// urn_ram_1p.sv
// Single-port RAM wrapper, macro or flops
// =============================================================================

module urn_ram_1p #(
  parameter  int unsigned DEPTH  = 512,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // Read data is valid on the cycle after the request and holds until the next read.

  if (DEPTH == 512 && WIDTH == 32) begin : g_zone

    // two fakeram7_256x32 stacked on the top address bit
    logic [ 1:0] bank_ce;
    logic [31:0] bank_rd    [2];
    logic        bank_sel_q;

    assign bank_ce[0] = req_i && !addr_i[8];
    assign bank_ce[1] = req_i && addr_i[8];

    for (genvar b = 0; b < 2; b++) begin : g_bank
      fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (bank_ce[b]),
        .we_in  (we_i),
        .addr_in(addr_i[7:0]),
        .wd_in  (wdata_i),
        .rd_out (bank_rd[b])
      );
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        bank_sel_q <= addr_i[8];
      end
    end

    assign rdata_o = bank_rd[bank_sel_q];

  end else if (DEPTH == 2048 && WIDTH == 156) begin : g_capture

    // four fakeram7_2048x39 side by side
    for (genvar b = 0; b < 4; b++) begin : g_part
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[b*39+:39]),
        .rd_out (rdata_o[b*39+:39])
      );
    end

  end else begin : g_flops

    // small arrays stay in flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

`ifndef SYNTHESIS
    initial begin
      assert (DEPTH * WIDTH <= 4096)
      else $error("%m: %0d x %0d has no macro mapping", DEPTH, WIDTH);
    end
`endif

  end

endmodule
