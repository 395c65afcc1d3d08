// =============================================================================
// urn_adapt.sv
// Port contract only, body pending
// =============================================================================

module urn_adapt
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  urn_sector_cfg_t                               cfg_i,
  input  coef_t          [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef_i,
  input  logic           [NUM_READERS-1:0]              mask_i,
  input  urn_baud_ctl_t                                 interp_ctl_i,
  input  interp_sample_t [NUM_READERS-1:0][LANES-1:0]   interp_i,
  input  logic           [NUM_READERS-1:0]              interp_erase_i,
  input  urn_comb_beat_t                                comb_i,
  input  urn_deep_dec_t                                 deep_i,
  input  urn_seq_state_e                                seq_state_i,
  output coef_t          [NUM_READERS-1:0][FIR_TAPS-1:0] coef_o,
  output tap_t           [TARGET_TAPS-1:0]              target_o,
  output urn_err_beat_t                                 err_o,
  output logic           [NUM_READERS-1:0]              coef_sat_o,
  output logic                                          target_sat_o
);

  assign coef_o = '0;
  assign target_o = '0;
  assign err_o = '0;
  assign coef_sat_o = '0;
  assign target_sat_o = '0;

endmodule
