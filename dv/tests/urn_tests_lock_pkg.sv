// =============================================================================
// urn_tests_lock_pkg.sv
// Lock, erased-lane level and weak-reader tests
// =============================================================================

package urn_tests_lock_pkg;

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

  localparam int OneTap   = 8;     // centre of every tap window
  localparam int ProbeTa  = 17;    // readers with ta_o set at the front-end output
  localparam int TaSumOff = 1023;  // largest ta_sum_thr
  localparam int TaOvlThr = 2;     // overload beats that start a TA
  localparam int TaHang   = 4;     // beats a TA holds after the count falls back

  // ===========================================================================
  // Base: one-tap presets and erased spans
  // ===========================================================================

  class urn_lock_test extends urn_rel_test;
    real target[5];
    int  one_tap_coef;
    int  decision_delay;

    // TA entries and exits of each reader at the front-end output, and the
    // beats on which the head drove it with overload, in generator beats
    int  ta_rise[MaxReaders][$];
    int  ta_fall[MaxReaders][$];
    bit  clipped[MaxReaders][int];

    // A single tap fits a 1 + D target only on a step response, so the
    // channel has the erf transition.
    function new(urn_env env);
      super.new(env);
      shape          = GEN_ERF;
      decision_delay = OneTap;
    endfunction

    // mean absolute target output over every bit pattern, main tap 1
    function real target_mean_abs(int len);
      real sum = 0.0;
      for (int p = 0; p < (1 << len); p++) begin
        real y = 0.0;
        for (int j = 0; j < len; j++) begin
          y += target[j] * (((p >> j) & 1) != 0 ? 1.0 : -1.0);
        end
        sum += y < 0.0 ? -y : y;
      end
      return sum / (1 << len);
    endfunction

    // Zone entry with the gain target of the solver, a target of target_len
    // taps and every branch on tap 8 alone at one level. The level puts the
    // mean absolute output on that of the target for ADC samples at the
    // solver's mean absolute level, or at level_abs when it is given (the
    // mean absolute sample at the bit instants, for an output on the
    // target's level). The long runs of the erf channel carry a level that the
    // beat-sum threshold would take for an asperity, so that threshold is set
    // out of reach and the overload count alone finds one.
    function void program_one_tap(int zone, int preset_set, int target_len,
                                  real level_abs = 0.0);
      real mse, mean_abs;
      int  main_tap;
      urn_prog_zone_defaults(zone, ratio_nominal, num_readers);
      for (int r = 0; r < num_readers; r++) begin
        urn_prog_zone_delay(zone, r, delay[r] + delay_error[r]);
        urn_prog_zone_field(zone, ZF_READER_RANK, r, reader_rank[r]);
      end
      mse      = urn_gen_solve(env.gen, 16, target_len, 6000);
      mean_abs = urn_gen_solve_mean_abs(env.gen);
      fe_gain  = 4.0;
      urn_prog_zone_field(zone, ZF_GAIN_TARGET, 0, int'($floor(fe_gain * mean_abs + 0.5)));
      main_tap = urn_prog_zone_value(zone, ZF_TARGET, 0);
      urn_prog_zone_field(zone, ZF_TARGET_LEN, 0, target_len);
      for (int j = 1; j < 5; j++) begin
        urn_prog_zone_field(zone, ZF_TARGET, j, int'($floor(main_tap * target[j] + 0.5)));
      end
      one_tap_coef = int'($floor(128.0 * main_tap * target_mean_abs(target_len) /
                                 (fe_gain * num_readers * (level_abs > 0.0 ? level_abs : mean_abs))
                                 + 0.5));
      for (int r = 0; r < MaxReaders; r++) begin
        for (int t = 0; t < 16; t++) begin
          urn_prog_preset(preset_set, r, t, t == OneTap && r < num_readers ? one_tap_coef : 0);
        end
      end
      urn_prog_zone_field(zone, ZF_PRESET_SEL, 0, preset_set);
      urn_prog_zone_field(zone, ZF_TA_SUM_THR, 0, TaSumOff);
      urn_prog_zone_write(zone);
      urn_prog_preset_write(preset_set);
      cur_preset = preset_set;
      log.info($sformatf("zone %0d: ratio %.4f, target %.3f %.3f %.3f, one-tap coefficient %0d, solver %.2f dB",
                         zone, ratio(), target[0], target[1], target[2], one_tap_coef,
                         10.0 * $log10(mse)));
    endfunction

    // Zone entry of program_one_tap whose front end finds a TA by the
    // overload count alone: ovl_thr counted overload beats start it, and it
    // ends hang beats after the count is back below the threshold.
    function void program_ta_zone(int zone, int preset_set, int target_len, int ovl_thr,
                                  int hang, real level_abs = 0.0);
      program_one_tap(zone, preset_set, target_len, level_abs);
      urn_prog_zone_field(zone, ZF_TA_OVL_THR, 0, ovl_thr);
      urn_prog_zone_field(zone, ZF_TA_HANG, 0, hang);
      urn_prog_zone_write(zone);
    endfunction

    // The solver's combiner for the zone's fixed target in place of the
    // one-tap presets, and its decision delay
    function void program_mmse_presets(int zone, int preset_set);
      void'(urn_gen_solve_fixed(env.gen, 16, 6000, target[1], target[2]));
      urn_prog_preset_from_solver(env.gen, preset_set, zone, fe_gain);
      urn_prog_zone_write(zone);
      urn_prog_preset_write(preset_set);
      decision_delay = urn_gen_solve_centre(env.gen);
    endfunction

    // the sector just added is judged on the zone's target and presets
    function void plan_one_tap();
      urn_plan_t p = plan[$];
      p.taps   = target;
      p.centre = decision_delay;
      plan[$]  = p;
    endfunction

    // Beats of the readers in the mask that clip, and those on which each
    // enters and leaves TA. The front end shows the TA flag of a beat LAT_FE
    // cycles after the head has driven the beat that follows it.
    task watch_ta(int readers);
      bit was[MaxReaders];
      foreach (was[r]) begin
        was[r] = 1'b0;
      end
      forever begin
        longint ta;
        @(env.tick);
        ta = urn_model_probe(env.model, ProbeTa);
        for (int r = 0; r < num_readers; r++) begin
          bit now = ((ta >> r) & 1) != 0;
          if (((readers >> r) & 1) == 0) begin
            continue;
          end
          if (env.head.overload[r]) begin
            clipped[r][int'(env.head.beat)] = 1'b1;
          end
          if (now && !was[r]) begin
            ta_rise[r].push_back(int'(env.head.beat) - int'(LAT_FE));
          end
          if (was[r] && !now) begin
            ta_fall[r].push_back(int'(env.head.beat) - int'(LAT_FE));
          end
          was[r] = now;
        end
      end
    endtask
  endclass

  // ===========================================================================
  // tatwo: one reader clipped in TA over the sync mark, the others clean
  // ===========================================================================

  // Every sector must find its mark from the clean readers alone, deliver
  // the written bits and flag the lanes of the mark as erased.

  class urn_test_tatwo extends urn_lock_test;
    localparam int  TaReader = 0;
    localparam int  Sectors  = 6;
    localparam int  TaLead   = 4;
    localparam real TaTau    = 16.0;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("erased_beat");
    endfunction

    virtual task run();
      int          s[$];
      int          mark_first[$];
      int          mark_last[$];
      logic [31:0] v;
      real         ta_amp = 40.0;
      // +URN_TA_AMP changes the bump for a diagnosis
      void'($value$plusargs("URN_TA_AMP=%f", ta_amp));
      fork
        watch_ta(1 << TaReader);
      join_none
      bring_up(901, 0);

      // 1 + D target, clean readers on one tap each
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};
      make_channel(902);
      program_ta_zone(1, 1, 2, TaOvlThr, TaHang);
      enter_zone(1);
      clear_sticky();

      // The bump clips the reader from four beats before the first mark bit
      // and decays slowly enough to keep it clipping past the last one.
      for (int i = 0; i < Sectors; i++) begin
        s.push_back(i == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone));
        plan_one_tap();
        mark_first.push_back(bit_beat(s[i], SEC_SYNC));
        mark_last.push_back(bit_beat(s[i], SEC_SYNC, sync_len - 1));
        urn_gen_add_ta(env.gen, TaReader, mark_first[i] - TaLead, ta_amp, TaTau);
      end
      run_sectors();
      drain();

      // the asperity must hold the reader in TA over the whole mark
      if (ta_rise[TaReader].size() != Sectors || ta_fall[TaReader].size() != Sectors) begin
        log.error($sformatf("reader %0d entered TA %0d times and left it %0d times in %0d sectors",
                            TaReader, ta_rise[TaReader].size(), ta_fall[TaReader].size(), Sectors),
                  1'b1);
      end
      for (int i = 0; i < Sectors && i < ta_rise[TaReader].size() && i < ta_fall[TaReader].size();
           i++) begin
        int clip_first = -1, clip_last = -1, gaps = 0;
        for (int b = mark_first[i] - 2 * TaLead; b < ta_fall[TaReader][i]; b++) begin
          if (clipped[TaReader].exists(b)) begin
            clip_first = clip_first < 0 ? b : clip_first;
            clip_last  = b;
          end else if (b >= mark_first[i] - TaLead && b <= mark_last[i]) begin
            gaps++;
          end
        end
        notes.push_back($sformatf("sector %0d: reader %0d clips on beats %0d to %0d, in TA on beats %0d to %0d, mark on beats %0d to %0d",
                                  i, TaReader, clip_first, clip_last, ta_rise[TaReader][i],
                                  ta_fall[TaReader][i] - 1, mark_first[i], mark_last[i]));
        if (gaps != 0) begin
          log.error($sformatf("sector %0d: %0d beats without overload between beats %0d and %0d",
                              i, gaps, mark_first[i] - TaLead, mark_last[i]), 1'b1);
        end
        if (ta_rise[TaReader][i] > mark_first[i] || ta_fall[TaReader][i] <= mark_last[i]) begin
          log.error($sformatf("sector %0d: TA on beats %0d to %0d does not cover the mark on beats %0d to %0d",
                              i, ta_rise[TaReader][i], ta_fall[TaReader][i] - 1, mark_first[i],
                              mark_last[i]), 1'b1);
        end
      end

      // the mark's samples are erased, and only on the asperity reader
      for (int i = 0; i < env.sb.sectors.size() && i < Sectors; i++) begin
        urn_sector_rec_t rec = env.sb.sectors[i];
        int first, last, sync_at;
        erased_span(i, first, last);
        sync_at = rec.data_first >= 0 ? rec.data_first - rec.first_sample : -1;
        notes.push_back($sformatf("sector %0d: samples %0d to %0d erased, data from %0d", i, first,
                                  last, sync_at));
        if (first < 0) begin
          log.error($sformatf("sector %0d: no erased beat during the asperity", i));
        end else if (sync_at >= 0 && (first > sync_at - sync_len || last < sync_at - 1)) begin
          log.error($sformatf("sector %0d: erasure on samples %0d to %0d, mark on %0d to %0d", i,
                              first, last, sync_at - sync_len, sync_at - 1));
        end
      end
      for (int r = 0; r < MaxReaders; r++) begin
        rd("TA_COUNT", r, v);
        if (v != (r == TaReader ? Sectors : 0)) begin
          log.error($sformatf("TA_COUNT%0d %0d, expected %0d", r, v, r == TaReader ? Sectors : 0));
        end
      end
      expect_sticky(EV_NO_SYNC, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // weakrdr: one reader with a strong adjacent track, and the output against
  // the MMSE combination over four sectors of one zone
  // ===========================================================================

  class urn_test_weakrdr extends urn_lock_test;
    localparam int  Weak      = 0;
    localparam int  Sectors   = 4;
    localparam int  DataBits  = 4000;
    localparam real SideLevel = 0.9;
    localparam int  CoefMu    = 9;
    localparam int  CoefMuTrk = 12;
    localparam int  MuSwitch  = 2000;
    localparam real GapLimit  = 3.0;

    string table_rows[$];

    function new(urn_env env);
      super.new(env);
      data_len = DataBits;
    endfunction

    // energy of a branch in coefficient LSB squared
    function real block_energy(int r);
      real e = 0.0;
      for (int t = 0; t < 16; t++) begin
        e += real'(snap[r][t]) * real'(snap[r][t]);
      end
      return e;
    endfunction

    // the solver's branch in the same units, after its last solution
    function real solver_energy(int r);
      real e = 0.0;
      real scale = 128.0 * urn_prog_zone_value(cur_zone, ZF_TARGET, 0) / fe_gain;
      for (int t = 0; t < 16; t++) begin
        real c = scale * urn_gen_solve_coef(env.gen, r, t);
        e += c * c;
      end
      return e;
    endfunction

    virtual task run();
      int  s[Sectors];
      real energy[Sectors];
      real preset_energy;
      int  lag, count;
      real gain, mse, ideal, free_ideal;
      real side = SideLevel;
      bring_up(911, 0);

      // Reader 0 sees an adjacent track at 0.9 of its own level. Both tracks
      // are scaled down to keep its peak inside the ADC range, because a
      // clipping reader would be erased as a TA. +URN_SIDE_LEVEL changes the
      // adjacent track for a diagnosis.
      void'($value$plusargs("URN_SIDE_LEVEL=%f", side));
      make_channel(912);
      urn_gen_set_reader(env.gen, Weak, delay[Weak], 0.0, side / (1.0 + side), 1.0 / (1.0 + side),
                         0.0);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};
      program_one_tap(1, 1, 2);
      urn_prog_zone_field(1, ZF_COEF_MU, 0, CoefMu);
      urn_prog_zone_field(1, ZF_COEF_MU_TRK, 0, CoefMuTrk);
      urn_prog_zone_field(1, ZF_MU_SWITCH, 0, MuSwitch);
      urn_prog_zone_write(1);

      // +URN_MMSE_PRESETS starts from the solver's combiner for the zone's
      // target instead, for a diagnosis
      if ($test$plusargs("URN_MMSE_PRESETS")) begin
        program_mmse_presets(1, 1);
      end
      urn_prog_ctrl(1, FREEZE_TARGET, 8);
      enter_zone(1);
      preset_energy = real'(one_tap_coef) * real'(one_tap_coef);

      for (int i = 0; i < Sectors; i++) begin
        s[i] = i == 0 ? add_sector(DataBits, OutDone) : add_sector_after(40, DataBits, OutDone);
        plan_one_tap();
      end
      for (int i = 0; i < Sectors; i++) begin
        wait_beat(sector_end_beat(s[i]) + 100);
        read_snapshot();
        energy[i] = block_energy(Weak);
      end
      drain();

      // second half of every sector against the solver on the same samples
      for (int i = 0; i < Sectors; i++) begin
        mse   = 999.0;
        count = 0;
        if (i < env.sb.sectors.size() && env.sb.sectors[i].sync_found &&
            env.sb.sectors[i].data_samples == DataBits) begin
          mse = sector_mse(i, env.sb.sectors[i].samples - DataBits / 2, lag, count, gain);
        end
        free_ideal = 10.0 * $log10(urn_gen_solve_sector(env.gen, s[i], 16, 3));
        ideal = 10.0 * $log10(urn_gen_solve_sector_fixed(env.gen, s[i], 16, target[1], target[2]));
        table_rows.push_back($sformatf("WEAKRDR  %6d  %7s  %7.2f  %6s  %9.4f  %9.4f  %7.2f", i,
                                       count != 0 ? $sformatf("%.2f", mse) : "no sync", ideal,
                                       count != 0 ? $sformatf("%.2f", mse - ideal) : "-",
                                       energy[i] / preset_energy,
                                       solver_energy(Weak) / preset_energy, free_ideal));
        if (i == Sectors - 1 && (count == 0 || mse > ideal + GapLimit)) begin
          log.error($sformatf("sector %0d: output MSE %.2f dB, solver %.2f dB, limit +%.1f dB", i,
                              mse, ideal, GapLimit), 1'b1);
        end
      end
    endtask

    // The solver column takes the zone's target and the free column a monic
    // 3-tap target of its own. Reader 0's branch energy is given against its
    // preset.
    virtual function void finish();
      super.finish();
      $display("WEAKRDR  urn_tdmr%0d, second half of %0d data bits, dB; reader %0d energy / preset",
               num_readers, DataBits, Weak);
      $display("WEAKRDR  sector   output   solver     gap      block     solver     free");
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
    endfunction
  endclass

  // ===========================================================================
  // weakstep: the weakrdr channel with readers 1 and 2 at 38.4 and 38.0
  // samples, under two step schedules
  // ===========================================================================

  // Each schedule has a zone of its own on a fresh generator of the same
  // seed, so both zones see the same bits and noise.

  class urn_test_weakstep extends urn_lock_test;
    localparam int  Weak      = 0;
    localparam int  Cases     = 2;
    localparam int  Sectors   = 4;
    localparam int  DataBits  = 4000;
    localparam real SideLevel = 0.9;
    localparam int  MuSwitch  = 2000;
    localparam real GapLimit  = 3.0;

    // coef_mu and coef_mu_trk of each case
    int    case_mu[Cases] = '{4, 9};
    int    case_trk[Cases] = '{4, 12};
    real   case_delay[MaxReaders] = '{0.0, 38.4, 38.0};

    int    sector_of[Cases][Sectors];
    real   energy[Cases][Sectors][MaxReaders];
    real   ideal[Cases][Sectors];
    real   solved[Cases][MaxReaders];
    int    preset_coef[Cases];
    string table_rows[$];

    function new(urn_env env);
      super.new(env);
      data_len = DataBits;
      delay    = case_delay;
    endfunction

    function real branch_energy(int r);
      real e = 0.0;
      for (int t = 0; t < 16; t++) begin
        e += real'(snap[r][t]) * real'(snap[r][t]);
      end
      return e;
    endfunction

    // the solver's branch of its last solution, in coefficient LSB squared
    function real solver_energy(int r);
      real e = 0.0;
      real scale = 128.0 * urn_prog_zone_value(cur_zone, ZF_TARGET, 0) / fe_gain;
      for (int t = 0; t < 16; t++) begin
        real c = scale * urn_gen_solve_coef(env.gen, r, t);
        e += c * c;
      end
      return e;
    endfunction

    task run_case(int c);
      int zone = 1 + c;
      make_channel(912);
      urn_gen_set_reader(env.gen, Weak, delay[Weak], 0.0, SideLevel / (1.0 + SideLevel),
                         1.0 / (1.0 + SideLevel), 0.0);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};
      program_one_tap(zone, zone, 2);
      urn_prog_zone_field(zone, ZF_COEF_MU, 0, case_mu[c]);
      urn_prog_zone_field(zone, ZF_COEF_MU_TRK, 0, case_trk[c]);
      urn_prog_zone_field(zone, ZF_MU_SWITCH, 0, MuSwitch);
      urn_prog_zone_write(zone);
      urn_prog_ctrl(1, FREEZE_TARGET, 8);
      enter_zone(zone);
      preset_coef[c] = one_tap_coef;

      for (int i = 0; i < Sectors; i++) begin
        sector_of[c][i] = i == 0 ? add_sector(DataBits, OutDone) :
                                   add_sector_after(40, DataBits, OutDone);
        plan_one_tap();
      end
      for (int i = 0; i < Sectors; i++) begin
        wait_beat(sector_end_beat(sector_of[c][i]) + 100);
        read_snapshot();
        for (int r = 0; r < num_readers; r++) begin
          energy[c][i][r] = branch_energy(r);
        end
      end
      for (int i = 0; i < Sectors; i++) begin
        ideal[c][i] = 10.0 * $log10(urn_gen_solve_sector_fixed(env.gen, sector_of[c][i], 16,
                                                               target[1], target[2]));
      end
      for (int r = 0; r < num_readers; r++) begin
        solved[c][r] = solver_energy(r);
      end
      wait_beat(sector_end_beat(sector_of[c][Sectors-1]) + 400);
    endtask

    virtual task run();
      bring_up(911, 0);
      for (int c = 0; c < Cases; c++) begin
        run_case(c);
      end
      drain();
    endtask

    // second half of every sector against the solver on the same samples,
    // judged on the last sector of each case
    virtual function void finish();
      int  lag, count;
      real gain, mse;
      super.finish();
      for (int c = 0; c < Cases; c++) begin
        real preset_energy = real'(preset_coef[c]) * real'(preset_coef[c]);
        for (int i = 0; i < Sectors; i++) begin
          int    k = c * Sectors + i;
          string branches = "";
          mse   = 999.0;
          count = 0;
          if (k < env.sb.sectors.size() && env.sb.sectors[k].sync_found &&
              env.sb.sectors[k].data_samples == DataBits) begin
            mse = sector_mse(k, env.sb.sectors[k].samples - DataBits / 2, lag, count, gain);
          end
          for (int r = 0; r < num_readers; r++) begin
            branches = {branches, $sformatf("  %6.3f %6.3f", energy[c][i][r] / preset_energy,
                                            solved[c][r] / preset_energy)};
          end
          table_rows.push_back($sformatf("WEAKSTEP  %2d/%-2d  %6d  %7s  %7.2f  %6s%s", case_mu[c],
                                         case_trk[c], i,
                                         count != 0 ? $sformatf("%.2f", mse) : "no sync",
                                         ideal[c][i],
                                         count != 0 ? $sformatf("%.2f", mse - ideal[c][i]) : "-",
                                         branches));
          if (i == Sectors - 1 && (count == 0 || mse > ideal[c][i] + GapLimit)) begin
            log.error($sformatf(
                      "coef_mu %0d, coef_mu_trk %0d: output MSE %.2f dB, solver %.2f dB, limit +%.1f dB",
                      case_mu[c], case_trk[c], mse, ideal[c][i], GapLimit), 1'b1);
          end
        end
      end
      $display("WEAKSTEP  urn_tdmr%0d, second half of %0d data bits, dB; %s", num_readers,
               DataBits, "branch energy / preset, block and solver");
      $display("WEAKSTEP  steps  sector   output   solver     gap  reader 0 ... %0d", num_readers - 1);
      foreach (table_rows[i]) begin
        $display("%s", table_rows[i]);
      end
    endfunction
  endclass

  // ===========================================================================
  // slipflag: a zone whose third sector slips, with SLIP in that sector only
  // ===========================================================================

  class urn_test_slipflag extends urn_rel_test;
    localparam int  Sectors  = 4;
    localparam int  Slipping = 2;
    localparam int  Gap      = 40;
    localparam int  Slip     = 1 << SlipBit;
    localparam int  Block    = 256;

    // The case, found on the model for both builds: the channel seed and a
    // delay step of every reader in samples at a preamble bit.
    localparam int  Seed     = 1301;
    localparam real Step     = 0.8;
    localparam int  StepBit  = 64;

    function new(urn_env env);
      super.new(env);
      data_len      = 8192;
      // a distance of 4 lets the slipping sector find its mark, as in the
      // silent case that the test stands for
      sync_tol      = 4;
      ratio_nominal = 0.40;
      offset        = 0.0;
      sigma         = 1.2;
      delay[0]      = 0.0;
      delay[1]      = 6.3;
      delay[2]      = 12.7;
      covers.push_back("irq_rise");
      covers.push_back("irq_fall");
    endfunction

    // data blocks of sector i that fit the written bits best at a shift
    // other than zero, as the slip check of the base test finds them
    function int blocks_off(int i, output int blocks);
      urn_sector_rec_t rec = env.sb.sectors[i];
      urn_plan_t       p = plan[i];
      longint          data_bit = urn_gen_sector_bit(p.gen, p.sector, SEC_DATA);
      int              d0 = rec.data_first - rec.first_sample;
      int              off = 0;
      blocks = 0;
      for (int b0 = d0; b0 + Block <= rec.samples; b0 += Block) begin
        blocks++;
        off += block_shift(p, rec, data_bit, d0, b0, b0 + Block) != 0;
      end
      return off;
    endfunction

    task expect_irq(string where, logic want);
      wait_cycles(3);
      if (env.irq !== want) begin
        log.error($sformatf("%s: irq_o %b, expected %b", where, env.irq, want));
      end
    endtask

    // SLIP after sector i, its interrupt and its clear
    task check_sector(int i);
      logic [31:0] sticky, status;
      bit          want = i == Slipping;
      string       where = $sformatf("sector %0d", i);
      rd("STICKY", 0, sticky);
      rd("INT_STATUS", 0, status);
      if (sticky[SlipBit] != want || status[SlipBit] != want) begin
        log.error($sformatf("%s: STICKY %08h, INT_STATUS %08h, SLIP expected %s", where, sticky,
                            status, want ? "set" : "clear"));
      end
      expect_irq(where, want);
      if (want) begin
        wr("STICKY", 0, Slip);
        expect_bit("STICKY", 0, Slip, 1'b0, "SLIP after its clear");
        expect_irq({where, ", STICKY cleared"}, 1'b1);
        wr("INT_STATUS", 0, Slip);
        expect_bit("INT_STATUS", 0, Slip, 1'b0, "SLIP after its clear");
        expect_irq({where, ", INT_STATUS cleared"}, 1'b0);
      end
    endtask

    virtual task run();
      int s[Sectors];
      bring_up(Seed, 0);
      clear_sticky();
      wr("INT_STATUS", 0, -1);
      apb_write(urn_prog_addr(REG_INT_ENABLE), Slip);

      make_channel(Seed);
      program_zone(1, 1);
      enter_zone(1);
      for (int i = 0; i < Sectors; i++) begin
        s[i] = i == 0 ? add_sector(data_len, OutDone) : add_sector_after(Gap, data_len, OutDone);
        if (i == Slipping) begin
          // The step turns the phase of the acquisition window, so the
          // loaded period lies outside the pull-in range of timing recovery.
          no_lock();
          for (int r = 0; r < num_readers; r++) begin
            urn_gen_set_delay_step(env.gen, r, bit_beat(s[i], SEC_PREAMBLE, StepBit), Step);
          end
        end
      end
      for (int i = 0; i < Sectors; i++) begin
        wait_beat(sector_end_beat(s[i]) + 20);
        check_sector(i);
      end
      drain();
    endtask

    virtual function void finish();
      int blocks, off;
      super.finish();

      // the slipping sector against the written bits, the other sectors by
      // the checks of the base test
      if (env.sb.sectors.size() > Slipping && env.sb.sectors[Slipping].sync_found) begin
        off = blocks_off(Slipping, blocks);
        log.info($sformatf("SLIPFLAG sector %0d: %0d of %0d data blocks off the written bits",
                           Slipping, off, blocks));
        if (off == 0) begin
          log.error($sformatf("sector %0d holds the written bits, the case was built to slip",
                              Slipping), 1'b1);
        end
      end else begin
        log.error($sformatf("sector %0d found no sync, the case was built to slip after sync",
                            Slipping), 1'b1);
      end

      // the model's events: SLIP in the slipping sector and in no other
      if (env.slip_sector.size() != 1 || env.slip_sector[0] != Slipping) begin
        string list = "";
        foreach (env.slip_sector[k]) begin
          list = {list, $sformatf(" %0d", env.slip_sector[k])};
        end
        log.error($sformatf("model SLIP in sectors%s, expected in sector %0d only",
                            list == "" ? " none" : list, Slipping), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // entrydrop: the clean reader dropped by a zone entry write at a sector
  // start and restored with a preset load, several times in one zone
  // ===========================================================================

  class urn_test_entrydrop extends urn_lock_test;
    localparam int  Zone      = 1;
    localparam int  Dropped   = 0;
    localparam int  Round     = 4;  // sectors from one restore to the next
    localparam int  DataBits  = 1500;
    localparam int  LoadBeats = 50;  // after the load, ahead of the first block update
    localparam int  LoadFlags = (1 << PeriodHeldBit) | (1 << PhaseUnqualBit);

    int  drops;
    real noise, clean;
    int  flagged;  // drop sectors with PERIOD_HELD or PHASE_UNQUAL
    int  telling;  // drop sectors whose live and stale rules differ

    function new(urn_env env);
      super.new(env);
      data_len = DataBits;
      drops    = 8;
      noise    = num_readers > 2 ? 7.0 : 5.5;
      clean    = num_readers > 2 ? 1.4 : 1.1;
      // +URN_DROPS and +URN_NOISE (the noisy readers, LSB) for a diagnosis
      void'($value$plusargs("URN_DROPS=%d", drops));
      void'($value$plusargs("URN_NOISE=%f", noise));
    endfunction

    virtual task run();
      int s[$];
      int sectors = Round * drops;
      int all = (1 << num_readers) - 1;
      int live = all & ~(1 << Dropped);
      bring_up(611, 0);
      clear_sticky();

      // clean reader 0 ranked first, equal one-tap presets
      sigma = noise;
      make_channel(612);
      urn_gen_set_reader_noise(env.gen, Dropped, clean / noise);
      target = '{1.0, 1.0, 0.0, 0.0, 0.0};
      program_one_tap(Zone, 1, 2);
      enter_zone(Zone);
      notes.push_back($sformatf("reader %0d at %.1f LSB, the others at %.1f LSB, %0d drops",
                                Dropped, clean, noise, drops));

      for (int k = 0; k < sectors; k++) begin
        s.push_back(k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone));
        plan_one_tap();
      end

      for (int k = 0; k < sectors; k++) begin
        longint      fig[MaxReaders], w[MaxReaders];
        int          bits, known, mask, qual, stale;
        bit          drop = k % Round == Round - 1;
        bit          preset = k % Round == 0;
        logic [31:0] v;

        // figures as the sector's acquisition will take them
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 4);
        bits  = read_figures(fig, w);
        known = (bits >> 8) & all;
        mask  = drop ? live : all;
        qual  = preset ? all : quality_level(fig, w, known & mask, QualThr, QualShift, known & mask);
        stale = quality_level(fig, w, known, QualThr, QualShift, known);
        notes.push_back($sformatf("sector %0d: mask %0b, figures%s, qualified %0b, with the figures outside the mask %0b",
                                  k, mask, figure_text(fig, w, known), qual & mask, stale & mask));

        // Every reader left at a drop must be qualified among the live ones,
        // and the dropped reader's figure must disqualify some of them, or
        // the sector does not test the rule.
        if (drop) begin
          if ((qual & mask) != mask) begin
            log.error($sformatf("sector %0d: live readers %0b qualified by section 6.6.1, expected %0b",
                                k, qual & mask, mask), 1'b1);
          end
          if (((known >> Dropped) & 1) != 0 && (stale & mask) != (qual & mask)) begin
            telling++;
          end else begin
            log.error($sformatf("sector %0d: reader %0d dropped with known figures %0b gives qualified %0b under both rules",
                                k, Dropped, known, qual & mask), 1'b1);
          end
        end else if (((qual >> Dropped) & 1) == 0) begin
          log.error($sformatf("sector %0d: reader %0d not qualified by section 6.6.1 with every reader live",
                              k, Dropped), 1'b1);
        end

        // figures cleared by the preset load, and the dropped reader's by its mask
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) + LoadBeats);
        check_start(k, mask, known, preset);

        // entry of the next sector, written in the data
        if (k + 1 < sectors && (drop || k % Round == Round - 2)) begin
          wait_beat(bit_beat(s[k], SEC_DATA, data_len / 2));
          write_reader_en(Zone, k, drop ? all : live, drop);
        end

        // no held period or unqualified phase at any load
        wait_beat(sector_end_beat(s[k]) + 16);
        rd("STICKY", 0, v);
        if ((v & LoadFlags) != 0) begin
          flagged += drop;
          log.error($sformatf("sector %0d%s: STICKY %08h, PERIOD_HELD %0b and PHASE_UNQUAL %0b, expected clear",
                              k, drop ? " (drop)" : "", v, v[PeriodHeldBit], v[PhaseUnqualBit]), 1'b1);
        end
        wr("STICKY", 0, LoadFlags);
      end
      wait_beat(sector_end_beat(s[sectors-1]) + 100);
      drain();
      notes.push_back($sformatf("%0d of %0d drop sectors tell the rules apart, %0d with PERIOD_HELD or PHASE_UNQUAL",
                                telling, drops, flagged));
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_lock_test_create(string name, urn_env env);
    urn_test_tatwo    t_tatwo;
    urn_test_weakrdr  t_weakrdr;
    urn_test_weakstep t_weakstep;
    urn_test_slipflag t_slipflag;
    urn_test_entrydrop t_entrydrop;
    case (name)
      "tatwo": begin
        t_tatwo = new(env);
        return t_tatwo;
      end
      "weakrdr": begin
        t_weakrdr = new(env);
        return t_weakrdr;
      end
      "weakstep": begin
        t_weakstep = new(env);
        return t_weakstep;
      end
      "entrydrop": begin
        t_entrydrop = new(env);
        return t_entrydrop;
      end
      "slipflag": begin
        t_slipflag = new(env);
        return t_slipflag;
      end
      default: return null;
    endcase
  endfunction

endpackage
