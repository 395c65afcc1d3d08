// =============================================================================
// urn_align.sv
// Port contract only, body pending
// =============================================================================

module urn_align
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  urn_adc_beat_t [NUM_READERS-1:0]             adc_i,
  input  urn_mark_t                                   mark_i,
  input  urn_sector_cfg_t                             cfg_i,
  input  logic          [NUM_READERS-1:0]             ta_i,
  input  logic          [NUM_READERS-1:0]             mask_i,
  input  comb_sample_t  [NUM_READERS-1:0][LANES-1:0]  branch_i,
  input  urn_err_beat_t                               err_i,
  input  urn_deep_dec_t                               deep_i,
  output ofs_t          [NUM_READERS-1:0]             ofs_o,
  output logic                                        acq_load_o,
  output phase_t                                      acq_phase_o,
  output period_t                                     acq_period_o
);

  assign ofs_o = '0;
  assign acq_load_o = '0;
  assign acq_phase_o = '0;
  assign acq_period_o = '0;

endmodule
