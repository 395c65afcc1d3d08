// =============================================================================
// urn_fe.sv
// Port contract only, body pending
// =============================================================================

module urn_fe
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned READER = 0
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_adc_beat_t   adc_i,
  input  urn_mark_t       mark_i,
  input  urn_sector_cfg_t cfg_i,
  input  logic            mask_i,
  output urn_fe_beat_t    fe_o,
  output urn_mark_t       mark_o,
  output logic            ta_o,
  output logic            ta_start_o,
  output logic            dead_o
);

  assign fe_o = '0;
  assign mark_o = '0;
  assign ta_o = '0;
  assign ta_start_o = '0;
  assign dead_o = '0;

endmodule
