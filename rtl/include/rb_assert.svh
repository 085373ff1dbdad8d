// Assertion macros shared by every module of the slice.
`ifndef RB_ASSERT_SVH
`define RB_ASSERT_SVH

// Every module that uses these names its clock clk_i and its reset rst_ni.
// Synthesis defines SYNTHESIS, so the checks vanish from the netlist.
`ifndef SYNTHESIS

`define RB_ASSERT(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

`define RB_ASSERT_IMPL(name, ante, cons) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |-> (cons)) \
    else $error("%m: %s", `"name`");

`define RB_ASSERT_NEXT(name, ante, cons) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |=> (cons)) \
    else $error("%m: %s", `"name`");

`define RB_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// valid stays up and data stays stable until ready
`define RB_ASSERT_HANDSHAKE(name, valid, ready, data) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    (valid) && !(ready) |=> (valid) && $stable(data)) \
    else $error("%m: %s", `"name`");

`define RB_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

`else

`define RB_ASSERT(name, expr)
`define RB_ASSERT_IMPL(name, ante, cons)
`define RB_ASSERT_NEXT(name, ante, cons)
`define RB_ASSERT_KNOWN(name, sig)
`define RB_ASSERT_HANDSHAKE(name, valid, ready, data)
`define RB_COVER(name, expr)

`endif

`endif
