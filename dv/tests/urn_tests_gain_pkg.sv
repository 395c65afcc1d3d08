// =============================================================================
// urn_tests_gain_pkg.sv
// Gain restore tests
// =============================================================================

package urn_tests_gain_pkg;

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

  // data spans judged after an event, in bits from the first data bit
  localparam int HeadBits = 300;
  localparam int TailBits = 500;

  // The output's gain against the written bits must be within GainTol of
  // the target's level (main tap / 16, datasheet, section 7.5). A gain off
  // by 3% adds (0.03)^2, -30 dB of the main tap, to the error, so the error
  // stays near that of a sector with every reader at this noise. The MMSE
  // combiner's own shortfall in gain is below 1% here.
  localparam real GainTol = 0.03;

  // The error over the last span may exceed the mean of the sectors with
  // every reader by the loss that the solver gives for the readers that are
  // out, plus ErrMargin. The margin covers the 3% gain above (0.4 dB at
  // -20 dB) and the kept branches, which are scaled and not solved again for
  // the readers left. The first span is judged on its gain alone, because a
  // restore restarts the acquisition steps (datasheet, section 8.9.3) for
  // mu_switch bits, and their misadjustment raises the error there.
  localparam real ErrMargin = 4.0;

  // ===========================================================================
  // Base: spans of the output against the written bits
  // ===========================================================================

  class urn_gain_test extends urn_rel_test;
    // sectors to judge once the stream is complete, each with its
    // reference sector, the solver's loss for its readers out and the level
    int    judge_sector[$];
    int    judge_ref[$];
    real   judge_loss[$];
    real   judge_level[$];
    string judge_what[$];
    int    judged;
    int    measured;
    real   loss_db[int];  // MMSE loss of the zone's channel by readers out
    real   gain_low;
    real   gain_high;
    real   err_worst;

    function new(urn_env env);
      super.new(env);
      data_len  = 2048;
      sigma     = 0.5;
      gain_low  = 1.0e9;
      gain_high = 0.0;
      err_worst = -1.0e9;
    endfunction

    // output level of the target's main tap
    function real level();
      return real'(urn_prog_zone_value(cur_zone, ZF_TARGET, 0)) / 16.0;
    endfunction

    // Least-squares gain of data samples first to last - 1 of sector i
    // against the solver's target on the written bits, at the shift that
    // puts the first data sample on the first data bit. The error is taken
    // against the target at the level lev, as the detector sees it, in dB of
    // the main tap. Returns the number of samples, zero without sync.
    function int span_fit(int i, int first, int last, real lev, output real gain,
                          output real err_db);
      urn_sector_rec_t rec;
      urn_plan_t       p;
      longint          data_bit;
      int              d0, n;
      real             oy, yy, ee;
      gain   = 0.0;
      err_db = 999.0;
      if (i >= env.sb.sectors.size() || i >= plan.size() || plan[i].gen == null) begin
        return 0;
      end
      rec = env.sb.sectors[i];
      p   = plan[i];
      if (!rec.sync_found) begin
        return 0;
      end
      d0       = rec.data_first - rec.first_sample;
      data_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      oy       = 0.0;
      yy       = 0.0;
      ee       = 0.0;
      n        = 0;
      for (int k = d0 + first; k < d0 + last && k < rec.samples; k++) begin
        real o = real'(env.sb.sample_q[rec.first_sample+k]);
        real y = target_out(p, data_bit, k, d0, 0);
        oy += o * y;
        yy += y * y;
        ee += (o / lev - y) * (o / lev - y);
        n++;
      end
      if (n == 0 || yy <= 0.0) begin
        return 0;
      end
      gain   = oy / yy;
      err_db = 10.0 * $log10(ee / n + 1.0e-12);
      return n;
    endfunction

    // A sector after an event, judged against reference sector ref_sector
    // with every reader, with the readers of gone out of the sector
    function void judge(int i, int ref_sector, int gone, string what);
      if (!loss_db.exists(gone)) begin
        log.error($sformatf("%s: no solver's loss for readers %0b", what, gone), 1'b1);
        return;
      end
      judge_sector.push_back(i);
      judge_ref.push_back(ref_sector);
      judge_loss.push_back(loss_db[gone]);
      judge_level.push_back(level());
      judge_what.push_back(what);
    endfunction

    // mean error of the two spans of a reference sector
    function bit reference(int i, real lev, output real err_db);
      real gain, span_db, sum;
      int  spans[2][2] = '{'{0, HeadBits}, '{data_len - TailBits, data_len}};
      sum = 0.0;
      foreach (spans[j]) begin
        if (span_fit(i, spans[j][0], spans[j][1], lev, gain, span_db) != spans[j][1] - spans[j][0])
        begin
          log.error($sformatf("reference sector %0d: bits %0d to %0d not on the stream", i,
                              spans[j][0], spans[j][1]), 1'b1);
          return 1'b0;
        end
        sum += $pow(10.0, span_db / 10.0);
        log.info($sformatf("reference sector %0d, bits %0d to %0d: gain %.3f of the target's level, error %.2f dB",
                           i, spans[j][0], spans[j][1], gain / lev, span_db));
      end
      err_db = 10.0 * $log10(sum / 2.0);
      return 1'b1;
    endfunction

    // first and last spans of every sector to judge against the limits
    function void judge_all();
      int last_ref = -1;
      real ref_db;
      bit  ref_ok;
      foreach (judge_sector[q]) begin
        real   gain, err_db, ratio_to_level, limit, lev;
        int    i = judge_sector[q];
        string what = judge_what[q];
        int    spans[2][2] = '{'{0, HeadBits}, '{data_len - TailBits, data_len}};
        lev = judge_level[q];
        if (judge_ref[q] != last_ref) begin
          ref_ok   = reference(judge_ref[q], lev, ref_db);
          last_ref = judge_ref[q];
        end
        if (!ref_ok) begin
          log.error($sformatf("%s: sector %0d has no reference", what, i), 1'b1);
          continue;
        end
        limit = ref_db + judge_loss[q] + ErrMargin;
        foreach (spans[j]) begin
          judged++;
          if (span_fit(i, spans[j][0], spans[j][1], lev, gain, err_db) != spans[j][1] - spans[j][0])
          begin
            log.error($sformatf("%s: sector %0d, bits %0d to %0d not on the stream, so the gain cannot be taken",
                                what, i, spans[j][0], spans[j][1]), 1'b1);
            continue;
          end
          measured++;
          ratio_to_level = gain / lev;
          gain_low  = ratio_to_level < gain_low ? ratio_to_level : gain_low;
          gain_high = ratio_to_level > gain_high ? ratio_to_level : gain_high;
          if (j == 1) begin
            err_worst = err_db - limit > err_worst ? err_db - limit : err_worst;
          end
          log.info($sformatf("%s: sector %0d, bits %0d to %0d: gain %.3f of the target's level, error %.2f dB (reference %.2f dB, solver's loss %.2f dB)",
                             what, i, spans[j][0], spans[j][1], ratio_to_level, err_db, ref_db,
                             judge_loss[q]));
          if (ratio_to_level < 1.0 - GainTol || ratio_to_level > 1.0 + GainTol) begin
            log.error($sformatf("%s: sector %0d, bits %0d to %0d: gain %.3f of the target's level, outside 1 +- %.2f",
                                what, i, spans[j][0], spans[j][1], ratio_to_level, GainTol), 1'b1);
          end
          if (j == 1 && err_db > limit) begin
            log.error($sformatf("%s: sector %0d, bits %0d to %0d: error %.2f dB above the limit of %.2f dB (reference %.2f dB, solver's loss %.2f dB)",
                                what, i, spans[j][0], spans[j][1], err_db, limit, ref_db,
                                judge_loss[q]), 1'b1);
          end
        end
      end
    endfunction

    // Readers of equal level with no side track, so that every branch
    // carries an equal share of the gain. The solver's MMSE with each reader
    // silenced in turn gives the loss of that reader.
    function void equal_channel(int seed);
      real full;
      make_channel(seed);
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 1.0, 0.0);
      end
      loss_db.delete();
      loss_db[0] = 0.0;
      full = urn_gen_solve(env.gen, 16, 3, 6000);
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 0.0, 0.0);
        loss_db[1<<r] = 10.0 * $log10(urn_gen_solve(env.gen, 16, 3, 6000) / full);
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 1.0, 0.0);
      end
    endfunction

    // zone entry with the dead detection of the reports
    function void program_gain_zone(int zone, int preset_set);
      program_zone_with(zone, preset_set, '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL}, '{16, 8});
    endfunction

    // CTRL with the coefficients frozen or free, committed now
    task set_freeze(bit coef);
      urn_prog_ctrl(1, coef ? FREEZE_COEF : 0, 8);
      urn_prog_commit();
      apb_flush();
    endtask

    // the zone entry rewritten with a reader enable, optionally with CTRL in
    // the same commit
    task set_readers(int readers, int ctrl_freeze = -1);
      urn_prog_zone_field(cur_zone, ZF_READER_EN, 0, readers);
      urn_prog_zone_write(cur_zone);
      if (ctrl_freeze >= 0) begin
        urn_prog_ctrl(1, ctrl_freeze, 8);
      end
      urn_prog_commit();
      apb_flush();
    endtask

    task expect_mask(string where, int want);
      int mask = int'(urn_model_probe(env.model, PROBE_MASK));
      if (mask != want) begin
        log.error($sformatf("%s: reader mask %0b, expected %0b", where, mask, want));
      end
    endtask

    // The spans are judged after the final check, which takes the last
    // beats of a stream judged on the model.
    virtual function void finish();
      super.finish();
      judge_all();
      if (judged == 0) begin
        log.error("no span was judged", 1'b1);
      end else if (measured != 0) begin
        log.info($sformatf("%0d spans judged, %0d on the stream: gain %.3f to %.3f of the target's level, last-span error %.2f dB from its limit at worst",
                           judged, measured, gain_low, gain_high, err_worst));
      end else begin
        log.info($sformatf("%0d spans judged, none on the stream", judged));
      end
    endfunction
  endclass

  // ===========================================================================
  // freezeloss: the last reader dies under a coefficient freeze, and the
  // freeze is lifted with the reader still dead
  // ===========================================================================

  class urn_test_freezeloss extends urn_gain_test;
    localparam int DeathBit = 300;
    localparam int After    = 3;

    function new(urn_env env);
      super.new(env);
    endfunction

    virtual task run();
      int s[3 + After];
      int last = num_readers - 1;
      int all = (1 << num_readers) - 1;
      bring_up(611, 0);
      equal_channel(612);
      program_gain_zone(1, 1);
      enter_zone(1);
      clear_sticky();

      // sector 1 is the reference, sector 2 frozen with the death in it
      foreach (s[k]) begin
        s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
        if (k == 2) begin
          no_lock();
          outcome[$] = OutAny;
        end
      end
      urn_gen_set_dead(env.gen, last, bit_beat(s[2], SEC_DATA, DeathBit), GEN_NO_SIGNAL);

      wait_beat(bit_beat(s[1], SEC_DATA, data_len / 2));
      set_freeze(1'b1);
      wait_beat(bit_beat(s[2], SEC_DATA, DeathBit + 200));
      expect_mask("after the death", all & ~(1 << last));
      expect_bit("STICKY", 0, bit_of(EV_DEAD, last), 1'b1, $sformatf("DEAD[%0d]", last));

      // the freeze lifted while the reader stays dead
      set_freeze(1'b0);
      run_sectors();
      drain();
      expect_mask("at the end", all & ~(1 << last));

      for (int k = 3; k < 3 + After; k++) begin
        judge(k, 1, 1 << last, $sformatf("reader %0d dead, freeze lifted", last));
      end
    endtask
  endclass

  // ===========================================================================
  // freezemask: one commit lifts the freeze and drops a reader from the
  // zone entry after a frozen sector
  // ===========================================================================

  class urn_test_freezemask extends urn_gain_test;
    localparam int Dropped = 0;
    localparam int After   = 2;

    function new(urn_env env);
      super.new(env);
    endfunction

    virtual task run();
      int s[3 + After];
      int all = (1 << num_readers) - 1;
      bring_up(621, 0);
      equal_channel(622);
      program_gain_zone(1, 1);
      enter_zone(1);

      foreach (s[k]) begin
        s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
      end

      // sector 2 frozen, and the commit in it takes effect at sector 3
      wait_beat(bit_beat(s[1], SEC_DATA, data_len / 2));
      set_freeze(1'b1);
      wait_beat(bit_beat(s[2], SEC_DATA, data_len / 2));
      set_readers(all & ~(1 << Dropped), 0);
      wait_beat(bit_beat(s[3], SEC_DATA, 100));
      expect_mask("sector 3", all & ~(1 << Dropped));
      run_sectors();
      drain();

      for (int k = 3; k < 3 + After; k++) begin
        judge(k, 1, 1 << Dropped, $sformatf("reader %0d dropped with the freeze lifted", Dropped));
      end
    endtask
  endclass

  // ===========================================================================
  // twoloss: reader 0 leaves the zone entry and reader 1 dies in the next
  // sector, then both return
  // ===========================================================================

  class urn_test_twoloss extends urn_gain_test;
    localparam int DeathBit = 700;
    localparam int After    = 2;

    function new(urn_env env);
      super.new(env);
      ratio_nominal = 0.48;
    endfunction

    // Reader 0 leaves the entry at the start of sector 2 and reader 1 dies
    // in it. DEAD[1] is cleared after sector 2 and reader 0 is back in the
    // entry from sector 3.
    task run_three();
      int s[3 + After];
      int all = 7;
      foreach (s[k]) begin
        s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
      end
      urn_gen_set_dead(env.gen, 1, bit_beat(s[2], SEC_DATA, DeathBit), GEN_NO_SIGNAL);

      wait_beat(bit_beat(s[1], SEC_DATA, data_len / 2));
      set_readers(all & ~1);
      wait_beat(bit_beat(s[2], SEC_DATA, DeathBit + 200));
      expect_mask("sector 2 after the death", 3'b100);
      set_readers(all);
      wait_beat(sector_end_beat(s[2]) + 1);
      urn_gen_set_dead(env.gen, 1, 0, GEN_ALIVE);
      wr("STICKY", 0, bit_of(EV_DEAD, 1));
      wait_cycles(4);
      expect_mask("DEAD[1] cleared", 3'b110);
      wait_beat(bit_beat(s[3], SEC_DATA, 100));
      expect_mask("sector 3", all);
      run_sectors();
      drain();

      for (int k = 3; k < 3 + After; k++) begin
        judge(k, 1, 0, "both readers back");
      end
    endtask

    // Reader 0 leaves the entry at the start of sector 2 and reader 1, the
    // last one live, dies in it. DEAD[1] is cleared after sector 2, so
    // reader 1 carries sector 3 alone, and reader 0 is back from sector 4.
    task run_two();
      int s[4 + After];
      int all = 3;
      foreach (s[k]) begin
        s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
        if (k == 2) begin
          no_lock();
          outcome[$] = OutAny;
        end
      end
      urn_gen_set_dead(env.gen, 1, bit_beat(s[2], SEC_DATA, DeathBit), GEN_NO_SIGNAL);

      wait_beat(bit_beat(s[1], SEC_DATA, data_len / 2));
      set_readers(all & ~1);
      wait_beat(bit_beat(s[2], SEC_DATA, DeathBit + 200));
      expect_mask("sector 2 after the death", 2'b00);
      wait_beat(sector_end_beat(s[2]) + 1);
      urn_gen_set_dead(env.gen, 1, 0, GEN_ALIVE);
      wr("STICKY", 0, bit_of(EV_DEAD, 1));
      wait_cycles(4);
      expect_mask("DEAD[1] cleared", 2'b10);
      wait_beat(bit_beat(s[3], SEC_DATA, data_len / 2));
      set_readers(all);
      wait_beat(bit_beat(s[4], SEC_DATA, 100));
      expect_mask("sector 4", all);
      run_sectors();
      drain();

      judge(3, 1, 1, "reader 1 back alone");
      for (int k = 4; k < 4 + After; k++) begin
        judge(k, 1, 0, "both readers back");
      end
    endtask

    virtual task run();
      bring_up(631, 0);
      equal_channel(632);
      program_gain_zone(1, 1);
      enter_zone(1);
      clear_sticky();
      if (num_readers == 3) begin
        run_three();
      end else begin
        run_two();
      end
    endtask
  endclass

  // ===========================================================================
  // restorelevel: a random reader leaves the zone entry at a sector start
  // and returns at the next, twice in each of three zones
  // ===========================================================================

  class urn_test_restorelevel extends urn_gain_test;
    localparam int Zones  = 3;
    localparam int Leaves = 2;

    function new(urn_env env);
      super.new(env);
    endfunction

    // Sector 1 of a zone is the reference, sectors 2 and 4 are without a
    // reader, and sectors 3 and 5 have it back.
    virtual task run();
      real rates[Zones] = '{0.45, 0.70, 0.95};
      int  all = (1 << num_readers) - 1;
      ratio_nominal = rates[0];
      bring_up(641, 0);
      for (int z = 0; z < Zones; z++) begin
        int s[2 + 2 * Leaves];
        int first = plan.size();
        int gone[Leaves];
        ratio_nominal = rates[z];
        equal_channel(642 + z);
        program_gain_zone(1 + z, 1 + z);
        enter_zone(1 + z);
        foreach (s[k]) begin
          s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
        end

        for (int e = 0; e < Leaves; e++) begin
          gone[e] = $urandom_range(num_readers - 1);
          wait_beat(bit_beat(s[2*e+1], SEC_DATA, data_len / 2));
          set_readers(all & ~(1 << gone[e]));
          wait_beat(bit_beat(s[2*e+2], SEC_DATA, data_len / 2));
          expect_mask($sformatf("zone %0d sector %0d", 1 + z, 2 * e + 2), all & ~(1 << gone[e]));
          set_readers(all);
        end
        wait_beat(sector_end_beat(s[1+2*Leaves]) + 100);
        drain();

        for (int e = 0; e < Leaves; e++) begin
          judge(first + 2 * e + 2, first + 1, 1 << gone[e], $sformatf("zone %0d at %.2f, reader %0d out",
                                                           1 + z, rates[z], gone[e]));
          judge(first + 2 * e + 3, first + 1, 0, $sformatf("zone %0d at %.2f, reader %0d back", 1 + z,
                                                rates[z], gone[e]));
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_gain_test_create(string name, urn_env env);
    urn_test_freezeloss   t_freezeloss;
    urn_test_freezemask   t_freezemask;
    urn_test_twoloss      t_twoloss;
    urn_test_restorelevel t_restorelevel;
    case (name)
      "freezeloss": begin
        t_freezeloss = new(env);
        return t_freezeloss;
      end
      "freezemask": begin
        t_freezemask = new(env);
        return t_freezemask;
      end
      "twoloss": begin
        t_twoloss = new(env);
        return t_twoloss;
      end
      "restorelevel": begin
        t_restorelevel = new(env);
        return t_restorelevel;
      end
      default: return null;
    endcase
  endfunction

endpackage
