// =============================================================================
// tb_interp.sv
// Skew buffers and interpolator, bit-exact and double-precision checks
// =============================================================================

module tb_interp;
  import urn_tdmr_pkg::*;
  import urn_farrow_coef_pkg::*;

  // ===========================================================================
  // Reference model in C
  // ===========================================================================

  import "DPI-C" function int ref_check_coef(
    input int k,
    input int q,
    input int value
  );
  import "DPI-C" function void ref_init();
  import "DPI-C" function int ref_pairs();
  import "DPI-C" function void ref_reset();
  import "DPI-C" function void ref_set_tone(
    input int  r,
    input int  q,
    input real amp,
    input real freq,
    input real phase
  );
  import "DPI-C" function real ref_tone_bound(input int r);
  import "DPI-C" function real ref_quant_bound();
  import "DPI-C" function int ref_push_beat(
    input  int r,
    input  int erase,
    input  int time_base,
    output int lane_out [8]
  );
  import "DPI-C" function int ref_window_erase(
    input int r,
    input int b,
    input int ofs
  );
  import "DPI-C" function int ref_exact(
    input int r,
    input int b,
    input int ofs,
    input int pos
  );
  import "DPI-C" function void ref_expect(
    input  int  r,
    input  int  b,
    input  int  time_base,
    input  int  ofs,
    input  int  pos,
    output real farrow,
    output real ideal,
    output real cubic_b
  );

  // ===========================================================================
  // Test constants
  // ===========================================================================

  localparam int READERS = 3;
  localparam int NLANES = int'(LANES);
  localparam int ONE = 1 << POS_FRAC_W;
  localparam int TONES = 6;
  localparam int HIST = 16;
  localparam int PIPE = int'(LAT_SKEW + LAT_INTERP);
  localparam int WARMUP = 14;  // beats whose windows can reach before reset

  // Rounding of v, a, b and the output, and the rounding of m2 times the
  // largest b, bound the fixed-point error at 0.254 input LSB.
  localparam real FX_BOUND = 0.26;

  // Every rounding is to nearest, so the fixed-point error has a mean of
  // practically zero. A floor in place of one rounding moves it by 0.015 LSB,
  // while the standard error of the mean over the run is about 0.0002 LSB.
  localparam real FX_MEAN_BOUND = 0.004;

  // The regression of the error on b measures the mean rounding error of m2,
  // in units of 2^-12. Rounding to nearest gives +0.007 (squares are not
  // uniform modulo 4096) and a floor -0.49. The other roundings leave a
  // spread of about 0.05 between seeds.
  localparam real M2_BIAS_BOUND = 0.2;

  typedef enum int {
    PH_LANES,
    PH_CORNERS,
    PH_RAMP,
    PH_WIDE,
    PH_ERASE,
    PH_SAT,
    PH_AFTER_RESET
  } phase_e;

  // ===========================================================================
  // DUT: three skew buffers feeding the interpolator
  // ===========================================================================

  logic                                    clk;
  logic                                    rst_n;
  urn_fe_beat_t   [READERS-1:0]            fe;
  ofs_t           [READERS-1:0]            ofs;
  urn_win_t       [READERS-1:0]            win;
  urn_mark_t                               mark;
  urn_nco_beat_t                           nco;
  urn_baud_ctl_t                           ctl;
  interp_sample_t [READERS-1:0][LANES-1:0] sample;
  logic           [READERS-1:0]            erase;

  for (genvar r = 0; r < READERS; r++) begin : g_skew
    urn_skew u_skew (
      .clk_i (clk),
      .rst_ni(rst_n),
      .fe_i  (fe[r]),
      .ofs_i (ofs[r]),
      .win_o (win[r])
    );
  end

  urn_interp #(
    .NUM_READERS(READERS)
  ) u_interp (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .win_i   (win),
    .mark_i  (mark),
    .nco_i   (nco),
    .ctl_o   (ctl),
    .sample_o(sample),
    .erase_o (erase)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Beat records, indexed by beat number since reset modulo HIST
  // ===========================================================================

  int            rec_ofs                                         [   HIST] [READERS];
  urn_nco_beat_t rec_nco                                         [   HIST];
  urn_mark_t     rec_mark                                        [   HIST];
  int            rec_erase                                       [   HIST] [READERS];

  int            beat;  // beats since the last reset
  logic          release_reset;
  int            tone_beat;  // first beat from the current tones
  int            time_base;  // source time of beat 0
  phase_e        phase;
  int            errors;
  int            checked;
  int            exact_errors;
  int            checked_ideal;
  int            phase_checked;
  real           quant_bound;
  real           m2_bias;
  real           worst_fx;
  real           fx_sum;
  real           fx_b_num;
  real           fx_b_den;
  real           fx_sq;
  real           worst_ideal_margin;

  // per-phase accumulators of error and signal power against the ideal
  real           err_pow;
  real           sig_pow;

  // offset ramps and integer crossings
  int            ramp_ofs                                        [READERS];
  int            ramp_step                                       [READERS];
  int            crossings;
  real           worst_cross_err;
  int            near_cross                                      [READERS];

  // simple NCO for the ramp phase, in units of 2^-12
  int            nco_phase;
  int            nco_period;

  // ===========================================================================
  // Source set-up
  // ===========================================================================

  function automatic real urand01();
    return real'($urandom) / 4294967296.0;
  endfunction

  task automatic set_tones(input real fmax, input real total_amp);
    tone_beat = beat;
    for (int r = 0; r < READERS; r++) begin
      real weight    [TONES];
      real sum = 0.0;
      for (int q = 0; q < TONES; q++) begin
        weight[q] = 0.2 + urand01();
        sum += weight[q];
      end
      for (int q = 0; q < TONES; q++) begin
        ref_set_tone(r, q, total_amp * weight[q] / sum, 0.01 + (fmax - 0.01) * urand01(),
                     6.283185307 * urand01());
      end
    end
  endtask

  // ===========================================================================
  // Stimulus of one beat
  // ===========================================================================

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  // offsets inside the covered range -3 < d <= 52
  function automatic int rand_ofs();
    return rand_range(-3 * ONE + 1, 52 * ONE);
  endfunction

  function automatic int corner_ofs();
    case ($urandom_range(
      5
    ))
      0:       return rand_range(-2, 52) * ONE;  // comp 0
      1:       return rand_range(-2, 51) * ONE + 1;  // comp 4095
      2:       return rand_range(-2, 52) * ONE - 1;  // comp 1
      3:       return -3 * ONE + 1;  // lowest offset
      4:       return 52 * ONE;  // highest offset
      default: return rand_ofs();
    endcase
  endfunction

  function automatic int corner_pos();
    case ($urandom_range(
      7
    ))
      0:       return -2 * ONE;
      1:       return -2 * ONE + 1;
      2:       return rand_range(-2, 7) * ONE;  // fraction 0
      3:       return rand_range(-2, 7) * ONE + ONE - 1;  // fraction just under 1
      4:       return 8 * ONE - 1;
      5:       return -ONE;
      default: return rand_range(-2 * ONE, 8 * ONE - 1);
    endcase
  endfunction

  task automatic make_nco(output urn_nco_beat_t value);
    int n;
    value = '0;
    case (phase)
      PH_LANES, PH_AFTER_RESET: begin
        n       = beat % (NLANES + 1);
        value.n = cnt_t'(n);
        for (int k = 0; k < n; k++) begin
          value.pos[k] = pos_t'(rand_range(-2 * ONE, 8 * ONE - 1));
        end
      end
      PH_CORNERS: begin
        n       = rand_range(0, NLANES);
        value.n = cnt_t'(n);
        for (int k = 0; k < n; k++) begin
          value.pos[k] = pos_t'(corner_pos());
        end
      end
      default: begin
        // instants phi + kT below 8, at most eight, the rest carried as a
        // negative phase into the next beat
        n = 0;
        while (n < NLANES && nco_phase + n * nco_period < 8 * ONE) begin
          value.pos[n] = pos_t'(nco_phase + n * nco_period);
          n++;
        end
        value.n   = cnt_t'(n);
        nco_phase = nco_phase + n * nco_period - 8 * ONE + rand_range(-ONE / 4, ONE / 4);
        if (nco_phase < -2 * ONE) begin
          nco_phase = -2 * ONE;
        end
        if (nco_phase >= 8 * ONE) begin
          nco_phase = 8 * ONE - 1;
        end
      end
    endcase
  endtask

  function automatic int next_ofs(input int r);
    case (phase)
      PH_CORNERS: return corner_ofs();
      PH_RAMP: begin
        ramp_ofs[r] += ramp_step[r];
        if (ramp_ofs[r] > 52 * ONE || ramp_ofs[r] <= -3 * ONE) begin
          ramp_step[r] = -ramp_step[r];
          ramp_ofs[r] += 2 * ramp_step[r];
        end
        return ramp_ofs[r];
      end
      default: begin
        if (r == 2) begin
          return rand_ofs();
        end
        ramp_ofs[r] += ramp_step[r];
        if (ramp_ofs[r] > 52 * ONE || ramp_ofs[r] <= -3 * ONE) begin
          ramp_step[r] = -ramp_step[r];
          ramp_ofs[r] += 2 * ramp_step[r];
        end
        return ramp_ofs[r];
      end
    endcase
  endfunction

  // ===========================================================================
  // Checks of one output beat
  // ===========================================================================

  function automatic int ceil_shift(input int value);
    return (value + ONE - 1) >>> POS_FRAC_W;
  endfunction

  task automatic check_beat(input int b);
    int slot = b % HIST;
    int n = int'(rec_nco[slot].n);

    if (ctl.mark !== rec_mark[slot] || ctl.n !== rec_nco[slot].n) begin
      $error("beat %0d: ctl mark %b n %0d, expected %b %0d", b, ctl.mark, ctl.n, rec_mark[slot],
             rec_nco[slot].n);
      errors++;
    end

    for (int r = 0; r < READERS; r++) begin
      int exp_erase = ref_window_erase(r, b, rec_ofs[slot][r]);
      if (erase[r] !== 1'(exp_erase)) begin
        $error("beat %0d reader %0d: erase %b, expected %0d", b, r, erase[r], exp_erase);
        errors++;
      end

      for (int k = 0; k < NLANES; k++) begin
        if (k >= n) begin
          if (sample[r][k] !== '0) begin
            $error("beat %0d reader %0d lane %0d: unused lane %0d", b, r, k, sample[r][k]);
            errors++;
          end
        end else begin
          real farrow;
          real ideal;
          real cubic_b;
          real got = real'(sample[r][k]) / 4.0;
          real err_fx;
          int exact = ref_exact(r, b, rec_ofs[slot][r], int'(rec_nco[slot].pos[k]));
          if (int'(sample[r][k]) != exact) begin
            if (exact_errors < 20) begin
              $error("beat %0d reader %0d lane %0d pos %0d ofs %0d: %0d, bit-exact %0d", b, r, k,
                     rec_nco[slot].pos[k], rec_ofs[slot][r], sample[r][k], exact);
            end
            exact_errors++;
            errors++;
          end
          ref_expect(r, b, time_base, rec_ofs[slot][r], int'(rec_nco[slot].pos[k]), farrow, ideal,
                     cubic_b);
          err_fx = (got > farrow) ? got - farrow : farrow - got;
          fx_sum += got - farrow;
          fx_b_num += (got - farrow) * cubic_b;
          fx_b_den += cubic_b * cubic_b;
          fx_sq += (got - farrow) * (got - farrow);
          checked++;
          if (err_fx > worst_fx) begin
            worst_fx = err_fx;
          end
          if (err_fx > FX_BOUND) begin
            $error("beat %0d reader %0d lane %0d pos %0d ofs %0d: %f, reference %f", b, r, k,
                   rec_nco[slot].pos[k], rec_ofs[slot][r], got, farrow);
            errors++;
          end

          // against the source itself, where the window holds the source
          if (!exp_erase && phase != PH_SAT && b >= tone_beat + WARMUP) begin
            real err_ideal = (got > ideal) ? got - ideal : ideal - got;
            real bound = ref_tone_bound(r) + quant_bound + FX_BOUND;
            checked_ideal++;
            err_pow += (got - ideal) * (got - ideal);
            sig_pow += ideal * ideal;
            if (bound - err_ideal < worst_ideal_margin) begin
              worst_ideal_margin = bound - err_ideal;
            end
            if (err_ideal > bound) begin
              $error("beat %0d reader %0d lane %0d: %f, ideal %f, bound %f", b, r, k, got, ideal,
                     bound);
              errors++;
            end
            if (phase == PH_RAMP && near_cross[r] > 0 && err_ideal > worst_cross_err) begin
              worst_cross_err = err_ideal;
            end
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // One cycle: check the beat leaving, drive the beats entering
  // ===========================================================================

  task automatic cycle(input int erase_pct);
    int lane_out           [8];
    int slot = beat % HIST;

    @(negedge clk);
    if (release_reset) begin
      rst_n         = 1'b1;
      release_reset = 1'b0;
    end

    if (beat >= PIPE) begin
      check_beat(beat - PIPE);
    end

    // front-end beat and offsets of beat b
    for (int r = 0; r < READERS; r++) begin
      int er = (int'($urandom_range(99)) < erase_pct) ? 1 : 0;
      int value = next_ofs(r);
      if (phase == PH_RAMP && beat > 0 && ceil_shift(
          value
        ) != ceil_shift(
          rec_ofs[(beat+HIST-1)%HIST][r]
        )) begin
        crossings++;
        near_cross[r] = 2 * PIPE;
      end else if (near_cross[r] > 0) begin
        near_cross[r]--;
      end
      if (ref_push_beat(r, er, time_base, lane_out) != beat) begin
        $fatal(1, "reference store out of step at beat %0d", beat);
      end
      fe[r].erase = 1'(er);
      for (int l = 0; l < NLANES; l++) begin
        fe[r].sample[l] = fe_sample_t'(lane_out[l]);
      end
      ofs[r]             = ofs_t'(value);
      rec_ofs[slot][r]   = value;
      rec_erase[slot][r] = er;
    end

    make_nco(rec_nco[slot]);
    rec_mark[slot] = urn_mark_t'($urandom_range(31));

    // NCO result and marker of beat b - LAT_SKEW meet its window
    if (beat >= int'(LAT_SKEW)) begin
      nco  = rec_nco[(beat-int'(LAT_SKEW))%HIST];
      mark = rec_mark[(beat-int'(LAT_SKEW))%HIST];
    end else begin
      nco  = '0;
      mark = '0;
    end

    beat++;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic report_phase(input string name);
    if (sig_pow > 0.0) begin
      $display("phase %s: lanes checked %0d, error against the source %0.1f dB", name,
               checked - phase_checked, 10.0 * $log10(err_pow / sig_pow));
    end else begin
      $display("phase %s: lanes checked %0d, source comparison off", name, checked - phase_checked);
    end
    phase_checked = checked;
    err_pow       = 0.0;
    sig_pow       = 0.0;
  endtask

  task automatic run_phase(input phase_e which, input int beats, input int erase_pct);
    phase = which;
    for (int i = 0; i < beats; i++) begin
      cycle(erase_pct);
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    fe    = '0;
    ofs   = '0;
    nco   = '0;
    mark  = '0;
    repeat (3) @(negedge clk);
    ref_reset();
    time_base += 1000000;
    beat          = 0;
    tone_beat     = 0;
    // reset is released on the cycle that drives beat 0
    release_reset = 1'b1;
  endtask

  initial begin
    errors             = 0;
    checked            = 0;
    exact_errors       = 0;
    checked_ideal      = 0;
    phase_checked      = 0;
    worst_fx           = 0.0;
    fx_sum             = 0.0;
    fx_b_num           = 0.0;
    fx_b_den           = 0.0;
    fx_sq              = 0.0;
    worst_ideal_margin = 1.0e9;
    crossings          = 0;
    worst_cross_err    = 0.0;
    err_pow            = 0.0;
    sig_pow            = 0.0;
    time_base          = 0;
    beat               = 0;
    nco_phase          = 0;
    nco_period         = ONE + ONE / 40;
    rst_n              = 1'b0;
    release_reset      = 1'b0;
    fe                 = '0;
    ofs                = '0;
    nco                = '0;
    mark               = '0;

    // the design's table must be the datasheet's
    ref_init();
    if (ref_pairs() != int'(FARROW_PAIRS)) begin
      $error("sub-filter pairs %0d, datasheet %0d", FARROW_PAIRS, ref_pairs());
      errors++;
    end
    for (int k = 0; k <= int'(FARROW_ORDER); k++) begin
      for (int q = 0; q < int'(FARROW_PAIRS); q++) begin
        if (ref_check_coef(k, q, FARROW_COEF[k][q]) == 0) begin
          $error("coefficient %0d of sub-filter %0d differs from the datasheet", q, k);
          errors++;
        end
      end
    end
    quant_bound = ref_quant_bound();

    for (int r = 0; r < READERS; r++) begin
      near_cross[r] = 0;
    end
    ramp_ofs  = '{5 * ONE - 300, 20 * ONE + 17, 0};
    ramp_step = '{29, -37, 0};

    // band to 0.35 cycle per sample, 100 LSB peak
    set_tones(0.35, 100.0);
    for (int r = 0; r < READERS; r++) begin
      $display("reader %0d: tone error bound %0.3f LSB", r, ref_tone_bound(r));
    end
    $display("input rounding bound %0.3f LSB, fixed-point bound %0.3f LSB", quant_bound, FX_BOUND);

    do_reset();

    run_phase(PH_LANES, 900, 0);
    report_phase("lanes");
    run_phase(PH_CORNERS, 900, 0);
    report_phase("corners");

    ramp_ofs  = '{-2 * ONE - 100, 3 * ONE + 5, 47 * ONE};
    ramp_step = '{31, -23, 53};
    set_tones(0.2, 100.0);
    nco_period = ONE + ONE / 40;
    run_phase(PH_RAMP, 3000, 0);
    report_phase("ramp");
    $display("offset crossings of an integer %0d, worst error near a crossing %0.3f LSB",
             crossings, worst_cross_err);

    set_tones(0.45, 100.0);
    for (int r = 0; r < READERS; r++) begin
      $display("reader %0d: wideband tone error bound %0.3f LSB", r, ref_tone_bound(r));
    end
    nco_period = ONE + ONE / 100;
    run_phase(PH_WIDE, 1500, 0);
    report_phase("wide");

    set_tones(0.35, 100.0);
    nco_period = 2 * ONE + ONE / 3;
    run_phase(PH_ERASE, 900, 10);
    report_phase("erase");

    set_tones(0.3, 260.0);
    run_phase(PH_SAT, 400, 0);
    report_phase("saturation");

    // reset in mid-traffic, then random traffic again
    do_reset();
    set_tones(0.35, 100.0);
    run_phase(PH_AFTER_RESET, 900, 3);
    report_phase("after-reset");
    repeat (PIPE) cycle(0);

    if (crossings < 20) begin
      $error("only %0d integer crossings of the offset", crossings);
      errors++;
    end
    if (checked < 50000 || checked_ideal < 30000) begin
      $error("too few lanes checked: %0d, %0d against the source", checked, checked_ideal);
      errors++;
    end

    $display("lanes checked %0d, against the source %0d, bit-exact mismatches %0d", checked,
             checked_ideal, exact_errors);
    $display("fixed-point error: mean %0.5f LSB, rms %0.4f LSB", fx_sum / checked,
             $sqrt(fx_sq / checked));
    m2_bias = 4096.0 * fx_b_num / fx_b_den;
    $display("mean rounding error of m2 from the regression on b: %0.4f x 2^-12", m2_bias);
    if (m2_bias > M2_BIAS_BOUND || m2_bias < -M2_BIAS_BOUND) begin
      $error("mean rounding error of m2 %0.4f x 2^-12 beyond %0.2f", m2_bias, M2_BIAS_BOUND);
      errors++;
    end
    if (fx_sum / checked > FX_MEAN_BOUND || fx_sum / checked < -FX_MEAN_BOUND) begin
      $error("mean fixed-point error %0.5f LSB beyond %0.3f", fx_sum / checked, FX_MEAN_BOUND);
      errors++;
    end
    $display("worst fixed-point error %0.3f LSB, smallest margin to the source bound %0.3f LSB",
             worst_fx, worst_ideal_margin);
    if (errors == 0) begin
      $display("PASS tb_interp");
    end else begin
      $display("FAIL tb_interp: %0d errors", errors);
      $fatal(1, "tb_interp failed");
    end
    $finish;
  end

endmodule
