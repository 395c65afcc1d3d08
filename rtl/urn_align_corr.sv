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
  parameter int unsigned NORM_W   = 16,
  parameter int unsigned SHIFT_W  = 4,
  parameter int unsigned SUBS     = 3,
  parameter int unsigned SLOTS    = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,  // sector start
  input adc_sample_t [LANES-1:0] sample_i,  // beat b in cycle b + 1
  input logic signed [LANES-1:0][REF_W-1:0] ref_re_i,  // beat b in cycle b + 1
  input logic signed [LANES-1:0][REF_W-1:0] ref_im_i,
  input logic [LANES-1:0][SUBS-1:0][WEIGHT_W-1:0] weight_i,  // beat b in cycle b + 2
  input logic [LANES-1:0][WEIGHT_W-1:0] whole_weight_i,
  input logic [LANES-1:0][SLOTS-1:0][WEIGHT_W-1:0] period_weight_i,
  input logic [SLOTS-1:0] fresh_i,  // a period starts in the slot
  input logic [SLOTS-1:0] closed_i,  // the slot's period ends
  input logic take_i,  // cycle L + 3
  input logic [LANES-1:0] late_i,  // lanes of the late span, with the samples
  output logic signed [NORM_W-1:0] whole_re_o,
  output logic signed [NORM_W-1:0] whole_im_o,
  output logic [SHIFT_W-1:0] whole_shift_o,
  output logic signed [NORM_W-1:0] last_re_o,  // last sub-window
  output logic signed [NORM_W-1:0] last_im_o,
  output logic [SHIFT_W-1:0] last_shift_o,
  output logic signed [7:0][CONJ_W-1:0] conj_o,
  output logic coherent_o,
  // late products toward the period refinement, and the first two sub-windows
  output logic signed [LANES-1:0][ADC_W+REF_W-2:0] prod_re_o,
  output logic signed [LANES-1:0][ADC_W+REF_W-2:0] prod_im_o,
  output logic signed [SUB_W-9:0] early_re_o,  // (I[0] + I[1]) >>> 9
  output logic signed [SUB_W-9:0] early_im_o
);

  localparam int unsigned PROD_W = ADC_W + REF_W - 1;
  localparam int unsigned TAPER_W = PROD_W + WEIGHT_W;
  localparam int unsigned SHIFT = 9;
  localparam int unsigned SHORT_W = SUB_W - SHIFT;
  localparam int unsigned FLOOR = 4;  // 2^(NORM_W - 2 + FLOOR) bounds one beat
  localparam int unsigned PICKS = WHOLE_W - NORM_W + 3 - FLOOR;
  localparam int unsigned SLOT_W = 20;  // eleven samples, rates down to 39%
  localparam int unsigned PHASOR_SHIFT = 6;
  localparam int unsigned PHASOR_W = SLOT_W - PHASOR_SHIFT;
  localparam int unsigned DOT_W = 2 * PHASOR_W;
  localparam int unsigned TEST_W = DOT_W + 9;
  localparam int unsigned UNITS = 2;

  // a reader passes when 4 Re(sum s[m] s*[m-1]) >= 3 sum |s[m]|^2
  localparam int unsigned COHERENCE_SHIFT = 2;
  localparam int unsigned COHERENCE_NUM = 3;

  localparam logic [PICKS-1:0] PickFirst = 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TAPER_W-1:0] taper_t;
  typedef logic signed [SUB_W-1:0] sub_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;
  typedef logic signed [SHORT_W-1:0] short_t;
  typedef logic signed [CONJ_W-1:0] conj_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic signed [SLOT_W-1:0] slot_t;
  typedef logic signed [PHASOR_W-1:0] phasor_t;
  typedef logic signed [DOT_W-1:0] dot_t;
  typedef logic signed [TEST_W-1:0] test_t;

  // normalization shift of a sum: its folded bit length above NORM_W - 2,
  // and never below FLOOR
  function automatic shift_t norm_shift(input logic [WHOLE_W-1:0] folded);
    int unsigned length;
    length = NORM_W - 2 + FLOOR;
    for (int unsigned b = 0; b < WHOLE_W; b++) begin
      if (folded[b] && b + 1 > length) begin
        length = b + 1;
      end
    end
    return shift_t'(length - (NORM_W - 2));
  endfunction

  // ===========================================================================
  // Sample times reference
  // ===========================================================================

  prod_t [LANES-1:0] prod_re_q;
  prod_t [LANES-1:0] prod_im_q;
  prod_t [LANES-1:0] late_re_q;
  prod_t [LANES-1:0] late_im_q;

  // the late products are kept apart, zero outside the late span
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_re_q <= '0;
      prod_im_q <= '0;
      late_re_q <= '0;
      late_im_q <= '0;
    end else begin
      for (int unsigned l = 0; l < LANES; l++) begin
        prod_t product_re;
        prod_t product_im;
        product_re = prod_t'(sample_i[l]) * prod_t'(signed'(ref_re_i[l]));
        product_im = prod_t'(sample_i[l]) * prod_t'(signed'(ref_im_i[l]));
        prod_re_q[l] <= product_re;
        prod_im_q[l] <= product_im;
        late_re_q[l] <= (late_i[l] && !clear_i) ? product_re : prod_t'(0);
        late_im_q[l] <= (late_i[l] && !clear_i) ? product_im : prod_t'(0);
      end
    end
  end

  // ===========================================================================
  // Tapered sub-window sums
  // ===========================================================================

  sub_t   [SUBS-1:0] acc_re_q;
  sub_t   [SUBS-1:0] acc_im_q;
  sub_t   [SUBS-1:0] acc_re_d;
  sub_t   [SUBS-1:0] acc_im_d;
  whole_t            whole_re_q;
  whole_t            whole_im_q;
  whole_t            whole_re_d;
  whole_t            whole_im_d;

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
  // Block normalization for the CORDICs
  // ===========================================================================

  shift_t               whole_shift_q;
  shift_t               last_shift_q;
  logic   [  PICKS-1:0] whole_pick_re_q;
  logic   [  PICKS-1:0] whole_pick_im_q;
  logic   [  PICKS-1:0] last_pick_re_q;
  logic   [  PICKS-1:0] last_pick_im_q;
  logic   [WHOLE_W-1:0] whole_folded;
  logic   [  SUB_W-1:0] last_folded;
  shift_t               whole_shift_d;
  shift_t               last_shift_d;

  assign whole_folded  = (unsigned'(whole_re_q) ^ {WHOLE_W{whole_re_q[WHOLE_W-1]}})
                         | (unsigned'(whole_im_q) ^ {WHOLE_W{whole_im_q[WHOLE_W-1]}});
  assign last_folded   = (unsigned'(acc_re_q[SUBS-1]) ^ {SUB_W{acc_re_q[SUBS-1][SUB_W-1]}})
                         | (unsigned'(acc_im_q[SUBS-1]) ^ {SUB_W{acc_im_q[SUBS-1][SUB_W-1]}});
  assign whole_shift_d = norm_shift(whole_folded);
  assign last_shift_d = norm_shift(WHOLE_W'(last_folded));

  // The shift follows the sums one beat late, so on the cycle after the last
  // window beat it is that of the sums before that beat. One guard bit and the
  // floor keep the last beat's increment inside the narrow word. The shift is
  // also kept one-hot, once per part, so that the CORDIC's first stage sees an
  // AND-OR select rather than a decoded shifter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_shift_q   <= shift_t'(FLOOR);
      last_shift_q    <= shift_t'(FLOOR);
      whole_pick_re_q <= PickFirst;
      whole_pick_im_q <= PickFirst;
      last_pick_re_q  <= PickFirst;
      last_pick_im_q  <= PickFirst;
    end else begin
      whole_shift_q   <= whole_shift_d;
      last_shift_q    <= last_shift_d;
      whole_pick_re_q <= PickFirst << (whole_shift_d - shift_t'(FLOOR));
      whole_pick_im_q <= PickFirst << (whole_shift_d - shift_t'(FLOOR));
      last_pick_re_q  <= PickFirst << (last_shift_d - shift_t'(FLOOR));
      last_pick_im_q  <= PickFirst << (last_shift_d - shift_t'(FLOOR));
    end
  end

  always_comb begin
    logic [NORM_W-1:0] whole_re;
    logic [NORM_W-1:0] whole_im;
    logic [NORM_W-1:0] last_re;
    logic [NORM_W-1:0] last_im;
    whole_re = '0;
    whole_im = '0;
    last_re  = '0;
    last_im  = '0;
    for (int unsigned k = 0; k < PICKS; k++) begin
      whole_re |= {NORM_W{whole_pick_re_q[k]}} & unsigned'(norm_t'(whole_re_q >>> (FLOOR + k)));
      whole_im |= {NORM_W{whole_pick_im_q[k]}} & unsigned'(norm_t'(whole_im_q >>> (FLOOR + k)));
      last_re |= {NORM_W{last_pick_re_q[k]}} & unsigned'(norm_t'(acc_re_q[SUBS-1] >>> (FLOOR + k)));
      last_im |= {NORM_W{last_pick_im_q[k]}} & unsigned'(norm_t'(acc_im_q[SUBS-1] >>> (FLOOR + k)));
    end
    whole_re_o = signed'(whole_re);
    whole_im_o = signed'(whole_im);
    last_re_o  = signed'(last_re);
    last_im_o  = signed'(last_im);
  end

  assign whole_shift_o = whole_shift_q;
  assign last_shift_o  = last_shift_q;

  // ===========================================================================
  // Conjugate products of neighbouring sub-windows
  // ===========================================================================

  short_t [SUBS-1:0] short_re;
  short_t [SUBS-1:0] short_im;
  conj_t  [     7:0] conj_q;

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

  // ===========================================================================
  // Short phasors, one per preamble period
  // ===========================================================================

  slot_t [SLOTS-1:0] slot_re_q;
  slot_t [SLOTS-1:0] slot_im_q;
  slot_t [SLOTS-1:0] slot_re_d;
  slot_t [SLOTS-1:0] slot_im_d;
  logic  [SLOTS-1:0] closed_q;

  // period m is kept in slot m mod 4 until period m + 4 starts there
  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (fresh_i[s]) begin
        slot_re_d[s] = '0;
        slot_im_d[s] = '0;
      end else begin
        slot_re_d[s] = slot_re_q[s];
        slot_im_d[s] = slot_im_q[s];
      end
      for (int unsigned l = 0; l < LANES; l++) begin
        slot_re_d[s] = slot_re_d[s]
                       + slot_t'(taper_t'(prod_re_q[l]) * taper_t'(signed'({1'b0, period_weight_i[l][s]})));
        slot_im_d[s] = slot_im_d[s]
                       + slot_t'(taper_t'(prod_im_q[l]) * taper_t'(signed'({1'b0, period_weight_i[l][s]})));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_re_q <= '0;
      slot_im_q <= '0;
      closed_q  <= '0;
    end else if (clear_i) begin
      slot_re_q <= '0;
      slot_im_q <= '0;
      closed_q  <= '0;
    end else begin
      slot_re_q <= slot_re_d;
      slot_im_q <= slot_im_d;
      closed_q  <= closed_i;
    end
  end

  // ===========================================================================
  // Coherence test over consecutive short phasors
  // ===========================================================================

  phasor_t [SLOTS-1:0] phasor_re;
  phasor_t [SLOTS-1:0] phasor_im;
  dot_t    [UNITS-1:0] dot_q;
  dot_t    [UNITS-1:0] energy_q;
  test_t               test_q;
  test_t               test_d;
  logic                coherent_q;

  for (genvar s = 0; s < SLOTS; s++) begin : g_phasor
    assign phasor_re[s] = phasor_t'(slot_re_q[s] >>> PHASOR_SHIFT);
    assign phasor_im[s] = phasor_t'(slot_im_q[s] >>> PHASOR_SHIFT);
  end

  // Two periods can end in one beat, one even and one odd, so unit 0 takes
  // the even slots and unit 1 the odd ones, each with the slot before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dot_q    <= '0;
      energy_q <= '0;
    end else if (clear_i) begin
      dot_q    <= '0;
      energy_q <= '0;
    end else begin
      for (int unsigned u = 0; u < UNITS; u++) begin
        int unsigned now;
        int unsigned earlier;
        now     = closed_q[u] ? u : u + 2;
        earlier = (now + SLOTS - 1) % SLOTS;
        if (closed_q[u] || closed_q[u+2]) begin
          dot_q[u]    <= dot_t'(phasor_re[now]) * dot_t'(phasor_re[earlier])
                         + dot_t'(phasor_im[now]) * dot_t'(phasor_im[earlier]);
          energy_q[u] <= dot_t'(phasor_re[now]) * dot_t'(phasor_re[now])
                         + dot_t'(phasor_im[now]) * dot_t'(phasor_im[now]);
        end else begin
          dot_q[u]    <= '0;
          energy_q[u] <= '0;
        end
      end
    end
  end

  always_comb begin
    test_d = test_q;
    for (int unsigned u = 0; u < UNITS; u++) begin
      test_d = test_d + (test_t'(dot_q[u]) <<< COHERENCE_SHIFT)
               - test_t'(energy_q[u]) * test_t'(COHERENCE_NUM);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q     <= '0;
      coherent_q <= 1'b0;
    end else begin
      if (clear_i) begin
        test_q <= '0;
      end else begin
        test_q <= test_d;
      end
      if (take_i) begin
        coherent_q <= !test_d[TEST_W-1];
      end
    end
  end

  assign conj_o     = conj_q;
  assign coherent_o = coherent_q;

  // ===========================================================================
  // Outputs toward the period refinement
  // ===========================================================================

  logic signed [      SUB_W:0] early_re;
  logic signed [      SUB_W:0] early_im;
  logic signed [SUB_W-SHIFT:0] early_re_q;
  logic signed [SUB_W-SHIFT:0] early_im_q;

  assign early_re = (SUB_W + 1)'(acc_re_q[0]) + (SUB_W + 1)'(acc_re_q[1]);
  assign early_im = (SUB_W + 1)'(acc_im_q[0]) + (SUB_W + 1)'(acc_im_q[1]);

  // the first two sub-windows are complete long before the late span, so their
  // sum is registered to keep it off the refinement's products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_re_q <= '0;
      early_im_q <= '0;
    end else begin
      early_re_q <= (SUB_W - SHIFT + 1)'(early_re >>> SHIFT);
      early_im_q <= (SUB_W - SHIFT + 1)'(early_im >>> SHIFT);
    end
  end

  assign early_re_o = early_re_q;
  assign early_im_o = early_im_q;
  assign prod_re_o  = late_re_q;
  assign prod_im_o  = late_im_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(short_fits, SHORT_W * 2 <= CONJ_W)
  `URN_STATIC_ASSERT(shift_fits, WHOLE_W - NORM_W + 2 < 2 ** SHIFT_W)
  `URN_ASSERT_KNOWN(whole_known, whole_re_q)
  `URN_ASSERT(whole_re_fits,
              whole_t'(norm_t'(whole_re_q >>> whole_shift_q)) == (whole_re_q >>> whole_shift_q))
  `URN_ASSERT(whole_im_fits,
              whole_t'(norm_t'(whole_im_q >>> whole_shift_q)) == (whole_im_q >>> whole_shift_q))
  `URN_ASSERT(
    last_re_fits,
    sub_t'(norm_t'(acc_re_q[SUBS-1] >>> last_shift_q)) == (acc_re_q[SUBS-1] >>> last_shift_q))
  `URN_ASSERT(
    last_im_fits,
    sub_t'(norm_t'(acc_im_q[SUBS-1] >>> last_shift_q)) == (acc_im_q[SUBS-1] >>> last_shift_q))
  `URN_ASSERT(one_period_per_unit, !(closed_q[0] && closed_q[2]) && !(closed_q[1] && closed_q[3]))

endmodule
