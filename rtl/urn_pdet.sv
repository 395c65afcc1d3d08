// =============================================================================
// urn_pdet.sv
// Port contract only, body pending
// =============================================================================

module urn_pdet
  import urn_tdmr_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  urn_sector_cfg_t              cfg_i,
  input  urn_comb_beat_t               comb_i,
  input  tap_t [TARGET_TAPS-1:0]       target_i,
  output urn_fast_dec_t                fast_o,
  output urn_deep_dec_t                deep_o
);

  assign fast_o = '0;
  assign deep_o = '0;

endmodule
