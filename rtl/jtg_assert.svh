`ifndef JTG_ASSERT_SVH
`define JTG_ASSERT_SVH

// The macros expect clk_i and rst_ni in the enclosing scope. The _CLK forms
// take the clock and the active-low reset explicitly. Each macro carries its
// own semicolon, so a use is written without one. Reset is compared with !==
// so that an unknown reset at time zero also disables the check.

`ifndef SYNTHESIS

// Checks are also off at time zero, where a simulator that starts from a
// random state can see a clock edge before the testbench drives the reset.
`define JTG_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge (clk)) disable iff (((rst_n) !== 1'b1) || ($time == 0)) (prop)) \
  else $error("assertion %s failed", `"name`");

`define JTG_ASSERT(name, prop) \
  `JTG_ASSERT_CLK(name, prop, clk_i, rst_ni)

`define JTG_ASSERT_KNOWN_CLK(name, sig, clk, rst_n) \
  `JTG_ASSERT_CLK(name, !$isunknown(sig), clk, rst_n)

`define JTG_ASSERT_KNOWN(name, sig) \
  `JTG_ASSERT_KNOWN_CLK(name, sig, clk_i, rst_ni)

// checked once at elaboration, for parameters
`define JTG_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $error("static assertion %s failed", `"name`"); \
  end

`else

`define JTG_ASSERT_CLK(name, prop, clk, rst_n)
`define JTG_ASSERT(name, prop)
`define JTG_ASSERT_KNOWN_CLK(name, sig, clk, rst_n)
`define JTG_ASSERT_KNOWN(name, sig)
`define JTG_ASSERT_STATIC(name, cond)

`endif

`endif
