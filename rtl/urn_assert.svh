// =============================================================================
// urn_assert.svh
// Assertion macros shared by every module
// =============================================================================

`ifndef URN_ASSERT_SVH
`define URN_ASSERT_SVH

// Assertions are compiled out of synthesis and out of builds that define
// URN_NO_ASSERT. Each macro disables itself while the module's reset is low.

`ifdef SYNTHESIS
`define URN_NO_ASSERT
`endif

`ifndef URN_NO_ASSERT

// concurrent property on the module clock
`define URN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

// signal is never X or Z out of reset
`define URN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// antecedent implies consequent on the same cycle
`define URN_ASSERT_IMPLY(name, ante, cons, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons)) \
    else $error("%m: %s", `"name`");

// held stable while a handshake waits
`define URN_ASSERT_STABLE(name, valid, ready, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready)) |=> $stable(sig)) \
    else $error("%m: %s", `"name`");

// coverage point
`define URN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

// elaboration-time check
`define URN_STATIC_ASSERT(name, cond) \
  if (!(cond)) begin : name \
    $error("%m: %s", `"name`"); \
  end

`else

`define URN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define URN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define URN_ASSERT_IMPLY(name, ante, cons, clk = clk_i, rst_n = rst_ni)
`define URN_ASSERT_STABLE(name, valid, ready, sig, clk = clk_i, rst_n = rst_ni)
`define URN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define URN_STATIC_ASSERT(name, cond)

`endif

`endif
