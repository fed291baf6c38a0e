// Per-function bookkeeping of tnv_be for the reset sequences. We count the
// tags each function holds and its granted tags still owing TRANSFER_DONE,
// keep one outstanding bit per function for FLUSH and SHUTDOWN, and after
// FLUSH_DONE walk every tag once, one a cycle, freeing those of the flushed
// functions that still wait at the back end. A function is closing from the
// cycle its FLUSH is picked for the output until FLUSH is taken, and a GRANT
// of it taken meanwhile is dropped.
module tnv_be_flush
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumFn = Cfg.num_fn,
    localparam int unsigned TagIdxW = (Cfg.num_tags > 1) ? $clog2(Cfg.num_tags) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic tag_in_valid,
    input logic [TagIdxW-1:0] tag_in_tag,
    input logic [FnW-1:0] tag_in_fn,
    input logic tag_out_valid,
    input logic [FnW-1:0] tag_out_fn,
    input logic xfer_in_valid,
    input logic [FnW-1:0] xfer_in_fn,
    input logic xfer_now_valid,
    input logic [FnW-1:0] xfer_now_fn,
    input logic xfer_out_valid,
    input logic [FnW-1:0] xfer_out_fn,
    input logic flush_pick,
    input logic [FnW-1:0] pick_fn,
    input logic flush_sent,
    input logic shutdown_sent,
    input logic [FnW-1:0] sent_fn,
    input logic flush_done,
    input logic shutdown_done,
    input logic [FnW-1:0] done_fn,
    output logic [NumFn-1:0] flush_out,
    output logic [NumFn-1:0] shutdown_out,
    output logic [NumFn-1:0] flushing,
    output logic [NumFn-1:0] closing,
    output logic [NumFn-1:0] be_fn_tags,
    output logic [NumFn-1:0] be_fn_xfer,
    output logic [TagIdxW-1:0] scan_tag,
    output logic [FnW-1:0] scan_fn,
    input logic scan_busy,
    input logic scan_hold,
    input logic scan_push_ready,
    output logic scan_free
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned CountW = $clog2(NumTags + 1);

  logic [CountW-1:0] tags_q[NumFn];
  logic [CountW-1:0] xfer_q[NumFn];
  logic [NumFn-1:0] flush_q;
  logic [NumFn-1:0] shutdown_q;
  logic [NumFn-1:0] closing_q;
  logic [NumFn-1:0] pick_mask;
  logic [NumFn-1:0] scan_mask_q;

  // Held and granted tags per function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        tags_q[f] <= '0;
        xfer_q[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if ((tag_in_valid && 32'(tag_in_fn) == f) && !(tag_out_valid && 32'(tag_out_fn) == f)) begin
          tags_q[f] <= tags_q[f] + 1'b1;
        end else if (!(tag_in_valid && 32'(tag_in_fn) == f) &&
                     (tag_out_valid && 32'(tag_out_fn) == f)) begin
          tags_q[f] <= tags_q[f] - 1'b1;
        end
        if ((xfer_in_valid && 32'(xfer_in_fn) == f) &&
            !(xfer_out_valid && 32'(xfer_out_fn) == f)) begin
          xfer_q[f] <= xfer_q[f] + 1'b1;
        end else if (!(xfer_in_valid && 32'(xfer_in_fn) == f) &&
                     (xfer_out_valid && 32'(xfer_out_fn) == f)) begin
          xfer_q[f] <= xfer_q[f] - 1'b1;
        end
      end
    end
  end

  // A function's tags count as held until the walk that frees them is over.
  // The transfer count takes a GRANT a cycle after its function is read, so
  // the level adds the GRANT being counted and the one just read, and leaves
  // through a register of its own.
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      be_fn_tags[f] = (tags_q[f] != '0) || scan_mask_q[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_fn_xfer <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        be_fn_xfer[f] <= (xfer_q[f] != '0) || (xfer_in_valid && 32'(xfer_in_fn) == f) ||
            (xfer_now_valid && 32'(xfer_now_fn) == f);
      end
    end
  end

  // Closing, outstanding FLUSH and SHUTDOWN
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      pick_mask[f] = flush_pick && 32'(pick_fn) == f;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_q <= '0;
      flush_q <= '0;
      shutdown_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (pick_mask[f]) closing_q[f] <= 1'b1;
        else if (flush_sent && 32'(sent_fn) == f) closing_q[f] <= 1'b0;
        if (flush_sent && 32'(sent_fn) == f) flush_q[f] <= 1'b1;
        else if (flush_done && 32'(done_fn) == f) flush_q[f] <= 1'b0;
        if (shutdown_sent && 32'(sent_fn) == f) shutdown_q[f] <= 1'b1;
        else if (shutdown_done && 32'(done_fn) == f) shutdown_q[f] <= 1'b0;
      end
    end
  end

  assign flush_out = flush_q;
  assign shutdown_out = shutdown_q;
  assign flushing = flush_q | scan_mask_q;
  assign closing = closing_q | pick_mask;

  // Tag walk. A FLUSH_DONE during a walk restarts the count, so every tag is
  // seen once more with the new function in the mask.
  logic [TagIdxW-1:0] read_index_q;
  logic [CountW-1:0] left_q;
  logic check_valid_q;
  logic [TagIdxW-1:0] check_tag_q;
  logic [FnW-1:0] check_fn;
  logic [31:0] mask_all;
  logic check_match;
  logic check_stall;
  logic read_go;
  logic walk_end;

  assign mask_all = 32'(scan_mask_q);
  assign check_match = check_valid_q && mask_all[check_fn];
  assign scan_free = check_match && scan_busy && !scan_hold && scan_push_ready;
  assign check_stall = check_match && (scan_hold || (scan_busy && !scan_push_ready));
  assign read_go = (scan_mask_q != '0) && (left_q != '0) && !check_stall;
  assign walk_end = (scan_mask_q != '0) && (left_q == '0) && !(check_valid_q && check_stall);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
      left_q <= '0;
      check_valid_q <= 1'b0;
      check_tag_q <= '0;
      scan_mask_q <= '0;
    end else begin
      if (read_go) begin
        read_index_q <= (32'(read_index_q) == NumTags - 1) ? '0 : read_index_q + 1'b1;
        check_tag_q  <= read_index_q;
      end
      if (!check_stall) check_valid_q <= read_go;
      if (flush_done) begin
        left_q <= CountW'(NumTags);
      end else if (read_go) begin
        left_q <= left_q - 1'b1;
      end
      if (flush_done) begin
        for (int unsigned f = 0; f < NumFn; f++) begin
          if (32'(done_fn) == f) scan_mask_q[f] <= 1'b1;
        end
      end else if (walk_end) begin
        scan_mask_q <= '0;
      end
    end
  end

  // Function of each tag, written when tnv_be takes the command. The read
  // data holds while the check stalls.
  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(FnW)
  ) u_fn (
      .clk(clk),
      .re(read_go),
      .raddr(read_index_q),
      .rdata(check_fn),
      .we(tag_in_valid),
      .waddr(tag_in_tag),
      .wdata(tag_in_fn)
  );

  assign scan_tag = check_tag_q;
  assign scan_fn  = check_fn;

`ifndef SYNTHESIS
  // One bit a function for each rule, each rule checked by one assertion
  logic [NumFn-1:0] tags_bad;
  logic [NumFn-1:0] xfer_bad;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      tags_bad[f] = !(32'(tags_q[f]) <= NumTags && !(tag_out_valid && 32'(tag_out_fn) == f &&
          tags_q[f] == '0 && !(tag_in_valid && 32'(tag_in_fn) == f)));
      xfer_bad[f] = !(xfer_q[f] <= tags_q[f] && !(xfer_out_valid && 32'(xfer_out_fn) == f &&
          xfer_q[f] == '0 && !(xfer_in_valid && 32'(xfer_in_fn) == f)));
    end
  end

  a_tags_range :
  assert property (@(posedge clk) disable iff (!rst_n) tags_bad == '0);
  a_xfer_range :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_bad == '0);

  a_functions_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tag_in_valid |-> 32'(tag_in_fn) < NumFn) and (xfer_in_valid |-> 32'(xfer_in_fn) < NumFn) and
      (flush_sent || shutdown_sent |-> 32'(sent_fn) < NumFn));
  logic [31:0] flush_all;
  logic [31:0] shutdown_all;

  assign flush_all = 32'(flush_q);
  assign shutdown_all = 32'(shutdown_q);

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_done |-> flush_all[done_fn]) and (shutdown_done |-> shutdown_all[done_fn]));
  a_free_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) scan_free |-> scan_mask_q != '0);

  // FLUSH leaves only once every granted transfer of its function has sent
  // TRANSFER_DONE, and is picked only from an empty closing state
  logic [NumFn-1:0] xfer_owed;
  logic [31:0] xfer_owed_all;
  logic [31:0] closing_all;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      xfer_owed[f] = (xfer_q[f] != '0) || (xfer_in_valid && 32'(xfer_in_fn) == f) ||
          (xfer_now_valid && 32'(xfer_now_fn) == f);
    end
  end

  assign xfer_owed_all = 32'(xfer_owed);
  assign closing_all   = 32'(closing_q);

  a_flush_after_transfers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_pick || flush_sent) |-> !xfer_owed_all[flush_pick ? pick_fn : sent_fn]);
  a_flush_sent_closing :
  assert property (@(posedge clk) disable iff (!rst_n) flush_sent |-> closing_all[sent_fn]);
  a_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_pick |-> !closing_all[pick_fn] && 32'(pick_fn) < NumFn);
`endif

endmodule
