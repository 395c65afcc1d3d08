// =============================================================================
// tb_adapt.sv
// Adaptation engine unit testbench against the C model
// =============================================================================

`timescale 1ns / 1ps

module tb_adapt;
  import urn_tdmr_pkg::*;

  // ===========================================================================
  // C model
  // ===========================================================================

  import "DPI-C" function void adapt_model_reset();
  import "DPI-C" function void adapt_model_set_x(
    input int reader,
    input int lane,
    input int value
  );
  import "DPI-C" function void adapt_model_set_comb(
    input int lane,
    input int value,
    input int erase
  );
  import "DPI-C" function void adapt_model_set_deep(
    input int lane,
    input int bit_value,
    input int erase
  );
  import "DPI-C" function void adapt_model_set_preset(
    input int reader,
    input int tap,
    input int value
  );
  import "DPI-C" function void adapt_model_set_target(
    input int tap,
    input int value
  );
  import "DPI-C" function void adapt_model_set_taps(
    input int reader,
    input int value
  );
  import "DPI-C" function void adapt_model_set_resp(
    input int reader,
    input int lag,
    input int value
  );
  import "DPI-C" function void adapt_model_set_resp_valid(input int valid);
  import "DPI-C" function void adapt_model_cycle(
    input int ahead_sos,
    input int x_sos,
    input int x_n,
    input int deep_sos,
    input int deep_n,
    input int deep_in_sector,
    input int data_phase,
    input int mask,
    input int load_preset,
    input int len,
    input int cmu,
    input int tmu,
    input int cmu_trk,
    input int tmu_trk,
    input int switch_bits,
    input int fcoef,
    input int ftarget
  );
  import "DPI-C" function int adapt_model_coef(
    input int reader,
    input int tap
  );
  import "DPI-C" function int adapt_model_target(input int tap);
  import "DPI-C" function int adapt_model_err(input int lane);
  import "DPI-C" function int adapt_model_sample(input int lane);
  import "DPI-C" function int adapt_model_erase(input int lane);
  import "DPI-C" function int adapt_model_coef_sat(input int reader);
  import "DPI-C" function int adapt_model_target_sat();
  import "DPI-C" function int adapt_model_bits();
  import "DPI-C" function int adapt_model_tracking();
  import "DPI-C" function int adapt_model_shift_c();
  import "DPI-C" function int adapt_model_shift_t();
  import "DPI-C" function int adapt_model_share_scale(input int set);
  import "DPI-C" function int adapt_model_share_mask();

  localparam int unsigned Readers = 3;
  localparam int unsigned Subsets = 1 << Readers;
  localparam int unsigned Group = 12;  // carry-over sectors of one zone at the start
  localparam int unsigned Sectors = Group + 8;
  localparam int unsigned DataAt = 40;  // beats of a sector before SEQ_DATA
  localparam int unsigned BitDelay = 10;  // decision delay against the channel, samples
  localparam int MaxDrift = 200;  // allowed first moment, coefficient LSB x taps
  localparam int unsigned Ahead = LAT_INTERP;  // beats generated ahead of the combiner input
  localparam real DriftPerSector = 0.02;  // centroid drift, taps per sector
  localparam real DriftMax = 0.25;  // centroid excursion from the first sector, taps
  localparam int unsigned LongSector = 1200;  // beats of each sector of the group
  localparam int unsigned FirstSector = 14000;  // beats of the group's first sector
  localparam int UpdateDelay = 9;  // decisions on cycle D to new outputs from cycle D + 9

  // ===========================================================================
  // DUT: combiner and adaptation engine, detector replaced by the true bits
  // ===========================================================================

  logic                                            clk;
  logic                                            rst_n;
  urn_sector_cfg_t                                 cfg;
  urn_sector_cfg_t                                 cfg_live;
  coef_t           [    Readers-1:0][FIR_TAPS-1:0] preset;
  logic            [    Readers-1:0]               mask;
  logic            [    Readers-1:0]               mask_next;
  urn_mark_t                                       win_mark;
  urn_baud_ctl_t                                   interp_ctl;
  interp_sample_t  [    Readers-1:0][   LANES-1:0] interp;
  logic            [    Readers-1:0]               interp_erase;
  logic            [      LANES-1:0]               interp_bits;
  urn_comb_beat_t                                  comb;
  logic            [      LANES-1:0]               comb_empty;
  logic                                            comb_sat;
  urn_deep_dec_t                                   deep;
  urn_seq_state_e                                  seq_state;
  coef_t           [    Readers-1:0][FIR_TAPS-1:0] coef;
  tap_t            [TARGET_TAPS-1:0]               target;
  urn_err_beat_t                                   err;
  logic            [    Readers-1:0]               coef_sat;
  logic                                            target_sat;
  share_scale_t    [    Subsets-1:0]               scale;
  logic            [    Readers-1:0]               scale_mask;
  logic [Readers-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp;
  logic                                                 resp_valid;
  int                                                   resp_gap;

  urn_comb #(
    .NUM_READERS(Readers)
  ) u_comb (
    .clk_i   (clk),
    .rst_ni  (rst_n),
    .cfg_i   (cfg_live),
    .ctl_i   (interp_ctl),
    .sample_i(interp),
    .erase_i (interp_erase),
    .mask_i  (mask),
    .coef_i  (coef),
    .scale_i (scale),
    .scale_mask_i(scale_mask),
    .comb_o  (comb),
    .empty_o (comb_empty),
    .sat_o   (comb_sat)
  );

  urn_adapt #(
    .NUM_READERS(Readers)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .cfg_i         (cfg_live),
    .preset_coef_i (preset),
    .mask_i        (mask),
    .win_mark_i    (win_mark),
    .interp_ctl_i  (interp_ctl),
    .interp_i      (interp),
    .interp_erase_i(interp_erase),
    .comb_i        (comb),
    .deep_i        (deep),
    .seq_state_i   (seq_state),
    .resp_i        (resp),
    .resp_valid_i  (resp_valid),
    .coef_o        (coef),
    .target_o      (target),
    .err_o         (err),
    .coef_sat_o    (coef_sat),
    .target_sat_o  (target_sat),
    .scale_o       (scale),
    .scale_mask_o  (scale_mask)
  );

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  // stand-in detector: the true bits, deep latency after the combined beat
  urn_baud_ctl_t [         LAT_PDET_DEEP-1:0]            ctl_pipe;
  logic          [         LAT_PDET_DEEP-1:0][LANES-1:0] erase_pipe;
  logic          [LAT_COMB+LAT_PDET_DEEP-1:0][LANES-1:0] bits_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_pipe   <= '0;
      erase_pipe <= '0;
      bits_pipe  <= '0;
    end else begin
      ctl_pipe   <= {ctl_pipe[LAT_PDET_DEEP-2:0], comb.ctl};
      erase_pipe <= {erase_pipe[LAT_PDET_DEEP-2:0], comb.erase};
      bits_pipe  <= {bits_pipe[LAT_COMB+LAT_PDET_DEEP-2:0], interp_bits};
    end
  end

  always_comb begin
    deep       = '0;
    deep.ctl   = ctl_pipe[LAT_PDET_DEEP-1];
    deep.erase = erase_pipe[LAT_PDET_DEEP-1];
    deep.bits  = bits_pipe[LAT_COMB+LAT_PDET_DEEP-1];
  end

  // sequencer stand-in: data phase after DataAt beats of the deep stream
  int deep_beats;

  always_ff @(posedge clk) begin
    if (deep.ctl.mark.sos) begin
      deep_beats <= 1;
    end else begin
      deep_beats <= deep_beats + 1;
    end
  end

  assign seq_state = (deep.ctl.mark.in_sector && deep_beats >= DataAt) ? SEQ_DATA : SEQ_ACQUIRE;

  // ===========================================================================
  // Channel
  // ===========================================================================

  localparam int Pulse[Readers][5] = '{
      '{20, 90, 140, 70, 15},
      '{10, 60, 150, 100, 30},
      '{40, 120, 110, 40, 5}
  };

  int                               data_bits   [$];

  // beats from generation (0) to the combiner input (Ahead)
  urn_baud_ctl_t  [Ahead:0]                               ctl_ahead;
  interp_sample_t [Ahead:0][Readers-1:0][LANES-1:0]       x_ahead;
  logic           [Ahead:0][Readers-1:0]                  erase_ahead;
  logic           [Ahead:0][LANES-1:0]                    bits_ahead;

  // schedule and centroid bookkeeping
  int                               switches;
  int                               gain_restores;
  int                               share_tables;
  share_scale_t [Subsets-1:0]       scale_prev;
  logic         [Readers-1:0]       scale_mask_prev;
  int                               unequal_shares;
  int                               gain_undos;
  int                               frozen_restores;
  int                               held_undos;
  bit                               loss_frozen;
  int                               restarts;
  int                               carried_tracking;
  int                               saturated;
  int                               last_tracking;
  int                               zone_target0;
  logic [4:0]                       zone_mu;
  logic [4:0]                       zone_trk;
  logic [15:0]                      zone_switch;
  real                              centroid      [Group][Readers];
  logic [Readers-1:0]               centroid_used;
  real                              centroid_rate;
  real                              centroid_max;
  logic [Readers-1:0][TAPCNT_W-1:0] zone_taps;
  logic [        2:0]               zone_len;
  int                               cur_sector;
  int                               cur_beat;
  int                               max_drift;
  int                               errors;
  int                               checked;
  int                               coef_sats;
  int                               target_sats;
  real                              mse_first;
  real                              mse_last;
  real                              mse_acc;
  int                               mse_count;

  // update delay, from the first contributing beat after a preset load
  int                                                  cyc;
  int                                                  delay_from;
  int                                                  delays_measured;
  int                                                  delay_worst;
  logic                                                delay_armed;
  logic                                                delay_sector;
  logic                                                seq_data_q;
  logic [Readers-1:0][FIR_TAPS-1:0][COEF_ACC_W-1:0]    acc_last;
  logic [TARGET_TAPS-1:0][TAP_ACC_W-1:0]               tacc_last;
  logic                                                live_ready;
  int                                                  live_checked;

  // N / K in the scale's format
  function automatic int even_scale(input int live, input int clean);
    if (clean == 1 && live == 2) return 128;
    if (clean == 1 && live == 3) return 192;
    if (clean == 2 && live == 3) return 96;
    return 64;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Gaussian-like noise from a sum of uniforms
  function automatic int noise(input int sigma);
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += rand_range(-1000, 1000);
    return (sum * sigma) / 1155;
  endfunction

  // every tap's copy of the coefficient shift
  function automatic bit coef_shifts_agree(input int expected);
    coef_shifts_agree = 1'b1;
    for (int r = 0; r < Readers; r++) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        if (int'(u_dut.coef_shift_q[r][t]) != expected) coef_shifts_agree = 1'b0;
      end
    end
  endfunction

  // Beat D is the first beat of the sector whose error shows a contributing
  // lane, and the delay runs to the first cycle on which any accumulator can
  // show a new value. Nothing may move before it. Beats of the previous
  // sector still in the pipeline are discarded, so D is taken only after the
  // sos beat has shown on err_o. coef_o and target_o must show the
  // accumulators of the cycle before on every cycle that does not follow a
  // preset load, so the update delay to the outputs is one cycle longer.
  task automatic measure_delay();
    logic moved;
    cyc++;
    moved = (u_dut.coef_acc_q != acc_last) || (u_dut.tap_acc_q != tacc_last);
    if (live_ready && rst_n) begin
      for (int r = 0; r < Readers; r++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          if (coef[r][t] != coef_t'(acc_last[r][t][COEF_ACC_W-1-:COEF_W])) begin
            errors++;
            $display("%0t coef_o[%0d][%0d] is not the accumulator of the cycle before", $time,
                     r, t);
          end
        end
      end
      for (int j = 0; j < TARGET_TAPS; j++) begin
        tap_t expected;
        expected = (3'(j) < u_dut.target_len_q) ? tap_t'(tacc_last[j][TAP_ACC_W-1-:TAP_W])
                                                 : tap_t'(0);
        if (target[j] != expected) begin
          errors++;
          $display("%0t target_o[%0d] is not the accumulator of the cycle before", $time, j);
        end
      end
      live_checked++;
    end
    live_ready = rst_n && !u_dut.load;
    if (delay_armed && delay_from < 0 && moved) begin
      errors++;
      $display("%0t accumulators moved before any contributing beat", $time);
      delay_armed = 1'b0;
    end
    if (delay_armed && delay_from >= 0 && moved) begin
      int outputs_at;
      // the outputs follow the accumulators a cycle later, checked above
      outputs_at = cyc - delay_from + 1;
      if (outputs_at != UpdateDelay) begin
        errors++;
        $display("%0t update delay %0d cycles, expected %0d", $time, outputs_at, UpdateDelay);
      end
      if (outputs_at > delay_worst) delay_worst = outputs_at;
      delays_measured++;
      delay_armed = 1'b0;
    end
    if (delay_armed && err.ctl.mark.sos) delay_sector = 1'b1;
    if (delay_armed && delay_sector && delay_from < 0 && seq_data_q && err.ctl.mark.in_sector) begin
      for (int k = 0; k < int'(err.ctl.n); k++) begin
        if (!err.erase[k]) delay_from = cyc - 1;
      end
    end
    acc_last   = u_dut.coef_acc_q;
    tacc_last  = u_dut.tap_acc_q;
    seq_data_q = (seq_state == SEQ_DATA);
  endtask

  task automatic check_outputs();
    for (int r = 0; r < Readers; r++) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        if (int'(coef[r][t]) != adapt_model_coef(r, t)) begin
          errors++;
          if (errors < 10) begin
            $display("%0t coef[%0d][%0d] %0d, expected %0d", $time, r, t, coef[r][t],
                     adapt_model_coef(r, t));
          end
        end
      end
      if (coef_sat[r] !== logic'(adapt_model_coef_sat(r))) begin
        errors++;
        if (errors < 10) $display("%0t coef_sat[%0d] %b", $time, r, coef_sat[r]);
      end
      if (coef_sat[r]) coef_sats++;
    end
    for (int j = 0; j < TARGET_TAPS; j++) begin
      if (int'(target[j]) != adapt_model_target(j)) begin
        errors++;
        if (errors < 10) begin
          $display("%0t target[%0d] %0d, expected %0d", $time, j, target[j], adapt_model_target(j));
        end
      end
    end
    if (int'(scale_mask) != adapt_model_share_mask()) begin
      errors++;
      if (errors < 10) begin
        $display("%0t scale mask %b, expected %0d", $time, scale_mask, adapt_model_share_mask());
      end
    end
    for (int set = 0; set < int'(Subsets); set++) begin
      if (int'(scale[set]) != adapt_model_share_scale(set)) begin
        errors++;
        if (errors < 10) begin
          $display("%0t scale[%0d] %0d, expected %0d", $time, set, scale[set],
                   adapt_model_share_scale(set));
        end
      end
    end
    if (target_sat !== logic'(adapt_model_target_sat())) begin
      errors++;
      if (errors < 10) $display("%0t target_sat %b", $time, target_sat);
    end
    if (target_sat) target_sats++;
    if (int'(u_dut.bits_q) != adapt_model_bits() || !coef_shifts_agree(adapt_model_shift_c())
        || int'(u_dut.target_shift_q) != adapt_model_shift_t()) begin
      errors++;
      if (errors < 10) begin
        $display("%0t count %0d shifts %0d %0d, expected %0d %0d %0d", $time, u_dut.bits_q,
                 u_dut.coef_shift_q[0][0], u_dut.target_shift_q, adapt_model_bits(),
                 adapt_model_shift_c(), adapt_model_shift_t());
      end
    end
    if (u_dut.bits_q == '1) saturated++;
    // the main tap holds the zone's value from the first preset load on
    if (zone_target0 >= 0 && int'(target[0]) != zone_target0) begin
      errors++;
      if (errors < 10) $display("%0t main tap %0d, expected %0d", $time, target[0], zone_target0);
    end
    for (int k = 0; k < LANES; k++) begin
      if (int'(err.err[k]) != adapt_model_err(
              k
          ) || int'(err.sample[k]) != adapt_model_sample(
              k
          ) || err.erase[k] !== logic'(adapt_model_erase(
              k
          ))) begin
        errors++;
        if (errors < 10) begin
          $display("%0t err lane %0d: %0d %0d %b, expected %0d %0d %0d", $time, k, err.err[k],
                   err.sample[k], err.erase[k], adapt_model_err(k), adapt_model_sample(k),
                   adapt_model_erase(k));
        end
      end
    end
    checked++;
  endtask

  // Sample the engine's inputs of this cycle into the model. The sector loop
  // changes cfg between cycles, so the DUT takes it here with the model.
  task automatic model_cycle();
    cfg_live = cfg;
    for (int r = 0; r < Readers; r++) begin
      for (int k = 0; k < LANES; k++) begin
        adapt_model_set_x(r, k, int'(interp[r][k]));
      end
      for (int t = 0; t < FIR_TAPS; t++) begin
        adapt_model_set_preset(r, t, int'(preset[r][t]));
      end
      adapt_model_set_taps(r, int'(cfg.zone.fir_taps[r]));
    end
    for (int k = 0; k < LANES; k++) begin
      adapt_model_set_comb(k, int'(comb.sample[k]), int'(comb.erase[k]));
      adapt_model_set_deep(k, int'(deep.bits[k]), int'(deep.erase[k]));
    end
    for (int j = 0; j < TARGET_TAPS; j++) begin
      adapt_model_set_target(j, int'(cfg.zone.target[j]));
    end
    for (int r = 0; r < Readers; r++) begin
      for (int i = 0; i < TRACK_LAGS; i++) begin
        adapt_model_set_resp(r, i, int'($signed(resp[r][i])));
      end
    end
    adapt_model_set_resp_valid(int'(resp_valid));
    adapt_model_cycle(int'(ctl_ahead[Ahead-1].mark.sos), int'(interp_ctl.mark.sos),
                      int'(interp_ctl.n), int'(deep.ctl.mark.sos), int'(deep.ctl.n),
                      int'(deep.ctl.mark.in_sector), int'(seq_state == SEQ_DATA), int'(mask),
                      int'(cfg.load_preset), int'(cfg.zone.target_len), int'(cfg.zone.coef_mu),
                      int'(cfg.zone.target_mu), int'(cfg.zone.coef_mu_trk),
                      int'(cfg.zone.target_mu_trk), int'(cfg.zone.mu_switch),
                      int'(cfg.glb.freeze.coef), int'(cfg.glb.freeze.target));
  endtask

  // one cycle: check what the last edge produced, then drive the next beat
  task automatic cycle(input logic sos, input logic in_sector, input int n, input logic erase_beat);
    @(negedge clk);
    check_outputs();
    measure_delay();

    // centroid drift of every branch against the zero preset of the first sector
    cur_beat++;
    if (cur_sector < int'(Group) && cur_beat > 200) begin
      for (int r = 0; r < Readers; r++) begin
        int moment;
        moment = 0;
        for (int t = 0; t < FIR_TAPS; t++) begin
          if (u_dut.tap_en_q[r][t]) moment += int'(coef[r][t]) * (t - 8);
        end
        if (moment > max_drift) max_drift = moment;
        if (-moment > max_drift) max_drift = -moment;
      end
    end

    // error statistics on data beats
    if (err.ctl.mark.in_sector) begin
      for (int k = 0; k < int'(err.ctl.n); k++) begin
        // early window of the first sector against the end of the fourth
        if (!err.erase[k] && ((cur_sector == 0 && deep_beats >= DataAt + 20
                               && deep_beats < DataAt + 220)
                              || (cur_sector == int'(Group) - 1 && deep_beats >= 600))) begin
          mse_acc += real'(err.err[k]) * real'(err.err[k]);
          mse_count++;
        end
      end
    end

    // schedule events seen by the model after the last edge
    if (adapt_model_tracking() == 1 && last_tracking == 0 && cur_beat > 2) switches++;
    if (u_dut.u_restore.done_o && !u_dut.u_restore.undo_q) gain_restores++;
    // published tables, and their entries that N / K misses by more than 1/8
    if (scale_mask != '0 && (scale_mask != scale_mask_prev || scale != scale_prev)) begin
      share_tables++;
      for (int set = 1; set < int'(Subsets) - 1; set++) begin
        int even;
        if ((set & ~int'(scale_mask)) != 0 || set == int'(scale_mask)) continue;
        even = even_scale($countones(scale_mask), $countones(set));
        if (8 * (int'(scale[set]) - even) > even || 8 * (even - int'(scale[set])) > even) begin
          unequal_shares++;
        end
      end
    end
    scale_prev      = scale;
    scale_mask_prev = scale_mask;
    if (u_dut.u_restore.done_o && u_dut.u_restore.undo_q) gain_undos++;

    // losses held by the freeze, and undos that leave another record held
    if (cfg_live.glb.freeze.coef && |(u_dut.u_restore.live_set_q & ~mask)) loss_frozen = 1'b1;
    if (u_dut.load) loss_frozen = 1'b0;
    if (u_dut.u_restore.done_o && !u_dut.u_restore.undo_q && loss_frozen) begin
      frozen_restores++;
      loss_frozen = 1'b0;
    end
    if (u_dut.u_restore.done_o && u_dut.u_restore.undo_q && |u_dut.u_restore.record_valid_q) begin
      held_undos++;
    end
    if (adapt_model_tracking() == 0 && last_tracking == 1) restarts++;
    if (cur_beat == 4 && !cfg.load_preset && adapt_model_tracking() == 1) carried_tracking++;
    last_tracking = adapt_model_tracking();

    mask = mask_next;

    // A block's bit responses every 31 to 40 cycles, as the offset tracker
    // gives them: the reader's pulse at the decision delay, with some noise.
    resp_valid = 1'b0;
    if (--resp_gap == 0) begin
      resp_gap   = rand_range(31, 40);
      resp_valid = 1'b1;
      for (int r = 0; r < Readers; r++) begin
        for (int i = 0; i < TRACK_LAGS; i++) begin
          int value;
          value = rand_range(-8, 8);
          if (int'(BitDelay) - i >= 0 && int'(BitDelay) - i < 5) begin
            value += 12 * Pulse[r][int'(BitDelay)-i];
          end
          resp[r][i] = TRACK_RESP_W'(value);
        end
      end
    end
    for (int a = Ahead; a > 0; a--) begin
      ctl_ahead[a]   = ctl_ahead[a-1];
      x_ahead[a]     = x_ahead[a-1];
      erase_ahead[a] = erase_ahead[a-1];
      bits_ahead[a]  = bits_ahead[a-1];
    end
    ctl_ahead[0]                = '0;
    ctl_ahead[0].mark.sos       = sos;
    ctl_ahead[0].mark.in_sector = in_sector;
    ctl_ahead[0].mark.eos       = !in_sector;
    ctl_ahead[0].n              = cnt_t'(n);
    erase_ahead[0]              = erase_beat ? 3'($urandom_range(1, 7)) : '0;
    bits_ahead[0]               = '0;
    x_ahead[0]                  = '0;
    for (int k = 0; k < n; k++) begin
      int index;
      data_bits.push_back(($urandom_range(0, 1) == 1) ? 1 : -1);
      index = data_bits.size() - 1;
      for (int r = 0; r < Readers; r++) begin
        int value;
        value = noise(8);
        for (int j = 0; j < 5; j++) begin
          if (index - j >= 0) value += Pulse[r][j] * data_bits[index-j];
        end
        x_ahead[0][r][k] = interp_sample_t'(value);
      end
      if (index >= int'(BitDelay)) bits_ahead[0][k] = (data_bits[index-BitDelay] == 1);
    end
    win_mark     = ctl_ahead[0].mark;
    interp_ctl   = ctl_ahead[Ahead];
    interp       = x_ahead[Ahead];
    interp_erase = erase_ahead[Ahead];
    interp_bits  = bits_ahead[Ahead];
    model_cycle();
  endtask

  // reset in mid-traffic: outputs clear at once, then the model restarts
  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    live_ready = 1'b0;
    adapt_model_reset();
    ctl_ahead    = '0;
    x_ahead      = '0;
    erase_ahead  = '0;
    bits_ahead   = '0;
    win_mark     = '0;
    interp_ctl   = '0;
    interp       = '0;
    interp_bits  = '0;
    interp_erase = '0;
    last_tracking = adapt_model_tracking();
    zone_target0  = -1;
    @(negedge clk);
    if (coef !== '0 || target !== '0 || err !== '0 || coef_sat !== '0 || target_sat !== 1'b0) begin
      errors++;
      $display("%0t outputs not cleared by reset", $time);
    end
    rst_n = 1'b1;
    model_cycle();
  endtask

  // ===========================================================================
  // Sectors
  // ===========================================================================

  initial begin
    int length;
    int n;
    errors       = 0;
    checked      = 0;
    coef_sats    = 0;
    target_sats  = 0;
    mse_first    = 0.0;
    mse_last     = 0.0;
    mse_acc      = 0.0;
    cur_sector   = 0;
    cur_beat     = 0;
    max_drift    = 0;
    mse_count    = 0;
    cyc             = 0;
    delay_from      = -1;
    delays_measured = 0;
    delay_worst     = 0;
    delay_armed     = 1'b0;
    delay_sector    = 1'b0;
    seq_data_q      = 1'b0;
    acc_last        = '0;
    tacc_last       = '0;
    live_ready      = 1'b0;
    live_checked    = 0;
    switches         = 0;
    gain_restores    = 0;
    share_tables     = 0;
    scale_prev       = '0;
    scale_mask_prev  = '0;
    unequal_shares   = 0;
    gain_undos       = 0;
    frozen_restores  = 0;
    held_undos       = 0;
    loss_frozen      = 1'b0;
    resp             = '0;
    resp_valid       = 1'b0;
    resp_gap         = 31;
    restarts         = 0;
    carried_tracking = 0;
    saturated        = 0;
    last_tracking    = 0;
    zone_target0     = -1;
    centroid_rate    = 0.0;
    centroid_max     = 0.0;
    ctl_ahead        = '0;
    x_ahead          = '0;
    erase_ahead      = '0;
    bits_ahead       = '0;
    win_mark         = '0;
    cfg          = '0;
    cfg_live     = '0;
    mask         = '1;
    mask_next    = '1;
    preset       = '0;
    interp_ctl   = '0;
    interp       = '0;
    interp_bits  = '0;
    interp_erase = '0;
    rst_n        = 1'b0;
    adapt_model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int s = 0; s < Sectors; s++) begin
      int p;
      // p names the sector's role: 0 loads the group's zone, 1 carries it
      // over, and 4 to 11 are the single sectors after the group
      p = (s == 0) ? 0 : ((s < int'(Group)) ? 1 : s - int'(Group) + 4);
      cur_sector      = s;
      cur_beat        = 0;
      // zone configuration
      // Window, target length and step schedule change with the zone, so
      // only with a preset load. The first sector after the reset in sector 6
      // loads, as the register block does on the first sector after enable.
      cfg.load_preset = (p == 0) || (p == 4) || (p == 7) || (p == 9) || (p == 11);
      if (cfg.load_preset) begin
        zone_taps[0] = 5'(rand_range(10, 16));
        zone_taps[1] = 5'(rand_range(8, 16));
        zone_taps[2] = 5'(rand_range(6, 18));
        zone_len     = 3'(rand_range(3, 5));
        // the group's first sector saturates the count, which reaches the switch there
        case (p)
          0:       zone_switch = 16'hffff;
          4:       zone_switch = 16'(rand_range(1500, 3000));
          7:       zone_switch = 16'(rand_range(300, 700));
          9:       zone_switch = 16'(0);
          default: zone_switch = 16'(rand_range(200, 600));
        endcase
        zone_mu  = (p == 0) ? 5'd4 : 5'(rand_range(2, 4));
        // one zone takes a tracking shift beyond the acquisition field's range
        zone_trk = (p == 7) ? 5'd17 : zone_mu + 5'd2;
      end
      cfg.zone.fir_taps      = zone_taps;
      cfg.zone.target_len    = zone_len;
      cfg.zone.target        = '{tap_t'(0), tap_t'(0), tap_t'(40), tap_t'(120), tap_t'(400)};
      cfg.zone.coef_mu       = zone_mu[3:0];
      cfg.zone.target_mu     = 4'(zone_mu + 5'd2);
      cfg.zone.coef_mu_trk   = zone_trk;
      cfg.zone.target_mu_trk = zone_trk + 5'd2;
      cfg.zone.mu_switch     = zone_switch;
      cfg.glb.freeze.coef    = (p == 4) || (p == 10);
      cfg.glb.freeze.target  = (p == 5) || (p == 10);
      for (int r = 0; r < Readers; r++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          preset[r][t] = (p == 0) ? coef_t'(0) : coef_t'(rand_range(-100, 100));
        end
      end
      // a sector with large steps drives the clamps
      if (p == 8) begin
        cfg.zone.coef_mu       = '0;
        cfg.zone.target_mu     = '0;
        cfg.zone.coef_mu_trk   = '0;
        cfg.zone.target_mu_trk = '0;
      end
      // The group starts from the zero preset, and its first sector runs until
      // the equalizer has converged. The drift rule reads the centroid from the
      // end of that sector, and the soft constraint's offset during convergence
      // would otherwise count as drift.
      length = (p == 0) ? FirstSector : ((p < 4) ? LongSector : rand_range(200, 700));

      for (int b = 0; b < length; b++) begin
        if (p >= 4 && $urandom_range(0, 299) == 0) mask_next = 3'($urandom_range(1, 7));
        if (b == 0 && p > 5) mask_next = '1;
        n = ($urandom_range(0, 7) == 0) ? rand_range(0, 3) : rand_range(4, 8);
        cycle(b == 0, 1'b1, n, ($urandom_range(0, 49) == 0));
        if (p == 6 && b == 100) reset_pulse();
        // the preset is live from the cycle the sos beat enters
        if (b == int'(Ahead) + 1 && cfg.load_preset) zone_target0 = 400;
        // the load has landed, and no beat of the sector can adapt yet
        if (b == int'(Ahead) + 2 && cfg.load_preset
            && !(cfg.glb.freeze.coef && cfg.glb.freeze.target)) begin
          delay_armed  = 1'b1;
          delay_sector = 1'b0;
          delay_from   = -1;
        end
        // the configuration may change once the start has passed every stage
        if (b == 20) cfg.zone.fir_taps = '0;
      end

      // centroid of every branch at the end of each sector of the group, in
      // taps, for branches whose gain stays at 128 or more
      if (s < int'(Group)) begin
        for (int r = 0; r < Readers; r++) begin
          int moment;
          int gain;
          moment = 0;
          gain   = 0;
          for (int t = 0; t < FIR_TAPS; t++) begin
            if (u_dut.tap_en_q[r][t]) begin
              moment += int'(coef[r][t]) * (t - 8);
              gain += int'(coef[r][t]);
            end
          end
          if (s == 0) centroid_used[r] = 1'b1;
          if (gain < 128) centroid_used[r] = 1'b0;
          centroid[s][r] = (gain == 0) ? 0.0 : real'(moment) / real'(gain);
        end
      end
      if (s == int'(Group) - 1) begin
        for (int r = 0; r < Readers; r++) begin
          if (centroid_used[r]) begin
            real rate;
            rate = (centroid[Group-1][r] - centroid[0][r]) / real'(Group - 1);
            if (rate < 0.0) rate = -rate;
            if (rate > centroid_rate) centroid_rate = rate;
            for (int g = 1; g < int'(Group); g++) begin
              real excursion;
              excursion = centroid[g][r] - centroid[0][r];
              if (excursion < 0.0) excursion = -excursion;
              if (excursion > centroid_max) centroid_max = excursion;
            end
          end
          $display("tb_adapt: branch %0d centroid %0.4f to %0.4f tap%s", r, centroid[0][r],
                   centroid[Group-1][r], centroid_used[r] ? "" : ", gain below 128");
        end
      end

      // gap with the end marker, then a few idle beats
      for (int g = 0; g < rand_range(1, 12); g++) begin
        cycle(1'b0, 1'b0, rand_range(0, 8), 1'b0);
      end
      if (s == 0) begin
        mse_first = mse_acc / mse_count;
      end
      if (s == int'(Group) - 1) begin
        mse_last = mse_acc / mse_count;
      end
      mse_acc   = 0.0;
      mse_count = 0;
    end

    repeat (20) cycle(1'b0, 1'b0, 0, 1'b0);

    $display("tb_adapt: %0d switches, %0d restarts, %0d carried, %0d saturated cycles",
             switches, restarts, carried_tracking, saturated);
    $display("tb_adapt: %0d gain restores, %0d undone", gain_restores, gain_undos);
    $display("tb_adapt: %0d scale tables, %0d entries more than 1/8 from N / K", share_tables,
             unequal_shares);
    $display("tb_adapt: %0d restores of a loss under the freeze, %0d undos with a record left held",
             frozen_restores, held_undos);
    $display("tb_adapt: centroid drift %0.4f tap per sector, excursion %0.4f tap", centroid_rate,
             centroid_max);
    $display("tb_adapt: update delay %0d cycles from the decisions to coef_o and target_o, worst of %0d loads, outputs one cycle behind the accumulators on %0d cycles",
             delay_worst, delays_measured, live_checked);
    if (errors == 0 && delays_measured >= 4 && live_checked > 0 && coef_sats > 0 && target_sats > 0
        && mse_last * 20.0 < mse_first && max_drift <= MaxDrift && switches >= 3
        && restarts >= 1 && carried_tracking >= 2 && gain_restores >= 1 && gain_undos >= 1 && share_tables >= 1 && unequal_shares >= 1 && frozen_restores >= 1 && held_undos >= 1 && saturated > 0 && centroid_rate < DriftPerSector && centroid_max < DriftMax) begin
      $display(
          "PASS tb_adapt: %0d cycles, %0d coefficient clamps, %0d target clamps, MSE %0.1f to %0.1f, centroid moment within %0d",
          checked, coef_sats, target_sats, mse_first, mse_last, max_drift);
    end else begin
      $display(
          "FAIL tb_adapt: %0d errors in %0d cycles, %0d coefficient clamps, %0d target clamps, MSE %0.1f to %0.1f, centroid moment within %0d",
          errors, checked, coef_sats, target_sats, mse_first, mse_last, max_drift);
      $error("adaptation mismatch");
    end
    $finish;
  end

endmodule
