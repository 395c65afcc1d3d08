// =============================================================================
// urn_obuf_bind.sv
// Binds the output buffer properties
// =============================================================================

// The proof runs at a depth that maps the FIFO to flops, simulation uses the macro.
`ifdef FORMAL
`define URN_OBUF_DATA_MEM u_ram.g_flops.mem_q
`else
`define URN_OBUF_DATA_MEM u_ram.g_regfile.u_macro.mem
`endif

bind urn_obuf urn_obuf_props #(
  .DEPTH(DEPTH),
  .SKID (SKID)
) u_props (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .out_i          (out_i),
  .admit          (admit),
  .admit_cnt      (admit_cnt),
  .skid_cnt_q     (skid_cnt_q),
  .ram_cnt_q      (ram_cnt_q),
  .waddr_q        (waddr_q),
  .raddr_q        (raddr_q),
  .write          (write),
  .read           (read),
  .m_axis_tvalid_o(m_axis_tvalid_o),
  .m_axis_tready_i(m_axis_tready_i),
  .m_axis_tdata_o (m_axis_tdata_o),
  .m_axis_tkeep_o (m_axis_tkeep_o),
  .m_axis_tuser_o (m_axis_tuser_o),
  .m_axis_tlast_o (m_axis_tlast_o),
  .skid_q         (skid_q),
  .side_mem_q     (side_mem_q),
  .data_mem_q     (`URN_OBUF_DATA_MEM)
);
