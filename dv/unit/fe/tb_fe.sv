// =============================================================================
// tb_fe.sv
// Front-end unit testbench against the C model
// =============================================================================

`timescale 1ns / 1ps

module tb_fe;
  import urn_tdmr_pkg::*;

  // ===========================================================================
  // C model
  // ===========================================================================

  import "DPI-C" function void fe_model_reset();
  import "DPI-C" function void fe_model_cfg(
    input int dc_mu,
    input int gain_mu_acq,
    input int gain_mu_trk,
    input int gain_target,
    input int asym,
    input int ta_sum_thr,
    input int ta_ovl_thr,
    input int ta_hang,
    input int ta_max,
    input int ta_dead
  );
  import "DPI-C" function void fe_model_cfg2(
    input int dead_level,
    input int dead_beats,
    input int rate,
    input int preamble_len,
    input int freeze_dc,
    input int freeze_gain
  );
  import "DPI-C" function void fe_model_set_adc(
    input int lane,
    input int value
  );
  import "DPI-C" function void fe_model_step(
    input int valid,
    input int overload,
    input int in_sector,
    input int sos,
    input int servo,
    input int mask,
    input int load_preset
  );
  import "DPI-C" function int fe_model_sample(input int lane);
  import "DPI-C" function int fe_model_erase();
  import "DPI-C" function int fe_model_ta_start();
  import "DPI-C" function int fe_model_dead();
  import "DPI-C" function int fe_model_in_ta();

  localparam int unsigned Reader = 1;
  localparam int unsigned Sectors = 60;
  localparam int unsigned MaxBeat = 200000;

  // sector kinds
  localparam int KindNormal = 0;
  localparam int KindBurst = 1;
  localparam int KindDcStep = 2;
  localparam int KindStuck = 3;
  localparam int KindQuiet = 4;
  localparam int KindInvalid = 5;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic            clk;
  logic            rst_n;
  urn_adc_beat_t   adc;
  urn_mark_t       mark;
  urn_sector_cfg_t cfg;
  logic            mask;
  logic            mask_next;
  urn_fe_beat_t    fe;
  urn_mark_t       fe_mark;
  logic            ta;
  logic            ta_start;
  logic            dead;

  urn_fe #(
    .READER(Reader)
  ) u_dut (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .adc_i     (adc),
    .mark_i    (mark),
    .cfg_i     (cfg),
    .mask_i    (mask),
    .fe_o      (fe),
    .mark_o    (fe_mark),
    .ta_o      (ta),
    .ta_start_o(ta_start),
    .dead_o    (dead)
  );

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  // ===========================================================================
  // Expected beats, indexed by the cycle the beat entered
  // ===========================================================================

  typedef struct {
    urn_mark_t         mark;
    int sample[LANES];
    logic              erase;
    logic              ta_start;
    logic              dead;
  } expect_t;

  expect_t expected       [MaxBeat];
  int      beat;
  int      errors;
  int      checked;
  int      ta_starts;
  int      deads;

  // outcome of the directed cases
  int      dcstep_cleared;
  int      stuck_dead;
  int      quiet_dead;

  task automatic check_beat(input int index);
    expect_t e;
    e = expected[index];
    if (fe_mark !== e.mark || fe.erase !== e.erase || ta !== e.erase
        || ta_start !== e.ta_start || dead !== e.dead) begin
      errors++;
      if (errors < 10) begin
        $display("beat %0d: mark %h erase %b ta %b start %b dead %b, expected %h %b %b %b", index,
                 fe_mark, fe.erase, ta, ta_start, dead, e.mark, e.erase, e.ta_start, e.dead);
      end
    end
    for (int i = 0; i < LANES; i++) begin
      if (int'(fe.sample[i]) != e.sample[i]) begin
        errors++;
        if (errors < 10) begin
          $display("beat %0d lane %0d: %0d, expected %0d", index, i, fe.sample[i], e.sample[i]);
        end
      end
    end
    checked++;
    if (e.ta_start) ta_starts++;
    if (e.dead) deads++;
  endtask

  // the four beats held in the pipeline at reset leave erased
  task automatic check_reset_beat();
    if (fe_mark !== '0 || fe.erase !== 1'b1 || ta !== 1'b1 || fe.sample !== '0
        || ta_start !== 1'b0 || dead !== 1'b0) begin
      errors++;
      if (errors < 10) begin
        $display("reset beat %0d: mark %h erase %b ta %b start %b dead %b samples %h", beat,
                 fe_mark, fe.erase, ta, ta_start, dead, fe.sample);
      end
    end
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int clip6(input int value);
    return (value > 31) ? 31 : ((value < -32) ? -32 : value);
  endfunction

  // one beat on the ports, checked five cycles later
  task automatic drive(input int kind, input int phase, input int length, input int dc,
                       input int amp, input logic sos, input logic in_sector, input logic servo,
                       input logic load);
    int   value;
    logic over;
    logic valid;

    @(negedge clk);
    if (beat >= 5) begin
      check_beat(beat - 5);
    end else if (beat < 4) begin
      check_reset_beat();
    end

    mask  = mask_next;
    over  = 1'b0;
    valid = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      value = dc + ((($urandom_range(0, 1) == 1) ? amp : -amp)) + rand_range(-2, 2);
      if (in_sector) begin
        case (kind)
          KindBurst: if (phase >= length / 3 && phase < length / 3 + 40) value = value + 28;
          KindDcStep: if (phase >= 60) value = value + 14;
          KindStuck: if (phase >= 50) value = 31;
          KindQuiet: if (phase >= 40) value = rand_range(-1, 1);
          KindInvalid: if ((phase % 97) < 6) valid = 1'b0;
          default: ;
        endcase
      end
      value = clip6(value);
      if (value == 31 || value == -32) over = 1'b1;
      adc.sample[i] = adc_sample_t'(value);
      fe_model_set_adc(i, value);
    end
    if (kind == KindInvalid && in_sector && $urandom_range(0, 40) == 0) valid = 1'b0;
    adc.valid       = valid;
    adc.overload    = over;
    mark            = '0;
    mark.sos        = sos;
    mark.in_sector  = in_sector;
    mark.eos        = 1'b0;
    mark.servo      = servo;
    cfg.load_preset = load;

    fe_model_step(int'(valid), int'(over), int'(in_sector), int'(sos), int'(servo), int'(mask),
                  int'(load));
    expected[beat].mark     = mark;
    expected[beat].erase    = logic'(fe_model_erase());
    expected[beat].ta_start = logic'(fe_model_ta_start());
    expected[beat].dead     = logic'(fe_model_dead());
    for (int i = 0; i < LANES; i++) begin
      expected[beat].sample[i] = fe_model_sample(i);
    end
    beat++;
  endtask

  // sector configuration on the ports and in the model
  task automatic set_cfg(input int kind);
    cfg.zone.dc_mu        = 4'(rand_range(3, 12));
    cfg.zone.gain_mu_acq  = 4'(rand_range(4, 11));
    cfg.zone.gain_mu_trk  = 4'(rand_range(6, 14));
    cfg.zone.gain_target  = 8'(rand_range(16, 48));
    cfg.zone.asym[Reader] = 8'(rand_range(-60, 60));
    cfg.zone.ta_sum_thr   = 10'(rand_range(250, 500));
    cfg.zone.ta_ovl_thr   = 4'(rand_range(0, 6));
    cfg.zone.ta_hang      = 8'(rand_range(0, 12));
    cfg.zone.ta_max       = ($urandom_range(0, 3) == 0) ? 12'd0 : 12'(rand_range(20, 120));
    cfg.zone.ta_dead      = ($urandom_range(0, 3) == 0) ? 12'd0 : 12'(rand_range(20, 200));
    cfg.zone.dead_level   = 8'(rand_range(0, 12));
    cfg.zone.dead_beats   = ($urandom_range(0, 2) == 0) ? 12'd0 : 12'(rand_range(20, 300));
    cfg.zone.rate         = 24'(rand_range(6710886, 16441671));
    cfg.glb.preamble_len  = 12'(rand_range(0, 600));
    cfg.glb.freeze.dc     = ($urandom_range(0, 9) == 0);
    cfg.glb.freeze.gain   = ($urandom_range(0, 9) == 0);
    // the directed kinds need their limits
    if (kind == KindDcStep) begin
      cfg.zone.ta_ovl_thr = 4'd0;
      cfg.zone.ta_max     = 12'd40;
      cfg.zone.ta_dead    = 12'd0;
      cfg.glb.freeze.dc   = 1'b0;
    end
    if (kind == KindStuck) begin
      cfg.zone.ta_ovl_thr = 4'd3;
      cfg.zone.ta_max     = 12'd50;
      cfg.zone.ta_dead    = 12'd80;
      cfg.zone.dead_beats = 12'd0;
    end
    if (kind == KindQuiet) begin
      cfg.zone.dead_level = 8'd12;
      cfg.zone.dead_beats = 12'd30;
    end
    fe_model_cfg(int'(cfg.zone.dc_mu), int'(cfg.zone.gain_mu_acq), int'(cfg.zone.gain_mu_trk),
                 int'(cfg.zone.gain_target), int'($signed(cfg.zone.asym[Reader])),
                 int'(cfg.zone.ta_sum_thr), int'(cfg.zone.ta_ovl_thr), int'(cfg.zone.ta_hang),
                 int'(cfg.zone.ta_max), int'(cfg.zone.ta_dead));
    fe_model_cfg2(int'(cfg.zone.dead_level), int'(cfg.zone.dead_beats), int'(cfg.zone.rate),
                  int'(cfg.glb.preamble_len), int'(cfg.glb.freeze.dc), int'(cfg.glb.freeze.gain));
  endtask

  // ===========================================================================
  // Sectors
  // ===========================================================================

  initial begin
    int kind;
    int length;
    int dc;
    int amp;
    int stuck_dead_seen;
    int clear_seen;
    int quiet_dead_seen;

    errors         = 0;
    checked        = 0;
    ta_starts      = 0;
    deads          = 0;
    dcstep_cleared = 0;
    stuck_dead     = 0;
    quiet_dead     = 0;
    beat           = 0;
    adc            = '0;
    mark           = '0;
    cfg            = '0;
    mask           = 1'b1;
    mask_next      = 1'b1;
    rst_n          = 1'b0;
    fe_model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int s = 0; s < Sectors; s++) begin
      // first the directed cases, then random kinds
      kind   = (s < 6) ? s : rand_range(0, 5);
      length = (kind == KindStuck) ? 400 : rand_range(150, 900);
      dc     = rand_range(-6, 6);
      amp    = rand_range(3, 14);
      set_cfg(kind);
      mask_next = 1'b1;

      // a gap between sectors, with servo on some
      for (int g = 0; g < rand_range(1, 12); g++) begin
        drive(KindNormal, 0, 1, dc, amp, 1'b0, 1'b0, (g > 2) && ($urandom_range(0, 3) == 0), 1'b0);
      end

      stuck_dead_seen = 0;
      clear_seen      = 0;
      quiet_dead_seen = 0;
      for (int p = 0; p < length; p++) begin
        if (kind == KindNormal && p > 100 && $urandom_range(0, 199) == 0) begin
          mask_next = !mask_next;
        end
        drive(kind, p, length, dc, amp, p == 0, 1'b1, 1'b0, (p == 0) && ((s < 2) || ($urandom_range(
              0, 2) == 0)));
        if (fe_model_dead() != 0 && kind == KindStuck) stuck_dead_seen = 1;
        if (fe_model_dead() != 0 && kind == KindQuiet) quiet_dead_seen = 1;
        if (kind == KindDcStep && p > 400 && fe_model_erase() == 0) clear_seen = 1;
      end
      stuck_dead += stuck_dead_seen;
      quiet_dead += quiet_dead_seen;
      dcstep_cleared += clear_seen;

      // end of sector
      drive(KindNormal, 0, 1, dc, amp, 1'b0, 1'b0, 1'b0, 1'b0);

      // mid-traffic reset once
      if (s == Sectors / 2) begin
        repeat (5) drive(KindNormal, 0, 1, dc, amp, 1'b0, 1'b0, 1'b0, 1'b0);
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        if (fe !== '0 || fe_mark !== '0 || ta !== 1'b0 || dead !== 1'b0 || ta_start !== 1'b0) begin
          errors++;
          $display("outputs not cleared by reset");
        end
        // the model restarts from reset, and nothing in flight is checked
        fe_model_reset();
        beat = 0;
      end
    end

    repeat (5) drive(KindNormal, 0, 1, 0, 4, 1'b0, 1'b0, 1'b0, 1'b0);

    if (errors == 0 && ta_starts > 0 && stuck_dead > 0 && dcstep_cleared > 0 && quiet_dead > 0)
    begin
      $display(
          "PASS tb_fe: %0d beats, %0d TA starts, %0d dead pulses, %0d DC steps cleared, %0d stuck readers dead, %0d quiet readers dead",
          checked, ta_starts, deads, dcstep_cleared, stuck_dead, quiet_dead);
    end else begin
      $display(
          "FAIL tb_fe: %0d errors in %0d beats, %0d TA starts, %0d DC steps cleared, %0d stuck dead, %0d quiet dead",
          errors, checked, ta_starts, dcstep_cleared, stuck_dead, quiet_dead);
      $error("front-end mismatch");
    end
    $finish;
  end

endmodule
