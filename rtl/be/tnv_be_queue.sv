// Queue in a two-port RAM with a small flop buffer in front of the output
module tnv_be_queue #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 256,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input data_t in_data,
    output logic out_valid,
    input logic out_ready,
    output data_t out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned BufDepth = 4;
  localparam int unsigned BufCountW = $clog2(BufDepth + 1);

  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic read_pending_q;
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [Width-1:0] ram_rdata;
  logic buf_in_valid;
  logic buf_in_ready;
  data_t buf_in_data;
  logic [BufCountW-1:0] buf_count;
  logic buf_has_room;

  function automatic logic [AddrW-1:0] next_ptr(input logic [AddrW-1:0] ptr);
    return (ptr == AddrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready = (count != CountW'(Depth));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Reads in flight hold a buffer slot, so the buffer never overflows
  assign buf_has_room = (32'(buf_count) + 32'(read_pending_q)) < BufDepth;

  // An entry skips the RAM while the RAM holds nothing older
  assign bypass = push && (ram_count_q == '0) && !read_pending_q && buf_has_room;
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count_q != '0) && buf_has_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      count <= '0;
    end else begin
      if (ram_write) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (ram_read) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (ram_write && !ram_read) ram_count_q <= ram_count_q + 1'b1;
      else if (ram_read && !ram_write) ram_count_q <= ram_count_q - 1'b1;
      read_pending_q <= ram_read;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  tnv_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk(clk),
      .re(ram_read),
      .raddr(rd_ptr_q),
      .rdata(ram_rdata),
      .we(ram_write),
      .waddr(wr_ptr_q),
      .wdata(in_data)
  );

  assign buf_in_valid = bypass || read_pending_q;
  assign buf_in_data  = read_pending_q ? data_t'(ram_rdata) : in_data;

  tnv_fifo #(
      .data_t(data_t),
      .Depth (BufDepth)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(buf_in_valid),
      .in_ready(buf_in_ready),
      .in_data(buf_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(buf_count)
  );

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_count_q < CountW'(Depth));
  a_buf_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) buf_in_valid |-> buf_in_ready);
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(ram_count_q) + 32'(read_pending_q) + 32'(buf_count));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
