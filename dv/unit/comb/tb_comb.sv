// =============================================================================
// tb_comb.sv
// Combiner unit testbench against the C model
// =============================================================================

`timescale 1ns / 1ps

module tb_comb;
  import urn_tdmr_pkg::*;

  // ===========================================================================
  // C model
  // ===========================================================================

  import "DPI-C" function void comb_model_reset();
  import "DPI-C" function void comb_model_set_sample(
    input int reader,
    input int lane,
    input int value
  );
  import "DPI-C" function void comb_model_set_coef(
    input int reader,
    input int tap,
    input int value
  );
  import "DPI-C" function void comb_model_set_scale(
    input int set,
    input int value
  );
  import "DPI-C" function void comb_model_step(
    input int sos,
    input int n,
    input int taps0,
    input int taps1,
    input int taps2,
    input int mask,
    input int erase,
    input int scale_mask
  );
  import "DPI-C" function int comb_model_comb(input int lane);
  import "DPI-C" function int comb_model_erase(input int lane);
  import "DPI-C" function int comb_model_empty(input int lane);
  import "DPI-C" function int comb_model_scale(input int lane);
  import "DPI-C" function int comb_model_tail(input int lane);
  import "DPI-C" function int comb_model_sat();

  localparam int unsigned Readers = 3;
  localparam int unsigned Beats = 20000;
  localparam int unsigned ResetAt = 9000;
  localparam int unsigned Subsets = 1 << Readers;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                        clk;
  logic                                        rst_n;
  urn_sector_cfg_t                             cfg;
  urn_baud_ctl_t                               ctl;
  interp_sample_t  [Readers-1:0][   LANES-1:0] sample;
  logic            [Readers-1:0]               erase;
  logic            [Readers-1:0]               mask;
  coef_t           [Readers-1:0][FIR_TAPS-1:0] coef;
  share_scale_t    [Subsets-1:0]               scale;
  logic            [Readers-1:0]               scale_mask;
  logic            [Readers-2:0]               scale_mask2;
  urn_comb_beat_t                              comb;
  logic            [  LANES-1:0]               empty;
  logic                                        sat;

  urn_comb #(
    .NUM_READERS(Readers)
  ) u_dut (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg),
    .ctl_i   (ctl),
    .sample_i(sample),
    .erase_i (erase),
    .mask_i  (mask),
    .coef_i  (coef),
    .scale_i (scale),
    .scale_mask_i(scale_mask),
    .comb_o  (comb),
    .empty_o (empty),
    .sat_o   (sat)
  );

  // the two-reader build on readers 0 and 1 of the same stimulus
  urn_comb_beat_t                                   comb2;
  logic            [      LANES-1:0]                empty2;
  logic                                             sat2;

  urn_comb #(
    .NUM_READERS(Readers - 1)
  ) u_dut2 (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg),
    .ctl_i   (ctl),
    .sample_i(sample[Readers-2:0]),
    .erase_i (erase[Readers-2:0]),
    .mask_i  (mask[Readers-2:0]),
    .coef_i  (coef[Readers-2:0]),
    .scale_i (scale[Subsets/2-1:0]),
    .scale_mask_i(scale_mask2),
    .comb_o  (comb2),
    .empty_o (empty2),
    .sat_o   (sat2)
  );

  // The table of the two-reader build fits its mask exactly when the
  // three-reader table fits a mask without reader 2.
  assign scale_mask2 = (scale_mask == mask) ? mask[Readers-2:0] : ~mask[Readers-2:0];

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  // ===========================================================================
  // Expected beats, indexed by the cycle the beat entered
  // ===========================================================================

  typedef struct {
    urn_baud_ctl_t ctl;
    int            comb[LANES];
    logic          erase[LANES];
    logic          empty[LANES];
    logic          sat;
    logic          last_masked;  // the last reader adds nothing, so two readers give the same sum
  } expect_t;

  expect_t expected    [Beats];
  int      errors;
  int      checked;
  int      sat_beats;
  int      erase_beats;
  int      empty_beats;
  int      scaled_lanes     [4];  // N / K one of two, one of three, two of three, and shares
  int      tail_lanes       [17];  // lanes spoilt by the history alone, by the widest window
  int      mixed_beats;           // beats with erased and clean lanes
  int      sos_after_erase;       // first beats whose previous beat was erased
  int      sectors;
  int      checked2;
  int      share_misses;
  int      share_lanes;

  localparam int ShareLevel = 100;

  task automatic check_beat(input int index);
    expect_t e;
    e = expected[index];
    if (comb.ctl !== e.ctl) begin
      errors++;
      if (errors < 10) $display("beat %0d: ctl %h, expected %h", index, comb.ctl, e.ctl);
    end
    if (sat !== e.sat) begin
      errors++;
      if (errors < 10) $display("beat %0d: sat %b, expected %b", index, sat, e.sat);
    end
    for (int k = 0; k < LANES; k++) begin
      logic lane_erase;
      logic lane_empty;
      lane_erase = (k < int'(e.ctl.n)) ? e.erase[k] : 1'b0;
      lane_empty = (k < int'(e.ctl.n)) ? e.empty[k] : 1'b0;
      if (int'(comb.sample[k]) != e.comb[k] || comb.erase[k] !== lane_erase ||
          empty[k] !== lane_empty) begin
        errors++;
        if (errors < 10) begin
          $display("beat %0d lane %0d: comb %0d/%b/%b, expected %0d/%b/%b", index, k,
                   comb.sample[k], comb.erase[k], empty[k], e.comb[k], lane_erase, lane_empty);
        end
      end
    end
    // two-reader build: the sum when the last reader is masked
    if (e.last_masked) begin
      if (comb2.ctl !== e.ctl || sat2 !== e.sat) begin
        errors++;
        if (errors < 10) $display("beat %0d two readers: ctl or sat differ", index);
      end
      for (int k = 0; k < LANES; k++) begin
        logic lane_erase;
        logic lane_empty;
        lane_erase = (k < int'(e.ctl.n)) ? e.erase[k] : 1'b0;
        lane_empty = (k < int'(e.ctl.n)) ? e.empty[k] : 1'b0;
        if (int'(comb2.sample[k]) != e.comb[k] || comb2.erase[k] !== lane_erase ||
            empty2[k] !== lane_empty) begin
          errors++;
          if (errors < 10) begin
            $display("beat %0d two readers lane %0d: comb %0d/%b/%b, expected %0d/%b/%b", index,
                     k, comb2.sample[k], comb2.erase[k], empty2[k], e.comb[k], lane_erase,
                     lane_empty);
          end
        end
      end
      checked2++;
    end
    checked++;
    if (e.sat) sat_beats++;
    if (e.ctl.n != 0 && e.erase[0]) erase_beats++;
    if (e.ctl.n != 0 && e.empty[0]) empty_beats++;
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  int                  to_sos;
  logic [TAPCNT_W-1:0] taps              [Readers];
  int                  big;
  int                  first_after_reset;
  int                  burst             [Readers];  // erased beats left in a reader's burst
  logic [ Readers-1:0] erase_prev;
  int                  widest;

  initial begin
    errors            = 0;
    share_misses      = 0;
    share_lanes       = 0;
    checked           = 0;
    checked2          = 0;
    sat_beats         = 0;
    erase_beats       = 0;
    empty_beats       = 0;
    scaled_lanes      = '{0, 0, 0, 0};
    tail_lanes        = '{default: 0};
    mixed_beats       = 0;
    sos_after_erase   = 0;
    burst             = '{0, 0, 0};
    erase_prev        = '0;
    sectors           = 0;
    first_after_reset = 0;
    cfg               = '0;
    ctl               = '0;
    sample            = '0;
    erase             = '0;
    mask              = '1;
    coef              = '0;
    scale             = '0;
    scale_mask        = '0;
    to_sos            = 3;
    big               = 0;
    rst_n             = 1'b0;
    comb_model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int beat = 0; beat < Beats; beat++) begin
      @(negedge clk);

      // mid-traffic reset
      if (beat == ResetAt) begin
        rst_n = 1'b0;
        @(negedge clk);
        if (comb !== '0 || sat !== 1'b0) begin
          errors++;
          $display("outputs not cleared by reset");
        end
        rst_n = 1'b1;
        comb_model_reset();
        first_after_reset = beat;
        to_sos            = 2;
      end

      if (beat >= first_after_reset + 3) begin
        check_beat(beat - 3);
      end else if (comb.ctl.n != 0 || sat) begin
        errors++;
        $display("beat %0d: output beat before any input", beat);
      end

      // sector starts with a new tap window, at least 64 beats apart
      ctl                = '0;
      ctl.mark.in_sector = 1'b1;
      if (to_sos == 0) begin
        ctl.mark.sos = 1'b1;
        for (int r = 0; r < Readers; r++) begin
          taps[r] = (($urandom_range(0, 7) == 0) ? TAPCNT_W'($urandom_range(0, 31)) :
                     TAPCNT_W'($urandom_range(8, 16)));
          cfg.zone.fir_taps[r] = taps[r];
        end
        big    = ($urandom_range(0, 3) == 0) ? 1 : 0;
        to_sos = rand_range(64, 300);
        sectors++;
      end else begin
        to_sos--;
        // the configuration seen outside a start must not matter
        for (int r = 0; r < Readers; r++) begin
          cfg.zone.fir_taps[r] = TAPCNT_W'($urandom_range(0, 31));
        end
      end

      // lane count, mostly dense, sometimes empty
      ctl.n = ($urandom_range(0, 9) == 0) ? cnt_t'($urandom_range(0, 2)) :
          cnt_t'($urandom_range(3, 8));
      for (int r = 0; r < Readers; r++) begin
        for (int k = 0; k < LANES; k++) begin
          int value;
          value        = big ? rand_range(-512, 511) : rand_range(-200, 200);
          sample[r][k] = (k < int'(ctl.n)) ? interp_sample_t'(value) : interp_sample_t'(0);
          comb_model_set_sample(r, k, int'(sample[r][k]));
        end
      end

      // coefficients move every beat, as adaptation does
      for (int r = 0; r < Readers; r++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          if (beat == 0 || $urandom_range(0, 3) == 0) begin
            coef[r][t] = big ? coef_t'(rand_range(-2048, 2047)) : coef_t'(rand_range(-300, 300));
          end
          comb_model_set_coef(r, t, int'(coef[r][t]));
        end
      end

      if ($urandom_range(0, 15) == 0) mask = 3'($urandom_range(0, 7));

      // A new scale table now and then, mostly made for the present mask, with
      // values over the whole range so that scaled lanes also saturate.
      if ($urandom_range(0, 11) == 0) begin
        scale_mask = ($urandom_range(0, 3) == 0) ? 3'($urandom_range(0, 7)) : mask;
        for (int set = 0; set < int'(Subsets); set++) begin
          scale[set] = ($urandom_range(0, 7) == 0) ? share_scale_t'($urandom_range(0, 1023)) :
              share_scale_t'($urandom_range(40, 400));
        end
      end
      for (int set = 0; set < int'(Subsets); set++) begin
        comb_model_set_scale(set, int'(scale[set]));
      end

      // Erasures come as single beats on random readers and as bursts of one
      // to eight beats per reader, so that they end while the erased samples
      // are still inside the taps' reach of the following lanes.
      erase = ($urandom_range(0, 15) == 0) ? 3'($urandom_range(0, 7)) : '0;
      for (int r = 0; r < Readers; r++) begin
        if (burst[r] == 0 && $urandom_range(0, 23) == 0) begin
          burst[r] = ($urandom_range(0, 3) == 0) ? rand_range(1, 8) : rand_range(1, 3);
        end
        if (burst[r] > 0) begin
          erase[r] = 1'b1;
          burst[r]--;
        end
      end
      if (ctl.mark.sos && erase_prev != '0) sos_after_erase++;
      erase_prev = erase;

      comb_model_step(int'(ctl.mark.sos), int'(ctl.n), int'(taps[0]), int'(taps[1]), int'(taps[2]),
                      int'(mask), int'(erase), int'(scale_mask));
      expected[beat].ctl         = ctl;
      expected[beat].sat         = logic'(comb_model_sat());
      expected[beat].last_masked = !mask[Readers-1];
      widest                     = 0;
      for (int r = 0; r < Readers; r++) begin
        if (mask[r] && int'(taps[r]) > widest) widest = int'(taps[r]);
      end
      widest = (widest < 8) ? 8 : ((widest > 16) ? 16 : widest);
      for (int k = 0; k < LANES; k++) begin
        expected[beat].comb[k]  = comb_model_comb(k);
        expected[beat].erase[k] = logic'(comb_model_erase(k));
        expected[beat].empty[k] = logic'(comb_model_empty(k));
        if (k < int'(ctl.n)) begin
          if (comb_model_scale(k) != 0) scaled_lanes[comb_model_scale(k)-1]++;
          if (comb_model_tail(k) != 0) tail_lanes[widest]++;
        end
      end
      for (int k = 1; k < int'(ctl.n); k++) begin
        if (expected[beat].erase[k] != expected[beat].erase[0]) begin
          mixed_beats++;
          break;
        end
      end
    end

    repeat (3) begin
      @(negedge clk);
    end

    // Unequal shares: reader 0 carries 0.8 of the level and readers 1 and 2
    // 0.1 each, all on tap 0 and the same samples, with the table that the
    // engine forms from those shares. The lanes that follow an erasure of
    // reader 0 must come back to the level of the clean lanes, where N / K
    // would put them at 0.3 of it.
    mask       = '1;
    scale_mask = '1;
    scale      = '0;
    scale[3'b001] = 10'd79;
    scale[3'b010] = 10'd642;
    scale[3'b100] = 10'd642;
    scale[3'b011] = 10'd71;
    scale[3'b101] = 10'd71;
    scale[3'b110] = 10'd321;
    scale[3'b111] = 10'd64;
    coef       = '0;
    coef[0][0] = coef_t'(410);
    coef[1][0] = coef_t'(51);
    coef[2][0] = coef_t'(51);
    for (int beat = 0; beat < 15; beat++) begin
      @(negedge clk);
      if (beat >= 3) begin
        for (int k = 0; k < int'(comb.ctl.n); k++) begin
          if ((int'(comb.sample[k]) < ShareLevel - 1) || (int'(comb.sample[k]) > ShareLevel + 1))
          begin
            share_misses++;
            $display("unequal shares, beat %0d lane %0d: %0d against the level %0d, erased %b",
                     beat - 3, k, comb.sample[k], ShareLevel, comb.erase[k]);
          end
          if (comb.erase[k]) share_lanes++;
        end
      end
      ctl                = '0;
      ctl.mark.in_sector = 1'b1;
      ctl.mark.sos       = (beat == 0);
      ctl.n              = (beat < 12) ? cnt_t'(LANES) : cnt_t'(0);
      cfg.zone.fir_taps  = '{default: TAPCNT_W'(16)};
      sample             = '{default: '{default: interp_sample_t'(ShareLevel)}};
      erase              = (beat == 5) ? 3'b001 : 3'b000;
    end

    if (errors == 0 && share_misses == 0 && share_lanes > 0 && sat_beats > 0 && erase_beats > 0 && empty_beats > 0 &&
        empty_beats < erase_beats && checked > Beats - 10
        && checked2 > Beats / 4 && scaled_lanes[0] > 0 && scaled_lanes[1] > 0
        && scaled_lanes[2] > 0 && scaled_lanes[3] > 0 && mixed_beats > 0 && sos_after_erase > 0
        && tail_lanes[8] > 0 && tail_lanes[12] > 0 && tail_lanes[16] > 0) begin
      $display(
          "PASS tb_comb: %0d beats, %0d sectors, %0d saturated, %0d erased, %0d empty, %0d sums of the two-reader build",
          checked, sectors, sat_beats, erase_beats, empty_beats, checked2);
      $display(
          "PASS tb_comb: scaled lanes %0d one of two, %0d one of three, %0d two of three by N / K, %0d by the shares",
          scaled_lanes[0], scaled_lanes[1], scaled_lanes[2], scaled_lanes[3]);
      $display("PASS tb_comb: unequal shares, %0d erased lanes at the clean lanes' level",
               share_lanes);
      $display(
          "PASS tb_comb: %0d beats with erased and clean lanes, %0d lanes erased by the history alone (%0d with 8 taps, %0d with 16 at most), %0d sector starts after an erased beat",
          mixed_beats, tail_lanes.sum(), tail_lanes[8], tail_lanes[16], sos_after_erase);
    end else begin
      $display("FAIL tb_comb: %0d errors in %0d beats, %0d saturated, %0d erased, %0d empty",
               errors, checked, sat_beats, erase_beats, empty_beats);
      $display("FAIL tb_comb: %0d mixed beats, %0d history lanes, %0d sos after erasure",
               mixed_beats, tail_lanes.sum(), sos_after_erase);
      $display("FAIL tb_comb: unequal shares, %0d of %0d erased lanes off the level",
               share_misses, share_lanes);
      $display("FAIL tb_comb: scaled lanes %0d, %0d, %0d by N / K, %0d by the shares",
               scaled_lanes[0], scaled_lanes[1], scaled_lanes[2], scaled_lanes[3]);
      $error("combiner mismatch");
    end
    $finish;
  end

endmodule
