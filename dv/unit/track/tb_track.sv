// =============================================================================
// tb_track.sv
// Decision-directed offset tracking loop and integer wrap of the delay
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
    input  int in_sector,
    input  int sos,
    input  int n,
    input  int erase,
    input  int bits,
    input  int x_in[24],
    input  int anchor_load,
    input  int anchor_in,
    output int step[3],
    output int anchor_out
  );
  import "DPI-C" function void trk_preset(input int inst, input int preset);
  import "DPI-C" function void trk_rank(
    input  int inst,
    output int qual[3],
    output int back[3],
    output int known[3],
    output int better[9],
    output int near[9],
    output int nearer[9]
  );
  import "DPI-C" function int trk_count(input int inst);
  import "DPI-C" function int trk_block_lanes(input int inst);
  import "DPI-C" function int trk_block_weight(input int inst, input int r);
  import "DPI-C" function int trk_block_energy(input int inst, input int r);
  import "DPI-C" function int trk_slowed(input int inst, input int r);
  import "DPI-C" function void chan_seed(input int seed);
  import "DPI-C" function void chan_shape(input int shape);
  import "DPI-C" function int chan_bit(input longint k);
  import "DPI-C" function void chan_instant(
    input  longint k,
    input  real    amp,
    input  real    gain[3],
    input  real    width[3],
    input  real    noise[3],
    input  real    eps[3],
    output int     x[3]
  );
  import "DPI-C" function int chan_erase(input int pct);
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

  // offset on ofs_o to the decisions of the beat it was applied to
  localparam int LOOP_LAT = int'(LAT_SKEW + LAT_INTERP + LAT_COMB + LAT_PDET_DEEP);

  // Fixed-point error of the interpolator against a double-precision Farrow
  // on the same samples (section 4.7 gives 0.254 LSB).
  localparam real WRAP_BOUND = 0.3;

  // channel: responses of 100 LSBs, noise of 8 per reader, bit period 1.25
  // samples
  localparam real AMP      = 100.0;
  localparam real NOISE    = 8.0;
  localparam real NOISY    = 6.0;   // noise of the noisy reader, times NOISE
  localparam real PERIOD   = 1.25;
  localparam int  ALIGN_MU = 12;

  // beats before a qualification check, about 30 blocks
  localparam int  SETTLE_BEATS = 1000;

  // bit responses: Gaussian pulse, erf and Lorentzian transitions
  localparam int SHAPE_GAUSS   = 0;
  localparam int SHAPE_ERF     = 1;
  localparam int SHAPE_LORENTZ = 2;

  // closing beat on deep_i to step_o
  localparam int STEP_LAT = 21;

  // mean and RMS delay error over the last 4,000 beats of a run, in samples
  localparam real CONVERGED_MEAN = 0.01;
  localparam real CONVERGED_RMS  = 0.03;
  localparam int  AVERAGE_BEATS  = 4000;
  localparam real NOISY_MEAN = 0.02;   // the noisy reader, in samples
  localparam real NOISY_RMS  = 0.03;
  localparam int  CONVERGE_BEATS = 8000;

  // a change reaches every step after the open block, the next one and the
  // latency to step_o
  localparam int SETTLE = 2 * int'(TRACK_BLOCK) + LOOP_LAT + STEP_LAT;

  // erasure bursts on reader 2, flagged as by a combiner with 8 active taps
  localparam int BURST        = 4;
  localparam int BURST_PERIOD = 64;
  localparam int FLAG_REACH   = 11;
  localparam int BURST_READER = 2;

  // a flagged run that ends this many beats before a block closes leaves the
  // block about 40 lanes
  localparam int SHORT_BEATS = 10;

  // ===========================================================================
  // Clock, reset and DUTs
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // tracking units for three and two readers on the same beats
  urn_sector_cfg_t                            cfg;
  logic           [READERS-1:0]               mask;
  logic           [READERS-1:0]               ta;
  logic                                       fe_sos;
  urn_seq_state_e                             seq_state;
  urn_deep_dec_t                              deep;
  interp_sample_t [READERS-1:0][LANES-1:0]    x_deep;
  logic                                       anchor_load;
  logic           [READER_W-1:0]              anchor_in;
  logic           [READER_W-1:0]              anchor_in2;
  ofs_t           [READERS-1:0]               step3;
  ofs_t           [1:0]                       step2;
  logic           [READER_W-1:0]              anchor3;
  logic           [READER_W-1:0]              anchor2;
  logic           [READERS-1:0]               qual3;
  logic           [READERS-1:0]               back3;
  logic           [READERS-1:0]               known3;
  logic           [READERS-1:0][READERS-1:0]  better3;
  logic           [READERS-1:0][READERS-1:0]  near3;
  logic           [READERS-1:0][READERS-1:0]  nearer3;
  logic           [1:0]                       qual2;
  logic           [1:0]                       back2;
  logic           [1:0]                       known2;
  logic           [1:0][1:0]                  better2;
  logic           [1:0][1:0]                  near2;
  logic           [1:0][1:0]                  nearer2;

  urn_align_track #(
    .NUM_READERS(3)
  ) u_track3 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .mask_i       (mask),
    .ta_i         (ta),
    .fe_sos_i     (fe_sos),
    .seq_state_i  (seq_state),
    .deep_i       (deep),
    .x_deep_i     (x_deep),
    .anchor_load_i(anchor_load),
    .anchor_i     (anchor_in),
    .step_o       (step3),
    .anchor_o     (anchor3),
    .qual_o       (qual3),
    .qual_back_o  (back3),
    .qual_known_o (known3),
    .qual_better_o(better3),
    .qual_near_o  (near3),
    .qual_nearer_o(nearer3)
  );

  // the two-reader unit takes reader 1 where the test loads reader 2
  assign anchor_in2 = (anchor_in > 2'd1) ? 2'd1 : anchor_in;

  urn_align_track #(
    .NUM_READERS(2)
  ) u_track2 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .mask_i       (mask[1:0]),
    .ta_i         (ta[1:0]),
    .fe_sos_i     (fe_sos),
    .seq_state_i  (seq_state),
    .deep_i       (deep),
    .x_deep_i     (x_deep[1:0]),
    .anchor_load_i(anchor_load),
    .anchor_i     (anchor_in2),
    .step_o       (step2),
    .anchor_o     (anchor2),
    .qual_o       (qual2),
    .qual_back_o  (back2),
    .qual_known_o (known2),
    .qual_better_o(better2),
    .qual_near_o  (near2),
    .qual_nearer_o(nearer2)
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
  int  exp_anchor3;
  int  exp_anchor2;
  int  compared;
  int  clamped;
  int  closes;
  int  exp_qual   [2][3];
  int  exp_back   [2][3];
  int  exp_known  [2][3];
  int  exp_better [2][9];
  int  exp_near   [2][9];
  int  exp_nearer [2][9];

  // ===========================================================================
  // Tracking stimulus
  // ===========================================================================

  // channel and loop
  int     ofs       [READERS];   // offsets on ofs_o of the alignment estimator
  int     truth     [READERS];   // true delays, offset LSBs
  int     ofs_hist  [RING][READERS];
  real    gain      [READERS];
  real    width     [READERS];
  real    noise     [READERS];
  longint bit_index;
  real    nco_phase;
  int     stim_cyc;

  // scenario controls
  logic   in_sector;
  logic   sos_next;
  int     erase_pct;     // beats that start a run of flagged lanes
  int     erase_left;    // lanes left in the present run
  logic   burst_on;
  logic   lead_erased;
  longint flag_line;     // erasure flags of the newest samples, bit 0 newest
  longint zero_line;     // samples of the bursts
  int     held_lanes;    // clear lanes with a flagged sample at lag 1 to 15
  int     reach_lanes;   // clear lanes with a burst sample at lag 12 to 15
  int     step_sum  [READERS];
  int     step_count[READERS];
  real    eps_sum   [READERS];
  real    eps_sq    [READERS];
  int     eps_count;

  // noise shift x_r of the datasheet from N_r and U_r
  function automatic int noise_shift(input longint noise_avg, input longint curve);
    if (curve <= 0) begin
      return 0;
    end
    return int'(32 * noise_avg >= curve) + int'(128 * noise_avg >= 5 * curve)
           + int'(64 * noise_avg >= 3 * curve);
  endfunction

  function automatic real eps_of(input int r);
    return real'(ofs[r] - truth[r]) / real'(ONE);
  endfunction

  // new offsets or delays: the history the beats see takes them at once
  task automatic settle_offsets();
    for (int s = 0; s < RING; s++) begin
      ofs_hist[s] = ofs;
    end
  endtask

  // beat on deep_i and x_deep_i of this cycle, sampled with the offsets that
  // the skew buffers applied LOOP_LAT cycles earlier
  task automatic make_beat();
    urn_deep_dec_t d;
    int            n = 0;
    real           eps [3];
    int            xs  [3];
    int            slot = (stim_cyc - LOOP_LAT + RING) % RING;

    for (int r = 0; r < READERS; r++) begin
      eps[r] = real'(ofs_hist[slot][r] - truth[r]) / real'(ONE) / PERIOD;
    end

    x_deep = '0;
    d      = '0;
    if (sos_next) begin
      flag_line = 0;
      zero_line = 0;
    end
    while (n < NLANES && nco_phase + n * PERIOD < 8.0) begin
      int  phase = int'(bit_index % BURST_PERIOD);
      logic zeroed = burst_on && phase < BURST;

      chan_instant(bit_index, AMP, gain, width, noise, eps, xs);
      for (int r = 0; r < READERS; r++) begin
        x_deep[r][n] = interp_sample_t'(xs[r]);
      end
      if (zeroed) begin
        x_deep[BURST_READER][n] = '0;
      end
      d.bits[n] = 1'(chan_bit(bit_index));
      if ((burst_on && phase < BURST + FLAG_REACH) || (lead_erased && !in_sector)) begin
        d.erase[n] = 1'b1;
      end else begin
        if (n == 0 && chan_erase(erase_pct) != 0) begin
          erase_left = FLAG_REACH;
        end
        d.erase[n] = erase_left > 0;
      end
      if (erase_left > 0) begin
        erase_left--;
      end

      // lanes that a flag of lag 0 alone would have let in
      if (in_sector && !sos_next && !d.erase[n]) begin
        held_lanes += int'((flag_line & 'h7fff) != 0);
        reach_lanes += int'((zero_line & 'h7800) != 0);
      end
      flag_line = (flag_line << 1) | longint'(d.erase[n]);
      zero_line = (zero_line << 1) | longint'(zeroed);
      bit_index++;
      n++;
    end
    nco_phase = nco_phase + n * PERIOD - 8.0;

    d.ctl.n              = cnt_t'(n);
    d.ctl.mark.in_sector = in_sector;
    d.ctl.mark.sos       = sos_next;
    sos_next             = 1'b0;
    deep                 = d;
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
    int anchor_tmp;
    int track_anchor;

    // the model takes the inputs that the units sample on this edge
    @(posedge clk);
    for (int r = 0; r < READERS; r++) begin
      for (int k = 0; k < NLANES; k++) begin
        x_flat[r*NLANES+k] = int'(x_deep[r][k]);
      end
    end
    trk_preset(0, int'(cfg.load_preset));
    trk_preset(1, int'(cfg.load_preset));
    trk_cycle(0, int'(cfg.zone.align_mu), int'(cfg.glb.freeze.align), int'(mask), int'(ta),
              int'(fe_sos), int'(seq_state == SEQ_DATA), int'(deep.ctl.mark.in_sector),
              int'(deep.ctl.mark.sos), int'(deep.ctl.n), int'(deep.erase), int'(deep.bits),
              x_flat, int'(anchor_load), int'(anchor_in), step_tmp, anchor_tmp);
    exp_step3   = step_tmp;
    exp_anchor3 = anchor_tmp;
    trk_cycle(1, int'(cfg.zone.align_mu), int'(cfg.glb.freeze.align), int'(mask) & 3,
              int'(ta) & 3, int'(fe_sos), int'(seq_state == SEQ_DATA),
              int'(deep.ctl.mark.in_sector), int'(deep.ctl.mark.sos), int'(deep.ctl.n),
              int'(deep.erase), int'(deep.bits), x_flat, int'(anchor_load), int'(anchor_in2),
              step_tmp, anchor_tmp);
    exp_step2   = step_tmp;
    exp_anchor2 = anchor_tmp;
    for (int u = 0; u < 2; u++) begin
      int q [3];
      int b [3];
      int k [3];
      int bt [9];
      int n [9];
      int nr [9];
      trk_rank(u, q, b, k, bt, n, nr);
      exp_qual[u]   = q;
      exp_back[u]   = b;
      exp_known[u]  = k;
      exp_better[u] = bt;
      exp_near[u]   = n;
      exp_nearer[u] = nr;
    end

    @(negedge clk);
    cycles++;

    // steps and anchors of the cycle against the model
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
    if (int'(anchor3) != exp_anchor3 || int'(anchor2) != exp_anchor2) begin
      if (errors < 20) begin
        $error("cycle %0d: anchors %0d and %0d, model %0d and %0d", cycles, anchor3, anchor2,
               exp_anchor3, exp_anchor2);
      end
      errors++;
    end
    if (step3 != '0) begin
      closes++;
    end
    compared++;

    // quality outputs of both units against the model
    for (int r = 0; r < READERS; r++) begin
      logic [2:0] got;
      logic [2:0] want;
      got  = {qual3[r], back3[r], known3[r]};
      want = {exp_qual[0][r] != 0, exp_back[0][r] != 0, exp_known[0][r] != 0};
      for (int o = 0; o < READERS; o++) begin
        if ({better3[r][o], near3[r][o], nearer3[r][o]} != {exp_better[0][r*3+o] != 0,
                                                            exp_near[0][r*3+o] != 0,
                                                            exp_nearer[0][r*3+o] != 0}) begin
          got = 3'b111;
          want = 3'b000;
        end
        if (r < 2 && o < 2
            && {better2[r][o], near2[r][o], nearer2[r][o]} != {exp_better[1][r*3+o] != 0,
                                                               exp_near[1][r*3+o] != 0,
                                                               exp_nearer[1][r*3+o] != 0}) begin
          got = 3'b111;
          want = 3'b000;
        end
      end
      if (r < 2) begin
        if ({qual2[r], back2[r], known2[r]} != {exp_qual[1][r] != 0, exp_back[1][r] != 0,
                                                exp_known[1][r] != 0}) begin
          got = 3'b111;
          want = 3'b000;
        end
      end
      if (got != want) begin
        if (errors < 20) begin
          $error("cycle %0d: quality of reader %0d: q %b b %b k %b better %b near %b nearer %b, model q %p b %p k %p better %p near %p nearer %p",
                 cycles, r, qual3, back3, known3, better3, near3, nearer3, exp_qual[0],
                 exp_back[0], exp_known[0], exp_better[0], exp_near[0], exp_nearer[0]);
        end
        errors++;
      end
    end

    // the alignment estimator adds the step at the end of the cycle
    track_anchor = int'(anchor3);
    for (int r = 0; r < READERS; r++) begin
      ofs[r] += int'(step3[r]);
      eps_sum[r] += eps_of(r) - eps_of(track_anchor);
      eps_sq[r]  += (eps_of(r) - eps_of(track_anchor)) * (eps_of(r) - eps_of(track_anchor));
    end
    eps_count++;
    ofs_hist[(stim_cyc+1)%RING] = ofs;

    // interpolated beat leaving, then the beats entering
    if (wrap_on) begin
      if (wrap_beat >= WRAP_PIPE + 12) begin
        wrap_check(wrap_beat - WRAP_PIPE);
      end
      wrap_drive();
      wrap_beat++;
    end

    stim_cyc++;
    make_beat();
  endtask

  task automatic run(input int count);
    repeat (count) cycle();
  endtask

  // sector boundary: beats outside a sector, the front-end marker, the sos
  // beat on deep_i and the load of the acquisition anchor
  task automatic new_sector(input int mu, input logic freeze, input int anchor);
    in_sector = 1'b0;
    run(LOOP_LAT + 8);
    cfg.zone.align_mu    = 4'(mu);
    cfg.glb.freeze.align = freeze;
    fe_sos               = 1'b1;
    run(1);
    fe_sos               = 1'b0;
    run(LOOP_LAT - 1);
    in_sector            = 1'b1;
    sos_next             = 1'b1;
    run(4);
    anchor_in            = READER_W'(anchor);
    anchor_load          = 1'b1;
    run(1);
    anchor_load          = 1'b0;
    anchor_in            = '0;
  endtask

  task automatic clear_counts();
    for (int r = 0; r < READERS; r++) begin
      step_sum[r]   = 0;
      step_count[r] = 0;
    end
    clamped = 0;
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
    $display("%s: reader %0d delay error against anchor %0d %0.4f sample mean, %0.4f RMS, %0d steps, sum %0d",
             what, r, anchor3, mean, rms, step_count[r], step_sum[r]);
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

  // qualification of the alignment estimator over the live readers
  function automatic logic [READERS-1:0] qualified3(input logic [READERS-1:0] live);
    logic [READERS-1:0] figured;
    figured = known3 & live;
    for (int r = 0; r < READERS; r++) begin
      qualified3[r] = figured[r] && qual3[r];
      for (int o = 0; o < READERS; o++) begin
        if (o != r && figured[o] && !near3[r][o]) begin
          qualified3[r] = 1'b0;
        end
      end
    end
  endfunction

  // every reader measured, the noisy one ranked below the others
  task automatic expect_rank(input string what, input int low);
    $display("%s: known %b, above the threshold %b, qualified %b, above hand-back %b", what,
             known3, qual3, qualified3('1), back3);
    if (known3 != '1) begin
      $error("%s: quality known only for readers %b", what, known3);
      errors++;
    end
    if (qualified3('1) != ~(READERS'(1) << low)) begin
      $error("%s: readers %b qualified, expected all but reader %0d", what, qualified3('1), low);
      errors++;
    end
    for (int r = 0; r < READERS; r++) begin
      if (r != low && !better3[r][low]) begin
        $error("%s: reader %0d is not ranked above reader %0d", what, r, low);
        errors++;
      end
      if (better3[low][r]) begin
        $error("%s: reader %0d is ranked above reader %0d", what, low, r);
        errors++;
      end
    end
  endtask

  task automatic expect_anchor(input string what, input int a);
    $display("%s: anchor %0d", what, anchor3);
    if (int'(anchor3) != a) begin
      $error("%s: anchor is %0d, expected %0d", what, anchor3, a);
      errors++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int ofs_before [READERS];
    int steps_before;
    static int sos_after [4] = '{0, 1, 10, 20};
    // ties of 32 N = U, 128 N = 5 U and 64 N = 3 U
    static int tie_noise [3] = '{2, 5, 3};
    static int tie_curve [3] = '{64, 128, 64};

    errors      = 0;
    cycles      = 0;
    compared    = 0;
    clamped     = 0;
    closes      = 0;
    eps_count   = 0;
    eps_sum     = '{default: 0.0};
    eps_sq      = '{default: 0.0};
    exp_step3   = '{default: 0};
    exp_step2   = '{default: 0};
    exp_anchor3 = 0;
    exp_anchor2 = 0;
    trk_reset(0, 3);
    trk_reset(1, 2);
    chan_seed(int'($urandom_range(1 << 20)));

    cfg         = '0;
    mask        = 3'b011;
    ta          = '0;
    fe_sos      = 1'b0;
    seq_state   = SEQ_DATA;
    deep        = '0;
    x_deep      = '0;
    anchor_load = 1'b0;
    anchor_in   = '0;
    in_sector   = 1'b0;
    sos_next    = 1'b0;
    erase_pct   = 0;
    burst_on    = 1'b0;
    lead_erased = 1'b0;
    flag_line   = 0;
    zero_line   = 0;
    held_lanes  = 0;
    reach_lanes = 0;
    bit_index   = 0;
    nco_phase   = 0.0;
    stim_cyc    = 0;
    for (int r = 0; r < READERS; r++) begin
      ofs[r]   = 0;
      truth[r] = 0;
    end
    gain  = '{1.0, 0.8, 0.9};
    width = '{0.9, 1.2, 0.75};
    noise = '{NOISE, NOISE, NOISE};
    settle_offsets();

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
    clear_counts();
    if (closes != 0) begin
      $error("wrap: %0d steps outside a sector", closes);
      errors++;
    end

    // -------------------------------------------------------------------------
    // Two readers, positive delay error: the offset falls and converges
    // -------------------------------------------------------------------------

    ofs[1] = ONE * 3 / 10;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b0, 0);
    expect_anchor("two readers", 0);
    clear_counts();
    run(400);
    $display("sign: reader 1 error +0.3 sample, first 400 beats moved it by %0d", step_sum[1]);
    if (step_sum[1] >= 0) begin
      $error("sign: a positive delay error raised the offset by %0d", step_sum[1]);
      errors++;
    end
    run_converge(CONVERGE_BEATS);
    expect_converged("positive error", 1);
    expect_held("positive error, anchor", 0);
    expect_held("positive error, masked", 2);

    // -------------------------------------------------------------------------
    // Negative delay error, with erased lanes
    // -------------------------------------------------------------------------

    // A combiner flags a run of at least the taps' reach after an erased
    // sample, never a lone lane, so 5% of the beats start a run of 11 lanes.

    ofs[1]    = -ONE / 4;
    erase_pct = 5;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b0, 0);
    clear_counts();
    run(400);
    if (step_sum[1] <= 0) begin
      $error("sign: a negative delay error lowered the offset by %0d", -step_sum[1]);
      errors++;
    end
    run_converge(CONVERGE_BEATS);
    erase_pct = 0;
    expect_converged("negative error, runs of erased lanes", 1);
    expect_held("negative error, anchor", 0);

    // every lane erased: no block gives a step
    erase_pct = 100;
    ofs[1] += ONE / 5;
    settle_offsets();
    run(SETTLE);
    clear_counts();
    run(600);
    erase_pct = 0;
    expect_held("every lane erased", 1);
    ofs[1] -= ONE / 5;
    settle_offsets();

    // -------------------------------------------------------------------------
    // Freeze bit, and beats outside the data phase
    // -------------------------------------------------------------------------

    ofs[1] = ONE / 5;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b1, 0);
    clear_counts();
    run(800);
    expect_held("freeze", 1);

    new_sector(ALIGN_MU, 1'b0, 0);
    seq_state = SEQ_SYNC_SEARCH;
    clear_counts();
    run(600);
    expect_held("sync search", 1);
    seq_state = SEQ_DATA;
    in_sector = 1'b0;
    run(600);
    expect_held("outside the sector", 1);
    in_sector = 1'b1;
    run(400);
    if (step_count[1] == 0) begin
      $error("data phase: no step after the sector resumed");
      errors++;
    end

    // -------------------------------------------------------------------------
    // Three readers with reader 2 as the acquisition anchor
    // -------------------------------------------------------------------------

    mask   = 3'b111;
    ofs[0] = ONE / 5;
    ofs[1] = -ONE / 5;
    ofs[2] = 0;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b0, 2);
    expect_anchor("three readers", 2);
    clear_counts();
    run_converge(CONVERGE_BEATS);
    expect_converged("three readers, anchor 2", 0);
    expect_converged("three readers, anchor 2", 1);
    expect_held("three readers, anchor", 2);

    // anchor masked: reader 0 follows in the cyclic order and keeps its offset.
    // A block closed before the handover still steps reader 0, so counting
    // starts after the step latency.
    mask = 3'b011;
    truth[1] += ONE * 3 / 20;
    run(3);
    expect_anchor("anchor masked", 0);
    run(STEP_LAT);
    ofs_before = ofs;
    clear_counts();
    run_converge(CONVERGE_BEATS);
    expect_held("anchor masked, new anchor", 0);
    expect_held("anchor masked, masked reader", 2);
    expect_converged("anchor masked", 1);
    if (ofs[0] != ofs_before[0]) begin
      $error("handover: reader 0 moved from %0d to %0d", ofs_before[0], ofs[0]);
      errors++;
    end

    // reader 2 back: no hand-back within the sector, it is tracked instead
    mask = 3'b111;
    truth[2] -= ONE / 10;
    run(3);
    clear_counts();
    run_converge(CONVERGE_BEATS);
    expect_anchor("old anchor back", 0);
    expect_held("old anchor back, anchor", 0);
    expect_converged("old anchor back", 1);
    expect_converged("old anchor back", 2);

    // next sector start: the acquisition hands the anchor back
    new_sector(ALIGN_MU, 1'b0, 2);
    expect_anchor("hand-back at the sector start", 2);
    clear_counts();
    run(1000);
    expect_held("hand-back, anchor", 2);

    // -------------------------------------------------------------------------
    // TA of the anchor: no step during it, reader 0 takes over and keeps the
    // anchor after the TA, and reader 2 is tracked against it
    // -------------------------------------------------------------------------

    truth[2] += ONE / 8;
    settle_offsets();
    ta[2] = 1'b1;
    run(3);
    expect_anchor("TA of the anchor", 0);
    run(STEP_LAT);
    clear_counts();
    run(600);
    expect_held("TA of the anchor", 0);
    expect_held("TA of the anchor", 1);
    expect_held("TA of the anchor", 2);
    ta[2] = 1'b0;
    clear_counts();
    run_converge(CONVERGE_BEATS);
    expect_anchor("after the TA", 0);
    expect_held("after the TA, anchor", 0);
    expect_converged("after the TA", 2);

    // TA of a masked reader holds nothing
    mask = 3'b011;
    ta[2] = 1'b1;
    clear_counts();
    run(600);
    $display("TA of a masked reader: reader 1 took %0d steps", step_count[1]);
    if (step_count[1] == 0) begin
      $error("TA of a masked reader held the tracking");
      errors++;
    end
    ta[2] = 1'b0;
    mask  = 3'b111;

    // -------------------------------------------------------------------------
    // Readers without signal give no step. An inverted reader has no area
    // test to stop it, so its slope product turns over and it moves away.
    // -------------------------------------------------------------------------

    new_sector(ALIGN_MU, 1'b0, 0);
    gain[1]  = 0.0;
    noise[1] = 0.0;
    gain[2]  = -0.9;
    ofs[1]  += ONE / 5;
    ofs[2]  += ONE / 5;
    settle_offsets();
    run(SETTLE);
    clear_counts();
    run(1500);
    expect_held("no signal", 1);
    $display("inverted signal: reader 2 delay error +0.2 sample, moved by %0d", step_sum[2]);
    if (step_sum[2] <= 0) begin
      $error("inverted signal: reader 2 moved by %0d, expected away from the anchor",
             step_sum[2]);
      errors++;
    end

    // anchor without signal: nobody moves
    gain  = '{0.0, 0.8, 0.9};
    noise = '{0.0, NOISE, NOISE};
    run(SETTLE);
    clear_counts();
    run(1000);
    expect_held("anchor without signal", 1);
    expect_held("anchor without signal", 2);
    gain  = '{1.0, 0.8, 0.9};
    noise = '{NOISE, NOISE, NOISE};

    // -------------------------------------------------------------------------
    // A reader with noise of its own takes the noise shift, the others do not
    // -------------------------------------------------------------------------

    noise = '{NOISE, NOISE, NOISY * NOISE};
    ofs   = truth;
    ofs[2] += ONE / 4;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b0, 0);
    clear_counts();
    for (int r = 0; r < READERS; r++) begin
      void'(trk_slowed(0, r));
    end
    run_converge(CONVERGE_BEATS);
    begin
      int slow1;
      int slow2;
      slow1 = trk_slowed(0, 1);
      slow2 = trk_slowed(0, 2);
      $display("noisy reader: readers 1 and 2 took the noise shift in %0d and %0d blocks",
               slow1, slow2);
      if (slow2 == 0 || slow1 != 0) begin
        $error("noisy reader: noise shift in %0d blocks of reader 1 and %0d of reader 2",
               slow1, slow2);
        errors++;
      end
    end
    expect_converged("noisy reader", 1);
    expect_rank("noisy reader", 2);
    begin
      real mean;
      real rms;
      mean = eps_sum[2] / real'(eps_count);
      rms  = $sqrt(eps_sq[2] / real'(eps_count));
      $display("noisy reader: reader 2 delay error against anchor %0d %0.4f sample mean, %0.4f RMS",
               anchor3, mean, rms);
      if (mean > NOISY_MEAN || mean < -NOISY_MEAN || rms > NOISY_RMS) begin
        $error("noisy reader: reader 2 delay error %0.4f mean, %0.4f RMS", mean, rms);
        errors++;
      end
    end
    noise = '{NOISE, NOISE, NOISE};

    // -------------------------------------------------------------------------
    // A preset load clears the quality figures until the next block
    // -------------------------------------------------------------------------

    cfg.load_preset = 1'b1;
    new_sector(ALIGN_MU, 1'b0, 0);
    cfg.load_preset = 1'b0;
    if (known3 != '0 || known2 != '0) begin
      $error("preset load: quality still known for readers %b and %b", known3, known2);
      errors++;
    end
    run(200);
    if (known3 != '1) begin
      $error("preset load: after 200 beats known %b", known3);
      errors++;
    end
    run(SETTLE_BEATS);
    if (qualified3('1) != '1) begin
      $error("preset load: after %0d beats qualified %b", SETTLE_BEATS + 200, qualified3('1));
      errors++;
    end
    $display("preset load: figures cleared, then known %b and qualified %b", known3,
             qualified3('1));

    // -------------------------------------------------------------------------
    // A TA of one beat costs only the blocks around it, and a masked reader
    // loses its figure until a block measures it again
    // -------------------------------------------------------------------------

    cfg.load_preset = 1'b1;
    new_sector(ALIGN_MU, 1'b0, 0);
    cfg.load_preset = 1'b0;
    ta[1] = 1'b1;
    run(1);
    ta[1] = 1'b0;
    run(200);
    if (!known3[1] || !known2[1]) begin
      $error("one-beat TA: reader 1 without a figure in the same sector, known %b and %b",
             known3, known2);
      errors++;
    end
    // A figure of a few blocks at this noise can lie 1/8 from an equal
    // reader's, so the qualification is checked once about 30 blocks have
    // averaged it.
    run(SETTLE_BEATS);
    mask = 3'b011;
    run(5);
    if (known3 != 3'b011 || qualified3(mask) != 3'b011) begin
      $error("masked reader: known %b, qualified %b", known3, qualified3(mask));
      errors++;
    end
    mask = 3'b111;
    run(5);
    if (known3[2]) begin
      $error("returning reader: figure known before a block measured it");
      errors++;
    end
    run(200);
    if (known3 != '1) begin
      $error("returning reader: after 200 beats known %b", known3);
      errors++;
    end
    run(SETTLE_BEATS);
    if (qualified3('1) != '1) begin
      $error("returning reader: after %0d beats qualified %b", SETTLE_BEATS + 200,
             qualified3('1));
      errors++;
    end
    $display("one-beat TA and masked reader: known %b and qualified %b", known3, qualified3('1));

    // -------------------------------------------------------------------------
    // A block of few lanes after an erasure in the data measures no reader and
    // leaves the noise measure as the full blocks before it left it
    // -------------------------------------------------------------------------

    // Reader 2 loses its figure while masked for a few beats. Every lane is
    // then flagged for three blocks and up to SHORT_BEATS beats before a close,
    // so the first block after the erasure keeps few lanes.
    mask = 3'b011;
    run(5);
    mask      = 3'b111;
    erase_pct = 100;
    run(3 * int'(TRACK_BLOCK));
    while (trk_count(0) != int'(TRACK_BLOCK) - SHORT_BEATS) begin
      run(1);
    end
    erase_pct = 0;
    while (trk_count(0) != int'(TRACK_BLOCK) - 1) begin
      run(1);
    end
    run(1);
    run(STEP_LAT + 5);
    begin
      int  lanes;
      int  weight [READERS];
      real figure [READERS];
      lanes = trk_block_lanes(0);
      for (int r = 0; r < READERS; r++) begin
        weight[r] = trk_block_weight(0, r);
        figure[r] = real'(trk_block_energy(0, r)) / real'(weight[r] > 0 ? weight[r] : 1);
      end
      $display("block of few lanes: %0d lanes, W' of %p without the lane limit, Q' / W' of %0.2f, %0.2f and %0.2f, known %b",
               lanes, weight, figure[0], figure[1], figure[2], known3);
      if (lanes == 0 || lanes >= int'(TRACK_MIN_LANES)) begin
        $error("block of few lanes: the block after the erasure has %0d lanes", lanes);
        errors++;
      end
      if (weight[2] < (1 << 16)) begin
        $error("block of few lanes: reader 2 would not be measured without the limit");
        errors++;
      end
      if (known3 != 3'b011) begin
        $error("block of few lanes: figures known for readers %b", known3);
        errors++;
      end
    end
    run(200);
    $display("next blocks: %0d lanes, Q' / W' of %0.2f, %0.2f and %0.2f, known %b",
             trk_block_lanes(0), real'(trk_block_energy(0, 0)) / real'(trk_block_weight(0, 0)),
             real'(trk_block_energy(0, 1)) / real'(trk_block_weight(0, 1)),
             real'(trk_block_energy(0, 2)) / real'(trk_block_weight(0, 2)), known3);
    if (known3 != '1) begin
      $error("block of few lanes: after the next block known %b", known3);
      errors++;
    end

    // -------------------------------------------------------------------------
    // Common shift of every reader: only delays against the anchor count
    // -------------------------------------------------------------------------

    ofs   = truth;
    settle_offsets();
    new_sector(ALIGN_MU, 1'b0, 0);
    for (int r = 0; r < READERS; r++) begin
      truth[r] -= ONE * 3 / 10;
    end
    settle_offsets();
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
    // Residue with the largest shift, then shift 0 with large errors
    // -------------------------------------------------------------------------

    ofs[0] = truth[0];
    ofs[1] = truth[1] + ONE / 4;
    ofs[2] = truth[2] - ONE / 4;
    settle_offsets();
    new_sector(15, 1'b0, 0);
    clear_counts();
    run(2000);
    $display("shift 15: readers 1 and 2 moved by %0d and %0d in %0d and %0d steps", step_sum[1],
             step_sum[2], step_count[1], step_count[2]);
    if (step_sum[1] >= 0 || step_sum[2] <= 0) begin
      $error("shift 15: the residues gave no net step toward the anchor");
      errors++;
    end

    ofs[0] = truth[0];
    ofs[1] = truth[1] + ONE / 2;
    ofs[2] = truth[2] - ONE / 2;
    settle_offsets();
    new_sector(0, 1'b0, 0);
    clear_counts();
    run(100);
    $display("shift 0: %0d steps at the clamp", clamped);
    if (clamped == 0) begin
      $error("shift 0: no step reached its limit");
      errors++;
    end
    run(1500);

    // -------------------------------------------------------------------------
    // Transition channels, erf (positive bit response) and Lorentzian
    // (dipulse), with readers of PW50 0.94 and 1.18 bits and their own gains
    // -------------------------------------------------------------------------

    for (int sh = SHAPE_ERF; sh <= SHAPE_LORENTZ; sh++) begin
      automatic string name = (sh == SHAPE_ERF) ? "erf" : "Lorentzian";

      // narrow anchor, wide readers
      chan_shape(sh);
      width  = '{0.94, 1.18, 1.18};
      gain   = '{1.0, 0.7, 1.25};
      ofs    = truth;
      ofs[1] += ONE * 3 / 10;
      ofs[2] -= ONE / 4;
      settle_offsets();
      new_sector(ALIGN_MU, 1'b0, 0);
      clear_counts();
      run(400);
      $display("%s sign: errors +0.3 and -0.25 sample, first 400 beats moved readers 1 and 2 by %0d and %0d",
               name, step_sum[1], step_sum[2]);
      if (step_sum[1] >= 0 || step_sum[2] <= 0) begin
        $error("%s sign: readers 1 and 2 moved by %0d and %0d", name, step_sum[1], step_sum[2]);
        errors++;
      end
      run_converge(CONVERGE_BEATS);
      expect_converged({name, ", anchor PW50 0.94"}, 1);
      expect_converged({name, ", anchor PW50 0.94"}, 2);
      expect_held({name, ", anchor PW50 0.94, anchor"}, 0);

      // wide anchor, narrow readers
      width  = '{0.94, 1.18, 0.94};
      gain   = '{0.8, 1.1, 1.3};
      ofs    = truth;
      ofs[0] -= ONE / 4;
      ofs[2] += ONE / 5;
      settle_offsets();
      new_sector(ALIGN_MU, 1'b0, 1);
      clear_counts();
      run_converge(CONVERGE_BEATS);
      expect_converged({name, ", anchor PW50 1.18"}, 0);
      expect_converged({name, ", anchor PW50 1.18"}, 2);
      expect_held({name, ", anchor PW50 1.18, anchor"}, 1);
    end
    chan_shape(SHAPE_GAUSS);
    width = '{0.9, 1.2, 0.75};
    gain  = '{1.0, 0.8, 0.9};

    // -------------------------------------------------------------------------
    // Erasure bursts that end with a flag reach of 11 samples: lags 12 to 15
    // of the next lanes reach the zeroed samples, and the history's flags keep
    // those lanes out. The sector starts clear after fully flagged beats.
    // -------------------------------------------------------------------------

    ofs         = truth;
    settle_offsets();
    lead_erased = 1'b1;
    new_sector(ALIGN_MU, 1'b0, 0);
    lead_erased = 1'b0;
    burst_on    = 1'b1;
    held_lanes  = 0;
    reach_lanes = 0;
    clear_counts();
    run_converge(CONVERGE_BEATS);
    burst_on = 1'b0;
    $display("erasure bursts: %0d lanes held out by the history, %0d of them reaching a zeroed sample at lag 12 to 15",
             held_lanes, reach_lanes);
    if (reach_lanes == 0) begin
      $error("erasure bursts: no clear lane reached a zeroed sample at lag 12 to 15");
      errors++;
    end
    expect_converged("erasure bursts", 1);
    expect_converged("erasure bursts", 2);
    expect_held("erasure bursts, anchor", 0);

    // -------------------------------------------------------------------------
    // An sos beat between a block close and its step cancels the step
    // -------------------------------------------------------------------------

    foreach (sos_after[j]) begin
      ofs    = truth;
      ofs[1] += ONE / 4;
      settle_offsets();
      new_sector(ALIGN_MU, 1'b0, 0);
      run(200);

      // the beat on deep_i now closes a block on the next edge, cycle D
      while (trk_count(0) != int'(TRACK_BLOCK) - 1) begin
        run(1);
      end
      if (sos_after[j] == 1) begin
        sos_next = 1'b1;
      end
      run(1);
      clear_counts();
      if (sos_after[j] > 1) begin
        run(sos_after[j] - 2);
        sos_next = 1'b1;
      end
      run(STEP_LAT + 5 - (sos_after[j] > 1 ? sos_after[j] - 2 : 0));
      if (sos_after[j] == 0) begin
        $display("no sos: reader 1 took %0d step after the close", step_count[1]);
        if (step_count[1] != 1) begin
          $error("no sos: reader 1 took %0d steps in %0d cycles after the close", step_count[1],
                 STEP_LAT + 5);
          errors++;
        end
      end else begin
        $display("sos on cycle D + %0d: reader 1 took %0d steps", sos_after[j], step_count[1]);
        if (step_count[1] != 0) begin
          $error("sos on cycle D + %0d: the step of the block was not cancelled", sos_after[j]);
          errors++;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Noise shift at the tie of each comparison
    // -------------------------------------------------------------------------

    // N_r and U_r of every reader are forced to each tie in turn, because the
    // runs above need not meet one. No model cycle follows these checks.
    foreach (tie_noise[j]) begin
      force u_track3.noise_q  = {3{38'(tie_noise[j])}};
      force u_track3.stored_q = {3{38'(tie_curve[j])}};
      repeat (3) @(posedge clk);
      #0.1;
      for (int r = 0; r < READERS; r++) begin
        if (int'(u_track3.extra_q[r]) != noise_shift(tie_noise[j], tie_curve[j])) begin
          $error("noise shift of reader %0d at N %0d and U %0d is %0d, expected %0d", r,
                 tie_noise[j], tie_curve[j], u_track3.extra_q[r],
                 noise_shift(tie_noise[j], tie_curve[j]));
          errors++;
        end
      end
      release u_track3.noise_q;
      release u_track3.stored_q;
    end
    $display("RESULT noise shift checked at %0d ties on every reader", $size(tie_noise));

    // -------------------------------------------------------------------------
    // Result
    // -------------------------------------------------------------------------

    $display("RESULT cycles %0d, steps, anchors and quality compared on %0d cycles, %0d step cycles, wrap worst %0.3f LSB",
             cycles, compared, closes, worst_wrap);
    if (errors == 0) begin
      $display("PASS tb_track");
    end else begin
      $display("FAIL tb_track: %0d errors", errors);
    end
    $finish;
  end

endmodule
