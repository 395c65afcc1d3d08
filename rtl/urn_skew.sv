// =============================================================================
// urn_skew.sv
// Port contract only, body pending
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

  assign win_o = '0;

endmodule
