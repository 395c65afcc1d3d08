// =============================================================================
// tb_mon_cap.sv
// Capture buffer control, records and readback test
// =============================================================================

`timescale 1ns / 1ps

module tb_mon_cap;

  import urn_tdmr_pkg::*;

  localparam int unsigned Readers      = 3;
  localparam int unsigned SmallReaders = 2;
  localparam int unsigned MaxErrors    = 20;
  localparam int unsigned MaxCycles    = 400000;
  localparam int unsigned Depth        = 2048;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  urn_adc_beat_t   [Readers-1:0]    adc;
  logic                             rd_gate;
  logic                             servo_gate;
  urn_err_beat_t                    err;
  urn_deep_dec_t                    deep;
  urn_cap_ctl_t                     ctl;
  urn_cap_status_t                  status;
  logic            [CAP_W-1:0]      rdata;
  urn_cap_status_t                  small_status;
  logic            [CAP_W-1:0]      small_rdata;

  initial clk = 1'b0;
  always #1 clk = !clk;

  urn_mon_cap #(
    .NUM_READERS (Readers)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .adc_i        (adc),
    .rd_gate_i    (rd_gate),
    .servo_gate_i (servo_gate),
    .err_i        (err),
    .deep_i       (deep),
    .ctl_i        (ctl),
    .status_o     (status),
    .rdata_o      (rdata)
  );

  urn_mon_cap #(
    .NUM_READERS (SmallReaders)
  ) dut_small (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .adc_i        (adc[SmallReaders-1:0]),
    .rd_gate_i    (rd_gate),
    .servo_gate_i (servo_gate),
    .err_i        (err),
    .deep_i       (deep),
    .ctl_i        (ctl),
    .status_o     (small_status),
    .rdata_o      (small_rdata)
  );

  // ===========================================================================
  // Errors and watchdog
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned reads  = 0;
  int unsigned cycle  = 0;
  string       phase  = "init";


  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= MaxErrors) begin
        $error("[%s] cycle %0d: %s", phase, cycle, what);
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL tb_mon_cap: watchdog after %0d cycles in %s", cycle, phase);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Records, written from the monitor section
  // ===========================================================================

  // input record of one build from the beat leaving the input registers
  function automatic logic [CAP_W-1:0] input_record(input urn_adc_beat_t [Readers-1:0] beat,
                                                    input logic gate, input logic servo,
                                                    input int readers);
    logic [CAP_W-1:0] rec;
    rec = '0;
    for (int r = 0; r < readers; r++) begin
      for (int k = 0; k < LANES; k++) begin
        rec[50 * r + 6 * k +: 6] = beat[r].sample[k];
      end
      rec[50 * r + 48] = beat[r].overload;
      rec[50 * r + 49] = beat[r].valid;
    end
    rec[150] = gate;
    rec[151] = servo;
    return rec;
  endfunction

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic logic [CAP_W-1:0] output_record(input urn_err_beat_t beat,
                                                     input logic [LANES-1:0] bits,
                                                     input int shift);
    logic [CAP_W-1:0] rec;
    int               n;
    int               s;
    int               e;
    rec = '0;
    n   = int'(beat.ctl.n);
    for (int k = 0; k < LANES; k++) begin
      if (k < n) begin
        s = int'(beat.sample[k]);
        e = int'(beat.err[k]);
        rec[10 * k +: 10]     = 10'(s >>> 2);
        rec[80 + 6 * k +: 6]  = 6'(clamp(e >>> shift, -32, 31));
        rec[128 + k]          = bits[k];
        rec[136 + k]          = beat.erase[k];
      end
    end
    rec[147:144] = beat.ctl.n;
    rec[148]     = beat.ctl.mark.servo;
    rec[149]     = beat.ctl.mark.eos_servo;
    rec[150]     = beat.ctl.mark.eos;
    rec[151]     = beat.ctl.mark.sos;
    rec[152]     = beat.ctl.mark.in_sector;
    return rec;
  endfunction

  // ===========================================================================
  // Capture model: beats, events and commands by cycle
  // ===========================================================================

  typedef struct {
    urn_cap_state_e state;
    urn_cap_cfg_t   cfg;
    int             next;      // address of the next beat
    int             count;
    bit             wrapped;
  } cap_model_t;

  cap_model_t       model;
  logic [CAP_W-1:0] mem       [2][Depth];
  bit               mem_known [Depth];
  logic [CAP_W-1:0] beat_in   [2];   // beat of the cycle before, per build
  logic [CAP_W-1:0] beat_out;
  logic [CAP_W-1:0] beat_rec  [2];
  logic             gate_q;
  logic             servo_q;
  logic [LANES-1:0] deep_q;
  bit               read_pending;
  int               read_addr;
  int               starts;
  int               watch_addr = -1;
  int               watch_reads;
  int               stops;
  int               wraps;

  function automatic void model_reset();
    model.state   = CAP_IDLE;
    model.cfg     = '0;
    model.next    = 0;
    model.count   = 0;
    model.wrapped = 1'b0;
    read_pending  = 1'b0;
  endfunction

  function automatic bit event_on(input logic [EVENT_W-1:0] events, input logic [4:0] sel);
    return (int'(sel) < EVENT_W) && events[sel];
  endfunction

  function automatic void store();
    for (int b = 0; b < 2; b++) begin
      mem[b][model.next] = beat_rec[b];
    end
    mem_known[model.next] = 1'b1;
    if (model.count == Depth) begin
      model.wrapped = 1'b1;
      wraps++;
    end else begin
      model.count++;
    end
    model.next = (model.next + 1) % Depth;
  endfunction

  // One step per clock edge. The events on ctl belong to the cycle before, as
  // does the beat that is stored on this edge.
  function automatic void model_step();
    bit start_cond;
    bit stop_cond;
    if (ctl.arm) begin
      model.state   = CAP_ARMED;
      model.cfg     = ctl.cfg;
      model.next    = 0;
      model.count   = 0;
      model.wrapped = 1'b0;
    end else if (model.state == CAP_ARMED) begin
      start_cond = !model.cfg.start_en || event_on(ctl.events, model.cfg.start_sel);
      if (start_cond) begin
        store();
        starts++;
        model.state = ctl.stop ? CAP_STOPPED : CAP_RUNNING;
      end else if (ctl.stop) begin
        model.state = CAP_STOPPED;
      end
    end else if (model.state == CAP_RUNNING) begin
      stop_cond = model.cfg.stop_en && event_on(ctl.events, model.cfg.stop_sel);
      store();
      if (stop_cond || ctl.stop || (!model.cfg.wrap && model.count == Depth)) begin
        model.state = CAP_STOPPED;
        stops++;
      end
    end
  endfunction

  function automatic void check_status(input urn_cap_status_t got, input string build);
    check(got.state == model.state,
          $sformatf("%s state %0d, expected %0d", build, got.state, model.state));
    check(int'(got.count) == model.count,
          $sformatf("%s count %0d, expected %0d", build, got.count, model.count));
    check(got.wrapped == model.wrapped, $sformatf("%s wrapped %0d", build, got.wrapped));
    check(int'(got.oldest) == (model.wrapped ? model.next : 0),
          $sformatf("%s oldest %0d, expected %0d", build, got.oldest,
                    model.wrapped ? model.next : 0));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      gate_q  = 1'b0;
      servo_q = 1'b0;
      deep_q  = '0;
    end else begin
      read_pending = ctl.rd;
      read_addr    = int'(ctl.rd_addr);
      if (ctl.rd) begin
        check(model.state == CAP_IDLE || model.state == CAP_STOPPED,
              "testbench reads only when the capture is free");
      end

      // beat of the cycle before this edge is stored by this edge
      beat_rec[0] = model.cfg.source ? beat_out : beat_in[0];
      beat_rec[1] = model.cfg.source ? beat_out : beat_in[1];
      model_step();

      // beat of the cycle ending now, stored on the next edge at the earliest
      beat_in[0] = input_record(adc, gate_q, servo_q, Readers);
      beat_in[1] = input_record(adc, gate_q, servo_q, SmallReaders);
      beat_out   = output_record(err, deep_q, int'(model.cfg.err_shift));
      gate_q     = rd_gate;
      servo_q    = servo_gate;
      deep_q     = deep.bits;
    end
  end

  // status and read data leave registers, so they are compared after each edge
  always @(negedge clk) begin
    if (rst_n) begin
      check_status(status, "three readers");
      check_status(small_status, "two readers");
      if (read_pending && mem_known[read_addr]) begin
        check(rdata === mem[0][read_addr], $sformatf("read of beat %0d", read_addr));
        check(small_rdata === mem[1][read_addr],
              $sformatf("two-reader read of beat %0d", read_addr));
        reads++;
        if (read_addr == watch_addr) begin
          watch_reads++;
        end
      end
      read_pending = 1'b0;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int                 event_rate  = 64;
  logic [EVENT_W-1:0] event_allow = '1;
  bit                 quiet       = 1'b1;

  // beats, gates and decisions change every cycle, and stay zero around reset
  always @(negedge clk) begin
    for (int r = 0; r < Readers; r++) begin
      adc[r] = urn_adc_beat_t'($bits(urn_adc_beat_t)'({$urandom, $urandom}));
    end
    rd_gate    = 1'($urandom);
    servo_gate = 1'($urandom);
    err.ctl    = deep.ctl;
    err.erase  = LANES'($urandom);
    for (int k = 0; k < LANES; k++) begin
      err.err[k]    = (($urandom & 3) == 0) ? err_sample_t'($urandom)
                                              : err_sample_t'(int'($urandom_range(0, 400)) - 200);
      err.sample[k] = comb_sample_t'($urandom);
    end
    deep.ctl   = urn_baud_ctl_t'($bits(urn_baud_ctl_t)'($urandom));
    deep.ctl.n = cnt_t'($urandom_range(0, 8));
    deep.erase = LANES'($urandom);
    deep.bits  = LANES'($urandom);
    if (quiet) begin
      deep.ctl = '0;
    end
    ctl.events = '0;
    for (int b = 0; b < EVENT_W; b++) begin
      ctl.events[b] = event_allow[b] && ($urandom_range(0, event_rate - 1) == 0);
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // command pulses are driven after the stimulus of the same cycle
  task automatic command(input bit arm, input bit stop, input urn_cap_cfg_t cfg);
    @(negedge clk);
    #0.1;
    ctl.cfg  = cfg;
    ctl.arm  = arm;
    ctl.stop = stop;
    @(negedge clk);
    #0.1;
    ctl.arm  = 1'b0;
    ctl.stop = 1'b0;
  endtask

  function automatic urn_cap_cfg_t make_cfg(input bit source, input bit wrap, input int shift,
                                            input bit start_en, input int start_sel,
                                            input bit stop_en, input int stop_sel);
    urn_cap_cfg_t cfg;
    cfg.source    = source;
    cfg.wrap      = wrap;
    cfg.err_shift = 3'(shift);
    cfg.start_en  = start_en;
    cfg.start_sel = 5'(start_sel);
    cfg.stop_en   = stop_en;
    cfg.stop_sel  = 5'(stop_sel);
    return cfg;
  endfunction

  task automatic wait_state(input urn_cap_state_e want, input int limit);
    int count;
    count = 0;
    while (status.state != want && count < limit) begin
      @(negedge clk);
      count++;
    end
    check(status.state == want, $sformatf("state %0d reached", want));
  endtask

  // read some or all stored beats, one read every other cycle
  task automatic read_back(input int limit);
    int n;
    n = (model.count < limit) ? model.count : limit;
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      #0.1;
      ctl.rd      = 1'b1;
      ctl.rd_addr = CAP_ADDR_W'(((model.wrapped ? model.next : 0) + i) % Depth);
      @(negedge clk);
      #0.1;
      ctl.rd = 1'b0;
    end
    idle(2);
  endtask

  // address and record of the beat that the reset leaves unwritten
  int               reset_next;
  logic [CAP_W-1:0] reset_beat;

  task automatic apply_reset(input int cycles);
    quiet = 1'b1;
    @(negedge clk);
    #0.1;
    reset_next = model.next;
    reset_beat = model.cfg.source ? beat_out : beat_in[0];
    rst_n    = 1'b0;
    ctl.rd   = 1'b0;
    ctl.arm  = 1'b0;
    ctl.stop = 1'b0;
    idle(cycles);
    #0.1;
    rst_n = 1'b1;
    idle(1);
    quiet = 1'b0;
  endtask

  task automatic read_at(input int address);
    @(negedge clk);
    #0.1;
    ctl.rd      = 1'b1;
    ctl.rd_addr = CAP_ADDR_W'(address % Depth);
    @(negedge clk);
    #0.1;
    ctl.rd = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_immediate_full();
    phase = "immediate, full";
    command(1'b1, 1'b0, make_cfg(1'b0, 1'b0, 0, 1'b0, 0, 1'b0, 2));
    wait_state(CAP_STOPPED, Depth + 10);
    check(model.count == Depth, "a full capture holds 2,048 beats");
    read_back(Depth);
  endtask

  task automatic test_output_wrap();
    phase = "output, wrap";
    event_rate  = 400;
    event_allow = EVENT_W'(1) << 1;
    command(1'b1, 1'b0, make_cfg(1'b1, 1'b1, 3, 1'b1, 1, 1'b1, 4));
    wait_state(CAP_RUNNING, 20000);
    event_allow = '0;
    idle(3000);
    event_allow = EVENT_W'(1) << 4;
    wait_state(CAP_STOPPED, 20000);
    check(model.wrapped, "wrapped before the stop");
    read_back(Depth);
    event_allow = '1;
    event_rate  = 64;
  endtask

  task automatic test_shifts();
    for (int shift = 0; shift < 8; shift++) begin
      phase = $sformatf("error shift %0d", shift);
      command(1'b1, 1'b0, make_cfg(1'b1, 1'b0, shift, 1'b0, 0, 1'b0, 0));
      idle(40);
      command(1'b0, 1'b1, '0);
      read_back(64);
    end
  endtask

  task automatic test_meetings();
    int dropped;
    // stop on the first armed cycle, with the start event on the same cycle
    phase = "stop in armed";
    @(negedge clk);
    #0.1;
    ctl.cfg = make_cfg(1'b0, 1'b1, 0, 1'b1, 0, 1'b0, 0);
    ctl.arm = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.arm       = 1'b0;
    ctl.stop      = 1'b1;
    ctl.events[0] = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.stop = 1'b0;
    ctl.events[0] = 1'b0;
    check(model.count == 1 && model.state == CAP_STOPPED, "stop in armed keeps the start beat");

    phase = "stop in armed without a start";
    @(negedge clk);
    #0.1;
    ctl.cfg = make_cfg(1'b0, 1'b1, 0, 1'b1, 0, 1'b0, 0);
    ctl.arm = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.arm       = 1'b0;
    ctl.stop      = 1'b1;
    ctl.events[0] = 1'b0;
    @(negedge clk);
    #0.1;
    ctl.stop = 1'b0;
    check(model.count == 0 && model.state == CAP_STOPPED, "stop in armed stores nothing");

    phase = "stop after the arm, start at the arm";
    @(negedge clk);
    #0.1;
    ctl.cfg = make_cfg(1'b1, 1'b0, 0, 1'b0, 0, 1'b0, 0);
    ctl.arm = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.arm  = 1'b0;
    ctl.stop = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.stop = 1'b0;
    check(model.count == 1 && model.state == CAP_STOPPED, "stop after the arm keeps one beat");
    read_back(1);
    event_rate = 2;

    phase = "arm and stop together";
    command(1'b1, 1'b1, make_cfg(1'b0, 1'b1, 0, 1'b0, 0, 1'b0, 0));
    idle(20);
    check(model.state == CAP_RUNNING, "arm taken over stop");

    phase = "re-arm while running";
    command(1'b1, 1'b0, make_cfg(1'b1, 1'b0, 1, 1'b0, 0, 1'b0, 0));
    idle(30);
    command(1'b0, 1'b1, '0);
    read_back(40);

    // The arm edge writes nothing, so the RAM keeps the older beat at the
    // address of the beat taken on the cycle before the arm.
    phase = "re-arm drops the pending beat";
    event_rate = 64;
    command(1'b1, 1'b0, make_cfg(1'b0, 1'b0, 0, 1'b0, 0, 1'b0, 0));
    idle(60);
    @(negedge clk);
    #0.1;
    dropped     = model.next;
    watch_addr  = dropped;
    watch_reads = 0;
    ctl.cfg = make_cfg(1'b0, 1'b0, 0, 1'b1, 27, 1'b0, 0);
    ctl.arm = 1'b1;
    @(negedge clk);
    #0.1;
    ctl.arm = 1'b0;
    check(mem_known[dropped] && mem[0][dropped] !== beat_rec[0],
          "the dropped beat differs from the stored one");
    check(model.state == CAP_ARMED && model.count == 0, "re-armed capture waits");
    command(1'b0, 1'b1, '0);
    for (int a = dropped - 2; a <= dropped + 2; a++) begin
      read_at(a);
    end
    idle(2);
    check(watch_reads == 1, "the address of the dropped beat was read");
    event_rate = 2;

    phase = "same start and stop event";
    event_rate = 50;
    command(1'b1, 1'b0, make_cfg(1'b0, 1'b1, 0, 1'b1, 7, 1'b1, 7));
    wait_state(CAP_STOPPED, 20000);
    check(model.count > 1, "a start event does not stop its own capture");
    read_back(Depth);

    phase = "unused event position";
    command(1'b1, 1'b0, make_cfg(1'b0, 1'b1, 0, 1'b1, 27, 1'b0, 0));
    idle(200);
    check(model.state == CAP_ARMED, "no event at position 27");
    command(1'b0, 1'b1, '0);
    event_rate = 64;
  endtask

  task automatic test_reset_mid_capture();
    phase = "reset mid-capture";
    command(1'b1, 1'b0, make_cfg(1'b0, 1'b1, 0, 1'b0, 0, 1'b0, 0));
    idle(100);
    apply_reset(3);
    check(status.state == CAP_IDLE && status.count == '0, "reset returns to idle");

    // the beat taken on the cycle before the reset is not written
    watch_addr  = reset_next;
    watch_reads = 0;
    check(mem_known[reset_next] && mem[0][reset_next] !== reset_beat,
          "the dropped beat differs from the stored one");
    for (int a = reset_next - 2; a <= reset_next + 2; a++) begin
      read_at(a);
    end
    check(watch_reads == 1, "the address of the dropped beat was read");

    // beats written before the reset keep their values and read in IDLE
    for (int i = 0; i < 50; i++) begin
      @(negedge clk);
      #0.1;
      ctl.rd      = 1'b1;
      ctl.rd_addr = CAP_ADDR_W'(i);
      @(negedge clk);
      #0.1;
      ctl.rd = 1'b0;
    end
    idle(2);
  endtask

  task automatic test_random(input int rounds);
    phase = "random";
    for (int i = 0; i < rounds; i++) begin
      urn_cap_cfg_t cfg;
      cfg = urn_cap_cfg_t'($bits(urn_cap_cfg_t)'($urandom));
      cfg.start_sel = 5'($urandom_range(0, 24));
      cfg.stop_sel  = 5'($urandom_range(0, 24));
      event_rate    = $urandom_range(2, 300);
      case ($urandom_range(0, 5))
        0: command(1'b0, 1'b1, '0);
        1: command(1'b1, 1'($urandom_range(0, 3) == 0), cfg);
        2: begin
          if (model.state == CAP_IDLE || model.state == CAP_STOPPED) begin
            read_back($urandom_range(1, 30));
          end
        end
        3: idle($urandom_range(1, 3000));
        4: command(1'b1, 1'b0, cfg);
        default: idle($urandom_range(1, 40));
      endcase
    end
    command(1'b0, 1'b1, '0);
    read_back(Depth);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n = 1'b0;
    quiet = 1'b1;
    ctl   = '0;
    adc   = '0;
    err   = '0;
    deep  = '0;
    rd_gate    = 1'b0;
    servo_gate = 1'b0;
    for (int a = 0; a < Depth; a++) begin
      mem_known[a] = 1'b0;
    end
    model_reset();
    starts = 0;
    stops  = 0;
    wraps  = 0;
    idle(4);
    #0.1;
    rst_n = 1'b1;
    idle(2);
    quiet = 1'b0;

    test_immediate_full();
    test_output_wrap();
    test_shifts();
    test_meetings();
    test_reset_mid_capture();
    test_random(300);

    idle(10);
    check(reads > 4000, $sformatf("only %0d reads checked", reads));
    check(wraps > 0 && starts > 50 && stops > 20,
          $sformatf("%0d starts, %0d stops, %0d wraps", starts, stops, wraps));
    if (errors == 0) begin
      $display("PASS tb_mon_cap: %0d checks, %0d beats read, %0d captures", checks, reads, starts);
    end else begin
      $display("FAIL tb_mon_cap: %0d of %0d checks failed", errors, checks);
      $fatal(1, "tb_mon_cap failed");
    end
    $finish;
  end

endmodule
