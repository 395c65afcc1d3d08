// =============================================================================
// urn_adapt_grad.sv
// Coefficient gradients of the joint LMS
// =============================================================================

`include "urn_assert.svh"

module urn_adapt_grad
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned SEQ_LEN     = FIR_TAPS - 1 + LANES,
  parameter int unsigned GRAD_W      = ERR_W + INTERP_W + 3
) (
  input  logic                                                       clk_i,
  input  interp_sample_t [NUM_READERS-1:0][ SEQ_LEN-1:0]             xseq_i,
  input  err_sample_t    [      LANES-1:0]                           err_i,
  output logic signed    [NUM_READERS-1:0][FIR_TAPS-1:0][GRAD_W-1:0] grad_o
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned HIST_LEN = FIR_TAPS - 1;
  localparam int unsigned PAIRS = LANES / 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned ERR_COPY = 2;
  localparam int unsigned COPY_TAPS = FIR_TAPS / ERR_COPY;
  localparam int unsigned LO_W = INTERP_W / 2;
  localparam int unsigned HI_W = INTERP_W - LO_W;
  localparam int unsigned PART_W = ERR_W + HI_W + 1;
  localparam int unsigned HALF_W = GRAD_W - 1;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [HI_W-1:0] sample_hi_t;
  typedef logic signed [LO_W:0] sample_lo_t;

  // ===========================================================================
  // Stage E: operands of every multiplier pair
  // ===========================================================================

  // Every pair of multipliers gets its own copy of its two samples, and every
  // eight taps of a branch their own copy of the error. A shared window
  // register fans out to eight products and the recoders behind them, which
  // was the longest path of the unit before the buffers. The keep attribute
  // stops synthesis from merging the equal copies back into one register.
  (* keep *)interp_sample_t [NUM_READERS-1:0][FIR_TAPS-1:0][PAIRS-1:0][1:0] xop_q;
  (* keep *)err_sample_t    [NUM_READERS-1:0][ERR_COPY-1:0][LANES-1:0]      err_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned c = 0; c < ERR_COPY; c++) begin
        err_q[r][c] <= err_i;
      end
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        for (int unsigned m = 0; m < PAIRS; m++) begin
          xop_q[r][t][m][0] <= xseq_i[r][HIST_LEN+2*m-t];
          xop_q[r][t][m][1] <= xseq_i[r][HIST_LEN+2*m+1-t];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 1: half products summed in lane pairs
  // ===========================================================================

  // A full product and its pair sum in one cycle leave too little margin, so
  // each sample is split into a signed upper and an unsigned lower half. The
  // two halves of a pair are summed apart and joined in stage 2.
  part_t [NUM_READERS-1:0][FIR_TAPS-1:0][PAIRS-1:0] part_hi_q;
  part_t [NUM_READERS-1:0][FIR_TAPS-1:0][PAIRS-1:0] part_lo_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        for (int unsigned m = 0; m < PAIRS; m++) begin
          sample_hi_t hi0, hi1;
          sample_lo_t lo0, lo1;
          hi0 = xop_q[r][t][m][0][INTERP_W-1-:HI_W];
          hi1 = xop_q[r][t][m][1][INTERP_W-1-:HI_W];
          lo0 = $signed({1'b0, xop_q[r][t][m][0][LO_W-1:0]});
          lo1 = $signed({1'b0, xop_q[r][t][m][1][LO_W-1:0]});
          part_hi_q[r][t][m] <= part_t'(err_q[r][t/COPY_TAPS][2*m]) * part_t'(hi0)
                              + part_t'(err_q[r][t/COPY_TAPS][2*m+1]) * part_t'(hi1);
          part_lo_q[r][t][m] <= part_t'(err_q[r][t/COPY_TAPS][2*m]) * part_t'(lo0)
                              + part_t'(err_q[r][t/COPY_TAPS][2*m+1]) * part_t'(lo1);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: halves joined, two lane pairs per sum
  // ===========================================================================

  half_t [NUM_READERS-1:0][FIR_TAPS-1:0][HALVES-1:0] half_d;
  half_t [NUM_READERS-1:0][FIR_TAPS-1:0][HALVES-1:0] half_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        for (int unsigned h = 0; h < HALVES; h++) begin
          half_d[r][t][h] = half_t'(0);
          for (int unsigned m = h * PAIRS / HALVES; m < (h + 1) * PAIRS / HALVES; m++) begin
            half_d[r][t][h] = half_d[r][t][h] + (half_t'(part_hi_q[r][t][m]) <<< LO_W)
                              + half_t'(part_lo_q[r][t][m]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    half_q <= half_d;
  end

  // ===========================================================================
  // Stage 3: lane sums
  // ===========================================================================

  grad_t [NUM_READERS-1:0][FIR_TAPS-1:0] grad_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        grad_d[r][t] = grad_t'(0);
        for (int unsigned h = 0; h < HALVES; h++) begin
          grad_d[r][t] = grad_d[r][t] + grad_t'(half_q[r][t][h]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    grad_o <= grad_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(even_lanes_a, LANES % 4 == 0)
  `URN_STATIC_ASSERT(window_len_a, SEQ_LEN == HIST_LEN + LANES)

endmodule
