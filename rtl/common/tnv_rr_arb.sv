// Round-robin arbiter: one grant per cycle, priority rotates past the last winner
module tnv_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] req,
    input logic advance,
    output logic [N-1:0] grant,
    output logic [IdxW-1:0] grant_idx,
    output logic grant_valid
);

  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req & mask;
  assign masked_grant = masked_req & ~(masked_req - 1'b1);
  assign plain_grant = req & ~(req - 1'b1);
  assign grant = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid = (req != '0);

  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) grant_idx = IdxW'(i);
    end
  end

  // Next mask keeps every position above the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && grant_valid) begin
      mask <= ~((grant << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
`endif

endmodule
