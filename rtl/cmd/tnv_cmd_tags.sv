// Tag pool and tag credit return of tnv_cmd. Tags are handed out from a fresh
// counter until every tag has been used once, and after that from a free list
// kept as a FIFO in a 1R1W RAM with a short prefetch queue in front of it, so
// the pool needs no initialization pass after reset. Each freed tag, and each
// fetched SQE that never took a tag, owes tnv_arb one credit, paid back with its
// function and admin bit. At most two credits come due a cycle, so they are
// paid as they come, the freed tag's owner read from a table kept per tag.
module tnv_cmd_tags
  import tnv_pkg::*;
#(
    parameter int unsigned NumTags = 256
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    output logic alloc_ready,
    output logic [TagW-1:0] alloc_tag,
    input logic alloc,
    input logic [FnW-1:0] alloc_fn,
    input logic alloc_admin,

    // Frees from tnv_cpl and from the dropped fused Compare
    input logic free_valid,
    input logic [TagW-1:0] free_tag,
    input logic drop_valid,
    output logic drop_ready,
    input logic [TagW-1:0] drop_tag,

    // SQEs that took no tag
    input logic untagged,
    input logic [FnW-1:0] untagged_fn,
    input logic untagged_admin,

    // Credits to tnv_arb
    output logic [1:0] tag_return,
    output logic [FnW-1:0] tag_return_fn[2],
    output logic [1:0] tag_return_admin
);

  localparam int unsigned IdxW = $clog2(NumTags);
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned OwnerW = FnW + 1;

  logic [CountW-1:0] fresh_next;
  logic fresh_left;

  logic [IdxW-1:0] list_wr_ptr;
  logic [IdxW-1:0] list_rd_ptr;
  logic [CountW-1:0] list_count;
  logic list_push;
  logic [IdxW-1:0] list_push_tag;
  logic list_read;
  logic list_read_q;
  logic [IdxW-1:0] list_rdata;

  logic prefetch_ready_unused;
  logic prefetch_valid;
  logic [IdxW-1:0] prefetch_tag;
  logic prefetch_pop;
  logic [PrefetchCountW-1:0] prefetch_count;

  logic freed;
  logic freed_q;
  logic untagged_q;
  logic [OwnerW-1:0] untagged_owner_q;
  logic [OwnerW-1:0] freed_owner;

  // Fresh tags first
  assign fresh_left = (fresh_next != CountW'(NumTags));

  assign alloc_ready = fresh_left || prefetch_valid;
  assign alloc_tag = fresh_left ? TagW'(fresh_next) : TagW'(prefetch_tag);
  assign prefetch_pop = alloc && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next <= '0;
    end else if (alloc && fresh_left) begin
      fresh_next <= fresh_next + 1'b1;
    end
  end

  // Free list, tnv_cpl has the write port first
  assign drop_ready = !free_valid;
  assign list_push = free_valid || drop_valid;
  assign list_push_tag = free_valid ? IdxW'(free_tag) : IdxW'(drop_tag);

  // Keep the prefetch queue full, counting the read in flight
  assign list_read = (list_count != '0)
      && ((PrefetchCountW + 1)'(prefetch_count) + (PrefetchCountW + 1)'(list_read_q)
          < (PrefetchCountW + 1)'(PrefetchDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_wr_ptr <= '0;
      list_rd_ptr <= '0;
      list_count  <= '0;
      list_read_q <= 1'b0;
    end else begin
      if (list_push) list_wr_ptr <= list_wr_ptr + 1'b1;
      if (list_read) list_rd_ptr <= list_rd_ptr + 1'b1;
      if (list_push && !list_read) list_count <= list_count + 1'b1;
      else if (list_read && !list_push) list_count <= list_count - 1'b1;
      list_read_q <= list_read;
    end
  end

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(IdxW)
  ) u_free_list (
      .clk(clk),
      .re(list_read),
      .raddr(list_rd_ptr),
      .rdata(list_rdata),
      .we(list_push),
      .waddr(list_wr_ptr),
      .wdata(list_push_tag)
  );

  tnv_fifo #(
      .data_t(logic [IdxW-1:0]),
      .Depth (PrefetchDepth)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(list_read_q),
      .in_ready(prefetch_ready_unused),
      .in_data(list_rdata),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data(prefetch_tag),
      .count(prefetch_count)
  );

  // Owner of each tag, written at allocation and read when the tag is freed
  assign freed = free_valid || (drop_valid && drop_ready);

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(OwnerW)
  ) u_owner (
      .clk(clk),
      .re(freed),
      .raddr(list_push_tag),
      .rdata(freed_owner),
      .we(alloc),
      .waddr(IdxW'(alloc_tag)),
      .wdata({alloc_admin, alloc_fn})
  );

  // Credit return, a freed tag first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= 1'b0;
      untagged_q <= 1'b0;
      untagged_owner_q <= '0;
      tag_return <= '0;
      tag_return_fn[0] <= '0;
      tag_return_fn[1] <= '0;
      tag_return_admin <= '0;
    end else begin
      freed_q <= freed;
      untagged_q <= untagged;
      untagged_owner_q <= {untagged_admin, untagged_fn};
      tag_return <= 2'(freed_q) + 2'(untagged_q);
      if (freed_q) begin
        {tag_return_admin[0], tag_return_fn[0]} <= freed_owner;
        {tag_return_admin[1], tag_return_fn[1]} <= untagged_owner_q;
      end else begin
        {tag_return_admin[0], tag_return_fn[0]} <= untagged_owner_q;
        {tag_return_admin[1], tag_return_fn[1]} <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumTags-1:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc && alloc_tag == TagW'(t)) held[t] <= 1'b1;
        else if (free_valid && free_tag == TagW'(t)) held[t] <= 1'b0;
        else if (drop_valid && drop_ready && drop_tag == TagW'(t)) held[t] <= 1'b0;
      end
    end
  end

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_ready);
  a_alloc_once :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !held[IdxW'(alloc_tag)]);
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held[IdxW'(free_tag)]);
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && drop_ready |-> held[IdxW'(drop_tag)]);
  a_free_drop_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && drop_valid |-> free_tag != drop_tag);
  a_alloc_free_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc && free_valid |-> alloc_tag != free_tag);
  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) list_count <= CountW'(NumTags));
  a_free_drop_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(free_valid && drop_valid && drop_ready));
  a_drop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_tag
  ));
`endif

endmodule
