// =============================================================================
// urn_ram_1r1w.sv
// One-read one-write RAM wrapper, macro or flops
// =============================================================================

module urn_ram_1r1w #(
  parameter  int unsigned DEPTH  = 128,
  parameter  int unsigned WIDTH  = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // Read data is valid on the cycle after the read and holds until the next read.
  // A read of the address written in the same cycle returns the old data.

  if (DEPTH == 128 && WIDTH == 64) begin : g_regfile

    fakeregfile_128x64 u_macro (
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in ({WIDTH{1'b1}}),
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o)
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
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
