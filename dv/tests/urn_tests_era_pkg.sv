// =============================================================================
// urn_tests_era_pkg.sv
// Erased-lane tests where an erasure ends
// =============================================================================

package urn_tests_era_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;
  import urn_tests_trk_pkg::*;
  import urn_tests_rel_pkg::*;
  import urn_tests_ref_pkg::*;
  import urn_tests_lock_pkg::*;

  // ===========================================================================
  // taend: the first lanes after an erasure ends, against the written bits
  // ===========================================================================

  // A reader held in TA by a DC offset that clips it returns in the data. The
  // branch taps of the first lanes after its erasure reach back up to L =
  // 15 samples (16 taps) into the zeroed samples of its erased beats, and
  // the main tap 8 samples, so a lane that takes the reader as contributing
  // there lacks part of its branch (sections 7.3 and 7.4). Every data sample
  // is compared with the target on the written bits: an unflagged sample
  // must be at the level of every live reader, and an erased one at the
  // level that the clean readers give after the N / K scale.
  //
  // At 40% the channel is the erf transition of PW50 one bit without the
  // analog low-pass, so a single tap at the bit instant gives 1 + D of the
  // written bits, and the presets put every branch on tap 8 (urn_lock_test).
  // At 97% the same channel aliases (an ideal interpolator of its ADC samples
  // is 0.25 of the level off), so that zone keeps the low-pass of
  // make_channel, after which a single tap leaves up to 0.69 of the level as
  // ISI; its presets are the solver's combiner for the fixed 1 + D target.

  class urn_test_taend extends urn_lock_test;
    localparam int  Zones     = 2;
    localparam int  Sectors   = 8;  // per zone
    localparam int  DataBits  = 600;
    localparam int  Gap       = 40;
    localparam int  OfsFirst  = 14;  // first offset beat after the sos beat
    localparam real OfsLsb    = 56.0;
    localparam real Sigma     = 0.5;
    localparam real PhaseErr  = 1.0 / 16.0;  // bit, alignment limit of section 6
    localparam real NoiseK    = 5.0;  // noise term of the tolerance, in sigma
    localparam int  Dump      = 24;  // samples shown around an erasure end
    localparam int  LevelBits = 2000;

    // per sector, in plan order
    int  zone_of[$];
    int  preset_of[$];
    int  ta_mask[$];
    int  ofs_last[$];  // last offset beat of reader 0, from the sos beat
    int  rise_beat[$];
    int  data_beat[$];
    int  ta_first[$][MaxReaders];  // TA of each TA reader, from the sos beat
    int  ta_end[$][MaxReaders];  // first clear beat, from the sos beat

    // results
    int  off_clean;  // unflagged data samples off level
    int  off_erased;  // flagged data samples off level
    int  checked_clean;
    int  checked_erased;
    string table_rows[$];

    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.40;
      offset        = -0.01;
      sigma         = Sigma;
      data_len      = DataBits;
      delay[0]      = 0.0;
      delay[1]      = 33.8;
      delay[2]      = 16.9;
      covers.push_back("erased_beat");
    endfunction

    // readers on the centre track alone, no analog low-pass
    function void one_plus_d(chandle g);
      urn_gen_set_filter(g, 0, GEN_CTF_CUTOFF, GEN_CTF_CAP);
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_reader(g, r, delay[r], 0.0, 0.0, 1.0, 0.0);
      end
    endfunction

    // The mean absolute noiseless sample at the bit instants, on a scratch
    // generator of the same channel over LevelBits random bits. The one-tap
    // presets scaled to it put the output on the target's level, where the
    // solver's mean over every ADC sample would put it lower.
    function real bit_instant_level(int seed);
      chandle g = urn_gen_create(num_readers, seed);
      int     s;
      longint d;
      real    sum = 0.0;
      urn_gen_set_channel(g, ratio(), pw50, shape);
      urn_gen_set_amplitude(g, amp);
      urn_gen_set_noise(g, 0.0, jitter);
      one_plus_d(g);
      s = urn_gen_add_sector(g, lead_bits, preamble_len, sync_pattern, sync_len, LevelBits);
      d = urn_gen_sector_bit(g, s, SEC_DATA);
      for (int k = 0; k < LevelBits; k++) begin
        for (int r = 0; r < num_readers; r++) begin
          real v = urn_gen_clean(g, r, urn_gen_reader_instant(g, r, d + k));
          sum += v < 0.0 ? -v : v;
        end
      end
      urn_gen_free(g);
      return sum / (LevelBits * num_readers);
    endfunction

    // readers in TA in sector i of a zone: reader 0, and on three readers
    // reader 1 as well in every other sector
    function int mask_of(int i);
      return (num_readers > 2 && (i & 1) != 0) ? 3 : 1;
    endfunction

    // TA episodes of sector j between its sos beat and its fall
    task note_ta(int j, int n0[MaxReaders]);
      for (int r = 0; r < MaxReaders; r++) begin
        int found = 0;
        ta_first[j][r] = -1;
        ta_end[j][r]   = -1;
        if (((ta_mask[j] >> r) & 1) == 0) begin
          continue;
        end
        for (int e = n0[r]; e < ta_rise[r].size(); e++) begin
          found++;
          if (e == n0[r]) begin
            ta_first[j][r] = ta_rise[r][e] - rise_beat[j];
            ta_end[j][r]   = e < ta_fall[r].size() ? ta_fall[r][e] - rise_beat[j] : -1;
          end
        end
        if (found != 1 || ta_end[j][r] < 0) begin
          log.error($sformatf("sector %0d: reader %0d entered TA %0d times, left it %s", j, r, found,
                              ta_end[j][r] < 0 ? "never" : "once"), 1'b1);
        end
      end
    endtask

    virtual task run();
      real rates[Zones] = '{0.40, 0.97};
      real offsets[Zones] = '{-0.01, 0.01};
      fork
        watch_ta(num_readers > 2 ? 3 : 1);
      join_none
      bring_up(1401, 0);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};

      for (int z = 0; z < Zones; z++) begin
        int first = plan.size();
        ratio_nominal = rates[z];
        offset        = offsets[z];
        make_channel(1402 + z);
        decision_delay = OneTap;
        if (z == 0) begin
          one_plus_d(env.gen);
          program_ta_zone(1 + z, 1 + z, 2, TaOvlThr, TaHang, bit_instant_level(1412 + z));
        end else begin
          for (int r = 0; r < num_readers; r++) begin
            urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 1.0, 0.0);
          end
          program_ta_zone(1 + z, 1 + z, 2, TaOvlThr, TaHang);
          program_mmse_presets(1 + z, 1 + z);
        end
        enter_zone(1 + z);
        clear_sticky();

        // The offset clips reader 0 from beat 14 of the sector to the beat
        // that carries the first data bit, or up to two beats later, and on
        // three readers reader 1 to the beat after it in every other sector.
        // Each sector moves its bits by one more bit in their beats too, so
        // its erasure ends at another lane phase.
        for (int i = 0; i < Sectors; i++) begin
          int s = i == 0 ? add_sector(DataBits, OutDone) :
              add_sector_after(Gap, DataBits, OutDone, -1, i);
          int rise = urn_gen_sector_beat(env.gen, s, SEC_RISE);
          int data = bit_beat(s, SEC_DATA) + i % 3;
          plan_one_tap();
          zone_of.push_back(1 + z);
          preset_of.push_back(1 + z);
          ta_mask.push_back(mask_of(i));
          ofs_last.push_back(data - rise);
          rise_beat.push_back(rise);
          data_beat.push_back(data);
          ta_first.push_back('{default: -1});
          ta_end.push_back('{default: -1});
          for (int r = 0; r < num_readers; r++) begin
            if (((mask_of(i) >> r) & 1) != 0) begin
              urn_gen_add_offset(env.gen, r, rise + OfsFirst, data + r, OfsLsb);
            end
          end
        end
        for (int i = 0; i < Sectors; i++) begin
          int j = first + i;
          int n0[MaxReaders];
          wait_beat(rise_beat[j] - 1);
          foreach (n0[r]) begin
            n0[r] = ta_rise[r].size();
          end
          wait_beat(sector_end_beat(gen_sector[j]) + 10);
          note_ta(j, n0);
        end
        run_sectors(100);
      end
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Level check
    // -------------------------------------------------------------------------

    // erasure flag of every sample of stream sector i, from its beat
    function void sample_flags(int i, output bit flag[$]);
      urn_sector_rec_t rec = env.sb.sectors[i];
      flag.delete();
      for (int k = 0; k < rec.beats; k++) begin
        urn_beat_t beat = env.sb.beat_q[rec.first_beat+k];
        for (int lane = 0; lane < $countones(beat.tkeep); lane++) begin
          flag.push_back(beat.tuser[2]);
        end
      end
    endfunction

    // Tolerance of sector i from the generator and the zone's presets, in
    // output LSB, for a data sample of target value 0 (zero) and of value
    // +-2 (run), unflagged (every reader contributes) or erased (any set of
    // K contributing readers, scaled by N / K as section 7.3 gives):
    //   residual ISI: the largest distance from the target on the written
    //     bits of the preset branches applied to the readers' noiseless
    //     samples at the instants of the data bits, moved together by up to
    //     PhaseErr;
    //   noise: NoiseK times the RMS of the noise and the ADC rounding,
    //     sqrt((sigma x filter RMS)^2 + 1/12) LSB per sample, through the
    //     presets and the scale;
    //   rounding: half an output LSB.
    function void tolerance(int i, output real tol_clean[2], output real tol_erased[2],
                            output real isi_clean[2], output real noise_clean);
      urn_plan_t p = plan[i];
      longint    data_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      real       main_tap = real'(urn_prog_zone_value(p.zone, ZF_TARGET, 0));
      int        tlen = urn_prog_zone_value(p.zone, ZF_TARGET_LEN, 0);
      int        n = num_readers;
      int        c = p.centre;
      real       lsb = main_tap / 16.0;
      real       step = PhaseErr / p.ratio;
      real       nrms = urn_gen_filter_noise_rms(p.gen);
      real       sigma_adc = $sqrt(Sigma * Sigma * nrms * nrms + 1.0 / 12.0);
      real       f[MaxReaders][16];
      real       tgt[5];
      real       sig[MaxReaders];
      real       isi_erased[2];
      real       noise_erased = 0.0;
      real       x[MaxReaders][$];
      longint    b0 = data_bit + c - 15;
      for (int j = 0; j < 5; j++) begin
        tgt[j] = j < tlen ? real'(urn_prog_zone_value(p.zone, ZF_TARGET, j)) / main_tap : 0.0;
      end
      for (int r = 0; r < n; r++) begin
        real e = 0.0;
        for (int t = 0; t < 16; t++) begin
          f[r][t] = real'(urn_prog_preset_value(preset_of[i], r, t)) * fe_gain / (128.0 * main_tap);
          e += f[r][t] * f[r][t];
        end
        sig[r] = sigma_adc * lsb * $sqrt(e);
      end
      foreach (isi_clean[l]) begin
        isi_clean[l]  = 0.0;
        isi_erased[l] = 0.0;
      end
      noise_clean = 0.0;
      for (int set = 1; set < (1 << n); set++) begin
        real v = 0.0;
        int  k = $countones(set);
        for (int r = 0; r < n; r++) begin
          v += ((set >> r) & 1) != 0 ? sig[r] * sig[r] : 0.0;
        end
        v = real'(n) / k * $sqrt(v);
        if (set == (1 << n) - 1) begin
          noise_clean = v;
        end
        noise_erased = v > noise_erased ? v : noise_erased;
      end
      for (int ph = -1; ph <= 1; ph++) begin
        for (int r = 0; r < n; r++) begin
          x[r].delete();
          for (longint b = b0; b < data_bit + DataBits + c; b++) begin
            x[r].push_back(urn_gen_clean(p.gen, r, urn_gen_reader_instant(p.gen, r, b) +
                                         ph * step));
          end
        end
        for (int m = 0; m < DataBits; m++) begin
          real want = 0.0;
          real br[MaxReaders];
          int  l;
          for (int j = 0; j < 5; j++) begin
            want += tgt[j] * (urn_gen_bit(p.gen, data_bit + m - j) ? 1.0 : -1.0);
          end
          l = want == 0.0 ? 0 : 1;
          for (int r = 0; r < n; r++) begin
            br[r] = 0.0;
            for (int t = 0; t < 16; t++) begin
              br[r] += f[r][t] * x[r][m + 15 - t];
            end
          end
          for (int set = 1; set < (1 << n); set++) begin
            real y = 0.0, e;
            int  k = $countones(set);
            for (int r = 0; r < n; r++) begin
              y += ((set >> r) & 1) != 0 ? br[r] : 0.0;
            end
            e = (real'(n) / k * y - want) * lsb;
            e = e < 0.0 ? -e : e;
            if (set == (1 << n) - 1 && e > isi_clean[l]) begin
              isi_clean[l] = e;
            end
            isi_erased[l] = e > isi_erased[l] ? e : isi_erased[l];
          end
        end
      end
      foreach (tol_clean[l]) begin
        tol_clean[l]  = isi_clean[l] + NoiseK * noise_clean + 0.5;
        tol_erased[l] = isi_erased[l] + NoiseK * noise_erased + 0.5;
      end
    endfunction

    // first data sample of reader r from a beat after its TA, from the
    // model's NCO instants in reader 0's samples, -1 when unknown
    function int first_clean(int i, int d0, int r);
      real pos[$];
      int  end_beat = rise_beat[i] + ta_end[i][r];
      real d = urn_gen_delay(plan[i].gen, r) - urn_gen_delay(plan[i].gen, 0);
      if (ta_end[i][r] < 0 || !sector_instants(i, pos)) begin
        return -1;
      end
      for (int k = d0; k < pos.size(); k++) begin
        if (pos[k] - d >= 8.0 * end_beat) begin
          return k - d0;
        end
      end
      return -1;
    endfunction

    function void check_sector(int i);
      urn_sector_rec_t rec = env.sb.sectors[i];
      urn_plan_t       p = plan[i];
      longint          data_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      int              taps[5];
      int              d0 = rec.data_first - rec.first_sample;
      int              bad_clean = 0, bad_erased = 0, last_flag = -1, z_end = -1;
      real             worst_clean = 0.0, worst_erased = 0.0;
      real             tol_clean[2], tol_erased[2], isi_clean[2], noise_clean;
      bit              flag[$];
      string           cases = "";
      string           dump = "";
      for (int j = 0; j < 5; j++) begin
        taps[j] = j < urn_prog_zone_value(p.zone, ZF_TARGET_LEN, 0) ?
            urn_prog_zone_value(p.zone, ZF_TARGET, j) : 0;
      end
      tolerance(i, tol_clean, tol_erased, isi_clean, noise_clean);
      sample_flags(i, flag);
      for (int r = 0; r < num_readers; r++) begin
        if (((ta_mask[i] >> r) & 1) != 0) begin
          int f = first_clean(i, d0, r);
          z_end = f > z_end ? f : z_end;
        end
      end
      for (int k = 0; k < rec.data_samples; k++) begin
        real y = 0.0, dev, tol;
        int  o = int'(env.sb.sample_q[rec.first_sample+d0+k]);
        bit  erased = flag[d0+k];
        for (int j = 0; j < 5; j++) begin
          y += taps[j] * (urn_gen_bit(p.gen, data_bit + k - j) ? 1.0 : -1.0);
        end
        y   = y / 16.0;
        dev = real'(o) - y;
        dev = dev < 0.0 ? -dev : dev;
        tol = erased ? tol_erased[y != 0.0] : tol_clean[y != 0.0];
        if (erased) begin
          last_flag = k;
          checked_erased++;
          worst_erased = dev > worst_erased ? dev : worst_erased;
        end else begin
          checked_clean++;
          worst_clean = dev > worst_clean ? dev : worst_clean;
        end
        if (dev > tol) begin
          if (erased) begin
            bad_erased++;
          end else begin
            bad_clean++;
          end
          if (bad_clean + bad_erased <= 6) begin
            cases = {cases, $sformatf(" %0d%s:%0d/%.0f", k, erased ? "e" : "", o, y)};
          end
        end
      end
      off_clean += bad_clean;
      off_erased += bad_erased;
      table_rows.push_back($sformatf(
                           "TAEND  %6d  %3.0f%%  %5s  %4d  %3d-%-3d  %3d-%-3d  %5d  %2d  %4d  %5.1f  %5.1f  %4d  %4d  %4.1f %4.1f  %4.1f %4.1f  %4.1f %4.1f %4.2f %s",
                           i, 100.0 * plan[i].ratio, $countones(ta_mask[i]) == 2 ? "0,1" : "0",
                           ofs_last[i], ta_first[i][0], ta_end[i][0] - 1, ta_first[i][1],
                           ta_end[i][1] < 0 ? -1 : ta_end[i][1] - 1, z_end,
                           z_end >= 0 ? z_end % 8 : -1, last_flag, worst_clean, worst_erased,
                           bad_clean, bad_erased, tol_clean[1], tol_clean[0], tol_erased[1],
                           tol_erased[0], isi_clean[1], isi_clean[0], noise_clean, cases));

      // +URN_TAEND_DUMP shows the samples where the erasure ends
      if ($test$plusargs("URN_TAEND_DUMP") && z_end >= 0) begin
        for (int k = z_end - 16; k < z_end + Dump && k < rec.data_samples; k++) begin
          real y = 0.0;
          if (k < 0) begin
            continue;
          end
          for (int j = 0; j < 5; j++) begin
            y += taps[j] * (urn_gen_bit(p.gen, data_bit + k - j) ? 1.0 : -1.0);
          end
          dump = {dump, $sformatf(" %0d%s:%0d/%.0f", k, flag[d0+k] ? "e" : "",
                                  int'(env.sb.sample_q[rec.first_sample+d0+k]), y / 16.0)};
        end
        log.info($sformatf("TAEND sector %0d samples (e erased, got/expected):%s", i, dump));
      end
    endfunction

    // The table gives, per sector, the readers in TA, the last offset beat
    // of reader 0 and the TA beats of readers 0 and 1 from the sos beat, the
    // first data sample that a TA reader takes from a clean beat (from the
    // model's NCO instants, an estimate of where the erasure ends) and its
    // phase in the 8-sample output beat, the last flagged data sample, the
    // worst distance from the target's level of unflagged and of erased
    // samples, the counts off level, and the tolerances (run, zero) of
    // unflagged and erased samples with their residual ISI and noise RMS.
    virtual function void finish();
      super.finish();
      for (int i = 0; i < env.sb.sectors.size() && i < plan.size(); i++) begin
        if (env.sb.sectors[i].sync_found) begin
          check_sector(i);
        end
      end
      $display("TAEND  urn_tdmr%0d, data samples against 1 + D of the written bits, output LSB",
               num_readers);
      $display("TAEND  sector  rate  in TA  ofs   TA r0    TA r1    clean ph  flag  worst  worst   off   off  tol clean  tol erased  ISI clean noise");
      $display("TAEND                       to                     from     to   clean erased clean erasd run zero  run zero   run zero  clean  cases");
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
      log.info($sformatf("TAEND %0d unflagged and %0d erased data samples checked: %0d unflagged and %0d erased off the target's level",
                         checked_clean, checked_erased, off_clean, off_erased));
      if (checked_clean == 0) begin
        log.error("no unflagged data sample was checked", 1'b1);
      end
      if (off_clean != 0) begin
        log.error($sformatf("%0d unflagged data samples off the target's level", off_clean), 1'b1);
      end
      if (off_erased != 0) begin
        log.error($sformatf("%0d erased data samples off the target's level", off_erased), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // taspan: short TAs on one reader in the data of 8-tap zones, and the
  // tracked offsets against the generator's delays
  // ===========================================================================

  // With 8 active taps the combiner flags the 11 lanes after an erased
  // sample, while the tracker's lags reach 15 back (sections 6.10.2 and
  // 7.3). Every TA here ends in the data and is followed by more than two
  // blocks of clean beats, so each sector holds eight blocks that close on
  // the lanes just after an erasure, whose upper lags reach the zeroed
  // samples of the TA reader. Reader 1 is ranked below the others in the
  // zone entry, so that a clean reader starts as the anchor.
  //
  // Every 16 beats of the data the test takes each reader pair's offset
  // difference from the model against the generator's delays, and before
  // every fourth TA it reads the offsets over APB, so the block is compared
  // as well. From 320 beats into the data every pair with the TA reader must
  // stay within the alignment limit of section 6 (1/16 bit). The clean pair
  // of urn_tdmr3 is only reported.

  class urn_test_taspan extends urn_lock_test;
    localparam int  TaReader  = 1;
    localparam int  Zones     = 2;
    localparam int  Sectors   = 4;  // per zone
    localparam int  DataBits  = 6144;
    localparam int  FirTaps   = 8;
    localparam int  SolveTaps = 8;
    localparam int  TapFirst  = 4;  // first tap of the 8-tap window
    localparam int  TaFirst   = 64;  // first TA, beats after the first data bit
    localparam int  TaSpacing = 80;  // beats from one TA to the next
    localparam int  TaBeats   = 2;  // beats driven with the offset
    localparam int  TaCap     = 8;  // per sector, the generator holds 32 offsets
    localparam int  TaTail    = 96;  // clean beats kept after the last TA
    localparam int  Hang      = 2;
    localparam real OfsLsb    = 64.0;
    localparam int  Every     = 16;  // beats between model readings
    localparam int  Settle    = 320;  // beats after the first data bit before the readings count

    // TA beats planned per sector, in generator beats
    int  ta_on[$][$];
    int  ta_planned;

    // readings of the TA reader's pairs and of the clean pairs
    real ta_sum[2];
    real ta_sq[2];
    real ta_max[2];
    int  ta_n[2];
    string ta_worst;

    function new(urn_env env);
      super.new(env);
      shape    = GEN_LORENTZ;
      data_len = DataBits;
      covers.push_back("erased_beat");
    endfunction

    // Zone entry with the solver's 8-tap combiner placed on taps 4 to 11,
    // every branch at 8 active taps, and a TA on the first overload beat
    function void program_span_zone(int zone, int preset_set);
      real mse;
      int  coef[MaxReaders][SolveTaps];
      urn_prog_zone_defaults(zone, ratio_nominal, num_readers);
      for (int r = 0; r < num_readers; r++) begin
        urn_prog_zone_delay(zone, r, delay[r] + delay_error[r]);
        urn_prog_zone_field(zone, ZF_READER_RANK, r, reader_rank[r]);
        urn_prog_zone_field(zone, ZF_FIR_TAPS, r, FirTaps);
      end
      mse     = urn_gen_solve(env.gen, SolveTaps, 3, 6000);
      fe_gain = 4.0;
      urn_prog_zone_field(zone, ZF_GAIN_TARGET, 0, int'($floor(
                          fe_gain * urn_gen_solve_mean_abs(env.gen) + 0.5)));
      urn_prog_preset_from_solver(env.gen, preset_set, zone, fe_gain);

      // solver taps 0 to 7 moved onto the active window
      for (int r = 0; r < MaxReaders; r++) begin
        for (int t = 0; t < SolveTaps; t++) begin
          coef[r][t] = urn_prog_preset_value(preset_set, r, t);
        end
        for (int t = 0; t < 16; t++) begin
          int j = t - TapFirst;
          urn_prog_preset(preset_set, r, t, j >= 0 && j < SolveTaps && r < num_readers ?
                                            coef[r][j] : 0);
        end
      end
      urn_prog_zone_field(zone, ZF_TA_SUM_THR, 0, TaSumOff);
      urn_prog_zone_field(zone, ZF_TA_OVL_THR, 0, 1);
      urn_prog_zone_field(zone, ZF_TA_HANG, 0, Hang);
      urn_prog_zone_write(zone);
      urn_prog_preset_write(preset_set);
      cur_preset = preset_set;
      log.info($sformatf("zone %0d: ratio %.4f, %0d-tap combiner on taps %0d to %0d, MMSE %.2f dB, centre %0d",
                         zone, ratio(), SolveTaps, TapFirst, TapFirst + SolveTaps - 1,
                         10.0 * $log10(mse), urn_gen_solve_centre(env.gen)));
    endfunction

    // the sector just added is judged with its bits four samples later
    function void plan_window();
      urn_plan_t p = plan[$];
      p.centre = urn_gen_solve_centre(env.gen) + TapFirst;
      plan[$]  = p;
    endfunction

    // pair errors from the model's offsets, in bits
    function void take_reading(string where, bit counted);
      real ofs[MaxReaders];
      for (int r = 0; r < num_readers; r++) begin
        ofs[r] = real'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r))) / OfsFrac;
      end
      for (int q = 0; q < num_readers; q++) begin
        for (int r = q + 1; r < num_readers; r++) begin
          real truth = urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, q);
          real e = (ofs[r] - ofs[q] - truth) * ratio();
          real a = e < 0.0 ? -e : e;
          int  c = q == TaReader || r == TaReader ? 0 : 1;
          if (!counted) begin
            continue;
          end

          // the TA reader's pairs measured from reader 0
          e = q == TaReader ? -e : e;
          ta_sum[c] += e;
          ta_sq[c] += e * e;
          ta_n[c]++;
          if (a > ta_max[c]) begin
            ta_max[c] = a;
            if (c == 0) begin
              ta_worst = $sformatf("%s, readers %0d-%0d", where, q, r);
            end
          end
        end
      end
    endfunction

    virtual task run();
      real rates[Zones] = '{0.97, 0.88};
      real offsets[Zones] = '{-0.01, 0.01};
      fork
        watch_ta(1 << TaReader);
      join_none
      for (int r = 0; r < MaxReaders; r++) begin
        reader_rank[r] = r == TaReader ? 1 : 0;
      end
      bring_up(1501, 0);

      for (int z = 0; z < Zones; z++) begin
        int s[$];
        ratio_nominal = rates[z];
        offset        = offsets[z];
        for (int r = 0; r < MaxReaders; r++) begin
          delay_error[r] = r == 0 ? 0.0 : 0.2 * (($urandom_range(200) / 100.0) - 1.0);
        end
        make_channel(1502 + z);
        program_span_zone(1 + z, 1 + z);
        enter_zone(1 + z);
        clear_sticky();

        // TAs on the TA reader through the data, at another block phase each time
        for (int i = 0; i < Sectors; i++) begin
          int on[$];
          int last;
          s.push_back(i == 0 ? add_sector(DataBits, OutDone) :
                      add_sector_after(40, DataBits, OutDone, -1, i));
          plan_window();
          last = bit_beat(s[i], SEC_END) - TaTail;
          for (int b = bit_beat(s[i], SEC_DATA) + TaFirst + 5 * i; b < last && on.size() < TaCap;
               b += TaSpacing) begin
            urn_gen_add_offset(env.gen, TaReader, b, b + TaBeats - 1, OfsLsb);
            on.push_back(b);
          end
          ta_on.push_back(on);
          ta_planned += on.size();
        end

        for (int i = 0; i < Sectors; i++) begin
          int    j = ta_on.size() - Sectors + i;
          int    first = bit_beat(s[i], SEC_DATA);
          int    stop = bit_beat(s[i], SEC_END);
          int    n0 = ta_rise[TaReader].size();
          bit    found;
          real   worst;
          wait_sync(s[i], found);
          if (!found) begin
            continue;
          end
          for (int b = first + Every; b < stop; b += Every) begin
            wait_beat(b);
            take_reading($sformatf("zone %0d, sector %0d, beat %0d", 1 + z, i, b),
                         b >= first + Settle);
            foreach (ta_on[j][k]) begin
              if (k % 4 == 0 && ta_on[j][k] > env.head.beat && ta_on[j][k] <= b + Every) begin
                wait_beat(ta_on[j][k] - 1);
                measure_pairs($sformatf("zone %0d, sector %0d, before TA %0d", 1 + z, i, k),
                              worst, 1'b0);
              end
            end
          end
          wait_beat(stop);
          notes.push_back($sformatf("zone %0d, sector %0d: %0d TAs planned on reader %0d, %0d entered",
                                    1 + z, i, ta_on[j].size(), TaReader,
                                    ta_rise[TaReader].size() - n0));
        end
        run_sectors(200);
      end
      drain();

      // every planned offset must start and end one TA in the data
      notes.push_back($sformatf("%0d TAs planned on reader %0d, %0d entered and %0d left",
                                ta_planned, TaReader, ta_rise[TaReader].size(),
                                ta_fall[TaReader].size()));
      if (ta_rise[TaReader].size() != ta_planned || ta_fall[TaReader].size() != ta_planned) begin
        log.error($sformatf("reader %0d entered TA %0d times and left it %0d times for %0d offsets",
                            TaReader, ta_rise[TaReader].size(), ta_fall[TaReader].size(),
                            ta_planned), 1'b1);
      end
    endtask

    virtual function void finish();
      string name[2] = '{"TA reader pairs", "clean pairs"};
      super.finish();
      for (int c = 0; c < 2; c++) begin
        if (ta_n[c] == 0) begin
          continue;
        end
        log.info($sformatf("TASPAN %s: mean %+.4f bit, %.4f bit RMS, %.4f bit worst, %0d readings",
                           name[c], ta_sum[c] / ta_n[c], $sqrt(ta_sq[c] / ta_n[c]), ta_max[c],
                           ta_n[c]));
      end
      if (ta_n[0] == 0) begin
        log.error("no reading of the TA reader's pairs was counted", 1'b1);
        return;
      end
      if (ta_max[0] >= BitLimit) begin
        log.error($sformatf("TA reader: worst pair error %.4f bit at %s, limit %.4f", ta_max[0],
                            ta_worst, BitLimit), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_era_test_create(string name, urn_env env);
    urn_test_taend  t_taend;
    urn_test_taspan t_taspan;
    case (name)
      "taend": begin
        t_taend = new(env);
        return t_taend;
      end
      "taspan": begin
        t_taspan = new(env);
        return t_taspan;
      end
      default: return null;
    endcase
  endfunction

endpackage
