// =============================================================================
// urn_tests_rel_pkg.sv
// Release tests of events, anchors, capture and APB timing
// =============================================================================

package urn_tests_rel_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;
  import urn_tests_rdr_pkg::*;
  import urn_tests_trk_pkg::*;

  localparam int CapArmCmd    = 32'h20;
  localparam int CapStopCmd   = 32'h40;
  localparam int CapStopped   = 3;
  localparam int ZoneWords    = 16;
  localparam int PrefetchLast = 16;  // the prefetch reads on r + 1 to r + 16
  localparam int ZoneInvalidBit = 11;
  localparam int PeriodHeldBit  = 15;

  // quality levels of the own-track figures, thresholds in 1/32
  localparam int QualThr        = 24;
  localparam int QualShift      = 3;
  localparam int BackThr        = 30;
  localparam int BackShift      = 4;

  // ===========================================================================
  // Base: sticky bits by position and port-cycle helpers
  // ===========================================================================

  class urn_rel_test extends urn_trk_test;
    function new(urn_env env);
      super.new(env);
    endfunction

    function int bit_of(int event_code, int reader = 0);
      return urn_prog_event_mask(event_code, reader);
    endfunction

    // waits until the generator beat just driven is beat b
    task wait_driven(longint b);
      while (env.head.beat < b) begin
        @(env.tick);
      end
    endtask

    // the model's move to DATA in sector s, not in the tail of the one before
    task wait_sync(int s, output bit found);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) + 8);
      wait_data(s, found);
      if (!found) begin
        log.error($sformatf("sector %0d never reached the data", s), 1'b1);
      end
    endtask

    // the last sector needs no lock: written-bit and no-loss checks are off
    function void no_lock();
      urn_plan_t p = plan[$];
      p.lock  = 1'b0;
      plan[$] = p;
    endfunction

    // own-track figures Q_r and weights W_r as the model holds them
    function int read_figures(output longint fig[MaxReaders], output longint w[MaxReaders]);
      for (int r = 0; r < MaxReaders; r++) begin
        fig[r] = r < num_readers ? urn_model_probe(env.model, probe_reader(PROBE_FIGURE, r)) : 0;
        w[r]   = r < num_readers ? urn_model_probe(env.model, probe_reader(PROBE_WEIGHT, r)) : 0;
      end
      return int'(urn_model_probe(env.model, PROBE_QUAL));
    endfunction

    // Quality level of section 6.10.9 from the figures: 24/32 and 1/8 for
    // the qualification, 30/32 and 1/16 for the hand-back. Readers outside
    // compare are left out of the comparison.
    function int quality_level(longint fig[MaxReaders], longint w[MaxReaders], int known,
                               int threshold, int shift, int compare = -1);
      int level = 0;
      for (int r = 0; r < num_readers; r++) begin
        bit at = ((known >> r) & 1) != 0 && 32 * fig[r] >= threshold * w[r];
        for (int o = 0; o < num_readers; o++) begin
          longint own = fig[r] * w[o];
          longint other = fig[o] * w[r];
          if (o != r && ((known >> o) & 1) != 0 && ((compare >> o) & 1) != 0 &&
              own < other - (other >>> shift)) begin
            at = 1'b0;
          end
        end
        level |= int'(at) << r;
      end
      return level;
    endfunction

    // figures as ratios for the notes
    function string figure_text(longint fig[MaxReaders], longint w[MaxReaders], int known);
      string text = "";
      for (int r = 0; r < num_readers; r++) begin
        if (((known >> r) & 1) != 0 && w[r] != 0) begin
          text = {text, $sformatf(" %0d:%.3f", r, real'(fig[r]) / real'(w[r]))};
        end else begin
          text = {text, $sformatf(" %0d:-", r)};
        end
      end
      return text;
    endfunction

    task check_staged(string where, int want);
      logic [31:0] v;
      apb_read(urn_prog_addr(REG_STAGE), v);
      if (int'(v[31:16]) != want) begin
        log.error($sformatf("%s: STAGE_MASK %04h, expected %04h", where, v[31:16], want));
      end
    endtask

    // The model's mask follows a rewritten entry from the next sector start.
    task write_reader_en(int zone, int k, int mask, bit preset = 1'b0);
      int now = int'(urn_model_probe(env.model, PROBE_MASK));
      urn_prog_zone_field(zone, ZF_READER_EN, 0, mask);
      urn_prog_zone_write(zone);
      void'(env.apb.push_prog());
      while (env.apb.busy()) begin
        @(env.tick);
      end
      urn_prog_commit();
      if (preset) begin
        urn_prog_cmd(0, 0, 1, 0, 0);
      end
      apb_flush();
      check_staged($sformatf("sector %0d, after the commit", k), 0);
      if (urn_model_probe(env.model, PROBE_MASK) != now) begin
        log.error($sformatf("sector %0d: mask %0b right after the commit, expected %0b until the next start",
                            k, urn_model_probe(env.model, PROBE_MASK), now), 1'b1);
      end
    endtask

    // mask and known figures of the model once a sector start has been taken
    function void check_start(int k, int mask, int known, bit preset);
      int all = (1 << num_readers) - 1;
      if (urn_model_probe(env.model, PROBE_MASK) != mask) begin
        log.error($sformatf("sector %0d: mask %0b after the start, the entry gives %0b", k,
                            urn_model_probe(env.model, PROBE_MASK), mask));
      end
      if (((urn_model_probe(env.model, PROBE_QUAL) >> 8) & all) != (preset ? 0 : known & mask))
      begin
        log.error($sformatf("sector %0d: figures known %0b after the start, expected %0b", k,
                            (urn_model_probe(env.model, PROBE_QUAL) >> 8) & all,
                            preset ? 0 : known & mask));
      end
    endfunction
  endclass

  // ===========================================================================
  // ofslimit: OFS_LIMIT cleared while an offset stays within a sample of the
  // clamp, then after the offset has left it, and for a masked reader
  // ===========================================================================

  class urn_test_ofslimit extends urn_rel_test;
    localparam real FarDelay = 51.5;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    // W1C of OFS_LIMIT in STICKY and INT_STATUS, then both read back
    task clear_and_check(string where, bit held);
      int mask = 1 << OfsLimitBit;
      wr("STICKY", 0, mask);
      wr("INT_STATUS", 0, mask);
      expect_bit("STICKY", 0, mask, held, {where, ": STICKY.OFS_LIMIT after its clear"});
      expect_bit("INT_STATUS", 0, mask, held, {where, ": INT_STATUS.OFS_LIMIT after its clear"});
    endtask

    task far_offset(int far, string where, output real ofs);
      read_offset(far, ofs);
      notes.push_back($sformatf("%s: OFFSET%0d %.4f sample", where, far, ofs));
    endtask

    virtual task run();
      int  far = num_readers - 1;
      int  s;
      bit  found;
      real ofs;
      real near_delay = delay[far];
      int  all = (1 << num_readers) - 1;
      bring_up(401, 0);
      clear_and_check("after bring-up", 1'b0);

      // zone 1: the far reader half a sample inside the upper clamp
      delay[far] = FarDelay;
      make_channel(402);
      program_zone(1, 1);
      enter_zone(1);
      s = add_sector(data_len, OutDone);
      wait_sync(s, found);
      far_offset(far, "zone 1 at sync", ofs);
      if (ofs <= OfsHigh) begin
        log.error($sformatf("zone 1: OFFSET%0d %.4f is not within a sample of the clamp", far, ofs),
                  1'b1);
      end
      clear_and_check("zone 1 at sync", 1'b1);
      wait_beat(bit_beat(s, SEC_DATA, data_len / 2));
      clear_and_check("zone 1 in the data", 1'b1);
      wait_beat(sector_end_beat(s) + 100);
      clear_and_check("zone 1 after the sector", 1'b1);

      // zone 2: every delay inside, so the clear lasts once the offsets reload
      delay[far] = near_delay;
      make_channel(403);
      program_zone(2, 2);
      enter_zone(2);
      s = add_sector(data_len, OutDone);
      wait_sync(s, found);
      far_offset(far, "zone 2 at sync", ofs);
      clear_and_check("zone 2 at sync", 1'b0);
      wait_beat(sector_end_beat(s) + 100);
      expect_bit("STICKY", 0, 1 << OfsLimitBit, 1'b0, "zone 2 after the sector: OFS_LIMIT");

      // zone 3: the far reader back at the clamp but left out of reader_en
      delay[far] = FarDelay;
      make_channel(404);
      urn_gen_set_reader(env.gen, far, delay[far], 0.0, 0.0, 0.0, 0.0);
      program_zone_with(3, 3, '{ZF_READER_EN}, '{all & ~(1 << far)});
      enter_zone(3);
      s = add_sector(data_len, OutDone);
      wait_sync(s, found);
      far_offset(far, "zone 3 at sync, reader masked", ofs);
      if (ofs <= OfsHigh) begin
        log.error($sformatf("zone 3: masked OFFSET%0d %.4f is not within a sample of the clamp",
                            far, ofs), 1'b1);
      end
      expect_bit("STICKY", 0, 1 << OfsLimitBit, 1'b0, "zone 3 at sync: OFS_LIMIT");
      wait_beat(sector_end_beat(s) + 100);
      clear_and_check("zone 3 after the sector", 1'b0);
      drain();
    endtask
  endclass

  // ===========================================================================
  // standin: the zone's anchor in TA over the estimation window of a later
  // sector, a stand-in carries that sector, and the anchor takes it back
  // ===========================================================================

  class urn_test_standin extends urn_rel_test;
    localparam int  Home      = 1;
    localparam real GapDb     = 1.5;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      int  s[3];
      bit  found;
      real worst;
      int  standin = (Home + 1) % num_readers;
      real sets[3] = '{4.0, 17.3, 38.6};
      logic [31:0] v;
      for (int r = 0; r < MaxReaders; r++) begin
        delay[r]       = sets[r];
        delay_error[r] = r == Home ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
        reader_rank[r] = r == Home ? 0 : 1;
      end
      bring_up(411, 0);

      // the channel of make_channel with the home reader strongest
      make_channel(412);
      for (int r = 0; r < num_readers; r++) begin
        real w_side = 0.06 + 0.08 * r;
        real centre = r == Home ? 1.0 : $pow(10.0, -GapDb / 20.0);
        urn_gen_set_reader(env.gen, r, delay[r], 0.0, r == 1 ? 0.04 : w_side, centre,
                           r == 1 ? w_side : 0.04);
      end
      program_zone(1, 1);
      enter_zone(1);

      // The asperity of the second sector keeps the home reader in TA from
      // preamble bit 10 to about bit 125, over the whole estimation window.
      s[0] = add_sector(data_len, OutDone);
      s[1] = add_sector_after(40, data_len, OutDone);
      urn_gen_add_ta(env.gen, Home, bit_beat(s[1], SEC_PREAMBLE, 10), 28.0, 2.0);
      s[2] = add_sector_after(40, data_len, OutDone);
      notes.push_back($sformatf("home reader %0d, stand-in reader %0d", Home, standin));

      wait_sync(s[0], found);
      check_anchor("sector 0 at sync", Home, Home);
      wait_beat(sector_end_beat(s[0]) + 10);
      check_anchor("after sector 0", Home, Home);

      // STATUS every 16 cycles from the rise to sync, each read against the model
      while (env.head.beat < urn_gen_sector_beat(env.gen, s[1], SEC_RISE)) begin
        @(env.tick);
      end
      while (urn_model_probe(env.model, PROBE_SEQ_STATE) != SEQ_DATA &&
             env.head.beat < sector_end_beat(s[1])) begin
        rd("STATUS", 0, v);
        wait_cycles(14);
      end
      check_anchor("sector 1 at sync", Home, standin);
      wait_beat(bit_beat(s[1], SEC_DATA, data_len / 2));
      check_anchor("sector 1 in the data", Home, standin);
      wait_beat(bit_beat(s[1], SEC_END, -160));
      measure_pairs("sector 1 near its end", worst);
      wait_beat(sector_end_beat(s[1]) + 10);
      check_anchor("after sector 1", Home, standin);

      wait_sync(s[2], found);
      check_anchor("sector 2 at sync", Home, Home);
      wait_beat(bit_beat(s[2], SEC_END, -160));
      measure_pairs("sector 2 near its end", worst);
      check_anchor("sector 2 near its end", Home, Home);
      run_sectors();
      drain();
      for (int r = 0; r < num_readers; r++) begin
        expect_bit("STICKY", 0, bit_of(EV_TA, r), r == Home, $sformatf("TA[%0d]", r));
      end
      rd("TA_COUNT", Home, v);
      if (v != 1) begin
        log.error($sformatf("TA_COUNT%0d %0d, expected 1", Home, v));
      end
      judge_pairs("reader pairs near the end of sectors 1 and 2");
    endtask
  endclass

  // ===========================================================================
  // adaptsat: the adapted-bit count saturates over two sectors of one zone,
  // then zero step shifts clamp the target and every branch
  // ===========================================================================

  class urn_test_adaptsat extends urn_rel_test;
    localparam int LongData = 36000;
    localparam int CountMax = 65535;

    function new(urn_env env);
      super.new(env);
      data_len = LongData;
    endfunction

    virtual task run();
      int s;
      bring_up(421, 0);

      // tracking steps from the saturation of the count on
      make_channel(422);
      program_zone_with(1, 1, '{ZF_MU_SWITCH}, '{CountMax});
      enter_zone(1);
      s = add_sector(LongData, OutDone);
      s = add_sector_after(40, LongData, OutDone);
      wait_beat(sector_end_beat(s) + 100);
      clear_sticky();

      // every step at a shift of zero
      make_channel(423);
      program_zone_with(2, 2, '{ZF_COEF_MU, ZF_TARGET_MU, ZF_COEF_MU_TRK, ZF_TARGET_MU_TRK,
                                 ZF_MU_SWITCH}, '{0, 0, 0, 0, 0});
      enter_zone(2);
      s = add_sector(2048, OutAny);
      no_lock();
      run_sectors();
      drain();
      expect_sticky(EV_TARGET_SAT, 1'b1);
      for (int r = 0; r < num_readers; r++) begin
        expect_sticky(EV_COEF_SAT, 1'b1, r);
      end
    endtask
  endclass

  // ===========================================================================
  // deadeach: an asperity and then a death on every reader in turn
  // ===========================================================================

  class urn_test_deadeach extends urn_rel_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      int s, ta_beat, dead_beat;
      bring_up(431, 0);
      make_channel(432);
      program_zone_with(1, 1, '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL}, '{24, 6});
      enter_zone(1);
      clear_sticky();
      for (int r = 0; r < num_readers; r++) begin
        int dead_mask = bit_of(EV_DEAD, r);
        int ta_mask = bit_of(EV_TA, r);

        // A reader left alone may lose the bits after the death, so only the
        // stream against the model is judged in these sectors.
        s = r == 0 ? add_sector(data_len, OutAny) : add_sector_after(60, data_len, OutAny);
        no_lock();
        ta_beat   = bit_beat(s, SEC_DATA, 400);
        dead_beat = bit_beat(s, SEC_DATA, 1400);
        urn_gen_add_ta(env.gen, r, ta_beat, 28.0, 6.0);
        urn_gen_set_dead(env.gen, r, dead_beat, GEN_NO_SIGNAL);
        wait_beat(sector_end_beat(s) + 20);
        expect_bit("STICKY", 0, ta_mask, 1'b1, $sformatf("TA[%0d]", r));
        expect_bit("STICKY", 0, dead_mask, 1'b1, $sformatf("DEAD[%0d]", r));
        if (((urn_model_probe(env.model, PROBE_MASK) >> r) & 1) != 0) begin
          log.error($sformatf("reader %0d still in the mask after its death", r));
        end

        // alive again and unmasked before the next sector
        urn_gen_set_dead(env.gen, r, 0, GEN_ALIVE);
        wr("STICKY", 0, dead_mask | ta_mask);
        wait_cycles(4);
        if (((urn_model_probe(env.model, PROBE_MASK) >> r) & 1) == 0) begin
          log.error($sformatf("reader %0d stays masked after DEAD[%0d] was cleared", r, r));
        end
        read_status();
      end
      s = add_sector_after(60, data_len, OutDone);
      run_sectors();
      drain();
      for (int r = 0; r < num_readers; r++) begin
        expect_bit("STICKY", 0, bit_of(EV_DEAD, r), 1'b0, $sformatf("DEAD[%0d] at the end", r));
      end
    endtask
  endclass

  // ===========================================================================
  // capstop: capture stops around the start event, one cycle apart
  // ===========================================================================

  class urn_test_capstop extends urn_rel_test;
    localparam int Spread   = 6;
    localparam int ShortLen = 512;
    localparam int WrapLen  = 12000;
    localparam int WrapCtrl = 32'h2;

    int stop_delta[$];
    int stop_count[$];

    function new(urn_env env);
      super.new(env);
      data_len = ShortLen;
    endfunction

    task cap_status(output int state, output int count);
      logic [31:0] v;
      rd("CAP_STATUS", 0, v);
      state = int'(v[1:0]);
      count = int'(v[27:16]);
    endtask

    function void judge_stops();
      int d0 = 0;
      bit have_d0 = 1'b0;
      bit met_zero = 1'b0;
      bit met_one = 1'b0;
      foreach (stop_count[i]) begin
        if (stop_count[i] != 0 && !have_d0) begin
          d0      = stop_delta[i] - stop_count[i];
          have_d0 = 1'b1;
        end
      end
      if (!have_d0) begin
        log.error("no stop kept a beat, so the sweep never passed the start", 1'b1);
        return;
      end
      foreach (stop_count[i]) begin
        int want = stop_delta[i] > d0 ? stop_delta[i] - d0 : 0;
        met_zero |= stop_count[i] == 0;
        met_one |= stop_delta[i] == d0 + 1;
        if (stop_count[i] != want) begin
          log.error($sformatf("stop %0d cycles after the model's start: COUNT %0d, expected %0d",
                              stop_delta[i], stop_count[i], want));
        end
      end
      notes.push_back($sformatf("the first beat kept is that of the stop %0d cycles after the model's start",
                                d0 + 1));
      if (!met_zero || !met_one) begin
        log.error("the sweep holds no stop before the start or none on the cycle after it", 1'b1);
      end
    endfunction

    // An APB write pushed after edge X completes on edge X + 3. The sector
    // start event of sector s is on the model's start cycle plus a fixed
    // offset, so stops are placed by the model's start of the first sector.
    virtual task run();
      int s, c_stop, rise_gap, sos_n, state, count;
      logic [31:0] v;
      int ctrl = (1 << 15) | (EV_SECTOR_START << 8);
      urn_apb_req req;
      bring_up(441, 0);

      // the cycles from the rise on the ports to the model's sector start
      s = add_sector(ShortLen, OutDone, ShortLen);
      sos_n = env.sos_cycle.size();
      wait_beat(sector_end_beat(s) + 20);
      if (env.sos_cycle.size() == sos_n || env.rise_cycle.size() == 0) begin
        log.error("no sector start to calibrate on", 1'b1);
        return;
      end
      rise_gap = env.sos_cycle[$] - env.rise_cycle[$];
      notes.push_back($sformatf("model sector start %0d cycles after the rise", rise_gap));

      for (int d = -Spread; d <= Spread; d++) begin
        int rise_beat, target;
        s = add_sector_after(120, ShortLen, OutDone, ShortLen);
        rise_beat = urn_gen_sector_beat(env.gen, s, SEC_RISE);
        wait_beat(rise_beat - 60);
        wr("CAP_CTRL", 0, ctrl);
        apb_write(addr("CMD"), CapArmCmd);

        // The rise is seen on edge cycle0 + rise_beat, and a stop pushed
        // after edge X completes on edge X + 3.
        target = env.cycle0_of(env.gen) + rise_beat + rise_gap + d - 3;
        while (env.cycle < target) begin
          @(env.tick);
        end
        req = env.apb.push(PROG_WRITE, addr("CMD"), CapStopCmd, 4'hf, 0);
        while (!req.done) begin
          @(env.tick);
        end
        c_stop = env.cycle;
        wait_beat(sector_end_beat(s) + 20);
        cap_status(state, count);
        stop_delta.push_back(c_stop - env.sos_cycle[$]);
        stop_count.push_back(count);
        log.info($sformatf("stop %0d cycles after the model's sector start: state %0d, COUNT %0d",
                           c_stop - env.sos_cycle[$], state, count));
        if (state != CapStopped) begin
          log.error($sformatf("stop at %0d: CAP_STATUS state %0d, expected stopped",
                              stop_delta[$], state));
        end
      end

      // A stop on delta keeps the beats from the start up to the cycle before
      // it, so COUNT is delta - d0 after the start and zero up to it. Every
      // stop that keeps beats must give the same d0, and the sweep must hold
      // a stop that keeps none and the stop that keeps exactly one.
      judge_stops();

      // A wrapping capture from the arm, stopped by the end of a long sector.
      // The arm waits for the SECTOR_DONE of the last sweep sector.
      wait_beat(sector_end_beat(s) + 200);
      data_len = WrapLen;
      program_format();
      urn_prog_commit();
      apb_flush();
      wait_cycles(24);
      wr("CAP_CTRL", 0, WrapCtrl | (1 << 23) | (EV_SECTOR_DONE << 16));
      apb_write(addr("CMD"), CapArmCmd);
      s = add_sector_after(40, WrapLen, OutDone, WrapLen);
      wait_beat(sector_end_beat(s) + 60);
      rd("CAP_STATUS", 0, v);
      notes.push_back($sformatf("wrapping capture stopped by SECTOR_DONE: CAP_STATUS %08h", v));
      if (v[1:0] != CapStopped || !v[3] || v[27:16] != 2048) begin
        log.error($sformatf("wrapping capture: CAP_STATUS %08h, expected stopped, wrapped, 2,048 beats",
                            v));
      end
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // zoneread: zone-table reads during a prefetch wait for it, and neither the
  // reads nor their waits move ZONE_LATE
  // ===========================================================================

  class urn_test_zoneread extends urn_rel_test;
    localparam int ReadyAfter = 18;  // the copy is ready on r + 18
    localparam int IdleWaits  = 2;

    function new(urn_env env);
      super.new(env);
      data_len = 512;
    endfunction

    // A read pushed after edge X is set up on cycle X + 1 and decoded on
    // d = X + 2. With W wait states pready is high on cycle X + 2 + W, which
    // completes it on edge X + 3 + W.
    task table_read(int zone, int word, output int waits);
      urn_apb_req req;
      int pushed = env.cycle;
      req = env.apb.push(PROG_READ, addr("ZONE", ZoneWords * zone + word), 0, 0, 0);
      while (!req.done) begin
        @(env.tick);
      end
      waits = env.cycle - pushed - 3;
    endtask

    virtual task run();
      int s, w, zone, late, want_waits, want_late, cases;
      logic [31:0] v;
      bring_up(451, 0);

      // one entry at a time, because the staging buffer holds one
      for (int z = 1; z <= 2; z++) begin
        program_zone(z, z);
        urn_prog_commit();
        apb_flush();
      end
      wait_cycles(40);

      // a read with the prefetch idle waits two cycles
      table_read(1, 3, w);
      if (w != IdleWaits) begin
        log.error($sformatf("zone-table read with the prefetch idle: %0d wait states, expected %0d",
                            w, IdleWaits));
      end

      // A zone change driven with beat rise - lead restarts the prefetch on
      // r = rise - lead. With a read, one table read is decoded on d = r + j
      // and made on r + 17, so it has 19 - j wait states.
      cases = 0;
      for (int lead = 14; lead <= 21; lead++) begin
        for (int with_read = 0; with_read < 2; with_read++) begin
          int rise_beat, j;
          zone = 1 + (cases % 2);
          cases++;
          s = cases == 1 ? add_sector(data_len, OutDone) : add_sector_after(100, data_len, OutDone);
          rise_beat = urn_gen_sector_beat(env.gen, s, SEC_RISE);
          wait_beat(rise_beat - 40);
          clear_sticky();
          wait_driven(rise_beat - lead - 1);
          env.ctl.zone = 5'(zone);
          cur_zone = zone;
          if (with_read) begin
            j = 1 + (lead * 5) % PrefetchLast;
            wait_cycles(j - 1);
            table_read(zone, lead % ZoneWords, w);
            want_waits = PrefetchLast + 3 - j;
            if (w != want_waits) begin
              log.error($sformatf(
                        "table read decoded on r + %0d: %0d wait states, expected %0d", j, w,
                        want_waits));
            end
          end
          wait_beat(rise_beat + 40);
          rd("STICKY", 0, v);
          late      = int'(v[EV_ZONE_LATE]);
          want_late = lead < ReadyAfter;
          log.info($sformatf("rise on r + %0d%s: ZONE_LATE %0d", lead,
                             with_read ? $sformatf(", read decoded on r + %0d", j) : "", late));
          if (late != want_late) begin
            log.error($sformatf("rise on r + %0d%s: ZONE_LATE %0d, expected %0d", lead,
                                with_read ? " with a table read" : "", late, want_late));
          end
          wait_beat(sector_end_beat(s) + 20);
        end
      end
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // apbdrop: transfers abandoned by the master, and a commit burst whose psel
  // falls during its wait states
  // ===========================================================================

  class urn_test_apbdrop extends urn_rel_test;
    localparam int Enabled     = 32'h00ff_ffff;
    localparam int HalfEnabled = 32'h00ff_00ff;

    int burst;  // edges from the push of a commit to its completion

    function new(urn_env env);
      super.new(env);
      data_len = 1024;
    endfunction

    function int int_enable_addr();
      return urn_prog_addr(REG_INT_ENABLE);
    endfunction

    // A write pushed after edge X is set up on cycle s = X + 1. The master is
    // reset after edge X + k, so psel and penable are low from cycle s + k.
    task drop_write(int address, int data, int k, output int pushed);
      urn_apb_req req = env.apb.push(PROG_WRITE, address, data, 4'hf, 0);
      pushed = env.cycle;
      wait_cycles(k);
      env.apb.reset();
    endtask

    // stages every word of a zone entry with its presets
    task stage_zone(int zone);
      program_zone(zone, zone % 4);
      apb_flush();
    endtask

    // every word of an entry, each read compared with the model
    task read_entry(int zone);
      logic [31:0] v;
      for (int w = 0; w < ZoneWords; w++) begin
        rd("ZONE", ZoneWords * zone + w, v);
      end
    endtask

    virtual task run();
      int pushed, k, s;
      logic [31:0] v, stored;
      urn_apb_req req;
      bring_up(461, 0);

      // a normal commit burst, for its length
      stage_zone(3);
      pushed = env.cycle;
      req = env.apb.push(PROG_WRITE, addr("CMD"), 1, 4'hf, 0);
      while (!req.done) begin
        @(env.tick);
      end
      burst = env.cycle - pushed;
      notes.push_back($sformatf("commit burst completes %0d edges after its push", burst));
      if (burst != ZoneWords + 4) begin
        log.error($sformatf("commit burst of %0d edges, expected %0d", burst, ZoneWords + 4));
      end
      check_staged("after a normal commit", 0);

      // a write abandoned after its setup cycle changes nothing
      apb_read(int_enable_addr(), stored);
      drop_write(int_enable_addr(), 0, 1, pushed);
      wait_cycles(4);
      apb_read(int_enable_addr(), v);
      if (v != stored) begin
        log.error($sformatf("INT_ENABLE %08h after an abandoned write, expected %08h", v, stored));
      end

      // write data and strobes changed after the setup cycle have no effect
      req = env.apb.push(PROG_WRITE, int_enable_addr(), HalfEnabled, 4'hf, 0);
      wait_cycles(1);
      env.apb.pwdata = 32'h0000_0f0f;
      env.apb.pstrb  = 4'h1;
      while (!req.done) begin
        @(env.tick);
      end
      apb_read(int_enable_addr(), v);
      if (v != (stored & HalfEnabled)) begin
        log.error($sformatf("INT_ENABLE %08h after a write changed in its access phase, expected %08h",
                            v, stored & HalfEnabled));
      end
      apb_write(int_enable_addr(), Enabled);

      // Psel dropped from wait state k of a commit burst: the commit completes
      // on the cycle it would have, without pready. From k = 3 on the master
      // has passed the decode of cycle s + 1 to the model before its reset.
      for (int n = 0; n < 3; n++) begin
        int zone = 4 + n;
        int ready_seen = 0;
        k = n == 0 ? 3 : (n == 1 ? 9 : ZoneWords + 1);
        stage_zone(zone);
        check_staged($sformatf("zone %0d staged", zone), 16'hffff);
        drop_write(addr("CMD"), 1, k, pushed);

        // the model takes the commit before its cycle call of completion cycle c
        while (env.cycle < pushed + burst - 1) begin
          @(env.tick);
          ready_seen += env.pready === 1'b1;
        end
        urn_model_apb_write(env.model, addr("CMD"), 1, 4'hf);
        repeat (2) begin
          @(env.tick);
          ready_seen += env.pready === 1'b1;
        end
        if (ready_seen != 0) begin
          log.error($sformatf("commit with psel dropped on wait state %0d: pready high %0d times",
                              k, ready_seen));
        end
        check_staged($sformatf("zone %0d after the dropped commit", zone), 0);
        read_entry(zone);
      end

      // a sector in the last entry committed that way
      clear_sticky();
      enter_zone(6);
      s = add_sector(data_len, OutDone);
      run_sectors();
      drain();
      expect_bit("STICKY", 0, 1 << ZoneInvalidBit, 1'b0, "ZONE_INVALID");
    endtask
  endclass

  // ===========================================================================
  // caprearm: a re-arm and a reset write no beat of the discarded capture
  // ===========================================================================

  class urn_test_caprearm extends urn_test_capture;
    localparam int Around = 2;

    function new(urn_env env);
      super.new(env);
      data_len = 32768;
    endfunction

    task read_record(int address, output logic [155:0] rec);
      logic [31:0] v;
      wr("CAP_ADDR", 0, address);
      for (int w = 0; w < 5; w++) begin
        rd("CAP_DATA", w, v);
        if (w < 4) begin
          rec[32*w+:32] = v;
        end else begin
          rec[155:128] = v[27:0];
        end
      end
    endtask

    // The discarded capture from cycle c holds the addresses below dropped,
    // and the full capture from cycle fill still holds dropped and above.
    task check_around(int dropped, int c, int fill, string what);
      logic [155:0] rec;
      int bad = 0;
      if (!driven.exists(c + dropped) || !driven.exists(fill + dropped)
          || driven[c+dropped] === driven[fill+dropped]) begin
        log.error($sformatf("%s: the dropped beat cannot be told from the kept one", what), 1'b1);
      end
      for (int a = dropped - Around; a <= dropped + Around; a++) begin
        int t = a < dropped ? c + a : fill + a;
        read_record(a, rec);
        if (!driven.exists(t) || rec !== driven[t]) begin
          bad++;
          log.error($sformatf("%s: address %0d holds %039h, expected the beat of cycle %0d", what,
                              a, rec, t));
        end
      end
      notes.push_back($sformatf("%s: beat %0d dropped, %0d of %0d addresses around it as expected",
                                what, dropped, 2 * Around + 1 - bad, 2 * Around + 1));
    endtask

    virtual task run();
      int s, fill, c, c_rearm, c_reset;
      fork
        record_inputs();
      join_none
      bring_up(331, 0);

      // every address written once from the input side
      s = add_sector(data_len, OutDone);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) - 100);
      cap_arm(cap_ctrl(0, 0, 0, 0, 0, 0, 0), fill);
      wait_stopped(4000, "full capture");

      // A re-arm completing on cycle c_rearm drops the beat of c_rearm - 1,
      // and the new arm waits on a position that holds no event.
      cap_arm(cap_ctrl(0, 0, 0, 0, 0, 0, 0), c);
      wait_cycles(300);
      cap_arm(cap_ctrl(0, 0, 0, 1, 27, 0, 0), c_rearm);
      apb_write(addr("CMD"), CapStopCmd);
      readback("re-armed, stop command", 0, 0);
      check_around(c_rearm - 1 - c, c, fill, "re-arm");
      wait_beat(sector_end_beat(s) + 100);

      // The reset pushed after edge c_reset falls behind edge c_reset + 1, so
      // it drops the beat of cycle c_reset + 1.
      s = add_sector_after(40, data_len, OutDone);
      wait_beat(sector_end_beat(s) + 100);
      cap_arm(cap_ctrl(0, 0, 0, 0, 0, 0, 0), c);
      wait_cycles(500);
      c_reset        = env.cycle;
      env.rst_n_next = 1'b0;
      wait_cycles(4);
      env.rst_n_next = 1'b1;
      wait_cycles(3);
      readback("after reset", 0, 0);
      check_around(c_reset + 1 - c, c, fill, "reset");
      program_format();
      urn_prog_preset_write(0);
      urn_prog_zone_write(0);
      urn_prog_int_enable(32'h00ff_ffff);
      urn_prog_ctrl(1, 0, 8);
      enter_zone(0);
      s = add_sector_after(40, data_len, OutDone);
      run_sectors();
      drain();
    endtask
  endclass

  // ===========================================================================
  // anchorfade: one zone in which the first-sector anchor's interference
  // rises from 20 dB to 0 dB, sector by sector
  // ===========================================================================

  class urn_test_anchorfade extends urn_rel_test;
    localparam int  Fading   = 1;
    localparam int  Batch    = 250;
    localparam real SirFirst = 20.0;
    localparam real SirLast  = 0.0;

    int sectors;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      sectors  = 2 * Batch;
      // +URN_SECTORS shortens the run for a diagnosis
      void'($value$plusargs("URN_SECTORS=%d", sectors));
    endfunction

    function real sir_of(int i);
      return SirFirst + (SirLast - SirFirst) * i / (sectors > 1 ? sectors - 1 : 1);
    endfunction

    virtual task run();
      int  anchor_of[$];
      int  handover = -1;
      int  returns = 0;
      int  rank = 1;
      real sets[3] = '{4.0, 17.3, 38.6};
      urn_plan_t solved;
      logic [31:0] v;
      ratio_nominal = 0.70;
      offset        = 0.0;
      for (int r = 0; r < MaxReaders; r++) begin
        delay[r]       = sets[r];
        delay_error[r] = r == Fading ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
      end
      bring_up(471, 0);
      if (sectors < 2) begin
        log.error($sformatf("%0d sectors asked, at least 2 needed", sectors), 1'b1);
        return;
      end

      // The fading reader is ranked first and the others follow in reader
      // order. Reader 0 keeps the largest centre weight, so only the rank
      // makes the fading reader the anchor of the first sector.
      make_channel(472);
      shape_reader(Fading, pw50, 1.0 - 0.05 * Fading, sir_of(0));
      program_zone(1, 1);
      for (int r = 0; r < num_readers; r++) begin
        if (r == Fading) begin
          urn_prog_zone_field(1, ZF_READER_RANK, r, 0);
        end else begin
          urn_prog_zone_field(1, ZF_READER_RANK, r, rank);
          rank++;
        end
      end
      urn_prog_zone_write(1);
      enter_zone(1);
      clear_sticky();
      notes.push_back($sformatf("%0d sectors, reader %0d ranked first, SIR %.0f dB to %.0f dB",
                                sectors, Fading, SirFirst, SirLast));

      // One generator holds at most 256 sectors, so the zone runs on fresh
      // generators of the same channel in batches, with no new commit. The
      // checks of every batch keep the decision delay and target of the
      // first generator's solution, whose presets the zone holds.
      solved.centre = urn_gen_solve_centre(env.gen);
      foreach (solved.taps[j]) begin
        solved.taps[j] = urn_gen_solve_target(env.gen, j);
      end
      for (int first = 0; first < sectors; first += Batch) begin
        int s[$];
        int n = sectors - first < Batch ? sectors - first : Batch;
        if (first != 0) begin
          make_channel(472 + first / Batch);
          shape_reader(Fading, pw50, 1.0 - 0.05 * Fading, sir_of(first));
        end
        for (int k = 0; k < n; k++) begin
          s.push_back(k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone));
          plan[$].centre = solved.centre;
          plan[$].taps   = solved.taps;
        end

        // the interference of each sector set in the gap ahead of it, and
        // the zone's anchor read near the end of its data
        for (int k = 0; k < n; k++) begin
          int i = first + k;
          int home;
          wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 20);
          urn_gen_set_reader_sir(env.gen, Fading, sir_of(i));
          wait_beat(bit_beat(s[k], SEC_END, -160));
          rd("STATUS", 0, v);
          home = int'(v[AnchorLsb+:2]);
          anchor_of.push_back(home);
          if (i == 0 && home != Fading) begin
            log.error($sformatf("sector 0: STATUS.ANCHOR %0d, reader_rank puts reader %0d first",
                                home, Fading));
          end
          if (handover < 0 && i > 0 && home != Fading && anchor_of[i-1] == Fading) begin
            handover = i;
            notes.push_back($sformatf("anchor handed from reader %0d to %0d in sector %0d at %.1f dB",
                                      Fading, home, i, sir_of(i)));
          end else if (handover >= 0 && home == Fading) begin
            returns++;
            log.error($sformatf("sector %0d at %.1f dB: the anchor is back on reader %0d", i,
                                sir_of(i), Fading));
          end
        end
        wait_beat(sector_end_beat(s[$]) + 200);
      end
      drain();
      if (handover < 0 && anchor_of[$] == Fading) begin
        log.error($sformatf("reader %0d stays the anchor down to %.1f dB", Fading, SirLast), 1'b1);
      end else if (handover < 0) begin
        log.error($sformatf("no handover seen: reader %0d was never the anchor ahead of sector %0d",
                            Fading, anchor_of.size() - 1), 1'b1);
      end
      notes.push_back($sformatf("anchor back on the fading reader in %0d sectors", returns));
    endtask
  endclass

  // ===========================================================================
  // lonereturn: one clean reader acquires alone, the others in TA up to just
  // before the first sync bit at 97% + 1%
  // ===========================================================================

  class urn_test_lonereturn extends urn_rel_test;
    localparam int  Lone    = 0;
    localparam int  Zones   = 4;
    localparam int  TaBit   = 10;
    localparam real TaAmp   = 28.0;
    localparam real TaTau   = 2.0;
    localparam int  MaxTa   = 8;
    localparam int  LeadMin = -1;
    localparam int  LeadMax = 3;

    int others;
    int ta_fall[$];

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    // Head beat on which the other readers leave TA at the front-end output.
    // The head has moved on to the next beat by then, so the beat that the
    // same edge registered is one less.
    task watch_ta();
      bit was = 1'b0;
      forever begin
        bit now;
        @(env.tick);
        now = (urn_model_probe(env.model, ProbeTa) & others) != 0;
        if (was && !now) begin
          ta_fall.push_back(int'(env.head.beat) - 1);
        end
        was = now;
      end
    endtask

    virtual task run();
      real sets[Zones][3] = '{
          '{0.0, 13.4, 29.8},
          '{0.0, 47.6, 23.3},
          '{0.0, 30.4, 47.1},
          '{0.0, 44.2, 40.5}
      };
      int sync_beat[$];
      int per_zone = MaxTa / (num_readers - 1);
      int count = Zones * per_zone;
      logic [31:0] v;
      others        = ((1 << num_readers) - 1) & ~(1 << Lone);
      ratio_nominal = 0.97;
      offset        = 0.01;
      fork
        watch_ta();
      join_none
      bring_up(481, 0);
      clear_sticky();

      // A zone per generator, every other reader in TA from preamble bit 10
      // of every sector, as many sectors as the generator holds asperities.
      // The skew buffer holds a reader back by its delay, so a long delay
      // carries its erasure further towards the mark.
      for (int z = 0; z < Zones; z++) begin
        int s;
        for (int r = 0; r < MaxReaders; r++) begin
          delay[r] = sets[z][r];
        end
        make_channel(482 + z);
        program_zone(1 + z, z);
        enter_zone(1 + z);
        for (int i = 0; i < per_zone; i++) begin
          s = i == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
          sync_beat.push_back(bit_beat(s, SEC_SYNC));
          for (int r = 0; r < num_readers; r++) begin
            if (r != Lone) begin
              urn_gen_add_ta(env.gen, r, bit_beat(s, SEC_PREAMBLE, TaBit), TaAmp, TaTau);
            end
          end
        end
        wait_beat(sector_end_beat(s) + 200);
      end
      drain();

      // The flags must fall just ahead of the beat of the first sync bit, or
      // the sectors do not test the return they are meant to.
      if (ta_fall.size() != count) begin
        log.error($sformatf("the other readers left TA %0d times in %0d sectors", ta_fall.size(),
                            count), 1'b1);
      end
      for (int i = 0; i < count && i < ta_fall.size(); i++) begin
        int lead = sync_beat[i] - ta_fall[i];
        notes.push_back($sformatf("sector %0d: TA falls %0d cycles before the first sync bit's beat enters",
                                  i, lead));
        if (lead < LeadMin || lead > LeadMax) begin
          log.error($sformatf("sector %0d: TA falls %0d cycles before the first sync bit's beat enters, outside %0d to %0d",
                              i, lead, LeadMin, LeadMax), 1'b1);
        end
      end
      for (int r = 0; r < num_readers; r++) begin
        rd("TA_COUNT", r, v);
        if (v != (r == Lone ? 0 : count)) begin
          log.error($sformatf("TA_COUNT%0d %0d, expected %0d", r, v, r == Lone ? 0 : count));
        end
      end
      expect_bit("STICKY", 0, 1 << PeriodHeldBit, 1'b0, "PERIOD_HELD");
      expect_sticky(EV_NO_SYNC, 1'b0);
    endtask
  endclass

  // ===========================================================================
  // noload: every enabled reader in TA over the acquisition window of one
  // sector of a zone, at 40% and at 97% + 1%
  // ===========================================================================

  class urn_test_noload extends urn_rel_test;
    localparam int  Zones      = 2;
    localparam int  Sectors    = 4;
    localparam int  Blind      = 1;
    localparam int  Gap        = 200;
    localparam real TaAmp      = 28.0;
    localparam int  Watch      = 160;
    localparam int  TaLate     = 2;
    localparam int  NoLoad     = 1 << NoLoadBit;
    localparam int  CapStart   = (1 << 15) | (NoLoadBit << 8);
    localparam int  CapArmed   = 1;
    localparam int  CapRunning = 2;
    localparam int  CapSlack   = 4;

    int ta_first[MaxReaders];
    int ta_end[MaxReaders];
    int enable;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("erased_beat");
      covers.push_back("irq_rise");
      covers.push_back("irq_fall");
    endfunction

    // last window beat L of the zone (alignment, section 6.3)
    function int window_last(int zone);
      longint rate = longint'(urn_prog_zone_value(zone, ZF_RATE, 0));
      longint bits = rate >= 64'hca3d71 ? 32 : 35;
      return int'((3 * (bits << 24) - 1) / (8 * rate));
    endfunction

    // TA of every reader at the front-end output, in beats of sector s: the
    // first beat in TA and the first clear beat after it. The estimator takes
    // the front-end output of one cycle on the next, so beat 0 shows here
    // LAT_FE - 1 cycles after the model's sector start.
    task watch_ta(int s);
      int first = int'(LAT_FE) - 1;
      while (env.sos_cycle.size() <= s) begin
        @(env.tick);
      end
      for (int r = 0; r < MaxReaders; r++) begin
        ta_first[r] = -1;
        ta_end[r]   = -1;
      end
      for (int c = 0; c < Watch; c++) begin
        longint ta = urn_model_probe(env.model, ProbeTa);
        for (int r = 0; r < num_readers && c >= first; r++) begin
          bit now = ((ta >> r) & 1) != 0;
          if (now && ta_first[r] < 0) begin
            ta_first[r] = c - first;
          end else if (!now && ta_first[r] >= 0 && ta_end[r] < 0) begin
            ta_end[r] = c - first;
          end
        end
        @(env.tick);
      end
    endtask

    // Every reader in TA from the first beats of the window to past its last
    // beat L. The sector start clears the front end's low-pass sum, so TA
    // starts again a beat or two into the sector.
    function void judge_ta(int z);
      int last = window_last(cur_zone);
      for (int r = 0; r < num_readers; r++) begin
        notes.push_back($sformatf("zone %0d: reader %0d in TA from beat %0d to %0d of the sector, L = %0d",
                                  z, r, ta_first[r], ta_end[r] - 1, last));
        if (ta_first[r] < 0 || ta_first[r] > TaLate || (ta_end[r] >= 0 && ta_end[r] <= last + 1)) begin
          log.error($sformatf("zone %0d: reader %0d in TA from beat %0d to %0d, not over the window to beat L + 1 = %0d",
                              z, r, ta_first[r], ta_end[r] - 1, last + 1), 1'b1);
        end
      end
    endfunction

    task expect_irq(string where, logic want);
      wait_cycles(3);
      if (env.irq !== want) begin
        log.error($sformatf("%s: irq_o %b, expected %b with INT_ENABLE %08h", where, env.irq, want,
                            enable));
      end
    endtask

    task set_enable(int value);
      enable = value;
      apb_write(urn_prog_addr(REG_INT_ENABLE), value);
    endtask

    // NO_LOAD after sector i of zone z, then the interrupt, the capture and
    // the clear on the sector without a clean reader
    task check_sector(int z, int i);
      logic [31:0] sticky, status, v;
      int          since;
      bit          blind = i == Blind;
      string       where = $sformatf("zone %0d, sector %0d", z, i);
      rd("STICKY", 0, sticky);
      rd("INT_STATUS", 0, status);
      if (sticky[NoLoadBit] != blind || status[NoLoadBit] != blind) begin
        log.error($sformatf("%s: STICKY %08h, INT_STATUS %08h, NO_LOAD expected %s", where, sticky,
                            status, blind ? "set" : "clear"));
      end
      if (!blind) begin
        expect_irq(where, 1'b0);
        return;
      end
      expect_irq(where, (enable & NoLoad) != 0);

      // Capture on START_SEL 24. The read returns COUNT of its setup cycle,
      // a few cycles before the read completes.
      rd("CAP_STATUS", 0, v);
      since = env.cycle - env.no_load_cycle[$];
      notes.push_back($sformatf("%s: CAP_STATUS %08h, %0d cycles after the model's NO_LOAD", where,
                                v, since));
      if (v[1:0] != CapRunning || int'(v[27:16]) > since || int'(v[27:16]) < since - CapSlack) begin
        log.error($sformatf("%s: CAP_STATUS %08h, expected a capture running since NO_LOAD %0d cycles ago",
                            where, v, since));
      end

      // W1C, STICKY first so that the interrupt still stands
      wr("STICKY", 0, NoLoad);
      expect_bit("STICKY", 0, NoLoad, 1'b0, "NO_LOAD after its clear");
      expect_irq({where, ", STICKY cleared"}, (enable & NoLoad) != 0);
      if ((enable & NoLoad) == 0) begin
        set_enable(NoLoad);
        expect_irq({where, ", NO_LOAD enabled"}, 1'b1);
      end
      wr("INT_STATUS", 0, NoLoad);
      expect_bit("INT_STATUS", 0, NoLoad, 1'b0, "NO_LOAD after its clear");
      expect_irq({where, ", INT_STATUS cleared"}, 1'b0);
    endtask

    virtual task run();
      real rates[Zones] = '{0.40, 0.97};
      real offsets[Zones] = '{0.0, 0.01};
      real taus[Zones] = '{16.0, 5.0};
      int  enables[Zones] = '{NoLoad, 0};
      logic [31:0] v;
      bring_up(521, 0);
      clear_sticky();
      wr("INT_STATUS", 0, -1);

      for (int z = 0; z < Zones; z++) begin
        int s[Sectors];
        ratio_nominal = rates[z];
        offset        = offsets[z];
        make_channel(522 + z);
        program_zone(1 + z, z);
        enter_zone(1 + z);
        set_enable(enables[z]);

        // every reader in TA from the beat before the rise of one sector
        for (int i = 0; i < Sectors; i++) begin
          urn_outcome_e result = i == Blind ? OutAny : OutDone;
          s[i] = i == 0 ? add_sector(data_len, result) : add_sector_after(Gap, data_len, result);
          if (i == Blind) begin
            no_lock();
            no_load_planned.push_back(plan.size() - 1);
            for (int r = 0; r < num_readers; r++) begin
              urn_gen_add_ta(env.gen, r, bit_beat(s[i], SEC_PREAMBLE, 0) - 1, TaAmp, taus[z]);
            end
          end
        end

        for (int i = 0; i < Sectors; i++) begin
          if (i == Blind) begin
            wr("CAP_CTRL", 0, CapStart);
            apb_write(addr("CMD"), CapArmCmd);
            rd("CAP_STATUS", 0, v);
            if (v[1:0] != CapArmed) begin
              log.error($sformatf("zone %0d: CAP_STATUS %08h after the arm, expected armed", z, v));
            end
            watch_ta(no_load_planned[$]);
            judge_ta(z);
          end
          wait_beat(sector_end_beat(s[i]) + 20);
          check_sector(z, i);
        end
        wait_beat(sector_end_beat(s[Sectors-1]) + 200);
      end
      drain();

      // the model's events, one in each sector without a clean reader
      foreach (env.no_load_cycle[k]) begin
        notes.push_back($sformatf("model NO_LOAD on cycle %0d in sector %0d", env.no_load_cycle[k],
                                  env.no_load_sos[k]));
        if (k >= no_load_planned.size() || env.no_load_sos[k] != no_load_planned[k]) begin
          log.error($sformatf("model NO_LOAD in sector %0d, not a sector without a clean reader",
                              env.no_load_sos[k]), 1'b1);
        end
      end
      if (env.no_load_cycle.size() < no_load_planned.size()) begin
        log.error($sformatf("model NO_LOAD in %0d sectors, expected %0d", env.no_load_cycle.size(),
                            no_load_planned.size()), 1'b1);
      end
    endtask
  endclass

  // ===========================================================================
  // deadfig: the zone's anchor dies, or is masked by a rewrite of the zone
  // entry, while the other readers' own-track figures fall
  // ===========================================================================

  class urn_test_deadfig extends urn_rel_test;
    localparam int  Sectors    = 9;
    localparam int  Leaves     = 2;  // sector in which the anchor leaves
    localparam int  Falls      = 4;  // first sector with the others' interference raised
    localparam int  DeathBit   = 1000;
    localparam real SirOthers  = 20.0;
    localparam real SirFallen  = 8.0;
    localparam int  HeldLead   = 2;
    localparam int  HeldSearch = 600;
    localparam int  LoadBeats  = 50;  // after the load, ahead of the first tracking step

    bit  held_seen[$];
    bit  nosync_seen[$];
    int  held_expected;
    int  held_loaded;
    int  stale_sectors;
    real sir_best;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
      offset   = 0.003;
      // +URN_SIR_BEST=dB gives the leaving reader less interference than the
      // others for a diagnosis
      sir_best = SirOthers;
      void'($value$plusargs("URN_SIR_BEST=%f", sir_best));
    endfunction

    // Period loaded by the acquisition, the first change after the zone's
    // period, and the last cycle from the start on which the loop ran at it
    function bit loaded_period(int i, longint nominal, output longint loaded, output int lead);
      int c0, c;
      loaded = -1;
      lead   = -1;
      if (i >= env.sos_cycle.size()) begin
        return 1'b0;
      end
      c0 = env.sos_cycle[i];
      c  = c0;
      while (c < c0 + HeldSearch && env.period_at.exists(c) && env.period_at[c] != nominal) begin
        c++;
      end
      while (c < c0 + HeldSearch && env.period_at.exists(c) && env.period_at[c] == nominal) begin
        c++;
      end
      if (c >= c0 + HeldSearch || !env.period_at.exists(c)) begin
        return 1'b0;
      end
      loaded = env.period_at[c];
      for (int b = c0 - HeldLead; b < c0 + HeldSearch && env.period_at.exists(b); b++) begin
        if (env.period_at[b] == nominal) begin
          break;
        end
        if (env.period_at[b] == loaded) begin
          lead = b - c0;
        end
      end
      return 1'b1;
    endfunction

    task run_case(string name, int zone, int best, bit by_mask, int seed);
      int s[Sectors];
      int all = (1 << num_readers) - 1;
      int gone_from = by_mask ? Leaves + 1 : Leaves;
      int first = plan.size();
      int dead_mask = bit_of(EV_DEAD, best);
      int event_mask = (1 << PeriodHeldBit) | bit_of(EV_NO_SYNC);
      longint nominal;
      logic [31:0] v;

      // the leaving reader ranked first, the others after it in reader order
      for (int r = 0; r < num_readers; r++) begin
        reader_rank[r] = r == best ? 0 : (r < best ? r + 1 : r);
      end
      make_channel(seed);
      for (int r = 0; r < num_readers; r++) begin
        shape_reader(r, pw50, 1.0, r == best ? sir_best : SirOthers);
      end
      program_zone_with(zone, zone, '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL}, '{24, 6});
      enter_zone(zone);
      nominal = urn_prog_zone_value(zone, ZF_PERIOD, 0);
      notes.push_back($sformatf("%s: zone %0d, reader %0d at %.0f dB and ranked first, %s in sector %0d, the others from %.0f dB to %.0f dB in sector %0d",
                                name, zone, best, sir_best, by_mask ? "masked by the zone entry" : "dead",
                                Leaves, SirOthers, SirFallen, Falls));

      for (int k = 0; k < Sectors; k++) begin
        s[k] = k == 0 ? add_sector(data_len, OutAny) : add_sector_after(40, data_len, OutAny);
      end
      if (!by_mask) begin
        urn_gen_set_dead(env.gen, best, bit_beat(s[Leaves], SEC_DATA, DeathBit), GEN_NO_SIGNAL);
      end

      for (int k = 0; k < Sectors; k++) begin
        int     i = first + k;
        int     known, qual_bits, mask, end_mask, want_qual, open_qual, track;
        bit     any_qual, any_open, held, nosync;
        longint fig[MaxReaders], w[MaxReaders], tracked, loaded;
        int     lead;
        int     moved;
        real    ppm;
        longint ofs[MaxReaders];
        string  figs;

        // figures and period as the sector's acquisition will take them
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 4);
        if (k == Falls) begin
          for (int r = 0; r < num_readers; r++) begin
            if (r != best) begin
              urn_gen_set_reader_sir(env.gen, r, SirFallen);
            end
          end
        end
        qual_bits = read_figures(fig, w);
        for (int r = 0; r < num_readers; r++) begin
          ofs[r] = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r));
        end
        known     = (qual_bits >> 8) & all;
        tracked   = urn_model_probe(env.model, PROBE_PERIOD);
        mask      = k > Leaves ? all & ~(1 << best) : all;
        end_mask  = k >= gone_from ? all & ~(1 << best) : all;
        want_qual = quality_level(fig, w, known, QualThr, QualShift);
        open_qual = quality_level(fig, w, known, QualThr, QualShift, mask);
        figs      = figure_text(fig, w, known);
        if ((qual_bits & all) != want_qual) begin
          log.error($sformatf("%s sector %0d: qualified readers %0b in the model, %0b by section 6.10.9",
                              name, k, qual_bits & all, want_qual));
        end

        // The zone's first sector takes the entry's order, later ones the
        // figures, and only readers in the mask can be members.
        any_qual = k == 0 || known == 0 || (want_qual & mask) != 0;
        any_open = k == 0 || known == 0 || (open_qual & mask) != 0;
        if (!any_qual) begin
          held_expected++;
        end
        if (!any_qual && any_open) begin
          stale_sectors++;
        end

        // A load keeps the offset of every reader that is not qualified.
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) + LoadBeats);
        moved = 0;
        for (int r = 0; r < num_readers; r++) begin
          moved |= int'(urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r)) != ofs[r]) << r;
        end
        if (k > 0 && (moved & ~(want_qual & mask)) != 0) begin
          log.error($sformatf("%s sector %0d: offsets %0b moved at the load with readers %0b qualified in mask %0b",
                              name, k, moved, want_qual, mask));
        end

        // the mask follows the rewritten entry from the next sector start
        if (by_mask && k == Leaves) begin
          wait_beat(bit_beat(s[k], SEC_DATA, data_len / 2));
          urn_prog_zone_field(zone, ZF_READER_EN, 0, all & ~(1 << best));
          urn_prog_zone_write(zone);
          void'(env.apb.push_prog());
          while (env.apb.busy()) begin
            @(env.tick);
          end
          check_staged($sformatf("%s sector %0d, entry rewritten", name, k), 16'hffff);
          urn_prog_commit();
          apb_flush();
          check_staged($sformatf("%s sector %0d, after the commit", name, k), 0);
          while (env.head.beat < sector_end_beat(s[k])) begin
            @(env.tick);
            if (urn_model_probe(env.model, PROBE_MASK) != all) begin
              log.error($sformatf("%s sector %0d: mask %0b before the next sector start", name, k,
                                  urn_model_probe(env.model, PROBE_MASK)), 1'b1);
              break;
            end
          end
        end
        if (by_mask && k == Leaves + 1) begin
          if (urn_model_probe(env.model, PROBE_MASK) != mask) begin
            log.error($sformatf("%s sector %0d: mask %0b after the start, the entry gives %0b", name,
                                k, urn_model_probe(env.model, PROBE_MASK), mask));
          end
          // The start of the same zone keeps the figures of the readers in
          // the mask and the masked reader loses its own.
          if (((urn_model_probe(env.model, PROBE_QUAL) >> 8) & all) != (known & mask)) begin
            log.error($sformatf("%s sector %0d: figures known %0b after the start, expected %0b",
                                name, k, (urn_model_probe(env.model, PROBE_QUAL) >> 8) & all,
                                known & mask));
          end
        end

        // The stand-in of a dead or masked home does not show in ANCHOR.
        // The tracking anchor is the first qualified reader after home, or
        // failing that the first one in the mask.
        track = best;
        if (k >= gone_from) begin
          int pick = k == Leaves ? end_mask : end_mask & want_qual;
          track = -1;
          for (int j = 1; j <= num_readers && track < 0; j++) begin
            if (((pick >> ((best + j) % num_readers)) & 1) != 0) begin
              track = (best + j) % num_readers;
            end
          end
          for (int j = 1; j <= num_readers && track < 0; j++) begin
            if (((end_mask >> ((best + j) % num_readers)) & 1) != 0) begin
              track = (best + j) % num_readers;
            end
          end
        end
        wait_beat(bit_beat(s[k], SEC_END, -160));
        check_anchor($sformatf("%s sector %0d near its end", name, k), best, track);

        // events of the sector, then cleared for the next
        wait_beat(sector_end_beat(s[k]) + 16);
        rd("STICKY", 0, v);
        held   = v[PeriodHeldBit];
        nosync = (v & bit_of(EV_NO_SYNC)) != 0;
        held_seen.push_back(held);
        nosync_seen.push_back(nosync);
        if (held != !any_qual) begin
          log.error($sformatf("%s sector %0d: PERIOD_HELD %0b with readers %0b qualified in mask %0b",
                              name, k, held, want_qual, mask));
        end
        // The loop still tracks between sectors, so a held period is looked
        // for on the cycles from the start to the zone period's reload.
        if (!loaded_period(i, nominal, loaded, lead)) begin
          log.error($sformatf("%s sector %0d: no load found after the zone's period", name, k), 1'b1);
        end else if (!any_qual && tracked == nominal) begin
          log.error($sformatf("%s sector %0d: the tracked period equals the zone's, so a held period cannot be told apart",
                              name, k), 1'b1);
        end else if (!any_qual && lead < 0) begin
          log.error($sformatf("%s sector %0d: loaded period %06h with no qualified reader, tracked %06h before the start",
                              name, k, loaded, tracked), 1'b1);
        end else if (!any_qual) begin
          held_loaded++;
        end
        ppm = (real'(loaded) - real'(tracked)) / real'(tracked) * 1.0e6;
        if (((v & dead_mask) != 0) != (!by_mask && k >= Leaves)) begin
          log.error($sformatf("%s sector %0d: STICKY %08h, DEAD[%0d] %s expected", name, k, v,
                              best, !by_mask && k >= Leaves ? "set" : "clear"));
        end
        wr("STICKY", 0, event_mask);
        notes.push_back($sformatf("%s sector %0d: figures%s, mask %0b, qualified %0b (%0b without the readers outside the mask), PERIOD_HELD %0b, loaded period %.0f ppm off the tracked one, offsets %0b moved, NO_SYNC %0b",
                                  name, k, figs, mask, want_qual, open_qual, held, ppm, moved,
                                  nosync));
      end
      wait_beat(sector_end_beat(s[Sectors-1]) + 100);
    endtask

    virtual task run();
      int best_b = num_readers - 1;
      bring_up(491, 0);
      clear_sticky();
      run_case("dead", 1, 0, 1'b0, 492);

      // the dead reader back before the next zone
      wr("STICKY", 0, bit_of(EV_DEAD, 0));
      run_case("masked", 2, best_b, 1'b1, 493);
      drain();
    endtask

    // A sector with sync must complete, and one without must say so.
    virtual function void finish();
      int lost = 0;
      super.finish();
      for (int i = 0; i < env.sb.sectors.size() && i < nosync_seen.size(); i++) begin
        urn_sector_rec_t rec = env.sb.sectors[i];
        if (rec.sync_found && (rec.close_erasure || rec.data_samples != data_len)) begin
          log.error($sformatf("sector %0d: %0d data samples, close erasure %0b", i,
                              rec.data_samples, rec.close_erasure));
        end
        if (!rec.sync_found) begin
          lost++;
          if (!nosync_seen[i]) begin
            log.error($sformatf("sector %0d: no sync on the stream and NO_SYNC clear", i));
          end
        end else if (nosync_seen[i]) begin
          log.error($sformatf("sector %0d: sync on the stream and NO_SYNC set", i));
        end
      end
      if (nosync_seen.size() != 2 * Sectors) begin
        log.error($sformatf("%0d sectors judged, expected %0d", nosync_seen.size(), 2 * Sectors),
                  1'b1);
      end
      log.info($sformatf("%0d sectors without sync, %0d with the period held (%0d loaded the tracked period), %0d of them held only because of a figure from outside the mask",
                         lost, held_expected, held_loaded, stale_sectors));
    endfunction
  endclass

  // ===========================================================================
  // deadbest: deadfig with the leaving reader 10 dB cleaner than the others
  // ===========================================================================

  class urn_test_deadbest extends urn_test_deadfig;
    localparam real SirBest = 30.0;

    function new(urn_env env);
      super.new(env);
      sir_best = SirBest;
      void'($value$plusargs("URN_SIR_BEST=%f", sir_best));
    endfunction
  endclass

  // ===========================================================================
  // handback: the zone's anchor handed over on its falling figure, and handed
  // back once the figure has recovered to the hand-back level
  // ===========================================================================

  class urn_test_handback extends urn_rel_test;
    localparam int  Home       = 1;
    localparam int  Sectors    = 12;
    localparam int  Worse      = 2;  // first sector with the anchor's interference raised
    localparam int  Between    = 5;  // first sector with it between the two levels
    localparam int  Better     = 8;  // first sector with it lowered again
    localparam real SirClean   = 20.0;
    localparam real SirWorse   = 5.0;
    localparam real SirBetween = 10.0;

    function new(urn_env env);
      super.new(env);
      data_len = 4096;
      offset   = 0.003;
    endfunction

    virtual task run();
      int s[Sectors];
      int all = (1 << num_readers) - 1;
      int home = Home;
      int away = 0;
      int standin = 0;
      int away_sectors = 0;
      int kept_sectors = 0;
      int returns = 0;
      bring_up(501, 0);
      clear_sticky();

      // every reader at one interference level, the anchor ranked first
      for (int r = 0; r < num_readers; r++) begin
        reader_rank[r] = r == Home ? 0 : (r < Home ? r + 1 : r);
      end
      make_channel(502);
      for (int r = 0; r < num_readers; r++) begin
        shape_reader(r, pw50, 1.0, SirClean);
      end
      program_zone(1, 1);
      enter_zone(1);
      notes.push_back($sformatf("reader %0d ranked first, at %.0f dB in sectors %0d to %0d, %.0f dB in sectors %0d to %0d and %.0f dB otherwise",
                                Home, SirWorse, Worse, Between - 1, SirBetween, Between, Better - 1,
                                SirClean));
      for (int k = 0; k < Sectors; k++) begin
        s[k] = k == 0 ? add_sector(data_len, OutDone) : add_sector_after(40, data_len, OutDone);
      end

      for (int k = 0; k < Sectors; k++) begin
        longint fig[MaxReaders], w[MaxReaders];
        int     bits, known, qual, back, p;
        bit     pass;

        // figures as the sector's acquisition will take them
        wait_beat(urn_gen_sector_beat(env.gen, s[k], SEC_RISE) - 4);
        if (k == Worse) begin
          urn_gen_set_reader_sir(env.gen, Home, SirWorse);
        end
        if (k == Between) begin
          urn_gen_set_reader_sir(env.gen, Home, SirBetween);
        end
        if (k == Better) begin
          urn_gen_set_reader_sir(env.gen, Home, SirClean);
        end
        bits  = read_figures(fig, w);
        known = (bits >> 8) & all;
        qual  = quality_level(fig, w, known, QualThr, QualShift);
        back  = quality_level(fig, w, known, BackThr, BackShift);
        if ((bits & all) != qual || ((bits >> 4) & all) != back) begin
          log.error($sformatf("sector %0d: qual %0b and qual_back %0b in the model, %0b and %0b by section 6.10.9",
                              k, bits & all, (bits >> 4) & all, qual, back));
        end

        // Acquisition anchor by section 6.6 with every reader clean. The
        // entry's order stands in while no figure is known.
        if (known == 0) begin
          qual = all;
          back = all;
        end
        if (k == 0) begin
          p    = Home;
          home = Home;
          away = 0;
        end else begin
          pass = away ? ((back >> home) & 1) : ((qual >> home) & 1);
          p    = pass ? home : -1;
          for (int j = 1; j < num_readers && p < 0; j++) begin
            if (((qual >> ((home + j) % num_readers)) & 1) != 0) begin
              p = (home + j) % num_readers;
            end
          end
          if (p < 0) begin
            p = home;
          end
          if (away && pass) begin
            returns++;
          end
          if (away && !pass && ((qual >> home) & 1) != 0) begin
            kept_sectors++;
          end
          away = !pass;
        end
        standin = p;
        away_sectors += away;
        notes.push_back($sformatf("sector %0d: figures%s, qualified %0b, at the hand-back level %0b, anchor %0d%s",
                                  k, figure_text(fig, w, known), qual, back, p, away ? ", home away" : ""));

        wait_beat(bit_beat(s[k], SEC_END, -160));
        check_anchor($sformatf("sector %0d near its end", k), away ? standin : home, p);
      end
      run_sectors();
      drain();

      // the handover and the hand-back must both happen in the zone
      if (away_sectors == 0) begin
        log.error($sformatf("reader %0d was never handed over", Home), 1'b1);
      end
      if (kept_sectors == 0) begin
        log.error($sformatf("reader %0d was never qualified below the hand-back level while away",
                            Home), 1'b1);
      end
      if (returns == 0 || away) begin
        log.error($sformatf("reader %0d was not handed back by the last sector", Home), 1'b1);
      end
      expect_bit("STICKY", 0, 1 << PeriodHeldBit, 1'b0, "PERIOD_HELD");
      expect_sticky(EV_NO_SYNC, 1'b0);
      notes.push_back($sformatf("%0d sectors with the anchor away, %0d of them with it qualified, %0d hand-backs",
                                away_sectors, kept_sectors, returns));
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_rel_test_create(string name, urn_env env);
    urn_test_ofslimit t_ofslimit;
    urn_test_standin  t_standin;
    urn_test_adaptsat t_adaptsat;
    urn_test_deadeach t_deadeach;
    urn_test_capstop  t_capstop;
    urn_test_zoneread t_zoneread;
    urn_test_apbdrop  t_apbdrop;
    urn_test_caprearm t_caprearm;
    urn_test_anchorfade t_anchorfade;
    urn_test_lonereturn t_lonereturn;
    urn_test_noload   t_noload;
    urn_test_deadfig  t_deadfig;
    urn_test_deadbest t_deadbest;
    urn_test_handback t_handback;
    case (name)
      "ofslimit": begin
        t_ofslimit = new(env);
        return t_ofslimit;
      end
      "standin": begin
        t_standin = new(env);
        return t_standin;
      end
      "adaptsat": begin
        t_adaptsat = new(env);
        return t_adaptsat;
      end
      "deadeach": begin
        t_deadeach = new(env);
        return t_deadeach;
      end
      "capstop": begin
        t_capstop = new(env);
        return t_capstop;
      end
      "zoneread": begin
        t_zoneread = new(env);
        return t_zoneread;
      end
      "apbdrop": begin
        t_apbdrop = new(env);
        return t_apbdrop;
      end
      "caprearm": begin
        t_caprearm = new(env);
        return t_caprearm;
      end
      "anchorfade": begin
        t_anchorfade = new(env);
        return t_anchorfade;
      end
      "lonereturn": begin
        t_lonereturn = new(env);
        return t_lonereturn;
      end
      "noload": begin
        t_noload = new(env);
        return t_noload;
      end
      "deadfig": begin
        t_deadfig = new(env);
        return t_deadfig;
      end
      "deadbest": begin
        t_deadbest = new(env);
        return t_deadbest;
      end
      "handback": begin
        t_handback = new(env);
        return t_handback;
      end
      default: return null;
    endcase
  endfunction

endpackage
