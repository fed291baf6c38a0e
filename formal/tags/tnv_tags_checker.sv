// Port checker of the tag pool for simulation: the formal properties as concurrent assertions
module tnv_tags_checker
  import tnv_pkg::*;
#(
    parameter int unsigned NumTags = 256
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_ready,
    input logic [TagW-1:0] alloc_tag,
    input logic alloc,
    input logic free_valid,
    input logic [TagW-1:0] free_tag,
    input logic drop_valid,
    input logic drop_ready,
    input logic [TagW-1:0] drop_tag,
    input logic untagged,
    input logic [1:0] tag_return
);

  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned DueW = CountW + 2;
  localparam int unsigned WaitMax = 2;

  logic [NumTags-1:0] held;
  logic [CountW-1:0] held_count;
  logic [DueW-1:0] credit_due;
  logic [DueW-1:0] owed_seen;
  logic [2:0] starve;
  logic drop_take;

  assign drop_take = drop_valid && drop_ready;

  always_comb begin
    held_count = '0;
    for (int unsigned t = 0; t < NumTags; t++) held_count += CountW'(held[t]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      credit_due <= '0;
      starve <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc && alloc_tag == TagW'(t)) held[t] <= 1'b1;
        if (free_valid && free_tag == TagW'(t)) held[t] <= 1'b0;
        if (drop_take && drop_tag == TagW'(t)) held[t] <= 1'b0;
      end
      credit_due <= credit_due + DueW'(free_valid) + DueW'(drop_take) + DueW'(untagged) -
          DueW'(tag_return);
      if (!alloc_ready && 32'(held_count) < NumTags && !free_valid && !drop_take) begin
        starve <= starve + 1'b1;
      end else begin
        starve <= '0;
      end
    end
  end

  // Requester side
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held[IdxW'(free_tag)]);
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> held[IdxW'(drop_tag)]);

  // Pool side: a free tag only, offered in time, every credit paid back once
  a_alloc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready |-> 32'(alloc_tag) < NumTags);
  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready |-> !held[IdxW'(alloc_tag)]);
  a_offer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) starve <= 3'(WaitMax));
  a_credit_not_over :
  assert property (@(posedge clk) disable iff (!rst_n) credit_due >= DueW'(tag_return));

endmodule
