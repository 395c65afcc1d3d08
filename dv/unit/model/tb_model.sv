// =============================================================================
// tb_model.sv
// Runs the reference model smoke test under the simulator
// =============================================================================

module tb_model;

  import "DPI-C" function int urn_model_smoke(int verbose);

  initial begin
    int errors;
    errors = urn_model_smoke(0);
    if (errors != 0) begin
      $display("FAIL model smoke, %0d errors", errors);
      $error("model smoke failed");
    end else begin
      $display("PASS model smoke");
    end
    $finish;
  end

endmodule
