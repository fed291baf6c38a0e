// Entries of each function in one of the output queues
module tnv_cmd_fn_count
  import tnv_pkg::*;
#(
    parameter int unsigned NumFn = 1,
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [FnW-1:0] push_fn,
    input logic pop,
    input logic [FnW-1:0] pop_fn,
    output logic [NumFn-1:0] busy
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;

  // A push is counted a cycle late, because it comes late from the last
  // stage. The entry in the push register keeps its function busy meanwhile.
  logic [CountW-1:0] count[NumFn];
  logic push_q;
  logic [FnW-1:0] push_fn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
      push_fn_q <= '0;
    end else begin
      push_q <= push;
      if (push) push_fn_q <= push_fn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) count[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (push_q && 32'(push_fn_q) == f && !(pop && 32'(pop_fn) == f)) begin
          count[f] <= count[f] + 1'b1;
        end else if (pop && 32'(pop_fn) == f && !(push_q && 32'(push_fn_q) == f)) begin
          count[f] <= count[f] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      busy[f] = count[f] != '0 || (push_q && 32'(push_fn_q) == f);
    end
  end

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && 32'(pop_fn) < NumFn && !(push && push_fn == pop_fn) |-> busy[FnIdxW'(pop_fn)]);

  // The late count against one that takes the push at once
  logic [CountW-1:0] ref_count[NumFn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) ref_count[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (push && 32'(push_fn) == f && !(pop && 32'(pop_fn) == f)) begin
          ref_count[f] <= ref_count[f] + 1'b1;
        end else if (pop && 32'(pop_fn) == f && !(push && 32'(push_fn) == f)) begin
          ref_count[f] <= ref_count[f] - 1'b1;
        end
      end
    end
  end

  // One bit a function, checked by a single assertion
  logic [NumFn-1:0] busy_bad;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) busy_bad[f] = busy[f] != (ref_count[f] != '0);
  end

  a_busy_ref :
  assert property (@(posedge clk) disable iff (!rst_n) busy_bad == '0);
`endif

endmodule
