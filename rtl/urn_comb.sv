// =============================================================================
// urn_comb.sv
// Port contract only, body pending
// =============================================================================

module urn_comb
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  urn_sector_cfg_t                               cfg_i,
  input  urn_baud_ctl_t                                 ctl_i,
  input  interp_sample_t [NUM_READERS-1:0][LANES-1:0]   sample_i,
  input  logic           [NUM_READERS-1:0]              erase_i,
  input  logic           [NUM_READERS-1:0]              mask_i,
  input  coef_t          [NUM_READERS-1:0][FIR_TAPS-1:0] coef_i,
  output urn_comb_beat_t                                comb_o,
  output comb_sample_t   [NUM_READERS-1:0][LANES-1:0]   branch_o,
  output logic                                          sat_o
);

  assign comb_o = '0;
  assign branch_o = '0;
  assign sat_o = '0;

endmodule
