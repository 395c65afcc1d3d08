// =============================================================================
// urn_inreg_bind.sv
// Binds the input register properties
// =============================================================================

bind urn_inreg urn_inreg_props u_props (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .rd_gate_i   (rd_gate_i),
  .servo_gate_i(servo_gate_i),
  .enable_i    (enable_i),
  .zone_ready_i(zone_ready_i),
  .mark_o      (mark_o),
  .start_o     (start_o),
  .zone_late_o (zone_late_o)
);
