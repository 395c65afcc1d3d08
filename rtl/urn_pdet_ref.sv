// =============================================================================
// urn_pdet_ref.sv
// Detector reference levels and the taps of each beat
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_ref
  import urn_tdmr_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  tap_t [ TARGET_TAPS-1:0]                 target_i,
  input  logic [             1:0]                 hold_len_i,
  input  logic [             1:0]                 taps_len_i,
  output logic [             7:0][PDET_REF_W-1:0] ref3_o,
  output logic [            15:0][PDET_REF_W-1:0] ref4_o,
  output logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref5_o,
  output logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref_hold_o,
  output tap_t [ TARGET_TAPS-1:0]                 taps_o
);

  // ===========================================================================
  // Types and helpers
  // ===========================================================================

  localparam int unsigned SumW = 13;

  typedef logic signed [SumW-1:0] sum_t;

  localparam sum_t RoundHalf = sum_t'(2);

  // tap times the symbol of one decision bit
  function automatic sum_t signed_tap(input tap_t tap, input logic bit_value);
    sum_t wide;
    wide = sum_t'(tap);
    return bit_value ? wide : -wide;
  endfunction

  function automatic logic [PDET_REF_W-1:0] quarter(input sum_t level);
    return PDET_REF_W'($unsigned((level + RoundHalf) >>> 2));
  endfunction

  // ===========================================================================
  // Branch-metric references, two stages
  // ===========================================================================

  sum_t [3:0] taps01_q;
  sum_t [3:0] taps23_q;
  tap_t       tap2_q;
  tap_t       tap4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps01_q <= '0;
      taps23_q <= '0;
      tap2_q   <= '0;
      tap4_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < 4; i++) begin
        taps01_q[i] <= signed_tap(target_i[0], i[0]) + signed_tap(target_i[1], i[1]);
        taps23_q[i] <= signed_tap(target_i[2], i[0]) + signed_tap(target_i[3], i[1]);
      end
      tap2_q <= target_i[2];
      tap4_q <= target_i[4];
    end
  end

  logic [             7:0][PDET_REF_W-1:0] ref3_d;
  logic [            15:0][PDET_REF_W-1:0] ref4_d;
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref5_d;

  always_comb begin
    for (int unsigned w = 0; w < 8; w++) begin
      ref3_d[w] = quarter(taps01_q[w[1:0]] + signed_tap(tap2_q, w[2]));
    end
    for (int unsigned w = 0; w < 16; w++) begin
      ref4_d[w] = quarter(taps01_q[w[1:0]] + taps23_q[w[3:2]]);
    end
    for (int unsigned w = 0; w < PDET_WINDOWS; w++) begin
      ref5_d[w] = quarter(taps01_q[w[1:0]] + taps23_q[w[3:2]] + signed_tap(tap4_q, w[4]));
    end
  end

  // The table of the held length is selected a cycle early, so that only a
  // sector start waits for the select of the new length.
  logic [PDET_WINDOWS-1:0][PDET_REF_W-1:0] ref_hold_d;

  always_comb begin
    for (int unsigned w = 0; w < PDET_WINDOWS; w++) begin
      case (hold_len_i)
        2'd0:    ref_hold_d[w] = ref3_d[w[2:0]];
        2'd1:    ref_hold_d[w] = ref4_d[w[3:0]];
        default: ref_hold_d[w] = ref5_d[w];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref3_o     <= '0;
      ref4_o     <= '0;
      ref5_o     <= '0;
      ref_hold_o <= '0;
    end else begin
      ref3_o     <= ref3_d;
      ref4_o     <= ref4_d;
      ref5_o     <= ref5_d;
      ref_hold_o <= ref_hold_d;
    end
  end

  // ===========================================================================
  // Taps of the beat in stage 4
  // ===========================================================================

  // The Mueller-Muller products are formed in stage 4, so the target is
  // delayed to meet its beat there instead of carrying tables down the
  // pipeline.
  tap_t [3:0][TARGET_TAPS-1:0] target_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_delay_q <= '0;
    end else begin
      target_delay_q[0] <= target_i;
      for (int unsigned i = 1; i < 4; i++) begin
        target_delay_q[i] <= target_delay_q[i-1];
      end
    end
  end

  // length mask of the beat in stage 3
  tap_t [TARGET_TAPS-1:0] beat_taps;

  always_comb begin
    beat_taps = target_delay_q[3];
    if (taps_len_i == 2'd0) begin
      beat_taps[3] = '0;
    end
    if (taps_len_i != 2'd2) begin
      beat_taps[4] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_o <= '0;
    end else begin
      taps_o <= beat_taps;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(pdet_ref_len_code, taps_len_i != 2'd3)
  `URN_ASSERT_KNOWN(pdet_ref_known, ref5_o)

endmodule
