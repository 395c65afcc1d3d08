// =============================================================================
// urn_tests_trk_pkg.sv
// Offset tracking and anchor reader tests
// =============================================================================

package urn_tests_trk_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;

  // STATUS and event fields of the anchor rules
  localparam int  AnchorLsb      = 28;
  localparam int  TrackAnchorLsb = 30;
  localparam int  OfsLimitBit    = 23;
  localparam int  PhaseUnqualBit = 19;

  // offsets must stay one sample inside the clamp limits of -2 and 52
  localparam real OfsLow         = -1.0;
  localparam real OfsHigh        = 51.0;
  localparam real BitLimit       = 1.0 / 16.0;
  localparam real NoSir          = -99.0;

  // zone entry rank that leaves a reader out of the first sector
  localparam int  RankOut        = 3;

  // model probe of the zone's anchor, home in bits 3:2
  localparam int  ProbeAnchor    = 18;

  // ===========================================================================
  // Base: every reader pair against the generator's delays
  // ===========================================================================

  class urn_trk_test extends urn_rdr_track_test;
    real   pair_sq;
    int    pair_n;
    real   pair_max;
    string pair_worst;
    int    limit_hits;

    function new(urn_env env);
      super.new(env);
    endfunction

    // zone entry and presets from the solver for a target of tlen taps
    function void program_zone_len(int zone, int preset_set, int tlen);
      real mse;
      urn_prog_zone_defaults(zone, ratio_nominal, num_readers);
      urn_prog_zone_field(zone, ZF_TARGET_LEN, 0, tlen);
      for (int r = 0; r < num_readers; r++) begin
        urn_prog_zone_delay(zone, r, delay[r] + delay_error[r]);
      end
      mse     = urn_gen_solve(env.gen, 16, tlen, 6000);
      fe_gain = 4.0;
      urn_prog_zone_field(zone, ZF_GAIN_TARGET, 0, int'($floor(
                          fe_gain * urn_gen_solve_mean_abs(env.gen) + 0.5)));
      urn_prog_preset_from_solver(env.gen, preset_set, zone, fe_gain);
      urn_prog_zone_write(zone);
      urn_prog_preset_write(preset_set);
      cur_preset = preset_set;
      log.info($sformatf("zone %0d: ratio %.4f, %0d-tap target, MMSE %.2f dB, centre %0d", zone,
                         ratio(), tlen, 10.0 * $log10(mse), urn_gen_solve_centre(env.gen)));
    endfunction

    // Reader r with its own PW50 and centre weight. The side tracks keep the
    // lean of make_channel and scale with the centre, or are set to a
    // signal-to-interference ratio when sir_db is not NoSir. Readers that all
    // see one mix of the side tracks would leave the combiner nothing to
    // cancel it with.
    function void shape_reader(int r, real pw50_r, real centre, real sir_db);
      real w_side = 0.06 + 0.08 * r;
      urn_gen_set_reader(env.gen, r, delay[r], 0.0, centre * (r == 1 ? 0.04 : w_side), centre,
                         centre * (r == 1 ? w_side : 0.04));
      if (sir_db != NoSir) begin
        urn_gen_set_reader_sir(env.gen, r, sir_db);
      end
      urn_gen_set_reader_pw50(env.gen, r, pw50_r);
    endfunction

    // Every offset as OFFSETr reads it, and the relative delay of every
    // reader pair against the generator's, in bits. The reads are compared
    // with the model by the APB master.
    task measure_pairs(string where, output real worst, input bit count = 1'b1);
      real ofs[MaxReaders];
      worst = 0.0;
      for (int r = 0; r < num_readers; r++) begin
        read_offset(r, ofs[r]);
        if (ofs[r] < OfsLow || ofs[r] > OfsHigh) begin
          limit_hits++;
          log.error($sformatf("%s: OFFSET%0d %.4f sample, within one sample of a clamp limit",
                              where, r, ofs[r]));
        end
      end
      for (int q = 0; q < num_readers; q++) begin
        for (int r = q + 1; r < num_readers; r++) begin
          real truth = urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, q);
          real e = (ofs[r] - ofs[q] - truth) * ratio();
          real a = e < 0 ? -e : e;
          worst = a > worst ? a : worst;
          if (count) begin
            pair_sq += e * e;
            pair_n++;
            if (a > pair_max) begin
              pair_max   = a;
              pair_worst = $sformatf("%s, readers %0d-%0d", where, q, r);
            end
          end
          log.info($sformatf("%s, readers %0d-%0d: offset %.4f, true %.4f, error %.4f bit", where,
                             q, r, ofs[r] - ofs[q], truth, e));
        end
      end
    endtask

    function void judge_pairs(string what);
      if (pair_n == 0) begin
        log.error($sformatf("%s: no pair was measured", what), 1'b1);
        return;
      end
      notes.push_back($sformatf("%s: %.4f bit RMS, %.4f bit worst (%s), %0d pair readings", what,
                                $sqrt(pair_sq / pair_n), pair_max, pair_worst, pair_n));
      if (pair_max >= BitLimit) begin
        log.error($sformatf("%s: worst pair error %.4f bit at %s, limit %.4f", what, pair_max,
                            pair_worst, BitLimit), 1'b1);
      end
    endfunction

    // STATUS.ANCHOR and STATUS.TRACK_ANCHOR against the expected reader
    task check_anchor(string where, int home, int track = -1);
      logic [31:0] v;
      rd("STATUS", 0, v);
      if (int'(v[AnchorLsb+:2]) != home) begin
        log.error($sformatf("%s: STATUS %08h, ANCHOR %0d, expected reader %0d", where, v,
                            v[AnchorLsb+:2], home));
      end
      if (track >= 0 && int'(v[TrackAnchorLsb+:2]) != track) begin
        log.error($sformatf("%s: STATUS %08h, TRACK_ANCHOR %0d, expected reader %0d", where, v,
                            v[TrackAnchorLsb+:2], track));
      end
    endtask

    task check_no_ofs_limit(string where);
      logic [31:0] v;
      rd("STICKY", 0, v);
      if (v[OfsLimitBit]) begin
        log.error($sformatf("%s: STICKY %08h, OFS_LIMIT set", where, v), 1'b1);
      end
    endtask
  endclass

  // ===========================================================================
  // mixed: readers of different pulse widths and interference levels, every
  // pair checked through 64 kbit data fields
  // ===========================================================================

  class urn_test_mixed extends urn_trk_test;
    localparam int Readings = 16;
    localparam int Cases    = 5;

    function new(urn_env env);
      super.new(env);
      data_len = 65536;
    endfunction

    function string sir_text(real sir_db);
      return sir_db == NoSir ? "default" : $sformatf("%.0f dB", sir_db);
    endfunction

    function bit straddles(int r, real sir_db);
      return sir_db == 0.0 || r == num_readers - 1;
    endfunction

    // The acquisition anchor is the model's home after the load. A reader
    // counts as clean when the generator gives it 10 dB or more of
    // signal-to-interference and no adjacent preamble, which the coherence
    // test passes in every sector. An anchor of rank 3 must raise
    // PHASE_UNQUAL, and the data of such a sector are not judged, because
    // its zero phase is known to be suspect.
    //
    // The flag is taken from the model's copy of STICKY and never cleared,
    // because every APB transfer draws a random number and would move the
    // delay errors of the later cases. The snapshot check at the end reads
    // STICKY over APB and so compares the flag with the block.
    task check_rank_out(int c, real sirs[3], bit unqual_before);
      int home = int'((urn_model_probe(env.model, ProbeAnchor) >> 2) & 3);
      int clean_ranked = -1;
      bit unqual = urn_model_probe(env.model, PROBE_STATUS) >> PhaseUnqualBit & 1;
      bit expect_unqual = reader_rank[home] == RankOut;
      if (expect_unqual ? !unqual : unqual && !unqual_before) begin
        log.error($sformatf("case %0d: PHASE_UNQUAL %0d with the anchor of rank %0d", c, unqual,
                            reader_rank[home]));
      end
      if (expect_unqual) begin
        plan[$].lock = 1'b0;
        notes.push_back($sformatf("case %0d: PHASE_UNQUAL set, the data are not judged", c));
      end
      for (int r = num_readers - 1; r >= 0; r--) begin
        if (reader_rank[r] != RankOut && !straddles(r, sirs[r])) begin
          clean_ranked = r;
        end
      end
      notes.push_back($sformatf("case %0d: acquisition anchor reader %0d, rank %0d", c, home,
                                reader_rank[home]));
      if (reader_rank[home] == RankOut && clean_ranked >= 0) begin
        log.error($sformatf("case %0d: the model's anchor is reader %0d of rank 3, reader %0d is clean",
                            c, home, clean_ranked));
      end
    endtask

    // The NCO period of the acquisition load against the generator's, in
    // percent. The loop runs blind for 14 cycles after the apply beat, so
    // the first period after cycle 20 that holds for 12 cycles is the load.
    task load_period(int s, output real error_pct);
      longint count = urn_model_probe(env.model, PROBE_SECTORS);
      int     limit = sector_end_beat(s);
      longint period;
      int     still = 0;
      bit     changed = 1'b0;
      error_pct = 0.0;
      while (urn_model_probe(env.model, PROBE_SECTORS) == count && env.head.beat < limit) begin
        @(env.tick);
      end
      wait_cycles(20);
      period = urn_model_probe(env.model, PROBE_PERIOD);
      while (!(changed && still >= 12) && env.head.beat < limit &&
             urn_model_probe(env.model, PROBE_SEQ_STATE) != SEQ_DATA) begin
        @(env.tick);
        if (urn_model_probe(env.model, PROBE_PERIOD) != period) begin
          period  = urn_model_probe(env.model, PROBE_PERIOD);
          changed = 1'b1;
          still   = 0;
        end else begin
          still++;
        end
      end
      error_pct = 100.0 * (real'(period) / 4194304.0 * ratio() - 1.0);
    endtask

    virtual task run();
      // one change at a time from the channel of make_channel, then all at once
      real rates[Cases] = '{0.70, 0.97, 0.70, 0.40, 0.70};
      real pw50s[Cases][3] = '{
          '{0.94, 1.18, 0.94},
          '{1.18, 0.94, 1.18},
          '{1.0, 1.0, 1.0},
          '{1.0, 1.0, 1.0},
          '{0.94, 1.18, 1.18}
      };
      real sirs[Cases][3] = '{
          '{NoSir, NoSir, NoSir},
          '{NoSir, NoSir, NoSir},
          '{10.0, 0.0, 10.0},
          '{0.0, 10.0, 10.0},
          '{10.0, 10.0, 0.0}
      };
      real atten[Cases] = '{0.0, 0.0, 0.0, 0.0, 5.0};
      real sets[Cases][3] = '{
          '{0.0, 13.4, 29.8},
          '{0.0, 31.2, 7.9},
          '{0.0, 22.6, 41.1},
          '{0.0, 6.5, 18.3},
          '{0.0, 35.7, 12.2}
      };
      // +URN_CASE=c runs one case and +URN_PLAIN keeps the default readers, for a diagnosis
      int    only = -1;
      bit    plain = $test$plusargs("URN_PLAIN");
      void'($value$plusargs("URN_CASE=%d", only));
      bring_up(301, 0);
      for (int c = 0; c < Cases; c++) begin
        int    s;
        int    zone = 1 + c;
        bit    found;
        real   worst;
        real   period_error;
        bit    unqual_before;
        string where;
        if (only >= 0 && c != only) begin
          continue;
        end
        ratio_nominal = rates[c];
        offset        = 0.0;
        for (int r = 0; r < MaxReaders; r++) begin
          delay[r]       = sets[c][r];
          delay_error[r] = r == 0 ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
          // the zone's calibration finds the reader at 0 dB and the one with
          // the adjacent preamble straddling the next track
          reader_rank[r] = plain ? 0 :
                           straddles(r, sirs[c][r]) ? RankOut : (r == 0 && atten[c] > 0.0) ? 1 : 0;
        end
        make_channel(301 + zone);
        for (int r = 0; r < num_readers && !plain; r++) begin
          real centre = r == 0 ? $pow(10.0, -atten[c] / 20.0) : 1.0 - 0.05 * r;
          shape_reader(r, pw50s[c][r], centre, sirs[c][r]);
        end
        if (!plain) begin
          urn_gen_set_side_preamble(env.gen, num_readers - 1, SidePreamble);
        end
        notes.push_back($sformatf(
                        "case %0d: rate %.2f, PW50 %.2f %.2f %.2f bit, SIR %s %s %s, reader 0 at -%.0f dB, adjacent-track preamble %.2f on reader %0d",
                        c, ratio(), pw50s[c][0], pw50s[c][1], pw50s[c][2], sir_text(sirs[c][0]),
                        sir_text(sirs[c][1]), sir_text(sirs[c][2]), atten[c], plain ? 0.0 : SidePreamble,
                        num_readers - 1));
        program_zone(zone, zone % 4);
        enter_zone(zone);
        unqual_before = urn_model_probe(env.model, PROBE_STATUS) >> PhaseUnqualBit & 1;
        s = add_sector(data_len, OutDone);
        load_period(s, period_error);
        notes.push_back($sformatf("case %0d: loaded period %s%.3f%% from the generator's", c,
                                  period_error >= 0.0 ? "+" : "", period_error));
        wait_data(s, found);
        if (found) begin
          check_rank_out(c, sirs[c], unqual_before);

          // the acquisition's own residual, reported and not judged here
          measure_pairs($sformatf("case %0d, sync", c), worst, 1'b0);
          for (int b = 1; b <= Readings; b++) begin
            int bit_at = b * (data_len / Readings) - 64;
            wait_beat(bit_beat(s, SEC_DATA, bit_at));
            where = $sformatf("case %0d, data bit %0d", c, bit_at);
            measure_pairs(where, worst);
          end
        end else begin
          log.error($sformatf("case %0d: the sector never reached the data", c), 1'b1);
        end
        wait_beat(sector_end_beat(s) + 200);
      end
      drain();
      judge_pairs("reader pairs through the data");
    endtask
  endclass

  // ===========================================================================
  // dstep: one reader's delay steps by 0.2 bit in the data of zones with a
  // 3-tap and a 5-tap target, and its offset must come back
  // ===========================================================================

  class urn_test_dstep extends urn_trk_test;
    localparam int  Readings = 32;
    localparam real StepBits = 0.2;

    function new(urn_env env);
      super.new(env);
      data_len = 16384;
    endfunction

    virtual task run();
      int  tlens[2] = '{3, 5};
      real rates[2] = '{0.70, 0.97};
      real signs[2] = '{1.0, -1.0};
      real sets[2][3] = '{'{0.0, 13.4, 29.8}, '{0.0, 27.3, 9.6}};
      // +URN_CASE=c runs one case, for a diagnosis
      int  only = -1;
      void'($value$plusargs("URN_CASE=%d", only));
      bring_up(331, 0);
      for (int c = 0; c < 2; c++) begin
        int  s, zone, step_reader, step_bit, step_beat, settle;
        bit  found;
        real worst, step;
        zone          = 1 + c;
        if (only >= 0 && c != only) begin
          continue;
        end
        ratio_nominal = rates[c];
        offset        = 0.0;
        for (int r = 0; r < MaxReaders; r++) begin
          delay[r]       = sets[c][r];
          delay_error[r] = r == 0 ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
        end

        // identical readers: one pulse, one centre weight and 10 dB of interference
        make_channel(331 + zone);
        for (int r = 0; r < num_readers; r++) begin
          shape_reader(r, pw50, 1.0, 10.0);
        end
        program_zone_len(zone, zone % 4, tlens[c]);
        enter_zone(zone);
        s = add_sector(data_len, OutDone);

        // the step a quarter into the data, halfway between two readings, on
        // reader 1 and then on reader 0
        step_reader = 1 - c;
        step        = signs[c] * StepBits / ratio();
        step_bit    = data_len / 4 + data_len / Readings / 2 - 64;
        step_beat   = bit_beat(s, SEC_DATA, step_bit);
        urn_gen_set_delay_step(env.gen, step_reader, step_beat, step);
        notes.push_back($sformatf(
                        "case %0d: %0d-tap target at rate %.2f, reader %0d steps %.4f sample at data bit %0d",
                        c, tlens[c], ratio(), step_reader, step, step_bit));

        wait_data(s, found);
        settle = -1;
        if (found) begin
          for (int b = 1; b <= Readings; b++) begin
            int    bit_at = b * (data_len / Readings) - 64;
            string where = $sformatf("case %0d, data bit %0d", c, bit_at);
            wait_beat(bit_beat(s, SEC_DATA, bit_at));
            // before the step, and at the end of the field, every pair is judged
            measure_pairs(where, worst, bit_at < step_bit || b == Readings);
            if (bit_at > step_bit && settle < 0 && worst < BitLimit) begin
              settle = bit_at - step_bit;
            end
            if (bit_at > step_bit && worst >= BitLimit) begin
              settle = -1;
            end
          end
          if (settle < 0) begin
            log.error($sformatf("case %0d: the offsets never came back within %.4f bit", c,
                                BitLimit), 1'b1);
          end else begin
            notes.push_back($sformatf(
                            "case %0d: every pair within %.4f bit from %0d bits after the step on",
                            c, BitLimit, settle));
          end
        end else begin
          log.error($sformatf("case %0d: the sector never reached the data", c), 1'b1);
        end
        wait_beat(sector_end_beat(s) + 200);
      end
      drain();
      judge_pairs("reader pairs before the step and at the end of the field");
    endtask
  endclass

  // ===========================================================================
  // anchor: 200 sectors in one zone with the strongest reader not the
  // lowest-numbered one
  // ===========================================================================

  class urn_test_anchor extends urn_trk_test;
    localparam real AnchorGapDb = 1.5;

    int sectors;
    int strongest;

    function new(urn_env env);
      super.new(env);
      data_len  = 1024;
      sectors   = 200;
      strongest = 1;
      // +URN_SECTORS shortens or lengthens the run for a diagnosis
      void'($value$plusargs("URN_SECTORS=%d", sectors));
    endfunction

    virtual task run();
      int  s[$];
      real worst;
      real sets[3] = '{4.0, 17.3, 38.6};
      ratio_nominal = 0.70;
      offset        = 0.0;
      for (int r = 0; r < MaxReaders; r++) begin
        delay[r] = sets[r];
        // the anchor's zone delay is exact, the others are off by up to 0.4 sample
        delay_error[r] = r == strongest ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
        // the zone entry names the strongest reader first, as its calibration would
        reader_rank[r] = r == strongest ? 0 : 1;
      end
      bring_up(361, 0);

      // the channel of make_channel with reader 1 strongest, the others 1.5 dB down
      make_channel(362);
      for (int r = 0; r < num_readers; r++) begin
        real w_side = 0.06 + 0.08 * r;
        real centre = r == strongest ? 1.0 : $pow(10.0, -AnchorGapDb / 20.0);
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, r == 1 ? 0.04 : w_side, centre,
                           r == 1 ? w_side : 0.04);
      end
      program_zone(1, 1);
      enter_zone(1);
      clear_sticky();

      s.push_back(add_sector(data_len, OutDone));
      for (int i = 1; i < sectors; i++) begin
        s.push_back(add_sector_after(40, data_len, OutDone));
      end

      // offsets and anchor near the end of every sector's data
      for (int i = 0; i < sectors; i++) begin
        string where = $sformatf("sector %0d", i);
        wait_beat(bit_beat(s[i], SEC_END, -160));
        measure_pairs(where, worst);
        check_anchor(where, strongest, strongest);
        if (i % 20 == 19) begin
          check_no_ofs_limit(where);
        end
      end
      run_sectors();
      drain();
      check_no_ofs_limit("end of the run");
      notes.push_back($sformatf("%0d sectors, reader %0d strongest, %0d offsets near a limit",
                                sectors, strongest, limit_hits));
      judge_pairs("reader pairs at the end of every sector");
    endtask
  endclass

  // ===========================================================================
  // rankout: a reader at 0 dB ranked 3 in the zone entry, then back on its
  // own track in later sectors of the same zone
  // ===========================================================================

  class urn_test_rankout extends urn_trk_test;
    localparam int  Out        = 0;
    localparam int  Zones      = 4;
    localparam int  Sectors    = 10;
    localparam int  Interfered = 4;
    localparam int  Transition = Interfered + 1;
    localparam int  StartWait  = 12;
    localparam real Move       = 0.2;
    localparam int  MovedLsb   = int'(Move * OfsFrac / 2.0);

    int  kept_first;
    int  corrected_late;
    real home_delay;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
    endfunction

    // The sector count steps on the start cycle. Twelve cycles later the
    // offsets of cycle 0 are on ofs_o and the load of cycle L + 11 has not
    // come yet, so a change of the offset by the move to DATA is the load's.
    task offset_at_load(int s, output longint ofs_start, output longint ofs_loaded,
                        output bit found);
      longint count = urn_model_probe(env.model, PROBE_SECTORS);
      int     limit = sector_end_beat(s);
      ofs_start  = 0;
      ofs_loaded = 0;
      found      = 1'b0;
      while (urn_model_probe(env.model, PROBE_SECTORS) == count && env.head.beat < limit) begin
        @(env.tick);
      end
      if (env.head.beat >= limit) begin
        return;
      end
      wait_cycles(StartWait);
      ofs_start = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, Out));
      wait_data(s, found);
      ofs_loaded = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, Out));
    endtask

    // Reader Out's delay in the generator moves by Move samples on every
    // other sector, so a load that corrects its offset moves it by about as
    // much. Its PW50 is not set again, because that marks the channel's
    // filter for a rebuild.
    function void place_out(int i, real sir_db);
      real w_side = 0.06 + 0.08 * Out;
      delay[Out] = home_delay + (i % 2 ? Move : 0.0);
      urn_gen_set_reader(env.gen, Out, delay[Out], 0.0, Out == 1 ? 0.04 : w_side, 1.0,
                         Out == 1 ? w_side : 0.04);
      if (sir_db != NoSir) begin
        urn_gen_set_reader_sir(env.gen, Out, sir_db);
      end
    endfunction

    // Rank 3 keeps the zone delay on the first sector. The 0 dB figure stays
    // below 24/32 through the first clean sector, whose load still uses it,
    // and the reader qualifies again after one more.
    function void judge_load(int zone, int i, string where, longint ofs_start,
                             longint ofs_loaded);
      longint zone_delay = longint'(urn_prog_zone_value(zone, ZF_DELAY, Out)) << 6;
      longint moved = ofs_loaded - ofs_start;
      bit     corrected = moved >= MovedLsb || moved <= -MovedLsb;
      if (i == 0 && ofs_start != zone_delay) begin
        log.error($sformatf("%s: OFFSET%0d %0d, zone delay %0d", where, Out, ofs_start,
                            zone_delay));
      end
      if (i < Transition && moved != 0) begin
        log.error($sformatf("%s: reader %0d not qualified, its offset moved at the load from %0d to %0d",
                            where, Out, ofs_start, ofs_loaded));
      end
      if (i > Transition && !corrected) begin
        log.error($sformatf("%s: reader %0d clean on its own track and moved %.2f sample, its offset moved %0d at the load",
                            where, Out, Move, moved));
      end
      if (i == Transition) begin
        notes.push_back($sformatf("%s: offset moved %0d at the load, not judged", where, moved));
      end
      kept_first     += i == 0 && moved == 0;
      corrected_late += i > Transition && corrected;
    endfunction

    task run_zone(int z, int expect_anchor);
      int          s[$];
      int          zone = 1 + z;
      logic [31:0] v;

      // reader Out straddles the next track at 0 dB and picks up its preamble
      home_delay = delay[Out];
      make_channel(382 + z);
      shape_reader(Out, pw50, 1.0, 0.0);
      urn_gen_set_side_preamble(env.gen, Out, SidePreamble);
      program_zone(zone, zone % 4);
      enter_zone(zone);

      s.push_back(add_sector(data_len, OutDone));
      for (int i = 1; i < Sectors; i++) begin
        s.push_back(add_sector_after(40, data_len, OutDone));
      end

      for (int i = 0; i < Sectors; i++) begin
        longint ofs_start, ofs_loaded;
        bit     found;
        int     home;
        string  where = $sformatf("zone %0d, sector %0d", zone, i);

        // the interferer leaves in the gap ahead of the first clean sector
        wait_beat(urn_gen_sector_beat(env.gen, s[i], SEC_RISE) - 20);
        if (i > 0) begin
          place_out(i, i < Interfered ? 0.0 : NoSir);
        end
        if (i == Interfered) begin
          urn_gen_set_side_preamble(env.gen, Out, 0.0);
        end

        offset_at_load(s[i], ofs_start, ofs_loaded, found);
        if (!found) begin
          log.error($sformatf("%s: the sector never reached the data", where));
          continue;
        end
        home = int'((urn_model_probe(env.model, ProbeAnchor) >> 2) & 3);
        notes.push_back($sformatf("%s: model anchor %0d, OFFSET%0d %0d before the load and %0d after",
                                  where, home, Out, ofs_start, ofs_loaded));
        judge_load(zone, i, where, ofs_start, ofs_loaded);

        // the anchor, from the model and from STATUS
        if (i == 0 && home != expect_anchor) begin
          log.error($sformatf("%s: model anchor %0d, expected reader %0d", where, home,
                              expect_anchor));
        end
        if (i < Interfered && home == Out) begin
          log.error($sformatf("%s: model anchor is reader %0d at 0 dB", where, Out));
        end
        wait_beat(bit_beat(s[i], SEC_END, -160));
        if (i == 0) begin
          check_anchor(where, expect_anchor);
        end else if (i < Interfered) begin
          rd("STATUS", 0, v);
          if (int'(v[AnchorLsb+:2]) == Out) begin
            log.error($sformatf("%s: STATUS.ANCHOR is reader %0d at 0 dB", where, Out));
          end
        end
      end
      wait_beat(sector_end_beat(s[$]) + 200);
    endtask

    virtual task run();
      real sets[Zones][3] = '{
          '{4.0, 19.7, 36.2},
          '{11.5, 2.3, 27.9},
          '{7.1, 40.6, 15.4},
          '{22.8, 9.3, 46.0}
      };

      // first reader of rank 0 to 2 in the zone entry's order, clean here
      int expect_anchor = Out == 0 ? 1 : 0;
      ratio_nominal = 0.70;
      offset        = 0.0;
      bring_up(381, 0);
      for (int z = 0; z < Zones; z++) begin
        for (int r = 0; r < MaxReaders; r++) begin
          delay[r]       = sets[z][r];
          delay_error[r] = r == expect_anchor ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
          // calibration finds reader Out straddling the next track in this zone
          reader_rank[r] = r == Out ? RankOut : 0;
        end
        run_zone(z, expect_anchor);
      end
      drain();
      notes.push_back($sformatf(
                      "%0d zones of %0d sectors, reader %0d ranked 3 at 0 dB with the adjacent preamble in sectors 0 to %0d, on its own track from %0d, moved %.2f sample on odd sectors",
                      Zones, Sectors, Out, Interfered - 1, Interfered, Move));
      notes.push_back($sformatf(
                      "reader %0d kept its offset on %0d of %0d first sectors, corrected on %0d of %0d sectors after the transition",
                      Out, kept_first, Zones, corrected_late, Zones * (Sectors - Transition - 1)));
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_trk_test_create(string name, urn_env env);
    urn_test_mixed   t_mixed;
    urn_test_dstep   t_dstep;
    urn_test_anchor  t_anchor;
    urn_test_rankout t_rankout;
    case (name)
      "mixed": begin
        t_mixed = new(env);
        return t_mixed;
      end
      "dstep": begin
        t_dstep = new(env);
        return t_dstep;
      end
      "anchor": begin
        t_anchor = new(env);
        return t_anchor;
      end
      "rankout": begin
        t_rankout = new(env);
        return t_rankout;
      end
      default: return null;
    endcase
  endfunction

endpackage
