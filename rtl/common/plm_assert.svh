// Assertion macros

`ifndef PLM_ASSERT_SVH
`define PLM_ASSERT_SVH

// Proof properties take one expression, because the proof frontend reads no sequences. In
// simulation they are concurrent assertions like the others, and a proof assumption is
// checked there as an assertion on the unit's environment.
// Test FORMAL ahead of SYNTHESIS, because read_slang defines SYNTHESIS on every read. Proof
// scripts also undefine SYNTHESIS, so the proof helpers kept out of synthesis are read.
`ifdef FORMAL
`define PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_COVER(name, clk, rst_n, prop)
`define PLM_ASSERT_INIT(name, cond)
`define PLM_PROVE(name, clk, rst_n, prop) \
  always @(posedge clk) if (rst_n) name : assert (prop);
`define PLM_ASSUME(name, clk, rst_n, prop) \
  always @(posedge clk) if (rst_n) name : assume (prop);
`elsif SYNTHESIS
`define PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_COVER(name, clk, rst_n, prop)
`define PLM_ASSERT_INIT(name, cond)
`define PLM_PROVE(name, clk, rst_n, prop)
`define PLM_ASSUME(name, clk, rst_n, prop)
`else
`define PLM_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");
`define PLM_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define PLM_ASSERT_INIT(name, cond) \
  initial name : assert (cond) else $fatal(1, "assertion %m failed");
`define PLM_PROVE(name, clk, rst_n, prop) \
  `PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_ASSUME(name, clk, rst_n, prop) \
  `PLM_ASSERT(name, clk, rst_n, prop)
`endif

`endif
