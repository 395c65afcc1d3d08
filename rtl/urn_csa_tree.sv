// =============================================================================
// urn_csa_tree.sv
// Carry-save reduction of words by 3:2 compressors
// =============================================================================

`include "urn_assert.svh"

module urn_csa_tree #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned WORDS = 3,
  parameter int unsigned KEEP  = 2
) (
  input  logic [WORDS-1:0][WIDTH-1:0] words_i,
  output logic [ KEEP-1:0][WIDTH-1:0] words_o
);

  // ===========================================================================
  // Levels
  // ===========================================================================

  // The level count is evaluated at elaboration only, so its lines are kept
  // out of line coverage.
  /* verilator coverage_off */
  function automatic int unsigned levels_needed(input int unsigned words, input int unsigned keep);
    int unsigned count;
    int unsigned levels;
    count  = words;
    levels = 0;
    while (count > keep) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction
  /* verilator coverage_on */

  localparam int unsigned LEVELS = levels_needed(WORDS, KEEP);

  typedef logic [WIDTH-1:0] word_t;
  typedef word_t [WORDS-1:0] words_t;

  // ===========================================================================
  // 3:2 levels modulo 2^WIDTH
  // ===========================================================================

  always_comb begin
    words_t      word;
    words_t      next;
    int unsigned count;
    int unsigned groups;
    word  = words_i;
    count = WORDS;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      groups = count / 3;
      next   = '0;
      for (int unsigned g = 0; g < groups; g++) begin
        next[2*g] = word[3*g] ^ word[3*g+1] ^ word[3*g+2];
        next[2*g+1] = ((word[3*g] & word[3*g+1]) | (word[3*g] & word[3*g+2])
                    | (word[3*g+1] & word[3*g+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count - 3 * groups; rest++) begin
        next[2*groups+rest] = word[3*groups+rest];
      end
      count = 2 * groups + count - 3 * groups;
      word  = next;
    end
    words_o = word[KEEP-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `URN_STATIC_ASSERT(csa_tree_keep, (KEEP >= 2) && (WORDS >= KEEP))

endmodule
