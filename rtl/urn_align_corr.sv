// =============================================================================
// urn_align_corr.sv
// Preamble quadrature correlator of one reader
// =============================================================================

`include "urn_assert.svh"

module urn_align_corr
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned REF_W  = 7,
  parameter int unsigned HALF_W = 20
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 clear_i,   // sector start
  input  logic                                 valid_i,   // beat valid, product stage
  input  adc_sample_t [LANES-1:0]              sample_i,
  input  logic        [LANES-1:0][REF_W-1:0]   ref_re_i,
  input  logic        [LANES-1:0][REF_W-1:0]   ref_im_i,
  input  logic        [3:0]                    beat_i,    // beat index in the sector
  input  logic        [5:0]                    start_i,   // first window sample
  input  logic                                 ta_i,      // TA flag LAT_FE behind
  output logic                                 half_valid_o,
  output logic                                 half_tag_o,  // second half
  output logic signed [HALF_W-1:0]             half_re_o,
  output logic signed [HALF_W-1:0]             half_im_o,
  output logic                                 disturbed_o
);

  localparam int unsigned HALF_LEN = 16;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned PROD_W   = ADC_W + REF_W + WEIGHT_W - 1;
  localparam int unsigned REL_W    = 8;
  localparam int unsigned TA_TAP   = LAT_FE - 2;  // touch flag meets ta_i

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HALF_W-1:0] acc_t;
  typedef logic signed [REL_W-1:0]  rel_t;
  typedef logic [WEIGHT_W-1:0]      weight_t;

  // 15 sin^2(pi (i + 0.5) / 16) over each half
  localparam weight_t [HALF_LEN-1:0] Taper = {
    4'd0, 4'd1, 4'd3, 4'd6, 4'd9, 4'd12, 4'd14, 4'd15,
    4'd15, 4'd14, 4'd12, 4'd9, 4'd6, 4'd3, 4'd1, 4'd0
  };

  // ===========================================================================
  // Window membership and tapered products
  // ===========================================================================

  logic  [LANES-1:0] in_first;
  logic  [LANES-1:0] in_second;
  logic              first_end;
  logic              second_end;
  prod_t [LANES-1:0] prod_re;
  prod_t [LANES-1:0] prod_im;

  always_comb begin
    rel_t    rel;
    weight_t weight;
    first_end  = 1'b0;
    second_end = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      rel          = rel_t'({beat_i, 3'(l)}) - rel_t'(start_i);
      in_first[l]  = rel >= 0 && rel < rel_t'(HALF_LEN);
      in_second[l] = rel >= rel_t'(HALF_LEN) && rel < rel_t'(2 * HALF_LEN);
      first_end    = first_end || rel == rel_t'(HALF_LEN - 1);
      second_end   = second_end || rel == rel_t'(2 * HALF_LEN - 1);
      weight       = Taper[rel[3:0]];
      prod_re[l]   = prod_t'(sample_i[l]) * prod_t'(signed'(ref_re_i[l]))
                     * prod_t'(signed'({1'b0, weight}));
      prod_im[l]   = prod_t'(sample_i[l]) * prod_t'(signed'(ref_im_i[l]))
                     * prod_t'(signed'({1'b0, weight}));
    end
  end

  // ===========================================================================
  // Products, half sums and accumulators
  // ===========================================================================

  prod_t [LANES-1:0] prod_re_q;
  prod_t [LANES-1:0] prod_im_q;
  logic  [LANES-1:0] in_first_q;
  logic  [LANES-1:0] in_second_q;
  logic              first_end_q;
  logic              second_end_q;
  acc_t              acc_re1_q;
  acc_t              acc_im1_q;
  acc_t              acc_re2_q;
  acc_t              acc_im2_q;
  logic              first_done_q;
  logic              second_done_q;
  logic [TA_TAP:0]   touch_q;
  logic              disturbed_q;
  acc_t              sum_re1;
  acc_t              sum_im1;
  acc_t              sum_re2;
  acc_t              sum_im2;

  always_comb begin
    sum_re1 = acc_re1_q;
    sum_im1 = acc_im1_q;
    sum_re2 = acc_re2_q;
    sum_im2 = acc_im2_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (in_first_q[l]) begin
        sum_re1 = sum_re1 + acc_t'(prod_re_q[l]);
        sum_im1 = sum_im1 + acc_t'(prod_im_q[l]);
      end
      if (in_second_q[l]) begin
        sum_re2 = sum_re2 + acc_t'(prod_re_q[l]);
        sum_im2 = sum_im2 + acc_t'(prod_im_q[l]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_re_q     <= '0;
      prod_im_q     <= '0;
      in_first_q    <= '0;
      in_second_q   <= '0;
      first_end_q   <= 1'b0;
      second_end_q  <= 1'b0;
      acc_re1_q     <= '0;
      acc_im1_q     <= '0;
      acc_re2_q     <= '0;
      acc_im2_q     <= '0;
      first_done_q  <= 1'b0;
      second_done_q <= 1'b0;
      touch_q       <= '0;
      disturbed_q   <= 1'b0;
    end else begin
      prod_re_q     <= prod_re;
      prod_im_q     <= prod_im;
      in_first_q    <= in_first;
      in_second_q   <= in_second;
      first_end_q   <= first_end;
      second_end_q  <= second_end;
      first_done_q  <= first_end_q;
      second_done_q <= second_end_q;
      touch_q       <= {touch_q[TA_TAP-1:0], |(in_first | in_second)};

      if (clear_i) begin
        acc_re1_q   <= '0;
        acc_im1_q   <= '0;
        acc_re2_q   <= '0;
        acc_im2_q   <= '0;
        disturbed_q <= 1'b0;
      end else begin
        acc_re1_q <= sum_re1;
        acc_im1_q <= sum_im1;
        acc_re2_q <= sum_re2;
        acc_im2_q <= sum_im2;

        // valid low on a window beat, or TA when that beat leaves the front end
        if (((in_first | in_second) != '0 && !valid_i) || (touch_q[TA_TAP] && ta_i)) begin
          disturbed_q <= 1'b1;
        end
      end
    end
  end

  // both halves end at least two beats apart, so one CORDIC input suffices
  assign half_valid_o = first_done_q || second_done_q;
  assign half_tag_o   = second_done_q;
  assign half_re_o    = second_done_q ? acc_re2_q : acc_re1_q;
  assign half_im_o    = second_done_q ? acc_im2_q : acc_im1_q;
  assign disturbed_o  = disturbed_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_ASSERT(halves_apart, !(first_done_q && second_done_q))
  `URN_ASSERT(halves_disjoint, (in_first & in_second) == '0)

endmodule
