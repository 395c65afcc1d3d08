// =============================================================================
// urn_align_qual.sv
// Own-track quality of the readers for qualification
// =============================================================================

`include "urn_assert.svh"

module urn_align_qual
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned ENERGY_W    = 35
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  interp_sample_t [NUM_READERS-1:0][      LANES-1:0] x_i,
  input  logic           [      LANES-1:0]                  lane_on_i,
  input  logic                                              close_i,
  input  logic                                              sos_beat_i,
  input  logic           [NUM_READERS-1:0]                  clean_i,
  input  logic                                              close2_i,
  input  logic           [NUM_READERS-1:0][   ENERGY_W-1:0] energy_i,
  input  logic                                              live_i,
  input  logic                                              sos_i,
  input  logic                                              load_preset_i,
  input  logic           [NUM_READERS-1:0]                  mask_i,
  output logic           [NUM_READERS-1:0]                  qual_o,
  output logic           [NUM_READERS-1:0]                  qual_back_o,
  output logic           [NUM_READERS-1:0]                  qual_known_o,
  output logic           [NUM_READERS-1:0][NUM_READERS-1:0] qual_better_o,
  output logic           [NUM_READERS-1:0][NUM_READERS-1:0] qual_near_o,
  output logic           [NUM_READERS-1:0][NUM_READERS-1:0] qual_nearer_o,
  output logic                                              enough_lanes_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned SQUARE_W = 2 * INTERP_W - 1;  // x^2, u19
  localparam int unsigned QUAD_W = SQUARE_W + 2;  // four lanes
  localparam int unsigned POWER_W = 26;  // X_r
  localparam int unsigned LANE_CNT_W = 8;  // contributing lanes of a block
  localparam int unsigned MS_W = POWER_W + LANE_CNT_W;  // M_r
  localparam int unsigned WN_W = 17;  // W_r
  localparam int unsigned EN_W = 20;  // Q_r
  localparam int unsigned EN_SHIFT = 8;
  localparam int unsigned AVG_SHIFT = 3;
  localparam int unsigned QUAL_THR = 24;  // 32nds of the figure
  localparam int unsigned BACK_THR = 30;

  // ===========================================================================
  // Sample power of the contributing lanes (D + 1 to D + 4)
  // ===========================================================================

  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [QUAD_W-1:0] quad_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [LANE_CNT_W-1:0] lanes_t;
  typedef logic [MS_W-1:0] ms_t;
  typedef logic [WN_W-1:0] wn_t;
  typedef logic [EN_W-1:0] en_t;

  square_t [NUM_READERS-1:0][LANES-1:0] square_q;
  logic    [            3:0]            beat_lanes_q;
  logic                                 close_sq_q;
  logic                                 sos_sq_q;
  logic    [NUM_READERS-1:0]            measure1_q;
  logic    [NUM_READERS-1:0]            measure2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_q     <= '0;
      beat_lanes_q <= '0;
      close_sq_q   <= 1'b0;
      sos_sq_q     <= 1'b0;
      measure1_q   <= '0;
      measure2_q   <= '0;
    end else begin
      logic [3:0] lanes;
      lanes = '0;
      for (int unsigned k = 0; k < LANES; k++) begin
        lanes = lanes + 4'(lane_on_i[k]);
      end
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned k = 0; k < LANES; k++) begin
          logic signed [SQUARE_W:0] sample;
          sample = (SQUARE_W + 1)'(x_i[r][k]);
          square_q[r][k] <= lane_on_i[k] ? square_t'(sample * sample) : '0;
        end
      end
      beat_lanes_q <= lanes;
      close_sq_q   <= close_i;
      sos_sq_q     <= sos_beat_i;
      measure1_q   <= clean_i;
      measure2_q   <= measure1_q;
    end
  end

  quad_t  [NUM_READERS-1:0][1:0] quad_q;
  logic   [            3:0]      quad_lanes_q;
  logic                          close_quad_q;
  logic                          sos_quad_q;
  power_t [NUM_READERS-1:0]      power_acc_q;
  lanes_t                        lane_acc_q;
  power_t [NUM_READERS-1:0]      power_q;  // X_r of the closed block
  lanes_t                        lanes_q;
  ms_t    [NUM_READERS-1:0]      ms_q;  // M_r
  logic   [NUM_READERS-1:0][4:0] norm_q;  // s_r
  wn_t    [NUM_READERS-1:0]      wn_block_q;
  logic                          enough_lanes_q;  // m of at least TRACK_MIN_LANES

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_q       <= '0;
      quad_lanes_q <= '0;
      close_quad_q <= 1'b0;
      sos_quad_q   <= 1'b0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          quad_q[r][h] <= quad_t'(square_q[r][4*h]) + quad_t'(square_q[r][4*h+1])
                          + quad_t'(square_q[r][4*h+2]) + quad_t'(square_q[r][4*h+3]);
        end
      end
      quad_lanes_q <= beat_lanes_q;
      close_quad_q <= close_sq_q;
      sos_quad_q   <= sos_sq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_acc_q <= '0;
      lane_acc_q  <= '0;
      power_q     <= '0;
      lanes_q     <= '0;
    end else begin
      power_t [NUM_READERS-1:0] power_sum;
      lanes_t                   lane_sum;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        power_sum[r] = power_acc_q[r] + power_t'(quad_q[r][0]) + power_t'(quad_q[r][1]);
      end
      lane_sum = lane_acc_q + lanes_t'(quad_lanes_q);
      if (close_quad_q) begin
        power_q <= power_sum;
        lanes_q <= lane_sum;
      end
      if (close_quad_q || sos_quad_q) begin
        power_acc_q <= '0;
        lane_acc_q  <= '0;
      end else begin
        power_acc_q <= power_sum;
        lane_acc_q  <= lane_sum;
      end
    end
  end

  // The block's power stays in these registers until the energy of its
  // responses is complete, long before the next block closes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ms_q           <= '0;
      norm_q         <= '0;
      wn_block_q     <= '0;
      enough_lanes_q <= 1'b0;
    end else begin
      enough_lanes_q <= lanes_q >= lanes_t'(TRACK_MIN_LANES);
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        int unsigned length;
        length = 0;
        for (int unsigned b = 0; b < MS_W; b++) begin
          if (ms_q[r][b]) begin
            length = b + 1;
          end
        end
        ms_q[r]       <= ms_t'(lanes_q) * ms_t'(power_q[r]);
        norm_q[r]     <= (length > WN_W) ? 5'(length - WN_W) : '0;
        wn_block_q[r] <= wn_t'(ms_q[r] >> norm_q[r]);
      end
    end
  end

  // ===========================================================================
  // Own-track quality, carried over the sectors of a zone (D + 20 and D + 21)
  // ===========================================================================

  logic [NUM_READERS-1:0] block_measure_q;
  logic                   quality_live_q;
  en_t  [NUM_READERS-1:0] en_q;
  wn_t  [NUM_READERS-1:0] wn_q;
  en_t  [NUM_READERS-1:0] figure_q;  // Q_r
  wn_t  [NUM_READERS-1:0] weight_q;  // W_r
  logic [NUM_READERS-1:0] known_q;
  logic                   preset_clear;

  assign preset_clear   = sos_i && load_preset_i;
  assign enough_lanes_o = enough_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_measure_q <= '0;
    end else if (close2_i) begin
      block_measure_q <= measure2_q;
    end
  end

  // A reader that was not clean over the block, and every reader of a block
  // of few lanes, gets a zero weight, which the update skips.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_live_q <= 1'b0;
      en_q           <= '0;
      wn_q           <= '0;
    end else begin
      quality_live_q <= live_i;
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        logic [ENERGY_W+EN_SHIFT-1:0] scaled;
        scaled = {energy_i[r], EN_SHIFT'(0)} >> norm_q[r];
        en_q[r] <= (scaled >> EN_W) != '0 ? '1 : en_t'(scaled);
        wn_q[r] <= block_measure_q[r] && enough_lanes_q ? wn_block_q[r] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      figure_q <= '0;
      weight_q <= '0;
      known_q  <= '0;
    end else if (preset_clear) begin
      figure_q <= '0;
      weight_q <= '0;
      known_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        // a reader outside the live set is measured afresh on its return
        if (!mask_i[r]) begin
          figure_q[r] <= '0;
          weight_q[r] <= '0;
          known_q[r]  <= 1'b0;
        end else if (quality_live_q && !sos_i && wn_q[r][WN_W-1]) begin
          logic signed [EN_W+1:0] figure_gap;
          logic signed [WN_W+1:0] weight_gap;
          figure_gap = $signed({2'b00, en_q[r]}) - $signed({2'b00, figure_q[r]});
          weight_gap = $signed({2'b00, wn_q[r]}) - $signed({2'b00, weight_q[r]});
          if (known_q[r]) begin
            figure_q[r] <= en_t'($signed({2'b00, figure_q[r]}) + (figure_gap >>> AVG_SHIFT));
            weight_q[r] <= wn_t'($signed({2'b00, weight_q[r]}) + (weight_gap >>> AVG_SHIFT));
          end else begin
            figure_q[r] <= en_q[r];
            weight_q[r] <= wn_q[r];
          end
          known_q[r] <= 1'b1;
        end
      end
    end
  end

  // thresholds and cross products, then the comparisons
  localparam int unsigned CROSS_Q_W = EN_W + WN_W;
  localparam int unsigned THR_W = EN_W + 5;
  localparam int unsigned NEAR_SHIFT = 3;  // within 7/8 of every other figure
  localparam int unsigned BACK_SHIFT = 4;  // within 15/16 for the hand-back

  typedef logic [CROSS_Q_W-1:0] cross_q_t;
  typedef logic [THR_W-1:0] thr_t;

  cross_q_t [NUM_READERS-1:0][NUM_READERS-1:0] rank_prod_q;  // Q_r W_o
  thr_t     [NUM_READERS-1:0]                  low_q;
  thr_t     [NUM_READERS-1:0]                  back_q;
  en_t      [NUM_READERS-1:0]                  figure1_q;
  logic     [NUM_READERS-1:0]                  known1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_prod_q <= '0;
      low_q       <= '0;
      back_q      <= '0;
      figure1_q   <= '0;
      known1_q    <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned o = 0; o < NUM_READERS; o++) begin
          rank_prod_q[r][o] <= (r == o) ? '0 : cross_q_t'(figure_q[r]) * cross_q_t'(weight_q[o]);
        end
        low_q[r]     <= thr_t'(weight_q[r]) * thr_t'(QUAL_THR);
        back_q[r]    <= thr_t'(weight_q[r]) * thr_t'(BACK_THR);
        figure1_q[r] <= figure_q[r];
        known1_q[r]  <= known_q[r];
      end
    end
  end

  // absolute thresholds, order, and the cross products less an eighth and a
  // sixteenth for the comparison with the other readers
  cross_q_t [NUM_READERS-1:0][NUM_READERS-1:0] rank_prod1_q;  // Q_r W_o
  cross_q_t [NUM_READERS-1:0][NUM_READERS-1:0] near_ref_q;  // 7/8 Q_r W_o
  cross_q_t [NUM_READERS-1:0][NUM_READERS-1:0] back_ref_q;  // 15/16 Q_r W_o
  logic     [NUM_READERS-1:0]                  above_low_q;
  logic     [NUM_READERS-1:0]                  above_back_q;
  logic     [NUM_READERS-1:0]                  known2_q;
  logic     [NUM_READERS-1:0][NUM_READERS-1:0] better_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_prod1_q <= '0;
      near_ref_q   <= '0;
      back_ref_q   <= '0;
      above_low_q  <= '0;
      above_back_q <= '0;
      known2_q     <= '0;
      better_q     <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned o = 0; o < NUM_READERS; o++) begin
          rank_prod1_q[r][o] <= rank_prod_q[r][o];
          near_ref_q[r][o]   <= rank_prod_q[r][o] - (rank_prod_q[r][o] >> NEAR_SHIFT);
          back_ref_q[r][o]   <= rank_prod_q[r][o] - (rank_prod_q[r][o] >> BACK_SHIFT);
          better_q[r][o]     <= known1_q[r] && known1_q[o] && rank_prod_q[r][o] > rank_prod_q[o][r];
        end
        above_low_q[r]  <= known1_q[r] && {figure1_q[r], 5'b0} >= low_q[r];
        above_back_q[r] <= known1_q[r] && {figure1_q[r], 5'b0} >= back_q[r];
        known2_q[r]     <= known1_q[r];
      end
    end
  end

  // Thresholds and pairwise relations go out apart. The estimator combines
  // them over the readers live at the sector start, which a figure cleared
  // on that cycle reaches only three cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_o        <= '0;
      qual_back_o   <= '0;
      qual_known_o  <= '0;
      qual_better_o <= '0;
      qual_near_o   <= '0;
      qual_nearer_o <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned o = 0; o < NUM_READERS; o++) begin
          logic pair;
          pair = o != r && known2_q[r] && known2_q[o];
          qual_near_o[r][o]   <= pair && rank_prod1_q[r][o] >= near_ref_q[o][r];
          qual_nearer_o[r][o] <= pair && rank_prod1_q[r][o] >= back_ref_q[o][r];
        end
      end
      qual_o        <= above_low_q;
      qual_back_o   <= above_back_q;
      qual_known_o  <= known2_q;
      qual_better_o <= better_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(lane_count_fits, TRACK_BLOCK * LANES < (1 << LANE_CNT_W))
  `URN_STATIC_ASSERT(lane_limit_fits, TRACK_MIN_LANES < TRACK_BLOCK * LANES)
  `URN_ASSERT(qualified_known, (qual_o & ~qual_known_o) == '0)
  `URN_ASSERT(back_qualified, (qual_back_o & ~qual_o) == '0)
  `URN_ASSERT(back_near, (qual_nearer_o & ~qual_near_o) == '0)
  `URN_ASSERT(better_near, (qual_better_o & ~qual_near_o) == '0)
  `URN_ASSERT_KNOWN(qual_known, qual_o)
  `URN_ASSERT_KNOWN(known_known, qual_known_o)
  `URN_ASSERT(masked_unknown, (known_q & ~$past(mask_i)) == '0)

endmodule
