// =============================================================================
// urn_tdmr2.sv
// Two-reader build, flat ports
// =============================================================================

module urn_tdmr2
  import urn_tdmr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // reader 0
  input logic [LANES*ADC_W-1:0] rdr0_sample_i,
  input logic                   rdr0_valid_i,
  input logic                   rdr0_overload_i,

  // reader 1
  input logic [LANES*ADC_W-1:0] rdr1_sample_i,
  input logic                   rdr1_valid_i,
  input logic                   rdr1_overload_i,

  // drive controller
  input logic              rd_gate_i,
  input logic              servo_gate_i,
  input logic [ZONE_W-1:0] zone_i,

  // APB4 slave
  input  logic        psel_i,
  input  logic        penable_i,
  input  logic        pwrite_i,
  input  logic [11:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [ 3:0] pstrb_i,
  input  logic [ 2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic        pready_o,
  output logic        pslverr_o,

  // AXI4-Stream master
  output logic        m_axis_tvalid_o,
  input  logic        m_axis_tready_i,
  output logic [63:0] m_axis_tdata_o,
  output logic [ 7:0] m_axis_tkeep_o,
  output logic [ 2:0] m_axis_tuser_o,
  output logic        m_axis_tlast_o,

  output logic irq_o
);

  localparam int unsigned NumReaders = 2;

  urn_adc_beat_t [NumReaders-1:0] adc;

  // reader ports
  assign adc[0].valid    = rdr0_valid_i;
  assign adc[0].overload = rdr0_overload_i;
  assign adc[0].sample   = rdr0_sample_i;

  assign adc[1].valid    = rdr1_valid_i;
  assign adc[1].overload = rdr1_overload_i;
  assign adc[1].sample   = rdr1_sample_i;

  urn_tdmr_core #(
    .NUM_READERS(NumReaders)
  ) u_core (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .adc_i          (adc),
    .rd_gate_i      (rd_gate_i),
    .servo_gate_i   (servo_gate_i),
    .zone_i         (zone_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .irq_o          (irq_o)
  );

endmodule
