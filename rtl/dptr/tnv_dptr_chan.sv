// One mover channel of the walks. The channel stays on the walk it last
// served while that walk has a segment ready. When it has none, the walk is
// parked at the segment boundary and the channel serves any other walk whose
// segment is ready, so segments of different walks interleave.
module tnv_dptr_chan
  import tnv_pkg::*;
#(
    parameter int unsigned NumWalks = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NumWalks-1:0] seg_valid,
    input tnv_seg_t seg[NumWalks],
    input tnv_xfer_t walk_xfer[NumWalks],
    output logic [NumWalks-1:0] seg_take,
    output logic out_valid,
    input logic out_ready,
    output tnv_seg_t out_seg,
    output tnv_xfer_t out_xfer,
    output logic last_valid,
    output logic [WalkW-1:0] last_walk
);

  logic current_q;
  logic [WalkW-1:0] current_walk_q;
  logic stay;
  logic [NumWalks-1:0] pick_grant;
  logic [WalkW-1:0] pick_idx;
  logic pick_valid;
  logic cand_valid;
  logic [WalkW-1:0] cand_walk;
  logic skid_in_ready;
  logic take;

  assign stay = current_q && seg_valid[current_walk_q];

  tnv_rr_arb #(
      .N(NumWalks)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(seg_valid),
      .advance(take && !stay),
      .grant(pick_grant),
      .grant_idx(pick_idx),
      .grant_valid(pick_valid)
  );

  assign cand_walk = stay ? current_walk_q : pick_idx;
  assign cand_valid = stay || pick_valid;
  assign take = cand_valid && skid_in_ready;

  always_comb begin
    seg_take = '0;
    seg_take[cand_walk] = take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= 1'b0;
      current_walk_q <= '0;
    end else if (take) begin
      current_q <= !seg[cand_walk].last;
      current_walk_q <= cand_walk;
    end
  end

  tnv_skid #(
      .data_t(tnv_seg_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(skid_in_ready),
      .in_data(seg[cand_walk]),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_seg)
  );

  // The walk stays allocated until its last segment is taken, so its record holds
  assign out_xfer   = walk_xfer[out_seg.walk];
  assign last_valid = out_valid && out_ready && out_seg.last;
  assign last_walk  = out_seg.walk;

`ifndef SYNTHESIS
  logic [NumWalks-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (out_valid && out_ready) begin
      open_q[out_seg.walk] <= !out_seg.last;
    end
  end

  // Segment order per walk
  a_first_opens_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_seg.first == !open_q[out_seg.walk]);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_grant));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_seg
  ) && $stable(
      out_xfer
  ));
`endif

endmodule
