// =============================================================================
// urn_interp_lane.sv
// Lane select and Estrin cubic of one reader lane
// =============================================================================

module urn_interp_lane
  import urn_tdmr_pkg::*;
(
  input  logic                                                     clk_i,
  input  logic                                                     rst_ni,
  input  logic                                                     valid_i,
  input  pos_t                                                     pos_i,
  input  frac_t                                                    comp_i,
  input  farrow_v_t      [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] v_i,
  output interp_sample_t                                           sample_o
);

  `include "urn_assert.svh"

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned P_W = POS_W + 1;
  localparam int unsigned BASE_W = P_W - POS_FRAC_W;
  localparam int unsigned V_W = FARROW_V_W;
  localparam int unsigned MU_W = POS_FRAC_W;
  localparam int unsigned M2_W = MU_W - 1;
  localparam int unsigned PROD_W = V_W + MU_W + 2;
  localparam int unsigned Y_W = V_W + MU_W + 2;
  localparam int unsigned OUT_FRAC = 2;
  localparam int unsigned Y_SHIFT = MU_W + FARROW_V_FRAC - OUT_FRAC;
  localparam int OUT_MAX = (1 <<< (INTERP_W - 1)) - 1;
  localparam int OUT_MIN = -(1 <<< (INTERP_W - 1));
  localparam int BASE_MIN = FARROW_BASE_FIRST;
  localparam int BASE_MAX = FARROW_BASE_FIRST + int'(FARROW_BASES) - 1;
  localparam int NBASES = int'(FARROW_BASES);
  localparam int NSUBFILTERS = int'(FARROW_SUBFILTERS);

  typedef logic signed [MU_W-1:0] m_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [Y_W-1:0] y_t;

  // ===========================================================================
  // Stage 1: position, base select, centred fraction
  // ===========================================================================

  logic signed [              P_W-1:0] position;
  logic signed [           BASE_W-1:0] base;
  logic        [     FARROW_BASES-1:0] base_hit;
  farrow_v_t   [FARROW_SUBFILTERS-1:0] v_sel;
  m_t                                  m_d;

  always_comb begin
    position = P_W'(pos_i) + P_W'($signed({1'b0, comp_i}));
    base     = $signed(position[P_W-1:POS_FRAC_W]);

    // one-hot base select, positions outside the window take the nearest base
    for (int index = 0; index < NBASES; index++) begin
      base_hit[index] = base == BASE_W'(BASE_MIN + index);
    end
    base_hit[0]        = base_hit[0] | (base < BASE_W'(BASE_MIN));
    base_hit[NBASES-1] = base_hit[NBASES-1] | (base > BASE_W'(BASE_MAX));

    v_sel = '0;
    for (int index = 0; index < NBASES; index++) begin
      if (base_hit[index]) begin
        for (int k = 0; k < NSUBFILTERS; k++) begin
          v_sel[k] = v_sel[k] | v_i[index][k];
        end
      end
    end

    m_d = $signed({~position[MU_W-1], position[MU_W-2:0]});
  end

  farrow_v_t [FARROW_SUBFILTERS-1:0] v_q;
  logic                              valid_q;

  // One copy of m for each product of stage 2, kept apart so that synthesis
  // does not merge them back into one register that drives all three rows.
  (* keep *)m_t m_a_q;
  (* keep *)m_t m_b_q;
  (* keep *)m_t m_sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_q     <= '0;
      m_a_q   <= '0;
      m_b_q   <= '0;
      m_sq_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      v_q     <= v_sel;
      m_a_q   <= m_d;
      m_b_q   <= m_d;
      m_sq_q  <= m_d;
      valid_q <= valid_i;
    end
  end

  // ===========================================================================
  // Carry-save helpers
  // ===========================================================================

  localparam int unsigned ROUND_MU = 1 << (MU_W - 1);
  localparam int unsigned Y_ROUND = 1 << (Y_SHIFT - 1);
  localparam int unsigned ROWS_M = MU_W;
  localparam int unsigned ROWS_M2 = M2_W;
  localparam int unsigned AB_WORDS = ROWS_M + 2;
  localparam int unsigned Y_WORDS = 2;

  typedef logic [PROD_W-1:0] word_t;
  typedef word_t [AB_WORDS-1:0] words_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  // v x 4096 + v' x m + 2048 as rows of m, the sign row complemented
  function automatic words_t linear(input farrow_v_t base_i, input farrow_v_t slope_i,
                                    input m_t m_i);
    words_t word;
    word_t  slope;
    slope = word_t'(slope_i);
    for (int unsigned i = 0; i < ROWS_M - 1; i++) begin
      word[i] = m_i[i] ? slope << i : '0;
    end
    word[ROWS_M-1] = m_i[MU_W-1] ? ~(slope << (MU_W - 1)) : '0;
    word[ROWS_M]   = word_t'(base_i) << MU_W;
    word[ROWS_M+1] = word_t'(ROUND_MU) | word_t'(m_i[MU_W-1]);
    return word;
  endfunction

  // ===========================================================================
  // Stage 2: a = v0 + v1 m, b = v2 + v3 m in carry-save form, m2 = m m
  // ===========================================================================

  words_t       a_rows;
  words_t       b_rows;
  word_t  [1:0] a_pair;
  word_t  [1:0] b_pair;
  pair_t        a_d;
  pair_t        b_d;
  prod_t        m2_full;

  always_comb begin
    a_rows  = linear(v_q[0], v_q[1], m_a_q);
    b_rows  = linear(v_q[2], v_q[3], m_b_q);
    m2_full = prod_t'(m_sq_q) * prod_t'(m_sq_q) + prod_t'(ROUND_MU);
  end

  urn_csa_tree #(
    .WIDTH(PROD_W),
    .WORDS(AB_WORDS),
    .KEEP (2)
  ) u_tree_a (
    .words_i(a_rows),
    .words_o(a_pair)
  );

  urn_csa_tree #(
    .WIDTH(PROD_W),
    .WORDS(AB_WORDS),
    .KEEP (2)
  ) u_tree_b (
    .words_i(b_rows),
    .words_o(b_pair)
  );

  assign a_d.sum   = a_pair[0];
  assign a_d.carry = a_pair[1];
  assign b_d.sum   = b_pair[0];
  assign b_d.carry = b_pair[1];

  pair_t            a_q;
  pair_t            b_q;
  logic  [M2_W-1:0] m2_q;
  logic             valid2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q      <= '0;
      b_q      <= '0;
      m2_q     <= '0;
      valid2_q <= 1'b0;
    end else begin
      a_q      <= a_d;
      b_q      <= b_d;
      m2_q     <= M2_W'($unsigned(m2_full >>> MU_W));
      valid2_q <= valid_q;
    end
  end

  // ===========================================================================
  // Stage 3: a and b resolved and rounded, rows of m2 b reduced to two words
  // ===========================================================================

  prod_t                   a_full;
  prod_t                   b_full;
  farrow_v_t               a_round;
  farrow_v_t               b_round;
  word_t     [ROWS_M2-1:0] y_rows;
  word_t     [Y_WORDS-1:0] y_part;

  always_comb begin
    a_full  = prod_t'(a_q.sum + a_q.carry);
    b_full  = prod_t'(b_q.sum + b_q.carry);
    a_round = farrow_v_t'(a_full >>> MU_W);
    b_round = farrow_v_t'(b_full >>> MU_W);

    // m2 is unsigned, so every row is a plain multiple of b
    for (int unsigned i = 0; i < ROWS_M2; i++) begin
      y_rows[i] = m2_q[i] ? word_t'(b_round) << i : '0;
    end
  end

  urn_csa_tree #(
    .WIDTH(PROD_W),
    .WORDS(ROWS_M2),
    .KEEP (Y_WORDS)
  ) u_tree_y (
    .words_i(y_rows),
    .words_o(y_part)
  );

  farrow_v_t               a3_q;
  word_t     [Y_WORDS-1:0] y_part_q;
  logic                    valid3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a3_q     <= '0;
      y_part_q <= '0;
      valid3_q <= 1'b0;
    end else begin
      a3_q     <= a_round;
      y_part_q <= y_part;
      valid3_q <= valid2_q;
    end
  end

  // ===========================================================================
  // Stage 4: y = a + m2 b, rounded to two fraction bits and saturated
  // ===========================================================================

  word_t [Y_WORDS+1:0] y_words;
  word_t [        1:0] y_pair;
  y_t                  y_full;
  y_t                  y_round;
  logic                y_fits;

  always_comb begin
    y_words[Y_WORDS-1:0] = y_part_q;
    y_words[Y_WORDS]     = word_t'(a3_q) << MU_W;
    y_words[Y_WORDS+1]   = word_t'(Y_ROUND);
  end

  urn_csa_tree #(
    .WIDTH(PROD_W),
    .WORDS(Y_WORDS + 2),
    .KEEP (2)
  ) u_tree_out (
    .words_i(y_words),
    .words_o(y_pair)
  );

  // the rounded value fits the output when its bits above the output's sign
  // all equal that sign, which needs no compare
  always_comb begin
    y_full  = y_t'(y_pair[0] + y_pair[1]);
    y_round = y_full >>> Y_SHIFT;
    y_fits  = (y_full[Y_W-1:Y_SHIFT+INTERP_W-1] == '0) || (y_full[Y_W-1:Y_SHIFT+INTERP_W-1] == '1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_o <= '0;
    end else if (!valid3_q) begin
      sample_o <= '0;
    end else if (y_fits) begin
      sample_o <= interp_sample_t'(y_round);
    end else if (y_full[Y_W-1]) begin
      sample_o <= interp_sample_t'(OUT_MIN);
    end else begin
      sample_o <= interp_sample_t'(OUT_MAX);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the window covers every position timing recovery can hand over
  `URN_ASSERT_IMPLY(base_in_window, valid_i,
                    (base >= BASE_W'(BASE_MIN)) && (base <= BASE_W'(BASE_MAX)))

  `URN_COVER(lowest_base, valid_i && (base == BASE_W'(BASE_MIN)))
  `URN_COVER(highest_base, valid_i && (base == BASE_W'(BASE_MAX)))
  `URN_COVER(output_saturates, valid3_q && ((y_round > y_t'(OUT_MAX)) || (y_round < y_t'(OUT_MIN))))

  `URN_ASSERT_IMPLY(m2_in_range, valid2_q, m2_q <= (M2_W'(1'b1) << (MU_W - 2)))

endmodule
