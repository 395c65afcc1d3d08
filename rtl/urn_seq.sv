// =============================================================================
// urn_seq.sv
// Port contract only, body pending
// =============================================================================

module urn_seq
  import urn_tdmr_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  urn_sector_cfg_t cfg_i,
  input  urn_comb_beat_t  comb_i,
  input  urn_deep_dec_t   deep_i,
  input  logic            any_reader_i,
  output urn_out_beat_t   out_o,
  output urn_seq_state_e  state_o,
  output logic            sync_found_o,
  output logic            sector_done_o,
  output logic            abort_o,
  output logic            servo_o,
  output logic            no_sync_o
);

  assign out_o = '0;
  assign state_o = SEQ_IDLE;
  assign sync_found_o = '0;
  assign sector_done_o = '0;
  assign abort_o = '0;
  assign servo_o = '0;
  assign no_sync_o = '0;

endmodule
