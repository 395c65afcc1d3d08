// =============================================================================
// urn_mon.sv
// Port contract only, body pending
// =============================================================================

module urn_mon
  import urn_tdmr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_sector_cfg_t cfg_i,
  input  urn_err_beat_t   err_i,
  output urn_mon_result_t result_o
);

  assign result_o = '0;

endmodule
