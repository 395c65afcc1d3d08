// =============================================================================
// tb_timing.sv
// Timing recovery and alignment estimator unit test
// =============================================================================

`timescale 1ns / 1ps

`ifndef LOOP_KP_FAST
`define LOOP_KP_FAST 6
`define LOOP_KI_FAST 7
`define LOOP_PH_FAST 0.1
`define LOOP_PER_FAST 0.0015
`endif

module tb_timing;
  import urn_tdmr_pkg::*;

  // ===========================================================================
  // Reference model of section 5
  // ===========================================================================

  import "DPI-C" function void tm_reset();
  import "DPI-C" function void tm_set_lane(input int lane, input int y, input int erase,
                                           input int level);
  import "DPI-C" function void tm_step(input int sos, input int cfg_period, input int kp,
                                       input int ki, input int freeze, input int comb_n,
                                       input int fast_n, input int acq_load, input int acq_phase,
                                       input int acq_period);
  import "DPI-C" function int tm_out_n();
  import "DPI-C" function int tm_margin(input real rate, input int kp, input int ki,
                                        input int gear, input int runs, input real lever);
  import "DPI-C" function int tm_locks(input real rate, input real phase_err,
                                       input real period_err, input int kp, input int ki,
                                       input int seed);

  // independent double-precision readback of the acquisition runs
  import "DPI-C" function void ag_seed(input int seed);
  import "DPI-C" function real ag_uniform();
  import "DPI-C" function void ag_reader(input int r, input real delay, input real amp);
  import "DPI-C" function void ag_make(input real rate_true, input real phase0,
                                       input real sigma, input real side, input int ta_reader,
                                       input int ta_first);
  import "DPI-C" function void ag_flip(input int r, input real first, input int periods,
                                       input real gain);
  import "DPI-C" function int ag_sample(input int r, input int i);
  import "DPI-C" function real ag_expect_phase(input int e, input real ofs, input int beat,
                                               input real zero_phase, input real skew_base);
  import "DPI-C" function int tm_out_pos(input int lane);

  localparam int unsigned READERS     = 3;
  localparam int unsigned COMB_LAT    = LAT_INTERP + LAT_COMB;
  localparam int unsigned FAST_LAT    = COMB_LAT + LAT_PDET_FAST;
  localparam int unsigned RAND_CYCLES = 6000;
  localparam real         Pi          = 3.14159265358979;
  localparam real         MarginErr[4] = '{-0.0022, -0.0015, 0.0015, 0.0022};
  localparam int unsigned MarginRuns   = 10;
  localparam int unsigned AcqRuns      = 1000;
  localparam int unsigned GearBits     = 1024;

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  urn_mark_t       mark;
  urn_sector_cfg_t cfg;
  // decisions of the stand-in detector, levels in place of the bits
  typedef struct packed {
    cnt_t                     n;
    comb_sample_t [LANES-1:0] level;
  } fast_level_t;

  urn_comb_beat_t  comb_a;
  urn_comb_beat_t  comb_b;
  fast_level_t     fast_a;
  fast_level_t     fast_b;
  urn_fast_dec_t   ted_a;
  urn_fast_dec_t   ted_b;
  logic            acq_load;
  phase_t          acq_phase;
  period_t         acq_period;
  urn_nco_beat_t   nco_a;
  urn_nco_beat_t   nco_b;

  // dut_a is checked against the model, dut_b is its twin for the latency run
  period_t period_a;

  urn_timing dut_a (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .mark_i       (mark),
    .cfg_i        (cfg),
    .fast_i       (ted_a),
    .acq_load_i   (acq_load),
    .acq_phase_i  (acq_phase),
    .acq_period_i (acq_period),
    .ref_load_i   (1'b0),
    .ref_period_i ('0),
    .ref_phase_i  ('0),
    .nco_o        (nco_a),
    .period_o     (period_a)
  );

  urn_timing dut_b (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .mark_i       (mark),
    .cfg_i        (cfg),
    .fast_i       (ted_b),
    .acq_load_i   (acq_load),
    .acq_phase_i  (acq_phase),
    .acq_period_i (acq_period),
    .ref_load_i   (1'b0),
    .ref_period_i ('0),
    .ref_phase_i  ('0),
    .nco_o        (nco_b),
    .period_o     ()
  );

  urn_adc_beat_t [READERS-1:0]              adc;
  urn_mark_t                                adc_mark;
  logic          [READERS-1:0]              ta;
  logic          [READERS-1:0]              mask;
  ofs_t          [READERS-1:0]              ofs;
  ofs_t          [READERS-1:0]              step;
  logic                                     al_load;
  phase_t                                   al_phase;
  period_t                                  al_period;

  // tracker figures, none known outside the qualification run
  logic          [READERS-1:0]              q_qual;
  logic          [READERS-1:0]              q_back;
  logic          [READERS-1:0]              q_known;
  logic          [READERS-1:0][READERS-1:0] q_better;
  logic          [READERS-1:0][READERS-1:0] q_near;
  logic          [READERS-1:0][READERS-1:0] q_nearer;
  logic                                     q_preset;
  logic          [READERS-1:0][1:0]         q_rank;
  logic          [READERS-1:0]              q_mask;
  logic                                     al_held;
  int                                       last_pick;

  urn_align #(
    .NUM_READERS (READERS)
  ) dut_align (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .adc_i        (adc),
    .mark_i       (adc_mark),
    .cfg_i        (cfg),
    .ta_i         (ta),
    .mask_i       (mask),
    .step_i       (step),
    .qual_i       (q_qual),
    .qual_back_i  (q_back),
    .qual_known_i (q_known),
    .qual_better_i(q_better),
    .qual_near_i  (q_near),
    .qual_nearer_i(q_nearer),
    .period_i     (period_a),
    .ofs_o        (ofs),
    .acq_load_o   (al_load),
    .acq_phase_o  (al_phase),
    .acq_period_o (al_period),
    .period_held_o(al_held)
  );

  int  errors;

  // ===========================================================================
  // Downstream stand-in: the interpolator and combiner as a delay of seven
  // cycles, the detector as five more
  // ===========================================================================

  cnt_t n_line [FAST_LAT+1];
  int   cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    // cleared in reset, like the block's own delay line of beats
    if (!rst_n) begin
      for (int i = 0; i <= FAST_LAT; i++) begin
        n_line[i] <= '0;
      end
    end else begin
      n_line[0] <= nco_a.n;
      for (int i = 1; i <= FAST_LAT; i++) begin
        n_line[i] <= n_line[i-1];
      end
    end
  end

  // ===========================================================================
  // Stand-in for the detector's last stage: the combined beat delayed to meet
  // its levels and y[k] d[k-1] - y[k-1] d[k] formed on them
  // ===========================================================================

  urn_comb_beat_t [LAT_PDET_FAST-1:0] comb_a_q;
  urn_comb_beat_t [LAT_PDET_FAST-1:0] comb_b_q;
  comb_sample_t                       last_y_a_q;
  comb_sample_t                       last_d_a_q;
  comb_sample_t                       last_y_b_q;
  comb_sample_t                       last_d_b_q;

  function automatic urn_fast_dec_t stand_in(input urn_comb_beat_t beat, input fast_level_t fast,
                                             input comb_sample_t last_y,
                                             input comb_sample_t last_d);
    urn_fast_dec_t out;
    comb_sample_t  y_prev;
    comb_sample_t  d_prev;
    out       = '0;
    out.n     = fast.n;
    out.erase = beat.erase;
    y_prev    = last_y;
    d_prev    = last_d;
    for (int k = 0; k < LANES; k++) begin
      if (cnt_t'(k) < fast.n) begin
        out.ted[k] = ted_t'(longint'(beat.sample[k]) * longint'(d_prev)
                            - longint'(y_prev) * longint'(fast.level[k]));
        y_prev     = beat.sample[k];
        d_prev     = fast.level[k];
      end
    end
    return out;
  endfunction

  always_comb begin
    ted_a = stand_in(comb_a_q[LAT_PDET_FAST-1], fast_a, last_y_a_q, last_d_a_q);
    ted_b = stand_in(comb_b_q[LAT_PDET_FAST-1], fast_b, last_y_b_q, last_d_b_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comb_a_q   <= '0;
      comb_b_q   <= '0;
      last_y_a_q <= '0;
      last_d_a_q <= '0;
      last_y_b_q <= '0;
      last_d_b_q <= '0;
    end else begin
      comb_a_q[0] <= comb_a;
      comb_b_q[0] <= comb_b;
      for (int i = 1; i < LAT_PDET_FAST; i++) begin
        comb_a_q[i] <= comb_a_q[i-1];
        comb_b_q[i] <= comb_b_q[i-1];
      end
      if (fast_a.n != '0) begin
        last_y_a_q <= comb_a_q[LAT_PDET_FAST-1].sample[3'(fast_a.n - cnt_t'(1))];
        last_d_a_q <= fast_a.level[3'(fast_a.n - cnt_t'(1))];
      end
      if (fast_b.n != '0) begin
        last_y_b_q <= comb_b_q[LAT_PDET_FAST-1].sample[3'(fast_b.n - cnt_t'(1))];
        last_d_b_q <= fast_b.level[3'(fast_b.n - cnt_t'(1))];
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic period_t period_code(input real samples);
    return period_t'($rtoi(samples * 4194304.0 + 0.5));
  endfunction

  function automatic phase_t phase_code(input real samples);
    return phase_t'($rtoi(samples * 4194304.0 + (samples < 0 ? -0.5 : 0.5)));
  endfunction

  function automatic real frac(input real value);
    return value - $floor(value);
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic idle_inputs();
    mark       = '0;
    acq_load   = 1'b0;
    acq_phase  = '0;
    acq_period = '0;
    comb_a     = '0;
    comb_b     = '0;
    fast_a     = '0;
    fast_b     = '0;
  endtask

  // apply inputs after a rising edge, step the model on the same edge
  task automatic model_edge();
    for (int k = 0; k < LANES; k++) begin
      tm_set_lane(k, int'(comb_a.sample[k]), int'(comb_a.erase[k]), int'(fast_a.level[k]));
    end
    tm_step(int'(mark.sos), int'(cfg.zone.period), int'(cfg.zone.timing_kp),
            int'(cfg.zone.timing_ki), int'(cfg.glb.freeze.timing), int'(comb_a.ctl.n),
            int'(fast_a.n), int'(acq_load), int'(acq_phase), int'(acq_period));
  endtask

  task automatic check_nco(input string where);
    if (int'(nco_a.n) != tm_out_n()) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR %s cycle %0d: n %0d, model %0d", where, cycle, nco_a.n, tm_out_n());
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if (int'(nco_a.pos[k]) != tm_out_pos(k)) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR %s cycle %0d: pos[%0d] %0d, model %0d", where, cycle, k,
                   nco_a.pos[k], tm_out_pos(k));
        end
      end
    end
  endtask

  // reset every device and the model together
  task automatic resync();
    idle_inputs();
    rst_n = 1'b0;
    tm_reset();
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    model_edge();
  endtask

  // ===========================================================================
  // Random run against the model
  // ===========================================================================

  task automatic random_run();
    int   since_sos;
    int   load_at;
    int   again_at;
    logic sos_next;
    int   same;
    int   ahead;
    int   twice;
    since_sos = 0;
    load_at   = 16;
    again_at  = -1;
    sos_next  = 1'b0;
    same      = 0;
    ahead     = 0;
    twice     = 0;
    for (int c = 0; c < RAND_CYCLES; c++) begin
      @(posedge clk);
      #0.1;
      check_nco("random");
      idle_inputs();

      // sector starts, loads and configuration
      since_sos++;
      if (sos_next || (since_sos > 70 && $urandom_range(0, 99) < 2)) begin
        mark.sos              = 1'b1;
        cfg.zone.period       = period_code(0.9 + 0.002 * real'($urandom_range(0, 1000)));
        cfg.zone.timing_kp    = 4'($urandom_range(0, 15));
        cfg.zone.timing_ki    = 4'($urandom_range(0, 15));
        cfg.glb.freeze.timing = ($urandom_range(0, 3) == 0);
        since_sos             = 0;
        sos_next              = 1'b0;
        // a load on the start's own cycle, where the start wins, or later,
        // sometimes followed by a second load on the next cycle
        load_at               = ($urandom_range(0, 4) == 0) ? 0 : 10 + $urandom_range(0, 20);
        again_at              = ($urandom_range(0, 2) == 0) ? load_at + 1 : -1;
      end

      // a late load on the cycle before the next start
      if (since_sos == 70 && $urandom_range(0, 3) == 0) begin
        load_at  = 70;
        sos_next = 1'b1;
      end
      if (since_sos == load_at || since_sos == again_at) begin
        same       += int'(mark.sos && since_sos == load_at);
        ahead      += int'(sos_next);
        twice      += int'(since_sos == again_at);
        acq_load   = 1'b1;
        acq_period = period_code(0.95 + 2.0 * real'($urandom_range(0, 1000)) / 1000.0);
        acq_phase  = phase_code(-0.12 + 1.1 * real'($urandom_range(0, 1000)) / 1000.0);
      end

      // combined beat of the nco beat six cycles back, decisions five later
      comb_a.ctl.n = n_line[COMB_LAT-1];
      fast_a.n     = n_line[FAST_LAT-1];
      for (int k = 0; k < LANES; k++) begin
        if (cnt_t'(k) < comb_a.ctl.n) begin
          comb_a.sample[k] = comb_sample_t'($urandom_range(0, 4095) - 2048);
          comb_a.erase[k]  = ($urandom_range(0, 99) < 3);
        end
        if (cnt_t'(k) < fast_a.n) begin
          fast_a.level[k] = comb_sample_t'($urandom_range(0, 4095) - 2048);
        end
      end
      comb_b = comb_a;
      fast_b = fast_a;
      model_edge();
    end

    $display("RESULT random: loads on a start's cycle %0d, on the cycle before %0d, twice in a row %0d",
             same, ahead, twice);
    if (same == 0 || ahead == 0 || twice == 0) begin
      errors++;
      $display("ERROR random: a reload collision was never driven");
    end
  endtask

  // ===========================================================================
  // Loop latency: one beat's error, seen by dut_a only
  // ===========================================================================

  task automatic latency_run();
    int issue_cycle;
    int moved_cycle;
    int period_cycle;
    int start;

    @(posedge clk);
    #0.1;
    idle_inputs();
    comb_a.ctl.n          = n_line[COMB_LAT-1];
    comb_b.ctl.n          = n_line[COMB_LAT-1];
    fast_a.n              = n_line[FAST_LAT-1];
    fast_b.n              = n_line[FAST_LAT-1];
    mark.sos              = 1'b1;
    cfg.zone.period       = period_code(1.25);
    cfg.zone.timing_kp    = 4'd0;
    cfg.zone.timing_ki    = 4'd0;
    cfg.glb.freeze.timing = 1'b0;
    for (int c = 0; c < 51; c++) begin
      @(posedge clk);
      #0.1;
      idle_inputs();
      comb_a.ctl.n = n_line[COMB_LAT-1];
      comb_b.ctl.n = n_line[COMB_LAT-1];
      fast_a.n     = n_line[FAST_LAT-1];
      fast_b.n     = n_line[FAST_LAT-1];
      if (c == 20) begin
        acq_load   = 1'b1;
        acq_phase  = phase_code(0.3);
        acq_period = period_code(1.25);
      end
    end

    // the beat on nco_o now is the one whose error is injected
    start       = cycle;
    issue_cycle = cycle;
    moved_cycle = -1;
    period_cycle = -1;
    for (int c = 1; c <= 30; c++) begin
      @(posedge clk);
      #0.1;
      idle_inputs();
      comb_a.ctl.n = n_line[COMB_LAT-1];
      comb_b.ctl.n = n_line[COMB_LAT-1];
      fast_a.n     = n_line[FAST_LAT-1];
      fast_b.n     = n_line[FAST_LAT-1];
      if (cycle - start == COMB_LAT) begin
        comb_a.sample[1] = 12'sd2000;
      end
      if (cycle - start == FAST_LAT) begin
        fast_a.level[0] = 12'sd2000;
      end
      if (moved_cycle < 0 && nco_a != nco_b) begin
        moved_cycle = cycle;
      end
      if (period_cycle < 0 && dut_a.period_now != dut_b.period_now) begin
        period_cycle = cycle;
      end
    end
    $display("RESULT loop latency %0d cycles (nco_o to nco_o), period register after %0d",
             moved_cycle - issue_cycle, period_cycle - issue_cycle);
    if (moved_cycle < 0 || period_cycle < 0) begin
      errors++;
      $display("ERROR the injected error moved nothing");
    end
    if (moved_cycle - issue_cycle != int'(LAT_TIMING_LOOP)) begin
      errors++;
      $display("ERROR loop latency %0d, expected %0d", moved_cycle - issue_cycle,
               LAT_TIMING_LOOP);
    end
    if (period_cycle - issue_cycle != int'(LAT_TIMING_LOOP)) begin
      errors++;
      $display("ERROR period register moved after %0d cycles", period_cycle - issue_cycle);
    end
  endtask

  // ===========================================================================
  // Ninth instant carried into the next beat
  // ===========================================================================

  task automatic ninth_instant_run();
    real period;
    real phase;
    int  total;
    real expect_pos;
    period = 1.0 / 0.9797;
    phase  = -0.18;

    @(posedge clk);
    #0.1;
    idle_inputs();
    acq_load   = 1'b1;
    acq_phase  = phase_code(phase);
    acq_period = period_code(period);
    for (int c = 0; c < 3; c++) begin
      model_edge();
      @(posedge clk);
      #0.1;
      check_nco("ninth");
      idle_inputs();
    end

    // first loaded beat: eight instants from -0.18, the ninth at 7.986 is held back
    if (nco_a.n != 4'd8) begin
      errors++;
      $display("ERROR ninth: first beat n %0d", nco_a.n);
    end
    expect_pos = phase + 8.0 * (real'(period_code(period)) / 4194304.0) - 8.0;
    idle_inputs();
    model_edge();
    @(posedge clk);
    #0.1;
    check_nco("ninth");
    $display("RESULT ninth instant: next beat starts at %f, expected %f, n %0d",
             real'(nco_a.pos[0]) / 4096.0, expect_pos, nco_a.n);
    if (abs_real(real'(nco_a.pos[0]) / 4096.0 - expect_pos) > 1.0 / 2048.0 || nco_a.n != 4'd8) begin
      errors++;
      $display("ERROR ninth: carried instant lost");
    end

    // no instant lost or repeated over 2000 beats
    total = 0;
    for (int c = 0; c < 2000; c++) begin
      total += int'(nco_a.n);
      idle_inputs();
      model_edge();
      @(posedge clk);
      #0.1;
      check_nco("count");
    end
    expect_pos = (16000.0 + 0.18) / (real'(period_code(period)) / 4194304.0);
    $display("RESULT instants over 2000 beats %0d, expected %f", total, expect_pos);
    if (abs_real(real'(total) - expect_pos) > 1.0) begin
      errors++;
      $display("ERROR instant count");
    end
  endtask

  // ===========================================================================
  // Closed loop on a 1 + D channel with ideal decisions
  // ===========================================================================

  task automatic closed_loop_run(input real t_true, input real phase_err, input real period_err,
                                 input int kp, input int ki);
    localparam int unsigned Ring = 16;
    localparam int unsigned Bits = 24000;
    urn_comb_beat_t comb_ring[Ring];
    fast_level_t    fast_ring[Ring];
    logic           bits[Bits];
    real            tau0;
    real            amp;
    real            err_sum;
    real            err_sq;
    int             err_cnt;
    int             beats;
    real            period_end;
    int             last_near;
    int             slips;

    amp   = 1000.0;
    tau0  = 0.4;
    beats = 2400;
    for (int j = 0; j < Bits; j++) begin
      bits[j] = 1'($urandom_range(0, 1));
    end
    for (int i = 0; i < Ring; i++) begin
      comb_ring[i] = '0;
      fast_ring[i] = '0;
    end
    err_sum   = 0.0;
    err_sq    = 0.0;
    err_cnt   = 0;
    last_near = -1;
    slips     = 0;

    // sector start with the loop gains, then the load
    idle_inputs();
    mark.sos              = 1'b1;
    cfg.zone.period       = period_code(t_true);
    cfg.zone.timing_kp    = 4'(kp);
    cfg.zone.timing_ki    = 4'(ki);
    cfg.glb.freeze.timing = 1'b0;
    model_edge();
    @(posedge clk);
    #0.1;
    check_nco("loop");
    idle_inputs();
    acq_load   = 1'b1;
    acq_phase  = phase_code(tau0 + phase_err);
    acq_period = period_code(t_true * (1.0 + period_err));
    for (int c = 0; c < 3; c++) begin
      model_edge();
      @(posedge clk);
      #0.1;
      if (c < 2) begin
        check_nco("loop");
      end
      idle_inputs();
    end

    // the last FAST_LAT cycles only drain the beats in flight
    for (int b = 0; b < beats + int'(FAST_LAT); b++) begin
      urn_comb_beat_t cb;
      fast_level_t    fb;
      check_nco("loop");

      // samples and ideal levels of the beat now on nco_o
      cb       = '0;
      fb       = '0;
      cb.ctl.n = (b < beats) ? nco_a.n : '0;
      fb.n     = cb.ctl.n;
      for (int k = 0; k < LANES; k++) begin
        if (cnt_t'(k) < cb.ctl.n) begin
          real x;
          real y;
          int  near;
          x    = 8.0 * real'(b) + real'(nco_a.pos[k]) / 4096.0;
          near = $rtoi($floor((x - tau0) / t_true + 0.5));
          y    = 0.0;
          for (int j = near - 2; j <= near + 2; j++) begin
            real t;
            t = x - (tau0 + real'(j) * t_true);
            if (j >= 1 && j < Bits && t > -t_true / 2.0 && t < 1.5 * t_true) begin
              y += (bits[j] ? amp : -amp) * 0.5 * (1.0 + $cos(Pi * (t - t_true / 2.0) / t_true));
            end
          end
          cb.sample[k] = comb_sample_t'($rtoi(y));
          if (near >= 1 && near < Bits) begin
            fb.level[k] = comb_sample_t'($rtoi(0.5 * amp * ((bits[near] ? 1.0 : -1.0)
                                                            + (bits[near-1] ? 1.0 : -1.0))));
          end
          // every instant must take the bit after the one before
          if (last_near >= 0 && near != last_near + 1) begin
            slips++;
          end
          last_near = near;
          if (b >= beats - 400 && b < beats) begin
            err_sum += x - (tau0 + real'(near) * t_true);
            err_sq  += (x - (tau0 + real'(near) * t_true)) ** 2;
            err_cnt++;
          end
        end
      end
      comb_ring[(b+COMB_LAT)%Ring] = cb;
      fast_ring[(b+FAST_LAT)%Ring] = fb;

      idle_inputs();
      comb_a                   = comb_ring[b%Ring];
      fast_a                   = fast_ring[b%Ring];
      comb_ring[b%Ring]        = '0;
      fast_ring[b%Ring]        = '0;
      model_edge();
      @(posedge clk);
      #0.1;
    end
    period_end = real'(dut_a.period_now) / 4194304.0;
    $display("RESULT closed loop T %f, start error %f sample and %f%%: phase error %f mean,",
             t_true, phase_err, 100.0 * period_err, err_sum / real'(err_cnt));
    $display("RESULT   %f RMS (samples) over the last 400 beats, period %f (%f%%), %0d slips",
             $sqrt(err_sq / real'(err_cnt)), period_end, 100.0 * (period_end - t_true) / t_true,
             slips);
    if (slips != 0 || abs_real(err_sum / real'(err_cnt)) > 0.05 * t_true
        || abs_real(period_end - t_true) > 0.0005 * t_true) begin
      errors++;
      $display("ERROR closed loop did not lock");
    end

    idle_inputs();
  endtask

  // ===========================================================================
  // Acquisition: preambles of three readers from the double-precision generator
  // ===========================================================================

  localparam int  Points = 5;
  localparam real PointRate[Points]   = '{0.40, 0.40, 0.70, 0.97, 0.97};
  localparam real PointOffset[Points] = '{-0.01, 0.01, 0.0, -0.01, 0.01};
  localparam int  PointKp[Points]     = '{4, 4, 5, `LOOP_KP_FAST, `LOOP_KP_FAST};
  localparam int  PointKi[Points]     = '{4, 4, 5, `LOOP_KI_FAST, `LOOP_KI_FAST};
  localparam real Amp[READERS]        = '{12.9, 12.2, 11.6};
  localparam int  Threshold           = 300;
  localparam real Sigma               = 0.8;

  typedef struct {
    int  runs;
    int  loads;
    real per_sq;
    real per_max;
    real zp_sq;
    real zp_max;
    real rel_sq;
    real rel_max;
    int  rel_cnt;
    int  unlocked;
    int  outside;
    real limit;
  } acq_stat_t;

  acq_stat_t stat[Points];

  function automatic int rate_code(input real rate);
    return $rtoi(rate * 16777216.0 + 0.5);
  endfunction

  // sub-window length in bits, 32 from 79% and 35 below
  function automatic int subwin_bits(input int code);
    return (code >= 'hCA3D71) ? 32 : 35;
  endfunction

  // last window beat: the beat of the last sample below three sub-windows
  function automatic int last_window_beat(input int code);
    longint limit;
    int     i;
    limit = 64'(3 * subwin_bits(code)) << 24;
    i     = 0;
    while (longint'((i + 1) / 8) * longint'(8 * code) + longint'((i + 1) % 8) * longint'(code / 4096 * 4096) < limit) begin
      i++;
    end
    return i / 8;
  endfunction

  // one preamble; kind 0 plain, 1 TA on one reader, 2 weak reader, 3 TA on all,
  // 4 incoherent reader 1 or 2
  task automatic acq_one(input int pt, input int kind, input int run);
    real    rate_true;
    real    period_true;
    real    delay[READERS];
    real    amp[READERS];
    real    zero_phase;
    int     code;
    int     last;
    int     apply;
    int     special;
    int     ta_beat;
    int     load_cycle;
    int     pick;
    ofs_t   ofs_start[READERS];
    logic   keep[READERS];
    logic   held_case;
    logic   held_seen;
    logic   stand_in;
    period_t held_expect;

    rate_true   = PointRate[pt] * (1.0 + PointOffset[pt]);
    period_true = 1.0 / rate_true;
    code        = rate_code(PointRate[pt]);
    last        = last_window_beat(code);
    apply       = last + 7;
    zero_phase  = 1.5 * ag_uniform();
    special     = $rtoi(3.0 * ag_uniform());
    ta_beat     = 1 + $rtoi(real'(last - 1) * ag_uniform());

    // reader 0 has no delay, the others 0 to 48 samples; zones off by 0.4
    cfg = '0;
    for (int r = 0; r < READERS; r++) begin
      real zone;
      delay[r] = (r == 0) ? 0.0 : 48.0 * ag_uniform();
      amp[r]   = Amp[r] * (0.9 + 0.2 * ag_uniform());
      zone     = (r == 0) ? 0.0 : delay[r] + 0.8 * ag_uniform() - 0.4;
      if (zone < 0.0) zone = 0.0;
      cfg.zone.delay[r] = delay_t'($rtoi(zone * 64.0 + 0.5));
      keep[r] = 1'b0;
    end
    if (kind == 2) begin
      amp[special]  = 1.0;
      keep[special] = 1'b1;
    end
    if (kind == 1) begin
      keep[special] = 1'b1;
    end
    if (kind == 4) begin
      special       = 1 + special % 2;
      keep[special] = 1'b1;
    end
    for (int r = 0; r < READERS; r++) begin
      ag_reader(r, delay[r], amp[r]);
    end
    ag_flip((kind == 4) ? special : -1, 40.0, 4, 2.0);
    ag_make(rate_true, 4.0 * ag_uniform(), Sigma, 1.0,
            (kind == 1) ? special : ((kind == 3) ? -2 : -1), 8 * ta_beat);

    cfg.zone.rate        = rate_t'(code);
    cfg.zone.period      = period_code(1.0 / PointRate[pt]);
    cfg.zone.corr_thr    = 12'(Threshold);
    cfg.zone.zero_phase  = 12'($rtoi(zero_phase * 1024.0 + 0.5));
    cfg.load_preset      = q_preset;
    cfg.zone.reader_rank[READERS-1:0] = q_rank;
    mask = q_mask;
    step = '0;

    // unqualified and masked readers keep their offsets, and with no
    // qualified reader present the period is held; while the zone entry's
    // order stands in, a reader of rank 3 is not qualified
    stand_in  = q_preset || (q_known & q_mask) == '0;
    held_case = 1'b1;
    held_seen = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      logic qualified;
      qualified = q_known[r] && q_mask[r] && q_qual[r];
      for (int o = 0; o < READERS; o++) begin
        if (o != r && q_known[o] && q_mask[o] && !q_near[r][o]) begin
          qualified = 1'b0;
        end
      end
      qualified = stand_in ? q_rank[r] != 2'd3 : qualified;
      if (!qualified || !q_mask[r]) begin
        keep[r] = 1'b1;
      end
      if (qualified && q_mask[r]) begin
        held_case = 1'b0;
      end
    end

    load_cycle = -1;
    for (int c = 0; c <= last + 16; c++) begin
      adc_mark     = '0;
      adc_mark.sos = (c == 0);
      for (int r = 0; r < READERS; r++) begin
        adc[r].valid    = 1'b1;
        adc[r].overload = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          adc[r].sample[l] = adc_sample_t'(ag_sample(r, 8 * c + l));
        end
        // the front end flags the TA of a beat LAT_FE cycles later
        ta[r] = (kind == 3 && c >= int'(LAT_FE))
                || (kind == 1 && r == special && c >= ta_beat + int'(LAT_FE));
      end
      if (c == 0) begin
        held_expect = q_preset ? cfg.zone.period : period_a;
      end
      @(posedge clk);
      #0.1;
      if (al_held) begin
        held_seen = 1'b1;
      end
      if (c == 5) begin
        ofs_start = '{ofs[0], ofs[1], ofs[2]};
      end
      if (al_load) begin
        load_cycle = c + 1;
      end
    end
    adc_mark = '0;
    ta       = '0;
    stat[pt].runs++;

    // no clean reader: no load and no offset moves
    if (kind == 3) begin
      if (load_cycle >= 0) begin
        errors++;
        $display("ERROR acquisition %0d: load without a clean reader", run);
      end
      for (int r = 0; r < READERS; r++) begin
        if (ofs[r] != ofs_start[r]) begin
          errors++;
          $display("ERROR acquisition %0d: reader %0d moved without a clean reader", run, r);
        end
      end
      return;
    end
    if (load_cycle != last + 9 + int'(LAT_SKEW)) begin
      errors++;
      $display("ERROR acquisition %0d: load on cycle %0d, expected %0d", run, load_cycle,
               last + 9 + int'(LAT_SKEW));
      return;
    end
    stat[pt].loads++;

    pick = -1;
    for (int r = 0; r < READERS; r++) begin
      if (dut_align.u_est.pick_q[r]) pick = r;
    end
    last_pick = pick;
    if (pick < 0 || (keep[pick] && !held_case)) begin
      errors++;
      $display("ERROR acquisition %0d: estimator reader %0d", run, pick);
      return;
    end
    keep[pick] = 1'b1;
    if (held_seen != held_case) begin
      errors++;
      $display("ERROR acquisition %0d: period held flag %0d, expected %0d", run, held_seen,
               held_case);
    end
    if (held_case && al_period != held_expect) begin
      errors++;
      $display("ERROR acquisition %0d: period %h, held period %h", run, al_period, held_expect);
    end

    // offsets: held readers keep theirs, the others against the true delays
    for (int r = 0; r < READERS; r++) begin
      real rel;
      real truth;
      real err;
      if (keep[r]) begin
        if (ofs[r] != ofs_start[r]) begin
          errors++;
          $display("ERROR acquisition %0d: reader %0d moved from %0d to %0d", run, r,
                   ofs_start[r], ofs[r]);
        end
        continue;
      end
      rel   = real'(ofs[r] - ofs[pick]) / 4096.0;
      truth = delay[r] - delay[pick];
      err   = abs_real(rel - truth) * rate_true;
      stat[pt].rel_sq += err ** 2;
      stat[pt].rel_cnt++;
      if (err > stat[pt].rel_max) stat[pt].rel_max = err;
    end

    if (held_case) begin
      return;
    end

    // zero phase and period against the generator
    begin
      real expect_phase;
      real diff;
      real per_err;
      expect_phase = ag_expect_phase(pick, real'(ofs[pick]) / 4096.0, apply, zero_phase,
                                     real'(SKEW_BASE));
      diff         = real'(al_phase) / 4194304.0 - expect_phase;
      if (diff > period_true / 2.0) diff -= period_true;
      if (diff < -period_true / 2.0) diff += period_true;
      per_err = real'(al_period) / 4194304.0 * rate_true - 1.0;
      stat[pt].zp_sq  += (diff * rate_true) ** 2;
      stat[pt].per_sq += per_err ** 2;
      if (abs_real(diff * rate_true) > stat[pt].zp_max) stat[pt].zp_max = abs_real(diff * rate_true);
      if (abs_real(per_err) > stat[pt].per_max) stat[pt].per_max = abs_real(per_err);
      if (abs_real(per_err) >= stat[pt].limit) begin
        stat[pt].outside++;
        errors++;
        $display("ERROR acquisition %0d at %0.2f%%: period error %f%% outside the pull-in range",
                 run, 100.0 * rate_true, 100.0 * per_err);
      end

      // the loop must lock from what the estimator delivered
      if (tm_locks(rate_true, diff, per_err, PointKp[pt], PointKi[pt], run) == 0) begin
        stat[pt].unlocked++;
        errors++;
        $display("ERROR acquisition %0d at %0.2f%%: no lock from %f bit and %f%%", run,
                 100.0 * rate_true, diff * rate_true, 100.0 * per_err);
      end
    end
  endtask

  task automatic acq_sweep();
    int run;
    run = 0;
    for (int pt = 0; pt < Points; pt++) begin
      int  code;
      real lever;
      stat[pt] = '{default: 0};
      code  = rate_code(PointRate[pt]);
      // last sub-window centre at bit 2.5 S to the apply beat, in samples
      lever = real'(8 * (last_window_beat(code) + 7) - int'(SKEW_BASE))
              - 2.5 * real'(subwin_bits(code)) / PointRate[pt];
      stat[pt].limit = 1.0e-4 * real'(tm_margin(PointRate[pt] * (1.0 + PointOffset[pt]),
                                                 PointKp[pt], PointKi[pt], GearBits, MarginRuns,
                                                 lever));
      for (int i = 0; i < AcqRuns; i++) begin
        int kind;
        kind = (i % 8 == 3) ? 1 : ((i % 8 == 7) ? 2 : 0);
        acq_one(pt, kind, run);
        run++;
        @(posedge clk);
        #0.1;
      end
    end
    acq_one(4, 3, run);

    for (int pt = 0; pt < Points; pt++) begin
      $display("RESULT acquisition at %0.2f%% of the sample rate, %0d preambles, %0d loads:",
               100.0 * PointRate[pt] * (1.0 + PointOffset[pt]), stat[pt].runs, stat[pt].loads);
      $display("RESULT   period error %.4f%% RMS, %.4f%% largest, pull-in range %.2f%%",
               100.0 * $sqrt(stat[pt].per_sq / real'(stat[pt].loads)), 100.0 * stat[pt].per_max,
               100.0 * stat[pt].limit);
      $display("RESULT   zero phase error %.4f bit RMS, %.4f bit largest",
               $sqrt(stat[pt].zp_sq / real'(stat[pt].loads)), stat[pt].zp_max);
      $display("RESULT   relative offset error %.4f bit RMS, %.4f bit largest, target 0.0625 RMS",
               $sqrt(stat[pt].rel_sq / real'(stat[pt].rel_cnt)), stat[pt].rel_max);
      $display("RESULT   outside the pull-in range %0d, loops not locked %0d", stat[pt].outside,
               stat[pt].unlocked);
      if ($sqrt(stat[pt].rel_sq / real'(stat[pt].rel_cnt)) > 1.0 / 16.0) begin
        errors++;
        $display("ERROR relative offsets above 1/16 bit RMS");
      end
    end
  endtask

  // ===========================================================================
  // Coherence test
  // ===========================================================================

  // Four periods of reader 1 or 2 around bit 48 are doubled and turned by half
  // a cycle in turn. Its whole-window sum stays above the threshold, but it
  // fails the coherence test, so it keeps its offset and is not the anchor.
  task automatic coherence_run();
    int run;
    int errors_before;
    run           = 200000;
    errors_before = errors;
    for (int i = 0; i < 20; i++) begin
      acq_one(i % Points, 4, run++);
      @(posedge clk);
      #0.1;
    end
    $display("RESULT coherence: 20 preambles with an incoherent reader, %0d errors",
             errors - errors_before);
  endtask

  // ===========================================================================
  // Qualification, anchor hand-over on quality and the held period
  // ===========================================================================

  // home_o gives the stand-in while home is away on its quality
  task automatic qual_expect(input string what, input int pick, input int home);
    $display("RESULT qualification: %s: anchor %0d, home %0d", what, last_pick, dut_align.home_o);
    if (last_pick != pick || int'(dut_align.home_o) != home) begin
      errors++;
      $display("ERROR qualification: %s: anchor %0d and home %0d, expected %0d and %0d", what,
               last_pick, dut_align.home_o, pick, home);
    end
  endtask

  // Reader 1 ranks last in the figures, reader 0 ahead of reader 2.
  task automatic qual_run();
    int run;
    run      = 100000;
    q_better = '0;
    q_better[0][1] = 1'b1;
    q_better[0][2] = 1'b1;
    q_better[2][1] = 1'b1;

    q_preset = 1'b1;
    acq_one(2, 0, run++);
    qual_expect("preset load, equal ranks", 0, 0);

    q_preset = 1'b0;
    q_known  = '1;
    q_qual   = 3'b101;
    q_back   = 3'b101;
    acq_one(2, 0, run++);
    qual_expect("reader 1 not qualified", 0, 0);

    q_qual = 3'b110;
    q_back = 3'b110;
    acq_one(2, 0, run++);
    qual_expect("home below the threshold", 1, 1);

    q_qual = 3'b111;
    q_back = 3'b110;
    acq_one(2, 0, run++);
    qual_expect("home qualified below the hand-back level", 1, 1);

    q_back = 3'b111;
    acq_one(2, 0, run++);
    qual_expect("home at the hand-back level", 0, 0);

    q_qual = 3'b000;
    q_back = 3'b000;
    acq_one(2, 0, run++);
    qual_expect("no reader qualified, period held", 0, 0);

    // rank 3 in the zone entry's order while no figure is known
    q_preset = 1'b1;
    q_known  = '0;
    q_qual   = '0;
    q_back   = '0;
    q_better = '0;
    q_rank   = {2'd0, 2'd0, 2'd3};
    acq_one(2, 0, run++);
    qual_expect("preset load, reader 0 of rank 3", 1, 1);

    q_preset = 1'b0;
    q_rank   = {2'd0, 2'd3, 2'd0};
    acq_one(2, 0, run++);
    qual_expect("no figure known, home of rank 3", 2, 2);

    q_preset = 1'b1;
    q_rank   = {2'd0, 2'd0, 2'd3};
    q_mask   = 3'b001;
    acq_one(2, 0, run++);
    qual_expect("preset load, reader 0 of rank 3 alone, period held", 0, 0);

    q_rank   = '0;
    q_mask   = '1;

    // reader 0 more than an eighth above the others, then left out of the
    // zone entry at the sector start while the ports still show its figure
    q_preset     = 1'b0;
    q_known      = '1;
    q_qual       = '1;
    q_back       = '1;
    q_near[1][0] = 1'b0;
    q_near[2][0] = 1'b0;
    q_nearer     = q_near;
    acq_one(2, 0, run++);
    qual_expect("reader 0 far above the others", 0, 0);

    q_mask = 3'b110;
    acq_one(2, 0, run++);
    qual_expect("reader 0 left out with its figure on the ports", 1, 0);

    q_mask   = '1;
    q_near   = '1;
    q_nearer = '1;
  endtask

  // ===========================================================================
  // Offset steps after the load, none during acquisition
  // ===========================================================================

  task automatic step_run();
    ofs_t   expect_ofs[READERS];
    int     bad;
    int     last;
    bad  = 0;
    last = last_window_beat(rate_code(0.70));

    // a load first, then random and clamping steps against a running sum
    acq_one(2, 0, -1);
    for (int r = 0; r < READERS; r++) begin
      expect_ofs[r] = ofs[r];
    end
    for (int c = 0; c < 300; c++) begin
      for (int r = 0; r < READERS; r++) begin
        int s;
        s       = (c % 50 < 25) ? $urandom_range(0, 6000) - 3000 : 60000 - 120000 * (c / 100 % 2);
        step[r] = ofs_t'(s);
      end
      @(posedge clk);
      #0.1;
      for (int r = 0; r < READERS; r++) begin
        int next;
        next = int'(expect_ofs[r]) + int'(step[r]);
        if (next < -2 * 4096) next = -2 * 4096;
        if (next > 52 * 4096) next = 52 * 4096;
        expect_ofs[r] = ofs_t'(next);
        if (ofs[r] != expect_ofs[r]) bad++;
      end
    end

    // steps stop at the sector start and resume after the new load
    cfg.load_preset = 1'b0;
    for (int c = 0; c <= last + 16; c++) begin
      adc_mark     = '0;
      adc_mark.sos = (c == 0);
      for (int r = 0; r < READERS; r++) begin
        step[r] = ofs_t'($urandom_range(0, 200) - 100);
      end
      @(posedge clk);
      #0.1;
      for (int r = 0; r < READERS; r++) begin
        if (c < last + 11 && ofs[r] != expect_ofs[r]) bad++;
      end
    end
    step     = '0;
    adc_mark = '0;
    $display("RESULT offset steps: %0d mismatches against a running sum", bad);
    if (bad != 0) begin
      errors++;
      $display("ERROR offset steps");
    end
  endtask

  // ===========================================================================
  // Block normalization of the reader CORDIC inputs, from the correlator sums
  // ===========================================================================

  // s = max(n, 18) - 14, with n the bit length of the larger folded part
  function automatic int norm_shift_of(input longint re, input longint im);
    longint folded;
    int     length;
    folded = (re < 0 ? -re - 1 : re) | (im < 0 ? -im - 1 : im);
    length = 18;
    for (int b = 0; b < 62; b++) begin
      if (folded[b] && b + 1 > length) begin
        length = b + 1;
      end
    end
    return length - 14;
  endfunction

  int norm_checks;

  // The shift follows the sums one cycle late, and both parts of a phasor are
  // the complete sums shifted by it, kept to 16 bits.
  for (genvar r = 0; r < READERS; r++) begin : g_norm_check
    longint whole_before_re;
    longint whole_before_im;
    longint last_before_re;
    longint last_before_im;
    logic   before_valid;

    always @(negedge clk) begin
      longint      whole_re;
      longint      whole_im;
      longint      last_re;
      longint      last_im;
      logic [15:0] want_re;
      logic [15:0] want_im;
      int          shift;
      whole_re = longint'(dut_align.g_reader[r].u_corr.whole_re_q);
      whole_im = longint'(dut_align.g_reader[r].u_corr.whole_im_q);
      last_re  = longint'(dut_align.g_reader[r].u_corr.acc_re_q[2]);
      last_im  = longint'(dut_align.g_reader[r].u_corr.acc_im_q[2]);
      if (!rst_n) begin
        before_valid = 1'b0;
      end else begin
        shift   = int'(dut_align.g_reader[r].u_corr.whole_shift_q);
        want_re = 16'(whole_re >>> shift);
        want_im = 16'(whole_im >>> shift);
        if ((before_valid && shift != norm_shift_of(whole_before_re, whole_before_im))
            || dut_align.g_reader[r].u_corr.whole_re_o != want_re
            || dut_align.g_reader[r].u_corr.whole_im_o != want_im) begin
          errors++;
          $display("ERROR cycle %0d: reader %0d whole-window phasor %0d %0d shift %0d, expected %0d %0d",
                   cycle, r, dut_align.g_reader[r].u_corr.whole_re_o,
                   dut_align.g_reader[r].u_corr.whole_im_o, shift, $signed(want_re),
                   $signed(want_im));
        end
        shift   = int'(dut_align.g_reader[r].u_corr.last_shift_q);
        want_re = 16'(last_re >>> shift);
        want_im = 16'(last_im >>> shift);
        if ((before_valid && shift != norm_shift_of(last_before_re, last_before_im))
            || dut_align.g_reader[r].u_corr.last_re_o != want_re
            || dut_align.g_reader[r].u_corr.last_im_o != want_im) begin
          errors++;
          $display("ERROR cycle %0d: reader %0d last sub-window phasor %0d %0d shift %0d, expected %0d %0d",
                   cycle, r, dut_align.g_reader[r].u_corr.last_re_o,
                   dut_align.g_reader[r].u_corr.last_im_o, shift, $signed(want_re),
                   $signed(want_im));
        end
        before_valid = 1'b1;
        if (r == 0) begin
          norm_checks++;
        end
      end
      whole_before_re = whole_re;
      whole_before_im = whole_im;
      last_before_re  = last_re;
      last_before_im  = last_im;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors      = 0;
    cycle       = 0;
    norm_checks = 0;
    rst_n       = 1'b0;
    cfg         = '0;
    adc         = '0;
    adc_mark    = '0;
    ta          = '0;
    mask        = '1;
    step        = '0;
    q_qual      = '0;
    q_back      = '0;
    q_known     = '0;
    q_better    = '0;
    q_near      = '1;
    q_nearer    = '1;
    q_preset    = 1'b1;
    q_rank      = '0;
    q_mask      = '1;
    idle_inputs();
    cfg.zone.period = period_code(2.0);
    tm_reset();
    ag_seed(1);
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    model_edge();

    random_run();
    latency_run();

    resync();
    ninth_instant_run();
    closed_loop_run(1.0 / 0.9797, `LOOP_PH_FAST, `LOOP_PER_FAST, `LOOP_KP_FAST, `LOOP_KI_FAST);
    foreach (MarginErr[i]) begin
      closed_loop_run(1.0 / 0.9797, 69.4 * MarginErr[i], MarginErr[i], `LOOP_KP_FAST,
                      `LOOP_KI_FAST);
    end
    closed_loop_run(1.0 / 0.396, -90.3 * 0.0036, -0.0036, 4, 4);
    closed_loop_run(1.0 / 0.396, 90.3 * 0.0036, 0.0036, 4, 4);

    acq_sweep();
    coherence_run();
    qual_run();
    step_run();
    $display("RESULT block normalization: %0d cycles checked on every reader", norm_checks);

    if (errors == 0) begin
      $display("PASS tb_timing");
    end else begin
      $display("FAIL tb_timing: %0d errors", errors);
      $error("tb_timing failed");
    end
    $finish;
  end

endmodule
