// =============================================================================
// urn_timing.sv
// Port contract only, body pending
// =============================================================================

module urn_timing
  import urn_tdmr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_mark_t       mark_i,
  input  urn_sector_cfg_t cfg_i,
  input  urn_comb_beat_t  comb_i,
  input  urn_fast_dec_t   fast_i,
  input  logic            acq_load_i,
  input  phase_t          acq_phase_i,
  input  period_t         acq_period_i,
  output urn_nco_beat_t   nco_o
);

  assign nco_o = '0;

endmodule
