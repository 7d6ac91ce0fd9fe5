// Assertion macros

`ifndef MG_ASSERT_SVH
`define MG_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent checks, disabled while in reset
`define MG_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge (clk)) disable iff (!(rst_n)) (prop)) \
  else $error("assertion %m failed");

`define MG_ASSERT_NEVER(name, prop, clk, rst_n) \
  `MG_ASSERT(name, !(prop), clk, rst_n)

`define MG_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `MG_ASSERT(name, !$isunknown(sig), clk, rst_n)

`else

`define MG_ASSERT(name, prop, clk, rst_n)
`define MG_ASSERT_NEVER(name, prop, clk, rst_n)
`define MG_ASSERT_KNOWN(name, sig, clk, rst_n)

`endif

// Elaboration check on parameters. It is left visible to synthesis on purpose,
// so a build with illegal parameters stops there as well as in simulation.
`define MG_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "parameter check %m failed"); \
  end

`endif
