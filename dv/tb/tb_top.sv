// =============================================================================
// tb_top.sv
// Top-level testbench of both builds
// =============================================================================

`timescale 1ns / 1ps

module tb_top;

  import urn_tdmr_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;
  import urn_tests_trk_pkg::*;
  import urn_tests_rel_pkg::*;
  import urn_tests_ref_pkg::*;
  import urn_tests_qual_pkg::*;
  import urn_tests_gain_pkg::*;
  import urn_tests_lock_pkg::*;
  import urn_tests_era_pkg::*;

`ifdef URN_TDMR2
  localparam int NumReaders = 2;
`else
  localparam int NumReaders = 3;
`endif

  localparam realtime HalfPeriod = 0.8695ns;

  // ===========================================================================
  // Clock and ports
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic [LANES*ADC_W-1:0] rdr_sample[MaxReaders];
  logic                   rdr_valid[MaxReaders];
  logic                   rdr_overload[MaxReaders];
  logic                   rd_gate;
  logic                   servo_gate;
  logic [     ZONE_W-1:0] zone;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           11:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   tvalid;
  logic                   tready;
  logic [           63:0] tdata;
  logic [            7:0] tkeep;
  logic [            2:0] tuser;
  logic                   tlast;
  logic                   irq;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

`ifdef URN_TDMR2
  urn_tdmr2 u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rdr0_sample_i  (rdr_sample[0]),
      .rdr0_valid_i   (rdr_valid[0]),
      .rdr0_overload_i(rdr_overload[0]),
      .rdr1_sample_i  (rdr_sample[1]),
      .rdr1_valid_i   (rdr_valid[1]),
      .rdr1_overload_i(rdr_overload[1]),
      .rd_gate_i      (rd_gate),
      .servo_gate_i   (servo_gate),
      .zone_i         (zone),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );
`else
  urn_tdmr3 u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rdr0_sample_i  (rdr_sample[0]),
      .rdr0_valid_i   (rdr_valid[0]),
      .rdr0_overload_i(rdr_overload[0]),
      .rdr1_sample_i  (rdr_sample[1]),
      .rdr1_valid_i   (rdr_valid[1]),
      .rdr1_overload_i(rdr_overload[1]),
      .rdr2_sample_i  (rdr_sample[2]),
      .rdr2_valid_i   (rdr_valid[2]),
      .rdr2_overload_i(rdr_overload[2]),
      .rd_gate_i      (rd_gate),
      .servo_gate_i   (servo_gate),
      .zone_i         (zone),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast),
      .irq_o          (irq)
  );
`endif

  // ===========================================================================
  // Environment step on every rising edge
  // ===========================================================================

  urn_env  env;
  urn_test test;

  always @(posedge clk) begin
    if (env != null) begin
      env.rst_n   = rst_n;
      env.pready  = pready;
      env.prdata  = prdata;
      env.pslverr = pslverr;
      env.tvalid  = tvalid;
      env.tdata   = tdata;
      env.tkeep   = tkeep;
      env.tuser   = tuser;
      env.tlast   = tlast;
      env.irq     = irq;
      env.edge_step();

      for (int r = 0; r < MaxReaders; r++) begin
        rdr_sample[r]   <= env.rdr_sample[r];
        rdr_valid[r]    <= env.rdr_valid[r];
        rdr_overload[r] <= env.rdr_overload[r];
      end
      rd_gate    <= env.rd_gate;
      servo_gate <= env.servo_gate;
      zone       <= env.zone;
      tready     <= env.tready;
      psel       <= env.apb.psel;
      penable    <= env.apb.penable;
      pwrite     <= env.apb.pwrite;
      paddr      <= env.apb.paddr;
      pwdata     <= env.apb.pwdata;
      pstrb      <= env.apb.pstrb;
      pprot      <= env.apb.pprot;
      if (!env.rst_async) begin
        rst_n <= env.rst_n_next;
      end
      ->env.tick;
    end
  end

  // Reset edges off the clock edge: the block resets at once, and the model
  // follows on the next edge, on which the testbench sees rst_n low.
  always @(posedge clk) begin
    if (env != null && env.rst_async && env.rst_n_next !== rst_n) begin
      #(env.rst_skew);
      rst_n = env.rst_n_next;
    end
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    string name;
    int    seed;
    if (!$value$plusargs("URN_TEST=%s", name)) begin
      name = "smoke";
    end
    if (!$value$plusargs("URN_SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    pprot = 3'b000;
    rst_n = 1'b0;
    for (int r = 0; r < MaxReaders; r++) begin
      rdr_sample[r]   = '0;
      rdr_valid[r]    = 1'b0;
      rdr_overload[r] = 1'b0;
    end
    rd_gate    = 1'b0;
    servo_gate = 1'b0;
    zone       = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    tready     = 1'b1;

    env        = new(name, seed, NumReaders);
    test       = urn_test_create(name, env);
    if (test == null) begin
      test = urn_rdr_test_create(name, env);
    end
    if (test == null) begin
      test = urn_trk_test_create(name, env);
    end
    if (test == null) begin
      test = urn_rel_test_create(name, env);
    end
    if (test == null) begin
      test = urn_ref_test_create(name, env);
    end
    if (test == null) begin
      test = urn_qual_test_create(name, env);
    end
    if (test == null) begin
      test = urn_gain_test_create(name, env);
    end
    if (test == null) begin
      test = urn_lock_test_create(name, env);
    end
    if (test == null) begin
      test = urn_era_test_create(name, env);
    end
    if (test == null) begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test %s", name);
    end
    test.run();
    test.finish();
    if (env.log.errors == 0) begin
      $display("PASS %s urn_tdmr%0d seed %0d cycles %0d", name, NumReaders, seed, env.cycle);
    end else begin
      $display("FAIL %s urn_tdmr%0d seed %0d: %0d errors", name, NumReaders, seed, env.log.errors);
      $fatal(1, "test %s failed", name);
    end
    $finish;
  end

endmodule
