// Behavioural models of the ASAP7 sequential cells in the block netlist, for Verilator only.
// The flow's flop models are built from user-defined primitives, which Verilator updates at once,
// so a flop can take the value that another flop receives at the same clock edge. These models
// keep the module names and ports and update their state with nonblocking assignments.

// D FLOP, ASYNC SET AND RESET, INVERTED OUTPUT
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output QN;
  input D, RESETN, SETN, CLK;
  reg QN;

  // Set wins over reset, and releasing set while reset is held still resets the cell.
  wire reset_n = RESETN | ~SETN;

  always @(posedge CLK or negedge SETN or negedge reset_n)
    if (!SETN) QN <= 1'b0;
    else if (!reset_n) QN <= 1'b1;
    else QN <= ~D;
endmodule

// D FLOP
module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output Q;
  input D, CLK;
  reg Q;

  always @(posedge CLK)
    Q <= D;
endmodule
