// =============================================================================
// urn_adapt_centroid.sv
// First moment of every branch and its correction
// =============================================================================

module urn_adapt_centroid
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned NUM_READERS = 3,
  parameter int unsigned MOMENT_W    = 20,
  parameter int unsigned CORR_W      = MOMENT_W + 4
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  coef_t [NUM_READERS-1:0][FIR_TAPS-1:0]             coef_i,
  input  logic  [NUM_READERS-1:0][FIR_TAPS-1:0]             tap_en_i,
  input  logic                                              take_i,
  output logic  [NUM_READERS-1:0][FIR_TAPS-1:0][CORR_W-1:0] corr_o
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_TAPS = FIR_TAPS / GROUPS;

  typedef logic signed [MOMENT_W-1:0] moment_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic [FIR_TAPS-1:0] tap_mask_t;

  // first moment about tap 8 of the active taps in one group
  function automatic moment_t moment(input coef_t [FIR_TAPS-1:0] taps, input tap_mask_t active,
                                     input int unsigned first, input int unsigned count);
    moment = moment_t'(0);
    for (int unsigned t = first; t < first + count; t++) begin
      if (active[t]) begin
        moment = moment + moment_t'(taps[t]) * (moment_t'(t) - moment_t'(FIR_TAPS / 2));
      end
    end
  endfunction

  // The moment is summed over two cycles, in groups of four taps. The
  // reference is taken from the same sum two cycles after a preset load or a
  // gain restore, when it covers the new coefficients, rather than from the
  // preset port.
  moment_t [NUM_READERS-1:0]               moment_ref_q;
  moment_t [NUM_READERS-1:0][  GROUPS-1:0] moment_part_q;
  moment_t [NUM_READERS-1:0]               moment_sum;
  moment_t [NUM_READERS-1:0]               moment_q;
  corr_t   [NUM_READERS-1:0]               moment_diff_q;
  corr_t   [NUM_READERS-1:0][FIR_TAPS-1:0] corr_q;
  logic    [            1:0]               ref_take_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      moment_sum[r] = moment_t'(0);
      for (int unsigned g = 0; g < GROUPS; g++) begin
        moment_sum[r] = moment_sum[r] + moment_part_q[r][g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_take_q    <= '0;
      moment_ref_q  <= '0;
      moment_part_q <= '0;
      moment_q      <= '0;
      moment_diff_q <= '0;
      corr_q        <= '0;
    end else begin
      ref_take_q <= {ref_take_q[0], take_i};
      for (int unsigned r = 0; r < NUM_READERS; r++) begin
        if (ref_take_q[1]) begin
          moment_ref_q[r] <= moment_sum[r];
        end
        for (int unsigned g = 0; g < GROUPS; g++) begin
          moment_part_q[r][g] <= moment(coef_i[r], tap_en_i[r], g * GROUP_TAPS, GROUP_TAPS);
        end
        moment_q[r]      <= moment_sum[r];
        moment_diff_q[r] <= corr_t'(moment_q[r]) - corr_t'(moment_ref_q[r]);
        for (int unsigned t = 0; t < FIR_TAPS; t++) begin
          corr_q[r][t] <= (moment_diff_q[r] * (corr_t'(t) - corr_t'(FIR_TAPS / 2))) <<< 1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NUM_READERS; r++) begin
      for (int unsigned t = 0; t < FIR_TAPS; t++) begin
        corr_o[r][t] = $unsigned(corr_q[r][t]);
      end
    end
  end

endmodule
