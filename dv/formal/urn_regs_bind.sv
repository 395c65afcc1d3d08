// =============================================================================
// urn_regs_bind.sv
// Binds the register block and zone table properties
// =============================================================================

bind urn_regs urn_regs_props u_props (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .psel_i       (psel_i),
  .penable_i    (penable_i),
  .pwrite_i     (pwrite_i),
  .paddr_i      (paddr_i),
  .pwdata_i     (pwdata_i),
  .pstrb_i      (pstrb_i),
  .pready_o     (pready_o),
  .start_i      (start_i),
  .sos_i        (sos_i),
  .enable_o     (enable_o),
  .zone_ready_o (zone_ready_o),
  .commit       (commit),
  .commit_copy_q(commit_copy_q),
  .burst_busy   (burst_busy),
  .burst_last   (burst_last),
  .discard      (discard),
  .stage_mask   (stage_mask),
  .copy_valid   (copy_valid)
);

bind urn_zone urn_zone_props u_props (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .burst_q         (burst_q),
  .restart         (restart),
  .fill_rd         (fill_rd),
  .fill_last       (fill_last),
  .fill_busy_q     (fill_busy_q),
  .fill_pend_q     (fill_pend_q),
  .copy_valid_q    (copy_valid_q),
  .copy_committed_q(copy_committed_q),
  .committed_q     (committed_q),
  .tag_q           (tag_q),
  .ram_req         (ram_req),
  .ram_we          (ram_we),
  .ram_addr        (ram_addr),
  .apb_rd_i        (apb_rd_i),
  .apb_rd_grant_o  (apb_rd_grant_o),
  .req_word_q      (req_word_q)
);
