// =============================================================================
// urn_inreg.sv
// Port contract only, body pending
// =============================================================================

module urn_inreg
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  urn_adc_beat_t [NUM_READERS-1:0] adc_i,
  input  logic                            rd_gate_i,
  input  logic                            servo_gate_i,
  input  logic                            enable_i,
  input  logic                            zone_ready_i,
  output urn_adc_beat_t [NUM_READERS-1:0] adc_o,
  output urn_mark_t                       mark_o,
  output logic                            zone_late_o
);

  assign adc_o = '0;
  assign mark_o = '0;
  assign zone_late_o = '0;

endmodule
