// =============================================================================
// urn_interp.sv
// Port contract only, body pending
// =============================================================================

module urn_interp
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  urn_win_t       [NUM_READERS-1:0]              win_i,
  input  urn_mark_t                                     mark_i,
  input  urn_nco_beat_t                                 nco_i,
  output urn_baud_ctl_t                                 ctl_o,
  output interp_sample_t [NUM_READERS-1:0][LANES-1:0]   sample_o,
  output logic           [NUM_READERS-1:0]              erase_o
);

  assign ctl_o = '0;
  assign sample_o = '0;
  assign erase_o = '0;

endmodule
