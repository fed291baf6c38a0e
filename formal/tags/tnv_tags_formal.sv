// Formal harness of the tag pool of tnv_cmd at four tags
module tnv_tags_formal
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic [FnW-1:0] alloc_fn,
    input logic alloc_admin,
    input logic free_valid,
    input logic [TagW-1:0] free_tag,
    input logic drop_valid,
    input logic [TagW-1:0] drop_tag,
    input logic untagged,
    input logic [FnW-1:0] untagged_fn,
    input logic untagged_admin
);

  localparam int unsigned NumTags = 4;
  localparam int unsigned IdxW = 2;
  localparam int unsigned CountW = 3;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned WaitMax = 2;

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  logic alloc_ready;
  logic [TagW-1:0] alloc_tag;
  logic drop_ready;
  logic [1:0] tag_return;
  logic [FnW-1:0] tag_return_fn[2];
  logic [1:0] tag_return_admin;

  tnv_cmd_tags #(
      .NumTags(NumTags)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_ready(alloc_ready),
      .alloc_tag(alloc_tag),
      .alloc(alloc),
      .alloc_fn(alloc_fn),
      .alloc_admin(alloc_admin),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_tag(drop_tag),
      .untagged(untagged),
      .untagged_fn(untagged_fn),
      .untagged_admin(untagged_admin),
      .tag_return(tag_return),
      .tag_return_fn(tag_return_fn),
      .tag_return_admin(tag_return_admin)
  );

  // Tags in use, as the requesters see them
  logic [NumTags-1:0] held;
  logic [CountW:0] held_count;
  logic [4:0] credit_due;
  logic drop_take;
  logic drop_wait;

  assign drop_take = drop_valid && drop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      drop_wait <= 1'b0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (alloc && alloc_tag == TagW'(t)) held[t] <= 1'b1;
        if (free_valid && free_tag == TagW'(t)) held[t] <= 1'b0;
        if (drop_take && drop_tag == TagW'(t)) held[t] <= 1'b0;
      end
      drop_wait <= drop_valid && !drop_ready;
    end
  end

  // Requesters allocate only when offered and free only tags they hold, once
  logic [TagW-1:0] drop_tag_q;

  always_ff @(posedge clk) drop_tag_q <= drop_tag;

  always_comb begin
    if (rst_n) begin
      if (alloc) assume (alloc_ready);
      if (free_valid) assume (32'(free_tag) < NumTags && held[free_tag[IdxW-1:0]]);
      if (drop_valid) assume (32'(drop_tag) < NumTags && held[drop_tag[IdxW-1:0]]);
      if (free_valid && drop_valid) assume (free_tag != drop_tag);
      if (drop_wait) assume (drop_valid && drop_tag == drop_tag_q);
      // The arbiter holds back a credit for every tag in use and every one owed
      assume (32'(held_count) + 32'(credit_due) + 32'(alloc) + 32'(untagged) <= NumTags);
    end
  end

  // Where each free tag sits inside the pool
  logic [CountW-1:0] fresh_next;
  logic [IdxW-1:0] list_rd_ptr;
  logic [CountW-1:0] list_count;
  logic list_read_q;
  logic [IdxW-1:0] list_rdata;
  logic [IdxW-1:0] list_mem[NumTags];
  logic [IdxW-1:0] pre_rd_ptr;
  logic [CountW-1:0] pre_count;
  logic [IdxW-1:0] pre_mem[PrefetchDepth];

  assign fresh_next = dut.fresh_next;
  assign list_rd_ptr = dut.list_rd_ptr;
  assign list_count = dut.list_count;
  assign list_read_q = dut.list_read_q;
  assign list_rdata = dut.list_rdata;
  assign pre_rd_ptr = dut.u_prefetch.rd_ptr;
  assign pre_count = dut.u_prefetch.count;

  for (genvar i = 0; i < NumTags; i++) begin : g_list
    assign list_mem[i] = dut.u_free_list.mem[i];
  end

  for (genvar i = 0; i < PrefetchDepth; i++) begin : g_pre
    assign pre_mem[i] = dut.u_prefetch.mem[i];
  end

  logic [CountW-1:0] copies[NumTags];
  logic [CountW:0] pool_count;

  always_comb begin
    pool_count = (CountW + 1)'(NumTags) - (CountW + 1)'(fresh_next) + (CountW + 1)'(list_count) +
        (CountW + 1)'(list_read_q) + (CountW + 1)'(pre_count);
    held_count = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      held_count += (CountW + 1)'(held[t]);
      copies[t] = '0;
      if (32'(fresh_next) <= t) copies[t] += 1'b1;
      for (int unsigned k = 0; k < NumTags; k++) begin
        if (k < 32'(list_count) && list_mem[IdxW'(list_rd_ptr + IdxW'(k))] == IdxW'(t)) begin
          copies[t] += 1'b1;
        end
      end
      if (list_read_q && list_rdata == IdxW'(t)) copies[t] += 1'b1;
      for (int unsigned k = 0; k < PrefetchDepth; k++) begin
        if (k < 32'(pre_count) && pre_mem[IdxW'(pre_rd_ptr + IdxW'(k))] == IdxW'(t)) begin
          copies[t] += 1'b1;
        end
      end
    end
  end

  // Credits owed to the arbiter, counted independently

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_due <= '0;
    end else begin
      credit_due <= credit_due + 5'(free_valid) + 5'(drop_take) + 5'(untagged) - 5'(tag_return);
    end
  end

  // Cycles with a free tag in the pool and none offered
  logic [2:0] starve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve <= '0;
    end else if (!alloc_ready && held_count < (CountW + 1)'(NumTags) && !free_valid && !drop_take) begin
      starve <= starve + 1'b1;
    end else begin
      starve <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_alloc_in_range : assert (!alloc_ready || 32'(alloc_tag) < NumTags);
      a_alloc_free_tag : assert (!alloc_ready || !held[alloc_tag[IdxW-1:0]]);
      a_pool_count : assert (pool_count + held_count == (CountW + 1)'(NumTags));
      a_credit_kept : assert (credit_due == 5'(dut.freed_q) + 5'(dut.untagged_q) + 5'(tag_return));
      a_offer_in_time : assert (starve <= 3'(WaitMax));

      s_fresh_range : assert (32'(fresh_next) <= NumTags);
      s_pre_range : assert (32'(pre_count) <= PrefetchDepth);
      s_list_range : assert (32'(list_count) <= NumTags);
      s_list_ptrs : assert (IdxW'(dut.list_wr_ptr) == IdxW'(list_rd_ptr + IdxW'(list_count)));
      s_pre_ptrs : assert (IdxW'(dut.u_prefetch.wr_ptr) == IdxW'(pre_rd_ptr + IdxW'(pre_count)));
      s_pre_room : assert (32'(pre_count) + 32'(list_read_q) <= PrefetchDepth);
    end
  end

  // Every tag is in exactly one place: held, or once in the pool
  for (genvar t = 0; t < NumTags; t++) begin : g_place
    always_comb begin
      if (rst_n) a_one_place : assert (32'(copies[t]) + 32'(held[t]) == 1);
    end
  end

endmodule
