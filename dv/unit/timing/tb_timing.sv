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
                                        input int gear, input int runs);
  import "DPI-C" function int tm_out_pos(input int lane);

  localparam int unsigned READERS     = 3;
  localparam int unsigned COMB_LAT    = LAT_INTERP + LAT_COMB;
  localparam int unsigned FAST_LAT    = COMB_LAT + LAT_PDET_FAST;
  localparam int unsigned RAND_CYCLES = 6000;
  localparam real         Pi          = 3.14159265358979;
  localparam real         MarginErr[4] = '{-0.0022, -0.0015, 0.0015, 0.0022};
  localparam int unsigned MarginRuns   = 20;

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  urn_mark_t       mark;
  urn_sector_cfg_t cfg;
  urn_comb_beat_t  comb_a;
  urn_comb_beat_t  comb_b;
  urn_fast_dec_t   fast_a;
  urn_fast_dec_t   fast_b;
  logic            acq_load;
  phase_t          acq_phase;
  period_t         acq_period;
  urn_nco_beat_t   nco_a;
  urn_nco_beat_t   nco_b;

  // dut_a is checked against the model, dut_b is its twin for the latency run
  urn_timing dut_a (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .mark_i       (mark),
    .cfg_i        (cfg),
    .comb_i       (comb_a),
    .fast_i       (fast_a),
    .acq_load_i   (acq_load),
    .acq_phase_i  (acq_phase),
    .acq_period_i (acq_period),
    .nco_o        (nco_a)
  );

  urn_timing dut_b (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .mark_i       (mark),
    .cfg_i        (cfg),
    .comb_i       (comb_b),
    .fast_i       (fast_b),
    .acq_load_i   (acq_load),
    .acq_phase_i  (acq_phase),
    .acq_period_i (acq_period),
    .nco_o        (nco_b)
  );

  urn_adc_beat_t [READERS-1:0]              adc;
  urn_mark_t                                adc_mark;
  logic          [READERS-1:0]              ta;
  logic          [READERS-1:0]              mask;
  ofs_t          [READERS-1:0]              ofs;
  logic                                     al_load;
  phase_t                                   al_phase;
  period_t                                  al_period;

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
    .branch_i     ('0),
    .err_i        ('0),
    .deep_i       ('0),
    .ofs_o        (ofs),
    .acq_load_o   (al_load),
    .acq_phase_o  (al_phase),
    .acq_period_o (al_period)
  );

  int  errors;
  real acq_phase_err;
  real acq_period_err;
  real rel_sq;
  real zp_sq;
  real per_sq;
  int  rel_cnt;
  int  zp_cnt;
  real rate_sq_zp[2];
  real rate_sq_per[2];
  real rate_max_zp[2];
  real rate_max_per[2];
  int  rate_cnt[2];

  // ===========================================================================
  // Downstream stand-in: the interpolator and combiner as a delay of six
  // cycles, the detector as five more
  // ===========================================================================

  cnt_t n_line [FAST_LAT+1];
  int   cycle;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    n_line[0] <= nco_a.n;
    for (int i = 1; i <= FAST_LAT; i++) begin
      n_line[i] <= n_line[i-1];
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
    if (moved_cycle - issue_cycle != int'(LAT_TIMING_LOOP)) begin
      errors++;
      $display("ERROR loop latency %0d, expected %0d", moved_cycle - issue_cycle,
               LAT_TIMING_LOOP);
    end
    if (period_cycle - issue_cycle != int'(LAT_TIMING_LOOP) - 1) begin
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
    urn_fast_dec_t  fast_ring[Ring];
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
      urn_fast_dec_t  fb;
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
  // Alignment estimator: preamble of three readers
  // ===========================================================================

  typedef struct {
    string name;
    real   rate_nom;
    real   rate_true;
    real   delay[READERS];      // zone delay
    real   residual[READERS];   // true delay minus zone delay
    real   amp[READERS];
    logic  ta_on[READERS];
    real   zero_phase;
    int    thr;
    int    expect_pick;         // -1 when no load is expected
    logic  keep[READERS];       // offset must not move
    int    expect_members;      // readers in the mean phase advance, -1 unchecked
  } align_case_t;

  task automatic align_run(input align_case_t tc);
    int   load_cycle;
    int   members;
    int   sos_cycle;
    real  period_true;
    real  phase0;
    ofs_t ofs_zone [READERS];
    real  worst;

    period_true = 1.0 / tc.rate_true;
    phase0      = 0.001 * real'($urandom_range(0, 999));
    worst       = 0.0;

    cfg.zone.rate       = rate_t'($rtoi(tc.rate_nom * 16777216.0 + 0.5));
    cfg.zone.period     = period_code(1.0 / tc.rate_nom);
    cfg.zone.corr_thr   = 12'(tc.thr);
    cfg.zone.zero_phase = 12'($rtoi(tc.zero_phase * 1024.0));
    cfg.load_preset     = 1'b1;
    for (int r = 0; r < READERS; r++) begin
      cfg.zone.delay[r] = delay_t'($rtoi(tc.delay[r] * 64.0 + 0.5));
      ofs_zone[r]       = ofs_t'(cfg.zone.delay[r]) <<< 6;
    end
    mask = '1;

    load_cycle = -1;
    for (int b = 0; b < 48; b++) begin
      @(posedge clk);
      #0.1;
      if (b == 0) begin
        sos_cycle = cycle;
      end
      adc_mark     = '0;
      adc_mark.sos = (b == 0);
      for (int r = 0; r < READERS; r++) begin
        adc[r].valid    = 1'b1;
        adc[r].overload = 1'b0;
        for (int l = 0; l < LANES; l++) begin
          real m;
          real v;
          m = real'(8 * b + l) + tc.delay[r] + tc.residual[r];
          // third harmonic of the pattern, removed by the anti-alias filter above Nyquist
          v = tc.amp[r] * $cos(2.0 * Pi * (m * tc.rate_true / 4.0 + phase0))
              + real'($urandom_range(0, 200)) / 100.0 - 1.0;
          if (3.0 * tc.rate_true / 4.0 < 0.5) begin
            v += 0.12 * tc.amp[r] * $cos(6.0 * Pi * (m * tc.rate_true / 4.0 + phase0));
          end
          if (v > 31.0) v = 31.0;
          if (v < -32.0) v = -32.0;
          adc[r].sample[l] = adc_sample_t'($rtoi(v + (v < 0 ? -0.5 : 0.5)));
        end
        // TA as seen after the front end, over the window beats
        ta[r] = tc.ta_on[r] && b >= 5 && b <= 20;
      end
      // members of the mean are decided on cycle 19
      if (dut_align.cyc_q == 5'd19) begin
        members = int'(dut_align.member_d);
      end
      if (al_load && load_cycle < 0) begin
        load_cycle = cycle - sos_cycle;
      end
    end

    // when the load came, the registers still hold it
    if (tc.expect_pick < 0) begin
      if (load_cycle >= 0) begin
        errors++;
        $display("ERROR %s: load without a clean reader", tc.name);
      end
      for (int r = 0; r < READERS; r++) begin
        if (ofs[r] != ofs_zone[r]) begin
          errors++;
          $display("ERROR %s: reader %0d offset moved", tc.name, r);
        end
      end
      $display("RESULT align %s: no clean reader, no load, offsets kept", tc.name);
      return;
    end

    if (load_cycle != 22) begin
      errors++;
      $display("ERROR %s: load on cycle %0d, expected 22", tc.name, load_cycle);
    end

    for (int r = 0; r < READERS; r++) begin
      int  e;
      real rel;
      real truth;
      e = tc.expect_pick;
      if (r == e || tc.keep[r]) begin
        if (ofs[r] != ofs_zone[r]) begin
          errors++;
          $display("ERROR %s: reader %0d offset moved from %0d to %0d", tc.name, r,
                   ofs_zone[r], ofs[r]);
        end
        continue;
      end
      rel   = real'(ofs[r] - ofs[e]) / 4096.0;
      truth = (tc.delay[r] + tc.residual[r]) - (tc.delay[e] + tc.residual[e]);
      if (abs_real(rel - truth) / period_true > worst) begin
        worst = abs_real(rel - truth) / period_true;
      end
      rel_sq += ((rel - truth) / period_true) ** 2;
      rel_cnt++;
      if (abs_real(rel - truth) > period_true / 16.0) begin
        errors++;
        $display("ERROR %s: reader %0d relative offset %f, true %f", tc.name, r, rel, truth);
      end
    end

    if (tc.expect_members >= 0 && members != tc.expect_members) begin
      errors++;
      $display("ERROR %s: readers %b in the mean, expected %b", tc.name, 3'(members),
               3'(tc.expect_members));
    end

    // zero phase: the first instant of beat 18 where the baud phase, taken
    // zero_phase earlier, is whole
    begin
      int   e;
      real  de;
      real  beta0;
      real  expect_phase;
      real  got;
      real  diff;
      real  got_period;
      e            = tc.expect_pick;
      de           = real'(ofs[e]) / 4096.0;
      beta0        = (8.0 * 18.0 - 7.0 - de + tc.delay[e] + tc.residual[e]) * tc.rate_true
                     + 4.0 * phase0;
      expect_phase = frac(tc.zero_phase * tc.rate_true - beta0) / tc.rate_true;
      got          = real'(al_phase) / 4194304.0;
      diff         = got - expect_phase;
      if (diff > period_true / 2.0) diff -= period_true;
      if (diff < -period_true / 2.0) diff += period_true;
      got_period = real'(al_period) / 4194304.0;
      zp_sq     += (diff / period_true) ** 2;
      zp_cnt++;
      per_sq    += ((got_period - period_true) / period_true) ** 2;
      $display("RESULT align %s: estimator %0d, worst relative offset error %f bit,",
               tc.name, e, worst);
      $display("RESULT   zero phase %f, true %f (error %f bit), period %f, true %f (%f%%)",
               got, expect_phase, diff / period_true, got_period, period_true,
               100.0 * (got_period - period_true) / period_true);
      // a gross error of half a bit is past any timing loop's pull-in; the
      // sweep below checks the RMS
      if (abs_real(diff) > period_true / 2.0) begin
        errors++;
        $display("ERROR %s: zero phase off by %f bit", tc.name, diff / period_true);
      end
      // at least half of the 1% offset is removed, the integrator takes the rest
      acq_phase_err  = diff;
      acq_period_err = (got_period - period_true) / period_true;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    align_case_t tc;
    errors   = 0;
    rel_sq   = 0.0;
    zp_sq    = 0.0;
    per_sq   = 0.0;
    rel_cnt  = 0;
    zp_cnt   = 0;
    cycle    = 0;
    rst_n    = 1'b0;
    cfg      = '0;
    adc      = '0;
    adc_mark = '0;
    ta       = '0;
    mask     = '1;
    idle_inputs();
    cfg.zone.period = period_code(2.0);
    tm_reset();
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    model_edge();

    random_run();
    latency_run();

    resync();
    ninth_instant_run();
    closed_loop_run(1.0 / 0.9797, `LOOP_PH_FAST, `LOOP_PER_FAST, `LOOP_KP_FAST, `LOOP_KI_FAST);

    // pull-in margin: a period error f of the estimator comes with a phase
    // error of f times the 65.5 samples from the window centre to the apply
    // beat, of the same sign
    foreach (MarginErr[i]) begin
      closed_loop_run(1.0 / 0.9797, 65.5 * MarginErr[i], MarginErr[i], `LOOP_KP_FAST,
                      `LOOP_KI_FAST);
    end
    closed_loop_run(1.0 / 0.396, -65.5 * 0.0036, -0.0036, 4, 4);
    closed_loop_run(1.0 / 0.396, 65.5 * 0.0036, 0.0036, 4, 4);

    tc.name        = "97%+1%, delays 0/20.3/47.7";
    tc.rate_nom    = 0.97;
    tc.rate_true   = 0.97 * 1.01;
    tc.delay       = '{0.0, 20.3, 47.7};
    tc.residual    = '{0.0, 0.25, -0.3};
    tc.amp         = '{20.0, 24.0, 18.0};
    tc.ta_on       = '{1'b0, 1'b0, 1'b0};
    tc.zero_phase  = 0.5;
    tc.thr         = 100;
    tc.expect_pick = 1;
    tc.keep        = '{1'b0, 1'b0, 1'b0};
    tc.expect_members = -1;
    align_run(tc);
    repeat (40) @(posedge clk);

    tc.name        = "97%-1%, delays 48/0/25.5";
    tc.rate_nom    = 0.97;
    tc.rate_true   = 0.97 * 0.99;
    tc.delay       = '{48.0, 0.0, 25.5};
    tc.residual    = '{0.4, 0.0, -0.45};
    tc.amp         = '{24.0, 18.0, 20.0};
    tc.expect_pick = 0;
    align_run(tc);
    repeat (40) @(posedge clk);

    tc.name        = "40%-1%, delays 48/0/25.5";
    tc.rate_nom    = 0.40;
    tc.rate_true   = 0.40 * 0.99;
    tc.zero_phase  = 1.1;
    align_run(tc);
    repeat (40) @(posedge clk);

    tc.name        = "40%+1%, delays 10/48/0";
    tc.rate_nom    = 0.40;
    tc.rate_true   = 0.40 * 1.01;
    tc.delay       = '{10.0, 48.0, 0.0};
    tc.residual    = '{1.2, -0.9, 0.0};
    tc.amp         = '{18.0, 20.0, 24.0};
    tc.expect_pick = 2;
    align_run(tc);
    repeat (40) @(posedge clk);

    // the strongest reader is in TA: reader 0 leads, reader 1 keeps its offset
    tc.name        = "TA on the strongest reader";
    tc.rate_nom    = 0.97;
    tc.rate_true   = 0.97 * 1.01;
    tc.delay       = '{0.0, 20.3, 47.7};
    tc.residual    = '{0.0, 0.25, -0.3};
    tc.amp         = '{20.0, 24.0, 18.0};
    tc.ta_on       = '{1'b0, 1'b1, 1'b0};
    tc.zero_phase  = 0.5;
    tc.expect_pick = 0;
    tc.keep        = '{1'b0, 1'b1, 1'b0};
    align_run(tc);
    repeat (40) @(posedge clk);

    // a weak reader below the threshold keeps its offset
    tc.name        = "weak reader below threshold";
    tc.ta_on       = '{1'b0, 1'b0, 1'b0};
    tc.amp         = '{20.0, 24.0, 2.0};
    tc.thr         = 300;
    tc.expect_pick = 1;
    tc.keep        = '{1'b0, 1'b0, 1'b1};
    tc.expect_members = 3'b011;
    align_run(tc);
    repeat (40) @(posedge clk);

    // a clean reader under 3/4 of the strongest magnitude moves its offset
    // but stays out of the mean phase advance
    tc.name           = "clean reader left out of the mean";
    tc.amp            = '{24.0, 20.0, 12.0};
    tc.thr            = 100;
    tc.expect_pick    = 0;
    tc.keep           = '{1'b0, 1'b0, 1'b0};
    tc.expect_members = 3'b011;
    align_run(tc);
    repeat (40) @(posedge clk);
    tc.expect_members = -1;

    // RMS over both ends of the rate range, delays 0 to 48, random residuals and phases
    rel_sq  = 0.0;
    zp_sq   = 0.0;
    per_sq  = 0.0;
    rel_cnt = 0;
    zp_cnt  = 0;
    tc.ta_on = '{1'b0, 1'b0, 1'b0};
    tc.keep  = '{1'b0, 1'b0, 1'b0};
    tc.thr   = 100;
    tc.amp   = '{20.0, 22.0, 18.0};
    for (int i = 0; i < 2; i++) begin
      rate_sq_zp[i]  = 0.0;
      rate_sq_per[i] = 0.0;
      rate_max_zp[i] = 0.0;
      rate_max_per[i] = 0.0;
      rate_cnt[i]    = 0;
    end
    for (int run = 0; run < 32; run++) begin
      tc.name       = "sweep";
      tc.rate_nom   = (run % 4 < 2) ? 0.97 : 0.40;
      tc.rate_true  = tc.rate_nom * ((run % 2 == 0) ? 1.01 : 0.99);
      tc.zero_phase = 0.001 * real'($urandom_range(0, 1500));
      tc.delay      = '{0.0, 0.5 * real'($urandom_range(0, 96)), 48.0};
      for (int r = 0; r < READERS; r++) begin
        tc.residual[r] = 0.001 * real'($urandom_range(0, 800)) - 0.4;
      end
      tc.expect_pick = 1;
      align_run(tc);
      repeat (40) @(posedge clk);
      begin
        int   slot;
        real  zp_bit;
        slot   = (tc.rate_nom > 0.5) ? 0 : 1;
        zp_bit = acq_phase_err * tc.rate_true;
        rate_sq_zp[slot]  += zp_bit ** 2;
        rate_sq_per[slot] += acq_period_err ** 2;
        rate_cnt[slot]++;
        if (abs_real(zp_bit) > rate_max_zp[slot]) rate_max_zp[slot] = abs_real(zp_bit);
        if (abs_real(acq_period_err) > rate_max_per[slot]) rate_max_per[slot] = abs_real(acq_period_err);
      end

      // the loop must pull in from what the estimator delivered
      resync();
      if (tc.rate_nom > 0.5) begin
        closed_loop_run(1.0 / tc.rate_true, acq_phase_err, acq_period_err, 6, 7);
      end else begin
        closed_loop_run(1.0 / tc.rate_true, acq_phase_err, acq_period_err, 4, 4);
      end
    end
    $display("RESULT align sweep of 32 sectors: relative offset error %f bit RMS,",
             $sqrt(rel_sq / real'(rel_cnt)));
    $display("RESULT   zero phase error %f bit RMS, period error %f%% RMS",
             $sqrt(zp_sq / real'(zp_cnt)), 100.0 * $sqrt(per_sq / real'(zp_cnt)));
    for (int i = 0; i < 2; i++) begin
      $display("RESULT   at %s: zero phase %f bit RMS, %f largest; period %f%% RMS, %f%% largest",
               (i == 0) ? "97%" : "40%", $sqrt(rate_sq_zp[i] / real'(rate_cnt[i])), rate_max_zp[i],
               100.0 * $sqrt(rate_sq_per[i] / real'(rate_cnt[i])), 100.0 * rate_max_per[i]);
    end
    if ($sqrt(rel_sq / real'(rel_cnt)) > 1.0 / 16.0) begin
      errors++;
      $display("ERROR relative offsets above 1/16 bit RMS");
    end
    if ($sqrt(zp_sq / real'(zp_cnt)) > 1.0 / 8.0 || $sqrt(per_sq / real'(zp_cnt)) > 0.0025) begin
      errors++;
      $display("ERROR zero phase above 1/8 bit RMS or period above 0.25%% RMS");
    end

    // pull-in limits of the cycle model, with and without the acquisition
    // gear, against the largest period error the estimator delivered
    for (int i = 0; i < 2; i++) begin
      int  plain;
      int  geared;
      real rate;
      int  kp;
      int  ki;
      rate   = (i == 0) ? 0.9797 : 0.396;
      kp     = (i == 0) ? `LOOP_KP_FAST : 4;
      ki     = (i == 0) ? `LOOP_KI_FAST : 4;
      plain  = tm_margin(rate, kp, ki, 0, MarginRuns);
      geared = tm_margin(rate, kp, ki, 256, MarginRuns);
      $display("RESULT pull-in at rate %f: %f%% without the gear, %f%% with it, estimator %f%%",
               rate, 0.01 * real'(plain), 0.01 * real'(geared), 100.0 * rate_max_per[i]);
      if (1.0e-4 * real'(geared) <= rate_max_per[i]) begin
        errors++;
        $display("ERROR pull-in range below the largest period error of the estimator");
      end
    end

    tc.name        = "every reader in TA";
    tc.ta_on       = '{1'b1, 1'b1, 1'b1};
    tc.expect_pick = -1;
    align_run(tc);
    repeat (10) @(posedge clk);

    if (errors == 0) begin
      $display("PASS tb_timing");
    end else begin
      $display("FAIL tb_timing: %0d errors", errors);
      $error("tb_timing failed");
    end
    $finish;
  end

endmodule
