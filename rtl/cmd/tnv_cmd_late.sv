// Completions of a deleting SQ's commands, held until the CONSUME over their
// slot has left for the queue context. Otherwise the last completion could let
// the Delete finish while that CONSUME is still on its way, and the CONSUME
// would then land on a deleted or newly created SQ.
module tnv_cmd_late
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter int unsigned NumFn = 1
) (
    input logic clk,
    input logic rst_n,

    // Completion and the fetch table slot of its command
    input logic push_valid,
    output logic push_ready,
    input tnv_cpl_req_t push_req,
    input logic [EntW-1:0] push_entry,
    input logic [SlotOffW-1:0] push_off,
    input logic push_consumed,

    // CONSUMEs as the fetch table decides them and as they leave the unit
    input logic cover_valid,
    input logic [EntW-1:0] cover_entry,
    input logic [SlotOffW:0] cover_upto,
    input logic consume_issue,
    input logic consume_sent,

    // Released completions
    output logic out_valid,
    input logic out_ready,
    output tnv_cpl_req_t out_req,
    output logic [NumFn-1:0] fn_busy
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned PendW = 2;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;

  logic [Depth-1:0] item_valid;
  tnv_cpl_req_t item_req[Depth];
  logic [EntW-1:0] item_entry[Depth];
  logic [SlotOffW-1:0] item_off[Depth];
  logic [Depth-1:0] item_covered;
  logic [PendW-1:0] item_wait[Depth];
  logic [PendW-1:0] item_wait_q[Depth];
  logic [Depth-1:0] item_extra_q;

  logic [IdxW-1:0] wr_ptr;
  logic [IdxW-1:0] rd_ptr;
  logic full;
  logic push;
  logic pop;

  // CONSUMEs decided but not yet handed to the queue context: the output
  // register of the fetch table and the two-deep operation queue
  logic [PendW-1:0] pend;
  logic [PendW-1:0] pend_kept;
  logic [PendW-1:0] pend_added;
  logic [PendW-1:0] pend_next;

  // consume_issue comes late from the fetch table's CONSUME pick, so both
  // counts are formed from registers and it only selects between them. An
  // item keeps the CONSUME issued in its cycle as a bit of its own beside the
  // wait count, since synthesis had merged that select back into the sum.
  assign pend_kept  = pend - PendW'(consume_sent);
  assign pend_added = pend_kept + 1'b1;
  assign pend_next  = consume_issue ? pend_added : pend_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend <= '0;
    else pend <= pend_next;
  end

  // Release in order. When the buffer is full and another completion waits,
  // the oldest one goes without waiting, since stalling the last stage could
  // hold back the refetched SQE that its CONSUME needs.
  assign full = item_valid[wr_ptr];
  assign push_ready = !full;
  assign push = push_valid && push_ready;
  logic valve;

  assign out_valid = item_valid[rd_ptr]
      && ((item_covered[rd_ptr] && item_wait[rd_ptr] == '0) || valve);
  assign out_req = item_req[rd_ptr];
  assign pop = out_valid && out_ready;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      item_wait[i] = item_wait_q[i] + PendW'(item_extra_q[i]);
    end
  end

  logic push_cover;
  assign push_cover = cover_valid && cover_entry == push_entry
      && {1'b0, push_off} < cover_upto;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid <= '0;
      item_covered <= '0;
      valve <= 1'b0;
      wr_ptr <= '0;
      rd_ptr <= '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        item_req[i] <= '0;
        item_entry[i] <= '0;
        item_off[i] <= '0;
        item_wait_q[i] <= '0;
      end
      item_extra_q <= '0;
    end else begin
      // Cover and count down
      for (int unsigned i = 0; i < Depth; i++) begin
        if (item_valid[i] && !item_covered[i] && cover_valid && cover_entry == item_entry[i]
            && {1'b0, item_off[i]} < cover_upto) begin
          item_covered[i] <= 1'b1;
          item_wait_q[i]  <= pend_kept;
          item_extra_q[i] <= consume_issue;
        end else if (item_covered[i] && item_wait[i] != '0 && consume_sent) begin
          item_wait_q[i]  <= item_wait[i] - 1'b1;
          item_extra_q[i] <= 1'b0;
        end
      end

      if (pop) valve <= 1'b0;
      else if (full && push_valid) valve <= 1'b1;

      if (pop) begin
        item_valid[rd_ptr] <= 1'b0;
        rd_ptr <= rd_ptr + 1'b1;
      end

      if (push) begin
        item_valid[wr_ptr] <= 1'b1;
        item_req[wr_ptr] <= push_req;
        item_entry[wr_ptr] <= push_entry;
        item_off[wr_ptr] <= push_off;
        item_covered[wr_ptr] <= push_consumed || push_cover;
        item_wait_q[wr_ptr] <= pend_kept;
        item_extra_q[wr_ptr] <= consume_issue;
        wr_ptr <= wr_ptr + 1'b1;
      end
    end
  end

  always_comb begin
    fn_busy = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (item_valid[i] && 32'(item_req[i].fn) < NumFn) fn_busy[FnIdxW'(item_req[i].fn)] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_pend_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume_issue && !consume_sent |-> pend != '1);
  a_pend_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) consume_sent |-> pend != '0 || consume_issue);

  // The wait counts against counts written from pend_next
  logic [PendW-1:0] wait_ref[Depth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < Depth; i++) wait_ref[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (item_valid[i] && !item_covered[i] && cover_valid && cover_entry == item_entry[i]
            && {1'b0, item_off[i]} < cover_upto) begin
          wait_ref[i] <= pend_next;
        end else if (item_covered[i] && wait_ref[i] != '0 && consume_sent) begin
          wait_ref[i] <= wait_ref[i] - 1'b1;
        end
      end
      if (push) wait_ref[wr_ptr] <= pend_next;
    end
  end

  // One bit an item, checked by a single assertion
  logic [Depth-1:0] wait_bad;

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      wait_bad[i] = item_valid[i] && item_wait[i] != wait_ref[i];
    end
  end

  a_wait_ref :
  assert property (@(posedge clk) disable iff (!rst_n) wait_bad == '0);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ));
`endif

endmodule
