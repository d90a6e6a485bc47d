`ifndef JTG_PROPS_SVH
`define JTG_PROPS_SVH

// Properties are concurrent and clocked on clk_i, with a single expression
// each, so the same text runs in the simulator and in the proofs. A rule on
// the inputs of a unit is assumed in a proof and checked in simulation.

`ifdef FORMAL
`define JTG_PROPS_OFF (!rst_ni)
`else
`define JTG_PROPS_OFF ((rst_ni !== 1'b1) || ($time == 0))
`endif

`define JTG_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (`JTG_PROPS_OFF) (expr));

`ifdef FORMAL
`define JTG_REQUIRE(name, expr) \
  name: assume property (@(posedge clk_i) disable iff (`JTG_PROPS_OFF) (expr));
`else
`define JTG_REQUIRE(name, expr) `JTG_PROVE(name, expr)
`endif

// A narrowing that the unit does not need, taken only to keep a proof within
// its time limit: assumed in a proof and not checked in simulation.
`ifdef FORMAL
`define JTG_NARROW(name, expr) `JTG_REQUIRE(name, expr)
`else
`define JTG_NARROW(name, expr)
`endif

// A free choice: any value in a proof, a random one in simulation
// (one in eight set) so that every run still tracks many entries.
`ifdef FORMAL
`define JTG_FREE_CHOICE(name) \
  (* anyseq *) logic name;
`else
`define JTG_FREE_CHOICE(name) \
  logic name; \
  always_ff @(posedge clk_i) name <= ($urandom_range(7) == 0);
`endif

// reset in the first step of a proof, free afterwards
`ifdef FORMAL
`define JTG_FORMAL_RESET \
  logic first_step_q = 1'b1; \
  always_ff @(posedge clk_i) first_step_q <= 1'b0; \
  always_comb if (first_step_q) assume (!rst_ni);
`else
`define JTG_FORMAL_RESET
`endif

`endif
