// SQE reads to tnv_dma: Fetch results and refetches into one output register
module tnv_arb_reads
  import tnv_pkg::*;
#(
    parameter int unsigned FifoDepth = 8,
    localparam int unsigned CountW = $clog2(FifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic result_valid,
    input tnv_fetch_req_t result_read,
    input logic result_split,
    input logic room,
    input logic refetch_valid,
    output logic refetch_ready,
    input tnv_fetch_req_t refetch_req,
    output logic fetch_valid,
    input logic fetch_ready,
    output tnv_fetch_req_t fetch_req,
    output logic [CountW-1:0] queued
);

  typedef struct packed {
    tnv_fetch_req_t read;
    logic split;
  } entry_t;

  entry_t result_entry;
  entry_t fifo_head;
  entry_t next;
  logic   fifo_in_ready;
  logic   fifo_out_valid;
  logic   fifo_push;
  logic   fifo_pop;
  logic   second;
  logic   out_free;
  logic   refetch_take;
  logic   bypass;
  logic   split_wait;

  assign result_entry = '{read: result_read, split: result_split};
  assign out_free = !split_wait && (!fetch_valid || (fetch_ready && !second));
  assign refetch_ready = out_free && room;
  assign refetch_take = refetch_valid && refetch_ready;
  assign fifo_pop = out_free && !refetch_take && fifo_out_valid;
  assign bypass = out_free && !refetch_take && !fifo_out_valid && result_valid;
  assign fifo_push = result_valid && !bypass;
  assign next = fifo_out_valid ? fifo_head : result_entry;

  tnv_fifo #(
      .data_t(entry_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(fifo_push),
      .in_ready(fifo_in_ready),
      .in_data(result_entry),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_head),
      .count(queued)
  );

  // A wrap split goes out as slot size-1, then slot 0 at the queue base. The
  // first read waits a cycle in the output register while the base is worked
  // out, so that the ready of the first read only selects it.
  logic [HaddrW-1:0] base_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_addr <= '0;
    end else if (split_wait) begin
      base_addr <= fetch_req.addr - HaddrW'({fetch_req.slot, 6'b0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      fetch_req <= '0;
      second <= 1'b0;
      split_wait <= 1'b0;
    end else if (split_wait) begin
      fetch_valid <= 1'b1;
      split_wait <= 1'b0;
    end else if (fetch_valid && fetch_ready && second) begin
      fetch_req.addr <= base_addr;
      fetch_req.slot <= '0;
      second <= 1'b0;
    end else if (out_free) begin
      if (refetch_take) begin
        fetch_valid <= 1'b1;
        fetch_req <= refetch_req;
        second <= 1'b0;
      end else if (fifo_out_valid || result_valid) begin
        fetch_valid <= !next.split;
        fetch_req   <= next.read;
        if (next.split) fetch_req.count <= 4'd1;
        second <= next.split;
        split_wait <= next.split;
      end else begin
        fetch_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch_req
  ));
  a_split_waits :
  assert property (@(posedge clk) disable iff (!rst_n) split_wait |-> !fetch_valid && second);
  a_split_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_split |-> result_read.count == 4'd2);
`endif

endmodule
