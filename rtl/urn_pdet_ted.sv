// =============================================================================
// urn_pdet_ted.sv
// Mueller-Muller outputs on the detector's survivors
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_ted
  import urn_tdmr_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  comb_sample_t [      LANES-1:0]            sample_i,
  input  tap_t         [TARGET_TAPS-1:0]            taps_i,
  input  cnt_t                                      product_n_i,
  input  cnt_t                                      out_n_i,
  input  logic         [            3:0][LANES+3:0] path_i,
  input  logic         [            1:0]            best_i,
  output ted_t         [      LANES-1:0]            ted_o
);

  localparam int unsigned States = 4;
  localparam int unsigned Taps = TARGET_TAPS;
  localparam int unsigned ProdW = COMB_W + TAP_W;
  localparam int unsigned Words = 2 * Taps + 1;
  localparam int unsigned WindowW = 5;

  typedef logic signed [ProdW-1:0] prod_t;
  typedef logic [TED_W-1:0] word_t;
  typedef word_t [Words-1:0] words_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // y r' - y' r from the tap products and the decision bits of both windows.
  // A complemented product takes its +1 in the last word.
  function automatic words_t signed_sum(
    input prod_t [Taps-1:0] lead_i, input logic [WindowW-1:0] lead_window_i,
    input prod_t [Taps-1:0] lag_i, input logic [WindowW-1:0] lag_window_i);
    words_t      word;
    int unsigned ones;
    ones = 0;
    for (int unsigned j = 0; j < Taps; j++) begin
      word[j] = word_t'(lead_i[j]) ^ {TED_W{!lead_window_i[j]}};
      ones += 32'(!lead_window_i[j]);
      word[Taps+j] = word_t'(lag_i[j]) ^ {TED_W{lag_window_i[j]}};
      ones += 32'(lag_window_i[j]);
    end
    word[Words-1] = word_t'(ones);
    return word;
  endfunction

  // ===========================================================================
  // Stage 4: products of samples and taps
  // ===========================================================================

  comb_sample_t                       last_sample_q;
  tap_t         [ Taps-1:0]           last_taps_q;
  prod_t        [LANES-1:0][Taps-1:0] product_q;
  prod_t        [ Taps-1:0]           last_product_q;
  prod_t        [ Taps-1:0]           first_product_q;

  // The latest beat with lanes lends lane 0 its predecessor, the sample with
  // this beat's taps and its own taps with this beat's first sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sample_q   <= '0;
      last_taps_q     <= '0;
      product_q       <= '0;
      last_product_q  <= '0;
      first_product_q <= '0;
    end else begin
      for (int unsigned j = 0; j < Taps; j++) begin
        for (int unsigned k = 0; k < LANES; k++) begin
          product_q[k][j] <= prod_t'(sample_i[k]) * prod_t'(taps_i[j]);
        end
        last_product_q[j]  <= prod_t'(last_sample_q) * prod_t'(taps_i[j]);
        first_product_q[j] <= prod_t'(sample_i[0]) * prod_t'(last_taps_q[j]);
      end
      if (product_n_i != '0) begin
        last_sample_q <= sample_i[LANE_IDX_W'(product_n_i - cnt_t'(1))];
        last_taps_q   <= taps_i;
      end
    end
  end

  // ===========================================================================
  // Stage 5: sum of every survivor, selected with the best state
  // ===========================================================================

  logic   [WindowW-1:0]                 last_window_q;
  logic   [WindowW-1:0]                 last_window_d;
  words_t [ States-1:0][LANES-1:0]      words;
  word_t  [ States-1:0][LANES-1:0][1:0] reduced;
  pair_t  [ States-1:0][LANES-1:0]      part;
  ted_t   [  LANES-1:0]                 ted_d;

  // words of every survivor and lane
  always_comb begin
    for (int unsigned s = 0; s < States; s++) begin
      for (int unsigned k = 0; k < LANES; k++) begin
        logic [WindowW-1:0] window;
        logic [WindowW-1:0] prior;
        prior = '0;
        for (int unsigned j = 0; j < WindowW; j++) begin
          window[j] = path_i[s][k+4-j];
        end
        if (k == 0) begin
          words[s][k] = signed_sum(first_product_q, last_window_q, last_product_q, window);
        end else begin
          for (int unsigned j = 0; j < WindowW; j++) begin
            prior[j] = path_i[s][k+3-j];
          end
          words[s][k] = signed_sum(product_q[k], prior, product_q[k-1], window);
        end
      end
    end
  end

  // each reduced to a sum and a carry word modulo 2^TED_W
  for (genvar s = 0; s < States; s++) begin : g_state
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      urn_csa_tree #(
        .WIDTH(TED_W),
        .WORDS(Words),
        .KEEP (2)
      ) u_tree (
        .words_i(words[s][k]),
        .words_o(reduced[s][k])
      );

      assign part[s][k].sum   = reduced[s][k][0];
      assign part[s][k].carry = reduced[s][k][1];
    end
  end

  always_comb begin
    pair_t chosen;

    for (int unsigned k = 0; k < LANES; k++) begin
      chosen   = part[best_i][k];
      ted_d[k] = '0;
      if (cnt_t'(k) < out_n_i) begin
        ted_d[k] = ted_t'(chosen.sum + chosen.carry);
      end
    end

    // window of the last lane on the best path
    last_window_d = last_window_q;
    for (int unsigned k = 0; k < LANES; k++) begin
      if (cnt_t'(k + 1) == out_n_i) begin
        for (int unsigned j = 0; j < WindowW; j++) begin
          last_window_d[j] = path_i[best_i][k+4-j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_window_q <= '0;
      ted_o         <= '0;
    end else begin
      last_window_q <= last_window_d;
      ted_o         <= ted_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(pdet_ted_words, Words == 11)
  `URN_ASSERT(pdet_ted_n_range, (product_n_i <= cnt_t'(LANES)) && (out_n_i <= cnt_t'(LANES)))
  `URN_ASSERT_KNOWN(pdet_ted_known, ted_o)

endmodule
