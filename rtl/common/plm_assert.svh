// Assertion macros

`ifndef PLM_ASSERT_SVH
`define PLM_ASSERT_SVH

// Count the edges since the last reset
// A check that samples a value n edges back, or waits n edges, must skip the edges after a
// reset shorter than n, because that reset emptied pipelines that $past still sees full. The
// count is cleared by the asynchronous reset, so it also catches a pulse between two edges,
// which disable iff never samples. It stops at 15, so n can be at most 15.
`define PLM_RESET_COUNTER(name, clk, rst_n) \
  logic [3:0] name; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) name <= '0; \
    else if (name != '1) name <= name + 1'b1; \
  end

// True when the reset was high at each of the last n edges
`define PLM_RESET_HELD(age, edges) (32'(age) >= 32'(edges))

// Proof properties take one expression, because the proof frontend reads no sequences. In
// simulation they are concurrent assertions like the others, and a proof assumption is
// checked there as an assertion on the unit's environment.
// Test FORMAL ahead of SYNTHESIS, because read_slang defines SYNTHESIS on every read. Proof
// scripts also undefine SYNTHESIS, so the proof helpers kept out of synthesis are read.
`ifdef FORMAL
`define PLM_RESET_AGE(name, clk, rst_n) `PLM_RESET_COUNTER(name, clk, rst_n)
`define PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_COVER(name, clk, rst_n, prop)
`define PLM_ASSERT_INIT(name, cond)
`define PLM_PROVE(name, clk, rst_n, prop) \
  always @(posedge clk) if (rst_n) name : assert (prop);
`define PLM_ASSUME(name, clk, rst_n, prop) \
  always @(posedge clk) if (rst_n) name : assume (prop);
`elsif SYNTHESIS
`define PLM_RESET_AGE(name, clk, rst_n)
`define PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_COVER(name, clk, rst_n, prop)
`define PLM_ASSERT_INIT(name, cond)
`define PLM_PROVE(name, clk, rst_n, prop)
`define PLM_ASSUME(name, clk, rst_n, prop)
`else
`define PLM_RESET_AGE(name, clk, rst_n) `PLM_RESET_COUNTER(name, clk, rst_n)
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
