// Property macros for the SymbiYosys harnesses, one clocked expression each.

`ifndef TT_FORMAL_SVH
`define TT_FORMAL_SVH

`define TT_PROVE(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop));

`define TT_REACH(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`endif
