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

  // verilog_format: off
  localparam int unsigned HIST_LEN = FIR_TAPS - 1;
  localparam int unsigned PAIRS    = LANES / 2;
  localparam int unsigned GPROD_W  = ERR_W + INTERP_W + 1;

  typedef logic signed [GPROD_W-1:0] gprod_t;
  typedef logic signed [ GRAD_W-1:0] grad_t;
  // verilog_format: on

  // ===========================================================================
  // Stage E: operands of every multiplier pair
  // ===========================================================================

  // Every pair of multipliers gets its own copy of its two samples, and every
  // branch its own copy of the error. A shared window register fans out to
  // eight products and the recoders behind them, which was the longest path
  // of the unit before the buffers. The keep attribute stops synthesis from
  // merging the equal copies back into one register.
  (* keep *) interp_sample_t [NUM_READERS-1:0][FIR_TAPS-1:0][PAIRS-1:0][1:0] xop_q;
  (* keep *) err_sample_t    [NUM_READERS-1:0][   LANES-1:0]                err_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      err_q[r] <= err_i;
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        for (int unsigned m = 0; m < PAIRS; m++) begin
          xop_q[r][t][m][0] <= xseq_i[r][HIST_LEN+2*m-t];
          xop_q[r][t][m][1] <= xseq_i[r][HIST_LEN+2*m+1-t];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 1: products summed in lane pairs
  // ===========================================================================

  // A single eight-input lane sum in stage 2 misses the clock, so each
  // multiplier pair already adds its two lanes.
  gprod_t [NUM_READERS-1:0][FIR_TAPS-1:0][PAIRS-1:0] gprod_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        for (int unsigned m = 0; m < PAIRS; m++) begin
          gprod_q[r][t][m] <= gprod_t'(err_q[r][2*m]) * gprod_t'(xop_q[r][t][m][0])
                            + gprod_t'(err_q[r][2*m+1]) * gprod_t'(xop_q[r][t][m][1]);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: lane sums
  // ===========================================================================

  grad_t [NUM_READERS-1:0][FIR_TAPS-1:0] grad_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        grad_d[r][t] = grad_t'(0);
        for (int unsigned m = 0; m < PAIRS; m++) begin
          grad_d[r][t] = grad_d[r][t] + grad_t'(gprod_q[r][t][m]);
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

  `URN_STATIC_ASSERT(even_lanes_a, LANES % 2 == 0)
  `URN_STATIC_ASSERT(window_len_a, SEQ_LEN == HIST_LEN + LANES)

endmodule
