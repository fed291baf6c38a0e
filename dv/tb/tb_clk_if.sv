// Clock, reset and cycle count seen by the testbench classes
interface tb_clk_if (
    input logic clk,
    input logic rst_n
);
  longint unsigned cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
