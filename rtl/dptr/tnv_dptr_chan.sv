// One mover channel of the walks: picks a walk with its first segment ready,
// then passes only that walk's segments until its last.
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

  logic locked_q;
  logic [WalkW-1:0] lock_walk_q;
  logic [NumWalks-1:0] first_ready;
  logic [NumWalks-1:0] pick_grant;
  logic [WalkW-1:0] pick_idx;
  logic pick_valid;
  logic cand_valid;
  logic [WalkW-1:0] cand_walk;
  logic skid_in_ready;
  logic take;

  always_comb begin
    for (int unsigned w = 0; w < NumWalks; w++) begin
      first_ready[w] = seg_valid[w] && seg[w].first;
    end
  end

  tnv_rr_arb #(
      .N(NumWalks)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(first_ready),
      .advance(take && !locked_q),
      .grant(pick_grant),
      .grant_idx(pick_idx),
      .grant_valid(pick_valid)
  );

  assign cand_walk = locked_q ? lock_walk_q : pick_idx;
  assign cand_valid = locked_q ? seg_valid[lock_walk_q] : pick_valid;
  assign take = cand_valid && skid_in_ready;

  always_comb begin
    seg_take = '0;
    seg_take[cand_walk] = take;
  end

  // Lock on a walk from its first segment to its last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      lock_walk_q <= '0;
    end else if (take) begin
      locked_q <= !seg[cand_walk].last;
      lock_walk_q <= cand_walk;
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
  logic order_lock_q;
  logic [WalkW-1:0] order_walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_lock_q <= 1'b0;
      order_walk_q <= '0;
    end else if (out_valid && out_ready) begin
      order_lock_q <= !out_seg.last;
      order_walk_q <= out_seg.walk;
    end
  end

  // Segment order per walk
  a_walk_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && order_lock_q |-> out_seg.walk == order_walk_q && !out_seg.first);
  a_walk_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !order_lock_q |-> out_seg.first);
  a_pick_is_first :
  assert property (@(posedge clk) disable iff (!rst_n) take && !locked_q |-> seg[cand_walk].first);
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
