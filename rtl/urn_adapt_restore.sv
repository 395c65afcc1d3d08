// =============================================================================
// urn_adapt_restore.sv
// Gain restore of the kept branches after a reader leaves
// =============================================================================

`include "urn_assert.svh"

module urn_adapt_restore
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned GROUP       = 4
) (
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  logic [NUM_READERS-1:0]                                   mask_i,
  input  logic                                                     load_i,
  input  logic                                                     freeze_coef_i,
  input  logic [NUM_READERS-1:0][  FIR_TAPS-1:0]                   tap_en_i,
  input  logic [NUM_READERS-1:0][  FIR_TAPS-1:0][  COEF_ACC_W-1:0] acc_i,
  input  logic [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_i,
  input  logic                                                     resp_valid_i,
  output logic [NUM_READERS-1:0][  FIR_TAPS-1:0]                   write_o,
  output logic [NUM_READERS-1:0][     GROUP-1:0][  COEF_ACC_W-1:0] value_o,
  output logic [NUM_READERS-1:0][     GROUP-1:0]                   clamp_o,
  output logic                                                     done_o,
  output logic                                                     busy_o,
  output logic [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_avg_o
);

  // ===========================================================================
  // Word lengths and counts
  // ===========================================================================

  localparam int unsigned ACC_FRAC_W = COEF_ACC_W - COEF_W;
  localparam int unsigned PART_W = COEF_W - 2;
  localparam int unsigned PROD_W = PART_W + TRACK_RESP_W;
  localparam int unsigned GAIN_W = PROD_W + 6;
  localparam int unsigned SCALE_W = 12;
  localparam int unsigned SCALE_FRAC = 8;
  localparam int unsigned SCALED_W = COEF_ACC_W + SCALE_W + 1 - SCALE_FRAC;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned LOW_W = ACC_FRAC_W + SCALE_W;
  localparam int unsigned HIGH_W = COEF_W + SCALE_W + 1;
  localparam int unsigned AVG_SHIFT = 3;
  localparam int unsigned AVG_W = TRACK_RESP_W + AVG_SHIFT;

  typedef logic signed [COEF_ACC_W-1:0] coef_acc_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TRACK_RESP_W-1:0] resp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [LOW_W-SCALE_FRAC-1:0] low_round_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [AVG_W-1:0] avg_t;

  localparam scaled_t ScaledMax = scaled_t'((1 << (COEF_ACC_W - 1)) - 1);
  localparam scaled_t ScaledMin = scaled_t'(-(1 << (COEF_ACC_W - 1)));
  localparam scale_t ScaleOne = scale_t'(1 << SCALE_FRAC);
  localparam scale_t ScaleMax = '1;
  localparam count_t BranchFirst = count_t'(3);
  localparam count_t BranchDone = count_t'(7);
  localparam count_t GainFirst = count_t'(4);
  localparam count_t GainDone = count_t'(8);
  localparam count_t ScaleRead = count_t'(22);
  localparam count_t ScaleWrite = count_t'(26);
  localparam count_t ScaleDone = count_t'(29);

  // ===========================================================================
  // Control
  // ===========================================================================

  logic   [NUM_READERS-1:0] live_set_q;
  logic   [NUM_READERS-1:0] old_set_q;
  logic   [NUM_READERS-1:0] keep_set_q;
  logic                     busy_q;
  count_t                   count_q;
  logic                     undo_q;
  logic   [NUM_READERS-1:0] record_valid_q;
  gain_t  [NUM_READERS-1:0] record_num_q;
  gain_t  [NUM_READERS-1:0] record_den_q;
  gain_t  [NUM_READERS-1:0] branch_gain_q;
  gain_t                    gain_all_q;
  gain_t                    gain_keep_q;
  // Every branch has its own copy of the scale, because one register fanned
  // out to all 24 products and set the unit's longest path.
  (* keep *)scale_t [NUM_READERS-1:0] scale_q;
  logic                     loss;
  logic   [NUM_READERS-1:0] join_record;
  logic   [NUM_READERS-1:0] undo_pick;
  logic                     restore_start;
  logic                     undo_start;

  // The freeze bit comes from the active configuration, which changes on the
  // same cycle as the mask at a sector start. The copy registered on the
  // start cycle would judge a mask change with the previous sector's freeze.
  assign loss          = |(live_set_q & ~mask_i) && |(live_set_q & mask_i);
  assign restore_start = !busy_q && loss && !freeze_coef_i;
  // A preset load takes precedence where the write and the done flag are
  // used, so neither carries a term for it. That keeps the load, with its
  // fanout into every accumulator, off the outputs of this unit.
  assign done_o        = busy_q && (count_q == ScaleDone);
  assign busy_o        = busy_q;

  // a returning reader with a record, the lowest first
  assign join_record = mask_i & ~live_set_q & record_valid_q;
  assign undo_pick   = join_record & (~join_record + NUM_READERS'(1));
  assign undo_start  = !busy_q && !loss && !freeze_coef_i && !load_i && |join_record;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_set_q <= '0;
      old_set_q  <= '0;
      keep_set_q <= '0;
      busy_q     <= 1'b0;
      count_q    <= '0;
      undo_q     <= 1'b0;
    end else if (load_i) begin
      live_set_q <= mask_i;
      busy_q     <= 1'b0;
    end else if (restore_start) begin
      live_set_q <= live_set_q & mask_i;
      old_set_q  <= live_set_q;
      keep_set_q <= live_set_q & mask_i;
      busy_q     <= 1'b1;
      count_q    <= '0;
      undo_q     <= 1'b0;
    end else if (undo_start) begin
      live_set_q <= live_set_q | undo_pick;
      keep_set_q <= live_set_q & mask_i;
      busy_q     <= 1'b1;
      count_q    <= GainDone;
      undo_q     <= 1'b1;
    end else if (busy_q) begin
      count_q <= count_q + count_t'(1);
      if (count_q == ScaleDone) begin
        busy_q <= 1'b0;
      end
    end else if (!freeze_coef_i) begin
      live_set_q <= live_set_q | mask_i;
    end
  end

  // share of the level that the rest carried when each reader left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
      record_num_q   <= '0;
      record_den_q   <= '0;
    end else if (load_i) begin
      record_valid_q <= '0;
    end else if (undo_start) begin
      record_valid_q <= record_valid_q & ~undo_pick;
    end else if (done_o && !undo_q) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (old_set_q[r] && !keep_set_q[r]) begin
          record_valid_q[r] <= 1'b1;
          record_num_q[r]   <= gain_all_q - branch_gain_q[r];
          record_den_q[r]   <= gain_all_q;
        end
      end
    end
  end

  // ===========================================================================
  // Bit responses averaged over the blocks
  // ===========================================================================

  // A block enters the average only on the pulse after its own, because the
  // last block of a reader that dies can already hold the beats after its
  // signal was lost. A reader out of the mask holds both. Every reader holds
  // while a loss waits for the freeze, because the decisions of that time
  // come from an output short of the lost branch.
  resp_t [NUM_READERS-1:0][TRACK_LAGS-1:0] resp_last_q;
  avg_t  [NUM_READERS-1:0][TRACK_LAGS-1:0] resp_avg_q;
  logic                                    loss_waits;

  assign loss_waits = |(live_set_q & ~mask_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_last_q <= '0;
      resp_avg_q  <= '0;
    end else if (load_i) begin
      resp_last_q <= '0;
      resp_avg_q  <= '0;
    end else if (resp_valid_i && !loss_waits) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
          if (mask_i[r]) begin
            resp_last_q[r][lag] <= $signed(resp_i[r][lag]);
            resp_avg_q[r][lag] <= resp_avg_q[r][lag] + avg_t'(resp_last_q[r][lag])
              - (resp_avg_q[r][lag] >>> AVG_SHIFT);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
        resp_avg_o[r][lag] = $unsigned(resp_t'(resp_avg_q[r][lag] >>> AVG_SHIFT));
      end
    end
  end

  // ===========================================================================
  // Gain of every branch against the bits
  // ===========================================================================

  // four taps a cycle, the upper bits of each coefficient times the response
  part_t [NUM_READERS-1:0][GROUP-1:0] part_q;
  resp_t [NUM_READERS-1:0][GROUP-1:0] resp_part_q;
  prod_t [NUM_READERS-1:0][GROUP-1:0] prod_q;
  gain_t [NUM_READERS-1:0]            branch_q;
  gain_t                              group_all_q;
  gain_t                              group_keep_q;
  gain_t [NUM_READERS-1:0]            branch;
  gain_t                              group_all;
  gain_t                              group_keep;
  gain_t                              record_num;
  gain_t                              record_den;

  always_comb begin
    record_num = '0;
    record_den = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      record_num = record_num | (undo_pick[r] ? record_num_q[r] : '0);
      record_den = record_den | (undo_pick[r] ? record_den_q[r] : '0);
    end
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      branch[r] = '0;
      for (int unsigned k = 0; k < GROUP; k++) begin
        branch[r] = branch[r] + gain_t'(prod_q[r][k]);
      end
    end
    group_all  = '0;
    group_keep = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (old_set_q[r]) begin
        group_all = group_all + branch_q[r];
      end
      if (keep_set_q[r]) begin
        group_keep = group_keep + branch_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q        <= '0;
      resp_part_q   <= '0;
      prod_q        <= '0;
      branch_q      <= '0;
      branch_gain_q <= '0;
      group_all_q   <= '0;
      group_keep_q  <= '0;
      gain_all_q    <= '0;
      gain_keep_q   <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned k = 0; k < GROUP; k++) begin
          logic [3:0] t;
          t = {count_q[1:0], 2'(k)};
          part_q[r][k] <= tap_en_i[r][t] ? part_t'(acc_i[r][t][COEF_ACC_W-1-:PART_W]) : part_t'(0);
          resp_part_q[r][k] <= resp_t'(resp_avg_q[r][t] >>> AVG_SHIFT);
          prod_q[r][k] <= prod_t'(part_q[r][k]) * prod_t'(resp_part_q[r][k]);
        end
      end
      branch_q     <= branch;
      group_all_q  <= group_all;
      group_keep_q <= group_keep;
      if (restore_start) begin
        gain_all_q  <= '0;
        gain_keep_q <= '0;
      end else if (undo_start) begin
        gain_all_q  <= record_num;
        gain_keep_q <= record_den;
      end else if (busy_q && count_q >= GainFirst && count_q < GainDone) begin
        gain_all_q  <= gain_all_q + group_all_q;
        gain_keep_q <= gain_keep_q + group_keep_q;
      end
      if (restore_start) begin
        branch_gain_q <= '0;
      end else if (busy_q && count_q >= BranchFirst && count_q < BranchDone) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          branch_gain_q[r] <= branch_gain_q[r] + branch_q[r];
        end
      end
    end
  end

  // ===========================================================================
  // Scale, one quotient bit a cycle
  // ===========================================================================

  // A ratio of 16 or more takes the largest scale, and a gain that is not
  // positive, before the loss or of the kept branches, leaves the
  // coefficients as they are.
  logic   [ GAIN_W-2:0] rem_q;
  logic   [ GAIN_W-1:0] rem_shift;
  logic   [   GAIN_W:0] trial;
  logic   [SCALE_W-1:0] num_q;
  scale_t               quot_q;
  logic                 keep_none_q;
  logic                 scale_high_q;

  assign rem_shift = {rem_q, num_q[SCALE_W-1]};
  assign trial     = {1'b0, rem_shift} - {1'b0, gain_keep_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q        <= '0;
      num_q        <= '0;
      quot_q       <= '0;
      scale_q      <= '0;
      keep_none_q  <= 1'b0;
      scale_high_q <= 1'b0;
    end else if (busy_q) begin
      if (count_q == GainDone) begin
        keep_none_q  <= (gain_keep_q <= gain_t'(0)) || (gain_all_q <= gain_t'(0));
        scale_high_q <= (GAIN_W + 4)'(gain_all_q) >= ((GAIN_W + 4)'(gain_keep_q) << 4);
        rem_q        <= (GAIN_W - 1)'($unsigned(gain_all_q) >> 4);
        num_q        <= {gain_all_q[3:0], (SCALE_W - 4)'(0)};
        quot_q       <= '0;
      end else if (count_q > GainDone && count_q < ScaleRead - count_t'(1)) begin
        rem_q  <= trial[GAIN_W] ? rem_shift[GAIN_W-2:0] : trial[GAIN_W-2:0];
        num_q  <= num_q << 1;
        quot_q <= {quot_q[SCALE_W-2:0], !trial[GAIN_W]};
      end else if (count_q == ScaleRead - count_t'(1)) begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          scale_q[r] <= keep_none_q ? ScaleOne : (scale_high_q ? ScaleMax : quot_q);
        end
      end
    end
  end

  // ===========================================================================
  // Scaling of the kept branches
  // ===========================================================================

  // Four taps a cycle over four stages: the read, the upper and lower
  // products, the rounded lower part and the clamped sum. A scaled tap
  // replaces its accumulator four cycles after the read, so updates of that
  // tap in between are lost.
  coef_acc_t  [NUM_READERS-1:0][GROUP-1:0] read_q;
  low_t       [NUM_READERS-1:0][GROUP-1:0] low_q;
  high_t      [NUM_READERS-1:0][GROUP-1:0] high_q;
  low_round_t [NUM_READERS-1:0][GROUP-1:0] low_round_q;
  high_t      [NUM_READERS-1:0][GROUP-1:0] high_delay_q;
  high_t      [NUM_READERS-1:0][GROUP-1:0] read_high;
  low_t       [NUM_READERS-1:0][GROUP-1:0] low_sum;
  scaled_t    [NUM_READERS-1:0][GROUP-1:0] scaled;
  high_t      [NUM_READERS-1:0]            scale_signed;
  logic       [            1:0]            scale_read;
  logic       [            1:0]            scale_group;
  logic                                    scale_on;

  assign scale_read  = count_q[1:0] - 2'(ScaleRead);
  assign scale_group = count_q[1:0] - 2'(ScaleWrite);
  assign scale_on    = busy_q && count_q >= ScaleWrite && count_q <= ScaleDone;
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      scale_signed[r] = high_t'(scale_q[r]);
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned k = 0; k < GROUP; k++) begin
        read_high[r][k] = high_t'($signed(read_q[r][k][COEF_ACC_W-1-:COEF_W]));
        low_sum[r][k] = low_q[r][k] + low_t'(1 << (SCALE_FRAC - 1));
        scaled[r][k]    = (scaled_t'(high_delay_q[r][k]) <<< (ACC_FRAC_W - SCALE_FRAC))
          + scaled_t'(low_round_q[r][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= '0;
      low_q        <= '0;
      high_q       <= '0;
      low_round_q  <= '0;
      high_delay_q <= '0;
      value_o      <= '0;
      clamp_o      <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned k = 0; k < GROUP; k++) begin
          read_q[r][k] <= coef_acc_t'(acc_i[r][{scale_read, 2'(k)}]);
          low_q[r][k] <= low_t'($unsigned(read_q[r][k][ACC_FRAC_W-1:0])) * low_t'(scale_q[r]);
          high_q[r][k] <= read_high[r][k] * scale_signed[r];
          low_round_q[r][k] <= low_sum[r][k][LOW_W-1:SCALE_FRAC];
          high_delay_q[r][k] <= high_q[r][k];
          if (scaled[r][k] > ScaledMax) begin
            value_o[r][k] <= $unsigned(coef_acc_t'(ScaledMax));
            clamp_o[r][k] <= 1'b1;
          end else if (scaled[r][k] < ScaledMin) begin
            value_o[r][k] <= $unsigned(coef_acc_t'(ScaledMin));
            clamp_o[r][k] <= 1'b1;
          end else begin
            value_o[r][k] <= $unsigned(coef_acc_t'(scaled[r][k]));
            clamp_o[r][k] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        write_o[r][t] = scale_on && keep_set_q[r] && tap_en_i[r][t]
                        && (scale_group == 2'(t / GROUP));
      end
    end
  end

  `URN_COVER(gain_restore_c, done_o && !undo_q)
  `URN_COVER(gain_undo_c, done_o && undo_q)
  logic scale_split;

  always_comb begin
    scale_split = 1'b0;
    for (int unsigned r = 1; r < NUM_READERS; r++) begin
      scale_split = scale_split || (scale_q[r] != scale_q[0]);
    end
  end

  `URN_ASSERT(scale_copies_a, !scale_split)
  `URN_COVER(gain_undo_held_c, done_o && undo_q && |record_valid_q)
  `URN_ASSERT(record_out_of_live_a, !(|(live_set_q & record_valid_q)))
  `URN_STATIC_ASSERT(group_taps_a, GROUP * 4 == FIR_TAPS)

endmodule
