// =============================================================================
// urn_align_track_lags.sv
// Lag correlations of the samples against the deep decisions
// =============================================================================

`include "urn_assert.svh"

module urn_align_track_lags
  import urn_tdmr_pkg::*;
#(
  parameter  int unsigned NUM_READERS = 3,
  parameter  int unsigned BEAT_W      = 14,
  parameter  int unsigned CORR_W      = 20,
  localparam int unsigned SNAP_W      = CORR_W - TRACK_CORR_SHIFT
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  interp_sample_t [NUM_READERS-1:0][     LANES-1:0]             x_i,
  input  logic           [      LANES-1:0]                             lane_on_i,
  input  logic           [      LANES-1:0]                             bits_i,
  input  cnt_t                                                         count_n_i,
  input  logic                                                         data_i,
  input  logic                                                         sos_beat_i,
  input  logic                                                         sos_i,
  input  logic                                                         advance_i,
  output logic                                                         close_o,
  output logic                                                         close2_o,
  output logic signed    [NUM_READERS-1:0][           2:0][SNAP_W-1:0] snap_o,
  output logic           [NUM_READERS-1:0][TRACK_LAGS-1:0][SNAP_W-1:0] resp_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned SEQ_LEN = TRACK_HIST + LANES;

  typedef logic signed [BEAT_W-1:0] beat_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [SNAP_W-1:0] snap_t;
  typedef logic [TRACK_BLOCK_W-1:0] count_t;

  // ===========================================================================
  // Block counter, beat correlations and history (D + 1)
  // ===========================================================================

  logic   close;
  count_t count_q;

  assign close = data_i && (count_q == count_t'(TRACK_BLOCK - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (sos_beat_i || close) begin
      count_q <= '0;
    end else if (data_i) begin
      count_q <= count_q + 1'b1;
    end
  end

  interp_sample_t [NUM_READERS-1:0][TRACK_HIST-1:0] hist_q;
  interp_sample_t [NUM_READERS-1:0][TRACK_HIST-1:0] hist_d;
  interp_sample_t [NUM_READERS-1:0][   SEQ_LEN-1:0] seq;
  beat_t                                            negated;
  beat_t          [NUM_READERS-1:0][TRACK_LAGS-1:0] row_sum_d;
  beat_t          [NUM_READERS-1:0][TRACK_LAGS-1:0] row_carry_d;

  function automatic beat_t csa_sum(beat_t a, beat_t b, beat_t c);
    return a ^ b ^ c;
  endfunction

  function automatic beat_t csa_carry(beat_t a, beat_t b, beat_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // The history of an sos beat is cleared as the beat is registered, so the
  // sequence below needs no gating.
  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned j = 0; j < TRACK_HIST; j++) begin
        seq[r][j] = hist_q[r][j];
      end
      for (int unsigned k = 0; k < LANES; k++) begin
        seq[r][TRACK_HIST+k] = x_i[r][k];
      end
    end

    // A lane of decision 0 adds the complement of its sample, and the count
    // of such lanes supplies the missing ones.
    negated = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      negated = negated + beat_t'(lane_on_i[k] && !bits_i[k]);
    end

    // lane k at lag i takes seq[15 + k - i], reduced to two rows by a
    // carry-save tree
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
        beat_t [LANES:0] term;
        beat_t [    5:0] level1;
        beat_t [    3:0] level2;
        beat_t [    1:0] level3;
        for (int unsigned k = 0; k < LANES; k++) begin
          beat_t sample;
          sample = beat_t'(seq[r][TRACK_HIST+k-lag]);
          if (!lane_on_i[k]) begin
            term[k] = '0;
          end else if (bits_i[k]) begin
            term[k] = sample;
          end else begin
            term[k] = ~sample;
          end
        end
        term[LANES] = negated;

        level1[0] = csa_sum(term[0], term[1], term[2]);
        level1[1] = csa_carry(term[0], term[1], term[2]);
        level1[2] = csa_sum(term[3], term[4], term[5]);
        level1[3] = csa_carry(term[3], term[4], term[5]);
        level1[4] = csa_sum(term[6], term[7], term[8]);
        level1[5] = csa_carry(term[6], term[7], term[8]);

        level2[0] = csa_sum(level1[0], level1[1], level1[2]);
        level2[1] = csa_carry(level1[0], level1[1], level1[2]);
        level2[2] = csa_sum(level1[3], level1[4], level1[5]);
        level2[3] = csa_carry(level1[3], level1[4], level1[5]);

        level3[0] = csa_sum(level2[0], level2[1], level2[2]);
        level3[1] = csa_carry(level2[0], level2[1], level2[2]);

        row_sum_d[r][lag]   = csa_sum(level3[0], level3[1], level2[3]);
        row_carry_d[r][lag] = csa_carry(level3[0], level3[1], level2[3]);
      end
    end

    // newest 15 samples after the beat
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned j = 0; j < TRACK_HIST; j++) begin
        hist_d[r][j] = seq[r][j];
        for (int unsigned n = 1; n <= LANES; n++) begin
          if (count_n_i == cnt_t'(n)) begin
            hist_d[r][j] = seq[r][j+n];
          end
        end
      end
    end
  end

  beat_t [NUM_READERS-1:0][TRACK_LAGS-1:0] row_sum_q;
  beat_t [NUM_READERS-1:0][TRACK_LAGS-1:0] row_carry_q;
  logic                                    close2_q;
  logic                                    sos2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (sos_i) begin
      hist_q <= '0;
    end else begin
      hist_q <= hist_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_sum_q   <= '0;
      row_carry_q <= '0;
      close2_q    <= 1'b0;
      sos2_q      <= 1'b0;
    end else begin
      row_sum_q   <= row_sum_d;
      row_carry_q <= row_carry_d;
      close2_q    <= close;
      sos2_q      <= sos_beat_i;
    end
  end

  // ===========================================================================
  // Block accumulators and snapshot (D + 2)
  // ===========================================================================

  corr_t [NUM_READERS-1:0][TRACK_LAGS-1:0] acc_q;
  corr_t [NUM_READERS-1:0][TRACK_LAGS-1:0] acc_sum;
  snap_t [NUM_READERS-1:0][TRACK_LAGS-1:0] snap_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
        beat_t beat;
        beat            = row_sum_q[r][lag] + row_carry_q[r][lag];
        acc_sum[r][lag] = acc_q[r][lag] + corr_t'(beat);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (sos2_q || close2_q) begin
      acc_q <= '0;
    end else begin
      acc_q <= acc_sum;
    end
  end

  // R' moves down one lag per cycle, so lag i is always read at index 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (close2_q) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
          snap_q[r][lag] <= snap_t'(acc_sum[r][lag] >>> TRACK_CORR_SHIFT);
        end
      end
    end else if (advance_i) begin
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        for (int unsigned lag = 0; lag + 1 < TRACK_LAGS; lag++) begin
          snap_q[r][lag] <= snap_q[r][lag+1];
        end
        snap_q[r][TRACK_LAGS-1] <= '0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned lag = 0; lag < 3; lag++) begin
        snap_o[r][lag] = $unsigned(snap_q[r][lag]);
      end
      for (int unsigned lag = 0; lag < TRACK_LAGS; lag++) begin
        resp_o[r][lag] = $unsigned(snap_q[r][lag]);
      end
    end
  end

  assign close_o  = close;
  assign close2_o = close2_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(block_count_fits, TRACK_BLOCK < (1 << TRACK_BLOCK_W))
  `URN_STATIC_ASSERT(lags_in_history, TRACK_LAGS == TRACK_HIST + 1)
  `URN_STATIC_ASSERT(eight_lanes, LANES == 8)
  `URN_ASSERT(count_range, count_q < count_t'(TRACK_BLOCK))
  `URN_ASSERT(close_not_sos, !(close && sos_beat_i))

endmodule
