// Assertion macros

`ifndef PLM_ASSERT_SVH
`define PLM_ASSERT_SVH

`ifdef SYNTHESIS
`define PLM_ASSERT(name, clk, rst_n, prop)
`define PLM_COVER(name, clk, rst_n, prop)
`define PLM_ASSERT_INIT(name, cond)
`else
`define PLM_ASSERT(name, clk, rst_n, prop) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");
`define PLM_COVER(name, clk, rst_n, prop) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));
`define PLM_ASSERT_INIT(name, cond) \
  initial name : assert (cond) else $fatal(1, "assertion %m failed");
`endif

`endif
