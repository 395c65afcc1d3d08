// =============================================================================
// urn_pdet_block.sv
// Detector block table from the two half beats
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_block
  import urn_tdmr_pkg::*;
(
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic [15:0][             3:0][PDET_HALF_W-1:0] first_metric_i,
  input  logic [15:0][             3:0][            1:0] first_older_i,
  input  logic [15:0][             3:0][PDET_HALF_W-1:0] second_metric_i,
  input  logic [15:0][             3:0][            1:0] second_older_i,
  input  logic [ 2:0]                                    first_steps_i,
  input  logic [ 2:0]                                    second_steps_i,
  output logic [63:0][PDET_BLOCK_W-1:0]                  metric_o,
  output logic [63:0][             1:0]                  older_o,
  output logic [63:0][       LANES-1:0]                  bits_o
);

  typedef logic [PDET_BLOCK_W-1:0] block_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // end state reachable from a context within one half
  function automatic logic reachable(input logic [2:0] steps, input logic [1:0] from_state,
                                     input logic [1:0] to_state);
    case (steps)
      3'd0:    return to_state == from_state;
      3'd1:    return to_state[1] == from_state[0];
      default: return 1'b1;
    endcase
  endfunction

  // new bits of a half from its end context, oldest on the lowest lane
  function automatic logic [3:0] half_bits(input logic [2:0] steps, input logic [3:0] context_bits);
    case (steps)
      3'd0:    return 4'b0000;
      3'd1:    return {3'b000, context_bits[0]};
      3'd2:    return {2'b00, context_bits[0], context_bits[1]};
      3'd3:    return {1'b0, context_bits[0], context_bits[1], context_bits[2]};
      default: return {context_bits[0], context_bits[1], context_bits[2], context_bits[3]};
    endcase
  endfunction

  // Sign of (a - b + c - d) from one carry-save level of the four values, so
  // the compare needs no sum ahead of it. The two inverted operands take their
  // +1 as the free carry-in bits.
  typedef logic [PDET_BLOCK_W:0] diff_t;

  function automatic logic negative(input diff_t a, input diff_t b, input diff_t c, input diff_t d);
    diff_t first_sum;
    diff_t first_carry;
    diff_t second_sum;
    diff_t second_carry;
    diff_t total;
    first_sum = a ^ ~b ^ c;
    first_carry = (((a & ~b) | (a & c) | (~b & c)) << 1) | diff_t'(1);
    second_sum = first_sum ^ first_carry ^ ~d;
    second_carry = (((first_sum & first_carry) | (first_sum & ~d) | (first_carry & ~d)) << 1)
                 | diff_t'(1);
    total = second_sum + second_carry;
    return total[PDET_BLOCK_W];
  endfunction

  // ===========================================================================
  // Best middle state for every start context and end state
  // ===========================================================================

  block_t [63:0]            metric_d;
  logic   [63:0][      1:0] older_d;
  logic   [63:0][LANES-1:0] bits_d;

  always_comb begin
    for (int unsigned h = 0; h < 16; h++) begin
      for (int unsigned e = 0; e < 4; e++) begin
        diff_t  [3:0]            first;
        diff_t  [3:0]            second;
        block_t [3:0]            sum;
        logic   [3:0]            valid;
        logic   [3:0][      1:0] end_older;
        logic   [3:0][LANES-1:0] bits;
        logic   [2:0][      3:0] later;
        logic   [3:0]            win;

        // candidates through middle state m
        for (int unsigned m = 0; m < 4; m++) begin
          logic [3:0] middle;
          middle = {first_older_i[h][m], m[1:0]};
          first[m] = diff_t'(first_metric_i[h][m]);
          second[m] = diff_t'(second_metric_i[middle][e]);
          sum[m] = PDET_BLOCK_W'(first_metric_i[h][m]) + PDET_BLOCK_W'(second_metric_i[middle][e]);
          end_older[m] = second_older_i[middle][e];
          bits[m] = {
            half_bits(second_steps_i, {second_older_i[middle][e], e[1:0]}),
            half_bits(first_steps_i, {first_older_i[h][m], m[1:0]})
          };
          valid[m] = reachable(first_steps_i, h[1:0], m[1:0]) &&
            reachable(second_steps_i, m[1:0], e[1:0]);
        end

        // pairwise signs of the metric differences, lowest index on ties
        later = '0;
        for (int unsigned i = 0; i < 3; i++) begin
          for (int unsigned j = i + 1; j < 4; j++) begin
            later[i][j] = valid[j] &&
              (!valid[i] || negative(first[j], first[i], second[j], second[i]));
          end
        end

        // one-hot form of pdet_winner, so that the selects are AND-OR
        win[1] = later[0][1] && !later[1][2] && !later[1][3];
        win[2] = later[0][2] && later[1][2] && !later[2][3];
        win[3] = later[0][3] && later[1][3] && later[2][3];
        win[0] = !(win[1] || win[2] || win[3]);

        metric_d[4*h+e] = '0;
        older_d[4*h+e]  = '0;
        bits_d[4*h+e]   = '0;
        for (int unsigned m = 0; m < 4; m++) begin
          if (win[m]) begin
            metric_d[4*h+e] = metric_d[4*h+e] | sum[m];
            older_d[4*h+e]  = older_d[4*h+e] | end_older[m];
            bits_d[4*h+e]   = bits_d[4*h+e] | bits[m];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_o <= '0;
      older_o  <= '0;
      bits_o   <= '0;
    end else begin
      metric_o <= metric_d;
      older_o  <= older_d;
      bits_o   <= bits_d;
    end
  end

  `URN_ASSERT(pdet_block_steps, (first_steps_i <= 3'd4) && (second_steps_i <= 3'd4))
  `URN_ASSERT(pdet_block_halves, (second_steps_i == 3'd0) || (first_steps_i == 3'd4))

endmodule
