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

  // Bit i is set when any bit below i is set. The OR is built in log2(N)
  // levels because a subtract chain is too slow for the wide arbiters.
  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [N-1:0] acc;
    acc = bits << 1;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  logic [N-1:0] mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_below;
  logic [N-1:0] req_below;
  logic masked_any;

  assign masked_req = req & mask;
  assign masked_below = any_below(masked_req);
  assign req_below = any_below(req);
  assign masked_any = (masked_req != '0);
  assign grant = masked_any ? (masked_req & ~masked_below) : (req & ~req_below);
  assign grant_valid = (req != '0);

  // Index of the one-hot grant
  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      grant_idx = grant_idx | (IdxW'(i) & {IdxW{grant[i]}});
    end
  end

  // Next mask keeps every position above the winner, that is every position
  // with a request below it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && grant_valid) begin
      mask <= masked_any ? masked_below : req_below;
    end
  end

`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
`endif

endmodule
