// =============================================================================
// urn_tests_pkg.sv
// Top-level tests, one class per test
// =============================================================================

package urn_tests_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;

  // adjacent-track preamble on one side reader, as a fraction of the pulse peak
  localparam real SidePreamble = 0.3;

  // sector outcomes a test expects on the stream
  typedef enum int {
    OutDone,
    OutAbort,
    OutNoSync,
    OutOverflow,
    OutAny
  } urn_outcome_e;

  // what the checks need of each planned sector: its generator, the cycle of
  // that generator's beat 0, the channel and the solver's target
  typedef struct {
    chandle gen;
    int     sector;
    real    ratio;
    int     centre;
    int     zone;
    bit     lock;  // the zone's loops are meant to hold lock
    int     start_after;  // earliest start beat, for a start inside the sector's plan
    bit     no_count;  // the medium moved under the sector, so the no-loss count is off
    real    taps[5];
  } urn_plan_t;

  // ===========================================================================
  // Base test: bring-up, channel, sectors and checks
  // ===========================================================================

  class urn_test;
    urn_env       env;
    urn_log       log;
    int           num_readers;

    // sector format
    int           lead_bits;
    int           preamble_len;
    int           sync_pattern;
    int           sync_len;
    int           sync_tol;
    int           sync_window;
    int           data_len;

    // channel
    real          ratio_nominal;
    real          offset;
    real          pw50;
    int           shape;
    real          amp;
    real          sigma;
    real          jitter;
    real          delay[MaxReaders];
    real          delay_error[MaxReaders];
    int           reader_rank[MaxReaders];  // zone entry's first-sector order
    real          fe_gain;
    int           timing_kp;  // zone timing shifts, -1 for the default
    int           timing_ki;

    string        covers[$];  // cover points the test must reach
    urn_outcome_e outcome[$];
    int           outcome_data[$];
    int           gen_sector[$];
    chandle       sector_gen[$];
    urn_plan_t    plan[$];
    int           cur_zone;
    int           cur_preset;
    int           slips;
    int           slipped[$];  // sectors off the written bits or the NCO count
    int           snapshots;
    string        notes[$];
    int           no_load_planned[$];  // sectors planned without a clean reader

    function new(urn_env env);
      this.env      = env;
      log           = env.log;
      num_readers   = env.num_readers;
      lead_bits     = 16;
      preamble_len  = 160;
      sync_pattern  = 32'h000b_4c73;
      sync_len      = 20;
      sync_tol      = 2;
      // At 97% the mark can end past bit 207, because bit 0 trails the
      // written preamble by the rise alignment, skew base and equalizer centre.
      sync_window   = 64;
      data_len      = 4096;
      ratio_nominal = 0.70;
      offset        = 0.0;
      pw50          = 1.0;
      shape         = GEN_LORENTZ;
      amp           = 18.0;
      sigma         = 0.8;
      jitter        = 0.02;
      delay[0]      = 0.0;
      delay[1]      = 13.4;
      delay[2]      = 29.8;
      foreach (delay_error[r]) begin
        delay_error[r] = 0.0;
      end
      fe_gain   = 4.0;
      timing_kp = -1;
      timing_ki = -1;
      covers    = '{"apb_done", "apb_wait_cycles", "sync_found", "close_clean"};
    endfunction

    virtual task run();
    endtask

    // -------------------------------------------------------------------------
    // Cycles and reset
    // -------------------------------------------------------------------------

    task wait_cycles(int n);
      repeat (n) @(env.tick);
    endtask

    task reset(int cycles);
      env.rst_n_next = 1'b0;
      wait_cycles(cycles);
      env.rst_n_next = 1'b1;
      wait_cycles(3);
    endtask

    // -------------------------------------------------------------------------
    // APB
    // -------------------------------------------------------------------------

    task apb_flush();
      void'(env.apb.push_prog());
      while (env.apb.busy()) begin
        @(env.tick);
      end
    endtask

    task apb_read(int addr, output logic [31:0] data, input int expect_err = 0);
      urn_apb_req req = env.apb.push(PROG_READ, addr, 0, 0, expect_err);
      while (!req.done) begin
        @(env.tick);
      end
      data = req.rdata;
    endtask

    task apb_write(int addr, int data, int strb = 4'hf, int expect_err = 0);
      urn_apb_req req = env.apb.push(PROG_WRITE, addr, data, strb, expect_err);
      while (!req.done) begin
        @(env.tick);
      end
    endtask

    task read_sticky(output logic [31:0] value);
      apb_read(urn_prog_addr(REG_STICKY), value);
    endtask

    task clear_sticky();
      apb_write(urn_prog_addr(REG_STICKY), 32'hffff_ffff);
    endtask

    task expect_sticky(int event_code, bit set, int reader = 0);
      logic [31:0] value;
      int          mask = urn_prog_event_mask(event_code, reader);
      read_sticky(value);
      if (((value & mask) != 0) != set) begin
        log.error($sformatf(
                  "STICKY %08h: event %0d expected %s", value, event_code, set ? "set" : "clear"));
      end
    endtask

    // -------------------------------------------------------------------------
    // Channel and configuration
    // -------------------------------------------------------------------------

    function real ratio();
      return ratio_nominal * (1.0 + offset);
    endfunction

    // a fresh generator for the current channel settings
    function void make_channel(int seed);
      real w_side;
      env.new_generator(seed);
      urn_gen_set_channel(env.gen, ratio(), pw50, shape);
      urn_gen_set_amplitude(env.gen, amp);
      urn_gen_set_noise(env.gen, sigma, jitter);
      urn_gen_set_filter(env.gen, GEN_CTF_ORDER, GEN_CTF_CUTOFF, GEN_CTF_CAP);
      for (int r = 0; r < num_readers; r++) begin
        // outer readers lean toward one neighbour each
        w_side = 0.06 + 0.08 * r;
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, r == 1 ? 0.04 : w_side, 1.0 - 0.05 * r,
                           r == 1 ? w_side : 0.04);
      end
    endfunction

    // zone entry and preset set from the solver for the current channel
    function void program_zone(int zone, int preset_set);
      real mse;
      urn_prog_zone_defaults(zone, ratio_nominal, num_readers);
      for (int r = 0; r < num_readers; r++) begin
        urn_prog_zone_delay(zone, r, delay[r] + delay_error[r]);
        urn_prog_zone_field(zone, ZF_READER_RANK, r, reader_rank[r]);
      end
      mse     = urn_gen_solve(env.gen, 16, 3, 6000);
      // The gain loop starts at 4.0 on a preset load, so the gain target is set
      // to hold it there and the presets are scaled for it.
      fe_gain = 4.0;
      urn_prog_zone_field(zone, ZF_GAIN_TARGET, 0, int'($floor(
                          fe_gain * urn_gen_solve_mean_abs(env.gen) + 0.5)));
      urn_prog_preset_from_solver(env.gen, preset_set, zone, fe_gain);
      if (timing_kp >= 0) begin
        urn_prog_zone_field(zone, ZF_TIMING_KP, 0, timing_kp);
      end
      if (timing_ki >= 0) begin
        urn_prog_zone_field(zone, ZF_TIMING_KI, 0, timing_ki);
      end
      urn_prog_zone_write(zone);
      urn_prog_preset_write(preset_set);
      cur_preset = preset_set;
      log.info($sformatf(
               "zone %0d: ratio %.4f, MMSE %.2f dB, centre %0d, front-end gain %.2f",
               zone,
               ratio(),
               10.0 * $log10(
                   mse
               ),
               urn_gen_solve_centre(
                   env.gen
               ),
               fe_gain
               ));
    endfunction

    function void program_format();
      urn_prog_sector_fmt(preamble_len, sync_pattern, sync_len, sync_tol, sync_window, data_len);
    endfunction

    // commit, select the zone on the drive-controller port and let the
    // prefetch of its entry complete
    task enter_zone(int zone);
      urn_prog_commit();
      env.ctl.zone = 5'(zone);
      cur_zone     = zone;
      apb_flush();
      wait_cycles(24);
    endtask

    // reset, identity check, format, zone 0, enable and commit
    task bring_up(int seed, int zone = 0, int freeze = 0);
      logic [31:0] info;
      env.traffic = 1'b1;
      reset(6);
      apb_read(urn_prog_addr(REG_INFO), info);
      if (info[3:0] !== 4'(num_readers)) begin
        log.error($sformatf("INFO.READERS %0d, expected %0d", info[3:0], num_readers));
      end
      make_channel(seed);
      program_format();
      program_zone(zone, 0);
      urn_prog_int_enable(32'h00ff_ffff);
      // +URN_FREEZE=mask holds loops for a diagnosis run
      void'($value$plusargs("URN_FREEZE=%d", freeze));
      urn_prog_ctrl(1, freeze, 8);
      enter_zone(zone);
    endtask

    // -------------------------------------------------------------------------
    // Sectors
    // -------------------------------------------------------------------------

    function int add_sector(int data_bits, urn_outcome_e result, int expect_count = -1);
      int s = urn_gen_add_sector(
          env.gen, lead_bits, preamble_len, sync_pattern, sync_len, data_bits
      );
      note_sector(s, env.gen, result, expect_count);
      return s;
    endfunction

    // a sector the test placed itself, or a gate pulse with no generator sector
    function void note_sector(int s, chandle gen, urn_outcome_e result, int expect_count = -1);
      urn_plan_t p;
      p.gen    = gen;
      p.sector = s;
      p.ratio  = ratio();
      p.zone   = cur_zone;
      p.lock   = 1'b1;
      p.centre = gen != null ? urn_gen_solve_centre(gen) : 0;
      foreach (p.taps[j]) begin
        p.taps[j] = gen != null ? urn_gen_solve_target(gen, j) : 0.0;
      end
      gen_sector.push_back(s);
      sector_gen.push_back(gen);
      plan.push_back(p);
      outcome.push_back(result);
      outcome_data.push_back(expect_count);
    endfunction

    // a sector whose read gate rises gap_beats after the previous one fell,
    // its bits moved on by extra_bits to place them elsewhere in their beats
    function int add_sector_after(int gap_beats, int data_bits, urn_outcome_e result,
                                  int expect_count = -1, int extra_bits = 0);
      int prev = gen_sector[$];
      int fall = urn_gen_sector_beat(env.gen, prev, SEC_FALL);
      longint end_bit = urn_gen_sector_bit(env.gen, prev, SEC_END);
      longint want = longint'($ceil(
          (8.0 * (fall + gap_beats) - urn_gen_instant(env.gen, 0)) * ratio()
      ));
      int gap = int'(want - end_bit) - lead_bits + extra_bits;
      void'(urn_gen_add_gap(env.gen, gap > 0 ? gap : 0));
      return add_sector(data_bits, result, expect_count);
    endfunction

    // beat of the generator at which a sector's bit lies
    function int bit_beat(int s, int what, int offset_bits = 0);
      longint k = urn_gen_sector_bit(env.gen, s, what) + offset_bits;
      return int'($floor(urn_gen_instant(env.gen, k) / 8.0));
    endfunction

    task wait_beat(longint beat);
      while (env.head.beat < beat) begin
        @(env.tick);
      end
    endtask

    // runs until every planned sector has passed and the stream is idle
    task run_sectors(int tail_beats = 400);
      int last_fall = 0;
      foreach (gen_sector[i]) begin
        int fall = urn_gen_sector_beat(env.gen, gen_sector[i], SEC_FALL);
        if (fall > last_fall) begin
          last_fall = fall;
        end
      end
      wait_beat(last_fall + tail_beats);
    endtask

    task drain(int max_cycles = 20000);
      int n = 0;
      env.sink.mode = urn_axis_sink::ReadyAlways;
      while (n < max_cycles && urn_model_probe(
          env.model, PROBE_FIFO_LEVEL
      ) != 0) begin
        @(env.tick);
        n++;
      end
      wait_cycles(64);
      check_snapshot();
    endtask

    // The live target and coefficients from a snapshot: the main tap keeps
    // its programmed value, and a value at the limit of its range that no
    // preset or zone entry put there has set its saturation flag.
    task check_snapshot();
      logic [31:0] word, sticky;
      int main_tap = urn_prog_zone_value(cur_zone, ZF_TARGET, 0);
      int target_len = urn_prog_zone_value(cur_zone, ZF_TARGET_LEN, 0);
      int target_limit = 0;
      int coef_limit[MaxReaders];
      urn_prog_cmd(0, 1, 0, 0, 0);
      apb_flush();
      read_sticky(sticky);
      for (int w = 0; w < 3; w++) begin
        apb_read(urn_prog_snap_addr(-1, w), word);
        for (int h = 0; h < 2; h++) begin
          int j = 2 * w + h;
          int tap = h ? int'($signed(word[25:16])) : int'($signed(word[9:0]));
          if (j == 0 && tap != main_tap) begin
            log.error($sformatf("target snapshot: main tap %0d, programmed %0d", tap, main_tap));
          end
          if (j > 0 && j < 5 && j < target_len && (tap == 511 || tap == -512) &&
              urn_prog_zone_value(cur_zone, ZF_TARGET, j) != tap) begin
            target_limit++;
          end
        end
      end
      for (int r = 0; r < num_readers; r++) begin
        coef_limit[r] = 0;
        for (int w = 0; w < 8; w++) begin
          apb_read(urn_prog_snap_addr(r, w), word);
          for (int h = 0; h < 2; h++) begin
            int c = h ? int'($signed(word[27:16])) : int'($signed(word[11:0]));
            if ((c == 2047 || c == -2048) && urn_prog_preset_value(cur_preset, r, 2 * w + h) != c)
            begin
              coef_limit[r]++;
            end
          end
        end
      end
      if (target_limit != 0 && (sticky & urn_prog_event_mask(EV_TARGET_SAT, 0)) == 0) begin
        log.error($sformatf("%0d target taps at their limit and TARGET_SAT clear", target_limit));
      end
      for (int r = 0; r < num_readers; r++) begin
        if (coef_limit[r] != 0 && (sticky & urn_prog_event_mask(EV_COEF_SAT, r)) == 0) begin
          log.error($sformatf(
                    "%0d coefficients of branch %0d at their limit and COEF_SAT[%0d] clear",
                    coef_limit[r],
                    r,
                    r
                    ));
        end
      end
      snapshots++;
    endtask

    // stream sectors against the expected outcomes
    function void check_sectors();
      int n = env.sb.sectors.size();
      if (n != outcome.size()) begin
        log.error($sformatf("%0d sectors on the stream, expected %0d", n, outcome.size()), 1'b1);
      end
      for (int i = 0; i < n && i < outcome.size(); i++) begin
        urn_sector_rec_t rec = env.sb.sectors[i];
        string what = $sformatf(
            "sector %0d (%0d samples, %0d data, sync %0b, tlast %0b, close erasure %0b)",
            i,
            rec.samples,
            rec.data_samples,
            rec.sync_found,
            rec.closed,
            rec.close_erasure
        );
        log.info(what);
        if (rec.samples > 64) begin
          int lag, count;
          real gain;
          real mse = sector_mse(i, rec.samples > 8224 ? rec.samples - 8192 : 32, lag, count, gain);
          if (count != 0) begin
            log.info($sformatf(
                     "sector %0d: output against the true bits %.2f dB, gain %.3f, lag %0d, %0d samples",
                     i,
                     mse,
                     gain,
                     lag,
                     count
                     ));
          end
        end
        if (!rec.closed) begin
          log.error({what, ": no tlast"});
        end
        check_bits(i);
        check_count(i);
        case (outcome[i])
          OutDone: begin
            if (!rec.sync_found || rec.close_erasure) begin
              log.error({what, ": expected sync and a clean close"});
            end
            if (rec.data_samples != (outcome_data[i] >= 0 ? outcome_data[i] : data_len)) begin
              log.error($sformatf(
                        "%s: data count %0d, expected %0d",
                        what,
                        rec.data_samples,
                        outcome_data[i] >= 0 ? outcome_data[i] : data_len
                        ));
            end
          end
          OutAbort, OutOverflow: begin
            if (!rec.close_erasure) begin
              log.error({what, ": expected a close with erasure"});
            end
          end
          OutNoSync: begin
            if (rec.sync_found || rec.close_erasure) begin
              log.error({what, ": expected no sync and a clean close"});
            end
          end
          default: begin
          end
        endcase
      end
    endfunction

    // -------------------------------------------------------------------------
    // Samples against the NCO and the written bits
    // -------------------------------------------------------------------------

    // The model's NCO count and phase after the edge SosNcoCycles past the
    // cycle that drove generator beat b hold beat b, the beat whose window
    // is at the interpolator input. Position p of that beat lies at raw
    // sample 8 b + p - SkewBase of reader 0.
    localparam int SkewBase = int'(SKEW_BASE);
    localparam int FarrowTaps = int'(WIN_LEN) - int'(FARROW_BASES) + 1;
    localparam int NewestTap = WIN_FIRST - FARROW_BASE_FIRST + FarrowTaps - 1;
    localparam int SosNcoCycles = int'(LAT_IN + LAT_FE + LAT_SKEW) - 1;
    localparam int SlipBlock = 256;

    // first bit of the medium at or after a raw sample of the generator
    function longint medium_bit_at(chandle g, real rate, real sample);
      longint k = longint'($ceil((sample - urn_gen_instant(g, 0)) * rate));
      while (k > 0 && urn_gen_instant(
          g, k - 1
      ) >= sample) begin
        k--;
      end
      while (urn_gen_instant(
          g, k
      ) < sample) begin
        k++;
      end
      return k;
    endfunction

    // Raw position of every NCO instant of a sector, from the sector-start
    // beat to the beat before the fall, from the model's count and phase. The
    // model's sector count steps on the edge that ends the cycle in which its
    // sector-start beat was driven.
    function bit sector_instants(int i, output real pos[$]);
      urn_plan_t p = plan[i];
      int c0 = env.cycle0_of(p.gen);
      int rise, fall;
      pos.delete();
      if (p.gen == null || c0 < 0) begin
        return 1'b0;
      end
      rise = urn_gen_sector_beat(p.gen, p.sector, SEC_RISE);
      fall = urn_gen_sector_beat(p.gen, p.sector, SEC_FALL);
      if (p.start_after > rise) begin
        rise = p.start_after;
      end

      // a start that waited for the zone copy comes after the rise
      foreach (env.sos_cycle[j]) begin
        if (env.sos_cycle[j] >= c0 + rise && env.sos_cycle[j] < c0 + fall) begin
          rise = env.sos_cycle[j] - c0;
          break;
        end
      end
      for (int b = rise; b < fall; b++) begin
        int c = c0 + b + SosNcoCycles;
        longint n;
        real phi, per;
        if (!env.nco_at.exists(c) || !env.nco_at.exists(c - 1)) begin
          return 1'b0;
        end
        n   = env.nco_at[c] - env.nco_at[c-1];
        phi = real'(env.phase_at[c]) / 4194304.0;
        per = real'(env.period_at[c]) / 4194304.0;
        for (int k = 0; k < n; k++) begin
          pos.push_back(8.0 * b + phi + k * per - SkewBase);
        end
      end
      return 1'b1;
    endfunction

    // The no-loss count. Each NCO instant of a sector with sync is given the
    // medium bit nearest to it, after removing the sector's mean phase
    // against the bit instants over its data. The stream must then hold
    // exactly the instants from the sector start to the one that sampled the
    // last data bit, the first data sample must come from the instant that
    // sampled the first data bit, and the bits of the data instants must
    // follow one another. The medium bit of an output sample is its written
    // bit plus the solver's decision delay.
    function void check_count(int i);
      urn_sector_rec_t rec;
      urn_plan_t       p;
      real             pos[$];
      longint          first_bit, last_bit, bit_of[$];
      real             t0, baud, sum_c, sum_s, theta;
      int              d0, n_before, through_end, breaks, first_break;
      if (i >= env.sb.sectors.size() || i >= plan.size()) begin
        return;
      end
      rec = env.sb.sectors[i];
      p   = plan[i];
      if (!rec.sync_found || !rec.closed || rec.close_erasure || p.gen == null || !p.lock) begin
        return;
      end
      if (p.no_count) begin
        notes.push_back($sformatf("sector %0d: no-loss count not taken, the medium moved under it", i));
        return;
      end
      if (!sector_instants(i, pos)) begin
        log.error($sformatf("sector %0d: no NCO count or phase for its beats", i), 1'b1);
        return;
      end
      d0        = rec.data_first - rec.first_sample;
      first_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA) + p.centre;
      last_bit  = first_bit + rec.data_samples - 1;
      t0        = urn_gen_instant(p.gen, 0);
      baud      = 1.0 / p.ratio;

      // mean phase of the data instants against the bit grid, as an angle
      sum_c = 0.0;
      sum_s = 0.0;
      for (int k = d0; k < rec.samples && k < pos.size(); k++) begin
        real a = 2.0 * 3.14159265358979 * (pos[k] - t0) / baud;
        sum_c += $cos(a);
        sum_s += $sin(a);
      end
      theta = $atan2(sum_s, sum_c) / (2.0 * 3.14159265358979) * baud;

      n_before    = 0;
      through_end = 0;
      breaks      = 0;
      first_break = -1;
      foreach (pos[k]) begin
        longint m = longint'($floor((pos[k] - theta - t0) / baud + 0.5));
        bit_of.push_back(m);
        if (m < first_bit) begin
          n_before++;
        end
        if (m <= last_bit) begin
          through_end++;
        end
        if (k > d0 && k < rec.samples && m != bit_of[k-1] + 1) begin
          breaks++;
          if (first_break < 0) begin
            first_break = k;
          end
        end
      end
      notes.push_back($sformatf(
                      "sector %0d at %.4f: %0d samples (%0d before the data), %0d NCO instants, %0d through the last data bit (%0d before the first), phase %.3f bit",
                      i,
                      p.ratio,
                      rec.samples,
                      d0,
                      pos.size(),
                      through_end,
                      n_before,
                      theta / baud
                      ));
      if (rec.samples != through_end || d0 != n_before || breaks != 0) begin
        slipped.push_back(i);
      end
      if (rec.samples != through_end) begin
        log.error($sformatf(
                  "sector %0d: %0d samples on the stream, %0d NCO instants from the sector start through the last data bit",
                  i,
                  rec.samples,
                  through_end
                  ), 1'b1);
      end
      if (d0 != n_before) begin
        log.error($sformatf(
                  "sector %0d: %0d samples before the data, %0d NCO instants before the first data bit",
                  i,
                  d0,
                  n_before
                  ), 1'b1);
      end
      if (breaks != 0) begin
        log.error($sformatf(
                  "sector %0d: the NCO instants of the data skip or repeat a bit %0d times, first at sample %0d",
                  i,
                  breaks,
                  first_break
                  ), 1'b1);
      end
    endfunction

    // expected output of sample k of a sector whose sample d0 is the first
    // data bit: the solver's target on the written bits, main tap 1
    function real target_out(urn_plan_t p, longint data_bit, int k, int d0, int shift);
      real y = 0.0;
      for (int j = 0; j < 5; j++) begin
        y += p.taps[j] * (urn_gen_bit(p.gen, data_bit + k - d0 + shift - j) ? 1.0 : -1.0);
      end
      return y;
    endfunction

    // shift of the written bits, -3 to 3, that fits output samples b0 to b1 - 1
    // of a sector best, 0 for the bits as placed
    function int block_shift(urn_plan_t p, urn_sector_rec_t rec, longint data_bit, int d0, int b0,
                             int b1);
      real best = 1.0e30;
      int  best_shift = 0;
      for (int shift = -3; shift <= 3; shift++) begin
        real oo = 0.0, oy = 0.0, yy = 0.0, r;
        for (int k = b0; k < b1; k++) begin
          real o = real'(env.sb.sample_q[rec.first_sample+k]);
          real y = target_out(p, data_bit, k, d0, shift);
          oo += o * o;
          oy += o * y;
          yy += y * y;
        end
        r = oy > 0.0 ? (oo - oy * oy / yy) / oo : 1.0e30;
        if (r < best) begin
          best       = r;
          best_shift = shift;
        end
      end
      return best_shift;
    endfunction

    // The stream from sync to the last data bit against the written bits.
    // Every block of SlipBlock samples must fit the target on the bits best
    // at shift zero, the shift that puts the first data sample on the first
    // data bit, so a slip fails even where the counts close.
    function void check_bits(int i);
      urn_sector_rec_t rec;
      urn_plan_t       p;
      longint          data_bit;
      int              d0, blocks, off, first_off, worst;
      if (i >= env.sb.sectors.size() || i >= plan.size()) begin
        return;
      end
      rec = env.sb.sectors[i];
      p   = plan[i];
      if (!rec.sync_found || p.gen == null || !p.lock) begin
        return;
      end
      d0        = rec.data_first - rec.first_sample;
      data_bit  = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      blocks    = 0;
      off       = 0;
      first_off = -1;
      worst     = 0;
      for (int b0 = d0; b0 < rec.samples; b0 += SlipBlock) begin
        int b1 = b0 + SlipBlock < rec.samples ? b0 + SlipBlock : rec.samples;
        int best_shift;
        if (b1 - b0 < 32) begin
          break;
        end
        best_shift = block_shift(p, rec, data_bit, d0, b0, b1);
        blocks++;
        if (best_shift != 0) begin
          off++;
          if (first_off < 0) begin
            first_off = b0 - d0;
            worst     = best_shift;
          end
        end
      end
      if (off != 0) begin
        slips++;
        slipped.push_back(i);
        log.error($sformatf(
                  "sector %0d: %0d of %0d data blocks off the written bits, first at data sample %0d by %0d",
                  i,
                  off,
                  blocks,
                  first_off,
                  worst
                  ), 1'b1);
      end else if (blocks != 0) begin
        notes.push_back($sformatf(
                        "sector %0d: %0d data blocks on the written bits", i, blocks));
      end
    endfunction

    // Output samples of a sector against the target applied to the true bits.
    // The lag that fits best is searched. The MSE is returned in dB relative
    // to the square of the main tap at the output scale, and gain is the
    // least-squares scale of the output against the expected samples.
    function real sector_mse(int i, int skip, output int best_lag, output int count,
                             output real gain);
      urn_sector_rec_t rec;
      urn_plan_t       p;
      int rise, first_bit;
      real best;
      best     = 1.0e30;
      best_lag = 0;
      count    = 0;
      gain     = 0.0;
      if (i >= env.sb.sectors.size() || i >= plan.size() || plan[i].gen == null) begin
        return 999.0;
      end
      rec       = env.sb.sectors[i];
      p         = plan[i];
      rise      = urn_gen_sector_beat(p.gen, p.sector, SEC_RISE);
      if (p.start_after > rise) begin
        rise = p.start_after;
      end
      first_bit = int'($ceil((8.0 * rise - urn_gen_instant(p.gen, 0)) * p.ratio));
      for (int lag = -4; lag <= 24; lag++) begin
        real oo = 0.0;
        real oy = 0.0;
        real yy = 0.0;
        real sum;
        int  n = 0;
        for (int k = skip; k < rec.samples; k++) begin
          real o = real'(env.sb.sample_q[rec.first_sample+k]);
          real y = target_out(p, first_bit, k, 0, -lag);
          oo += o * o;
          oy += o * y;
          yy += y * y;
          n++;
        end
        // residual after the least-squares gain, relative to the scaled main tap
        if (n != 0 && yy > 0.0 && oy > 0.0) begin
          real g = oy / yy;
          sum = (oo - g * oy) / (g * g * yy);
          if (sum < best) begin
            best     = sum;
            best_lag = lag;
            count    = n;
            gain     = g;
          end
        end
      end
      return 10.0 * $log10(best * target_power(p.taps) + 1.0e-12);
    endfunction

    // mean square of the noiseless target output for random bits, main tap 1
    function real target_power(real taps[5]);
      real p = 0.0;
      foreach (taps[j]) begin
        p += taps[j] * taps[j];
      end
      return p;
    endfunction

    // A sector planned with a clean reader has a load, so the model must not
    // raise NO_LOAD in it. The block's bit is compared with the model's on
    // every STICKY read.
    function void check_no_load();
      foreach (env.no_load_cycle[i]) begin
        int s = env.no_load_sos[i];
        bit planned = 1'b0;
        foreach (no_load_planned[k]) begin
          planned |= no_load_planned[k] == s;
        end
        if (!planned) begin
          log.error($sformatf("NO_LOAD set in sector %0d (cycle %0d), which is planned with a clean reader",
                              s, env.no_load_cycle[i]));
        end
      end
    endfunction

    // A sector that the written-bit checks find slipping must raise SLIP on
    // the model, or it is a silent slip. A locked sector whose error stays
    // above the limit raises SLIP too, so an event alone is only noted.
    function void check_slip();
      bit seen[int];
      foreach (env.slip_sector[k]) begin
        notes.push_back($sformatf("model SLIP on cycle %0d in sector %0d", env.slip_cycle[k],
                                  env.slip_sector[k]));
      end
      foreach (slipped[j]) begin
        bit raised = 1'b0;
        if (seen.exists(slipped[j])) begin
          continue;
        end
        seen[slipped[j]] = 1'b1;
        foreach (env.slip_sector[k]) begin
          raised |= env.slip_sector[k] == slipped[j];
        end
        if (!raised) begin
          log.error($sformatf("sector %0d slips against the written bits without SLIP on the model",
                              slipped[j]));
        end
      end
    endfunction

    virtual function void finish();
      env.cover_report();
      env.cover_require(covers);
      env.sb.final_check();
      check_sectors();
      check_no_load();
      check_slip();
      if (env.latency_report() != 0) begin
        log.info($sformatf("sector-start latency at the ports: %0d cycles (max)", env.latency_max));
      end
      log.info($sformatf(
               "stream: %0d beats, %0d samples, %0d compared, %0d mismatches",
               env.sb.beats,
               env.sb.samples,
               env.sb.compared,
               env.sb.mismatches
               ));
      if (env.sb.mismatches != 0) begin
        log.error(
            $sformatf(
            "%0d of %0d stream beats differ from the model", env.sb.mismatches, env.sb.compared),
            1'b1);
      end
      foreach (notes[i]) begin
        log.info(notes[i]);
      end
      log.info($sformatf("%0d snapshots checked for the main tap and the saturation flags",
                         snapshots));
    endfunction

    // first and last erased sample of stream sector i, -1 when none
    function void erased_span(int i, output int first, output int last);
      urn_sector_rec_t rec = env.sb.sectors[i];
      int              pos = 0;
      first = -1;
      last  = -1;
      for (int k = 0; k < rec.beats; k++) begin
        urn_beat_t beat = env.sb.beat_q[rec.first_beat+k];
        int        n = $countones(beat.tkeep);
        if (beat.tuser[2] && !beat.tlast) begin
          if (first < 0) begin
            first = pos;
          end
          last = pos + n - 1;
        end
        pos += n;
      end
    endfunction
  endclass

  // ===========================================================================
  // smoke: one short sector at 70%
  // ===========================================================================

  class urn_test_smoke extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 1024;
    endfunction

    virtual task run();
      bring_up(11);
      void'(add_sector(data_len, OutDone));
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // clean: one sector with no noise, no interference and no skew
  // ===========================================================================

  class urn_test_clean extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 1024;
      sigma    = 0.0;
      jitter   = 0.0;
      foreach (delay[r]) begin
        delay[r] = 0.0;
      end
    endfunction

    // +URN_CLEAN_DELAYS and +URN_CLEAN_NOISE put back one impairment at a time
    virtual task run();
      bit with_delays = $test$plusargs("URN_CLEAN_DELAYS");
      bit with_noise = $test$plusargs("URN_CLEAN_NOISE");
      if (with_delays) begin
        delay[1] = 13.4;
        delay[2] = 29.8;
      end
      if (with_noise) begin
        sigma  = 0.8;
        jitter = 0.02;
      end
      bring_up(13);
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 1.0, 0.0);
      end
      void'(add_sector(data_len, OutDone));
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // rates: sync and data count at 40% - 1%, 70% and 97% + 1%
  // ===========================================================================

  class urn_test_rates extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      real rates[3] = '{0.40, 0.70, 0.97};
      real offsets[3] = '{-0.01, 0.0, 0.01};
      // the first zone is programmed by the bring-up, at the first rate
      ratio_nominal = rates[0];
      offset        = offsets[0];
      bring_up(21, 0);
      for (int i = 0; i < 3; i++) begin
        ratio_nominal = rates[i];
        offset        = offsets[i];
        if (i != 0) begin
          make_channel(21 + i);
          program_zone(i, i);
          enter_zone(i);
        end
        void'(add_sector(data_len, OutDone));
        wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 200);
        drain();
      end
    endtask
  endclass

  // ===========================================================================
  // long: 64 kbit sectors at the four rate extremes with isolated stalls
  // ===========================================================================

  class urn_test_long extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 65536;
      covers.push_back("stall_64_beats");
      // a sector without sync at 40% leaves the stream idle for 20,700 beats
      env.watchdog = 30000;
    endfunction

    // The FIFO fills by about 63 beats in a 64-beat stall and drains at
    // 1 - 0.98 beat per cycle at 97% + 1%, in about 3,200 cycles, so the
    // stalls are 4,000 cycles apart.
    virtual task run();
      real rates[4] = '{0.40, 0.40, 0.97, 0.97};
      real offsets[4] = '{-0.01, 0.01, -0.01, 0.01};
      ratio_nominal = rates[0];
      offset        = offsets[0];
      bring_up(31, 0);
      env.sink.mode      = urn_axis_sink::ReadyStalls;
      env.sink.stall_len = 64;
      env.sink.stall_gap = 4000;
      for (int i = 0; i < 4; i++) begin
        ratio_nominal = rates[i];
        offset        = offsets[i];
        if (i != 0) begin
          make_channel(31 + i);
          program_zone(i, i);
          enter_zone(i);
        end
        env.sink.count = 4000 - 1500;
        void'(add_sector(data_len, OutDone));
        wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 200);
        drain();
        env.sink.mode = urn_axis_sink::ReadyStalls;
      end
      expect_sticky(EV_OVERFLOW, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // b2b: back-to-back sectors with a 12-beat gap, and a start after an abort
  // ===========================================================================

  class urn_test_b2b extends urn_test;
    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.97;
      offset        = 0.01;
      data_len      = 2048;
      covers.push_back("close_with_erasure");
    endfunction

    virtual task run();
      int s0, s1, s2, s3;
      int gap_first, gap_abort;
      bring_up(41, 0);

      // two sectors with read gate low for 12 beats between them
      s0 = add_sector(data_len, OutDone);
      s1 = add_sector_after(12, data_len, OutDone);

      // read gate falls 300 bits into the data, and rises again one beat later
      s2 = add_sector_after(40, 300, OutAbort);
      s3 = add_sector_after(1, data_len, OutDone);
      gap_first = urn_gen_sector_beat(env.gen, s1, SEC_RISE) -
          urn_gen_sector_beat(env.gen, s0, SEC_FALL);
      gap_abort = urn_gen_sector_beat(env.gen, s3, SEC_RISE) -
          urn_gen_sector_beat(env.gen, s2, SEC_FALL);
      notes.push_back(
          $sformatf(
          "gate low %0d beats between sectors 0 and 1, %0d after the abort", gap_first, gap_abort));
      run_sectors();
      drain();
      expect_sticky(EV_ABORT, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // gate: read gate dropped in every sequencer state, servo gate in a sector
  // ===========================================================================

  class urn_test_gate extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 1024;
      // read gate low in ACQUIRE, SYNC_SEARCH, DATA and END
      for (int state = SEQ_ACQUIRE; state <= SEQ_END; state++) begin
        covers.push_back($sformatf("gate_fall_in_state_%0d", state));
      end
      covers.push_back("servo_in_sector_cycles");
      covers.push_back("close_with_erasure");
      covers.push_back("close_empty_beat");
    endfunction

    // The first sector after reset is read at 50% of the sample rate, so
    // every beat up to the acquisition load carries four instants: the
    // sector-start beat and the two after it at the reset period of 2.0, the
    // rest at the zone period from phase 0. With read gate low on sector
    // beat 8 the sector holds 32 samples, the packer holds none when the
    // abort closes it, and the closing beat has tkeep zero.
    localparam int EmptyCloseBeat = 8;
    localparam int EmptyCloseSamples = 32;

    virtual task run();
      int s;
      ratio_nominal = 0.50;
      bring_up(51, 0);

      // acquire: in the preamble, the closing beat empty
      s = add_sector(data_len, OutAbort);
      env.ctl.drop_beat.push_back(urn_gen_sector_beat(env.gen, s, SEC_RISE) + EmptyCloseBeat);
      run_sectors(100);
      drain();

      // the other sectors at 70%
      ratio_nominal = 0.70;
      make_channel(52);
      program_zone(1, 1);
      enter_zone(1);

      // acquire again, at 70%
      s = add_sector(data_len, OutAbort);
      env.ctl.drop_beat.push_back(bit_beat(s, SEC_PREAMBLE, preamble_len / 2));

      // sync search: inside the window, before the mark ends
      s = add_sector_after(30, data_len, OutAbort);
      env.ctl.drop_beat.push_back(bit_beat(s, SEC_SYNC, 4));

      // data
      s = add_sector_after(30, data_len, OutAbort);
      env.ctl.drop_beat.push_back(bit_beat(s, SEC_DATA, data_len / 2));

      // end: after the data count, the normal fall
      s = add_sector_after(30, data_len, OutDone);

      // servo gate in the data phase
      s = add_sector_after(30, data_len, OutAbort);
      env.ctl.servo_from.push_back(bit_beat(s, SEC_DATA, data_len / 3));
      env.ctl.servo_to.push_back(bit_beat(s, SEC_DATA, data_len / 3) + 40);

      // Idle: read gate high for one beat, so the sector ends on its first
      // beat. It holds no preamble, so no reader is clean and it has no load.
      env.ctl.pulse_beat.push_back(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 100);
      note_sector(s, null, OutAbort);
      no_load_planned.push_back(plan.size() - 1);

      run_sectors();
      drain();
      expect_sticky(EV_ABORT, 1'b1);
      expect_sticky(EV_SERVO, 1'b1);
    endtask

    virtual function void finish();
      if (env.sb.sectors.size() != 0) begin
        urn_sector_rec_t rec = env.sb.sectors[0];
        urn_beat_t last = env.sb.beat_q[rec.first_beat+rec.beats-1];
        if (rec.samples != EmptyCloseSamples || last.tkeep != 8'h00 || !last.tlast) begin
          log.error($sformatf(
                    "sector 0: %0d samples and a closing beat with tkeep %02h, expected %0d and tkeep 00",
                    rec.samples,
                    last.tkeep,
                    EmptyCloseSamples
                    ));
        end
      end
      super.finish();
    endfunction
  endclass

  // ===========================================================================
  // sync: a false mark in noise ahead of the true one, then a sync timeout
  // ===========================================================================

  class urn_test_sync extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len    = 1024;
      sync_window = 96;
    endfunction

    virtual task run();
      int s;
      int decoy;
      bring_up(61, 0);

      // decoy: the pattern with tolerance + 1 bits flipped, then the real mark
      decoy = sync_pattern ^ 32'h0000_0421;
      s = urn_gen_add_sector_ext(env.gen, lead_bits, preamble_len, decoy, sync_len, 12,
                                 sync_pattern, sync_len, data_len);
      note_sector(s, env.gen, OutDone);
      void'(urn_gen_add_gap(env.gen, 300));

      // timeout: no mark in the window
      s = urn_gen_add_sector_ext(env.gen, lead_bits, preamble_len, 0, 0, 0, 0, 0, data_len);
      note_sector(s, env.gen, OutNoSync, 0);

      run_sectors();
      drain();
      expect_sticky(EV_NO_SYNC, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // stall: a 64-beat stall absorbed, then heavy backpressure and OVERFLOW
  // ===========================================================================

  class urn_test_stall extends urn_test;
    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.97;
      offset        = 0.01;
      data_len      = 16384;
      covers.push_back("stall_64_beats");
      covers.push_back("close_with_erasure");
    endfunction

    virtual task run();
      logic [31:0] drops;
      bring_up(71, 0);

      // one isolated 64-beat stall inside the sector
      env.sink.mode      = urn_axis_sink::ReadyStalls;
      env.sink.stall_len = 64;
      env.sink.stall_gap = 3600;
      env.sink.count     = 3600 - 600;
      void'(add_sector(data_len, OutDone));
      run_sectors(0);
      drain();
      expect_sticky(EV_OVERFLOW, 1'b0);

      // ready 40% of the cycles: the sector overflows and closes early
      env.sink.mode      = urn_axis_sink::ReadyRandom;
      env.sink.ready_pct = 40;
      void'(add_sector_after(30, data_len, OutOverflow));
      void'(add_sector_after(12, data_len, OutAny));
      run_sectors();
      drain();
      expect_sticky(EV_OVERFLOW, 1'b1);
      apb_read(urn_prog_addr(REG_DROP_COUNT), drops);
      if (drops == 0) begin
        log.error("DROP_COUNT zero after an overflow");
      end
      notes.push_back(
          $sformatf("DROP_COUNT %0d, model %0d", drops, urn_model_probe(env.model, PROBE_DROPPED)));
    endtask
  endclass

  // ===========================================================================
  // cfg: APB writes and a commit racing read-gate rise, zone change at a rise
  // ===========================================================================

  class urn_test_cfg extends urn_test;
    // A commit restarts the zone prefetch, so a rise up to 17 cycles after it
    // waits for the copy and the sector starts up to 18 beats (140 bits) late.
    // The written preamble is therefore 300 bits and the window reaches 220
    // bits past the programmed 160, so the mark lies in the window and the
    // acquisition window in the preamble whether or not the start waited.
    localparam int WrittenPreamble = 300;

    function new(urn_env env);
      super.new(env);
      data_len    = 1024;
      sync_window = 220;
      covers.push_back("zone_change_on_rise");
    endfunction

    virtual task run();
      int s;
      int rise;
      bring_up(81, 0);

      // the commit completes from three cycles before to three after the rise
      for (int delta = -3; delta <= 3; delta++) begin
        s = urn_gen_add_sector(env.gen, lead_bits, WrittenPreamble, sync_pattern, sync_len, 2048);
        note_sector(s, env.gen, OutAny);
        void'(urn_gen_add_gap(env.gen, 400));
        rise     = urn_gen_sector_beat(env.gen, s, SEC_RISE);

        // a format write then the commit; setup and access take two cycles
        data_len = (delta & 1) ? 2048 : 1024;
        program_format();
        wait_beat(rise + delta - 12);
        void'(env.apb.push_prog());
        wait_cycles(8);
        urn_prog_commit();
        void'(env.apb.push_prog());
        wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 100);
      end

      // zone index changes on the beat of the rise
      program_zone(1, 1);
      urn_prog_commit();
      apb_flush();
      wait_cycles(30);
      clear_sticky();
      s = urn_gen_add_sector(env.gen, lead_bits, WrittenPreamble, sync_pattern, sync_len,
                             data_len);
      note_sector(s, env.gen, OutAny);
      env.ctl.zone_at_rise = 1;
      run_sectors();
      drain();
      expect_sticky(EV_ZONE_LATE, 1'b1);
    endtask

    // every sector must end cleanly with one of the two data lengths
    virtual function void finish();
      foreach (env.sb.sectors[i]) begin
        if (env.sb.sectors[i].data_samples != 1024 && env.sb.sectors[i].data_samples != 2048) begin
          log.error(
              $sformatf(
              "sector %0d: data count %0d is neither format", i, env.sb.sectors[i].data_samples));
        end
      end
      super.finish();
    endfunction
  endclass

  // ===========================================================================
  // align: delay acquisition over 0 to 48 samples at both rate extremes
  // ===========================================================================

  class urn_test_align extends urn_test;
    real err_sq;
    int  err_n;

    function new(urn_env env);
      super.new(env);
      data_len = 512;
    endfunction

    virtual task run();
      real rates[2] = '{0.97, 0.40};
      real offsets[2] = '{0.01, -0.01};
      real sets[4][3] = '{
          '{0.0, 47.6, 23.3},
          '{0.0, 11.2, 36.9},
          '{0.0, 30.4, 4.7},
          '{0.0, 15.8, 27.1}
      };
      int zone = 0;
      bring_up(91, 0);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 4; j++) begin
          ratio_nominal = rates[i];
          offset        = offsets[i];
          for (int r = 0; r < MaxReaders; r++) begin
            delay[r]       = sets[j][r];
            // the zone's delay is off by up to 0.4 sample
            delay_error[r] = r == 0 ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
          end
          zone = 1 + 4 * i + j;
          make_channel(91 + zone);
          urn_gen_set_side_preamble(env.gen, num_readers - 1, SidePreamble);
          program_zone(zone, zone % 4);
          enter_zone(zone);
          void'(add_sector(data_len, OutDone));
          measure(gen_sector[$]);
          wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 200);
        end
      end
      drain();
      if (err_n != 0) begin
        real rms = $sqrt(err_sq / err_n);
        notes.push_back($sformatf(
                        "alignment error at sync: %.4f bit RMS over %0d readers", rms, err_n));
        if (rms >= 1.0 / 16.0) begin
          log.error($sformatf("alignment error %.4f bit RMS, target under 0.0625", rms));
        end
      end else begin
        log.error("no alignment measurement: the model never reached the data state");
      end
    endtask

    // offsets of the model at its move to DATA against the generator's delays
    task measure(int s);
      int limit = urn_gen_sector_beat(env.gen, s, SEC_FALL);
      while (env.head.beat < limit) begin
        @(env.tick);
        if (urn_model_probe(env.model, PROBE_SEQ_STATE) == SEQ_DATA) begin
          real ref_ofs = real'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, 0))) / 4096.0;
          for (int r = 1; r < num_readers; r++) begin
            real ofs = real'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r))) / 4096.0;
            real truth = urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, 0);
            real e = (ofs - ref_ofs - truth) * ratio();
            err_sq += e * e;
            err_n++;
            log.info(
                $sformatf(
                "reader %0d: offset %.4f, true %.4f, error %.4f bit", r, ofs - ref_ofs, truth, e));
          end
          return;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // ta: a thermal asperity on one reader in the preamble and in the data
  // ===========================================================================

  class urn_test_ta extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("erased_beat");
    endfunction

    virtual task run();
      int s;
      bring_up(101, 0);
      // The front end holds TA for its hangover after the pulse has decayed,
      // so a preamble asperity must start early and decay fast to leave the
      // sync mark at bit 160 clean: from bit 10 over 2 beats it ends near
      // bit 125.
      s = add_sector(data_len, OutDone);
      urn_gen_add_ta(env.gen, 1, bit_beat(s, SEC_PREAMBLE, 10), 28.0, 2.0);
      s = add_sector_after(30, data_len, OutDone);
      urn_gen_add_ta(env.gen, num_readers - 1, bit_beat(s, SEC_DATA, 700), 28.0, 6.0);
      run_sectors();
      drain();
      expect_sticky(EV_TA, 1'b1, 1);
      expect_sticky(EV_TA, 1'b1, num_readers - 1);
      foreach (env.sb.sectors[i]) begin
        if (!env.sb.sectors[i].erasure) begin
          log.error($sformatf("sector %0d: no erasure flag during the asperity", i));
        end
      end
    endtask
  endclass

  // ===========================================================================
  // reset: reset in mid-sector, then APB and a read-gate rise at once
  // ===========================================================================

  class urn_test_reset extends urn_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("reset_in_sector");
      covers.push_back("gate_rise_after_reset");
      covers.push_back("apb_error");
    endfunction

    virtual task run();
      int                s;
      logic       [31:0] info;
      urn_apb_req        req;
      bring_up(111, 0);
      s = add_sector(data_len, OutAny);
      // at the sync mark, so the sector is open whether or not it finds sync
      wait_beat(bit_beat(s, SEC_SYNC));

      // reset for five cycles with a read queued behind it, both reset edges
      // placed between clock edges
      env.rst_async = 1'b1;
      env.rst_skew  = 0.1ns + 0.01ns * $urandom_range(150);
      env.rst_n_next = 1'b0;
      wait_cycles(5);
      req                 = env.apb.push(PROG_READ, urn_prog_addr(REG_INFO), 0, 0, 0);
      env.ctl.follow_gen  = 1'b0;
      env.ctl.manual_gate = 1'b0;
      env.rst_n_next      = 1'b1;

      // read gate rises in the first cycle out of reset, while the block is disabled
      wait_cycles(2);
      env.ctl.manual_gate = 1'b1;
      while (!req.done) begin
        @(env.tick);
      end
      info = req.rdata;
      if (req.dropped || info[3:0] !== 4'(num_readers)) begin
        log.error($sformatf("INFO after reset: %08h, dropped %0b", info, req.dropped));
      end

      // error responses: unmapped address, read-only register, partial zone write
      apb_write(urn_prog_addr(REG_UNMAPPED), 32'h1234_5678, 4'hf, 1);
      apb_read(urn_prog_addr(REG_UNMAPPED), info, 1);
      apb_write(urn_prog_addr(REG_INFO), 32'h0, 4'hf, 1);
      apb_write(urn_prog_addr(REG_ZONE0), 32'h0, 4'h3, 1);
      wait_cycles(200);
      if (urn_model_probe(env.model, PROBE_SECTORS) != 0) begin
        log.error("the model started a sector while the block was disabled");
      end
      env.ctl.manual_gate = 1'b0;

      // Reset keeps the zone table and clears the other registers, presets
      // and sector format included, so those are written again. Then enable,
      // commit and read one sector once the generator has left the sector
      // that reset cut.
      program_format();
      program_zone(0, 0);
      urn_prog_ctrl(1, 0, 8);
      urn_prog_commit();
      apb_flush();
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 2);
      env.ctl.follow_gen = 1'b1;
      void'(urn_gen_add_gap(env.gen, 300));
      s = add_sector(data_len, OutDone);
      run_sectors();
      drain();
    endtask

    // the sector cut by reset leaves no closing beat
    virtual function void finish();
      if (outcome.size() != 0) begin
        void'(outcome.pop_front());
        void'(outcome_data.pop_front());
        void'(plan.pop_front());
        void'(gen_sector.pop_front());
        void'(sector_gen.pop_front());
        if (env.sb.sectors.size() > 1) begin
          void'(env.sb.sectors.pop_front());
        end
      end
      super.finish();
    endfunction
  endclass

  // ===========================================================================
  // latency: ADC to output at both rate extremes, and the timing loop
  // ===========================================================================

  class urn_test_latency extends urn_test;
    int worst;
    int loop_lat;
    int model_loop_lat;

    function new(urn_env env);
      super.new(env);
      data_len = 512;
      delay[0] = 0.0;
    endfunction

    // One sector in a long sync window, read twice from reset with the same
    // samples, the second time with a small bump on every reader after the
    // preamble. The bump changes the output directly for a few beats, and
    // again once the timing loop has carried it back to the NCO.
    task loop_probe(output int lat, output int model_lat);
      int run_sector[2];
      int model_sector[2];
      int bump_beat;
      int saved_window = sync_window;
      urn_beat_t dut_run[2][$];
      urn_beat_t model_run[2][$];
      lat         = -1;
      model_lat   = -1;
      sync_window = 1500;
      for (int run = 0; run < 2; run++) begin
        int s;
        ratio_nominal = 0.97;
        offset        = 0.01;
        // The front-end loops would carry the bump on, so they are held. A
        // strong proportional path and a weak integrator make the first
        // correction visible on the stream as early as possible.
        timing_kp = 0;
        timing_ki = 15;
        bring_up(141, 3, FREEZE_DC | FREEZE_GAIN);
        timing_kp = -1;
        timing_ki = -1;
        s         = add_sector(data_len, OutAny);
        // the probe's gains are for the reading, not for holding lock
        plan[$].lock = 1'b0;
        bump_beat = bit_beat(s, SEC_PREAMBLE, preamble_len + 60);
        if (run == 1) begin
          for (int r = 0; r < num_readers; r++) begin
            urn_gen_add_ta(env.gen, r, bump_beat, 6.0, 0.3);
          end
        end
        run_sector[run]   = env.sb.sectors.size();
        model_sector[run] = env.sb.exp_sector_first.size();
        wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 200);
        drain();
      end
      sync_window = saved_window;
      if (run_sector[1] >= env.sb.sectors.size() ||
          model_sector[1] >= env.sb.exp_sector_first.size()) begin
        log.error("timing-loop probe: a probe sector is missing from the stream", 1'b1);
        return;
      end

      // the beats of each probe sector, on the block's stream and the model's
      for (int run = 0; run < 2; run++) begin
        urn_sector_rec_t rec = env.sb.sectors[run_sector[run]];
        int first = env.sb.exp_sector_first[model_sector[run]];
        for (int k = 0; k < rec.beats; k++) begin
          dut_run[run].push_back(env.sb.beat_q[rec.first_beat+k]);
        end
        for (int k = first; k < env.sb.exp_log.size(); k++) begin
          urn_beat_t b = env.sb.exp_log[k];
          if (k != first && b.tuser[0]) begin
            break;
          end
          model_run[run].push_back(b);
        end
      end
      lat       = loop_response(dut_run[0], dut_run[1], "block");
      model_lat = loop_response(model_run[0], model_run[1], "model");
    endtask

    // cycles from the first differing beat to the first one after four equal beats
    function int loop_response(urn_beat_t a[$], urn_beat_t b[$], string who);
      int first = -1;
      int second = -1;
      int quiet = 0;
      for (int k = 0; k < a.size() && k < b.size(); k++) begin
        bit differ = a[k].tdata !== b[k].tdata;
        if (differ && first < 0) begin
          first = k;
        end else if (first >= 0 && second < 0) begin
          if (!differ) begin
            quiet++;
          end else if (quiet >= 4) begin
            second = k;
          end else begin
            quiet = 0;
          end
        end
      end
      if (first < 0 || second < 0) begin
        log.error($sformatf(
                  "timing-loop probe: no loop response seen on the %s stream, first difference at beat %0d",
                  who,
                  first
                  ), 1'b1);
        return -1;
      end
      log.info($sformatf(
               "timing-loop probe, %s: first difference on sector beat %0d (cycle %0d), loop response on beat %0d (cycle %0d)",
               who,
               first,
               b[first].cycle,
               second,
               b[second].cycle
               ));
      return b[second].cycle - b[first].cycle;
    endfunction

    virtual task run();
      real rates[2] = '{0.40, 0.97};
      real offsets[2] = '{-0.01, 0.01};
      bring_up(121, 0);
      for (int i = 0; i < 2; i++) begin
        ratio_nominal = rates[i];
        offset        = offsets[i];
        make_channel(121 + i);
        program_zone(i + 1, 0);
        enter_zone(i + 1);
        void'(add_sector(data_len, OutDone));
        wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 200);
        drain();
        measure(i);
      end
      // The probe reads the model, whose loop has the package latencies by
      // construction, a few cycles high, because the first corrections stay
      // under one output LSB. The block is held to the model's reading plus
      // one cycle of packing.
      loop_probe(loop_lat, model_loop_lat);
      notes.push_back($sformatf(
                      "timing loop at the ports: %0d cycles, the model by the same probe %0d",
                      loop_lat,
                      model_loop_lat
                      ));
      if (loop_lat < 0 || model_loop_lat < 0 || loop_lat > model_loop_lat + 1) begin
        log.error($sformatf(
                  "timing loop measured at %0d cycles, the model at %0d, limit the model plus one",
                  loop_lat,
                  model_loop_lat
                  ), 1'b1);
      end
      if (LAT_TIMING_LOOP > 14) begin
        log.error($sformatf("timing loop %0d cycles, limit 14", LAT_TIMING_LOOP));
      end
      notes.push_back($sformatf("timing loop: %0d cycles by the package latencies", LAT_TIMING_LOOP
                      ));
      notes.push_back($sformatf("ADC to output: %0d cycles worst, limit 48", worst));
    endtask

    // Last data sample: from the cycle in which the block samples the input
    // beat that completes its Farrow window on reader 0 (zero delay) to the
    // cycle in which the closing beat is accepted. The sample's NCO position
    // p in beat b has its base at floor(p) and its newest tap at window
    // position floor(p) + NewestTap (4 with 8-tap sub-filters).
    function void measure(int i);
      int     n = env.sb.sectors.size();
      real    pos[$];
      int in_beat, in_cycle, out_cycle, lat;
      if (i >= n || !env.sb.sectors[i].closed || !env.sb.sectors[i].sync_found ||
          env.sb.sectors[i].close_erasure) begin
        log.error($sformatf("sector %0d: no completed sector to measure", i), 1'b1);
        return;
      end
      if (!sector_instants(i, pos) || pos.size() < env.sb.sectors[i].samples) begin
        log.error($sformatf("sector %0d: no NCO instants to measure", i), 1'b1);
        return;
      end
      in_beat  = int'($floor(($floor(pos[env.sb.sectors[i].samples-1]) + NewestTap) / 8.0));
      in_cycle = env.cycle0_of(plan[i].gen) + in_beat + 1;
      out_cycle = env.sb.sectors[i].last_cycle;
      lat = out_cycle - in_cycle;
      notes.push_back($sformatf(
                      "rate %.4f: last data sample in at cycle %0d, out at %0d, %0d cycles",
                      ratio(),
                      in_cycle,
                      out_cycle,
                      lat
                      ));
      if (lat > worst) begin
        worst = lat;
      end
      if (lat > 48 || lat < 0) begin
        log.error($sformatf("ADC-to-output latency %0d cycles, limit 48", lat));
      end
    endfunction
  endclass

  // ===========================================================================
  // accuracy: converged output MSE against the solver, 3 rates by 5 skews
  // ===========================================================================

  class urn_test_accuracy extends urn_test;
    string table_rows[$];

    function new(urn_env env);
      super.new(env);
      data_len = 8192;
    endfunction

    virtual task run();
      real rates[3] = '{0.40, 0.70, 0.97};
      real skews[5][3] = '{
          '{0.0, 0.0, 0.0},
          '{0.0, 6.3, 12.7},
          '{0.0, 18.4, 35.1},
          '{0.0, 31.6, 9.2},
          '{0.0, 47.5, 24.8}
      };
      int zone, lag, count, k;
      real gain, mse, ideal;
      bring_up(131, 0);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 5; j++) begin
          ratio_nominal = rates[i];
          offset        = 0.0;
          for (int r = 0; r < MaxReaders; r++) begin
            delay[r] = skews[j][r];
          end
          zone = 1 + 5 * i + j;
          make_channel(131 + zone);
          program_zone(zone, zone % 4);
          enter_zone(zone);
          void'(add_sector(data_len, OutDone));
          wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 200);
          drain();
          // the solver on this sector's own samples, the bits that are scored
          ideal = 10.0 * $log10(urn_gen_solve_sector(env.gen, gen_sector[$], 16, 3));

          // the second half of the data is taken as converged
          k     = gen_sector.size() - 1;
          mse   = 999.0;
          count = 0;
          if (k < env.sb.sectors.size() && env.sb.sectors[k].sync_found &&
              env.sb.sectors[k].data_samples == data_len) begin
            mse = sector_mse(k, env.sb.sectors[k].samples - data_len / 2, lag, count, gain);
          end
          table_rows.push_back($sformatf(
                               "ACCURACY  %3.0f%%  %4.1f  %7.2f  %7.2f  %6.2f", 100.0 * rates[i],
                               skews[j][1] > skews[j][2] ? skews[j][1] : skews[j][2], mse, ideal,
                               mse - ideal));
          if (count == 0 || mse > ideal + 0.5) begin
            log.error($sformatf(
                      "rate %.2f skew %0d: output MSE %.2f dB, solver %.2f dB, limit +0.5 dB",
                      ratio(),
                      j,
                      mse,
                      ideal
                      ), 1'b1);
          end
        end
      end
    endtask

    // one table of the 15 figures, for make test-top-accuracy-BUILD
    virtual function void finish();
      super.finish();
      $display("ACCURACY  urn_tdmr%0d, second half of %0d data bits, dB", num_readers, data_len);
      $display("ACCURACY  rate  skew   output   solver     gap");
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
    endfunction
  endclass

  // ===========================================================================
  // zonestep: zone changes that move the reader offsets by up to 2 bits,
  // each followed at once by a sector at 97% + 1%
  // ===========================================================================

  class urn_test_zonestep extends urn_test;
    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.97;
      offset        = 0.01;
      data_len      = 1024;
    endfunction

    // reader delays of each zone in bits, every step between zones up to 2 bits
    virtual task run();
      real steps[7][3] = '{
          '{0.0, 10.0, 30.0},
          '{0.0, 12.0, 28.0},
          '{0.0, 10.5, 30.0},
          '{0.0, 12.5, 31.5},
          '{0.0, 11.0, 29.5},
          '{0.0, 13.0, 31.0},
          '{0.0, 11.2, 29.1}
      };
      for (int z = 0; z < 7; z++) begin
        for (int r = 0; r < MaxReaders; r++) begin
          delay[r] = steps[z][r] / ratio();
        end
        if (z == 0) begin
          bring_up(151, 0);
        end else begin
          make_channel(151 + z);
          program_zone(z, z % 4);
          enter_zone(z);
        end
        void'(add_sector(data_len, OutDone));
        wait_beat(urn_gen_sector_beat(env.gen, gen_sector[$], SEC_FALL) + 100);
      end
      drain();
    endtask
  endclass

  // ===========================================================================
  // tastrong: an asperity on the strongest reader over the preamble
  // ===========================================================================

  class urn_test_tastrong extends urn_test;
    real err_sq;
    int  err_n;

    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.97;
      offset        = 0.01;
      data_len      = 1024;
      covers.push_back("erased_beat");
    endfunction

    // Reader 0 has the largest centre-track weight. The asperity starts at
    // preamble bit 10 and decays over 2 beats. With the detector's hangover
    // the reader is in TA from about bit 10 to bit 125, over the estimation
    // window at the start of the preamble and clear of the sync mark at bit 160. A
    // longer asperity erases the sync mark and no sector can find it. Reader 0
    // must keep the offset it held before the sector, and the offsets of the
    // clean readers must stay within 1/16 bit of the true delays between them.
    virtual task run();
      int     s;
      longint held;
      int     ta_reader = 0;
      int     ta_bit = 10;
      real    ta_tau = 2.0;
      // +URN_TA_READER, +URN_TA_BIT and +URN_TA_TAU move the asperity for a diagnosis
      void'($value$plusargs("URN_TA_READER=%d", ta_reader));
      void'($value$plusargs("URN_TA_BIT=%d", ta_bit));
      void'($value$plusargs("URN_TA_TAU=%f", ta_tau));
      bring_up(161, 0);
      for (int k = 0; k < 2; k++) begin
        s = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
        urn_gen_add_ta(env.gen, ta_reader, bit_beat(s, SEC_PREAMBLE, ta_bit), 28.0, ta_tau);
        wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) - 2);
        held = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, 0));
        measure(s, held);
        wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 100);
      end
      drain();
      expect_sticky(EV_TA, 1'b1, 0);
      if (num_readers > 2) begin
        if (err_n == 0) begin
          log.error("no offset measurement: the model never reached the data state", 1'b1);
        end else begin
          real rms = $sqrt(err_sq / err_n);
          notes.push_back($sformatf("clean readers at sync: %.4f bit RMS", rms));
          if (rms >= 1.0 / 16.0) begin
            log.error($sformatf("offset error of the clean readers %.4f bit RMS, limit 0.0625", rms)
                      );
          end
        end
      end
    endtask

    // offsets of the model on its move to DATA
    task measure(int s, longint held);
      int limit = urn_gen_sector_beat(env.gen, s, SEC_FALL);
      while (env.head.beat < limit) begin
        @(env.tick);
        if (urn_model_probe(env.model, PROBE_SEQ_STATE) == SEQ_DATA) begin
          longint ofs0 = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, 0));
          if (ofs0 != held) begin
            log.error($sformatf("reader 0 in TA: offset %0d at sync, %0d before the sector", ofs0,
                                held));
          end
          if (num_readers > 2) begin
            real o1 = real'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, 1))) / 4096.0;
            real o2 = real'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, 2))) / 4096.0;
            real truth = urn_gen_delay(env.gen, 2) - urn_gen_delay(env.gen, 1);
            real e = (o2 - o1 - truth) * ratio();
            err_sq += e * e;
            err_n++;
            log.info($sformatf("readers 1 to 2: offset %.4f, true %.4f, error %.4f bit", o2 - o1,
                               truth, e));
          end
          return;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_test_create(string name, urn_env env);
    urn_test_smoke    t_smoke;
    urn_test_clean    t_clean;
    urn_test_rates    t_rates;
    urn_test_long     t_long;
    urn_test_b2b      t_b2b;
    urn_test_gate     t_gate;
    urn_test_sync     t_sync;
    urn_test_stall    t_stall;
    urn_test_cfg      t_cfg;
    urn_test_align    t_align;
    urn_test_ta       t_ta;
    urn_test_reset    t_reset;
    urn_test_latency  t_latency;
    urn_test_accuracy t_accuracy;
    urn_test_zonestep t_zonestep;
    urn_test_tastrong t_tastrong;
    case (name)
      "smoke": begin
        t_smoke = new(env);
        return t_smoke;
      end
      "clean": begin
        t_clean = new(env);
        return t_clean;
      end
      "rates": begin
        t_rates = new(env);
        return t_rates;
      end
      "long": begin
        t_long = new(env);
        return t_long;
      end
      "b2b": begin
        t_b2b = new(env);
        return t_b2b;
      end
      "gate": begin
        t_gate = new(env);
        return t_gate;
      end
      "sync": begin
        t_sync = new(env);
        return t_sync;
      end
      "stall": begin
        t_stall = new(env);
        return t_stall;
      end
      "cfg": begin
        t_cfg = new(env);
        return t_cfg;
      end
      "align": begin
        t_align = new(env);
        return t_align;
      end
      "ta": begin
        t_ta = new(env);
        return t_ta;
      end
      "reset": begin
        t_reset = new(env);
        return t_reset;
      end
      "latency": begin
        t_latency = new(env);
        return t_latency;
      end
      "accuracy": begin
        t_accuracy = new(env);
        return t_accuracy;
      end
      "zonestep": begin
        t_zonestep = new(env);
        return t_zonestep;
      end
      "tastrong": begin
        t_tastrong = new(env);
        return t_tastrong;
      end
      default: return null;
    endcase
  endfunction

endpackage
