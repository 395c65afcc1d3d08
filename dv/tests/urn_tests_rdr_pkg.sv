// =============================================================================
// urn_tests_rdr_pkg.sv
// Reader-event, capture and register readback tests
// =============================================================================

package urn_tests_rdr_pkg;

  import urn_tdmr_pkg::*;
  import urn_model_dpi_pkg::*;
  import urn_gen_dpi_pkg::*;
  import urn_prog_dpi_pkg::*;
  import urn_tb_pkg::*;
  import urn_tests_pkg::*;

  import "DPI-C" function int urn_prog_addr_name(
    input string name,
    input int    index
  );

  localparam int SnapWords   = MaxReaders * 8;
  localparam int TargetWords = 3;
  localparam int OfsFrac     = 4096;
  localparam int ProbeTa     = 17;  // readers with ta_o set at the front-end output

  // ===========================================================================
  // Base of the reader tests: named registers and readback helpers
  // ===========================================================================

  class urn_rdr_test extends urn_test;
    int snap[MaxReaders][16];
    int snap_target[5];

    function new(urn_env env);
      super.new(env);
    endfunction

    function int addr(string name, int index = 0);
      int a = urn_prog_addr_name(name, index);
      if (a < 0) begin
        log.error($sformatf("register %s has no address", name), 1'b1);
        return 0;
      end
      return a;
    endfunction

    // every read is compared with the model by the APB master
    task rd(string name, int index, output logic [31:0] value);
      apb_read(addr(name, index), value);
    endtask

    task wr(string name, int index, int value);
      apb_write(addr(name, index), value);
    endtask

    function int sext(logic [31:0] value, int width);
      return int'(value << (32 - width)) >>> (32 - width);
    endfunction

    // offset of reader r in samples, as OFFSETr reads
    task read_offset(int r, output real ofs);
      logic [31:0] v;
      rd("OFFSET", r, v);
      ofs = real'(sext(v, 19)) / OfsFrac;
    endtask

    // status, counters, monitor results and offsets
    task read_status();
      logic [31:0] v;
      string names[$] = '{
          "STATUS",
          "STICKY",
          "INT_STATUS",
          "DROP_COUNT",
          "COMB_SAT_COUNT",
          "MON_MSE",
          "MON_POWER",
          "MON_SNR"
      };
      foreach (names[i]) begin
        rd(names[i], 0, v);
      end
      for (int r = 0; r < MaxReaders; r++) begin
        rd("TA_COUNT", r, v);
        rd("OFFSET", r, v);
      end
    endtask

    // snapshot command, then every coefficient and target word
    task read_snapshot();
      logic [31:0] v;
      urn_prog_cmd(0, 1, 0, 0, 0);
      apb_flush();
      for (int w = 0; w < SnapWords; w++) begin
        rd("COEF_SNAP", w, v);
        snap[w/8][2*(w%8)]   = sext(v & 32'hfff, 12);
        snap[w/8][2*(w%8)+1] = sext((v >> 16) & 32'hfff, 12);
      end
      for (int w = 0; w < TargetWords; w++) begin
        rd("TARGET_SNAP", w, v);
        snap_target[2*w] = sext(v & 32'h3ff, 10);
        if (w < 2) begin
          snap_target[2*w+1] = sext((v >> 16) & 32'h3ff, 10);
        end
      end
    endtask

    task expect_bit(string name, int index, logic [31:0] mask, bit set, string what);
      logic [31:0] v;
      rd(name, index, v);
      if (((v & mask) != 0) != set) begin
        log.error($sformatf("%s %08h: %s expected %s", name, v, what, set ? "set" : "clear"));
      end
    endtask

    // zone entry with a few fields changed after the defaults
    function void program_zone_with(int zone, int preset_set, int fields[$], int values[$]);
      program_zone(zone, preset_set);
      foreach (fields[i]) begin
        urn_prog_zone_field(zone, fields[i], 0, values[i]);
      end
      urn_prog_zone_write(zone);
    endfunction

    function int sector_end_beat(int s);
      return urn_gen_sector_beat(env.gen, s, SEC_FALL);
    endfunction

    virtual function void finish();
      super.finish();
      log.info($sformatf("%0d APB reads compared with the model", env.apb.reads_checked));
      foreach (env.apb.read_mismatch[a]) begin
        log.error($sformatf("%0d reads of 0x%03h differ from the model", env.apb.read_mismatch[a], a),
                  1'b1);
      end
      if (env.apb.reads_checked == 0) begin
        log.error("no APB read was compared with the model", 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // readback: monitor, snapshot, status and counters against the model
  // ===========================================================================

  class urn_test_readback extends urn_rdr_test;
    function new(urn_env env);
      super.new(env);
      data_len = 4096;
    endfunction

    virtual task run();
      int          s;
      logic [31:0] v;
      bring_up(151, 0);
      read_status();
      read_snapshot();

      // first sector: reads while the engine adapts and after the end
      s = add_sector(data_len, OutDone);
      wait_beat(bit_beat(s, SEC_PREAMBLE, 60));
      read_status();
      wait_beat(bit_beat(s, SEC_DATA, 1500));
      read_status();
      read_snapshot();
      for (int k = 0; k < 8; k++) begin
        rd("MON_MSE", 0, v);
        rd("MON_SNR", 0, v);
        wait_cycles(7 * k);
      end
      wait_beat(sector_end_beat(s) + 100);
      read_status();
      read_snapshot();
      expect_bit("INT_STATUS", 0, urn_prog_event_mask(EV_MON_DONE, 0), 1'b1, "MON_DONE");
      rd("MON_MSE", 0, v);
      if (v == 0) begin
        log.error("MON_MSE reads zero after a sector of 4,096 bits");
      end

      // counters and sticky bits cleared, then a sector with a short window
      urn_prog_cmd(0, 0, 0, 1, 0);
      apb_flush();
      clear_sticky();
      apb_write(urn_prog_addr(REG_INT_STATUS), 32'hffff_ffff);
      read_status();
      urn_prog_ctrl(1, 0, 4);
      urn_prog_commit();
      apb_flush();
      wait_cycles(8);
      s = add_sector_after(40, data_len, OutDone);
      wait_beat(bit_beat(s, SEC_DATA, 800));
      read_snapshot();
      for (int k = 0; k < 24; k++) begin
        rd("MON_POWER", 0, v);
        rd("STATUS", 0, v);
      end
      wait_beat(sector_end_beat(s) + 100);
      read_status();
      read_snapshot();
      drain();
      read_status();
    endtask
  endclass

  // ===========================================================================
  // dead: a reader dies in mid-sector and the others carry the zone on
  // ===========================================================================

  class urn_test_dead extends urn_rdr_test;
    function new(urn_env env);
      super.new(env);
      data_len = 4096;
    endfunction

    // block snapshot of every coefficient
    task snap_copy(output int c[MaxReaders][16]);
      read_snapshot();
      c = snap;
    endtask

    virtual task run();
      int s1, s2, s3, dead_beat, limit, mask_beat;
      int dead_r = num_readers - 1;
      int c_before[MaxReaders][16];
      int c_a[MaxReaders][16];
      int c_b[MaxReaders][16];
      int moved[MaxReaders];
      logic [31:0] dead_mask;
      bring_up(161, 0);

      // zone 1: a reader is declared dead after 24 beats below 1.5 ADC LSB
      make_channel(162);
      // The tracking step of the coefficients is kept at the acquisition
      // step, so that the live branches visibly adapt in the second sector.
      program_zone_with(1, 1, '{ZF_DEAD_BEATS, ZF_DEAD_LEVEL, ZF_COEF_MU_TRK}, '{24, 6, 14});
      enter_zone(1);
      dead_mask = urn_prog_event_mask(EV_DEAD, dead_r);

      s1        = add_sector(data_len, OutDone);
      s2        = add_sector_after(40, data_len, OutDone);
      dead_beat = bit_beat(s1, SEC_DATA, 600);
      urn_gen_set_dead(env.gen, dead_r, dead_beat, GEN_NO_SIGNAL);

      wait_beat(dead_beat - 150);
      snap_copy(c_before);
      wait_beat(dead_beat);
      if (urn_model_probe(env.model, PROBE_MASK) != (1 << num_readers) - 1) begin
        log.error($sformatf("reader mask %0h before the reader died",
                            urn_model_probe(env.model, PROBE_MASK)));
      end

      // the mask drops the reader within the sector
      limit     = sector_end_beat(s1);
      mask_beat = -1;
      while (env.head.beat < limit) begin
        @(env.tick);
        if (((urn_model_probe(env.model, PROBE_MASK) >> dead_r) & 1) == 0) begin
          mask_beat = int'(env.head.beat);
          break;
        end
      end
      if (mask_beat < 0) begin
        log.error($sformatf("reader %0d still in the mask at the end of the sector", dead_r), 1'b1);
      end else begin
        notes.push_back($sformatf("reader %0d dead from beat %0d, masked at beat %0d", dead_r,
                                  dead_beat, mask_beat));
      end
      expect_bit("STICKY", 0, dead_mask, 1'b1, $sformatf("DEAD[%0d]", dead_r));
      for (int r = 0; r < num_readers; r++) begin
        if (r != dead_r) begin
          expect_bit("STICKY", 0, urn_prog_event_mask(EV_DEAD, r), 1'b0, $sformatf("DEAD[%0d]", r));
        end
      end

      // the dead branch holds its coefficients, the others keep adapting
      wait_cycles(20);
      snap_copy(c_a);
      wait_beat(bit_beat(s2, SEC_DATA, 2000));
      snap_copy(c_b);
      foreach (moved[r]) begin
        moved[r] = 0;
        for (int t = 0; t < 16; t++) begin
          moved[r] += (c_a[r][t] != c_b[r][t]);
        end
      end
      for (int r = 0; r < num_readers; r++) begin
        notes.push_back($sformatf("reader %0d: %0d taps moved after the death", r, moved[r]));
        if (r == dead_r && moved[r] != 0) begin
          log.error($sformatf("dead reader %0d: %0d coefficients changed while masked", r, moved[r]));
        end
        if (r != dead_r && moved[r] == 0) begin
          log.error($sformatf("reader %0d: no coefficient changed after reader %0d died", r, dead_r));
        end
      end
      if (((urn_model_probe(env.model, PROBE_MASK) >> dead_r) & 1) != 0) begin
        log.error("the dead reader is back in the mask in the next sector of the zone");
      end
      wait_beat(sector_end_beat(s2) + 100);

      // a clear of DEAD unmasks the reader, and the next dead event sets it again
      apb_write(addr("STICKY"), dead_mask);
      wait_cycles(4);
      if (((urn_model_probe(env.model, PROBE_MASK) >> dead_r) & 1) == 0) begin
        log.error("the reader stays masked after DEAD was cleared");
      end
      s3 = add_sector_after(40, data_len, OutAny);
      wait_beat(sector_end_beat(s3) + 100);
      expect_bit("STICKY", 0, dead_mask, 1'b1, $sformatf("DEAD[%0d] after the clear", dead_r));
      read_status();
      drain();
    endtask
  endclass

  // ===========================================================================
  // taone: asperities on one reader, before the mark, in the data and over it
  // ===========================================================================

  class urn_test_taone extends urn_rdr_test;
    int held_cycles;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
      covers.push_back("erased_beat");
    endfunction

    // In the data, a cycle that follows 21 cycles with an active reader in
    // TA leaves every offset as it was. A block that closed just before the
    // TA still lands its step 20 cycles later and moves the offset on the
    // next cycle.
    task watch_offsets();
      int     ta_run = 0;
      longint last[MaxReaders];
      forever begin
        longint now[MaxReaders];
        longint ta;
        @(env.tick);
        for (int r = 0; r < num_readers; r++) begin
          now[r] = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r));
        end
        if (ta_run >= 21 && urn_model_probe(env.model, PROBE_SEQ_STATE) == SEQ_DATA) begin
          held_cycles++;
          for (int r = 0; r < num_readers; r++) begin
            if (now[r] != last[r]) begin
              log.error($sformatf("reader %0d: offset moved by %0d LSB with a reader in TA", r,
                                  now[r] - last[r]));
            end
          end
        end
        ta = urn_model_probe(env.model, ProbeTa) & urn_model_probe(env.model, PROBE_MASK);
        ta_run = ta != 0 ? ta_run + 1 : 0;
        last = now;
      end
    endtask

    // offset of reader r on the model's move to DATA in sector s
    task offset_at_sync(int s, int r, longint held);
      int limit = sector_end_beat(s);
      while (env.head.beat < limit) begin
        @(env.tick);
        if (urn_model_probe(env.model, PROBE_SEQ_STATE) == SEQ_DATA) begin
          longint ofs = urn_model_probe(env.model, probe_reader(PROBE_OFFSET, r));
          notes.push_back($sformatf("reader %0d at sync: offset %0d, held %0d", r, ofs, held));
          if (ofs != held) begin
            log.error($sformatf("reader %0d in TA in the estimation window: offset %0d, loaded %0d",
                                r, ofs, held));
          end
          return;
        end
      end
      log.error($sformatf("sector %0d: the model never reached the data state", s), 1'b1);
    endtask

    // The sector with the asperity over the mark must still find sync. Its
    // lanes are erased but not empty, so the detector decides the mark from
    // the clean readers' branches.
    virtual task run();
      int          s[3];
      int          ta_beat, first, last, sync_at;
      int          ta_r = 1;
      real         ofs;
      longint      held;
      logic [31:0] v;
      fork
        watch_offsets();
      join_none
      bring_up(171, 0);

      // preamble: from bit 10 over 2 beats, out of TA before the mark
      s[0] = add_sector(data_len, OutDone);
      urn_gen_add_ta(env.gen, ta_r, bit_beat(s[0], SEC_PREAMBLE, 10), 28.0, 2.0);

      // data
      s[1]    = add_sector_after(30, data_len, OutDone);
      ta_beat = bit_beat(s[1], SEC_DATA, 700);
      urn_gen_add_ta(env.gen, ta_r, ta_beat, 28.0, 6.0);

      // over the mark: from bit 40 over 6 beats, in TA through the mark
      s[2] = add_sector_after(30, data_len, OutDone);
      urn_gen_add_ta(env.gen, ta_r, bit_beat(s[2], SEC_PREAMBLE, 40), 28.0, 6.0);

      // The first sector after the enable loads the zone delays, and the
      // reader in TA over the estimation window keeps its own.
      held = longint'(urn_prog_zone_value(cur_zone, ZF_DELAY, ta_r)) << 6;
      offset_at_sync(s[0], ta_r, held);

      // the block's offsets through the data asperity, against the model
      wait_beat(ta_beat - 4);
      for (int k = 0; k < 10; k++) begin
        for (int r = 0; r < num_readers; r++) begin
          read_offset(r, ofs);
        end
      end
      run_sectors();
      drain();

      // counts and sticky bits of the asperity reader alone
      for (int r = 0; r < MaxReaders; r++) begin
        rd("TA_COUNT", r, v);
        if (v != (r == ta_r ? 3 : 0)) begin
          log.error($sformatf("TA_COUNT%0d %0d, expected %0d", r, v, r == ta_r ? 3 : 0));
        end
      end
      for (int r = 0; r < num_readers; r++) begin
        expect_bit("STICKY", 0, urn_prog_event_mask(EV_TA, r), r == ta_r, $sformatf("TA[%0d]", r));
      end
      expect_sticky(EV_NO_SYNC, 1'b0);

      // erased samples: before the mark, in the data, inside the sync window
      for (int i = 0; i < env.sb.sectors.size() && i < 3; i++) begin
        urn_sector_rec_t rec = env.sb.sectors[i];
        erased_span(i, first, last);
        sync_at = rec.data_first >= 0 ? rec.data_first - rec.first_sample : -1;
        notes.push_back($sformatf("sector %0d: samples %0d to %0d erased, data from %0d", i, first,
                                  last, sync_at));
        if (first < 0) begin
          log.error($sformatf("sector %0d: no erased beat during the asperity", i));
        end else if (i == 0 && sync_at >= 0 && last >= sync_at - sync_len) begin
          log.error($sformatf("sector 0: erasure up to sample %0d reaches the mark before %0d", last,
                              sync_at));
        end else if (i == 1 && sync_at >= 0 && first < sync_at) begin
          log.error($sformatf("sector 1: erasure from sample %0d before the data at %0d", first,
                              sync_at));
        end else if (i == 2 && last < preamble_len) begin
          log.error($sformatf("sector 2: erasure ends at sample %0d, before the sync window", last));
        end
      end
      read_status();
      notes.push_back($sformatf("%0d data cycles checked with a reader in TA", held_cycles));
      if (held_cycles == 0) begin
        log.error("no data cycle with an active reader in TA", 1'b1);
      end
    endtask
  endclass

  // ===========================================================================
  // mask: readers left out by the zone entry
  // ===========================================================================

  class urn_test_mask extends urn_rdr_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      int masks[2];
      bring_up(181, 0);
      if (num_readers == 3) begin
        masks = '{3'b101, 3'b110};
      end else begin
        masks = '{2'b10, 2'b01};
      end
      foreach (masks[i]) begin
        int s, limit;
        bit seen;
        // The masked reader carries noise alone, so that the solver's presets
        // of the other readers suit the combination without it.
        make_channel(182 + i);
        for (int r = 0; r < num_readers; r++) begin
          if (!masks[i][r]) begin
            urn_gen_set_reader(env.gen, r, delay[r], 0.0, 0.0, 0.0, 0.0);
          end
        end
        program_zone_with(1 + i, 1 + i, '{ZF_READER_EN}, '{masks[i]});
        enter_zone(1 + i);
        s     = add_sector(data_len, OutDone);
        limit = sector_end_beat(s);
        seen  = 1'b0;
        // the mask through the sector, and the offsets read every 40 cycles
        while (env.head.beat < limit) begin
          real ofs;
          wait_cycles(40);
          if (urn_model_probe(env.model, PROBE_SEQ_STATE) != SEQ_IDLE) begin
            seen = 1'b1;
            if (urn_model_probe(env.model, PROBE_MASK) != masks[i]) begin
              log.error($sformatf("reader mask %0h in the sector, zone entry %0h",
                                  urn_model_probe(env.model, PROBE_MASK), masks[i]));
              break;
            end
          end
          for (int r = 0; r < num_readers; r++) begin
            read_offset(r, ofs);
          end
        end
        if (!seen) begin
          log.error($sformatf("mask %0b: the sector never started", masks[i]));
        end
        wait_beat(limit + 100);
        read_status();
        for (int r = 0; r < num_readers; r++) begin
          expect_bit("STICKY", 0, urn_prog_event_mask(EV_DEAD, r), 1'b0, $sformatf("DEAD[%0d]", r));
        end
      end
      drain();
    endtask
  endclass

  // ===========================================================================
  // Offset residual against the generator's delays
  // ===========================================================================

  // The offset d_r of OFFSETr is the delay that the skew buffer and the
  // interpolator add to reader r, in samples. The generator's reader r sees
  // the medium d_r samples ahead of reader 0, so aligned readers have
  // d_r - d_0 equal to the generator's delay difference, and the residual in
  // bits is that difference error times the baud ratio.
  class urn_rdr_track_test extends urn_rdr_test;
    real err_sq[2];
    int  err_n[2];
    real err_max[2];

    function new(urn_env env);
      super.new(env);
    endfunction

    task measure_offsets(int phase, string where);
      real ofs[MaxReaders];
      for (int r = 0; r < num_readers; r++) begin
        read_offset(r, ofs[r]);
      end
      for (int r = 1; r < num_readers; r++) begin
        real truth = urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, 0);
        real e = (ofs[r] - ofs[0] - truth) * ratio();
        err_sq[phase] += e * e;
        err_n[phase]++;
        if ((e < 0 ? -e : e) > err_max[phase]) begin
          err_max[phase] = e < 0 ? -e : e;
        end
        log.info($sformatf("%s, reader %0d: offset %.4f, true %.4f, error %.4f bit", where, r,
                           ofs[r] - ofs[0], truth, e));
      end
    endtask

    // waits for the model's move to DATA within the sector; 0 when it never came
    task wait_data(int s, output bit found);
      int limit = sector_end_beat(s);
      found = 1'b0;
      while (env.head.beat < limit) begin
        @(env.tick);
        if (urn_model_probe(env.model, PROBE_SEQ_STATE) == SEQ_DATA) begin
          found = 1'b1;
          return;
        end
      end
    endtask

    function void judge(int phase, string what, real limit);
      if (err_n[phase] == 0) begin
        log.error($sformatf("%s: no measurement, no sector reached the data", what), 1'b1);
        return;
      end
      notes.push_back($sformatf("%s: %.4f bit RMS, %.4f bit worst, %0d readings", what,
                                $sqrt(err_sq[phase] / err_n[phase]), err_max[phase], err_n[phase]));
      if ($sqrt(err_sq[phase] / err_n[phase]) >= limit) begin
        log.error($sformatf("%s: %.4f bit RMS, limit %.4f", what, $sqrt(err_sq[phase] / err_n[phase]),
                            limit), 1'b1);
      end
    endfunction
  endclass

  // ===========================================================================
  // trackres: residual after the preamble and through the data with drift
  // ===========================================================================

  class urn_test_trackres extends urn_rdr_track_test;
    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    virtual task run();
      real rates[3] = '{0.40, 0.70, 0.97};
      real offsets[2] = '{0.01, -0.01};
      real sets[6][3] = '{
          '{0.0, 47.6, 23.3},
          '{0.0, 11.2, 36.9},
          '{0.0, 30.4, 4.7},
          '{0.0, 15.8, 27.1},
          '{0.0, 41.3, 8.6},
          '{0.0, 2.9, 33.4}
      };
      // drift in samples per 1,000 beats, opposite on the outer readers
      real drift[3] = '{0.0, 0.4, -0.3};
      int k = 0;
      bring_up(211, 0);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 2; j++) begin
          int  s, zone;
          bit  found;
          ratio_nominal = rates[i];
          offset        = offsets[j];
          zone          = 1 + k;
          for (int r = 0; r < MaxReaders; r++) begin
            delay[r]       = sets[k][r];
            delay_error[r] = r == 0 ? 0.0 : 0.4 * (($urandom_range(200) / 100.0) - 1.0);
          end
          make_channel(211 + zone);
          for (int r = 1; r < num_readers; r++) begin
            real w_side = 0.06 + 0.08 * r;
            urn_gen_set_reader(env.gen, r, delay[r], drift[r], r == 1 ? 0.04 : w_side,
                               1.0 - 0.05 * r, r == 1 ? w_side : 0.04);
          end
          program_zone(zone, zone % 4);
          enter_zone(zone);
          s = add_sector(data_len, OutDone);
          wait_data(s, found);
          if (found) begin
            measure_offsets(0, $sformatf("rate %.4f, sync", ratio()));
            for (int b = 1; b <= 4; b++) begin
              int at = bit_beat(s, SEC_DATA, b * data_len / 5);
              wait_beat(at);
              measure_offsets(1, $sformatf("rate %.4f, data bit %0d", ratio(), b * data_len / 5));
            end
          end else begin
            log.error($sformatf("rate %.4f: the sector never reached the data", ratio()));
          end
          wait_beat(sector_end_beat(s) + 200);
          k++;
        end
      end
      drain();
      judge(0, "residual after the preamble", 1.0 / 16.0);
      judge(1, "residual through the data", 1.0 / 16.0);
    endtask
  endclass

  // ===========================================================================
  // wrap: an offset tracks across an integer sample in mid-sector
  // ===========================================================================

  class urn_test_wrap extends urn_rdr_track_test;
    function new(urn_env env);
      super.new(env);
      data_len = 8192;
    endfunction

    // mean squared error of output samples k0 to k1 - 1 of sector i, after
    // the lag and gain that sector_mse found
    function real window_mse(int i, int k0, int k1, int lag, real gain);
      urn_sector_rec_t rec = env.sb.sectors[i];
      urn_plan_t p = plan[i];
      int  rise = urn_gen_sector_beat(p.gen, p.sector, SEC_RISE);
      int  first_bit = int'($ceil((8.0 * rise - urn_gen_instant(p.gen, 0)) * p.ratio));
      real sum = 0.0;
      int  n = 0;
      for (int k = k0; k < k1 && k < rec.samples; k++) begin
        real o = real'(env.sb.sample_q[rec.first_sample+k]);
        real y = gain * target_out(p, first_bit, k, 0, -lag);
        sum += (o - y) * (o - y);
        n++;
      end
      return n != 0 ? sum / n : 0.0;
    endfunction

    virtual task run();
      int  s, cross_beat, data_beat, end_beat, cross_k, lag, count, first_bit, rise, last_int;
      real gain, mse_all, mse_before, mse_after, drift, d_cross;
      bit  found, crossed;
      int  i_sector;
      bring_up(201, 0);

      // reader 1 crosses 14 samples halfway through the data
      ratio_nominal = 0.70;
      offset        = 0.0;
      drift         = 0.5;
      d_cross       = 14.0;
      make_channel(202);
      program_zone(1, 1);
      enter_zone(1);
      s          = add_sector(data_len, OutDone);
      i_sector   = gen_sector.size() - 1;
      data_beat  = bit_beat(s, SEC_DATA);
      end_beat   = bit_beat(s, SEC_END);
      cross_beat = (data_beat + end_beat) / 2;
      begin
        real w_side = 0.06 + 0.08;
        urn_gen_set_reader(env.gen, 1, d_cross - drift * cross_beat / 1000.0, drift, 0.04,
                           0.95, w_side);
      end
      notes.push_back($sformatf(
                      "reader 1 delay %.4f at the data, %.4f at the end, crossing on beat %0d",
                      d_cross - drift * (cross_beat - data_beat) / 1000.0,
                      d_cross + drift * (end_beat - cross_beat) / 1000.0, cross_beat));

      // offsets read through the data
      wait_data(s, found);
      crossed  = 1'b0;
      last_int = -1000;
      if (found) begin
        while (env.head.beat < end_beat - 20) begin
          real ofs0, ofs1;
          int  now_int;
          read_offset(0, ofs0);
          read_offset(1, ofs1);
          now_int = int'($floor(ofs1));
          if (last_int != -1000 && now_int != last_int) begin
            crossed = 1'b1;
            notes.push_back($sformatf("OFFSET1 %.4f crossed from %0d on beat %0d (reader 0 %.4f)",
                                      ofs1, last_int, env.head.beat, ofs0));
          end
          last_int = now_int;
          measure_offsets(1, $sformatf("beat %0d", env.head.beat));
          wait_cycles(100);
        end
      end else begin
        log.error("the sector never reached the data", 1'b1);
      end
      wait_beat(sector_end_beat(s) + 200);
      drain();
      if (!crossed) begin
        log.error("OFFSET1 never crossed an integer sample in the data", 1'b1);
      end
      judge(1, "residual through the data", 1.0 / 16.0);

      // output error in windows of 800 samples on both sides of the crossing
      if (i_sector < env.sb.sectors.size() && env.sb.sectors[i_sector].sync_found) begin
        urn_sector_rec_t rec = env.sb.sectors[i_sector];
        mse_all = sector_mse(i_sector, rec.samples - data_len, lag, count, gain);
        rise = urn_gen_sector_beat(env.gen, s, SEC_RISE);
        first_bit = int'($ceil((8.0 * rise - urn_gen_instant(env.gen, 0)) * ratio()));
        cross_k = -1;
        for (int k = 0; k < rec.samples; k++) begin
          if (urn_gen_instant(env.gen, first_bit + k - lag) >= 8.0 * cross_beat) begin
            cross_k = k;
            break;
          end
        end
        mse_before = window_mse(i_sector, cross_k - 900, cross_k - 100, lag, gain);
        mse_after  = window_mse(i_sector, cross_k + 100, cross_k + 900, lag, gain);
        notes.push_back($sformatf(
                        "output error %.2f dB over the data, windows %.2f and %.2f (LSB squared) around sample %0d, lag %0d",
                        mse_all, mse_before, mse_after, cross_k, lag));
        if (cross_k < 900 || mse_before <= 0.0 || mse_after <= 0.0) begin
          log.error("no output windows around the crossing", 1'b1);
        end else if (10.0 * $log10(mse_after / mse_before) > 1.0) begin
          log.error($sformatf("output error rose %.2f dB across the crossing, limit 1 dB",
                              10.0 * $log10(mse_after / mse_before)), 1'b1);
        end
      end else begin
        log.error("no sector with sync to measure the output error", 1'b1);
      end
    endtask
  endclass

  // ===========================================================================
  // drift: branch centroids and reader offsets over the sectors of one zone
  // ===========================================================================

  class urn_test_drift extends urn_rdr_track_test;
    localparam int  Sectors   = 11;
    localparam int  MinWeight = 128;
    localparam real MeanLimit = 0.02;
    localparam real SpanLimit = 0.25;

    real centroid[Sectors][MaxReaders];
    real delay_bits[Sectors][MaxReaders];
    bit  counted[MaxReaders];
    int  last_snap[MaxReaders][16];
    int  moved;

    function new(urn_env env);
      super.new(env);
      data_len = 2048;
    endfunction

    // P_r from the snapshot, over the active window of the branch
    function void centroids(int zone, output real p[MaxReaders], output int weight[MaxReaders]);
      for (int r = 0; r < num_readers; r++) begin
        int n = urn_prog_zone_value(zone, ZF_FIR_TAPS, r);
        int first, moment;
        n      = n < 8 ? 8 : (n > 16 ? 16 : n);
        first  = 8 - n / 2;
        moment = 0;
        weight[r] = 0;
        for (int t = first; t < first + n; t++) begin
          moment    += (t - 8) * snap[r][t];
          weight[r] += snap[r][t];
        end
        p[r] = weight[r] != 0 ? real'(moment) / weight[r] : 0.0;
      end
    endfunction

    // Offsets are read first, because the next sector start moves them,
    // while the snapshot holds its values once the command has latched them.
    task sample_end(int i);
      real ofs[MaxReaders];
      real p[MaxReaders];
      int  weight[MaxReaders];
      for (int r = 0; r < num_readers; r++) begin
        read_offset(r, ofs[r]);
      end
      read_snapshot();
      if (i > 0) begin
        for (int r = 0; r < num_readers; r++) begin
          for (int t = 0; t < 16; t++) begin
            moved += (snap[r][t] != last_snap[r][t]);
          end
        end
      end
      last_snap = snap;
      centroids(cur_zone, p, weight);
      for (int r = 0; r < num_readers; r++) begin
        string where;
        string rel = "";
        centroid[i][r]   = p[r];
        delay_bits[i][r] = ofs[r] * ratio();
        if (weight[r] < MinWeight) begin
          counted[r] = 1'b0;
        end
        if (r > 0) begin
          real truth = urn_gen_delay(env.gen, r) - urn_gen_delay(env.gen, 0);
          real e = (ofs[r] - ofs[0] - truth) * ratio();
          err_sq[0] += e * e;
          err_n[0]++;
          if ((e < 0 ? -e : e) > err_max[0]) begin
            err_max[0] = e < 0 ? -e : e;
          end
          rel = $sformatf(", offset - OFFSET0 %.4f, true %.4f, error %.4f bit", ofs[r] - ofs[0],
                          truth, e);
        end
        where = $sformatf("sector %0d, reader %0d", i, r);
        log.info($sformatf("%s: C %0d, centroid %.4f tap, offset %.4f (%.4f bit)%s", where,
                           weight[r], p[r], ofs[r], delay_bits[i][r], rel));
      end
    endtask

    // mean move per sector and largest excursion from the first sector's end
    function void judge_drift(string what, real value[Sectors][MaxReaders], int r);
      real mean = (value[Sectors-1][r] - value[0][r]) / (Sectors - 1);
      real span = 0.0;
      for (int i = 1; i < Sectors; i++) begin
        real d = value[i][r] - value[0][r];
        span = (d < 0 ? -d : d) > span ? (d < 0 ? -d : d) : span;
      end
      notes.push_back($sformatf("reader %0d %s: %.4f tap per sector, %.4f tap largest excursion",
                                r, what, mean, span));
      if ((mean < 0 ? -mean : mean) >= MeanLimit) begin
        log.error($sformatf("reader %0d %s moves %.4f tap per sector, limit %.2f", r, what, mean,
                            MeanLimit), 1'b1);
      end
      if (span >= SpanLimit) begin
        log.error($sformatf("reader %0d %s moves %.4f tap from the first sector, limit %.2f", r,
                            what, span, SpanLimit), 1'b1);
      end
    endfunction

    virtual task run();
      int s[Sectors];
      int checked = 0;
      bring_up(241, 0);
      foreach (counted[r]) begin
        counted[r] = r < num_readers;
      end

      // The default tracking step leaves the snapshot's coefficients still
      // after two sectors, so it is kept at the acquisition step to have the
      // branches adapt, and their centroids held, in every sector.
      program_zone_with(1, 1, '{ZF_COEF_MU_TRK}, '{urn_prog_zone_value(0, ZF_COEF_MU, 0)});
      enter_zone(1);

      // one zone, the preset loaded by the first sector alone
      s[0] = add_sector(data_len, OutDone);
      for (int i = 1; i < Sectors; i++) begin
        s[i] = add_sector_after(400, data_len, OutDone);
      end
      for (int i = 0; i < Sectors; i++) begin
        wait_beat(sector_end_beat(s[i]) + 100);
        sample_end(i);
      end
      run_sectors();
      drain();

      for (int r = 0; r < num_readers; r++) begin
        if (!counted[r]) begin
          notes.push_back($sformatf("reader %0d: C under %0d at a sector end, not checked", r,
                                    MinWeight));
          continue;
        end
        judge_drift("centroid", centroid, r);
        judge_drift("offset", delay_bits, r);
        checked++;
      end
      if (checked == 0) begin
        log.error($sformatf("no branch kept C at %0d or more through the run", MinWeight), 1'b1);
      end
      notes.push_back($sformatf("%0d coefficient changes between sector ends after the first",
                                moved));
      if (moved == 0) begin
        log.error("no coefficient moved after the first sector, so no centroid was held", 1'b1);
      end
      judge(0, "offset residual at the sector ends", 1.0 / 16.0);
    endtask
  endclass

  // ===========================================================================
  // zoneinv: a sector on an entry never committed since reset is refused
  // ===========================================================================

  class urn_test_zoneinv extends urn_rdr_test;
    logic [31:0] invalid_mask;

    function new(urn_env env);
      super.new(env);
      data_len     = 1024;
      invalid_mask = 32'h0000_0800;
    endfunction

    // read gate rises on an invalid entry: no sector, ZONE_INVALID
    task refused(int zone);
      int     s;
      longint sectors;
      int     stream;
      clear_sticky();
      apb_write(urn_prog_addr(REG_INT_STATUS), 32'hffff_ffff);
      env.ctl.zone = 5'(zone);
      wait_cycles(24);
      sectors = urn_model_probe(env.model, PROBE_SECTORS);
      stream  = env.sb.sectors.size();
      s = urn_gen_add_sector(env.gen, lead_bits, preamble_len, sync_pattern, sync_len, data_len);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) + 4);
      read_status();
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 100);
      if (urn_model_probe(env.model, PROBE_SECTORS) != sectors) begin
        log.error($sformatf("zone %0d: the model started a sector on an invalid entry", zone));
      end
      if (env.sb.sectors.size() != stream) begin
        log.error($sformatf("zone %0d: a sector reached the stream from an invalid entry", zone));
      end
      expect_bit("STICKY", 0, invalid_mask, 1'b1, $sformatf("ZONE_INVALID, zone %0d", zone));
      expect_bit("INT_STATUS", 0, invalid_mask, 1'b1, $sformatf("ZONE_INVALID, zone %0d", zone));
      read_status();
    endtask

    // zone change just before the rise: late first, then refused
    task refused_late(int zone);
      int     s;
      longint sectors;
      clear_sticky();
      sectors = urn_model_probe(env.model, PROBE_SECTORS);
      s = urn_gen_add_sector(env.gen, lead_bits, preamble_len, sync_pattern, sync_len, data_len);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) - 2);
      env.ctl.zone = 5'(zone);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_FALL) + 100);
      if (urn_model_probe(env.model, PROBE_SECTORS) != sectors) begin
        log.error($sformatf("zone %0d: the model started a sector on a late invalid entry", zone));
      end
      expect_bit("STICKY", 0, urn_prog_event_mask(EV_ZONE_LATE, 0), 1'b1,
                 $sformatf("ZONE_LATE, zone %0d", zone));
      expect_bit("STICKY", 0, invalid_mask, 1'b1, $sformatf("ZONE_INVALID, zone %0d", zone));
    endtask

    task accepted(int zone);
      int s;
      clear_sticky();
      env.ctl.zone = 5'(zone);
      wait_cycles(24);
      s = add_sector(data_len, OutDone);
      wait_beat(sector_end_beat(s) + 100);
      expect_bit("STICKY", 0, invalid_mask, 1'b0, $sformatf("ZONE_INVALID, zone %0d", zone));
    endtask

    virtual task run();
      logic [31:0] v;
      bring_up(231, 0);
      refused(5);
      accepted(0);
      refused_late(6);
      accepted(0);

      // entry 5 written and committed
      program_zone(5, 1);
      enter_zone(0);
      accepted(5);

      // Reset keeps the table and clears the flags, so entry 5 is refused
      // until one of its words is committed again. Presets, format and
      // enable are programmed again because reset clears them.
      env.ctl.zone = 5'd0;
      reset(6);
      program_format();
      urn_prog_preset_write(0);
      urn_prog_preset_write(1);
      urn_prog_int_enable(32'h00ff_ffff);
      urn_prog_ctrl(1, 0, 8);
      urn_prog_commit();
      apb_flush();
      refused(5);
      refused(0);
      urn_prog_raw(PROG_WRITE, addr("ZONE", 16 * 5 + 3), urn_prog_zone_word(5, 3), 15, 0);
      urn_prog_commit();
      apb_flush();
      accepted(5);
      refused(0);
      rd("STATUS", 0, v);
      drain();
    endtask
  endclass

  // ===========================================================================
  // capture: both sources, start and stop events, readback against the model
  // ===========================================================================

  class urn_test_capture extends urn_rdr_test;
    localparam int CapIdle = 0;
    localparam int CapArmed = 1;
    localparam int CapRunning = 2;
    localparam int CapStopped = 3;
    localparam int CapDepth = 2048;

    int           readback_beats;
    logic [155:0] records[$];  // the last read-back capture, oldest first
    logic [155:0] driven[int];  // input record of the beats driven, by cycle

    function new(urn_env env);
      super.new(env);
      data_len = 16384;
    endfunction

    // The ports driven after edge e are in the input registers on the cycle
    // after the next edge, so they form the input record of cycle e + 2.
    task record_inputs();
      forever begin
        logic [155:0] rec = '0;
        @(env.tick);
        for (int r = 0; r < num_readers; r++) begin
          rec[50*r+:48] = env.rdr_sample[r];
          rec[50*r+48]  = env.rdr_overload[r];
          rec[50*r+49]  = env.rdr_valid[r];
        end
        rec[150] = env.rd_gate;
        rec[151] = env.servo_gate;
        driven[env.cycle+2] = rec;
      end
    endtask

    // input records of a capture that started at the arm on cycle c
    function void check_inputs(int c, string what);
      int bad = 0;
      foreach (records[i]) begin
        if (!driven.exists(c + i) || records[i] !== driven[c+i]) begin
          bad++;
          if (bad <= 3) begin
            log.error($sformatf("%s: beat %0d is %039h, the ports of cycle %0d gave %039h", what,
                                i, records[i], c + i - 1, driven.exists(c + i) ? driven[c+i] : '0));
          end
        end
      end
      notes.push_back($sformatf("%s: %0d of %0d beats equal the driven ports", what,
                                records.size() - bad, records.size()));
      if (bad != 0) begin
        log.error($sformatf("%s: %0d beats differ from the driven ports", what, bad), 1'b1);
      end
    endfunction

    function int cap_ctrl(int source, int wrap, int err_shift, int start_en, int start_sel,
                          int stop_en, int stop_sel);
      return source | (wrap << 1) | (err_shift << 4) | (start_sel << 8) | (start_en << 15) |
          (stop_sel << 16) | (stop_en << 23);
    endfunction

    task cap_arm_c(int ctrl);
      int c;
      cap_arm(ctrl, c);
    endtask

    // returns the cycle whose edge completed the arm
    task cap_arm(int ctrl, output int c);
      wr("CAP_CTRL", 0, ctrl);
      apb_write(addr("CMD"), 32'h20);
      c = env.cycle;
    endtask

    task cap_status(output int state, output int wrapped, output int oldest, output int count);
      logic [31:0] v;
      rd("CAP_STATUS", 0, v);
      state   = int'(v[1:0]);
      wrapped = int'(v[3]);
      oldest  = int'(v[14:4]);
      count   = int'(v[27:16]);
    endtask

    // a data read while the capture has the RAM ends with an error
    task data_refused();
      logic [31:0] v;
      apb_read(addr("CAP_DATA", 0), v, 1);
      apb_read(addr("CAP_DATA", 4), v, 1);
    endtask

    task wait_stopped(int max_cycles, string what);
      int state, wrapped, oldest, count;
      int n = 0;
      do begin
        wait_cycles(64);
        n += 64;
        cap_status(state, wrapped, oldest, count);
      end while (state != CapStopped && n < max_cycles);
      if (state != CapStopped) begin
        log.error($sformatf("%s: capture not stopped after %0d cycles (state %0d, count %0d)", what,
                            max_cycles, state, count), 1'b1);
      end
    endtask

    // every stored beat, oldest first, five words each
    task readback(string what, int want_count, int want_wrapped);
      int state, wrapped, oldest, count;
      urn_apb_req reqs[$];
      cap_status(state, wrapped, oldest, count);
      notes.push_back($sformatf("%s: state %0d, count %0d, wrapped %0d, oldest %0d", what, state,
                                count, wrapped, oldest));
      if (want_count >= 0 && count != want_count) begin
        log.error($sformatf("%s: %0d beats stored, expected %0d", what, count, want_count));
      end
      if (want_wrapped >= 0 && wrapped != want_wrapped) begin
        log.error($sformatf("%s: WRAPPED %0d, expected %0d", what, wrapped, want_wrapped));
      end
      if (wrapped == 0 && oldest != 0) begin
        log.error($sformatf("%s: OLDEST %0d without a wrap", what, oldest));
      end
      for (int i = 0; i < count; i++) begin
        void'(env.apb.push(PROG_WRITE, addr("CAP_ADDR"), (oldest + i) % CapDepth, 15, 0));
        for (int w = 0; w < 5; w++) begin
          reqs.push_back(env.apb.push(PROG_READ, addr("CAP_DATA", w), 0, 0, 0));
        end
      end
      while (env.apb.busy()) begin
        @(env.tick);
      end
      records.delete();
      for (int i = 0; i < count; i++) begin
        logic [155:0] rec;
        for (int w = 0; w < 5; w++) begin
          if (w < 4) begin
            rec[32*w+:32] = reqs[5*i+w].rdata;
          end else begin
            rec[155:128] = reqs[5*i+w].rdata[27:0];
          end
        end
        records.push_back(rec);
      end
      readback_beats += count;
    endtask

    virtual task run();
      int state, wrapped, oldest, count, s, s2;
      logic [31:0] v;
      int c;
      urn_apb_req req_status, req_data;
      fork
        record_inputs();
      join_none
      bring_up(221, 0);
      cap_status(state, wrapped, oldest, count);
      if (state != CapIdle || count != 0) begin
        log.error($sformatf("capture state %0d count %0d after reset", state, count));
      end

      // register fields, and writes that the read-only registers refuse
      wr("CAP_CTRL", 0, 32'hffff_ffff);
      rd("CAP_CTRL", 0, v);
      wr("CAP_ADDR", 0, 32'hffff_ffff);
      rd("CAP_ADDR", 0, v);
      apb_write(addr("CAP_ADDR"), 32'h0000_0123, 4'h1);
      rd("CAP_ADDR", 0, v);
      apb_write(addr("CAP_STATUS"), 0, 4'hf, 1);
      apb_write(addr("CAP_DATA", 2), 0, 4'hf, 1);
      wr("CAP_ADDR", 0, 0);

      // input side from the arm, 2,048 beats, reads while it runs
      s = add_sector(data_len, OutDone);
      wait_beat(urn_gen_sector_beat(env.gen, s, SEC_RISE) - 200);
      cap_arm(cap_ctrl(0, 0, 0, 0, 0, 0, 0), c);
      for (int k = 0; k < 6; k++) begin
        cap_status(state, wrapped, oldest, count);
        data_refused();
        read_status();
        wait_cycles(100);
      end
      wait_stopped(4000, "input side from the arm");
      readback("input side from the arm", CapDepth, 0);
      check_inputs(c, "input side from the arm");
      wait_beat(sector_end_beat(s) + 100);

      // output side from a sector start, wrapping until the sector is done
      cap_arm_c(cap_ctrl(1, 1, 2, 1, EV_SECTOR_START, 1, EV_SECTOR_DONE));
      cap_status(state, wrapped, oldest, count);
      if (state != CapArmed) begin
        log.error($sformatf("state %0d after an arm waiting for its start", state));
      end
      data_refused();
      s = add_sector_after(40, data_len, OutDone);
      wait_beat(sector_end_beat(s) + 100);
      wait_stopped(4000, "output side, sector start to sector done");
      readback("output side, sector start to sector done", CapDepth, 1);

      // input side from sync found, 2,048 beats
      cap_arm_c(cap_ctrl(0, 0, 0, 1, EV_SYNC_FOUND, 0, 0));
      s = add_sector_after(40, data_len, OutDone);
      wait_beat(bit_beat(s, SEC_DATA, 200));
      wait_stopped(4000, "input side from sync found");
      readback("input side from sync found", CapDepth, 0);

      // output side from an asperity on reader 1, wrapping until a stop
      // command, with a re-arm while it runs
      cap_arm_c(cap_ctrl(1, 1, 0, 1, 20 + 1, 0, 0));
      s = add_sector_after(40, data_len, OutDone);
      urn_gen_add_ta(env.gen, 1, bit_beat(s, SEC_DATA, 3000), 28.0, 6.0);
      wait_beat(bit_beat(s, SEC_DATA, 3000) + 300);
      cap_status(state, wrapped, oldest, count);
      if (state != CapRunning) begin
        log.error($sformatf("state %0d 300 beats after the asperity, expected running", state));
      end
      apb_write(addr("CMD"), 32'h40);
      readback("output side from an asperity, stop command", -1, 0);
      wait_beat(sector_end_beat(s) + 100);

      // re-arm between sectors, so that no sector end stops the second arm
      cap_arm_c(cap_ctrl(1, 0, 5, 0, 0, 0, 0));
      wait_cycles(300);
      data_refused();
      cap_arm_c(cap_ctrl(0, 1, 0, 0, 0, 1, EV_SECTOR_DONE));
      wait_cycles(2500);
      cap_status(state, wrapped, oldest, count);
      if (state != CapRunning || wrapped != 1) begin
        log.error($sformatf("re-armed wrapping capture: state %0d, wrapped %0d", state, wrapped));
      end
      apb_write(addr("CMD"), 32'h60);  // arm and stop together: the arm is taken
      cap_status(state, wrapped, oldest, count);
      if (state == CapStopped) begin
        log.error("a write of CAP_ARM and CAP_STOP stopped the capture");
      end
      apb_write(addr("CMD"), 32'h40);
      readback("re-armed, stop command", -1, 0);

      // a stop command while armed stores nothing
      cap_arm_c(cap_ctrl(0, 0, 0, 1, EV_OVERFLOW, 0, 0));
      wait_cycles(50);
      apb_write(addr("CMD"), 32'h40);
      readback("stop while armed", 0, 0);

      // reset in mid-capture, with status and data reads in the first cycle
      cap_arm_c(cap_ctrl(0, 0, 0, 0, 0, 0, 0));
      wait_cycles(700);
      env.rst_n_next = 1'b0;
      wait_cycles(4);
      req_status     = env.apb.push(PROG_READ, addr("CAP_STATUS"), 0, 0, 0);
      req_data       = env.apb.push(PROG_READ, addr("CAP_DATA", 0), 0, 0, 0);
      env.rst_n_next = 1'b1;
      while (!req_data.done) begin
        @(env.tick);
      end
      if (req_status.dropped || req_status.rdata != 0) begin
        log.error($sformatf("CAP_STATUS %08h after reset, dropped %0b", req_status.rdata,
                            req_status.dropped));
      end
      if (req_data.dropped || req_data.err) begin
        log.error("CAP_DATA0 read after reset dropped or refused");
      end
      readback("after reset", 0, 0);
      for (int w = 0; w < 5; w++) begin
        rd("CAP_DATA", w, v);
      end

      // the block runs again after the reset
      program_format();
      urn_prog_preset_write(0);
      urn_prog_zone_write(0);
      urn_prog_int_enable(32'h00ff_ffff);
      urn_prog_ctrl(1, 0, 8);
      enter_zone(0);
      wait_beat(sector_end_beat(s) + 100);
      cap_arm_c(cap_ctrl(1, 0, 1, 1, EV_SECTOR_START, 0, 0));
      s2 = add_sector_after(40, data_len, OutDone);
      wait_stopped(8000, "output side after reset");
      readback("output side after reset", CapDepth, 0);

      // the same start and stop event: one sector start to the next, wrapping
      wait_beat(sector_end_beat(s2) + 100);
      cap_arm_c(cap_ctrl(0, 1, 0, 1, EV_SECTOR_START, 1, EV_SECTOR_START));
      s2 = add_sector_after(40, data_len, OutDone);
      s2 = add_sector_after(40, data_len, OutDone);
      wait_beat(urn_gen_sector_beat(env.gen, s2, SEC_RISE) + 100);
      wait_stopped(2000, "input side, sector start to sector start");
      readback("input side, sector start to sector start", CapDepth, 1);
      run_sectors();
      drain();
      notes.push_back($sformatf("%0d captured beats read back", readback_beats));
    endtask
  endclass

  // ===========================================================================
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_rdr_test_create(string name, urn_env env);
    urn_test_readback t_readback;
    urn_test_dead     t_dead;
    urn_test_taone    t_taone;
    urn_test_mask     t_mask;
    urn_test_trackres t_trackres;
    urn_test_wrap     t_wrap;
    urn_test_zoneinv  t_zoneinv;
    urn_test_capture  t_capture;
    urn_test_drift    t_drift;
    case (name)
      "readback": begin
        t_readback = new(env);
        return t_readback;
      end
      "dead": begin
        t_dead = new(env);
        return t_dead;
      end
      "taone": begin
        t_taone = new(env);
        return t_taone;
      end
      "mask": begin
        t_mask = new(env);
        return t_mask;
      end
      "trackres": begin
        t_trackres = new(env);
        return t_trackres;
      end
      "wrap": begin
        t_wrap = new(env);
        return t_wrap;
      end
      "zoneinv": begin
        t_zoneinv = new(env);
        return t_zoneinv;
      end
      "capture": begin
        t_capture = new(env);
        return t_capture;
      end
      "drift": begin
        t_drift = new(env);
        return t_drift;
      end
      default: return null;
    endcase
  endfunction

endpackage
