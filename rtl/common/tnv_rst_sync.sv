// Asynchronous assert, synchronous release of the active-low reset
module tnv_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  /* verilator lint_off SYNCASYNCNET */  // a reset synchronizer flops the reset it releases
  logic [Stages-1:0] sync;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) sync <= '0;
    else sync <= {sync[Stages-2:0], 1'b1};
  end

  assign rst_n_out = sync[Stages-1];

endmodule
