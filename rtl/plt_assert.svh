// Assertion macros shared by every module.
`ifndef PLT_ASSERT_SVH
`define PLT_ASSERT_SVH

`ifndef SYNTHESIS

`define PLT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

`define PLT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `PLT_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define PLT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Deferred immediate assertion for combinational modules without a clock
`define PLT_ASSERT_COMB(name, cond) \
  always_comb begin \
    name : assert final (cond) else $error("assertion %m failed"); \
  end

`define PLT_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "static assertion %m failed"); \
  end

`else

`define PLT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define PLT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define PLT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define PLT_ASSERT_COMB(name, cond)
`define PLT_ASSERT_STATIC(name, cond)

`endif

`endif
