// =============================================================================
// urn_gls_check.sv
// Known control outputs after reset, gate level
// =============================================================================

module urn_gls_check (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       tvalid_i,
  input logic       tlast_i,
  input logic [2:0] tuser_i,
  input logic       pready_i,
  input logic       pslverr_i,
  input logic       irq_i
);

  int unsigned checked;
  int unsigned unknown;
  bit          released;

  // every edge after the first release of reset
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      released = 1'b1;
    end
    if (released) begin
      checked++;
      if ($isunknown({tvalid_i, tlast_i, tuser_i, pready_i, pslverr_i, irq_i})) begin
        unknown++;
        if (unknown <= 10) begin
          $error("control output unknown at %0t: tvalid %b tlast %b tuser %b pready %b pslverr %b irq %b",
                 $time, tvalid_i, tlast_i, tuser_i, pready_i, pslverr_i, irq_i);
        end
      end
    end
  end

  final begin
    if (checked == 0) begin
      $display("FAIL gate level: reset never released");
    end else if (unknown == 0) begin
      $display("PASS gate level: control outputs known on %0d edges after reset", checked);
    end else begin
      $display("FAIL gate level: control outputs unknown on %0d of %0d edges", unknown, checked);
    end
  end

endmodule

bind tb_top urn_gls_check u_gls_check (
  .clk_i    (clk),
  .rst_ni   (rst_n),
  .tvalid_i (tvalid),
  .tlast_i  (tlast),
  .tuser_i  (tuser),
  .pready_i (pready),
  .pslverr_i(pslverr),
  .irq_i    (irq)
);
