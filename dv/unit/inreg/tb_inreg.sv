// =============================================================================
// tb_inreg.sv
// Input register and sector marker test
// =============================================================================

`timescale 1ns / 1ps

module tb_inreg;

  import urn_tdmr_pkg::*;

  localparam int unsigned Readers = 3;
  localparam int unsigned SmallReaders = 2;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned RandomBeats = 25000;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic                             clk;
  logic                             rst_n;
  urn_adc_beat_t [     Readers-1:0] adc;
  logic                             rd_gate;
  logic                             servo_gate;
  logic                             enable;
  logic                             zone_ready;
  logic                             zone_valid;
  urn_adc_beat_t [     Readers-1:0] adc_q;
  urn_mark_t                        mark;
  logic                             start;
  logic                             zone_late;
  logic                             zone_invalid;
  urn_adc_beat_t [SmallReaders-1:0] small_adc_q;
  urn_mark_t                        small_mark;
  logic                             small_start;
  logic                             small_zone_late;
  logic                             small_zone_invalid;

  initial clk = 1'b0;
  always #1 clk = !clk;

  urn_inreg #(
    .NUM_READERS(Readers)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .adc_i         (adc),
    .rd_gate_i     (rd_gate),
    .servo_gate_i  (servo_gate),
    .enable_i      (enable),
    .zone_ready_i  (zone_ready),
    .zone_valid_i  (zone_valid),
    .adc_o         (adc_q),
    .mark_o        (mark),
    .start_o       (start),
    .zone_late_o   (zone_late),
    .zone_invalid_o(zone_invalid)
  );

  urn_inreg #(
    .NUM_READERS(SmallReaders)
  ) dut_small (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .adc_i         (adc[SmallReaders-1:0]),
    .rd_gate_i     (rd_gate),
    .servo_gate_i  (servo_gate),
    .enable_i      (enable),
    .zone_ready_i  (zone_ready),
    .zone_valid_i  (zone_valid),
    .adc_o         (small_adc_q),
    .mark_o        (small_mark),
    .start_o       (small_start),
    .zone_late_o   (small_zone_late),
    .zone_invalid_o(small_zone_invalid)
  );

  // ===========================================================================
  // Error count and watchdog
  // ===========================================================================

  int unsigned errors = 0;
  int unsigned cycles = 0;
  string       phase = "init";

  function automatic void fail(input string msg);
    errors++;
    $error("[%0t] %s: %s", $time, phase, msg);
    if (errors >= MaxErrors) begin
      $display("FAIL tb_inreg: stopped after %0d errors", errors);
      $fatal(1, "error cap reached");
    end
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > MaxCycles) begin
      $display("FAIL tb_inreg: watchdog after %0d cycles in %s", cycles, phase);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference model, written from the marker rules of the datasheet
  // ===========================================================================

  // The model keeps the read gate of the previous beat, the sector flag, the
  // pending start and the beats since the last sos, saturating at PIPE_CLEAR.
  logic                        m_rd_prev;
  logic                        m_in_sector;
  logic                        m_pending;
  int unsigned                 m_since;
  urn_mark_t                   m_mark_q;
  urn_adc_beat_t [Readers-1:0] m_adc_q;
  logic                        m_late_q;
  logic                        m_invalid_q;
  logic                        start_seen_q;
  logic                        checking = 1'b0;

  // scenario counters
  int unsigned                 cov_sos;
  int unsigned                 cov_eos;
  int unsigned                 cov_eos_servo;
  int unsigned                 cov_eos_servo_rg_low;
  int unsigned                 cov_eos_disable;
  int unsigned                 cov_zone_late;
  int unsigned                 cov_rise_disabled;
  int unsigned                 cov_high_at_enable;
  int unsigned                 cov_cancel_fall;
  int unsigned                 cov_cancel_disable;
  int unsigned                 cov_wait_zone;
  int unsigned                 cov_wait_clear;
  int unsigned                 cov_rise_servo;
  int unsigned                 cov_servo_no_restart;
  int unsigned                 cov_sos_on_rise;
  int unsigned                 cov_sos_after_wait;
  int unsigned                 cov_reset_in_sector;
  int unsigned                 cov_reset_checks;
  int unsigned                 cov_refused;
  int unsigned                 cov_refused_late;
  int unsigned                 cov_refused_held;
  bit                          late_seen;

  logic                        m_servo_closed;

  function automatic void model_reset();
    m_rd_prev      = 1'b1;
    m_in_sector    = 1'b0;
    m_pending      = 1'b0;
    m_since        = PIPE_CLEAR;
    m_mark_q       = '0;
    m_adc_q        = '0;
    m_late_q       = 1'b0;
    m_invalid_q    = 1'b0;
    start_seen_q   = 1'b0;
    m_servo_closed = 1'b0;
  endfunction

  function automatic void check_outputs(input logic exp_start);
    if (start !== exp_start) fail($sformatf("start_o %b, expected %b", start, exp_start));
    if (zone_late !== m_late_q) begin
      fail($sformatf("zone_late_o %b, expected %b", zone_late, m_late_q));
    end
    if (zone_invalid !== m_invalid_q || small_zone_invalid !== m_invalid_q) begin
      fail($sformatf("zone_invalid_o %b %b, expected %b", zone_invalid, small_zone_invalid,
                     m_invalid_q));
    end
    if (mark !== m_mark_q) fail($sformatf("mark_o %b, expected %b", mark, m_mark_q));
    for (int r = 0; r < Readers; r++) begin
      if (adc_q[r] !== m_adc_q[r]) begin
        fail($sformatf("adc_o[%0d] %h, expected %h", r, adc_q[r], m_adc_q[r]));
      end
    end
    if (small_start !== exp_start || small_zone_late !== m_late_q || small_mark !== m_mark_q) begin
      fail($sformatf(
           "two-reader instance start %b late %b mark %b, expected %b %b %b",
           small_start,
           small_zone_late,
           small_mark,
           exp_start,
           m_late_q,
           m_mark_q
           ));
    end
    for (int r = 0; r < SmallReaders; r++) begin
      if (small_adc_q[r] !== m_adc_q[r]) begin
        fail($sformatf("two-reader adc_o[%0d] %h, expected %h", r, small_adc_q[r], m_adc_q[r]));
      end
    end
  endfunction

  // Outputs are sampled before the edge. start_o belongs to the beat at the
  // inputs, while mark_o, adc_o and the zone_late_o event belong to the beat
  // one cycle earlier.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else if (checking) begin
      logic      rise;
      logic      start_ok;
      logic      refused;
      logic      exp_late;
      urn_mark_t next_mark;

      // a start due on a beat whose copy comes from an invalid entry is refused
      rise = rd_gate && !m_rd_prev && enable;
      start_ok = !m_in_sector && (m_pending || rise) && enable && rd_gate && !servo_gate &&
                 zone_ready && (m_since >= PIPE_CLEAR);
      refused  = start_ok && !zone_valid;
      start_ok = start_ok && zone_valid;
      exp_late = rise && !zone_ready;

      check_outputs(start_ok);

      // start_o leads mark_o.sos by exactly one cycle
      if (mark.sos !== start_seen_q) begin
        fail($sformatf("mark_o.sos %b one cycle after start_o %b", mark.sos, start_seen_q));
      end
      start_seen_q = start;

      // scenario counts
      if (rd_gate && !m_rd_prev && !enable) cov_rise_disabled++;
      if (enable && rd_gate && m_rd_prev && !m_in_sector && !m_pending && !rise) begin
        cov_high_at_enable++;
      end
      if (m_pending && !rd_gate) cov_cancel_fall++;
      if (m_pending && rd_gate && !enable) cov_cancel_disable++;
      if ((m_pending || rise) && enable && rd_gate && !servo_gate && !zone_ready) cov_wait_zone++;
      if ((m_pending || rise) && enable && rd_gate && !servo_gate && zone_ready &&
          m_since < PIPE_CLEAR) begin
        cov_wait_clear++;
      end
      if (rise && servo_gate) cov_rise_servo++;
      if (exp_late) cov_zone_late++;
      if (m_servo_closed && rd_gate && !servo_gate && enable && !m_in_sector) begin
        cov_servo_no_restart++;
      end
      if (refused) cov_refused++;
      if (refused && !rise) cov_refused_held++;
      if (refused && late_seen) cov_refused_late++;
      if (exp_late) late_seen = 1'b1;
      if (start_ok || refused) late_seen = 1'b0;
      if (start_ok && rise) cov_sos_on_rise++;
      if (start_ok && !rise) cov_sos_after_wait++;

      // marker of this beat
      next_mark       = '0;
      next_mark.servo = servo_gate;
      if (m_in_sector) begin
        if (rd_gate && !servo_gate && enable) begin
          next_mark.in_sector = 1'b1;
        end else begin
          next_mark.eos       = 1'b1;
          next_mark.eos_servo = servo_gate && rd_gate && enable;
          m_in_sector         = 1'b0;
          m_pending           = 1'b0;
          m_servo_closed      = servo_gate && rd_gate;
          cov_eos++;
          if (next_mark.eos_servo) cov_eos_servo++;
          if (servo_gate && !rd_gate) cov_eos_servo_rg_low++;
          if (!enable) cov_eos_disable++;
        end
      end else if (start_ok) begin
        next_mark.sos       = 1'b1;
        next_mark.in_sector = 1'b1;
        m_in_sector         = 1'b1;
        m_pending           = 1'b0;
        m_servo_closed      = 1'b0;
        cov_sos++;
      end else if (refused) begin
        m_pending = 1'b0;
      end else begin
        m_pending = (m_pending || rise) && rd_gate && enable;
      end
      if (!rd_gate) m_servo_closed = 1'b0;

      m_since   = start_ok ? 1 : ((m_since < PIPE_CLEAR) ? m_since + 1 : PIPE_CLEAR);
      m_rd_prev = rd_gate;
      m_mark_q  = next_mark;
      m_adc_q   = adc;
      m_late_q  = exp_late;
      m_invalid_q = refused;
    end
  end

  // While reset is low every output holds its reset value and inputs are ignored.
  task automatic check_in_reset();
    cov_reset_checks++;
    if (mark !== '0) fail($sformatf("mark_o %b in reset", mark));
    if (small_mark !== '0) fail($sformatf("two-reader mark_o %b in reset", small_mark));
    if (adc_q !== '0) fail("adc_o not zero in reset");
    if (small_adc_q !== '0) fail("two-reader adc_o not zero in reset");
    if (start !== 1'b0 || small_start !== 1'b0) fail("start_o high in reset");
    if (zone_late !== 1'b0 || small_zone_late !== 1'b0) fail("zone_late_o high in reset");
    if (zone_invalid !== 1'b0 || small_zone_invalid !== 1'b0) fail("zone_invalid_o high in reset");
  endtask

  always @(posedge clk) begin
    if (checking && !rst_n) check_in_reset();
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic [31:0] rng;

  function automatic logic [31:0] next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return next_rand() % limit;
  endfunction

  // inputs change on the falling edge and hold for one beat
  task automatic beat(input logic rg, input logic sg, input logic en, input logic zr);
    rd_gate    = rg;
    servo_gate = sg;
    enable     = en;
    zone_ready = zr;
    for (int r = 0; r < Readers; r++) begin
      adc[r].valid    = next_rand() % 8 != 0;
      adc[r].overload = next_rand() % 16 == 0;
      for (int l = 0; l < LANES; l++) adc[r].sample[l] = adc_sample_t'(next_rand());
    end
    @(negedge clk);
  endtask

  task automatic beats(input int unsigned count, input logic rg, input logic sg, input logic en,
                       input logic zr);
    repeat (count) beat(rg, sg, en, zr);
  endtask

  // idle long enough that the next start is not held by PIPE_CLEAR
  task automatic idle();
    beats(PIPE_CLEAR + 2, 1'b0, 1'b0, 1'b1, 1'b1);
  endtask

  // Reset asserts between edges and is checked at once, then releases on a
  // falling edge with the given gates applied.
  task automatic pulse_reset(input int unsigned length, input logic rg, input logic en);
    #0.3;
    if (m_in_sector) cov_reset_in_sector++;
    rst_n = 1'b0;
    #0.1;
    check_in_reset();
    rd_gate    = rg;
    servo_gate = 1'b0;
    enable     = en;
    zone_ready = 1'b1;
    @(negedge clk);
    repeat (length) beat(rg, 1'b0, en, 1'b1);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic directed();
    phase = "rise while enabled";
    beats(4, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "rise while disabled, gate high at enable";
    beats(3, 1'b0, 1'b0, 1'b0, 1'b1);
    beats(6, 1'b1, 1'b0, 1'b0, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "rise on the enabling beat";
    beats(3, 1'b0, 1'b0, 1'b0, 1'b1);
    beats(8, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "pending cancelled by fall";
    beats(5, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(5, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(5, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "pending cancelled by disable";
    beats(4, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(2, 1'b1, 1'b0, 1'b0, 1'b0);
    beats(8, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "start waits for zone copy";
    beats(12, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(30, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "start waits for PIPE_CLEAR";
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(3, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(80, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(3, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(3, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(30, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(30, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "servo on the rise beat";
    beats(5, 1'b1, 1'b1, 1'b1, 1'b1);
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "servo inside a sector";
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(6, 1'b1, 1'b1, 1'b1, 1'b1);
    beats(80, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "servo with read gate falling";
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(4, 1'b0, 1'b1, 1'b1, 1'b1);
    idle();

    phase = "enable dropping in a sector";
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(3, 1'b1, 1'b0, 1'b0, 1'b1);
    beats(80, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "enable and servo gate closing together";
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(1, 1'b1, 1'b1, 1'b0, 1'b1);
    beats(4, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "entry never committed";
    zone_valid = 1'b0;
    beats(3, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    zone_valid = 1'b1;
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "late copy of an invalid entry";
    zone_valid = 1'b0;
    beats(6, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    zone_valid = 1'b1;
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    phase = "invalid entry while PIPE_CLEAR holds";
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(3, 1'b0, 1'b0, 1'b1, 1'b1);
    zone_valid = 1'b0;
    beats(80, 1'b1, 1'b0, 1'b1, 1'b1);
    zone_valid = 1'b1;
    idle();

    phase = "reset in a sector";
    beats(20, 1'b1, 1'b0, 1'b1, 1'b1);
    pulse_reset(3, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    pulse_reset(2, 1'b0, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    pulse_reset(2, 1'b0, 1'b1);
    beats(1, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b0);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();
  endtask

  // ===========================================================================
  // Random gates
  // ===========================================================================

  // Read gate alternates runs of random length, servo gate pulses, enable
  // drops and zone copy gaps arrive as independent random runs.
  task automatic random_run(input logic [31:0] seed, input int unsigned count);
    int unsigned rg_left;
    int unsigned sg_left;
    int unsigned en_left;
    int unsigned zr_left;
    int unsigned zv_left;
    logic        rg;
    logic        sg;
    logic        en;
    logic        zr;
    int unsigned style;

    rng     = seed;
    rg      = 1'b0;
    sg      = 1'b0;
    en      = 1'b1;
    zr      = 1'b1;
    rg_left = 0;
    sg_left = 0;
    en_left = 0;
    zr_left = 0;
    zv_left = 0;
    style   = 0;
    for (int unsigned i = 0; i < count; i++) begin
      if (i % 2000 == 0) style = below(4);
      if (rg_left == 0) begin
        rg      = !rg;
        rg_left = rg ? 1 + below(style == 0 ? 20 : 150) : 1 + below(style == 1 ? 6 : 90);
      end
      if (sg_left == 0) begin
        sg      = !sg && below(3) == 0;
        sg_left = sg ? 1 + below(8) : 1 + below(style == 2 ? 20 : 120);
      end
      if (en_left == 0) begin
        en      = !en || below(6) == 0 ? !en : en;
        en_left = en ? 1 + below(300) : 1 + below(10);
      end
      if (zr_left == 0) begin
        zr      = !zr || below(4) == 0 ? !zr : zr;
        zr_left = zr ? 1 + below(200) : 1 + below(style == 3 ? 60 : 15);
      end
      if (zv_left == 0) begin
        zone_valid = !zone_valid || below(5) == 0 ? !zone_valid : zone_valid;
        zv_left    = zone_valid ? 1 + below(800) : 1 + below(100);
      end
      beat(rg, sg, en, zr);
      zv_left--;
      rg_left--;
      sg_left--;
      en_left--;
      zr_left--;
      if (below(5000) == 0) pulse_reset(1 + below(4), rg, en);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  localparam logic [31:0] Seeds[4] = '{32'h1f2e3d4c, 32'h00c0ffee, 32'h5eed0003, 32'h89abcdef};

  initial begin
    rng        = 32'h2468ace1;
    rst_n      = 1'b1;
    adc        = '0;
    rd_gate    = 1'b0;
    servo_gate = 1'b0;
    enable     = 1'b0;
    zone_ready = 1'b0;
    zone_valid = 1'b1;

    // reset the random initial state before the first edge
    checking   = 1'b1;
    phase      = "first reset";
    pulse_reset(3, 1'b1, 1'b1);
    beats(6, 1'b1, 1'b0, 1'b1, 1'b1);
    beats(2, 1'b0, 1'b0, 1'b1, 1'b1);
    beats(10, 1'b1, 1'b0, 1'b1, 1'b1);
    idle();

    directed();

    foreach (Seeds[s]) begin
      phase = $sformatf("random seed %h", Seeds[s]);
      pulse_reset(2, 1'b0, 1'b1);
      random_run(Seeds[s], RandomBeats);
      zone_valid = 1'b1;
    end

    phase = "coverage";
    if (cov_sos == 0) fail("no sector start");
    if (cov_eos == 0) fail("no sector end");
    if (cov_eos_servo == 0) fail("no sector closed by servo gate");
    if (cov_eos_servo_rg_low == 0) fail("no servo gate with read gate falling");
    if (cov_eos_disable == 0) fail("no sector closed by disable");
    if (cov_zone_late == 0) fail("no late zone copy");
    if (cov_rise_disabled == 0) fail("no rise while disabled");
    if (cov_high_at_enable == 0) fail("no read gate high at enable");
    if (cov_cancel_fall == 0) fail("no start cancelled by a fall");
    if (cov_cancel_disable == 0) fail("no start cancelled by disable");
    if (cov_wait_zone == 0) fail("no start waiting for the zone copy");
    if (cov_wait_clear == 0) fail("no start waiting for PIPE_CLEAR");
    if (cov_rise_servo == 0) fail("no rise under servo gate");
    if (cov_servo_no_restart == 0) fail("no servo release inside read gate");
    if (cov_sos_on_rise == 0) fail("no start on the rise beat");
    if (cov_sos_after_wait == 0) fail("no start after a wait");
    if (cov_reset_in_sector == 0) fail("no reset in a sector");
    if (cov_refused_held == 0) fail("no refused start that had waited");
    if (cov_refused_late == 0) fail("no refused start after a late copy");

    $display("tb_inreg: %0d cycles, sos %0d, eos %0d (servo %0d, disable %0d), zone_late %0d,",
             cycles, cov_sos, cov_eos, cov_eos_servo, cov_eos_disable, cov_zone_late);
    $display("  waits zone %0d clear %0d, cancels fall %0d disable %0d, resets in sector %0d",
             cov_wait_zone, cov_wait_clear, cov_cancel_fall, cov_cancel_disable,
             cov_reset_in_sector);
    if (errors != 0) begin
      $display("FAIL tb_inreg: %0d errors", errors);
      $fatal(1, "tb_inreg failed");
    end
    $display("PASS tb_inreg");
    $finish;
  end

endmodule
