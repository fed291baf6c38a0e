// Two-port RAM wrapper as the proofs see it: the flop model under a fixed name,
// so that the harnesses can read the array whatever the wrapper maps to macros
module tnv_ram_1r1w #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic re,
    input logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input logic we,
    input logic [AddrW-1:0] waddr,
    input logic [Width-1:0] wdata
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (re) rdata <= mem[raddr];
    if (we) mem[waddr] <= wdata;
  end

endmodule
