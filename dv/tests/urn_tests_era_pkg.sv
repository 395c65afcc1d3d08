// =============================================================================
// urn_tests_era_pkg.sv
// Erased-lane tests at erasure ends and with unequal shares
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

  // signed number with its sign always shown, because Verilator takes no + flag
  function automatic string signed_text(real value, bit four_places);
    string sign = value < 0.0 ? "-" : "+";
    real   size = value < 0.0 ? -value : value;
    return four_places ? $sformatf("%s%.4f", sign, size) : $sformatf("%s%.0f", sign, size);
  endfunction

  // readers of a mask, as "0,1"
  function automatic string reader_list(int mask);
    string text = "";
    for (int r = 0; r < MaxReaders; r++) begin
      if (((mask >> r) & 1) != 0) begin
        text = text == "" ? $sformatf("%0d", r) : $sformatf("%s,%0d", text, r);
      end
    end
    return text == "" ? "-" : text;
  endfunction

  // ===========================================================================
  // Base: centre-track channel, the model's lane flags and stream
  // ===========================================================================

  class urn_era_test extends urn_lock_test;
    localparam int LevelBits = 2000;

    // the model's lane flags at the combiner output, from each sector start
    int model_first[$];
    bit model_flag[$];
    bit model_empty[$];

    function new(urn_env env);
      super.new(env);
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

    // lane flags and empty flags of every sector beat
    task record_lanes();
      bit out_sector = 1'b0;
      forever begin
        longint o;
        @(env.tick);
        o = urn_model_probe(env.model, PROBE_COMB_LANES);
        if (o[20]) begin
          out_sector = 1'b1;
          model_first.push_back(model_flag.size());
        end else if (!o[21]) begin
          out_sector = 1'b0;
        end
        if (out_sector) begin
          for (int k = 0; k < int'((o >> 16) & 15); k++) begin
            model_flag.push_back(o[k]);
            model_empty.push_back(o[8+k]);
          end
        end
      end
    endtask

    // the model's samples of stream sector i, from its data or from its start
    function void model_samples(int i, output int q[$], input bit data_only = 1'b1);
      bit data = !data_only;
      q.delete();
      if (i >= env.sb.exp_sector_first.size()) begin
        return;
      end
      for (int b = env.sb.exp_sector_first[i]; b < env.sb.exp_log.size(); b++) begin
        urn_beat_t beat = env.sb.exp_log[b];
        if (b != env.sb.exp_sector_first[i] && beat.tuser[0]) begin
          break;
        end
        data |= beat.tuser[1];
        for (int lane = 0; data && lane < $countones(beat.tkeep); lane++) begin
          q.push_back(int'(signed'(beat.tdata[8*lane+:8])));
        end
        if (beat.tlast) begin
          break;
        end
      end
    endfunction
  endclass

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

  class urn_test_taend extends urn_era_test;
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
                           i, 100.0 * plan[i].ratio, reader_list(ta_mask[i]),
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
        log.info($sformatf("TASPAN %s: mean %s bit, %.4f bit RMS, %.4f bit worst, %0d readings",
                           name[c], signed_text(ta_sum[c] / ta_n[c], 1'b1), $sqrt(ta_sq[c] / ta_n[c]), ta_max[c],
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
  // tasweep: erasure ends over rates, tap windows, readers and TA lengths
  // ===========================================================================

  // Each zone runs two clean sectors and then one sector per reader, TA
  // length and place where the TA ends (preamble bit 100, mark bit 10, or
  // the first data bit plus 0 to 2 beats), and on three readers three
  // sectors with two readers in overlapping TAs. A DC offset clips the
  // reader, and with ta_ovl_thr 2 and ta_hang 0 a clip of c beats gives a
  // TA of c + min(c, 15) - 3 beats, because the overload count saturates at
  // 15, so clips of 2, 4 and 16 beats give 1, 5 and 28 beats.
  //
  // The erased lanes are predicted from the readers' erasure flags at the
  // combiner input in the model, the live mask and the zone's fir_taps by
  // the rule of sections 7.3 and 7.4. They are checked against the model's
  // lane flags and, beat by beat, against the erasure bit on the port.
  //
  // Every data sample is compared with the 1 + D target on the written
  // bits. The bound of a zone comes from the model's output over its two
  // clean sectors, separately for samples of target 0 and +-2: the worst
  // deviation there plus three times its RMS. A sample in an unflagged beat
  // and a lane that every live reader feeds must lie within it, and a lane
  // fed by K of N readers within N / K times it.

  class urn_test_tasweep extends urn_era_test;
    localparam int  Zones     = 7;
    localparam int  Clean     = 2;  // clean sectors at the start of a zone
    localparam int  DataBits  = 320;
    localparam int  Gap       = 40;
    localparam real OfsLsb    = 150.0;
    localparam int  Lengths   = 3;
    localparam int  Places    = 3;
    localparam int  Far       = 1000;  // samples since an erasure, none yet
    localparam real BoundRms  = 3.0;

    // zones: rate, offset, fir_taps per reader and main tap, -1 for the
    // solver's presets on the window behind the analog low-pass
    real zone_rate[Zones] = '{0.40, 0.55, 0.70, 0.70, 0.85, 0.97, 0.97};
    real zone_offset[Zones] = '{-0.01, 0.01, -0.01, 0.01, 0.01, 0.01, -0.01};
    int  zone_taps[Zones][MaxReaders] = '{'{8, 8, 8}, '{16, 16, 16}, '{13, 13, 13},
                                          '{4, 31, 12}, '{11, 11, 11}, '{16, 16, 16},
                                          '{9, 9, 9}};
    int  zone_main[Zones] = '{4, 12, 13, 9, -1, -1, -1};
    int  clip_beats[Lengths] = '{2, 4, 16};
    string place_name[Places] = '{"pre", "mark", "data"};

    // per sector, in plan order
    int  zone_of[$];  // index into the zone arrays
    int  mask_of[$];  // readers clipped
    int  clip_of[$];
    int  place_of[$];
    int  rise_beat[$];
    int  ta_beats[$][MaxReaders];  // measured TA length, 0 for none
    int  ta_count[$][MaxReaders];  // TA episodes in the sector

    // lane flags of every sector from the sos beat: the rule's prediction
    // with its contributing and live counts
    int  window_last[MaxReaders];
    int  pred_first[$];
    bit  pred_flag[$];
    byte pred_k[$];
    byte pred_n[$];

    // bounds of each zone, target 0 and +-2
    real bound[Zones][2];
    real clean_worst[Zones][2];
    real clean_rms[Zones][2];

    // results
    int    beat_miss;
    int    model_miss;
    int    off_clean;
    int    off_erased;
    int    off_empty;
    int    checked_clean;
    int    checked_erased;
    int    missing_ta;
    real   worst_unflagged[Zones][2];
    real   worst_ratio;
    string table_rows[$];
    string cases[$];

    function new(urn_env env);
      super.new(env);
      sigma    = 0.5;
      data_len = DataBits;
      delay[0] = 0.0;
      delay[1] = 33.8;
      delay[2] = 16.9;
      covers.push_back("erased_beat");
    endfunction

    function int clamp_taps(int n);
      return n < 8 ? 8 : (n > 16 ? 16 : n);
    endfunction

    // -------------------------------------------------------------------------
    // Zones
    // -------------------------------------------------------------------------

    // readers on the centre track alone, and no analog low-pass below 85%
    function void centre_track(int z);
      if (zone_main[z] >= 0) begin
        urn_gen_set_filter(env.gen, 0, GEN_CTF_CUTOFF, GEN_CTF_CAP);
      end
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 1.0, 0.0);
      end
    endfunction

    // The solver's branches for the fixed 1 + D target, solved on the
    // window's own tap count and placed at its first tap
    function void window_presets(int zone, int preset_set, int taps, int first);
      real main_tap;
      void'(urn_gen_solve_fixed(env.gen, taps, 6000, target[1], target[2]));
      main_tap = real'(urn_prog_zone_value(zone, ZF_TARGET, 0));
      for (int r = 0; r < MaxReaders; r++) begin
        for (int t = 0; t < 16; t++) begin
          int c = 0;
          if (r < num_readers && t >= first && t < first + taps) begin
            c = int'($floor(128.0 * main_tap * urn_gen_solve_coef(env.gen, r, t - first) / fe_gain
                            + 0.5));
            c = c > 2047 ? 2047 : (c < -2048 ? -2048 : c);
          end
          urn_prog_preset(preset_set, r, t, c);
        end
      end
      decision_delay = urn_gen_solve_centre(env.gen) + first;
    endfunction

    // one tap at the zone's main tap in every branch
    function void main_tap_presets(int preset_set, int main_tap);
      for (int r = 0; r < MaxReaders; r++) begin
        for (int t = 0; t < 16; t++) begin
          urn_prog_preset(preset_set, r, t, t == main_tap && r < num_readers ? one_tap_coef : 0);
        end
      end
      decision_delay = main_tap;
    endfunction

    // Zone 0 and its preset set 0 are the bring-up's, and three sets are
    // left for seven zones, so each zone takes its set just before entry.
    task setup_zone(int z);
      int zone = 1 + z;
      int set = 1 + z % 3;
      ratio_nominal = zone_rate[z];
      offset        = zone_offset[z];
      make_channel(1502 + z);
      centre_track(z);
      program_ta_zone(zone, set, 2, TaOvlThr, 0,
                      zone_main[z] >= 0 ? bit_instant_level(1512 + z) : 0.0);
      for (int r = 0; r < num_readers; r++) begin
        urn_prog_zone_field(zone, ZF_FIR_TAPS, r, zone_taps[z][r]);
      end
      if (zone_main[z] >= 0) begin
        main_tap_presets(set, zone_main[z]);
      end else begin
        int n = clamp_taps(zone_taps[z][0]);
        window_presets(zone, set, n, 8 - n / 2);
      end
      urn_prog_zone_write(zone);
      urn_prog_preset_write(set);
      enter_zone(zone);
      clear_sticky();
    endtask

    // -------------------------------------------------------------------------
    // Sectors
    // -------------------------------------------------------------------------

    // last TA beat wanted for a place
    function int place_beat(int s, int place, int i);
      case (place)
        0: return bit_beat(s, SEC_PREAMBLE, 100);
        1: return bit_beat(s, SEC_SYNC, 10);
        default: return bit_beat(s, SEC_DATA) + i % 3;
      endcase
    endfunction

    // Clip reader r for c beats so that its TA ends on beat last. The clip
    // ends no earlier than four beats after the read gate rises, because the
    // sos beat restarts TA detection, so a long TA that would end in the
    // preamble of a fast zone starts with the sector and ends later.
    function void clip(int r, int last, int c);
      int c1 = last - ((c < 15 ? c : 15) - 2);
      c1 = c1 < rise_beat[$] + 4 ? rise_beat[$] + 4 : c1;
      urn_gen_add_offset(env.gen, r, c1 - c + 1, c1, OfsLsb);
    endfunction

    function void plan_sector(int z, int mask, int c, int place);
      int i = zone_of.size();
      int s = i == 0 ? add_sector(DataBits, OutDone) :
          add_sector_after(Gap, DataBits, OutDone, -1, i % 8);
      int last = place_beat(s, place, i);
      int k = 0;
      plan_one_tap();
      zone_of.push_back(z);
      mask_of.push_back(mask);
      clip_of.push_back(c);
      place_of.push_back(place);
      rise_beat.push_back(urn_gen_sector_beat(env.gen, s, SEC_RISE));
      ta_beats.push_back('{default: 0});
      ta_count.push_back('{default: 0});

      // the second reader of a pair ends two beats later, after a short TA
      for (int r = 0; r < num_readers; r++) begin
        if (((mask >> r) & 1) != 0) begin
          clip(r, last + 2 * k, k == 0 ? c : 4);
          k++;
        end
      end
    endfunction

    // TA episodes of every reader in sector j
    task note_ta(int j);
      int n0[MaxReaders];
      wait_beat(rise_beat[j] - 1);
      foreach (n0[r]) begin
        n0[r] = ta_rise[r].size();
      end
      wait_beat(sector_end_beat(gen_sector[j]) + 10);
      for (int r = 0; r < num_readers; r++) begin
        ta_count[j][r] = ta_rise[r].size() - n0[r];
        if (ta_count[j][r] > 0 && n0[r] < ta_fall[r].size()) begin
          ta_beats[j][r] = ta_fall[r][n0[r]] - ta_rise[r][n0[r]];
        end
      end
    endtask

    // The rule of section 7.3 on the model's combiner input: a reader's lane
    // is spoilt while its last erased sample lies at most L_r samples back.
    task predict();
      int since[MaxReaders];
      int sectors = 0;
      bit in_sector = 1'b0;
      foreach (since[r]) begin
        since[r] = Far;
      end
      forever begin
        longint v;
        int     n, mask, live;
        @(env.tick);
        v    = urn_model_probe(env.model, PROBE_COMB_IN);
        n    = int'(v & 15);
        mask = int'((v >> 12) & 7);
        live = $countones(mask);

        // sector start: zero history and the window of the sector's zone
        if (v[4]) begin
          int z = sectors < zone_of.size() ? zone_of[sectors] : 0;
          sectors++;
          in_sector = 1'b1;
          pred_first.push_back(pred_flag.size());
          for (int r = 0; r < MaxReaders; r++) begin
            int taps = clamp_taps(zone_taps[z][r]);
            window_last[r] = 8 - taps / 2 + taps - 1;
            since[r] = Far;
          end
        end else if (!v[5]) begin
          in_sector = 1'b0;
        end
        for (int k = 0; k < n; k++) begin
          int  clean = 0;
          bit  spoilt = 1'b0;
          for (int r = 0; r < num_readers; r++) begin
            since[r] = v[8+r] ? 0 : (since[r] < Far ? since[r] + 1 : Far);
            if (((mask >> r) & 1) != 0) begin
              if (since[r] <= window_last[r]) begin
                spoilt = 1'b1;
              end else begin
                clean++;
              end
            end
          end
          if (in_sector) begin
            pred_flag.push_back(spoilt);
            pred_k.push_back(byte'(clean));
            pred_n.push_back(byte'(live));
          end
        end
      end
    endtask

    virtual task run();
      fork
        watch_ta((1 << num_readers) - 1);
        predict();
        record_lanes();
      join_none
      bring_up(1501, 0);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};

      for (int z = 0; z < Zones; z++) begin
        int first = plan.size();
        setup_zone(z);
        for (int i = 0; i < Clean; i++) begin
          plan_sector(z, 0, 0, 0);
        end
        for (int place = 0; place < Places; place++) begin
          for (int l = 0; l < Lengths; l++) begin
            for (int r = 0; r < num_readers; r++) begin
              plan_sector(z, 1 << r, clip_beats[l], place);
            end
          end
          if (num_readers > 2) begin
            plan_sector(z, 7 & ~(1 << ((place + 2) % 3)), clip_beats[Lengths-1], place);
          end
        end
        for (int j = first; j < plan.size(); j++) begin
          note_ta(j);
        end
        run_sectors(100);
      end
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------

    // 1 + D of the written bits at the output scale, for data sample k
    function real level(int i, int k);
      urn_plan_t p = plan[i];
      longint    data_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      real       y = 0.0;
      for (int j = 0; j < 5; j++) begin
        if (j < urn_prog_zone_value(1 + zone_of[i], ZF_TARGET_LEN, 0)) begin
          y += urn_prog_zone_value(1 + zone_of[i], ZF_TARGET, j) *
              (urn_gen_bit(p.gen, data_bit + k - j) ? 1.0 : -1.0);
        end
      end
      return y / 16.0;
    endfunction

    function void clean_bounds();
      real sum[Zones][2];
      int  count[Zones][2];
      foreach (clean_worst[z, l]) begin
        clean_worst[z][l] = 0.0;
        sum[z][l]         = 0.0;
        count[z][l]       = 0;
      end
      for (int i = 0; i < plan.size(); i++) begin
        int q[$];
        int z = zone_of[i];
        if (mask_of[i] != 0) begin
          continue;
        end
        model_samples(i, q);
        foreach (q[k]) begin
          real y = level(i, k);
          real d = real'(q[k]) - y;
          int  l = y != 0.0;
          d = d < 0.0 ? -d : d;
          clean_worst[z][l] = d > clean_worst[z][l] ? d : clean_worst[z][l];
          sum[z][l] += d * d;
          count[z][l]++;
        end
      end
      foreach (bound[z, l]) begin
        clean_rms[z][l] = count[z][l] != 0 ? $sqrt(sum[z][l] / count[z][l]) : 0.0;
        bound[z][l]     = clean_worst[z][l] + BoundRms * clean_rms[z][l];
        if (count[z][l] < 100) begin
          log.error($sformatf("zone %0d: %0d clean samples of target %s for the bound", 1 + z,
                              count[z][l], l != 0 ? "+-2" : "0"), 1'b1);
        end
      end
    endfunction

    function void check_sector(int i);
      urn_sector_rec_t rec = env.sb.sectors[i];
      int    z = zone_of[i];
      int    d0 = rec.data_first - rec.first_sample;
      int    p0, pos = 0, beats_off = 0, lanes_off = 0, bad = 0, flagged = 0;
      int    last_flag = -1;
      real   worst_flag_free[2] = '{0.0, 0.0};
      real   worst_erased = 0.0;
      string note = "";
      string ta = "";
      int    missing_before = missing_ta;
      int    dump = -1;
      string dump_line = "";

      if (i >= pred_first.size() || i >= model_first.size()) begin
        log.error($sformatf("sector %0d: no lane flags recorded", i), 1'b1);
        return;
      end
      p0 = pred_first[i];
      if (p0 + rec.samples > pred_flag.size() || model_first[i] + rec.samples > model_flag.size()) begin
        log.error($sformatf("sector %0d: %0d samples on the stream, fewer lanes recorded", i,
                            rec.samples), 1'b1);
        return;
      end

      // lane flags against the model's, and every beat's erasure bit
      for (int k = 0; k < rec.samples; k++) begin
        if (pred_flag[p0+k] != model_flag[model_first[i]+k]) begin
          lanes_off++;
          if (lanes_off <= 3) begin
            note = {note, $sformatf(" lane %0d: rule %0d model %0d", k, pred_flag[p0+k],
                                    model_flag[model_first[i]+k])};
          end
        end
        if (pred_flag[p0+k]) begin
          flagged++;
          last_flag = k - d0;
        end
      end
      for (int b = 0; b < rec.beats; b++) begin
        urn_beat_t beat = env.sb.beat_q[rec.first_beat+b];
        int        n = $countones(beat.tkeep);
        bit        want = 1'b0;
        for (int k = pos; k < pos + n; k++) begin
          want |= pred_flag[p0+k];
        end
        if (beat.tuser[2] != want) begin
          beats_off++;
          if (beats_off <= 3) begin
            note = {note, $sformatf(" beat %0d (samples %0d-%0d): erasure %0d, rule %0d", b,
                                    pos, pos + n - 1, beat.tuser[2], want)};
          end
        end
        pos += n;
      end
      model_miss += lanes_off;
      beat_miss += beats_off;

      // data samples against the target's level; +URN_TASWEEP_DUMP=i shows
      // those of sector i
      void'($value$plusargs("URN_TASWEEP_DUMP=%d", dump));
      if (rec.sync_found) begin
        pos = 0;
        for (int b = 0; b < rec.beats; b++) begin
          urn_beat_t beat = env.sb.beat_q[rec.first_beat+b];
          int        n = $countones(beat.tkeep);
          for (int k = pos; k < pos + n; k++) begin
            int  m = k - d0;
            int  o = int'(signed'(env.sb.sample_q[rec.first_sample+k]));
            int  kk = pred_k[p0+k], nn = pred_n[p0+k];
            real y, dev, lim;
            int  l;
            if (m < 0 || m >= rec.data_samples) begin
              continue;
            end
            y   = level(i, m);
            l   = y != 0.0;
            dev = real'(o) - y;
            dev = dev < 0.0 ? -dev : dev;
            if (kk == 0) begin
              if (o != 0) begin
                off_empty++;
                bad++;
              end
              continue;
            end
            lim = bound[z][l] * nn / kk;
            if (!beat.tuser[2] || kk == nn) begin
              checked_clean++;
              worst_flag_free[l] = dev > worst_flag_free[l] ? dev : worst_flag_free[l];
              if (!beat.tuser[2]) begin
                worst_unflagged[z][l] = dev > worst_unflagged[z][l] ? dev : worst_unflagged[z][l];
              end
            end else begin
              checked_erased++;
              worst_erased = dev > worst_erased ? dev : worst_erased;
              worst_ratio = dev / lim > worst_ratio ? dev / lim : worst_ratio;
            end
            if (dump == i) begin
              dump_line = {dump_line, $sformatf(" %0d%s:%0d/%.0f", m, beat.tuser[2] ? "e" : "", o, y)};
            end
            if (dev > lim) begin
              bad++;
              if (kk == nn) begin
                off_clean++;
              end else begin
                off_erased++;
              end
              cases.push_back($sformatf(
                              "sector %0d zone %0d %.0f%%%s%% taps %0d/%0d/%0d readers %b clip %0d end %s: data sample %0d%s K %0d of %0d, %0d against %.1f (bound %.1f)",
                              i, 1 + z, 100.0 * zone_rate[z], signed_text(100.0 * zone_offset[z], 1'b0),
                              zone_taps[z][0], zone_taps[z][1], zone_taps[z][2], mask_of[i],
                              clip_of[i], place_name[place_of[i]], m,
                              beat.tuser[2] ? " flagged," : " unflagged,", kk, nn, o, y, lim));
            end
          end
          pos += n;
        end
      end else begin
        log.error($sformatf("sector %0d: no sync", i), 1'b1);
      end

      if (dump == i) begin
        log.info($sformatf("TASWEEP sector %0d data samples (e flagged beat, got/expected):%s", i,
                           dump_line));
      end

      // the TA that the sector was built for
      for (int r = 0; r < num_readers; r++) begin
        bit want = ((mask_of[i] >> r) & 1) != 0;
        ta = {ta, $sformatf(" %3d", ta_beats[i][r])};
        if (ta_count[i][r] != int'(want)) begin
          missing_ta++;
          note = {note, $sformatf(" reader %0d in TA %0d times", r, ta_count[i][r])};
        end
      end
      if (lanes_off != 0 || beats_off != 0 || missing_ta != missing_before) begin
        log.error($sformatf("sector %0d: %0d lanes differ from the model's flags, %0d beats from the rule:%s",
                            i, lanes_off, beats_off, note), 1'b1);
      end
      table_rows.push_back($sformatf(
                           "TASWEEP  %6d  %4d  %3.0f%%%2s  %2d %2d %2d  %4b  %4d  %4s %s  %5d  %5d  %5.1f %5.1f  %6.1f  %4d",
                           i, 1 + z, 100.0 * zone_rate[z], signed_text(100.0 * zone_offset[z], 1'b0),
                           zone_taps[z][0], zone_taps[z][1], num_readers > 2 ? zone_taps[z][2] : 0,
                           mask_of[i], clip_of[i], place_name[place_of[i]], ta, flagged,
                           last_flag, worst_flag_free[0], worst_flag_free[1], worst_erased, bad));
    endfunction

    // The table gives per sector the zone, rate, fir_taps, readers clipped,
    // clip beats, where the TA ends and the measured TA beats per reader,
    // the flagged lanes and the last one from the first data sample, the
    // worst deviation of samples fed by every reader or unflagged, the worst
    // of erased lanes, and the samples off their bound.
    virtual function void finish();
      super.finish();
      foreach (worst_unflagged[z, l]) begin
        worst_unflagged[z][l] = 0.0;
      end
      clean_bounds();
      for (int i = 0; i < env.sb.sectors.size() && i < plan.size(); i++) begin
        check_sector(i);
      end
      $display("TASWEEP  urn_tdmr%0d, data samples against 1 + D of the written bits, output LSB",
               num_readers);
      $display("TASWEEP  zone  rate      fir_taps  clean worst   clean RMS    bound        worst unflagged");
      $display("TASWEEP                                0     +-2    0    +-2     0     +-2     0     +-2");
      for (int z = 0; z < Zones; z++) begin
        $display("TASWEEP  %4d  %3.0f%%%2s  %2d %2d %2d  %5.1f %5.1f  %4.1f %4.1f  %5.1f %5.1f  %5.1f %5.1f",
                 1 + z, 100.0 * zone_rate[z], signed_text(100.0 * zone_offset[z], 1'b0), zone_taps[z][0],
                 zone_taps[z][1], num_readers > 2 ? zone_taps[z][2] : 0, clean_worst[z][0],
                 clean_worst[z][1], clean_rms[z][0], clean_rms[z][1], bound[z][0], bound[z][1],
                 worst_unflagged[z][0], worst_unflagged[z][1]);
      end
      $display("TASWEEP  sector  zone  rate      fir_taps  clip  clip  end   TA beats     flagged  last  worst clean  worst    off");
      $display("TASWEEP                                   mask  beats       per reader   lanes   flag    0    +-2   erased");
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
      foreach (cases[i]) begin
        $display("TASWEEP  off: %s", cases[i]);
      end
      log.info($sformatf("TASWEEP %0d samples fed by every reader or unflagged and %0d erased checked: %0d and %0d off their bound, %0d empty lanes not zero; erased worst at %.2f of its bound",
                         checked_clean, checked_erased, off_clean, off_erased, off_empty,
                         worst_ratio));
      log.info($sformatf("TASWEEP lane flags: %0d differ from the model's, %0d beats from the rule; %0d TAs not as built",
                         model_miss, beat_miss, missing_ta));
      if (checked_clean == 0 || checked_erased == 0) begin
        log.error("no erased or no clean data sample was checked", 1'b1);
      end
      if (off_clean + off_erased + off_empty != 0) begin
        log.error($sformatf("%0d data samples off the target's level", off_clean + off_erased +
                            off_empty), 1'b1);
      end
      if (missing_ta != 0) begin
        log.error($sformatf("%0d TA episodes differ from the plan", missing_ta), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // tablock: readers overloaded in turn up to the data start, and the
  // own-track figures and load flags of the sectors after them
  // ===========================================================================

  // After the zone's clean first sector every sector clips one set of readers
  // from beat 14 after its sos beat to the beat of the first mark bit, the
  // beat of the first data bit or a few beats later. The tracker's first data
  // blocks after such an erasure keep few contributing lanes (section 6.10.4).
  // Every reader is on the centre track alone at one noise level, so the
  // readers are of equal quality. Every reader must therefore be qualified at
  // every sector start after the first (section 6.10.9), and no sector may
  // raise PERIOD_HELD or PHASE_UNQUAL, because a clean reader is always live
  // (sections 6.6 and 6.6.1). The data are judged by the level checks of
  // taend as well as by the written-bit checks of every test.

  class urn_test_tablock extends urn_test_taend;
    localparam int Zone    = 1;
    localparam int Erased  = 14;  // sectors after the clean first one
    localparam int Home    = 0;
    localparam int MarkEnd = -1;
    localparam int Flags   = (1 << PeriodHeldBit) | (1 << PhaseUnqualBit);

    // last offset beat of each erased sector, in beats after the one that
    // carries the first data bit, or MarkEnd for the first mark bit's beat
    int    end_after[Erased] = '{0, 0, 0, 0, MarkEnd, MarkEnd, 1, 1, 0, 0, 3, 3, 0, 0};

    // results
    int    flagged;
    int    unqualified;
    real   least_ratio = 1.0;
    string block_rows[$];

    function new(urn_env env);
      super.new(env);
      delay[1] = 34.75;
    endfunction

    // readers clipped in erased sector j, alternating between two sets
    function int clip_set(int j);
      if (num_readers > 2) begin
        return (j & 1) == 0 ? 6 : 1;
      end
      return (j & 1) == 0 ? 1 : 2;
    endfunction

    function int last_offset_beat(int s, int j);
      return end_after[j] == MarkEnd ? bit_beat(s, SEC_SYNC) : bit_beat(s, SEC_DATA) + end_after[j];
    endfunction

    // The model's qualification shows the figures of three cycles before,
    // so the figures are read again until they have stood still that long.
    task read_steady(output longint fig[MaxReaders], output longint w[MaxReaders], output int bits);
      longint fig_was[MaxReaders], w_was[MaxReaders];
      bit     still;
      bits = read_figures(fig_was, w_was);
      do begin
        wait_cycles(3);
        bits  = read_figures(fig, w);
        still = 1'b1;
        for (int r = 0; r < MaxReaders; r++) begin
          still &= fig[r] == fig_was[r] && w[r] == w_was[r];
          fig_was[r] = fig[r];
          w_was[r]   = w[r];
        end
      end while (!still);
    endtask

    virtual task run();
      int          all = (1 << num_readers) - 1;
      int          s[$];
      int          ta_total[MaxReaders] = '{default: 0};
      logic [31:0] v;
      fork
        watch_ta(all);
      join_none
      bring_up(1701, 0);

      // equal one-tap presets on a 1 + D target
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};
      make_channel(1702);
      decision_delay = OneTap;
      one_plus_d(env.gen);
      program_ta_zone(Zone, Zone, 2, TaOvlThr, TaHang, bit_instant_level(1712));
      enter_zone(Zone);
      clear_sticky();

      // The first four sectors keep their bits in place, and the later ones
      // move them by one more bit each, so their erasures end at other lane
      // phases.
      for (int k = 0; k <= Erased; k++) begin
        int sector = k == 0 ? add_sector(DataBits, OutDone) :
            add_sector_after(Gap, DataBits, OutDone, -1, k < 4 ? 0 : k);
        int rise = urn_gen_sector_beat(env.gen, sector, SEC_RISE);
        int mask = k == 0 ? 0 : clip_set(k - 1);
        int last = k == 0 ? rise - 1 : last_offset_beat(sector, k - 1);
        plan_one_tap();
        s.push_back(sector);
        zone_of.push_back(Zone);
        preset_of.push_back(Zone);
        ta_mask.push_back(mask);
        ofs_last.push_back(last - rise);
        rise_beat.push_back(rise);
        data_beat.push_back(bit_beat(sector, SEC_DATA));
        ta_first.push_back('{default: -1});
        ta_end.push_back('{default: -1});
        for (int r = 0; r < num_readers; r++) begin
          if (((mask >> r) & 1) != 0) begin
            urn_gen_add_offset(env.gen, r, rise + OfsFirst, last, OfsLsb);
            ta_total[r]++;
          end
        end
      end

      for (int k = 0; k <= Erased; k++) begin
        longint fig[MaxReaders], w[MaxReaders];
        int     bits, known, qual;
        int     n0[MaxReaders];
        real    least = 1.0;
        string  place = k == 0 ? "-" : end_after[k-1] == MarkEnd ? "mark" :
            $sformatf("data+%0d", end_after[k-1]);

        // figures as the sector's acquisition will take them
        wait_beat(rise_beat[k] - 8);
        foreach (n0[r]) begin
          n0[r] = ta_rise[r].size();
        end
        read_steady(fig, w, bits);
        known = (bits >> 8) & all;
        qual  = quality_level(fig, w, known, QualThr, QualShift);
        if ((bits & all) != qual) begin
          string raw = "";
          for (int r = 0; r < num_readers; r++) begin
            raw = {raw, $sformatf(" %0d/%0d", fig[r], w[r])};
          end
          log.error($sformatf("sector %0d: qualified %0b in the model, %0b by section 6.10.9 from its figures Q/W%s",
                              k, bits & all, qual, raw));
        end
        for (int r = 0; r < num_readers; r++) begin
          for (int o = 0; o < num_readers; o++) begin
            if (((known >> r) & 1) != 0 && ((known >> o) & 1) != 0 && fig[o] * w[r] != 0) begin
              real share = (real'(fig[r]) / real'(w[r])) / (real'(fig[o]) / real'(w[o]));
              least = share < least ? share : least;
            end
          end
        end
        least_ratio = least < least_ratio ? least : least_ratio;

        // every reader of equal quality qualified from the second start on
        if (k > 0 && known != all) begin
          log.error($sformatf("sector %0d: figures known %0b at the start, expected %0b", k, known,
                              all), 1'b1);
        end else if (k > 0 && qual != all) begin
          unqualified++;
          log.error($sformatf("sector %0d: readers %0b qualified at the start with figures%s, expected %0b",
                              k, qual, figure_text(fig, w, known), all), 1'b1);
        end

        wait_beat(bit_beat(s[k], SEC_END, -160));
        check_anchor($sformatf("sector %0d near its end", k), Home);

        // events of the sector, then cleared for the next
        wait_beat(sector_end_beat(s[k]) + 16);
        rd("STICKY", 0, v);
        if ((v & Flags) != 0) begin
          flagged++;
          log.error($sformatf("sector %0d (readers %s clipped to the %s): STICKY %08h, PERIOD_HELD %0b and PHASE_UNQUAL %0b, expected clear",
                              k, reader_list(ta_mask[k]), place, v, v[PeriodHeldBit],
                              v[PhaseUnqualBit]), 1'b1);
        end
        if ((v & bit_of(EV_NO_SYNC)) != 0) begin
          log.error($sformatf("sector %0d: STICKY %08h, NO_SYNC set", k, v));
        end
        for (int r = 0; r < num_readers; r++) begin
          if (((v & bit_of(EV_TA, r)) != 0) != (((ta_mask[k] >> r) & 1) != 0)) begin
            log.error($sformatf("sector %0d: STICKY %08h, TA[%0d] %s expected", k, v, r,
                                ((ta_mask[k] >> r) & 1) != 0 ? "set" : "clear"));
          end
        end
        clear_sticky();
        note_ta(k, n0);
        block_rows.push_back($sformatf("TABLOCK  %6d  %5s  %7s  %-22s  %9s  %5.3f  %11d  %12d",
                                       k, reader_list(ta_mask[k]), place,
                                       figure_text(fig, w, known), $sformatf("%0b", qual), least,
                                       v[PeriodHeldBit], v[PhaseUnqualBit]));
      end
      run_sectors(100);
      drain();

      // one TA start per clipped sector
      for (int r = 0; r < num_readers; r++) begin
        rd("TA_COUNT", r, v);
        if (int'(v) != ta_total[r]) begin
          log.error($sformatf("TA_COUNT%0d %0d, expected %0d", r, v, ta_total[r]));
        end
      end
    endtask

    // The table gives, per sector, the readers clipped and where their
    // offset ends, the figure ratios Q_r / W_r and the readers qualified at
    // the sector start, the least ratio of one figure to another there, and
    // the load flags of the sector.
    virtual function void finish();
      super.finish();
      $display("TABLOCK  urn_tdmr%0d, figures at each sector start and load flags", num_readers);
      $display("TABLOCK  sector  in TA  ends at  figures (reader:Q/W)      qualified  least  PERIOD_HELD  PHASE_UNQUAL");
      foreach (block_rows[i]) begin
        $display("%s", block_rows[i]);
      end
      log.info($sformatf("TABLOCK %0d of %0d sectors with PERIOD_HELD or PHASE_UNQUAL, %0d starts with a reader unqualified, least ratio of two figures %.3f",
                         flagged, Erased + 1, unqualified, least_ratio));
    endfunction
  endclass

  // ===========================================================================
  // tashare: an asperity over the mark with unequal branch shares
  // ===========================================================================

  // Every branch is one tap on tap 8 at the maximum-ratio share of its
  // reader's noise, so reader 0 carries 0.80 of the level. After two clean
  // sectors, an offset clips reader 0, reader 1, reader 2 or readers 1 and 2
  // together from four beats before the beat of the first mark bit to the
  // beat of the first data bit. An erased lane that live readers still feed
  // is scaled to the target's level (section 7.3) and decided against the
  // target's levels (section 9.5), so every sector must find its mark and
  // deliver the written bits.
  //
  // The level is judged on the model's stream and its lane flags. Each
  // sample takes its written bit from the model's NCO instants, as in the
  // no-loss count, with the sector's mean phase taken from LevelLead bits
  // before the mark. The least-squares level of the erased lanes at a
  // nonzero target over that of the clean lanes from the same bits on must
  // lie within LevelTol of 1, and every such erased sample must lie within
  // SampleTol of the clean level from its own level.

  class urn_test_tashare extends urn_era_test;
    localparam int  Clean     = 2;
    localparam int  Rounds    = 3;
    localparam int  DataBits  = 600;
    localparam int  Gap       = 40;
    localparam int  CoefMu    = 9;
    localparam int  OfsLead   = 4;  // offset beats before the beat of the first mark bit
    localparam real OfsLsb    = 56.0;
    localparam real WeakSigma = 1.5;
    localparam real LevelTol  = 0.10;
    localparam real SampleTol = 0.5;
    localparam int  LevelLead = 64;
    localparam int  MinLanes  = 8;

    real strong_sigma;
    int  share_coef[MaxReaders];
    int  cases[$];  // readers clipped in turn after the clean sectors

    // per sector, in plan order
    int  mask_of[$];
    int  rise_beat[$];
    int  mark_beat[$];
    int  mark_end_beat[$];
    int  data_beat[$];
    int  ta_count[$][MaxReaders];
    int  ta_first[$][MaxReaders];
    int  ta_last[$][MaxReaders];
    int  clip_gaps[$][MaxReaders];
    logic [31:0] sticky_of[$];

    // results
    int    sectors_off;
    int    level_off;
    int    samples_off;
    string table_rows[$];

    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.508;
      offset        = -0.0045;
      preamble_len  = 176;
      data_len      = DataBits;
      sigma         = WeakSigma;
      delay[0]      = 0.0;
      delay[1]      = 15.75;
      delay[2]      = 14.42;
      strong_sigma  = num_readers > 2 ? 0.53 : 0.75;
      cases         = num_readers > 2 ? '{1, 2, 4, 6} : '{1, 2};
      covers.push_back("erased_beat");
    endfunction

    // One tap on tap 8 per branch, whose sum N x one_tap_coef puts the
    // output on the target's level, split at the maximum-ratio shares of
    // the readers' noise (0.80 and 0.10 or 0.20)
    function void share_presets(int preset_set);
      real inverse[MaxReaders];
      real total = 0.0;
      for (int r = 0; r < num_readers; r++) begin
        real s = r == 0 ? strong_sigma : WeakSigma;
        inverse[r] = 1.0 / (s * s);
        total += inverse[r];
      end
      for (int r = 0; r < MaxReaders; r++) begin
        share_coef[r] = r < num_readers ?
            int'($floor(num_readers * one_tap_coef * inverse[r] / total + 0.5)) : 0;
        for (int t = 0; t < 16; t++) begin
          urn_prog_preset(preset_set, r, t, t == OneTap ? share_coef[r] : 0);
        end
      end
      urn_prog_preset_write(preset_set);
      notes.push_back($sformatf("reader 0 at %.2f LSB, the others at %.2f LSB, share of reader 0 %.3f, presets %0d %0d %0d",
                                strong_sigma, WeakSigma, inverse[0] / total, share_coef[0],
                                share_coef[1], share_coef[2]));
    endfunction

    function void plan_sector(int i);
      int s = i == 0 ? add_sector(DataBits, OutDone) :
          add_sector_after(Gap, DataBits, OutDone, -1, i % 8);
      int mask = i < Clean ? 0 : cases[(i - Clean) % cases.size()];
      plan_one_tap();
      mask_of.push_back(mask);
      rise_beat.push_back(urn_gen_sector_beat(env.gen, s, SEC_RISE));
      mark_beat.push_back(bit_beat(s, SEC_SYNC));
      mark_end_beat.push_back(bit_beat(s, SEC_SYNC, sync_len - 1));
      data_beat.push_back(bit_beat(s, SEC_DATA));
      ta_count.push_back('{default: 0});
      ta_first.push_back('{default: -1});
      ta_last.push_back('{default: -1});
      clip_gaps.push_back('{default: 0});
      for (int r = 0; r < num_readers; r++) begin
        if (((mask >> r) & 1) != 0) begin
          urn_gen_add_offset(env.gen, r, mark_beat[i] - OfsLead, data_beat[i], OfsLsb);
        end
      end
    endfunction

    // TA episodes and clipped beats of sector i, then its events
    task watch_sector(int i);
      int          n0[MaxReaders];
      logic [31:0] v;
      wait_beat(rise_beat[i] - 1);
      foreach (n0[r]) begin
        n0[r] = ta_rise[r].size();
      end
      wait_beat(sector_end_beat(gen_sector[i]) + 10);
      for (int r = 0; r < num_readers; r++) begin
        ta_count[i][r] = ta_rise[r].size() - n0[r];
        if (ta_count[i][r] > 0) begin
          ta_first[i][r] = ta_rise[r][n0[r]];
          ta_last[i][r]  = n0[r] < ta_fall[r].size() ? ta_fall[r][n0[r]] - 1 : -1;
        end
        if (((mask_of[i] >> r) & 1) != 0) begin
          for (int b = mark_beat[i] - OfsLead; b <= data_beat[i]; b++) begin
            clip_gaps[i][r] += !clipped[r].exists(b);
          end
        end
      end

      // the block's STICKY is compared with the model's on the read
      wait_beat(sector_end_beat(gen_sector[i]) + 16);
      rd("STICKY", 0, v);
      sticky_of.push_back(v);
      clear_sticky();
    endtask

    virtual task run();
      int sectors = Clean + Rounds * cases.size();
      fork
        watch_ta((1 << num_readers) - 1);
        record_lanes();
      join_none
      bring_up(1601, 0);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};

      // centre-track erf channel, target frozen, coefficients adapting
      make_channel(1602);
      one_plus_d(env.gen);
      urn_gen_set_reader_noise(env.gen, 0, strong_sigma / WeakSigma);
      program_ta_zone(1, 1, 2, TaOvlThr, TaHang, bit_instant_level(1612));
      share_presets(1);
      urn_prog_zone_field(1, ZF_COEF_MU, 0, CoefMu);
      urn_prog_zone_write(1);
      urn_prog_ctrl(1, FREEZE_TARGET, 8);
      enter_zone(1);
      clear_sticky();

      for (int i = 0; i < sectors; i++) begin
        plan_sector(i);
      end
      for (int i = 0; i < sectors; i++) begin
        watch_sector(i);
      end
      run_sectors(100);
      drain();
    endtask

    // -------------------------------------------------------------------------
    // Checks
    // -------------------------------------------------------------------------

    function string readers_text(int mask);
      string t = "";
      for (int r = 0; r < num_readers; r++) begin
        if (((mask >> r) & 1) != 0) begin
          t = {t, t == "" ? "" : ",", $sformatf("%0d", r)};
        end
      end
      return t == "" ? "-" : t;
    endfunction

    // the TAs and events that sector i was built for
    function string check_events(int i);
      string note = "";
      bit    no_sync = (sticky_of[i] & urn_prog_event_mask(EV_NO_SYNC, 0)) != 0;
      if (no_sync) begin
        note = {note, " NO_SYNC"};
      end
      for (int r = 0; r < num_readers; r++) begin
        bit want = ((mask_of[i] >> r) & 1) != 0;
        bit ta = (sticky_of[i] & urn_prog_event_mask(EV_TA, r)) != 0;
        if (ta_count[i][r] != int'(want) || ta != want) begin
          note = {note, $sformatf(" reader %0d in TA %0d times, TA event %0b", r, ta_count[i][r],
                                  ta)};
        end
        if (want && (clip_gaps[i][r] != 0 || ta_first[i][r] > mark_beat[i] ||
                     ta_last[i][r] < mark_end_beat[i])) begin
          note = {note, $sformatf(" reader %0d: %0d offset beats without overload, TA on beats %0d to %0d, mark on %0d to %0d",
                                  r, clip_gaps[i][r], ta_first[i][r], ta_last[i][r],
                                  mark_beat[i], mark_end_beat[i])};
        end
      end
      return note;
    endfunction

    // Level of the erased lanes of sector i against the clean lanes, on the
    // model's stream: clean and erased levels, samples counted and off
    function void check_level(int i, output real clean_level, output real erased_level,
                              output int clean_n, output int erased_n, output int empty_n,
                              output int off, output real worst);
      urn_plan_t p = plan[i];
      int        q[$];
      real       pos[$];
      int        taps[2];
      real       t0 = urn_gen_instant(p.gen, 0);
      real       baud = 1.0 / p.ratio;
      longint    mark = urn_gen_sector_bit(p.gen, p.sector, SEC_SYNC);
      real       from = urn_gen_instant(p.gen, mark - LevelLead);
      real       sum_c = 0.0, sum_s = 0.0, theta;
      real       cy = 0.0, cyy = 0.0, ey = 0.0, eyy = 0.0;
      real       erased_y[$], erased_q[$];
      int        f0;
      string     dump = "";
      int        dump_sector = -1;
      clean_level  = 0.0;
      erased_level = 0.0;
      clean_n      = 0;
      erased_n     = 0;
      empty_n      = 0;
      off          = 0;
      worst        = 0.0;
      model_samples(i, q, 1'b0);
      if (i >= model_first.size() || model_first[i] + q.size() > model_flag.size()) begin
        log.error($sformatf("sector %0d: %0d samples on the model's stream, fewer lane flags", i,
                            q.size()), 1'b1);
        return;
      end
      if (!sector_instants(i, pos) || pos.size() < q.size()) begin
        log.error($sformatf("sector %0d: no NCO instants for its %0d samples", i, q.size()), 1'b1);
        return;
      end
      f0 = model_first[i];
      foreach (taps[j]) begin
        taps[j] = urn_prog_zone_value(p.zone, ZF_TARGET, j);
      end

      // mean phase of the instants from LevelLead bits before the mark
      foreach (q[k]) begin
        if (pos[k] >= from) begin
          real a = 2.0 * 3.14159265358979 * (pos[k] - t0) / baud;
          sum_c += $cos(a);
          sum_s += $sin(a);
        end
      end
      theta = $atan2(sum_s, sum_c) / (2.0 * 3.14159265358979) * baud;

      // +URN_TASHARE_DUMP=i shows the samples of sector i from there
      void'($value$plusargs("URN_TASHARE_DUMP=%d", dump_sector));
      foreach (q[k]) begin
        longint m = longint'($floor((pos[k] - theta - t0) / baud + 0.5)) - p.centre;
        real    y;
        if (m < mark - LevelLead) begin
          continue;
        end
        y = (taps[0] * (urn_gen_bit(p.gen, m) ? 1.0 : -1.0) +
             taps[1] * (urn_gen_bit(p.gen, m - 1) ? 1.0 : -1.0)) / 16.0;
        if (dump_sector == i) begin
          dump = {dump, $sformatf(" %0d%s:%0d/%.0f", k, model_empty[f0+k] ? "z" :
                                  model_flag[f0+k] ? "e" : "", q[k], y)};
        end
        if (model_empty[f0+k]) begin
          empty_n++;
        end else if (y == 0.0) begin
          continue;
        end else if (model_flag[f0+k]) begin
          erased_n++;
          ey += q[k] * y;
          eyy += y * y;
          erased_y.push_back(y);
          erased_q.push_back(q[k]);
        end else begin
          clean_n++;
          cy += q[k] * y;
          cyy += y * y;
        end
      end
      if (dump_sector == i) begin
        log.info($sformatf("TASHARE sector %0d samples from mark bit -%0d (e erased, z empty, got/target):%s",
                           i, LevelLead, dump));
      end
      clean_level  = cyy > 0.0 ? cy / cyy : 0.0;
      erased_level = eyy > 0.0 ? ey / eyy : 0.0;
      foreach (erased_q[k]) begin
        real d = (erased_q[k] - clean_level * erased_y[k]) / (clean_level * erased_y[k]);
        d = d < 0.0 ? -d : d;
        worst = d > worst ? d : worst;
        off += d > SampleTol;
      end
    endfunction

    // The table gives per sector the readers clipped, the TA beats of each
    // reader against the mark's, sync and NO_SYNC, the lanes counted from
    // LevelLead bits before the mark, the clean lanes' level against the
    // target's, the erased lanes' level against the clean lanes', the worst
    // erased sample from its level as a fraction of the clean level, and the
    // data against the written bits.
    virtual function void finish();
      int n = plan.size();
      super.finish();
      for (int i = 0; i < n; i++) begin
        real   clean_level, erased_level, worst, ratio_e = 0.0, mse = 999.0, gain;
        int    clean_n, erased_n, empty_n, off, lag, count = 0;
        bit    found = i < env.sb.sectors.size() && env.sb.sectors[i].sync_found;
        string note = i < sticky_of.size() ? check_events(i) : " no STICKY read";
        string ta = "";
        check_level(i, clean_level, erased_level, clean_n, erased_n, empty_n, off, worst);
        if (clean_level > 0.0) begin
          ratio_e = erased_level / clean_level;
        end
        if (found) begin
          urn_sector_rec_t rec = env.sb.sectors[i];
          mse = sector_mse(i, rec.data_first - rec.first_sample, lag, count, gain);
        end
        for (int r = 0; r < num_readers; r++) begin
          ta = {ta, ta_count[i][r] == 0 ? "        -" :
                $sformatf(" %4s/%-4s", signed_text(ta_first[i][r] - mark_beat[i], 1'b0),
                          signed_text(ta_last[i][r] - mark_end_beat[i], 1'b0))};
        end
        if (note != "") begin
          sectors_off++;
          log.error($sformatf("sector %0d, clipped readers %s:%s", i, readers_text(mask_of[i]),
                              note), 1'b1);
        end
        if (clean_n < MinLanes || clean_level < 0.5) begin
          log.error($sformatf("sector %0d: %0d clean lanes at level %.3f of the target's, so the written bits do not fit",
                              i, clean_n, clean_level), 1'b1);
        end
        if (mask_of[i] == 0 && erased_n + empty_n != 0) begin
          log.error($sformatf("sector %0d: %0d erased lanes in a clean sector", i,
                              erased_n + empty_n), 1'b1);
        end
        if (mask_of[i] != 0) begin
          if (erased_n < MinLanes) begin
            log.error($sformatf("sector %0d: %0d erased lanes at a nonzero target", i, erased_n),
                      1'b1);
          end else if (ratio_e < 1.0 - LevelTol || ratio_e > 1.0 + LevelTol) begin
            level_off++;
            log.error($sformatf("sector %0d, clipped readers %s: erased lanes at %.3f of the clean lanes' level, limit 1 +- %.2f",
                                i, readers_text(mask_of[i]), ratio_e, LevelTol), 1'b1);
          end
          if (off != 0) begin
            samples_off += off;
            log.error($sformatf("sector %0d: %0d of %0d erased samples more than %.2f of the clean level from their own, worst %.3f",
                                i, off, erased_n, SampleTol, worst), 1'b1);
          end
        end
        table_rows.push_back($sformatf(
                             "TASHARE  %6d  %7s %s  %4s  %7s  %5d  %6d  %5d  %5.3f  %6.3f  %5.3f  %7s",
                             i, readers_text(mask_of[i]), ta, found ? "yes" : "no",
                             i < sticky_of.size() ? ((sticky_of[i] & urn_prog_event_mask(
                             EV_NO_SYNC, 0)) != 0 ? "set" : "clear") : "-", clean_n, erased_n,
                             empty_n, clean_level, ratio_e, worst,
                             count != 0 ? $sformatf("%.2f", mse) : "-"));
      end
      $display("TASHARE  urn_tdmr%0d, presets %0d %0d %0d, levels on the model's stream from mark bit -%0d",
               num_readers, share_coef[0], share_coef[1], share_coef[2], LevelLead);
      $display("TASHARE  sector  clipped  TA from mark first / to mark last   sync  NO_SYNC  clean  erased  empty  clean  erased  worst  data");
      $display("TASHARE                   (beats, per reader)                                lanes  lanes   lanes  level  level   erased  dB");
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
      log.info($sformatf("TASHARE %0d sectors off their TAs or events, %0d with erased lanes off the level, %0d erased samples off",
                         sectors_off, level_off, samples_off));
    endfunction
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_era_test_create(string name, urn_env env);
    urn_test_taend   t_taend;
    urn_test_tasweep t_tasweep;
    urn_test_taspan  t_taspan;
    urn_test_tablock t_tablock;
    urn_test_tashare t_tashare;
    case (name)
      "taend": begin
        t_taend = new(env);
        return t_taend;
      end
      "tasweep": begin
        t_tasweep = new(env);
        return t_tasweep;
      end
      "taspan": begin
        t_taspan = new(env);
        return t_taspan;
      end
      "tablock": begin
        t_tablock = new(env);
        return t_tablock;
      end
      "tashare": begin
        t_tashare = new(env);
        return t_tashare;
      end
      default: return null;
    endcase
  endfunction

endpackage
