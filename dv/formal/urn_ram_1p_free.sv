// =============================================================================
// urn_ram_1p_free.sv
// Table RAM stand-in with free read data for proofs
// =============================================================================

// The zone proofs are about which words are read and when, never about the
// stored values, so read data is left undriven and the proof script makes it
// a free input.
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

  logic unused;
  logic [WIDTH-1:0] free_data;

  assign unused  = ^{clk_i, req_i, we_i, addr_i, wdata_i};
  assign rdata_o = free_data;

endmodule
