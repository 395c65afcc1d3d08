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
        real best = 1.0e30;
        int  best_shift = 0;
        for (int shift = -3; shift <= 3; shift++) begin
          real oo = 0.0, oy = 0.0, yy = 0.0, r;
          for (int k = b0; k < b0 + Block; k++) begin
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
        blocks++;
        off += best_shift != 0;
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
  // Test by name
  // ===========================================================================

  function automatic urn_test urn_lock_test_create(string name, urn_env env);
    urn_test_slipflag t_slipflag;
    case (name)
      "slipflag": begin
        t_slipflag = new(env);
        return t_slipflag;
      end
      default: return null;
    endcase
  endfunction

endpackage
