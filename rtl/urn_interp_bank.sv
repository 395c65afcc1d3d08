// =============================================================================
// urn_interp_bank.sv
// Farrow sub-filters at every base position of a window
// =============================================================================

module urn_interp_bank
  import urn_tdmr_pkg::*;
  import urn_farrow_coef_pkg::*;
(
  input  logic                                                 clk_i,
  input  fe_sample_t [     WIN_LEN-1:0]                        win_i,
  output farrow_v_t  [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] v_o
);

  `include "urn_assert.svh"

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned PAIR_W = FE_W + 1;
  localparam int unsigned ACC_W = PAIR_W + FARROW_COEF_W + 1;
  localparam int unsigned V_SHIFT = FARROW_COEF_FRAC - FARROW_V_FRAC;
  localparam int unsigned V_ROUND = 1 << (V_SHIFT - 1);
  localparam int NBASES = int'(FARROW_BASES);
  localparam int NPAIRS = int'(FARROW_PAIRS);
  localparam int NORDER = int'(FARROW_ORDER);
  localparam int NDIGITS = int'(FARROW_DIGITS);

  // window sample of base position 0
  localparam int BASE_SAMPLE = FARROW_BASE_FIRST - WIN_FIRST;

  // ===========================================================================
  // Pair sums and differences
  // ===========================================================================

  typedef logic signed [PAIR_W-1:0] pair_t;

  pair_t [FARROW_BASES-1:0][FARROW_PAIRS-1:0] pair_sum_d;
  pair_t [FARROW_BASES-1:0][FARROW_PAIRS-1:0] pair_diff_d;
  pair_t [FARROW_BASES-1:0][FARROW_PAIRS-1:0] pair_sum;
  pair_t [FARROW_BASES-1:0][FARROW_PAIRS-1:0] pair_diff;

  always_comb begin
    for (int base = 0; base < NBASES; base++) begin
      for (int q = 0; q < NPAIRS; q++) begin
        pair_sum_d[base][q]  = pair_t'(win_i[BASE_SAMPLE+base+1+q])
                             + pair_t'(win_i[BASE_SAMPLE+base-q]);
        pair_diff_d[base][q] = pair_t'(win_i[BASE_SAMPLE+base+1+q])
                             - pair_t'(win_i[BASE_SAMPLE+base-q]);
      end
    end
  end

  // The pairs are registered in place of the window, so the window read and
  // the pair adds share one cycle and the digits start from a register.
  always_ff @(posedge clk_i) begin
    pair_sum  <= pair_sum_d;
    pair_diff <= pair_diff_d;
  end

  // ===========================================================================
  // Constant products as signed digits, reduced to carry-save form
  // ===========================================================================

  // Sub-filters 0 and 2 are symmetric about the base interval and take the pair
  // sums, 1 and 3 are antisymmetric and take the differences. Every digit is
  // one word, a negative digit entering as its complement, and the +1 of each
  // complement joins the rounding constant. The words are reduced by 3:2
  // compressors modulo 2^ACC_W to a sum and a carry word, which are registered
  // and added in the next cycle, so this cycle holds no carry-propagate add.
  localparam int MAX_WORDS = NPAIRS * NDIGITS + 1;
  localparam int LEVELS = 10;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } redundant_t;

  redundant_t [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] part_d;
  redundant_t [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] part_q;

  always_comb begin
    for (int base = 0; base < NBASES; base++) begin
      for (int k = 0; k <= NORDER; k++) begin
        acc_t [MAX_WORDS-1:0] word;
        acc_t [MAX_WORDS-1:0] next;
        acc_t                 term;
        int                   count;
        int                   groups;
        int                   complements;

        // rounding constant and the +1 of every complement first, then one
        // word per digit
        word        = '0;
        count       = 1;
        complements = 0;
        for (int q = 0; q < NPAIRS; q++) begin
          term = (k % 2 == 0) ? acc_t'(pair_sum[base][q]) : acc_t'(pair_diff[base][q]);
          for (int digit = 0; digit < NDIGITS; digit++) begin
            if (FARROW_SIGN[k][q][digit] > 0) begin
              word[count] = term <<< FARROW_SHIFT[k][q][digit];
              count++;
            end else if (FARROW_SIGN[k][q][digit] < 0) begin
              word[count] = ~(term <<< FARROW_SHIFT[k][q][digit]);
              count++;
              complements++;
            end
          end
        end
        word[0] = acc_t'(int'(V_ROUND) + complements);

        // 3:2 levels until two words are left
        for (int level = 0; level < LEVELS; level++) begin
          groups = count / 3;
          next   = word;
          if (count > 2) begin
            for (int g = 0; g < groups; g++) begin
              next[2*g] = word[3*g] ^ word[3*g+1] ^ word[3*g+2];
              next[2*g+1] = ((word[3*g] & word[3*g+1]) | (word[3*g] & word[3*g+2])
                          | (word[3*g+1] & word[3*g+2])) <<< 1;
            end
            for (int rest = 0; rest < count - 3 * groups; rest++) begin
              next[2*groups+rest] = word[3*groups+rest];
            end
            for (int spare = 2 * groups + count - 3 * groups; spare < MAX_WORDS; spare++) begin
              next[spare] = '0;
            end
            count = 2 * groups + count - 3 * groups;
          end
          word = next;
        end

        part_d[base][k].sum   = word[0];
        part_d[base][k].carry = word[1];
      end
    end
  end

  // partial sums are data only and need no reset
  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // ===========================================================================
  // Sum of the two words, rounded to five fraction bits
  // ===========================================================================

  acc_t [FARROW_BASES-1:0][FARROW_SUBFILTERS-1:0] acc;

  always_comb begin
    for (int base = 0; base < NBASES; base++) begin
      for (int k = 0; k <= NORDER; k++) begin
        acc[base][k] = part_q[base][k].sum + part_q[base][k].carry;
        v_o[base][k] = farrow_v_t'(acc[base][k] >>> V_SHIFT);
      end
    end
  end

  // ===========================================================================
  // Elaboration checks
  // ===========================================================================

  function automatic bit digits_match_coef();
    for (int k = 0; k <= NORDER; k++) begin
      for (int q = 0; q < NPAIRS; q++) begin
        int value = 0;
        for (int digit = 0; digit < NDIGITS; digit++) begin
          value += FARROW_SIGN[k][q][digit] * (1 << FARROW_SHIFT[k][q][digit]);
        end
        if (value != FARROW_COEF[k][q]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `URN_STATIC_ASSERT(digits_sum_to_coef, digits_match_coef())

  function automatic int levels_needed(input int words);
    int count;
    int levels;
    count  = words;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  `URN_STATIC_ASSERT(levels_reach_two, levels_needed(MAX_WORDS) <= LEVELS)

  `URN_STATIC_ASSERT(subfilters_match, FARROW_SUBFILTERS == FARROW_ORDER + 1)

  `URN_STATIC_ASSERT(
    window_covers_bases,
    (BASE_SAMPLE - NPAIRS + 1 >= 0) && (BASE_SAMPLE + NBASES - 1 + NPAIRS <= int'(WIN_LEN) - 1))

endmodule
