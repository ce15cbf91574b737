// Property macros shared by the formal harnesses

`ifndef CD_FV_DEFS_SVH
`define CD_FV_DEFS_SVH

// The proof reads each property as an immediate assertion on the current
// cycle, which keeps k-induction short. Simulation runs the same expression
// as a concurrent assertion.
`ifdef FORMAL
`define CD_FV_ASSERT(label, clk, rst_n, expr) \
  always_comb if (rst_n) label : assert (expr);
`define CD_FV_COVER(label, clk, rst_n, expr) \
  always_comb if (rst_n) label : cover (expr);
`else
`define CD_FV_ASSERT(label, clk, rst_n, expr) \
  label : assert property (@(posedge clk) disable iff (!(rst_n)) (expr));
`define CD_FV_COVER(label, clk, rst_n, expr) \
  label : cover property (@(posedge clk) disable iff (!(rst_n)) (expr));
`endif

`endif
