// Property macros for the SymbiYosys harnesses, one clocked expression each.

`ifndef TT_FORMAL_SVH
`define TT_FORMAL_SVH

`define TT_PROVE(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop));

// Properties on entry contents, left out with TT_FORMAL_FILL so that the stored data drops
// out of the cone of a deep bounded check.
`ifdef TT_FORMAL_FILL
`define TT_PROVE_CONTENT(name, prop, clk = clk_i, rst_n = rst_ni)
`else
`define TT_PROVE_CONTENT(name, prop, clk = clk_i, rst_n = rst_ni) `TT_PROVE(name, prop, clk, rst_n)
`endif

`define TT_REACH(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

`endif
