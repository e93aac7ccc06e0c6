// Assertion macros, compiled out for synthesis
`ifndef DH_ASSERT_SVH
`define DH_ASSERT_SVH

`ifndef SYNTHESIS

// Property holds on every clock while out of reset
`define DH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal is never unknown out of reset
`define DH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

// Valid held high with stable payload until ready
`define DH_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

// Cover point
`define DH_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Start of the checks in a module without reset: low until the first edge, which is the one that
// clears a random start state of the requester in a two-state simulation
`define DH_CHECKS_START(name, clk = clk_i) \
  logic name; \
  initial name = 1'b0; \
  always @(posedge clk) name <= 1'b1;

`else

`define DH_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define DH_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define DH_ASSERT_STABLE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define DH_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define DH_CHECKS_START(name, clk = clk_i)

`endif

`endif
