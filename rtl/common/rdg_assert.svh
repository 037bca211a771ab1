// Assertion macros

`ifndef RDG_ASSERT_SVH
`define RDG_ASSERT_SVH

`ifndef SYNTHESIS

`define RDG_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define RDG_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `RDG_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define RDG_ASSERT_KNOWN_IF(name, sig, enable, clk, rst_n) \
  `RDG_ASSERT(name, (enable) |-> !$isunknown(sig), clk, rst_n)

`define RDG_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
    else $error("assumption %s failed", `"name`");

`define RDG_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge (clk)) disable iff (!(rst_n)) (prop));

// Parameter check, evaluated once at time zero
`define RDG_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "parameter check %s failed", `"name`"); \
  end

`else

`define RDG_ASSERT(name, prop, clk, rst_n)
`define RDG_ASSERT_KNOWN(name, sig, clk, rst_n)
`define RDG_ASSERT_KNOWN_IF(name, sig, enable, clk, rst_n)
`define RDG_ASSUME(name, prop, clk, rst_n)
`define RDG_COVER(name, prop, clk, rst_n)
`define RDG_ASSERT_INIT(name, cond)

`endif

`endif
