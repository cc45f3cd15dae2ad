// Simulation model of the ASAP7 fakeram_256x64 macro ports.

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_q[256];

  // A write also drives the written word on rd_out, so the wrapper's read hold is exercised.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
        rd_out <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
