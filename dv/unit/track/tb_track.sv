// =============================================================================
// tb_track.sv
// Offset tracking loop and integer wrap of the delay
// =============================================================================

module tb_track;
  import urn_tdmr_pkg::*;
  import urn_farrow_coef_pkg::*;

  // ===========================================================================
  // Reference model and channel in C
  // ===========================================================================

  import "DPI-C" function void trk_reset(
    input int inst,
    input int readers
  );
  import "DPI-C" function void trk_cycle(
    input  int inst,
    input  int align_mu,
    input  int freeze_align,
    input  int mask,
    input  int ta,
    input  int fe_sos,
    input  int seq_data,
    input  int x_in[24],
    input  int in_sector,
    input  int sos,
    input  int n,
    input  int erase,
    output int step[3]
  );
  import "DPI-C" function void chan_seed(input int seed);
  import "DPI-C" function void chan_instant(
    input  longint k,
    input  real    period,
    input  real    amp,
    input  real    sigma,
    input  real    main_tap,
    input  real    gain[3],
    input  real    weight[3],
    input  real    eps[3],
    input  int     readers,
    output int     x[3],
    output int     err
  );
  import "DPI-C" function void src_set(
    input int  q,
    input real amp,
    input real freq,
    input real phase
  );
  import "DPI-C" function int src_sample(input int i);
  import "DPI-C" function void farrow_set_pairs(input int pairs);
  import "DPI-C" function void farrow_set_coef(
    input int k,
    input int q,
    input int value
  );
  import "DPI-C" function real farrow_at(input real x);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int NLANES  = int'(LANES);
  localparam int ONE     = 1 << OFS_FRAC_W;
  localparam int READERS = 3;
  localparam int RING    = 64;
  localparam int LAT_ERR = int'(LAT_COMB + LAT_PDET_DEEP) + 1;

  // skew buffer input to interpolator output of the same beat, in cycles
  localparam int LAT_SAMPLE = int'(LAT_SKEW + LAT_INTERP);

  // Fixed-point error of the interpolator against a double-precision Farrow
  // on the same samples (section 4.7 gives 0.254 LSB).
  localparam real WRAP_BOUND = 0.3;

  // channel of the tracking runs: 1 + D pulses of about 100 quarter LSBs,
  // noise of 12 per reader, bit period 1.25 samples
  localparam real AMP       = 100.0;
  localparam real SIGMA     = 12.0;
  localparam real MAIN_TAP  = 384.0;
  localparam real PERIOD    = 1.25;
  localparam int  ALIGN_MU  = 10;

  // mean and RMS delay error over the last 800 beats of a run, in samples
  localparam real CONVERGED_MEAN = 0.01;
  localparam real CONVERGED_RMS  = 0.03;
  localparam int  AVERAGE_BEATS  = 800;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // tracking units for three and two readers
  urn_sector_cfg_t                            cfg;
  logic           [READERS-1:0]               mask;
  logic           [READERS-1:0]               ta;
  logic                                       fe_sos;
  urn_seq_state_e                             seq_state;
  urn_baud_ctl_t                              interp_ctl;
  interp_sample_t [READERS-1:0][LANES-1:0]    interp;
  urn_err_beat_t                              err_beat;
  ofs_t           [READERS-1:0]               step3;
  ofs_t           [1:0]                       step2;

  urn_align_track #(
    .NUM_READERS(3)
  ) u_track3 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .mask_i      (mask),
    .ta_i        (ta),
    .fe_sos_i    (fe_sos),
    .seq_state_i (seq_state),
    .interp_ctl_i(interp_ctl),
    .interp_i    (interp),
    .err_i       (err_beat),
    .step_o      (step3)
  );

  urn_align_track #(
    .NUM_READERS(2)
  ) u_track2 (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .mask_i      (mask[1:0]),
    .ta_i        (ta[1:0]),
    .fe_sos_i    (fe_sos),
    .seq_state_i (seq_state),
    .interp_ctl_i(interp_ctl),
    .interp_i    (interp[1:0]),
    .err_i       (err_beat),
    .step_o      (step2)
  );

  // skew buffers and interpolator for the wrap test
  urn_fe_beat_t   [1:0]                       fe;
  ofs_t           [1:0]                       wofs;
  urn_win_t       [1:0]                       win;
  urn_mark_t                                  wmark;
  urn_nco_beat_t                              nco;
  urn_baud_ctl_t                              wctl;
  interp_sample_t [1:0][LANES-1:0]            wsample;
  logic           [1:0]                       werase;

  for (genvar r = 0; r < 2; r++) begin : g_skew
    urn_skew u_skew (
      .clk_i (clk),
      .rst_ni(rst_n),
      .fe_i  (fe[r]),
      .ofs_i (wofs[r]),
      .win_o (win[r])
    );
  end

  urn_interp #(
    .NUM_READERS(2)
  ) u_interp (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .win_i   (win),
    .mark_i  (wmark),
    .nco_i   (nco),
    .ctl_o   (wctl),
    .sample_o(wsample),
    .erase_o (werase)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  int  errors;
  int  cycles;
  int  exp_step3 [3];
  int  exp_step2 [3];
  int  compared;
  int  clamped;

  // ===========================================================================
  // Tracking stimulus
  // ===========================================================================

  // channel and loop
  int            ofs       [READERS];   // offsets as the alignment estimator holds them
  int            truth     [READERS];   // true delays, offset LSBs
  int            ofs_hist  [RING][READERS];
  real           weight    [READERS];
  real           gain      [READERS];
  longint        bit_index;
  real           nco_phase;
  urn_err_beat_t err_ring  [RING];
  int            stim_cyc;

  // scenario controls
  logic          in_sector;
  logic          sos_next;
  int            erase_pct;
  int            step_sum  [READERS];
  int            step_count[READERS];
  int            track_ref;  // reader the delay errors are taken against
  real           eps_sum   [READERS];
  real           eps_sq    [READERS];
  int            eps_count;

  function automatic real eps_of(input int r);
    return real'(ofs[r] - truth[r]) / real'(ONE);
  endfunction

  // beat on interp_i this cycle and its error LAT_ERR cycles later
  task automatic make_beat();
    urn_err_beat_t e;
    int            n = 0;
    real           eps       [3];
    int            xs        [3];
    int            er;
    int            slot_old = (stim_cyc - LAT_SAMPLE + RING) % RING;

    for (int r = 0; r < READERS; r++) begin
      eps[r] = real'(ofs_hist[slot_old][r] - truth[r]) / real'(ONE);
    end

    interp = '0;
    e      = '0;
    while (n < NLANES && nco_phase + n * PERIOD < 8.0) begin
      chan_instant(bit_index, PERIOD, AMP, SIGMA, MAIN_TAP, gain, weight, eps, READERS, xs, er);
      for (int r = 0; r < READERS; r++) begin
        interp[r][n] = interp_sample_t'(xs[r]);
      end
      e.err[n]   = err_sample_t'(er);
      e.erase[n] = 1'(int'($urandom_range(99)) < erase_pct);
      bit_index++;
      n++;
    end
    nco_phase = nco_phase + n * PERIOD - 8.0;

    e.ctl.n              = cnt_t'(n);
    e.ctl.mark.in_sector = in_sector;
    e.ctl.mark.sos       = sos_next;
    sos_next             = 1'b0;
    interp_ctl           = e.ctl;
    err_ring[(stim_cyc+LAT_ERR)%RING] = e;
  endtask

  // ===========================================================================
  // Wrap stimulus
  // ===========================================================================

  localparam int WRAP_HIST = 16;
  localparam int WRAP_PIPE = int'(LAT_SKEW + LAT_INTERP);

  int            wrap_beat;
  int            wrap_ofs  [2];
  int            wrap_step [2];
  int            wrap_lo   [2];
  int            wrap_hi   [2];
  int            rec_ofs   [WRAP_HIST][2];
  urn_nco_beat_t rec_nco   [WRAP_HIST];
  int            wrap_nco_phase;
  int            wrap_crossings;
  int            near_cross[2];
  int            wrap_checked;
  real           worst_wrap;
  real           worst_cross;
  logic          wrap_on;

  function automatic int ceil_int(input int value);
    return (value + ONE - 1) >>> OFS_FRAC_W;
  endfunction

  task automatic wrap_check(input int b);
    int slot = b % WRAP_HIST;
    int n = int'(rec_nco[slot].n);
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < n; k++) begin
        real x = real'(8 * b) + real'(rec_nco[slot].pos[k]) / real'(ONE) - real'(SKEW_BASE)
                 - real'(rec_ofs[slot][r]) / real'(ONE);
        real expect_value = farrow_at(x);
        real got = real'(wsample[r][k]) / 4.0;
        real diff = (got > expect_value) ? got - expect_value : expect_value - got;
        wrap_checked++;
        if (diff > worst_wrap) begin
          worst_wrap = diff;
        end
        if (near_cross[r] > 0 && diff > worst_cross) begin
          worst_cross = diff;
        end
        if (diff > WRAP_BOUND) begin
          if (errors < 20) begin
            $error("wrap beat %0d reader %0d lane %0d ofs %0d: %f, expected %f", b, r, k,
                   rec_ofs[slot][r], got, expect_value);
          end
          errors++;
        end
      end
    end
  endtask

  task automatic wrap_drive();
    int slot = wrap_beat % WRAP_HIST;
    int n = 0;

    for (int r = 0; r < 2; r++) begin
      wrap_ofs[r] += wrap_step[r];
      if (wrap_ofs[r] > wrap_hi[r] || wrap_ofs[r] < wrap_lo[r]) begin
        wrap_step[r] = -wrap_step[r];
        wrap_ofs[r] += 2 * wrap_step[r];
      end
      if (wrap_beat > 0 && ceil_int(wrap_ofs[r]) != ceil_int(rec_ofs[(slot+WRAP_HIST-1)%WRAP_HIST][r])) begin
        wrap_crossings++;
        near_cross[r] = 2 * WRAP_PIPE;
      end else if (near_cross[r] > 0) begin
        near_cross[r]--;
      end
      fe[r].erase = 1'b0;
      for (int l = 0; l < NLANES; l++) begin
        fe[r].sample[l] = fe_sample_t'(src_sample(8 * wrap_beat + l));
      end
      wofs[r]           = ofs_t'(wrap_ofs[r]);
      rec_ofs[slot][r]  = wrap_ofs[r];
    end

    // instants every 1.3 samples, carried across beats
    rec_nco[slot] = '0;
    while (n < NLANES && wrap_nco_phase + n * 5325 < 8 * ONE) begin
      rec_nco[slot].pos[n] = pos_t'(wrap_nco_phase + n * 5325);
      n++;
    end
    rec_nco[slot].n = cnt_t'(n);
    wrap_nco_phase  = wrap_nco_phase + n * 5325 - 8 * ONE;

    if (wrap_beat >= int'(LAT_SKEW)) begin
      nco = rec_nco[(wrap_beat-int'(LAT_SKEW))%WRAP_HIST];
    end else begin
      nco = '0;
    end
    wmark = '0;
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================

  task automatic cycle();
    int x_flat   [24];
    int step_tmp [3];
    int mask_bits;
    int ta_bits;

    // the model takes the inputs that the units sample on this edge
    @(posedge clk);
    for (int r = 0; r < READERS; r++) begin
      for (int k = 0; k < NLANES; k++) begin
        x_flat[r*NLANES+k] = int'(interp[r][k]);
      end
    end
    mask_bits = int'(mask);
    ta_bits   = int'(ta);
    trk_cycle(0, int'(cfg.zone.align_mu), int'(cfg.glb.freeze.align), mask_bits, ta_bits,
              int'(fe_sos), int'(seq_state == SEQ_DATA), x_flat, int'(err_beat.ctl.mark.in_sector),
              int'(err_beat.ctl.mark.sos), int'(err_beat.ctl.n), int'(err_beat.erase), step_tmp);
    exp_step3 = step_tmp;
    trk_cycle(1, int'(cfg.zone.align_mu), int'(cfg.glb.freeze.align), mask_bits & 3,
              ta_bits & 3, int'(fe_sos), int'(seq_state == SEQ_DATA), x_flat,
              int'(err_beat.ctl.mark.in_sector), int'(err_beat.ctl.mark.sos),
              int'(err_beat.ctl.n), int'(err_beat.erase), step_tmp);
    exp_step2 = step_tmp;


    @(negedge clk);
    cycles++;

    // steps of the cycle against the model
    for (int r = 0; r < READERS; r++) begin
      if (int'(step3[r]) != exp_step3[r]) begin
        if (errors < 20) begin
          $error("cycle %0d: three-reader step %0d is %0d, model %0d", cycles, r, step3[r],
                 exp_step3[r]);
        end
        errors++;
      end
      if (r < 2 && int'(step2[r]) != exp_step2[r]) begin
        if (errors < 20) begin
          $error("cycle %0d: two-reader step %0d is %0d, model %0d", cycles, r, step2[r],
                 exp_step2[r]);
        end
        errors++;
      end
      if (step3[r] != '0) begin
        step_sum[r] += int'(step3[r]);
        step_count[r]++;
      end
      if (int'(step3[r]) == 255 || int'(step3[r]) == -256) begin
        clamped++;
      end
    end
    compared++;

    // the alignment estimator adds the step at the end of the cycle
    for (int r = 0; r < READERS; r++) begin
      ofs[r] += int'(step3[r]);
      ofs_hist[stim_cyc%RING][r] = ofs[r];
      eps_sum[r] += eps_of(r) - eps_of(track_ref);
      eps_sq[r]  += (eps_of(r) - eps_of(track_ref)) * (eps_of(r) - eps_of(track_ref));
    end
    eps_count++;

    // interpolated beat leaving, then the beats entering
    if (wrap_on) begin
      if (wrap_beat >= WRAP_PIPE + 12) begin
        wrap_check(wrap_beat - WRAP_PIPE);
      end
      wrap_drive();
      wrap_beat++;
    end

    make_beat();
    err_beat = err_ring[stim_cyc%RING];
    err_ring[stim_cyc%RING] = '0;

    stim_cyc++;
  endtask

  task automatic run(input int count);
    repeat (count) cycle();
  endtask

  // sector boundary: a few beats outside, then a start with new fields
  task automatic new_sector(input int mu, input logic freeze);
    in_sector = 1'b0;
    run(LAT_ERR + 6);
    cfg.zone.align_mu      = 4'(mu);
    cfg.glb.freeze.align   = freeze;
    fe_sos                 = 1'b1;
    run(1);
    fe_sos                 = 1'b0;
    run(LAT_SAMPLE - 1);
    in_sector              = 1'b1;
    sos_next               = 1'b1;
    run(1);
  endtask

  task automatic clear_counts();
    for (int r = 0; r < READERS; r++) begin
      step_sum[r]   = 0;
      step_count[r] = 0;
    end
  endtask

  // converge, then average the delay error over the last beats
  task automatic run_converge(input int count);
    run(count - AVERAGE_BEATS);
    for (int r = 0; r < READERS; r++) begin
      eps_sum[r] = 0.0;
      eps_sq[r]  = 0.0;
    end
    eps_count = 0;
    run(AVERAGE_BEATS);
  endtask

  task automatic expect_converged(input string what, input int r);
    real mean = eps_sum[r] / real'(eps_count);
    real rms = $sqrt(eps_sq[r] / real'(eps_count));
    $display("%s: reader %0d delay error against reader %0d %0.4f sample mean, %0.4f RMS, %0d steps, sum %0d",
             what, r, track_ref, mean, rms, step_count[r], step_sum[r]);
    if (mean > CONVERGED_MEAN || mean < -CONVERGED_MEAN || rms > CONVERGED_RMS) begin
      $error("%s: reader %0d did not converge, delay error %0.4f mean, %0.4f RMS", what, r,
             mean, rms);
      errors++;
    end
  endtask

  task automatic expect_held(input string what, input int r);
    if (step_count[r] != 0) begin
      $error("%s: reader %0d moved by %0d in %0d steps", what, r, step_sum[r], step_count[r]);
      errors++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int ofs_before;

    errors     = 0;
    cycles     = 0;
    compared   = 0;
    clamped    = 0;
    eps_count  = 0;
    eps_sum    = '{default: 0.0};
    eps_sq     = '{default: 0.0};
    exp_step3  = '{default: 0};
    exp_step2  = '{default: 0};
    trk_reset(0, 3);
    trk_reset(1, 2);
    chan_seed(7);

    cfg        = '0;
    mask       = 3'b011;
    ta         = '0;
    fe_sos     = 1'b0;
    track_ref  = 0;
    seq_state  = SEQ_DATA;
    interp     = '0;
    interp_ctl = '0;
    err_beat   = '0;
    in_sector  = 1'b0;
    sos_next   = 1'b0;
    erase_pct  = 0;
    bit_index  = 0;
    nco_phase  = 0.0;
    stim_cyc   = 0;
    for (int r = 0; r < READERS; r++) begin
      ofs[r]   = 0;
      truth[r] = 0;
    end
    weight    = '{0.5, 0.5, 0.0};
    gain      = '{1.0, 0.8, 0.9};
    for (int s = 0; s < RING; s++) begin
      err_ring[s] = '0;
      ofs_hist[s] = '{default: 0};
    end

    fe             = '0;
    wofs           = '0;
    nco            = '0;
    wmark          = '0;
    wrap_on        = 1'b1;
    wrap_beat      = 0;
    wrap_nco_phase = 0;
    worst_wrap     = 0.0;
    worst_cross    = 0.0;
    wrap_crossings = 0;
    wrap_checked   = 0;
    near_cross     = '{default: 0};
    farrow_set_pairs(int'(FARROW_PAIRS));
    for (int k = 0; k <= int'(FARROW_ORDER); k++) begin
      for (int q = 0; q < int'(FARROW_PAIRS); q++) begin
        farrow_set_coef(k, q, FARROW_COEF[k][q]);
      end
    end
    src_set(0, 50.0, 0.021, 0.3);
    src_set(1, 30.0, 0.067, 1.9);
    src_set(2, 15.0, 0.113, 4.1);

    // one ramp across 5 and back, one across 0 and back
    wrap_ofs  = '{5 * ONE - 2900, -1500};
    wrap_step = '{7, -5};
    wrap_lo   = '{5 * ONE - 3000, -1600};
    wrap_hi   = '{5 * ONE + 3000, 1600};

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // -------------------------------------------------------------------------
    // Wrap of the delay across whole samples, tracking units idle
    // -------------------------------------------------------------------------

    in_sector = 1'b0;
    run(4200);
    wrap_on = 1'b0;
    $display("wrap: %0d lanes, %0d integer crossings, worst error %0.3f LSB, near a crossing %0.3f LSB",
             wrap_checked, wrap_crossings, worst_wrap, worst_cross);
    if (wrap_crossings < 4) begin
      $error("wrap: only %0d integer crossings", wrap_crossings);
      errors++;
    end

    // -------------------------------------------------------------------------
    // Two readers, positive delay error: the offset falls and converges
    // -------------------------------------------------------------------------

    ofs[1] = ONE * 3 / 10;
    for (int s = 0; s < RING; s++) begin
      ofs_hist[s] = ofs;
    end
    new_sector(ALIGN_MU, 1'b0);
    clear_counts();
    run(300);
    $display("sign: reader 1 error +0.3 sample, first 300 beats moved it by %0d", step_sum[1]);
    if (step_sum[1] >= 0) begin
      $error("sign: a positive delay error raised the offset by %0d", step_sum[1]);
      errors++;
    end
    run_converge(1700);
    expect_converged("positive error", 1);
    expect_held("positive error, reference", 0);
    expect_held("positive error, masked", 2);

    // -------------------------------------------------------------------------
    // Negative delay error, with erased lanes
    // -------------------------------------------------------------------------

    ofs[1]    = -ONE / 4;
    erase_pct = 3;
    new_sector(ALIGN_MU, 1'b0);
    clear_counts();
    run(300);
    if (step_sum[1] <= 0) begin
      $error("sign: a negative delay error lowered the offset by %0d", -step_sum[1]);
      errors++;
    end
    run_converge(1700);
    erase_pct = 0;
    expect_converged("negative error", 1);
    expect_held("negative error, reference", 0);

    // -------------------------------------------------------------------------
    // Freeze bit
    // -------------------------------------------------------------------------

    ofs[1] = ONE / 5;
    new_sector(ALIGN_MU, 1'b1);
    clear_counts();
    run(800);
    expect_held("freeze", 1);

    // -------------------------------------------------------------------------
    // TA of the reference: no step during it, and reader 1 takes over as the
    // reference for the rest of the sector, so reader 0 is tracked against it
    // -------------------------------------------------------------------------

    new_sector(ALIGN_MU, 1'b0);
    clear_counts();
    ta[0] = 1'b1;
    run(500);
    expect_held("TA of the reference", 0);
    expect_held("TA of the reference", 1);
    ta[0] = 1'b0;
    ta[2] = 1'b1;
    track_ref = 1;
    run(200);
    $display("TA of a masked reader: reader 0 took %0d steps", step_count[0]);
    if (step_count[0] == 0) begin
      $error("TA of a masked reader held the tracking");
      errors++;
    end
    ta[2] = 1'b0;
    seq_state = SEQ_SYNC_SEARCH;
    run(10);
    clear_counts();
    run(400);
    expect_held("sync search", 0);
    seq_state = SEQ_DATA;
    run_converge(1600);
    expect_converged("after TA of reader 0", 0);
    expect_held("after TA of reader 0, new reference", 1);
    track_ref = 0;

    // -------------------------------------------------------------------------
    // Three readers, then reader 0 masked: reader 1 takes over as reference
    // -------------------------------------------------------------------------

    mask   = 3'b111;
    weight = '{1.0 / 3.0, 1.0 / 3.0, 1.0 / 3.0};
    ofs[1] = ONE / 5;
    ofs[2] = -ONE / 5;
    new_sector(ALIGN_MU, 1'b0);
    clear_counts();
    run_converge(2500);
    expect_converged("three readers", 1);
    expect_converged("three readers", 2);
    expect_held("three readers, reference", 0);

    // steps already in the pipeline when the mask changes still land
    track_ref  = 1;
    mask       = 3'b110;
    weight     = '{0.0, 0.5, 0.5};
    truth[2]  += ONE * 3 / 20;
    run(3);
    ofs_before = ofs[1];
    clear_counts();
    run_converge(2500);
    expect_held("handover, new reference", 1);
    expect_held("handover, masked", 0);
    expect_converged("handover", 2);
    if (ofs[1] != ofs_before) begin
      $error("handover: reader 1 moved from %0d to %0d", ofs_before, ofs[1]);
      errors++;
    end

    // reader 0 returns and is the reference again
    track_ref = 0;
    mask   = 3'b111;
    weight = '{1.0 / 3.0, 1.0 / 3.0, 1.0 / 3.0};
    truth[1] -= ONE / 10;
    run(3);
    clear_counts();
    run_converge(2500);
    expect_held("return, reference", 0);
    expect_converged("return", 1);
    expect_converged("return", 2);

    // -------------------------------------------------------------------------
    // Common shift of every reader, as a timing error would give: the
    // offsets hold, because only delays against the reference count
    // -------------------------------------------------------------------------

    for (int r = 0; r < READERS; r++) begin
      truth[r] -= ONE * 3 / 10;
    end
    clear_counts();
    run(1500);
    for (int r = 1; r < READERS; r++) begin
      $display("common shift 0.3 sample: reader %0d moved by %0d", r, step_sum[r]);
      if (step_sum[r] > ONE / 20 || step_sum[r] < -ONE / 20) begin
        $error("common shift: reader %0d moved by %0d", r, step_sum[r]);
        errors++;
      end
    end

    // -------------------------------------------------------------------------
    // Smallest shift and a large error: steps reach their clamp
    // -------------------------------------------------------------------------

    ofs[1] = ONE / 2;
    ofs[2] = -ONE / 2;
    new_sector(0, 1'b0);
    clamped = 0;
    run(60);
    $display("clamp: %0d steps at the limit", clamped);
    if (clamped == 0) begin
      $error("clamp: no step reached its limit");
      errors++;
    end

    // -------------------------------------------------------------------------
    // Result
    // -------------------------------------------------------------------------

    $display("RESULT cycles %0d, steps compared on %0d cycles, wrap worst %0.3f LSB", cycles,
             compared, worst_wrap);
    if (errors == 0) begin
      $display("PASS tb_track");
    end else begin
      $display("FAIL tb_track: %0d errors", errors);
    end
    $finish;
  end

endmodule
