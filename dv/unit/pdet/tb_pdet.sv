// =============================================================================
// tb_pdet.sv
// Preliminary detector unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_pdet;
  import urn_tdmr_pkg::*;

  // ===========================================================================
  // C side: noise and the full-state search
  // ===========================================================================

  import "DPI-C" function void pdet_noise_seed(input int seed);
  import "DPI-C" function int pdet_noisy_sample(
    input int ideal,
    input int sigma_x16
  );
  import "DPI-C" function void pdet_search_clear();
  import "DPI-C" function void pdet_search_push(
    input int sample,
    input int empty
  );
  import "DPI-C" function int pdet_search_run(
    input int length,
    input int tap0,
    input int tap1,
    input int tap2,
    input int tap3,
    input int tap4
  );
  import "DPI-C" function int pdet_search_bit(input int index);

  // C side: beat-level model of the datasheet
  import "DPI-C" function void pdet_model_reset();
  import "DPI-C" function void pdet_model_beat(
    input int n,
    input int sos,
    input int empty,
    input int len_cfg,
    input int x0,
    input int x1,
    input int x2,
    input int x3,
    input int x4,
    input int x5,
    input int x6,
    input int x7,
    input int t0,
    input int t1,
    input int t2,
    input int t3,
    input int t4
  );
  import "DPI-C" function int pdet_model_fast_bits();
  import "DPI-C" function int pdet_model_ted(input int lane);
  import "DPI-C" function int pdet_model_deep_bits();

  localparam int unsigned MaxBeats = 60000;
  localparam int unsigned MaxBits = MaxBeats * LANES + 16;
  localparam int unsigned MaxSectors = 64;
  localparam int unsigned SkipBits = 4;  // start-up bits of a sector left out of the counts
  localparam int unsigned NoiseSeed = 20261220;

  // allowed ratio of detector to full-state bit error rate
  localparam real DeepRatio = 3.0;
  localparam real FastRatio = 6.0;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                              clk;
  logic                              rst_n;
  urn_sector_cfg_t                   cfg;
  urn_comb_beat_t                    comb;
  logic            [      LANES-1:0] empty;
  tap_t            [TARGET_TAPS-1:0] target;
  urn_fast_dec_t                     fast;
  urn_deep_dec_t                     deep;

  urn_pdet u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg),
    .comb_i  (comb),
    .empty_i (empty),
    .target_i(target),
    .fast_o  (fast),
    .deep_o  (deep)
  );

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  // ===========================================================================
  // Stimulus, built ahead of the run
  // ===========================================================================

  typedef int taps_t[TARGET_TAPS];

  // sector plan
  typedef struct {
    string name;
    taps_t taps;
    int    len;
    int    sigma_x16;
    int    beats;
    int    gap;        // beats outside a sector before this one, eos on the first
    int    n_min;
    int    n_max;
    int    erase_pct;
    bit    exact;      // high SNR: no error allowed, Mueller-Muller outputs checked
    bit    search;     // compare with the full-state search
    int    drift;      // per-cycle target jitter, LSBs either way
    int    preamble;   // first bits on the ++-- pattern, which also fills the gap
  } sector_t;

  sector_t            sectors          [         $];

  // per beat
  int                 beat_count;
  cnt_t               beat_n           [  MaxBeats];
  urn_mark_t          beat_mark        [  MaxBeats];
  logic         [7:0] beat_erase       [  MaxBeats];
  logic         [7:0] beat_empty       [  MaxBeats];
  comb_sample_t       beat_sample      [  MaxBeats]                         [LANES];
  int                 beat_first       [  MaxBeats];  // bit index of lane 0
  int                 beat_sector      [  MaxBeats];  // -1 outside a sector
  int                 beat_len_cfg     [  MaxBeats];

  // model decisions, deep ones under the beat they belong to
  logic         [7:0] model_fast       [  MaxBeats];
  int                 model_ted        [  MaxBeats]                         [LANES];
  logic         [7:0] model_deep       [  MaxBeats];
  int                 model_mismatches;

  // per bit
  bit                 bit_value        [   MaxBits];
  int                 bit_sector       [   MaxBits];
  bit                 bit_counted      [   MaxBits];
  bit                 bit_erased       [   MaxBits];
  bit                 bit_empty        [   MaxBits];
  int                 bit_sample       [   MaxBits];

  // per sector results
  int                 sector_first_bit [MaxSectors];
  int                 sector_last_bit  [MaxSectors];
  int                 fast_errors      [MaxSectors];
  int                 deep_errors      [MaxSectors];
  int                 counted_bits     [MaxSectors];
  int                 ted_errors       [MaxSectors];

  int                 failures;
  int                 ted_checked;

  function automatic taps_t make_taps(int t0, int t1, int t2, int t3, int t4);
    taps_t taps;
    taps[0] = t0;
    taps[1] = t1;
    taps[2] = t2;
    taps[3] = t3;
    taps[4] = t4;
    return taps;
  endfunction

  function automatic int ideal_level(int index, taps_t taps, int len);
    int level;
    level = 0;
    for (int j = 0; j < len; j++) begin
      level += taps[j] * (bit_value[index-j] ? 1 : -1);
    end
    return level;
  endfunction

  // A sector off the preamble breaks the history rule of the sector start, so
  // its first SkipBits decisions may be wrong and are not scored. An output whose
  // level windows reach them is checked against the model only.
  function automatic bit level_scored(int index, int s);
    return sectors[s].preamble > 0
        || index - sectors[s].len + 1 >= sector_first_bit[s] + int'(SkipBits);
  endfunction

  task automatic add_sector(string name, taps_t taps, int len, int sigma_x16, int beats, int gap,
                            int n_min, int n_max, int erase_pct, bit exact, bit search,
                            int drift = 0, int preamble = 0);
    sector_t sector;
    sector.name      = name;
    sector.taps      = taps;
    sector.len       = len;
    sector.sigma_x16 = sigma_x16;
    sector.beats     = beats;
    sector.gap       = gap;
    sector.n_min     = n_min;
    sector.n_max     = n_max;
    sector.erase_pct = erase_pct;
    sector.exact     = exact;
    sector.search    = search;
    sector.drift     = drift;
    sector.preamble  = preamble;
    sectors.push_back(sector);
  endtask

  // any code that stands for the length
  function automatic int length_code(int len);
    if (len == 3) begin
      return $urandom_range(3, 0);
    end
    if (len == 5) begin
      return $urandom_range(7, 5);
    end
    return 4;
  endfunction

  // ++-- at a phase, on the bit index
  function automatic bit preamble_bit(int index, int phase);
    return ((index + phase) % 4) < 2;
  endfunction

  task automatic build_stimulus();
    int len_code;
    int phase;
    int skip;
    int bit_count;
    int beat;
    taps_t previous_taps;
    int previous_len;

    for (int i = 0; i < int'(MaxBits); i++) begin
      bit_counted[i] = 1'b0;
      bit_erased[i]  = 1'b0;
      bit_empty[i]   = 1'b0;
    end
    for (int i = 0; i < int'(MaxSectors); i++) begin
      fast_errors[i]  = 0;
      deep_errors[i]  = 0;
      counted_bits[i] = 0;
      ted_errors[i]   = 0;
    end

    // history before the first beat
    bit_count = 8;
    for (int i = 0; i < bit_count; i++) begin
      bit_value[i]  = 1'($urandom);
      bit_sector[i] = -1;
    end
    beat = 0;
    previous_taps = sectors[0].taps;
    previous_len = sectors[0].len;

    foreach (sectors[s]) begin
      // gap beats carry the previous channel and, from the first, the next length
      len_code = length_code(sectors[s].len);
      phase = 0;
      skip = int'(SkipBits);
      if (sectors[s].preamble > 0) begin
        phase = $urandom_range(3, 0);
        skip = 0;
      end
      for (int g = 0; g < sectors[s].gap; g++) begin
        // a preamble gap holds at least the four bits before the start
        beat_n[beat] = cnt_t'((sectors[s].preamble > 0) ? $urandom_range(8, 4) :
                              $urandom_range(8, 0));
        beat_mark[beat] = '0;
        beat_mark[beat].eos = (g == 0) && (s > 0);
        beat_erase[beat] = 8'($urandom);
        beat_empty[beat] = beat_erase[beat] & 8'($urandom);
        beat_first[beat] = bit_count;
        beat_sector[beat] = -1;
        beat_len_cfg[beat] = len_code;
        for (int k = 0; k < LANES; k++) begin
          if (k < int'(beat_n[beat])) begin
            bit_value[bit_count] = (sectors[s].preamble > 0) ? preamble_bit(bit_count, phase) :
                                   1'($urandom);
            bit_sector[bit_count] = -1;
            beat_sample[beat][k] =
              comb_sample_t'(pdet_noisy_sample(ideal_level(bit_count, previous_taps, previous_len),
                                               sectors[s].sigma_x16));
            bit_count++;
          end else begin
            beat_sample[beat][k] = comb_sample_t'($urandom);
          end
        end
        beat++;
      end

      sector_first_bit[s] = bit_count;
      for (int b = 0; b < sectors[s].beats; b++) begin
        beat_n[beat] = cnt_t'($urandom_range(sectors[s].n_max, sectors[s].n_min));
        beat_mark[beat] = '0;
        beat_mark[beat].in_sector = 1'b1;
        beat_mark[beat].sos = (b == 0);
        beat_erase[beat] = '0;
        beat_empty[beat] = '0;
        beat_first[beat] = bit_count;
        beat_sector[beat] = s;
        beat_len_cfg[beat] = len_code;
        for (int k = 0; k < LANES; k++) begin
          if (k < int'(beat_n[beat])) begin
            bit_value[bit_count] = (bit_count < sector_first_bit[s] + sectors[s].preamble) ?
                                   preamble_bit(bit_count, phase) : 1'($urandom);
            bit_sector[bit_count] = s;
            bit_counted[bit_count] = (bit_count >= sector_first_bit[s] + skip);
            bit_erased[bit_count] = ($urandom_range(99, 0) < sectors[s].erase_pct);
            bit_empty[bit_count] = bit_erased[bit_count] && 1'($urandom);
            beat_erase[beat][k] = bit_erased[bit_count];
            beat_empty[beat][k] = bit_empty[bit_count];
            bit_sample[bit_count] = pdet_noisy_sample(
              ideal_level(bit_count, sectors[s].taps, sectors[s].len), sectors[s].sigma_x16);
            beat_sample[beat][k] = comb_sample_t'(bit_sample[bit_count]);
            bit_count++;
          end else begin
            // lanes at and above n carry rubbish and flags that must be ignored
            beat_erase[beat][k]  = 1'($urandom);
            beat_empty[beat][k]  = beat_erase[beat][k] && 1'($urandom);
            beat_sample[beat][k] = comb_sample_t'($urandom);
          end
        end
        beat++;
      end
      sector_last_bit[s] = bit_count - 1;
      previous_taps = sectors[s].taps;
      previous_len = sectors[s].len;
    end

    // trailing beats flush the pipeline
    for (int g = 0; g < 16; g++) begin
      beat_n[beat] = '0;
      beat_mark[beat] = '0;
      beat_mark[beat].eos = (g == 0);
      beat_erase[beat] = '0;
      beat_empty[beat] = '0;
      beat_first[beat] = bit_count;
      beat_sector[beat] = -1;
      beat_len_cfg[beat] = 0;
      for (int k = 0; k < LANES; k++) begin
        beat_sample[beat][k] = comb_sample_t'($urandom);
      end
      beat++;
    end
    beat_count = beat;
  endtask

  // target of the sector a beat belongs to, outside sectors the last one's
  function automatic taps_t beat_taps(int beat);
    int s;
    s = -1;
    for (int b = beat; b >= 0; b--) begin
      if (beat_sector[b] >= 0) begin
        s = beat_sector[b];
        break;
      end
    end
    if (s < 0) begin
      return sectors[0].taps;
    end
    return sectors[s].taps;
  endfunction

  function automatic int beat_len(int beat);
    for (int b = beat; b >= 0; b--) begin
      if (beat_sector[b] >= 0) begin
        return sectors[beat_sector[b]].len;
      end
    end
    return sectors[0].len;
  endfunction

  // ===========================================================================
  // Checks of one output beat
  // ===========================================================================

  task automatic check_fast(int beat);
    int s;
    s = beat_sector[beat];
    if (fast.bits !== model_fast[beat]) begin
      model_mismatches++;
      if (model_mismatches <= 10) begin
        $error("beat %0d: fast bits %b, model %b", beat, fast.bits, model_fast[beat]);
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if (int'(fast.ted[k]) != model_ted[beat][k]) begin
        model_mismatches++;
        if (model_mismatches <= 10) begin
          $error("beat %0d lane %0d: Mueller-Muller output %0d, model %0d", beat, k, fast.ted[k],
                 model_ted[beat][k]);
        end
      end
    end
    if (fast.n !== beat_n[beat]) begin
      $error("beat %0d: fast n %0d, expected %0d", beat, fast.n, beat_n[beat]);
      failures++;
    end
    for (int k = 0; k < LANES; k++) begin
      int index;
      index = beat_first[beat] + k;
      if (k >= int'(beat_n[beat])) begin
        if (fast.bits[k] !== 1'b0 || fast.ted[k] !== '0) begin
          $error("beat %0d lane %0d: idle lane not zero on fast_o", beat, k);
          failures++;
        end
        continue;
      end
      if (s < 0 || !bit_counted[index]) begin
        continue;
      end
      counted_bits[s]++;
      if (fast.bits[k] !== bit_value[index]) begin
        fast_errors[s]++;
      end else if (sectors[s].exact && sectors[s].erase_pct == 0 && sectors[s].drift == 0
                   && index > 0 && bit_sector[index-1] == s && bit_counted[index-1]
                   && level_scored(index - 1, s)) begin
        // y[k] r[k-1] - y[k-1] r[k] on the written bits, predecessor in the sector
        longint expected;
        expected = longint'(bit_sample[index])
                   * longint'(ideal_level(index - 1, sectors[s].taps, sectors[s].len))
                 - longint'(bit_sample[index-1])
                   * longint'(ideal_level(index, sectors[s].taps, sectors[s].len));
        ted_checked++;
        if (longint'(fast.ted[k]) != expected) begin
          ted_errors[s]++;
          if (ted_errors[s] <= 5) begin
            $error("beat %0d lane %0d: Mueller-Muller output %0d, expected %0d", beat, k,
                   fast.ted[k], expected);
          end
        end
      end
    end
  endtask

  task automatic check_deep(int beat);
    int s;
    s = beat_sector[beat];
    if (deep.bits !== model_deep[beat]) begin
      model_mismatches++;
      if (model_mismatches <= 10) begin
        $error("beat %0d: deep bits %b, model %b", beat, deep.bits, model_deep[beat]);
      end
    end
    if (deep.ctl !== urn_baud_ctl_t'({beat_mark[beat], beat_n[beat]})
        || deep.erase !== beat_erase[beat]) begin
      $error("beat %0d: deep control or erasures differ", beat);
      failures++;
    end
    for (int k = 0; k < LANES; k++) begin
      int index;
      index = beat_first[beat] + k;
      if (k >= int'(beat_n[beat])) begin
        if (deep.bits[k] !== 1'b0) begin
          $error("beat %0d lane %0d: idle lane not zero on deep_o", beat, k);
          failures++;
        end
        continue;
      end
      if (s < 0 || !bit_counted[index]) begin
        continue;
      end
      if (deep.bits[k] !== bit_value[index]) begin
        deep_errors[s]++;
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  int cycle;

  task automatic drive_beat(int beat);
    int ahead;
    taps_t taps;
    if (beat < beat_count) begin
      comb.ctl.mark = beat_mark[beat];
      comb.ctl.n    = beat_n[beat];
      comb.erase    = beat_erase[beat];
      empty         = beat_empty[beat];
      for (int k = 0; k < LANES; k++) begin
        comb.sample[k] = beat_sample[beat][k];
      end
      cfg.zone.target_len = 3'(beat_len_cfg[beat]);
    end else begin
      comb  = '0;
      empty = '0;
    end

    // the target is sampled two cycles ahead of its beat
    ahead = (beat + 2 < beat_count) ? beat + 2 : beat_count - 1;
    taps  = beat_taps(ahead);
    for (int j = 0; j < TARGET_TAPS; j++) begin
      int drift;
      drift = beat_drift(ahead);
      // taps at and above the length carry rubbish the detector must ignore
      target[j] = tap_t'((j < beat_len(ahead)) ? taps[j] + int'($urandom_range(2 * drift, 0)) -
                         drift : int'($urandom_range(400, 0)) - 200);
    end

    // the model sees exactly what the DUT samples on this cycle
    pdet_model_beat(
      int'(comb.ctl.n), int'(comb.ctl.mark.sos), int'(empty), int'(cfg.zone.target_len),
      int'(comb.sample[0]), int'(comb.sample[1]), int'(comb.sample[2]), int'(comb.sample[3]),
      int'(comb.sample[4]), int'(comb.sample[5]), int'(comb.sample[6]), int'(comb.sample[7]),
      int'(target[0]), int'(target[1]), int'(target[2]), int'(target[3]), int'(target[4]));
    if (beat < beat_count) begin
      model_fast[beat] = 8'(pdet_model_fast_bits());
      for (int k = 0; k < LANES; k++) begin
        model_ted[beat][k] = pdet_model_ted(k);
      end
    end
    if (beat >= 2 && beat - 2 < beat_count) begin
      model_deep[beat-2] = 8'(pdet_model_deep_bits());
    end
  endtask

  function automatic int beat_drift(int beat);
    for (int b = beat; b >= 0; b--) begin
      if (beat_sector[b] >= 0) begin
        return sectors[beat_sector[b]].drift;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // One plan: stimulus, run and scoring
  // ===========================================================================

  task automatic run_plan();
    build_stimulus();

    // beat b is driven in cycle b, fast_o carries it in cycle b+5, deep_o in b+7
    for (cycle = 0; cycle < beat_count + LAT_PDET_DEEP + 1; cycle++) begin
      if (cycle >= int'(LAT_PDET_FAST) && cycle - int'(LAT_PDET_FAST) < beat_count) begin
        check_fast(cycle - int'(LAT_PDET_FAST));
      end
      if (cycle >= int'(LAT_PDET_DEEP) && cycle - int'(LAT_PDET_DEEP) < beat_count) begin
        check_deep(cycle - int'(LAT_PDET_DEEP));
      end
      drive_beat(cycle);
      @(negedge clk);
    end

    // results per sector
    foreach (sectors[s]) begin
      real fast_rate;
      real deep_rate;
      fast_rate = real'(fast_errors[s]) / real'(counted_bits[s]);
      deep_rate = real'(deep_errors[s]) / real'(counted_bits[s]);
      $display("RESULT %s bits %6d  fast errors %5d (%.2e)  deep errors %5d (%.2e)",
               sectors[s].name, counted_bits[s], fast_errors[s], fast_rate, deep_errors[s],
               deep_rate);

      if (sectors[s].exact) begin
        if (deep_errors[s] != 0 || ted_errors[s] != 0
            || (sectors[s].erase_pct == 0 && fast_errors[s] != 0)) begin
          $error("%s: errors at high SNR", sectors[s].name);
          failures++;
        end
      end

      if (sectors[s].search) begin
        int  searched;
        int  search_errors;
        real search_rate;
        pdet_search_clear();
        for (int i = sector_first_bit[s]; i <= sector_last_bit[s]; i++) begin
          pdet_search_push(bit_sample[i], int'(bit_empty[i]));
        end
        searched = pdet_search_run(
          sectors[s].len,
          sectors[s].taps[0],
          sectors[s].taps[1],
          sectors[s].taps[2],
          sectors[s].taps[3],
          sectors[s].taps[4]
        );
        if (searched != sector_last_bit[s] - sector_first_bit[s] + 1) begin
          $error("%s: full-state search did not run", sectors[s].name);
          failures++;
        end
        search_errors = 0;
        for (int i = sector_first_bit[s]; i <= sector_last_bit[s]; i++) begin
          if (bit_counted[i] && pdet_search_bit(
              i - sector_first_bit[s]
            ) != int'(bit_value[i])) begin
            search_errors++;
          end
        end
        search_rate = real'(search_errors) / real'(counted_bits[s]);
        $display("RESULT %s full-state search errors %5d (%.2e)  ratio deep %.2f fast %.2f",
                 sectors[s].name, search_errors, search_rate,
                 real'(deep_errors[s]) / real'(search_errors > 0 ? search_errors : 1),
                 real'(fast_errors[s]) / real'(search_errors > 0 ? search_errors : 1));
        if (search_errors < 50) begin
          $error("%s: too few reference errors for a ratio", sectors[s].name);
          failures++;
        end
        if (real'(deep_errors[s]) > DeepRatio * real'(search_errors)
            || real'(fast_errors[s]) > FastRatio * real'(search_errors)) begin
          $error("%s: bit error rate above the allowed ratio", sectors[s].name);
          failures++;
        end
      end
    end

    $display("RESULT model mismatches %0d over %0d beats", model_mismatches, beat_count);
    if (model_mismatches != 0) begin
      failures++;
      model_mismatches = 0;
    end

    // every plan holds a clean sector, so the written-bit check must have run
    $display("RESULT Mueller-Muller outputs checked against the written bits %0d", ted_checked);
    if (ted_checked == 0) begin
      $error("no Mueller-Muller output was checked against the written bits");
      failures++;
    end
    ted_checked = 0;

  endtask

  // random traffic that is not scored
  task automatic drive_rubbish(bit start);
    comb = urn_comb_beat_t'({$urandom, $urandom, $urandom, $urandom});
    empty = comb.erase & 8'($urandom);
    comb.ctl.n = cnt_t'($urandom_range(8, 0));
    comb.ctl.mark = '0;
    comb.ctl.mark.in_sector = 1'b1;
    comb.ctl.mark.sos = start;
    for (int j = 0; j < TARGET_TAPS; j++) begin
      target[j] = tap_t'($urandom);
    end
    cfg.zone.target_len = 3'($urandom);
  endtask

  initial begin
    taps_t t3;
    taps_t t4;
    taps_t t5;
    taps_t t5b;

    pdet_noise_seed(NoiseSeed);
    pdet_model_reset();
    failures = 0;
    model_mismatches = 0;

    t3 = make_taps(410, 290, 95, 0, 0);
    t4 = make_taps(360, 310, 120, -45, 0);
    t5 = make_taps(330, 300, 150, 55, -25);
    t5b = make_taps(300, 200, 30, -110, -60);

    // error-free runs at high SNR, random n with rubbish above n
    add_sector("t3 high SNR", t3, 3, 128, 1500, 4, 0, 8, 0, 1, 0);
    add_sector("t4 high SNR", t4, 4, 128, 1500, 2, 0, 8, 0, 1, 0);
    add_sector("t5 high SNR", t5, 5, 128, 1500, 1, 0, 8, 0, 1, 0);
    add_sector("t5b high SNR", t5b, 5, 128, 1500, 1, 0, 8, 0, 1, 0);

    // target and length change at every start, one-beat gaps
    add_sector("change t3", t3, 3, 128, 64, 1, 0, 8, 0, 1, 0);
    add_sector("change t5", t5, 5, 128, 64, 1, 0, 8, 0, 1, 0);
    add_sector("change t4", t4, 4, 128, 64, 2, 0, 8, 0, 1, 0);
    add_sector("change t5b", t5b, 5, 128, 64, 1, 0, 8, 0, 1, 0);
    add_sector("change t3 again", t3, 3, 128, 64, 3, 0, 8, 0, 1, 0);

    // identity lanes: mostly empty and single-step beats
    add_sector("t5 sparse beats", t5, 5, 128, 1500, 2, 0, 2, 0, 1, 0);

    // erased lanes, deep decisions must still be right
    add_sector("t5 erasures", t5, 5, 128, 1500, 2, 3, 8, 3, 1, 0);

    // target moving every cycle, checked against the model
    add_sector("t4 drifting", t4, 4, 128, 1500, 2, 0, 8, 0, 1, 0, 6);
    add_sector("t5 drifting", t5, 5, 60 * 16, 1500, 2, 0, 8, 2, 0, 0, 6);

    // moderate SNR against the full-state search
    add_sector("t3 moderate SNR", t3, 3, 180 * 16, 9000, 2, 0, 8, 0, 0, 1);
    add_sector("t5 moderate SNR", t5, 5, 140 * 16, 9000, 2, 0, 8, 0, 0, 1);
    add_sector("t5b moderate SNR", t5b, 5, 120 * 16, 9000, 2, 0, 8, 0, 0, 1);

    // lowest and highest baud rates, where two beats hold about 7 and 15 bits
    add_sector("t5 moderate SNR, n 3 to 4", t5, 5, 140 * 16, 9000, 2, 3, 4, 0, 0, 1);
    add_sector("t5 moderate SNR, n 7 to 8", t5, 5, 140 * 16, 4500, 2, 7, 8, 0, 0, 1);

    // sectors on a preamble at a random phase, scored from their first bit
    for (int i = 0; i < 6; i++) begin
      add_sector($sformatf("t5b preamble %0d", i), t5b, 5, 128, 12, 1, 0, 8, 0, 1, 0, 0, 24);
      add_sector($sformatf("t4 preamble %0d", i), t4, 4, 128, 12, 1, 0, 8, 0, 1, 0, 0, 24);
    end

    cfg = '0;
    comb = '0;
    target = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_plan();

    // reset in mid-traffic, then a fresh plan from the first cycle after it
    for (int c = 0; c < 40; c++) begin
      drive_rubbish(c == 0);
      @(negedge clk);
    end
    #0.3 rst_n = 1'b0;
    for (int c = 0; c < 4; c++) begin
      @(negedge clk);
      if (fast !== '0 || deep !== '0) begin
        $error("outputs not cleared in reset");
        failures++;
      end
      drive_rubbish(1'b0);
    end
    rst_n = 1'b1;
    pdet_model_reset();
    sectors.delete();
    add_sector("after reset t5", t5, 5, 128, 300, 2, 0, 8, 0, 1, 0);
    add_sector("after reset t3", t3, 3, 128, 300, 1, 0, 8, 0, 1, 0);
    run_plan();

    if (failures == 0) begin
      $display("PASS tb_pdet: high and moderate SNR, target changes, preamble starts, ",
               "identity and erased lanes, reset");
    end else begin
      $display("FAIL tb_pdet: %0d failures", failures);
      // an error, not a fatal, so that a listed run still writes its coverage
      $error("tb_pdet failed");
    end
    $finish;
  end

endmodule
