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

  // A result skips the FIFO only into an empty output register, so that the
  // FIFO's write enable does not wait for fetch_ready
  logic out_idle;

  assign out_idle = !split_wait && !fetch_valid;
  assign bypass = out_idle && !(refetch_valid && room) && !fifo_out_valid && result_valid;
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

  // The slot is taken from its own bits of the address, and the bits above
  // take the borrow through a select between their value and their value less
  // one, so that no carry runs the whole 64 bits
  localparam int unsigned SlotLow = 6;
  localparam int unsigned SlotHigh = SlotLow + QptrW;
  localparam int unsigned UpperW = HaddrW - SlotHigh;

  logic [QptrW:0] slot_diff;
  logic [UpperW-1:0] upper;
  logic [UpperW-1:0] upper_less;

  assign slot_diff = {1'b0, fetch_req.addr[SlotHigh-1:SlotLow]} - {1'b0, fetch_req.slot};
  assign upper = fetch_req.addr[HaddrW-1:SlotHigh];

  // Each bit of the decrement flips when every bit below it is zero
  always_comb begin
    for (int unsigned i = 0; i < UpperW; i++) begin
      logic [UpperW-1:0] below;
      below = '0;
      for (int unsigned b = 0; b < i; b++) below[b] = 1'b1;
      upper_less[i] = upper[i] ^ !(|(upper & below));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_addr <= '0;
    end else if (split_wait) begin
      base_addr <= {
        slot_diff[QptrW] ? upper_less : upper, slot_diff[QptrW-1:0], fetch_req.addr[SlotLow-1:0]
      };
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
      split_wait  <= 1'b0;
    end else if (fetch_valid && fetch_ready && second) begin
      fetch_req.addr <= base_addr;
      fetch_req.slot <= '0;
      second <= 1'b0;
    end else if (out_free) begin
      if (refetch_take) begin
        fetch_valid <= 1'b1;
        fetch_req <= refetch_req;
        second <= 1'b0;
      end else begin
        // An empty register takes the result's fields whether or not a result
        // is there, to keep result_valid off the load of every field
        fetch_valid <= (fifo_out_valid || bypass) && !next.split;
        second <= (fifo_out_valid || bypass) && next.split;
        split_wait <= (fifo_out_valid || bypass) && next.split;
        if (fifo_out_valid || out_idle) begin
          fetch_req <= next.read;
          if (next.split) fetch_req.count <= 4'd1;
        end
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
  a_base_addr :
  assert property (@(posedge clk) disable iff (!rst_n) split_wait |=> base_addr == $past(
      fetch_req.addr - HaddrW'({fetch_req.slot, 6'b0})
  ));
  a_split_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && result_split |-> result_read.count == 4'd2);
`endif

endmodule
