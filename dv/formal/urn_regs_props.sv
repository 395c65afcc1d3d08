// =============================================================================
// urn_regs_props.sv
// Commit atomicity and APB environment, bound into urn_regs
// =============================================================================

module urn_regs_props
  import urn_tdmr_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        psel_i,
  input logic        penable_i,
  input logic        pwrite_i,
  input logic [11:0] paddr_i,
  input logic [31:0] pwdata_i,
  input logic [ 3:0] pstrb_i,
  input logic        pready_o,
  input logic        start_i,
  input logic        sos_i,
  input logic        enable_o,
  input logic        zone_ready_o,
  input logic        commit,
  input logic        commit_copy_q,
  input logic        burst_busy,
  input logic        burst_last,
  input logic        discard,
  input logic [15:0] stage_mask,
  input logic        copy_valid
);

  `include "urn_assert.svh"

  localparam int unsigned EpochW = 3;

  // ===========================================================================
  // Commit epochs
  // ===========================================================================

  // The epoch counts commits. The committed registers take the epoch when they
  // load, and the zone copy takes it when it becomes valid. A start must find
  // both from the same epoch.
  logic [EpochW-1:0] epoch_q;
  logic [EpochW-1:0] glb_epoch_q;
  logic [EpochW-1:0] copy_epoch_q;
  logic              copy_valid_q;
  logic [EpochW-1:0] copy_epoch;

  assign copy_epoch = (copy_valid && !copy_valid_q) ? epoch_q : copy_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= '0;
      glb_epoch_q  <= '0;
      copy_epoch_q <= '0;
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_valid;
      if (commit) begin
        epoch_q <= epoch_q + 1'b1;
      end
      if (commit_copy_q) begin
        glb_epoch_q <= epoch_q;
      end
      copy_epoch_q <= copy_epoch;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // A burst always ends in its commit, and a commit that takes staged words
  // follows a burst, whatever the master does on the bus.
  logic burst_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_end_q <= 1'b0;
    end else begin
      burst_end_q <= burst_last;
    end
  end

  logic p_ready_not_loading;
  logic p_start_one_epoch;
  logic p_commit_after_burst;
  logic p_burst_commits;
  logic p_commit_writes;

  assign p_ready_not_loading  = !zone_ready_o || !commit_copy_q;
  assign p_start_one_epoch    = !start_i || (copy_epoch == glb_epoch_q);
  assign p_commit_after_burst = !commit || !burst_busy;
  assign p_burst_commits      = !burst_end_q || (commit && !discard);
  assign p_commit_writes      = !(commit && !discard && (stage_mask != '0)) || burst_end_q;

`ifdef FORMAL
  logic        init_q = 1'b1;
  logic        start_q;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    start_q <= start_i;
  end

  // Environment: the input stage's start rules only. The APB master is free,
  // so it can drop the select, change the request or restart at any cycle.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!init_q && rst_ni) begin
      if (start_i) begin
        assume (zone_ready_o && enable_o);
      end
      assume (sos_i == start_q);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      f_ready_not_loading : assert (p_ready_not_loading);
      f_start_one_epoch : assert (p_start_one_epoch);
      f_commit_after_burst : assert (p_commit_after_burst);
      f_burst_commits : assert (p_burst_commits);
      f_commit_writes : assert (p_commit_writes);
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      c_start_after_commit : cover (start_i && copy_epoch != '0);
    end
  end
`else
  `URN_ASSERT(s_ready_not_loading, zone_ready_o |-> !commit_copy_q)
  `URN_ASSERT(s_start_one_epoch, start_i |-> copy_epoch == glb_epoch_q)
  `URN_ASSERT(s_commit_after_burst, commit |-> !burst_busy)
  `URN_ASSERT(s_burst_commits, burst_end_q |-> commit && !discard)
  `URN_ASSERT(s_commit_writes, commit && !discard && (stage_mask != '0) |-> burst_end_q)
`endif

endmodule
