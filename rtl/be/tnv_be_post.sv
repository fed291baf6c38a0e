// Second stage of tnv_be. A GRANT or DONE taken by the response check reads
// the tag's function and transfer status here and is queued: a GRANT for
// tnv_cmd, or for a killed tag a TRANSFER_DONE back to the output, and a DONE
// as a completion. Tags freed without a DONE (dropped commands, tags of a
// flushed function) share the completion queue's input when no DONE needs it.
module tnv_be_post
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumFn = Cfg.num_fn,
    localparam int unsigned TagIdxW = (Cfg.num_tags > 1) ? $clog2(Cfg.num_tags) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic [TagIdxW-1:0] cmd_tag,
    input logic [FnW-1:0] cmd_fn,
    input logic td_valid,
    input logic [TagIdxW-1:0] td_tag,
    input tnv_status_t td_status,
    input logic rsp_grant,
    input logic rsp_done,
    input logic [TagW-1:0] rsp_tag,
    input tnv_be_payload_t rsp_payload,
    input logic rsp_xfer_failed,
    input logic rsp_killed,
    input logic rsp_kill_deletion,
    input logic [NumFn-1:0] flushing,
    input logic [NumFn-1:0] closing,
    output logic grant_s1,
    output logic [TagIdxW-1:0] tag_s1,
    output logic [FnW-1:0] fn_s1,
    output logic grant_fault,
    output logic grant_taken,
    output logic done_s1,
    input logic drop_valid,
    input logic [TagW-1:0] drop_tag,
    input logic [FnW-1:0] drop_fn,
    input logic drop_killed,
    input logic drop_deletion,
    input logic scan_free,
    input logic [TagIdxW-1:0] scan_tag,
    input logic [FnW-1:0] scan_fn,
    output logic grant_valid,
    input logic grant_ready,
    output tnv_grant_t grant,
    output logic kill_td_valid,
    input logic kill_td_ready,
    output logic [TagW-1:0] kill_td_tag,
    output logic [FnW-1:0] kill_td_fn,
    output tnv_status_t kill_td_status,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    output logic [FnW-1:0] cpl_fn
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned CountW = $clog2(NumTags + 1);

  // Status of a tag freed without a CQE, which tnv_cpl drops
  localparam tnv_status_t StopStatus = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'b00,
      sct: SctGeneric,
      sc: ScInternalError
  };

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    tnv_status_t status;
    logic [31:0] dw0;
  } cpl_entry_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    tnv_status_t status;
  } kill_td_t;

  // Abort Requested or Aborted due to SQ Deletion, the two kill statuses
  function automatic tnv_status_t kill_status(input logic deletion);
    tnv_status_t status;
    status = '0;
    status.sct = SctGeneric;
    status.sc = deletion ? ScAbortSqDeleted : ScAbortRequested;
    return status;
  endfunction

  logic grant_s1_q;
  logic done_s1_q;
  logic xfer_failed_s1_q;
  logic killed_s1_q;
  logic kill_del_s1_q;
  logic [TagW-1:0] tag_s1_q;
  tnv_be_payload_t payload_s1_q;
  logic [NumFn-1:0] flushing_q;
  logic [NumFn-1:0] shut_q;
  logic [31:0] flushing_all;
  logic [31:0] shut_all;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1_q <= 1'b0;
      done_s1_q <= 1'b0;
      flushing_q <= '0;
      shut_q <= '0;
    end else begin
      grant_s1_q <= rsp_grant;
      done_s1_q <= rsp_done;
      flushing_q <= flushing;
      shut_q <= flushing | closing;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_grant || rsp_done) begin
      tag_s1_q <= rsp_tag;
      payload_s1_q <= rsp_payload;
      xfer_failed_s1_q <= rsp_xfer_failed;
      killed_s1_q <= rsp_killed;
      kill_del_s1_q <= rsp_kill_deletion;
    end
  end

  // Both tables are written a cycle after the command or transfer end is
  // taken, to keep the output pick off the macros' pins. A GRANT or DONE of
  // the tag reads them two cycles or more after that, since the message has
  // to reach be_req first.
  logic cmd_we_q;
  logic [TagIdxW-1:0] cmd_tag_q;
  logic [FnW-1:0] cmd_fn_q;
  logic td_we_q;
  logic [TagIdxW-1:0] td_tag_q;
  tnv_status_t td_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_we_q <= 1'b0;
      td_we_q  <= 1'b0;
    end else begin
      cmd_we_q <= cmd_valid;
      td_we_q  <= td_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      cmd_tag_q <= cmd_tag;
      cmd_fn_q  <= cmd_fn;
    end
    if (td_valid) begin
      td_tag_q <= td_tag;
      td_status_q <= td_status;
    end
  end

  // Function by tag, written when the command is taken
  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(FnW)
  ) u_tag_fn (
      .clk(clk),
      .re(rsp_grant || rsp_done),
      .raddr(rsp_tag[TagIdxW-1:0]),
      .rdata(fn_s1),
      .we(cmd_we_q),
      .waddr(cmd_tag_q),
      .wdata(cmd_fn_q)
  );

  // Transfer status by tag, read back at DONE
  tnv_status_t xfer_status_rdata;

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(tnv_status_t))
  ) u_xfer_status (
      .clk(clk),
      .re(rsp_done),
      .raddr(rsp_tag[TagIdxW-1:0]),
      .rdata(xfer_status_rdata),
      .we(td_we_q),
      .waddr(td_tag_q),
      .wdata(td_status_q)
  );

  // A GRANT for a function whose FLUSH is outstanding, or whose tags are being
  // walked, is a fault. One taken while the function's FLUSH is on its way
  // out, up to the cycle FLUSH is taken, is dropped without a fault and its
  // tag waits on. Both masks are the state in the cycle the GRANT was taken,
  // and the dropped ones never reach the transfer count.
  assign flushing_all = 32'(flushing_q);
  assign shut_all = 32'(shut_q);
  assign grant_fault = grant_s1_q && flushing_all[fn_s1];
  assign grant_taken = grant_s1_q && !shut_all[fn_s1];
  assign grant_s1 = grant_s1_q;
  assign done_s1 = done_s1_q;
  assign tag_s1 = tag_s1_q[TagIdxW-1:0];

  tnv_grant_t grant_in;
  kill_td_t kill_td_in;
  kill_td_t kill_td_out;
  cpl_entry_t done_entry;
  cpl_entry_t free_entry;
  cpl_entry_t cpl_in;
  cpl_entry_t cpl_out;
  logic grant_push;
  logic kill_td_push;
  logic cpl_push;
  logic grant_in_ready;
  logic kill_td_in_ready;
  logic cpl_in_ready;
  logic [CountW-1:0] grant_count;
  logic [CountW-1:0] kill_td_count;
  logic [CountW-1:0] cpl_count;

  assign grant_push = grant_taken && !killed_s1_q;
  assign kill_td_push = grant_taken && killed_s1_q;

  assign grant_in.tag = tag_s1_q;
  assign grant_in.buf_addr = payload_s1_q.grant.buf_addr;
  assign grant_in.xfer_len = payload_s1_q.grant.xfer_len;

  assign kill_td_in.tag = tag_s1_q;
  assign kill_td_in.fn = fn_s1;
  assign kill_td_in.status = kill_status(kill_del_s1_q);

  // A kill wins, then the transfer's own error, then the back end's status
  always_comb begin
    done_entry.tag = tag_s1_q;
    done_entry.fn  = fn_s1;
    done_entry.dw0 = payload_s1_q.done.dw0;
    if (killed_s1_q) begin
      done_entry.status = kill_status(kill_del_s1_q);
    end else if (xfer_failed_s1_q) begin
      done_entry.status = xfer_status_rdata;
    end else begin
      done_entry.status = payload_s1_q.done.status;
    end
  end

  // Tags freed without DONE
  always_comb begin
    free_entry.dw0 = '0;
    if (drop_valid) begin
      free_entry.tag = drop_tag;
      free_entry.fn = drop_fn;
      free_entry.status = drop_killed ? kill_status(drop_deletion) : StopStatus;
    end else begin
      free_entry.tag = TagW'(scan_tag);
      free_entry.fn = scan_fn;
      free_entry.status = StopStatus;
    end
  end

  assign cpl_push = done_s1_q || drop_valid || scan_free;
  assign cpl_in   = done_s1_q ? done_entry : free_entry;

  // Queue inputs wait a cycle in registers, since the tag's function and the
  // flush check come late out of the macros. Every queue holds a place for
  // every tag, so nothing is ever held here.
  logic grant_push_q;
  logic kill_td_push_q;
  logic cpl_push_q;
  tnv_grant_t grant_in_q;
  kill_td_t kill_td_in_q;
  cpl_entry_t cpl_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_push_q <= 1'b0;
      kill_td_push_q <= 1'b0;
      cpl_push_q <= 1'b0;
    end else begin
      grant_push_q <= grant_push;
      kill_td_push_q <= kill_td_push;
      cpl_push_q <= cpl_push;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_push) grant_in_q <= grant_in;
    if (kill_td_push) kill_td_in_q <= kill_td_in;
    if (cpl_push) cpl_in_q <= cpl_in;
  end

  tnv_be_queue #(
      .data_t(tnv_grant_t),
      .Depth (NumTags)
  ) u_grant_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_push_q),
      .in_ready(grant_in_ready),
      .in_data(grant_in_q),
      .out_valid(grant_valid),
      .out_ready(grant_ready),
      .out_data(grant),
      .count(grant_count)
  );

  tnv_be_queue #(
      .data_t(kill_td_t),
      .Depth (NumTags)
  ) u_kill_td_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(kill_td_push_q),
      .in_ready(kill_td_in_ready),
      .in_data(kill_td_in_q),
      .out_valid(kill_td_valid),
      .out_ready(kill_td_ready),
      .out_data(kill_td_out),
      .count(kill_td_count)
  );

  assign kill_td_tag = kill_td_out.tag;
  assign kill_td_fn = kill_td_out.fn;
  assign kill_td_status = kill_td_out.status;

  tnv_be_queue #(
      .data_t(cpl_entry_t),
      .Depth (NumTags)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_push_q),
      .in_ready(cpl_in_ready),
      .in_data(cpl_in_q),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl_out),
      .count(cpl_count)
  );

  always_comb begin
    cpl_req = '0;
    cpl_req.has_tag = 1'b1;
    cpl_req.tag = cpl_out.tag;
    cpl_req.fn = cpl_out.fn;
    cpl_req.dw0 = cpl_out.dw0;
    cpl_req.status = cpl_out.status;
  end

  assign cpl_fn = cpl_out.fn;

`ifndef SYNTHESIS
  // Queues never overflow
  a_grant_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_push_q |-> grant_in_ready && 32'(grant_count) < NumTags);
  a_kill_td_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_td_push_q |-> kill_td_in_ready && 32'(kill_td_count) < NumTags);
  a_cpl_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_push_q |-> cpl_in_ready && 32'(cpl_count) < NumTags);

  // One completion source a cycle, and a killed tag never reaches tnv_cmd
  a_one_completion_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {done_s1_q, drop_valid, scan_free}
  ));
  a_killed_never_walks :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> !killed_s1_q);
  a_one_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsp_grant && rsp_done));
  a_table_written_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rsp_grant || rsp_done) |-> !(cmd_we_q && cmd_tag_q == rsp_tag[TagIdxW-1:0])
      && !(td_we_q && td_tag_q == rsp_tag[TagIdxW-1:0]));
`endif

endmodule
