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

  logic p_ready_not_loading;
  logic p_start_one_epoch;
  logic p_commit_after_burst;

  assign p_ready_not_loading  = !zone_ready_o || !commit_copy_q;
  assign p_start_one_epoch    = !start_i || (copy_epoch == glb_epoch_q);
  assign p_commit_after_burst = !commit || !burst_busy;

`ifdef FORMAL
  logic        init_q = 1'b1;
  logic        setup_q;
  logic        wait_q;
  logic        done_q;
  logic        start_q;
  logic [48:0] request_q;
  logic [48:0] request;

  assign request = {pwrite_i, paddr_i, pwdata_i, pstrb_i};

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    setup_q   <= psel_i && !penable_i;
    wait_q    <= psel_i && penable_i && !pready_o;
    done_q    <= psel_i && penable_i && pready_o;
    start_q   <= start_i;
    request_q <= request;
  end

  // environment: APB4 master rules and the input stage's start rules
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!init_q && rst_ni) begin
      if (penable_i) begin
        assume (psel_i);
      end
      if (setup_q || wait_q) begin
        assume (psel_i && penable_i && (request == request_q));
      end
      if (done_q || !(setup_q || wait_q)) begin
        assume (!penable_i);
      end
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
`endif

endmodule
