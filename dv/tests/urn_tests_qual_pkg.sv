// =============================================================================
// urn_tests_qual_pkg.sv
// Reader qualification, offset clamp and correlator tests
// =============================================================================

package urn_tests_qual_pkg;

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

  // ===========================================================================
  // Base: the acquisition flags of one sector
  // ===========================================================================

  class urn_qual_test extends urn_rel_test;
    localparam int LoadFlags = (1 << PeriodHeldBit) | (1 << PhaseUnqualBit);

    int flagged;

    function new(urn_env env);
      super.new(env);
    endfunction

    // PERIOD_HELD and PHASE_UNQUAL of a sector must both stay clear. Only
    // those two bits are cleared afterwards, so DEAD keeps its reader masked.
    task check_load_flags(string where);
      logic [31:0] v;
      longint fig[MaxReaders], w[MaxReaders];
      int bits = read_figures(fig, w);
      int all = (1 << num_readers) - 1;
      rd("STICKY", 0, v);
      notes.push_back($sformatf("%s: STICKY %08h, figures%s, qualified %0b", where, v,
                                figure_text(fig, w, (bits >> 8) & all), bits & all));
      if ((v & LoadFlags) != 0) begin
        flagged++;
        log.error($sformatf("%s: STICKY %08h, PERIOD_HELD %0b and PHASE_UNQUAL %0b, expected clear",
                            where, v, v[PeriodHeldBit], v[PhaseUnqualBit]), 1'b1);
      end
      wr("STICKY", 0, LoadFlags);
    endtask
  endclass

  // ===========================================================================
  // deadqual: the cleanest reader dies mid-zone, and the noisier live readers
  // must stay qualified among themselves
  // ===========================================================================

  class urn_test_deadqual extends urn_qual_test;
    localparam int  Sectors    = 6;
    localparam int  Dies       = 2;
    localparam int  DeathBit   = 1000;
    localparam int  DataBits   = 1200;
    localparam int  Best       = 0;
    localparam int  DeadLevel  = 8;
    localparam int  DeadBeats  = 16;
    localparam real BestScale  = 0.2;
    localparam real Noise      = 3.5;

    real noise;
    bit  need_sync;  // the sectors after the death must find sync

    function new(urn_env env);
      super.new(env);
      data_len = DataBits;
      noise    = Noise;
      // +URN_NOISE=LSB sets the live readers' noise for a diagnosis
      void'($value$plusargs("URN_NOISE=%f", noise));
    endfunction

    virtual task run();
      int s[Sectors];
      int all = (1 << num_readers) - 1;
      int live = all & ~(1 << Best);
      bring_up(541, 0);
      clear_sticky();

      sigma = noise;
      make_channel(542);
      urn_gen_set_reader_noise(env.gen, Best, BestScale);
      program_zone_with(1, 1, '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL}, '{DeadBeats, DeadLevel});
      enter_zone(1);
      notes.push_back($sformatf("noise %.1f LSB, reader %0d at %.1f of it and dead from data bit %0d of sector %0d",
                                sigma, Best, BestScale, DeathBit, Dies));

      // The tail of the sector with the death carries the lost reader until
      // the dead event and the gain restore, so its bits are not checked.
      for (int k = 0; k < Sectors; k++) begin
        urn_outcome_e result = k <= Dies || need_sync ? OutDone : OutAny;
        s[k] = k == 0 ? add_sector(data_len, result) : add_sector_after(40, data_len, result);
        if (k == Dies || (k > Dies && !need_sync)) begin
          no_lock();
        end
      end
      urn_gen_set_dead(env.gen, Best, bit_beat(s[Dies], SEC_DATA, DeathBit), GEN_NO_SIGNAL);

      for (int k = 0; k < Sectors; k++) begin
        longint fig[MaxReaders], w[MaxReaders];
        int     bits, known, among;

        // The live readers must be within 7/8 of each other at every sector
        // start after the death, or the sector does not test the rule.
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 4);
        bits  = read_figures(fig, w);
        known = (bits >> 8) & all;
        among = quality_level(fig, w, known, QualThr, QualShift, live);
        if (k > Dies && (among & live) != live) begin
          log.error($sformatf("sector %0d: live readers %0b at the qualification level among themselves, expected %0b",
                              k, among & live, live), 1'b1);
        end
        if (k > Dies && (bits & live) != live) begin
          log.error($sformatf("sector %0d: live readers %0b qualified in the model, expected %0b", k,
                              bits & live, live), 1'b1);
        end

        wait_beat(sector_end_beat(s[k]) + 16);
        check_load_flags($sformatf("sector %0d", k));
        if (k >= Dies) begin
          expect_bit("STICKY", 0, bit_of(EV_DEAD, Best), 1'b1, $sformatf("DEAD[%0d]", Best));
        end
      end
      wait_beat(sector_end_beat(s[Sectors-1]) + 100);
      drain();
      notes.push_back($sformatf("%0d of %0d sectors with PERIOD_HELD or PHASE_UNQUAL", flagged,
                                Sectors));
    endtask
  endclass

  // ===========================================================================
  // deadlevel: the channel of deadqual, with sync and the output's level
  // required in every sector after the death
  // ===========================================================================

  class urn_test_deadlevel extends urn_test_deadqual;
    localparam real LevelTolerance = 0.10;

    function new(urn_env env);
      super.new(env);
      need_sync = 1'b1;
    endfunction

    // gain against the written bits, against that of the sector before the death
    virtual function void finish();
      int  lag, count;
      real gain, prior;
      super.finish();
      void'(sector_mse(Dies - 1, 32, lag, count, prior));
      for (int k = Dies + 1; k < Sectors; k++) begin
        void'(sector_mse(k, 32, lag, count, gain));
        log.info($sformatf("sector %0d: output gain %.3f, %.3f of the sector before the death",
                           k, gain, prior > 0.0 ? gain / prior : 0.0));
        if (prior <= 0.0 || gain < (1.0 - LevelTolerance) * prior ||
            gain > (1.0 + LevelTolerance) * prior) begin
          log.error($sformatf("sector %0d: output gain %.3f against %.3f before the death, limit %.2f of it",
                              k, gain, prior, LevelTolerance), 1'b1);
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // validlow: single beats with valid low in the acquisition windows of two
  // sectors, first on every reader but the last, then on the last
  // ===========================================================================

  class urn_test_validlow extends urn_qual_test;
    localparam int FirstBeat  = 3;
    localparam int SecondBeat = 5;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
    endfunction

    // valid low on one generator beat of the given readers
    task valid_low(int beat, int readers);
      wait_beat(beat - 1);
      env.head.valid_low_mask = readers;
      wait_beat(beat);
      env.head.valid_low_mask = 0;
    endtask

    virtual task run();
      int s[2];
      int last = num_readers - 1;
      int others = ((1 << num_readers) - 1) & ~(1 << last);
      logic [31:0] v;
      bring_up(551, 0);
      clear_sticky();
      make_channel(552);
      program_zone(1, 1);
      enter_zone(1);
      s[0] = add_sector(data_len, OutDone);
      s[1] = add_sector_after(40, data_len, OutDone);

      // sector 0, the zone's first: the last reader alone is clean
      valid_low(urn_gen_sector_beat(env.gen, s[0], SEC_RISE) + FirstBeat, others);
      wait_beat(bit_beat(s[0], SEC_END, -160));
      check_anchor("sector 0 near its end", last, last);
      wait_beat(sector_end_beat(s[0]) + 16);
      check_load_flags("sector 0");

      // sector 1: the anchor alone has a beat with valid low
      valid_low(urn_gen_sector_beat(env.gen, s[1], SEC_RISE) + SecondBeat, 1 << last);
      wait_beat(sector_end_beat(s[1]) + 16);
      check_load_flags("sector 1");
      wait_beat(sector_end_beat(s[1]) + 100);
      drain();
      rd("STICKY", 0, v);
      if ((v & bit_of(EV_NO_SYNC)) != 0) begin
        log.error($sformatf("STICKY %08h: NO_SYNC set", v));
      end
    endtask
  endclass

  // ===========================================================================
  // ofsclamp: a zone delay above the upper clamp limit, loaded with the preset
  // ===========================================================================

  class urn_test_ofsclamp extends urn_qual_test;
    localparam int  Far         = 0;
    localparam int  ZoneDelay   = 3398;  // Q6.6, 53.09 samples
    localparam int  ClampOffset = 52 * 4096;
    localparam real TrueDelay   = 52.0;
    localparam real Tolerance   = 0.25;
    localparam int  Reads       = 16;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
    endfunction

    // OFFSET0 from the sector start to the load: the old offset until the
    // new one reaches the skew buffer on cycle LAT_FE, then the clamped one
    task watch_offset(int s, int old, int reads);
      logic [31:0] v;
      int starts = env.sos_cycle.size();
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) - 2);
      while (env.sos_cycle.size() == starts) begin
        @(env.tick);
      end
      for (int i = 0; i < reads; i++) begin
        rd("OFFSET", Far, v);
        if (v != old && v != ClampOffset) begin
          log.error($sformatf("sector start + %0d cycles: OFFSET%0d %05h, expected %05h or %05h",
                              env.cycle - env.sos_cycle[starts], Far, v, old, ClampOffset));
        end
      end
      if (v != ClampOffset) begin
        log.error($sformatf("OFFSET%0d %05h after %0d reads from the sector start, expected %05h",
                            Far, v, reads, ClampOffset));
      end
    endtask

    task check_clamped(string where);
      logic [31:0] v;
      rd("OFFSET", Far, v);
      if (v != ClampOffset) begin
        log.error($sformatf("%s: OFFSET%0d %05h, expected %05h", where, Far, v, ClampOffset));
      end
    endtask

    // Every other reader tracks to the delay that the skew buffer and the
    // interpolator give the anchor, so that delay is their offset less the
    // generator's delay difference.
    task check_applied(string where);
      real ofs, applied, worst;
      worst = 0.0;
      for (int r = 0; r < num_readers; r++) begin
        if (r == Far) begin
          continue;
        end
        read_offset(r, ofs);
        applied = ofs - (urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, Far));
        notes.push_back($sformatf("%s: reader %0d places reader %0d at %.4f sample", where, r, Far,
                                  applied));
        if ((applied - TrueDelay > Tolerance) || (TrueDelay - applied > Tolerance)) begin
          log.error($sformatf("%s: reader %0d places reader %0d at %.4f sample, expected %.1f",
                              where, r, Far, applied, TrueDelay), 1'b1);
        end
      end
    endtask

    virtual task run();
      int s[2];
      bit found;
      logic [31:0] old;
      bring_up(561, 0);
      rd("OFFSET", Far, old);

      // the generator's reader 0 at the limit, its zone delay above it
      delay[Far] = TrueDelay;
      make_channel(562);
      program_zone(1, 1);
      urn_prog_zone_field(1, ZF_DELAY, Far, ZoneDelay);
      urn_prog_zone_write(1);
      enter_zone(1);
      s[0] = add_sector(data_len, OutDone);
      s[1] = add_sector_after(40, data_len, OutDone);

      watch_offset(s[0], old, Reads);
      wait_sync(s[0], found);
      check_clamped("sector 0 at sync");
      check_anchor("sector 0 at sync", Far, Far);
      wait_beat(bit_beat(s[0], SEC_END, -160));
      check_clamped("sector 0 near its end");
      check_applied("sector 0 near its end");
      wait_beat(bit_beat(s[1], SEC_END, -160));
      check_clamped("sector 1 near its end");
      check_applied("sector 1 near its end");
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // corrpair: zones at rates whose last window beat ends two preamble periods
  // of one parity
  // ===========================================================================

  class urn_test_corrpair extends urn_qual_test;
    localparam int Zones = 5;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    // Periods of the coherence test that end on the last window beat L
    // (sections 6.3 and 6.4.1), as a mask
    function longint ends_on_last(longint rate);
      longint window = longint'(rate >= 'hca3d71 ? 96 : 105) << 24;
      longint last = (window - 1) / (8 * rate);
      longint ends = 0;
      for (int l = 0; l < Lanes; l++) begin
        longint beta = 8 * last * rate + ((l * (rate >> 12)) << 12);
        longint next = l < Lanes - 1 ? 8 * last * rate + (((l + 1) * (rate >> 12)) << 12) :
            8 * (last + 1) * rate;
        if (beta < window && (next >= window || (next >> 26) != (beta >> 26))) begin
          ends |= longint'(1) << (beta >> 26);
        end
      end
      return ends;
    endfunction

    function bit same_parity(longint ends);
      return $countones(ends & 64'h5555_5555_5555_5555) > 1 ||
          $countones(ends & 64'haaaa_aaaa_aaaa_aaaa) > 1;
    endfunction

    virtual task run();
      real rates[Zones] = '{real'('hc7e0b5) / 16777216.0, 0.657, 0.694, 0.731, 0.776};
      bring_up(571, 0);
      for (int z = 0; z < Zones; z++) begin
        int     s;
        longint rate, ends;
        ratio_nominal = rates[z];
        make_channel(572 + z);
        program_zone(1 + z, z % 4);
        rate = urn_prog_zone_value(1 + z, ZF_RATE, 0);
        ends = ends_on_last(rate);
        notes.push_back($sformatf("zone %0d: rate %06h, periods ending on beat L %b", 1 + z, rate,
                                  ends));
        if (!same_parity(ends)) begin
          log.error($sformatf("zone %0d: rate %06h ends no two periods of one parity on beat L",
                              1 + z, rate), 1'b1);
        end
        enter_zone(1 + z);
        s = add_sector(data_len, OutDone);
        s = add_sector_after(40, data_len, OutDone);
        wait_beat(sector_end_beat(s) + 200);
      end
      drain();
    endtask
  endclass

  // ===========================================================================
  // entrysir: readers dropped and returned by zone entry writes between
  // sectors, the dropped reader cleaner than the live ones
  // ===========================================================================

  class urn_test_entrysir extends urn_qual_test;
    localparam int  Sectors   = 10;
    localparam int  Zone      = 1;
    localparam int  Dropped   = 0;  // cleanest reader, left out at the drops
    localparam int  Home      = 1;  // ranked first
    localparam int  Other     = 2;  // urn_tdmr3 alone
    localparam real SirStart  = 20.0;
    localparam real SirClean  = 30.0;
    localparam real SirHome   = 7.0;
    localparam real SirOther  = 10.0;
    localparam int  Fall      = 1;  // sector with the new interference levels
    localparam int  OtherFall = 4;  // sector with the other reader at SirHome
    localparam int  LoadBeats = 50;  // after the load, ahead of the first tracking step

    int home, away, standin;
    int telling;  // drop sectors whose live and stale rules differ
    int drops;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
      offset   = 0.003;
    endfunction

    // reader_en in force from each sector start
    function int sector_mask(int k);
      int all = (1 << num_readers) - 1;
      int live = all & ~(1 << Dropped);
      case (k)
        2, 5, 8, 9: return live;
        7: return 1 << Dropped;
        default: return all;
      endcase
    endfunction

    // Qualified readers and readers at the hand-back level of section 6.6.1,
    // with the figures of the readers in known. The entry's order stands in
    // on a preset load or when no reader has a figure.
    function void levels(longint fig[MaxReaders], longint w[MaxReaders], int known, bit preset,
                         output int qual, output int back);
      int all = (1 << num_readers) - 1;
      if (preset || known == 0) begin
        qual = 0;
        for (int r = 0; r < num_readers; r++) begin
          qual |= int'(reader_rank[r] != RankOut) << r;
        end
        back = qual;
        return;
      end
      qual = quality_level(fig, w, known, QualThr, QualShift, known) & all;
      back = quality_level(fig, w, known, BackThr, BackShift, known) & all;
    endfunction

    // Acquisition anchor p of section 6.6 with every reader in the mask
    // clean, and the home, away and stand-in registers after the load
    function int pick(int mask, int qual, int back, bit preset, inout int home_r, inout int away_r,
                      inout int standin_r);
      int p = -1;
      bit pass = ((mask >> home_r) & 1) != 0 &&
          (away_r ? ((back >> home_r) & 1) != 0 : ((qual >> home_r) & 1) != 0);
      if (preset) begin
        for (int n = 0; n <= RankOut && p < 0; n++) begin
          for (int r = 0; r < num_readers && p < 0; r++) begin
            if (((mask >> r) & 1) != 0 && reader_rank[r] == n) begin
              p = r;
            end
          end
        end
        home_r = p;
        away_r = 0;
      end else begin
        p = pass ? home_r : -1;
        for (int j = 1; j < num_readers && p < 0; j++) begin
          int r = (home_r + j) % num_readers;
          if (((mask & qual) >> r) & 1) begin
            p = r;
          end
        end
        for (int j = 0; j < num_readers && p < 0; j++) begin
          int r = (home_r + j) % num_readers;
          if ((mask >> r) & 1) begin
            p = r;
          end
        end
        if ((mask >> home_r) & 1) begin
          away_r = !pass;
        end
      end
      standin_r = p;
      return p;
    endfunction

    virtual task run();
      int s[Sectors];
      int all = (1 << num_readers) - 1;
      bring_up(601, 0);
      clear_sticky();

      // the home reader ranked first, then the dropped one
      for (int r = 0; r < num_readers; r++) begin
        reader_rank[r] = r == Home ? 0 : (r == Dropped ? 1 : r);
      end
      make_channel(602);
      for (int r = 0; r < num_readers; r++) begin
        shape_reader(r, pw50, 1.0, SirStart);
      end
      program_zone(Zone, 1);
      enter_zone(Zone);
      notes.push_back($sformatf("readers at %.0f dB, from sector %0d reader %0d at %.0f dB and reader %0d at %.0f dB",
                                SirStart, Fall, Dropped, SirClean, Home, SirHome));
      if (num_readers > Other) begin
        notes.push_back($sformatf("reader %0d at %.0f dB from sector %0d and at %.0f dB from sector %0d",
                                  Other, SirOther, Fall, SirHome, OtherFall));
      end
      // Readers at 7 dB on presets solved at 20 dB, and sectors read by one
      // reader or by two that have just returned, are not held to the
      // written bits or to sync. Only the acquisition is judged here.
      for (int k = 0; k < Sectors; k++) begin
        s[k] = k == 0 ? add_sector(data_len, OutAny) : add_sector_after(40, data_len, OutAny);
        no_lock();
      end

      for (int k = 0; k < Sectors; k++) begin
        longint      fig[MaxReaders], w[MaxReaders], ofs[MaxReaders];
        int          bits, known, mask, qual, back, stale_qual, stale_back, p, stale_p, moved;
        int          stale_home, stale_away, stale_standin, level;
        bit          preset, held, unqual, stale_held, stale_unqual;
        logic [31:0] v;

        // levels and figures as the sector's acquisition will take them
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 4);
        if (k == Fall) begin
          urn_gen_set_reader_sir(env.gen, Dropped, SirClean);
          urn_gen_set_reader_sir(env.gen, Home, SirHome);
          if (num_readers > Other) begin
            urn_gen_set_reader_sir(env.gen, Other, SirOther);
          end
        end
        if (k == OtherFall && num_readers > Other) begin
          urn_gen_set_reader_sir(env.gen, Other, SirHome);
        end
        bits   = read_figures(fig, w);
        known  = (bits >> 8) & all;
        mask   = sector_mask(k);
        preset = k == 0;
        for (int r = 0; r < num_readers; r++) begin
          ofs[r] = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r));
        end
        level = quality_level(fig, w, known, QualThr, QualShift);
        if ((bits & all) != level) begin
          log.error($sformatf("sector %0d: qualified readers %0b in the model, %0b by section 6.10.9",
                              k, bits & all, level));
        end

        // by the rule, and by a rule that keeps the figures from outside the mask
        stale_home    = home;
        stale_away    = away;
        stale_standin = standin;
        levels(fig, w, known & mask, preset, qual, back);
        levels(fig, w, known, preset, stale_qual, stale_back);
        p            = pick(mask, qual, back, preset, home, away, standin);
        stale_p      = pick(mask, stale_qual, stale_back, preset, stale_home, stale_away,
                            stale_standin);
        held         = (qual & mask) == 0;
        unqual       = ((qual >> p) & 1) == 0;
        stale_held   = (stale_qual & mask) == 0;
        stale_unqual = ((stale_qual >> p) & 1) == 0;
        notes.push_back($sformatf("sector %0d: mask %0b, figures%s, qualified %0b, anchor %0d, zone anchor %0d%s; with the figures outside the mask qualified %0b, anchor %0d",
                                  k, mask, figure_text(fig, w, known), qual & mask, p,
                                  away ? standin : home, away ? " (away)" : "",
                                  stale_qual & mask, stale_p));

        // A drop at the start must tell the two rules apart, or the sector
        // does not test it.
        if (!preset && ((known & ~mask) >> Dropped) & 1) begin
          drops++;
          if ((qual & mask) != (stale_qual & mask) || p != stale_p || held != stale_held ||
              unqual != stale_unqual || (stale_away ? stale_standin : stale_home) !=
              (away ? standin : home)) begin
            telling++;
          end else begin
            log.error($sformatf("sector %0d: reader %0d dropped with a figure gives the same qualification %0b and anchor %0d under both rules",
                                k, Dropped, qual & mask, p), 1'b1);
          end
        end

        // A load keeps the offset of the anchor and of every reader that is
        // not both clean and qualified.
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) + LoadBeats);
        check_start(k, mask, known, preset);
        moved = 0;
        for (int r = 0; r < num_readers; r++) begin
          moved |= int'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r)) != ofs[r]) << r;
        end
        if (!preset && (moved & ~(qual & mask & ~(1 << p))) != 0) begin
          log.error($sformatf("sector %0d: offsets %0b moved at the load with readers %0b qualified and anchor %0d",
                              k, moved, qual & mask, p), 1'b1);
        end

        // the entry for the next sector, written in the data
        if (k + 1 < Sectors && sector_mask(k + 1) != mask) begin
          wait_beat(bit_beat(s[k], SEC_DATA, data_len / 2));
          write_reader_en(Zone, k, sector_mask(k + 1));
        end

        wait_beat(bit_beat(s[k], SEC_END, -160));
        rd("STATUS", 0, v);
        if (int'(v[AnchorLsb+:2]) != (away ? standin : home) || int'(v[TrackAnchorLsb+:2]) != p)
        begin
          log.error($sformatf("sector %0d near its end: STATUS %08h, ANCHOR %0d and TRACK_ANCHOR %0d, expected %0d and %0d",
                              k, v, v[AnchorLsb+:2], v[TrackAnchorLsb+:2], away ? standin : home,
                              p), 1'b1);
        end

        wait_beat(sector_end_beat(s[k]) + 16);
        rd("STICKY", 0, v);
        if (v[PeriodHeldBit] != held || v[PhaseUnqualBit] != unqual) begin
          log.error($sformatf("sector %0d: STICKY %08h, PERIOD_HELD %0b and PHASE_UNQUAL %0b, expected %0b and %0b",
                              k, v, v[PeriodHeldBit], v[PhaseUnqualBit], held, unqual), 1'b1);
        end
        wr("STICKY", 0, LoadFlags);
      end
      wait_beat(sector_end_beat(s[Sectors-1]) + 100);
      drain();
      notes.push_back($sformatf("%0d of %0d sectors with a drop tell the rules apart", telling,
                                drops));
      if (drops != 3) begin
        log.error($sformatf("%0d sectors dropped a reader with a figure, expected 3", drops), 1'b1);
      end
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_qual_test_create(string name, urn_env env);
    urn_test_deadqual t_deadqual;
    urn_test_deadlevel t_deadlevel;
    urn_test_validlow t_validlow;
    urn_test_ofsclamp t_ofsclamp;
    urn_test_corrpair t_corrpair;
    urn_test_entrysir t_entrysir;
    case (name)
      "deadqual": begin
        t_deadqual = new(env);
        return t_deadqual;
      end
      "deadlevel": begin
        t_deadlevel = new(env);
        return t_deadlevel;
      end
      "validlow": begin
        t_validlow = new(env);
        return t_validlow;
      end
      "ofsclamp": begin
        t_ofsclamp = new(env);
        return t_ofsclamp;
      end
      "corrpair": begin
        t_corrpair = new(env);
        return t_corrpair;
      end
      "entrysir": begin
        t_entrysir = new(env);
        return t_entrysir;
      end
      default: return null;
    endcase
  endfunction

endpackage
