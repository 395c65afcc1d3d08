// =============================================================================
// urn_pdet_half.sv
// Detector transition table of one half beat
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_half
  import urn_tdmr_pkg::*;
(
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  logic [ 3:0][PDET_WINDOWS-1:0][  PDET_BM_W-1:0] bm_i,
  input  logic [ 2:0]                                    steps_i,
  output logic [15:0][             3:0][PDET_HALF_W-1:0] metric_o,
  output logic [15:0][             3:0][            1:0] older_o
);

  typedef logic [PDET_HALF_W-1:0] half_t;

  // ===========================================================================
  // Pair sums of lanes 0 and 1 and of lanes 2 and 3 of the half
  // ===========================================================================

  logic [63:0][PDET_PAIR_W-1:0] pair_first;
  logic [63:0][PDET_PAIR_W-1:0] pair_second;

  always_comb begin
    for (int unsigned u = 0; u < 64; u++) begin
      pair_first[u]  = PDET_PAIR_W'(bm_i[1][u[4:0]]) + PDET_PAIR_W'(bm_i[0][u[5:1]]);
      pair_second[u] = PDET_PAIR_W'(bm_i[3][u[4:0]]) + PDET_PAIR_W'(bm_i[2][u[5:1]]);
    end
  end

  // ===========================================================================
  // Path metrics of every start context and four bits
  // ===========================================================================

  half_t [255:0] path;

  always_comb begin
    for (int unsigned x = 0; x < 256; x++) begin
      path[x] = PDET_HALF_W'(pair_first[x[7:2]]) + PDET_HALF_W'(pair_second[x[5:0]]);
    end
  end

  // ===========================================================================
  // Best path into each end state
  // ===========================================================================

  half_t [15:0][3:0]      metric_d;
  logic  [15:0][3:0][1:0] older_d;

  always_comb begin
    for (int unsigned h = 0; h < 16; h++) begin
      for (int unsigned e = 0; e < 4; e++) begin
        half_t [3:0]      full;
        logic  [2:0][3:0] later;
        logic  [1:0]      full_best;
        half_t            three_zero;
        half_t            three_one;
        logic             three_best;

        // four steps, older bits free
        for (int unsigned j = 0; j < 4; j++) begin
          full[j] = path[{h[3:0], j[1:0], e[1:0]}];
        end
        later = '0;
        for (int unsigned i = 0; i < 3; i++) begin
          for (int unsigned j = i + 1; j < 4; j++) begin
            later[i][j] = full[j] < full[i];
          end
        end
        full_best = pdet_winner(later);

        // three steps, newest older bit from the context
        three_zero = path[{h[3:0], 1'b0, e[1:0], 1'b0}];
        three_one  = path[{h[3:0], 1'b1, e[1:0], 1'b0}];
        three_best = three_one < three_zero;

        case (steps_i)
          3'd0: begin
            metric_d[h][e] = '0;
            older_d[h][e]  = h[3:2];
          end
          3'd1: begin
            metric_d[h][e] = path[{h[3:0], e[0], 3'b000}];
            older_d[h][e]  = h[2:1];
          end
          3'd2: begin
            metric_d[h][e] = path[{h[3:0], e[1:0], 2'b00}];
            older_d[h][e]  = h[1:0];
          end
          3'd3: begin
            metric_d[h][e] = three_best ? three_one : three_zero;
            older_d[h][e]  = {h[0], three_best};
          end
          default: begin
            metric_d[h][e] = full[full_best];
            older_d[h][e]  = full_best;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_o <= '0;
      older_o  <= '0;
    end else begin
      metric_o <= metric_d;
      older_o  <= older_d;
    end
  end

  `URN_ASSERT(pdet_half_steps, steps_i <= 3'd4)

endmodule
