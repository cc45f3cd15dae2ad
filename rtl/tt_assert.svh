// Concurrent assertion macros shared by every unit.

`ifndef TT_ASSERT_SVH
`define TT_ASSERT_SVH

`ifndef SYNTHESIS
`define TT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define TT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define TT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define TT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");
`else
`define TT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define TT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define TT_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
