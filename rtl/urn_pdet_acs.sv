// =============================================================================
// urn_pdet_acs.sv
// Detector add-compare-select, path memory and decisions
// =============================================================================

`include "urn_assert.svh"

module urn_pdet_acs
  import urn_tdmr_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic [     63:0][PDET_BLOCK_W-1:0] block_i,
  input  logic [     63:0][             1:0] older_i,
  input  logic [     63:0][       LANES-1:0] bits_i,
  input  cnt_t                               next_n_i,
  input  logic                               next_sos_i,
  output logic [      3:0][       LANES+3:0] path_o,
  output logic [      1:0]                   best_o,
  output logic [LANES-1:0]                   fast_bits_o,
  output logic [LANES-1:0]                   deep_bits_o
);

  localparam int unsigned States = 4;
  localparam int unsigned MetricW = PDET_METRIC_W;
  localparam int unsigned SpreadMax = 2295;

  typedef logic [MetricW-1:0] metric_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic metric_t majority(input metric_t x, input metric_t y, input metric_t z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // Sign of (a - b + c - d) modulo 2^MetricW from two carry-save levels, so the
  // compare runs beside the candidate adds instead of after them. The two
  // inverted operands take their +1 as the free carry-in bits.
  function automatic logic negative(input metric_t a, input metric_t b, input metric_t c,
                                    input metric_t d);
    metric_t first_sum;
    metric_t first_carry;
    metric_t second_sum;
    metric_t second_carry;
    metric_t total;
    first_sum    = a ^ ~b ^ c;
    first_carry  = (majority(a, ~b, c) << 1) | metric_t'(1);
    second_sum   = first_sum ^ first_carry ^ ~d;
    second_carry = (majority(first_sum, first_carry, ~d) << 1) | metric_t'(1);
    total        = second_sum + second_carry;
    return total[MetricW-1];
  endfunction

  function automatic logic reachable(input cnt_t steps, input logic [1:0] from_state,
                                     input logic [1:0] to_state);
    if (steps == '0) begin
      return to_state == from_state;
    end
    if (steps == cnt_t'(1)) begin
      return to_state[1] == from_state[0];
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  metric_t [States-1:0]            metric_q;
  logic    [States-1:0][      1:0] older_q;
  logic    [States-1:0][      3:0] context_q;
  logic    [States-1:0][LANES-1:0] latest_q;
  logic    [States-1:0][LANES-1:0] previous_q;
  logic    [States-1:0][LANES-1:0] oldest_q;

  metric_t [States-1:0]            metric_d;
  logic    [States-1:0][      1:0] older_d;
  logic    [States-1:0][      3:0] context_d;
  logic    [States-1:0][LANES-1:0] latest_d;
  logic    [States-1:0][LANES-1:0] previous_d;
  logic    [States-1:0][LANES-1:0] oldest_d;

  // ===========================================================================
  // Best state of the registered metrics
  // ===========================================================================

  logic [1:0] best_state;

  always_comb begin
    logic [2:0][3:0] later;
    later = '0;
    for (int unsigned i = 0; i < States - 1; i++) begin
      for (int unsigned j = i + 1; j < States; j++) begin
        later[i][j] = negative(metric_q[j], metric_q[i], '0, '0);
      end
    end
    best_state = pdet_winner(later);
  end

  // ===========================================================================
  // Sector start and reachable states of the beat, registered per end state
  // ===========================================================================

  // They are formed from the beat one stage ahead, so each end state has its
  // own register of the sector start and of the states it can be reached from.
  // Kept apart so that synthesis does not merge the copies.
  (* keep *)logic [States-1:0]             sos_q;
  logic [States-1:0][States-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sos_q <= '0;
      for (int unsigned e = 0; e < States; e++) begin
        for (int unsigned s = 0; s < States; s++) begin
          valid_q[e][s] <= reachable('0, s[1:0], e[1:0]);
        end
      end
    end else begin
      sos_q <= {States{next_sos_i}};
      for (int unsigned e = 0; e < States; e++) begin
        for (int unsigned s = 0; s < States; s++) begin
          valid_q[e][s] <= reachable(next_n_i, s[1:0], e[1:0]);
        end
      end
    end
  end

  // ===========================================================================
  // Add-compare-select, one block per cycle
  // ===========================================================================

  always_comb begin
    for (int unsigned e = 0; e < States; e++) begin
      metric_t [States-1:0]      start_metric;
      logic    [States-1:0][1:0] start_older;
      logic    [States-1:0][5:0] entry;
      metric_t [States-1:0]      branch;
      metric_t [States-1:0]      candidate;
      logic    [States-1:0]      valid;
      logic    [       2:0][3:0] later;
      logic    [       1:0]      best;

      // A sector start restarts the trellis from equal metrics. The older bits
      // continue the ++-- preamble behind each state, two bits back inverted.
      for (int unsigned s = 0; s < States; s++) begin
        start_metric[s] = sos_q[e] ? '0 : metric_q[s];
        start_older[s]  = sos_q[e] ? ~s[1:0] : older_q[s];
      end

      // survivor-indexed select of each predecessor's block entry
      for (int unsigned s = 0; s < States; s++) begin
        entry[s]     = {start_older[s], s[1:0], e[1:0]};
        branch[s]    = MetricW'(block_i[entry[s]]);
        candidate[s] = start_metric[s] + branch[s];
        valid[s]     = valid_q[e][s];
      end

      // six pairwise signs in parallel with the adds
      later = '0;
      for (int unsigned i = 0; i < States - 1; i++) begin
        for (int unsigned j = i + 1; j < States; j++) begin
          later[i][j] = valid[j] &&
            (!valid[i] || negative(start_metric[j], start_metric[i], branch[j], branch[i]));
        end
      end
      best = pdet_winner(later);

      metric_d[e]   = candidate[best];
      older_d[e]    = older_i[entry[best]];
      context_d[e]  = {start_older[best], best};
      latest_d[e]   = bits_i[entry[best]];
      previous_d[e] = sos_q[e] ? latest_q[best_state] : latest_q[best];
      oldest_d[e]   = sos_q[e] ? previous_q[best_state] : previous_q[best];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metric_q   <= '0;
      older_q    <= '0;
      context_q  <= '0;
      latest_q   <= '0;
      previous_q <= '0;
      oldest_q   <= '0;
    end else begin
      metric_q   <= metric_d;
      older_q    <= older_d;
      context_q  <= context_d;
      latest_q   <= latest_d;
      previous_q <= previous_d;
      oldest_q   <= oldest_d;
    end
  end

  // ===========================================================================
  // Decisions of the best state
  // ===========================================================================

  // context bits first, newest context bit just below lane 0
  always_comb begin
    for (int unsigned s = 0; s < States; s++) begin
      path_o[s] = {latest_q[s], context_q[s][0], context_q[s][1], context_q[s][2], context_q[s][3]};
    end
  end

  assign best_o = best_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fast_bits_o <= '0;
      deep_bits_o <= '0;
    end else begin
      fast_bits_o <= latest_q[best_state];
      deep_bits_o <= oldest_q[best_state];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic spread_ok(input metric_t [States-1:0] metric);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < States; i++) begin
      for (int unsigned j = 0; j < States; j++) begin
        metric_t diff;
        diff = metric[i] - metric[j];
        if (!diff[MetricW-1] && (diff > metric_t'(SpreadMax))) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  `URN_ASSERT(pdet_acs_spread, spread_ok(metric_q))
  `URN_ASSERT(pdet_acs_n_range, next_n_i <= cnt_t'(LANES))
  `URN_ASSERT_KNOWN(pdet_acs_metric_known, metric_q)

endmodule
