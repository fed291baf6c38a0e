// Burst buffer of the host write engine.
// Mover bursts and transfer end tokens are taken in order, and each burst's
// W beats are collected in a RAM of two whole bursts. A burst is offered to the
// engine only once its last beat is in, so its AW never goes out ahead of data
// that may be slow to come, and a token is offered as soon as it is at the head.
// A mover beat without a strobe is counted but not kept, and the burst goes out
// cut to its kept beats, or not at all when it kept none. The beats leave in the
// same order through a short queue of registered reads.
module tnv_dma_wr_buf
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_aw_valid,
    output logic in_aw_ready,
    input dma_hwr_burst_t in_aw,
    input logic in_drop,
    input logic in_w_valid,
    output logic in_w_ready,
    input dma_wbeat_t in_w,
    output logic out_aw_valid,
    input logic out_aw_ready,
    output dma_hwr_burst_t out_aw,
    output logic out_drop,
    output logic out_discard,
    output logic out_w_valid,
    input logic out_w_ready,
    output dma_wbeat_t out_w,
    output logic idle
);

  localparam int unsigned ItemDepth = 16;
  localparam int unsigned BufBeats = 2 << BurstLenW;
  localparam int unsigned AddrW = $clog2(BufBeats);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned ItemCountW = $clog2(ItemDepth + 1);
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);

  // Items in mover order, each with the drop flag of its intake
  typedef struct packed {
    logic drop;
    dma_hwr_burst_t aw;
  } item_t;

  item_t item_in;
  item_t item_head;
  logic item_push;
  logic item_ready;
  logic item_valid;
  logic item_pop;
  logic [ItemCountW-1:0] item_count;

  // Lengths of the bursts still being filled
  logic len_push;
  logic len_ready;
  logic len_valid;
  logic len_pop;
  logic [BurstLenW-1:0] len_head;
  logic [ItemCountW-1:0] len_count;

  assign in_aw_ready = item_ready && len_ready;
  assign item_push = in_aw_valid && in_aw_ready;
  assign len_push = item_push && !in_aw.token;
  assign item_in = '{drop: in_drop, aw: in_aw};

  tnv_fifo #(
      .data_t(item_t),
      .Depth (ItemDepth)
  ) u_item (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(item_push),
      .in_ready(item_ready),
      .in_data(item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data(item_head),
      .count(item_count)
  );

  tnv_fifo #(
      .data_t(logic [BurstLenW-1:0]),
      .Depth (ItemDepth)
  ) u_len (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(len_push),
      .in_ready(len_ready),
      .in_data(in_aw.last_beat),
      .out_valid(len_valid),
      .out_ready(len_pop),
      .out_data(len_head),
      .count(len_count)
  );

  // Fill
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] used;
  logic [BurstLenW-1:0] fill_beat;
  logic fill_take;
  logic fill_keep;
  logic fill_last;
  logic [BurstLenW:0] kept_q;
  logic [BurstLenW:0] kept_total;
  logic [ItemCountW-1:0] full_bursts;
  logic burst_out;

  assign used = wr_ptr - rd_ptr;
  assign in_w_ready = len_valid && (used != PtrW'(BufBeats));
  assign fill_take = in_w_valid && in_w_ready;
  assign fill_keep = fill_take && (in_w.strb != '0);
  assign fill_last = (fill_beat == len_head);
  assign len_pop = fill_take && fill_last;
  assign kept_total = kept_q + (BurstLenW + 1)'(fill_keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      fill_beat <= '0;
      kept_q <= '0;
    end else if (fill_take) begin
      if (fill_keep) wr_ptr <= wr_ptr + 1'b1;
      fill_beat <= fill_last ? '0 : fill_beat + 1'b1;
      kept_q <= fill_last ? '0 : kept_total;
    end
  end

  // Kept beats of each full burst
  logic [BurstLenW:0] kept_head;
  logic kept_room;
  logic kept_valid;
  logic kept_none;
  logic discard;

  tnv_fifo #(
      .data_t(logic [BurstLenW:0]),
      .Depth (ItemDepth)
  ) u_kept (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(len_pop),
      .in_ready(kept_room),
      .in_data(kept_total),
      .out_valid(kept_valid),
      .out_ready(burst_out),
      .out_data(kept_head),
      .count(full_bursts)
  );

  // Offer. A burst that kept no beat leaves without an AW.
  assign kept_none = (kept_head == '0);
  assign discard = item_valid && !item_head.aw.token && kept_valid && kept_none;
  assign out_aw_valid = item_valid && (item_head.aw.token || (kept_valid && !kept_none));
  assign out_drop = item_head.drop;
  assign out_discard = discard;
  assign item_pop = (out_aw_valid && out_aw_ready) || discard;
  assign burst_out = item_pop && !item_head.aw.token;

  always_comb begin
    out_aw = item_head.aw;
    if (!item_head.aw.token) out_aw.last_beat = BurstLenW'(kept_head - 1'b1);
  end

  // Drain through registered reads
  logic ram_read;
  logic read_q;
  dma_wbeat_t ram_rdata;
  logic prefetch_ready;
  logic [PrefetchCountW-1:0] prefetch_count;

  assign ram_read = (used != '0) &&
      (32'(prefetch_count) + 32'(read_q) < PrefetchDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      read_q <= 1'b0;
    end else begin
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      read_q <= ram_read;
    end
  end

  tnv_ram_1r1w #(
      .Depth(BufBeats),
      .Width($bits(dma_wbeat_t))
  ) u_ram (
      .clk(clk),
      .re(ram_read),
      .raddr(rd_ptr[AddrW-1:0]),
      .rdata(ram_rdata),
      .we(fill_keep),
      .waddr(wr_ptr[AddrW-1:0]),
      .wdata(in_w)
  );

  tnv_fifo #(
      .data_t(dma_wbeat_t),
      .Depth (PrefetchDepth)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(read_q),
      .in_ready(prefetch_ready),
      .in_data(ram_rdata),
      .out_valid(out_w_valid),
      .out_ready(out_w_ready),
      .out_data(out_w),
      .count(prefetch_count)
  );

  assign idle = !item_valid && (used == '0) && !read_q && !out_w_valid;

`ifndef SYNTHESIS
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> prefetch_ready);
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used <= PtrW'(BufBeats));
  a_full_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(full_bursts) + 32'(len_count) <= 32'(item_count));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_aw_valid && !out_aw_ready |=> out_aw_valid && $stable(
      out_aw
  ));
  a_kept_room :
  assert property (@(posedge clk) disable iff (!rst_n) len_pop |-> kept_room);
  // Strobes are only ever cleared from some beat of a transfer on, so the
  // kept beats are the burst's first ones
  a_kept_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_keep |-> kept_q == (BurstLenW + 1)'(fill_beat));
  a_out_burst_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_aw_valid && !out_aw.token |-> 32'(kept_head) <= 32'(item_head.aw.last_beat) + 1);
  a_out_beat_has_byte :
  assert property (@(posedge clk) disable iff (!rst_n) out_w_valid |-> out_w.strb != '0);
  a_in_aw_burst_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_aw_valid && !in_aw.token |-> 32'(in_aw.addr[11:6]) + 32'(in_aw.last_beat) < 64);
`endif

endmodule
