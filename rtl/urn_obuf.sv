// =============================================================================
// urn_obuf.sv
// Port contract only, body pending
// =============================================================================

module urn_obuf
  import urn_tdmr_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  urn_out_beat_t out_i,
  output logic          m_axis_tvalid_o,
  input  logic          m_axis_tready_i,
  output logic [63:0]   m_axis_tdata_o,
  output logic [7:0]    m_axis_tkeep_o,
  output logic [2:0]    m_axis_tuser_o,
  output logic          m_axis_tlast_o,
  output logic          overflow_o,
  output logic          drop_o
);

  assign m_axis_tvalid_o = '0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tkeep_o = '0;
  assign m_axis_tuser_o = '0;
  assign m_axis_tlast_o = '0;
  assign overflow_o = '0;
  assign drop_o = '0;

endmodule
