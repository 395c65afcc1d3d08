// =============================================================================
// urn_adapt_share.sv
// Erased-lane scales from the branch shares
// =============================================================================

`include "urn_assert.svh"

module urn_adapt_share
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned NUM_READERS = 3,
  parameter  int unsigned GROUP       = 4,
  localparam int unsigned SUBSETS     = 1 << NUM_READERS
) (
  input  logic                                                             clk_i,
  input  logic                                                             rst_ni,
  input  logic         [NUM_READERS-1:0]                                   mask_i,
  input  logic                                                             load_i,
  input  logic                                                             restore_busy_i,
  input  logic         [NUM_READERS-1:0][  FIR_TAPS-1:0]                   tap_en_i,
  input  logic         [NUM_READERS-1:0][  FIR_TAPS-1:0][  COEF_ACC_W-1:0] acc_i,
  input  logic         [NUM_READERS-1:0][TRACK_LAGS-1:0][TRACK_RESP_W-1:0] resp_i,
  output share_scale_t [    SUBSETS-1:0]                                   scale_o,
  output logic         [NUM_READERS-1:0]                                   scale_mask_o
);

  // ===========================================================================
  // Word lengths and schedule
  // ===========================================================================

  localparam int unsigned PART_W = COEF_W - 2;
  localparam int unsigned PROD_W = PART_W + TRACK_RESP_W;
  localparam int unsigned GAIN_W = PROD_W + 6;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned COUNT_W = $clog2(NUM_READERS + 1);
  localparam int unsigned READS = FIR_TAPS / GROUP;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TRACK_RESP_W-1:0] resp_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam share_scale_t ScaleOne = share_scale_t'(1 << SHARE_SCALE_FRAC);
  localparam share_scale_t ScaleMax = '1;
  localparam step_t CoefFirst = step_t'(2);
  localparam step_t CoefLast = step_t'(READS + 1);
  localparam step_t GainFirst = step_t'(3);
  localparam step_t GainLast = step_t'(READS + 2);
  localparam step_t SelectStep = step_t'(READS + 3);
  localparam step_t CheckStep = step_t'(READS + 4);
  localparam step_t DivideLast = step_t'(READS + 4 + SHARE_SCALE_W);
  localparam step_t PublishStep = step_t'(READS + 5 + SHARE_SCALE_W);

  function automatic count_t ones(input logic [NUM_READERS-1:0] set);
    ones = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      ones = ones + count_t'(set[r]);
    end
  endfunction

  // N / K in the scale's format
  function automatic share_scale_t even_scale(input count_t live, input count_t clean);
    even_scale = ScaleOne;
    if ((clean == count_t'(1)) && (live == count_t'(2))) begin
      even_scale = share_scale_t'(2 << SHARE_SCALE_FRAC);
    end else if ((clean == count_t'(1)) && (live == count_t'(3))) begin
      even_scale = share_scale_t'(3 << SHARE_SCALE_FRAC);
    end else if ((clean == count_t'(2)) && (live == count_t'(3))) begin
      even_scale = share_scale_t'(3 << (SHARE_SCALE_FRAC - 1));
    end
  endfunction

  // ===========================================================================
  // Sweep control
  // ===========================================================================

  // A sweep whose live set changed or that overlapped a gain restore is not
  // published, because its gains mix coefficients of two scalings.
  step_t                   step_q;
  logic  [NUM_READERS-1:0] sweep_mask_q;
  logic                    sweep_clean_q;
  logic                    sweep_ok;

  assign sweep_ok = sweep_clean_q && (mask_i == sweep_mask_q) && !restore_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= '0;
      sweep_mask_q  <= '0;
      sweep_clean_q <= 1'b0;
    end else if (load_i) begin
      step_q        <= '0;
      sweep_clean_q <= 1'b0;
    end else begin
      step_q <= (step_q == PublishStep) ? '0 : step_q + step_t'(1);
      if (step_q == '0) begin
        sweep_mask_q  <= mask_i;
        sweep_clean_q <= !restore_busy_i;
      end else begin
        sweep_clean_q <= sweep_ok;
      end
    end
  end

  // ===========================================================================
  // Gain of every branch, four taps a cycle
  // ===========================================================================

  // The averaged responses are zero from a preset load until the second
  // block of data, which the first sector of a zone may never reach. The
  // sums of the coefficients then stand in for the gains, which gives the
  // shares of readers with the same response.
  part_t [NUM_READERS-1:0][GROUP-1:0]             part_q;
  logic  [NUM_READERS-1:0][GROUP-1:0][COEF_W-1:0] coef_q;
  resp_t [NUM_READERS-1:0][GROUP-1:0]             resp_part_q;
  prod_t [NUM_READERS-1:0][GROUP-1:0]             prod_q;
  gain_t [NUM_READERS-1:0]                        group_q;
  gain_t [NUM_READERS-1:0]                        coef_group_q;
  gain_t [NUM_READERS-1:0]                        gain_q;
  gain_t [NUM_READERS-1:0]                        coef_sum_q;
  gain_t                                          resp_all_q;
  gain_t [NUM_READERS-1:0]                        group;
  gain_t [NUM_READERS-1:0]                        coef_group;
  gain_t                                          resp_group;

  always_comb begin
    resp_group = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      group[r]      = '0;
      coef_group[r] = '0;
      for (int unsigned k = 0; k < GROUP; k++) begin
        group[r]      = group[r] + gain_t'(prod_q[r][k]);
        coef_group[r] = coef_group[r] + gain_t'($signed(coef_q[r][k]));
      end
      if (sweep_mask_q[r]) begin
        resp_group = resp_group + group_q[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q       <= '0;
      coef_q       <= '0;
      resp_part_q  <= '0;
      prod_q       <= '0;
      group_q      <= '0;
      coef_group_q <= '0;
      gain_q       <= '0;
      coef_sum_q   <= '0;
      resp_all_q   <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned k = 0; k < GROUP; k++) begin
          logic [3:0] t;
          t = {step_q[1:0], 2'(k)};
          part_q[r][k]      <= tap_en_i[r][t] ? part_t'(acc_i[r][t][COEF_ACC_W-1-:PART_W]) : '0;
          coef_q[r][k]      <= tap_en_i[r][t] ? acc_i[r][t][COEF_ACC_W-1-:COEF_W] : '0;
          resp_part_q[r][k] <= $signed(resp_i[r][t]);
          prod_q[r][k]      <= prod_t'(part_q[r][k]) * prod_t'(resp_part_q[r][k]);
        end
      end
      group_q      <= group;
      coef_group_q <= coef_group;
      if (step_q == '0) begin
        gain_q     <= '0;
        coef_sum_q <= '0;
        resp_all_q <= '0;
      end else begin
        for (int unsigned r = 0; r < NUM_READERS; r++) begin
          if ((step_q >= CoefFirst) && (step_q <= CoefLast)) begin
            coef_sum_q[r] <= coef_sum_q[r] + coef_group_q[r];
          end
          if ((step_q >= GainFirst) && (step_q <= GainLast)) begin
            gain_q[r] <= gain_q[r] + group_q[r];
          end
        end
        if ((step_q >= GainFirst) && (step_q <= GainLast)) begin
          resp_all_q <= resp_all_q + resp_group;
        end
      end
    end
  end

  // ===========================================================================
  // Scale of every subset, one quotient bit a cycle
  // ===========================================================================

  // Every proper subset has its own divider, so that the first table after a
  // preset load is out before the sync mark of the sector. Each divider has
  // its own copy of the dividend's low bits, because one register that fed
  // all six subtractions set the unit's longest path. A ratio of 16 or more
  // takes the largest scale, and a gain that is not positive gives N / K.
  gain_t        [NUM_READERS-1:0]                    branch_gain;
  gain_t                                             gain_all;
  gain_t        [    SUBSETS-1:0]                    gain_part;
  gain_t                                             gain_all_q;
  gain_t        [    SUBSETS-1:0]                    gain_part_q;
  logic         [    SUBSETS-1:0]                    even_q;
  logic         [    SUBSETS-1:0]                    high_q;
  logic         [    SUBSETS-1:0][       GAIN_W-2:0] rem_q;
  (* keep *)logic         [    SUBSETS-1:0][SHARE_SCALE_W-1:0] num_q;
  share_scale_t [    SUBSETS-1:0]                    quot_q;
  logic         [    SUBSETS-1:0][       GAIN_W-1:0] rem_shift;
  logic         [    SUBSETS-1:0][         GAIN_W:0] trial;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      branch_gain[r] = (resp_all_q > gain_t'(0)) ? gain_q[r] : coef_sum_q[r];
    end
    gain_all = '0;
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      if (sweep_mask_q[r]) begin
        gain_all = gain_all + branch_gain[r];
      end
    end
    for (int unsigned j = 0; j < SUBSETS; j++) begin
      gain_part[j] = '0;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (j[r]) begin
          gain_part[j] = gain_part[j] + branch_gain[r];
        end
      end
      rem_shift[j] = {rem_q[j], num_q[j][SHARE_SCALE_W-1]};
      trial[j]     = {1'b0, rem_shift[j]} - {1'b0, gain_part_q[j]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_all_q  <= '0;
      gain_part_q <= '0;
      even_q      <= '0;
      high_q      <= '0;
      rem_q       <= '0;
      num_q       <= '0;
      quot_q      <= '0;
    end else if (step_q == SelectStep) begin
      gain_all_q  <= gain_all;
      gain_part_q <= gain_part;
    end else if (step_q == CheckStep) begin
      for (int unsigned j = 1; j < SUBSETS - 1; j++) begin
        num_q[j]  <= {gain_all_q[3:0], (SHARE_SCALE_W - 4)'(0)};
        even_q[j] <= (gain_part_q[j] <= gain_t'(0)) || (gain_all_q <= gain_t'(0));
        high_q[j] <= (GAIN_W + 4)'(gain_all_q) >= ((GAIN_W + 4)'(gain_part_q[j]) << 4);
        rem_q[j]  <= (GAIN_W - 1)'($unsigned(gain_all_q) >> 4);
        quot_q[j] <= '0;
      end
    end else if ((step_q > CheckStep) && (step_q <= DivideLast)) begin
      for (int unsigned j = 1; j < SUBSETS - 1; j++) begin
        num_q[j]  <= num_q[j] << 1;
        rem_q[j]  <= trial[j][GAIN_W] ? rem_shift[j][GAIN_W-2:0] : trial[j][GAIN_W-2:0];
        quot_q[j] <= {quot_q[j][SHARE_SCALE_W-2:0], !trial[j][GAIN_W]};
      end
    end
  end

  // ===========================================================================
  // Published table
  // ===========================================================================

  // Entries outside the proper subsets of the live set are never used and
  // hold one. A preset load clears the table's live set, so the combiner
  // takes N / K until the first sweep after it.
  logic [SUBSETS-1:0] proper;

  always_comb begin
    for (int unsigned j = 0; j < SUBSETS; j++) begin
      proper[j] = (NUM_READERS'(j) != '0) && ((NUM_READERS'(j) & ~sweep_mask_q) == '0)
                  && (NUM_READERS'(j) != sweep_mask_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_o      <= '0;
      scale_mask_o <= '0;
    end else if (load_i) begin
      scale_mask_o <= '0;
    end else if ((step_q == PublishStep) && sweep_ok) begin
      scale_mask_o <= sweep_mask_q;
      for (int unsigned j = 0; j < SUBSETS; j++) begin
        if (!proper[j]) begin
          scale_o[j] <= ScaleOne;
        end else if (even_q[j]) begin
          scale_o[j] <= even_scale(ones(sweep_mask_q), ones(NUM_READERS'(j)));
        end else if (high_q[j]) begin
          scale_o[j] <= ScaleMax;
        end else begin
          scale_o[j] <= quot_q[j];
        end
      end
    end
  end

  `URN_COVER(share_publish_c, (step_q == PublishStep) && sweep_ok && !load_i)
  `URN_STATIC_ASSERT(share_steps_a, PublishStep < (1 << STEP_W))
  `URN_STATIC_ASSERT(share_group_a, GROUP * 4 == FIR_TAPS)

endmodule
