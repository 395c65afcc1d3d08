// =============================================================================
// urn_tests_ref_pkg.sv
// Period refinement and lock-edge tests
// =============================================================================

package urn_tests_ref_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;
  import urn_tests_trk_pkg::*;
  import urn_tests_rel_pkg::*;

  // fields of the refinement probe
  localparam int RefLateMask  = 32'h1f;
  localparam int RefCandLsb   = 8;
  localparam int RefBadLsb    = 12;
  localparam int RefMemberLsb = 16;
  localparam int RefPulseBit  = 20;
  localparam int RefTakenBit  = 21;
  localparam real PeriodOne   = 4194304.0;

  // one model sector start and what its refinement did
  typedef struct {
    int     start;
    int     late;
    int     cand;
    int     bad;
    int     member;
    bit     pulse;
    bit     taken;
    longint period_step;
    longint phase_step;
    longint period_before;
  } urn_ref_rec_t;

  // what a sector of the plan is built to reach, -1 where it does not matter
  typedef struct {
    string name;
    int    late;
    int    step;
    int    out_reader;  // a member whose delay leaves it out of the late phasor
    int    bad_reader;  // a candidate dropped by TA or the mask
  } urn_ref_goal_t;

  // ===========================================================================
  // Base: the refinement of every sector from the model's probes
  // ===========================================================================

  class urn_ref_test extends urn_rel_test;
    urn_ref_rec_t  refs[$];
    urn_ref_goal_t goals[$];
    int            written;

    function new(urn_env env);
      super.new(env);
      written = preamble_len;
    endfunction

    function void settle(int i, longint v);
      refs[i].late   = int'(v & RefLateMask);
      refs[i].cand   = int'((v >> RefCandLsb) & 7);
      refs[i].bad    = int'((v >> RefBadLsb) & 7);
      refs[i].member = int'((v >> RefMemberLsb) & 7);
    endfunction

    // The probe holds the previous sector's schedule on the edge that counts
    // a new start, because the estimator takes the start one cycle later.
    task watch_refine();
      forever begin
        longint v;
        @(env.tick);
        v = urn_model_probe(env.model, PROBE_REFINE);
        while (refs.size() < env.sos_cycle.size()) begin
          urn_ref_rec_t rec = '{start: env.sos_cycle[refs.size()], default: 0};
          if (refs.size() != 0) begin
            settle(refs.size() - 1, v);
          end
          refs.push_back(rec);
        end
        if (refs.size() != 0 && v[RefPulseBit]) begin
          refs[refs.size()-1].pulse = 1'b1;
        end
        if (refs.size() != 0 && v[RefTakenBit]) begin
          refs[refs.size()-1].taken         = 1'b1;
          refs[refs.size()-1].period_step   = urn_model_probe(env.model, PROBE_REF_PERIOD);
          refs[refs.size()-1].phase_step    = urn_model_probe(env.model, PROBE_REF_PHASE);
          refs[refs.size()-1].period_before = urn_model_probe(env.model, PROBE_PERIOD);
        end
      end
    endtask

    function void goal(string name, int late = -1, int step = -1, int out_reader = -1,
                       int bad_reader = -1);
      goals.push_back('{name, late, step, out_reader, bad_reader});
    endfunction

    // sector format with the preamble length register at p_reg, the written
    // preamble at w_len and the sync window reaching as far past the mark
    function void set_format(int p_reg, int w_len);
      preamble_len = p_reg;
      written      = w_len;
      sync_window  = w_len - p_reg + 64 > 64 ? w_len - p_reg + 64 : 64;
      program_format();
    endfunction

    function int add_written(int data_bits, urn_outcome_e result);
      int s = urn_gen_add_sector(env.gen, lead_bits, written, sync_pattern, sync_len, data_bits);
      note_sector(s, env.gen, result);
      return s;
    endfunction

    function int add_written_after(int gap_beats, int data_bits, urn_outcome_e result);
      int prev = gen_sector[$];
      int fall = urn_gen_sector_beat(env.gen, prev, SEC_FALL);
      longint end_bit = urn_gen_sector_bit(env.gen, prev, SEC_END);
      longint want = longint'($ceil((8.0 * (fall + gap_beats) - urn_gen_instant(env.gen, 0)) *
                                    ratio()));
      int gap = int'(want - end_bit) - lead_bits;
      void'(urn_gen_add_gap(env.gen, gap > 0 ? gap : 0));
      return add_written(data_bits, result);
    endfunction

    function string mask_text(int m);
      string text = "";
      for (int r = 0; r < num_readers; r++) begin
        text = {text, m[r] ? "1" : "0"};
      end
      return text;
    endfunction

    function string signed_text(real v, string unit);
      return $sformatf("%s%.4f%s", v < 0.0 ? "-" : "+", v < 0.0 ? -v : v, unit);
    endfunction

    // the step and the NCO period against the written rate, per sector
    function void report_refs();
      for (int i = 0; i < refs.size(); i++) begin
        urn_ref_rec_t rec = refs[i];
        string what = i < goals.size() ? goals[i].name : "";
        real   rate = i < plan.size() ? plan[i].ratio : 0.0;
        if (rec.taken && rec.period_before != 0) begin
          real ahead = real'(rec.period_before) / PeriodOne * rate - 1.0;
          real behind = real'(rec.period_before + rec.period_step) / PeriodOne * rate - 1.0;
          notes.push_back($sformatf(
                          "REFINE sector %0d (%s): %0d late cycles, candidates %s, dropped %s, members %s, period step %s, phase step %s, NCO period %s off the written rate before and %s after",
                          i, what, rec.late, mask_text(rec.cand), mask_text(rec.bad),
                          mask_text(rec.member),
                          signed_text(100.0 * real'(rec.period_step) / real'(rec.period_before), "%"),
                          signed_text(real'(rec.phase_step) / PeriodOne, " sample"),
                          signed_text(100.0 * ahead, "%"), signed_text(100.0 * behind, "%")));
        end else begin
          notes.push_back($sformatf(
                          "REFINE sector %0d (%s): %0d late cycles, candidates %s, dropped %s, members %s, %s",
                          i, what, rec.late, mask_text(rec.cand), mask_text(rec.bad),
                          mask_text(rec.member), rec.pulse ? "pulse refused by timing recovery" :
                          "no step"));
        end
      end
    endfunction

    // every sector reached what it was built for
    function void judge_goals();
      if (refs.size() != goals.size()) begin
        log.error($sformatf("%0d sector starts for %0d planned sectors", refs.size(),
                            goals.size()), 1'b1);
      end
      for (int i = 0; i < refs.size() && i < goals.size(); i++) begin
        urn_ref_rec_t  rec = refs[i];
        urn_ref_goal_t g = goals[i];
        if (g.late >= 0 && rec.late != g.late) begin
          log.error($sformatf("sector %0d (%s): %0d late cycles, built for %0d", i, g.name,
                              rec.late, g.late), 1'b1);
        end
        if (g.step >= 0 && rec.taken != g.step[0]) begin
          log.error($sformatf("sector %0d (%s): refinement %s, built for %s", i, g.name,
                              rec.taken ? "taken" : "not taken", g.step ? "one" : "none"), 1'b1);
        end
        if (g.out_reader >= 0 && g.out_reader < num_readers &&
            (!rec.member[g.out_reader] || rec.cand[g.out_reader])) begin
          log.error($sformatf("sector %0d (%s): reader %0d member %0b and candidate %0b, built to be a member left out",
                              i, g.name, g.out_reader, rec.member[g.out_reader],
                              rec.cand[g.out_reader]), 1'b1);
        end
        if (g.bad_reader >= 0 && (!rec.cand[g.bad_reader] || !rec.bad[g.bad_reader])) begin
          log.error($sformatf("sector %0d (%s): reader %0d candidate %0b and dropped %0b, built to be a candidate dropped in the late phasor",
                              i, g.name, g.bad_reader, rec.cand[g.bad_reader],
                              rec.bad[g.bad_reader]), 1'b1);
        end
      end
    endfunction

    virtual function void finish();
      if (refs.size() != 0) begin
        settle(refs.size() - 1, urn_model_probe(env.model, PROBE_REFINE));
      end
      report_refs();
      super.finish();
    endfunction
  endclass

  // ===========================================================================
  // refine: the corners of the late phasor and the refinement step
  // ===========================================================================

  class urn_test_refine extends urn_ref_test;
    localparam int TaLateBeat   = 14;  // beats after the rise, inside the late phasor
    localparam int DeathBeat    = 13;
    localparam int CutFrom      = 40;
    localparam int CutTo        = 63;
    localparam int CutWritten   = 420;
    localparam real TaAmp       = 28.0;
    localparam real TaTau       = 2.0;
    localparam real StepLimit   = 1.0;  // samples

    int zone;
    int extra_fields[$];  // zone fields of the next case only
    int extra_values[$];

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("close_with_erasure");
    endfunction

    // a zone of its own for each case, with its channel and format
    task start_case(int seed, real nominal, real ofs, real d0, real d1, real d2, int p_reg,
                    int w_len);
      zone++;
      ratio_nominal = nominal;
      offset        = ofs;
      delay[0]      = d0;
      delay[1]      = d1;
      delay[2]      = d2;
      set_format(p_reg, w_len);
      make_channel(seed);
      program_zone_with(zone, zone % 4, extra_fields, extra_values);
      extra_fields.delete();
      extra_values.delete();
      enter_zone(zone);
    endtask

    task finish_case(int s);
      wait_beat(sector_end_beat(s) + 200);
    endtask

    virtual task run();
      int s, rise, last;
      int dead_mask;
      fork
        watch_refine();
      join_none
      ratio_nominal = 0.97;
      offset        = 0.01;
      bring_up(701, 0);
      clear_sticky();

      // preamble register below the written preamble: 3 and 4 late cycles
      start_case(702, 0.97, 0.01, 0.0, 13.4, 29.8, 112, 160);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, P 112", 0, 0);
      finish_case(s);
      start_case(703, 0.97, 0.01, 0.0, 13.4, 29.8, 116, 160);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, P 116", 4, 1);
      finish_case(s);
      start_case(704, 0.40, -0.01, 0.0, 13.4, 29.8, 128, 160);
      s = add_written(data_len, OutDone);
      goal("40% - 1%, P 128", 4, 1);
      finish_case(s);

      // 200-bit preambles, cut at 16 cycles
      start_case(705, 0.40, -0.01, 0.0, 13.4, 29.8, 200, 200);
      s = add_written(data_len, OutDone);
      goal("40% - 1%, P 200", 16, 1);
      finish_case(s);
      start_case(706, 0.97, 0.01, 0.0, 13.4, 29.8, 200, 200);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, P 200", 16, 1);
      finish_case(s);

      // every reader delayed by 45 samples or more leaves fewer than 4 cycles
      start_case(707, 0.97, 0.01, 45.4, 47.3, 46.1, 160, 160);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, delays from 45.4", 0, 0);
      finish_case(s);

      // The reader of zero delay has the longest lever and the others stay
      // out. A TA on it inside the late phasor then leaves no member. It is
      // ranked behind reader 1, so that the TA does not fall on the anchor,
      // and the written preamble runs 80 bits past the register's, so that
      // the TA has ended before the mark. Over the mark it lost sync.
      reader_rank = '{1, 0, 0};
      start_case(708, 0.97, 0.01, 0.0, 13.4, 29.8, 160, 240);
      reader_rank = '{0, 0, 0};
      s = add_written(data_len, OutDone);
      goal("97% + 1%, delayed readers out", -1, 1, 1);
      s = add_written_after(40, data_len, OutDone);
      goal("97% + 1%, TA on the only candidate", -1, 0, -1, 0);
      urn_gen_add_ta(env.gen, 0, urn_gen_sector_beat(env.gen, s, SEC_RISE) + TaLateBeat, TaAmp,
                     TaTau);
      finish_case(s);

      // readers within one cycle of each other share the end, and a TA on the
      // last of them inside the late phasor leaves the others
      last = num_readers - 1;
      start_case(709, 0.97, 0.01, 0.0, 0.6, 13.4, 200, 200);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, TA on one of the candidates", 16, 1, -1, last);
      urn_gen_add_ta(env.gen, last, urn_gen_sector_beat(env.gen, s, SEC_RISE) + TaLateBeat,
                     TaAmp, TaTau);
      finish_case(s);

      // the same readers, the last declared dead and masked inside the late phasor
      extra_fields = '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL};
      extra_values = '{3, 6};
      start_case(710, 0.97, 0.01, 0.0, 0.6, 13.4, 200, 200);
      s = add_written(data_len, OutDone);
      goal("97% + 1%, last reader masked", 16, 1, -1, last);
      urn_gen_set_dead(env.gen, last, urn_gen_sector_beat(env.gen, s, SEC_RISE) + DeathBeat,
                       GEN_NO_SIGNAL);
      finish_case(s);
      dead_mask = bit_of(EV_DEAD, last);
      expect_bit("STICKY", 0, dead_mask, 1'b1, $sformatf("DEAD[%0d]", last));
      wr("STICKY", 0, dead_mask);
      wait_cycles(4);
      if (((urn_model_probe(env.model, PROBE_MASK) >> last) & 1) == 0) begin
        log.error($sformatf("reader %0d stays masked after DEAD[%0d] was cleared", last, last));
      end

      // Read gate falls in the preamble and rises again, so the next start
      // comes PIPE_CLEAR beats after the first, while its refinement is due.
      start_case(711, 0.40, -0.01, 0.0, 13.4, 29.8, 200, CutWritten);
      s = add_written(data_len, OutAbort);
      no_lock();
      goal("40% - 1%, start inside the schedule", 16, 0);
      rise = urn_gen_sector_beat(env.gen, s, SEC_RISE);
      env.ctl.cut_from.push_back(rise + CutFrom);
      env.ctl.cut_to.push_back(rise + CutTo);
      note_sector(s, env.gen, OutDone);
      plan[$].start_after = rise + CutTo;
      goal("40% - 1%, restarted in the preamble", -1, 1);
      finish_case(s);
      env.ctl.cut_from.delete();
      env.ctl.cut_to.delete();

      // A delay step of one sample on every reader after the window turns the
      // late phasor by a quarter cycle, so the refinement lies beyond its limit
      // and is dropped. A step of 0.48 sample, near the least that crosses
      // the limit, left the loop near its unstable point and the sector without
      // sync on the model, and a whole bit leaves it near lock. The instants
      // then slip one bit in the preamble, so the sector's no-loss count is not
      // taken.
      start_case(717, 0.97, 0.01, 0.0, 13.4, 29.8, 200, 200);
      s = add_written(data_len, OutDone);
      plan[$].no_count = 1'b1;
      goal("97% + 1%, delay step beyond the limit", 16, 0);
      for (int r = 0; r < num_readers; r++) begin
        urn_gen_set_delay_step(env.gen, r, urn_gen_sector_beat(env.gen, s, SEC_RISE) + DeathBeat,
                               StepLimit);
      end
      finish_case(s);

      // the ends of the rate range and the stress point
      start_case(712, 0.40, -0.01, 0.0, 13.4, 29.8, 160, 160);
      s = add_written(data_len, OutDone);
      goal("40% - 1%");
      finish_case(s);
      start_case(713, 0.97, 0.01, 0.0, 13.4, 29.8, 160, 160);
      s = add_written(data_len, OutDone);
      goal("97% + 1%");
      finish_case(s);
      start_case(714, 0.98, 0.0, 0.0, 13.4, 29.8, 160, 160);
      s = add_written(data_len, OutDone);
      goal("98%");
      finish_case(s);

      // written rates several tenths off the zone's, one reader 5 dB down
      ratio_nominal = 0.70;
      offset        = 0.006;
      zone++;
      set_format(160, 160);
      delay[0] = 0.0;
      delay[1] = 13.4;
      delay[2] = 29.8;
      make_channel(715);
      urn_gen_set_reader_sir(env.gen, 1, 5.0);
      program_zone(zone, zone % 4);
      enter_zone(zone);
      s = add_written(data_len, OutDone);
      goal("70% + 0.6%, reader 1 at 5 dB");
      finish_case(s);
      start_case(716, 0.97, -0.006, 0.0, 13.4, 29.8, 160, 160);
      s = add_written(data_len, OutDone);
      goal("97% - 0.6%");
      finish_case(s);

      drain();
      expect_sticky(EV_ABORT, 1'b1);
      judge_goals();
    endtask
  endclass

  // ===========================================================================
  // lockedge: slips at the top of the rate range with one clean reader, and
  // with two readers of which one is 5 dB down
  // ===========================================================================

  class urn_test_lockedge extends urn_ref_test;
    localparam int  Sectors = 16;  // per case
    localparam int  TaBit   = 10;
    localparam real TaAmp   = 28.0;
    localparam real TaTau   = 2.0;
    localparam int  MaxTa   = 8;
    localparam real Sir     = 5.0;
    localparam int  Cases   = 4;

    int    case_of[$];
    string case_name[Cases];

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      real sets[4][3] = '{
          '{0.0, 13.4, 29.8},
          '{0.0, 47.6, 23.3},
          '{0.0, 30.4, 47.1},
          '{0.0, 44.2, 40.5}
      };
      real rates[2] = '{0.97, 0.98};
      real offsets[2] = '{0.01, 0.0};
      int zone = 0;
      case_name = '{"97% + 1%, reader 0 alone", "98%, reader 0 alone",
                    "97% + 1%, reader 1 at 5 dB", "98%, reader 1 at 5 dB"};
      fork
        watch_refine();
      join_none
      ratio_nominal = 0.97;
      offset        = 0.01;
      bring_up(801, 0);
      clear_sticky();

      for (int c = 0; c < Cases; c++) begin
        bit lone = c < 2;
        int per_gen = lone ? MaxTa / (num_readers - 1) : Sectors / 2;
        int done = 0;
        ratio_nominal = rates[c % 2];
        offset        = offsets[c % 2];
        while (done < Sectors) begin
          int s;
          zone++;
          for (int r = 0; r < MaxReaders; r++) begin
            delay[r] = sets[zone % 4][r];
          end
          make_channel(802 + zone);
          if (lone) begin
            program_zone(zone, zone % 4);
          end else begin
            // The third reader of urn_tdmr3 carries noise alone and is left
            // out, so that the solver's presets suit the two in use.
            urn_gen_set_reader_sir(env.gen, 1, Sir);
            if (num_readers == 3) begin
              urn_gen_set_reader(env.gen, 2, delay[2], 0.0, 0.0, 0.0, 0.0);
            end
            program_zone_with(zone, zone % 4, '{ZF_READER_EN}, '{3});
          end
          enter_zone(zone);
          for (int i = 0; i < per_gen && done < Sectors; i++) begin
            s = i == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
            goal(case_name[c]);
            case_of.push_back(c);
            done++;
            if (lone) begin
              for (int r = 1; r < num_readers; r++) begin
                urn_gen_add_ta(env.gen, r, bit_beat(s, SEC_PREAMBLE, TaBit), TaAmp, TaTau);
              end
            end
          end
          wait_beat(sector_end_beat(s) + 200);
        end
      end
      drain();
      judge_goals();
    endtask

    virtual function void finish();
      int lost[Cases], nosync[Cases], count[Cases];
      bit seen[int];
      super.finish();
      foreach (slipped[k]) begin
        if (!seen.exists(slipped[k]) && slipped[k] < case_of.size()) begin
          seen[slipped[k]] = 1'b1;
          lost[case_of[slipped[k]]]++;
        end
      end
      foreach (case_of[i]) begin
        count[case_of[i]]++;
        if (i < env.sb.sectors.size() && !env.sb.sectors[i].sync_found) begin
          nosync[case_of[i]]++;
        end
      end
      for (int c = 0; c < Cases; c++) begin
        log.info($sformatf("LOCKEDGE %s: %0d sectors, %0d slipped, %0d without sync",
                           case_name[c], count[c], lost[c], nosync[c]));
      end
    endfunction
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_ref_test_create(string name, urn_env env);
    urn_test_refine   t_refine;
    urn_test_lockedge t_lockedge;
    case (name)
      "refine": begin
        t_refine = new(env);
        return t_refine;
      end
      "lockedge": begin
        t_lockedge = new(env);
        return t_lockedge;
      end
      default: return null;
    endcase
  endfunction

endpackage
