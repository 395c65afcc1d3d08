// =============================================================================
// urn_align_corr.sv
// Preamble quadrature correlator of one reader
// =============================================================================

`include "urn_assert.svh"

module urn_align_corr
  import urn_tdmr_pkg::*;
#(
  parameter int unsigned REF_W    = 7,
  parameter int unsigned WEIGHT_W = 4,
  parameter int unsigned SUB_W    = 23,
  parameter int unsigned WHOLE_W  = 25,
  parameter int unsigned CONJ_W   = 28,
  parameter int unsigned SUBS     = 3
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  logic                                            clear_i,    // sector start
  input  adc_sample_t [LANES-1:0]                         sample_i,   // beat b in cycle b + 1
  input  logic signed [LANES-1:0][REF_W-1:0]              ref_re_i,   // beat b in cycle b + 1
  input  logic signed [LANES-1:0][REF_W-1:0]              ref_im_i,
  input  logic        [LANES-1:0][SUBS-1:0][WEIGHT_W-1:0] weight_i,   // beat b in cycle b + 2
  input  logic        [LANES-1:0][WEIGHT_W-1:0]           whole_weight_i,
  output logic signed [WHOLE_W-1:0]                       whole_re_o,
  output logic signed [WHOLE_W-1:0]                       whole_im_o,
  output logic signed [SUB_W-1:0]                         last_re_o,  // last sub-window
  output logic signed [SUB_W-1:0]                         last_im_o,
  output logic signed [7:0][CONJ_W-1:0]                   conj_o
);

  localparam int unsigned PROD_W  = ADC_W + REF_W - 1;
  localparam int unsigned TAPER_W = PROD_W + WEIGHT_W;
  localparam int unsigned SHIFT   = 9;
  localparam int unsigned SHORT_W = SUB_W - SHIFT;

  typedef logic signed [PROD_W-1:0]  prod_t;
  typedef logic signed [TAPER_W-1:0] taper_t;
  typedef logic signed [SUB_W-1:0]   sub_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;
  typedef logic signed [SHORT_W-1:0] short_t;
  typedef logic signed [CONJ_W-1:0]  conj_t;

  // ===========================================================================
  // Sample times reference
  // ===========================================================================

  prod_t [LANES-1:0] prod_re_q;
  prod_t [LANES-1:0] prod_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_re_q <= '0;
      prod_im_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        prod_re_q[l] <= prod_t'(sample_i[l]) * prod_t'(signed'(ref_re_i[l]));
        prod_im_q[l] <= prod_t'(sample_i[l]) * prod_t'(signed'(ref_im_i[l]));
      end
    end
  end

  // ===========================================================================
  // Tapered sub-window sums
  // ===========================================================================

  sub_t [SUBS-1:0] acc_re_q;
  sub_t [SUBS-1:0] acc_im_q;
  sub_t [SUBS-1:0] acc_re_d;
  sub_t [SUBS-1:0] acc_im_d;
  whole_t          whole_re_q;
  whole_t          whole_im_q;
  whole_t          whole_re_d;
  whole_t          whole_im_d;

  // A weight is zero outside its lane's sub-window, so each accumulator takes
  // one plain sum of products, which synthesis builds as a single adder tree.
  always_comb begin
    for (int unsigned k = 0; k < SUBS; k++) begin
      acc_re_d[k] = acc_re_q[k];
      acc_im_d[k] = acc_im_q[k];
      for (int unsigned l = 0; l < LANES; l++) begin
        acc_re_d[k] = acc_re_d[k]
                      + sub_t'(taper_t'(prod_re_q[l]) * taper_t'(signed'({1'b0, weight_i[l][k]})));
        acc_im_d[k] = acc_im_d[k]
                      + sub_t'(taper_t'(prod_im_q[l]) * taper_t'(signed'({1'b0, weight_i[l][k]})));
      end
    end

    // whole window beside the sub-windows, a cycle ahead of their sum
    whole_re_d = whole_re_q;
    whole_im_d = whole_im_q;
    for (int unsigned l = 0; l < LANES; l++) begin
      whole_re_d = whole_re_d
                   + whole_t'(taper_t'(prod_re_q[l]) * taper_t'(signed'({1'b0, whole_weight_i[l]})));
      whole_im_d = whole_im_d
                   + whole_t'(taper_t'(prod_im_q[l]) * taper_t'(signed'({1'b0, whole_weight_i[l]})));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q   <= '0;
      acc_im_q   <= '0;
      whole_re_q <= '0;
      whole_im_q <= '0;
    end else if (clear_i) begin
      acc_re_q   <= '0;
      acc_im_q   <= '0;
      whole_re_q <= '0;
      whole_im_q <= '0;
    end else begin
      acc_re_q   <= acc_re_d;
      acc_im_q   <= acc_im_d;
      whole_re_q <= whole_re_d;
      whole_im_q <= whole_im_d;
    end
  end

  // ===========================================================================
  // Conjugate products of neighbouring sub-windows
  // ===========================================================================

  short_t [SUBS-1:0] short_re;
  short_t [SUBS-1:0] short_im;
  conj_t  [7:0]      conj_q;

  for (genvar k = 0; k < SUBS; k++) begin : g_short
    assign short_re[k] = short_t'(acc_re_q[k] >>> SHIFT);
    assign short_im[k] = short_t'(acc_im_q[k] >>> SHIFT);
  end

  // terms 4 p to 4 p + 3 of pair p: a_re b_re, a_im b_im, a_im b_re, a_re b_im
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conj_q <= '0;
    end else begin
      for (int unsigned p = 0; p < SUBS - 1; p++) begin
        conj_q[4*p]   <= conj_t'(short_re[p+1]) * conj_t'(short_re[p]);
        conj_q[4*p+1] <= conj_t'(short_im[p+1]) * conj_t'(short_im[p]);
        conj_q[4*p+2] <= conj_t'(short_im[p+1]) * conj_t'(short_re[p]);
        conj_q[4*p+3] <= conj_t'(short_re[p+1]) * conj_t'(short_im[p]);
      end
    end
  end

  assign last_re_o  = acc_re_q[SUBS-1];
  assign last_im_o  = acc_im_q[SUBS-1];
  assign whole_re_o = whole_re_q;
  assign whole_im_o = whole_im_q;
  assign conj_o     = conj_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(short_fits, SHORT_W * 2 <= CONJ_W)
  `URN_ASSERT_KNOWN(whole_known, whole_re_q)

endmodule
