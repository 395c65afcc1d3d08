// =============================================================================
// urn_regs.sv
// Port contract only, body pending
// =============================================================================

module urn_regs
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          psel_i,
  input  logic                                          penable_i,
  input  logic                                          pwrite_i,
  input  logic           [11:0]                         paddr_i,
  input  logic           [31:0]                         pwdata_i,
  input  logic           [3:0]                          pstrb_i,
  input  logic           [2:0]                          pprot_i,
  output logic           [31:0]                         prdata_o,
  output logic                                          pready_o,
  output logic                                          pslverr_o,
  input  logic           [ZONE_W-1:0]                   zone_i,
  input  logic                                          rd_gate_i,
  input  logic                                          sos_i,
  input  urn_event_t                                    events_i,
  input  urn_seq_state_e                                seq_state_i,
  input  urn_mon_result_t                               mon_i,
  input  coef_t          [NUM_READERS-1:0][FIR_TAPS-1:0] coef_i,
  input  tap_t           [TARGET_TAPS-1:0]              target_i,
  output urn_sector_cfg_t                               sector_cfg_o,
  output logic                                          enable_o,
  output logic                                          zone_ready_o,
  output logic           [NUM_READERS-1:0]              reader_mask_o,
  output coef_t          [NUM_READERS-1:0][FIR_TAPS-1:0] preset_coef_o,
  output logic                                          irq_o
);

  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign sector_cfg_o = '0;
  assign enable_o = '0;
  assign zone_ready_o = '0;
  assign reader_mask_o = '0;
  assign preset_coef_o = '0;
  assign irq_o = '0;

endmodule
