// Output queues of tnv_cmd: back-end commands, completions and queue context
// operations, each merged from its sources in a fixed order, and the count of
// each function's entries in them.
module tnv_cmd_out
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned OutDepth = 4,
    localparam int unsigned OutCountW = $clog2(OutDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Back-end commands
    input logic be_push,
    input tnv_be_cmd_t be_push_data,
    output logic be_in_ready,
    output logic [OutCountW-1:0] be_count,
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output tnv_be_cmd_t be_cmd,

    // Completions of the last stage, with the fetch table slot of a deleting
    // SQ's command
    input logic c_cpl,
    input tnv_cpl_req_t c_cpl_data,
    input logic c_deleting,
    input logic [EntW-1:0] c_entry,
    input logic [SlotOffW-1:0] c_off,
    input logic c_consumed,
    output logic cpl_in_ready,
    output logic late_in_ready,
    output logic front_in_ready,

    // Other completions
    input logic admin_cpl_valid,
    output logic admin_cpl_ready,
    input tnv_cpl_req_t admin_cpl,
    input logic event_cpl_valid,
    output logic event_cpl_ready,
    input tnv_cpl_req_t event_cpl,
    input logic orphan_valid,
    output logic orphan_ready,
    input logic [TagW-1:0] orphan_tag,
    input logic [FnW-1:0] orphan_fn,
    input logic orphan_deleting,
    input logic [EntW-1:0] orphan_entry,
    input logic [SlotOffW-1:0] orphan_off,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,

    // CONSUMEs as the fetch table decides them
    input logic cover_valid,
    input logic [EntW-1:0] cover_entry,
    input logic [SlotOffW:0] cover_upto,
    input logic consume_issue,

    // Queue context operations
    input logic admin_qop_valid,
    output logic admin_qop_ready,
    input tnv_qop_t admin_qop,
    input logic rewind_valid,
    output logic rewind_ready,
    input tnv_qop_t rewind_qop,
    input logic consume_valid,
    output logic consume_ready,
    input tnv_qop_t consume_qop,
    input logic unreserve_valid,
    output logic unreserve_ready,
    input tnv_qop_t unreserve_qop,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,

    // Functions with entries here
    output logic [Cfg.num_fn-1:0] fn_busy
);

  // Back-end commands

  tnv_fifo #(
      .data_t(tnv_be_cmd_t),
      .Depth (OutDepth)
  ) u_be_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(be_push),
      .in_ready(be_in_ready),
      .in_data(be_push_data),
      .out_valid(be_cmd_valid),
      .out_ready(be_cmd_ready),
      .out_data(be_cmd),
      .count(be_count)
  );

  // Completions
  logic cpl_push;
  tnv_cpl_req_t cpl_push_data;
  logic [OutCountW-1:0] cpl_count_unused;

  tnv_fifo #(
      .data_t(tnv_cpl_req_t),
      .Depth (OutDepth)
  ) u_cpl_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(cpl_push),
      .in_ready(cpl_in_ready),
      .in_data(cpl_push_data),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl_req),
      .count(cpl_count_unused)
  );

  // Completions: the last stage first, then the late and front buffers, the
  // executor, events and orphans
  logic c_cpl_direct;
  logic late_valid;
  tnv_cpl_req_t late_req;
  logic front_valid;
  tnv_cpl_req_t front_req;

  tnv_cpl_req_t orphan_cpl;
  logic late_push_c;
  logic late_push_o;

  assign c_cpl_direct = c_cpl && !c_deleting;
  assign orphan_ready = orphan_deleting ? late_in_ready && !late_push_c
      : cpl_in_ready && !c_cpl_direct && !late_valid && !front_valid && !admin_cpl_valid
      && !event_cpl_valid;

  always_comb begin
    orphan_cpl = '0;
    orphan_cpl.has_tag = 1'b1;
    orphan_cpl.tag = orphan_tag;
    orphan_cpl.fn = orphan_fn;
    orphan_cpl.status = status_of(SctGeneric, ScAbortMissingFused);
  end

  // The slot of the decoded command stands for its partner's too, which is
  // never later
  logic late_ready;
  logic consume_sent;
  logic [Cfg.num_fn-1:0] late_fn_busy;

  // A Compare left alone by its REWIND on a deleting SQ waits here too, behind
  // the last stage's own completions
  assign late_push_c = c_cpl && c_deleting && late_in_ready;
  assign late_push_o = orphan_valid && orphan_deleting && !late_push_c;
  assign consume_sent = qop_valid && qop_ready && qop.op == QopConsume;
  assign late_ready = cpl_in_ready && !c_cpl_direct;

  tnv_cmd_late #(
      .Depth(8),
      .NumFn(Cfg.num_fn)
  ) u_late (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(late_push_c || late_push_o),
      .push_ready(late_in_ready),
      .push_req(late_push_c ? c_cpl_data : orphan_cpl),
      .push_entry(late_push_c ? c_entry : orphan_entry),
      .push_off(late_push_c ? c_off : orphan_off),
      .push_consumed(late_push_c && c_consumed),
      .cover_valid(cover_valid),
      .cover_entry(cover_entry),
      .cover_upto(cover_upto),
      .consume_issue(consume_issue),
      .consume_sent(consume_sent),
      .out_valid(late_valid),
      .out_ready(late_ready),
      .out_req(late_req),
      .fn_busy(late_fn_busy)
  );

  // Front buffer, for a deleting SQ's completion that finds the late buffer
  // full and whose CONSUME needs nothing more from the pipeline. The last
  // stage sends one here only while there is room.
  logic front_push;
  logic front_ready;
  logic [Cfg.num_fn-1:0] front_fn_busy;

  assign front_push = c_cpl && c_deleting && !late_in_ready;
  assign front_ready = cpl_in_ready && !c_cpl_direct && !late_valid;

  tnv_cmd_late #(
      .Depth(2),
      .NumFn(Cfg.num_fn)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(front_push),
      .push_ready(front_in_ready),
      .push_req(c_cpl_data),
      .push_entry(c_entry),
      .push_off(c_off),
      .push_consumed(c_consumed),
      .cover_valid(cover_valid),
      .cover_entry(cover_entry),
      .cover_upto(cover_upto),
      .consume_issue(consume_issue),
      .consume_sent(consume_sent),
      .out_valid(front_valid),
      .out_ready(front_ready),
      .out_req(front_req),
      .fn_busy(front_fn_busy)
  );

  assign admin_cpl_ready = cpl_in_ready && !c_cpl_direct && !late_valid && !front_valid;
  assign event_cpl_ready = cpl_in_ready && !c_cpl_direct && !late_valid && !front_valid
      && !admin_cpl_valid;
  assign cpl_push = cpl_in_ready && (c_cpl_direct || late_valid || front_valid || admin_cpl_valid
      || event_cpl_valid || (orphan_valid && !orphan_deleting));
  always_comb begin
    if (c_cpl_direct) begin
      cpl_push_data = c_cpl_data;
    end else if (late_valid) begin
      cpl_push_data = late_req;
    end else if (front_valid) begin
      cpl_push_data = front_req;
    end else if (admin_cpl_valid) begin
      cpl_push_data = admin_cpl;
    end else if (event_cpl_valid) begin
      cpl_push_data = event_cpl;
    end else begin
      cpl_push_data = orphan_cpl;
    end
  end

  // Queue context operations: executor, REWIND, CONSUME, reservation returns
  logic qop_push;
  tnv_qop_t qop_push_data;
  logic qop_in_ready;
  logic [1:0] qop_count_unused;

  assign admin_qop_ready = qop_in_ready;
  assign rewind_ready = qop_in_ready && !admin_qop_valid;
  assign consume_ready = qop_in_ready && !admin_qop_valid && !rewind_valid;
  assign unreserve_ready = qop_in_ready && !admin_qop_valid && !rewind_valid && !consume_valid;
  assign qop_push = qop_in_ready
      && (admin_qop_valid || rewind_valid || consume_valid || unreserve_valid);
  always_comb begin
    if (admin_qop_valid) qop_push_data = admin_qop;
    else if (rewind_valid) qop_push_data = rewind_qop;
    else if (consume_valid) qop_push_data = consume_qop;
    else qop_push_data = unreserve_qop;
  end

  tnv_fifo #(
      .data_t(tnv_qop_t),
      .Depth (2)
  ) u_qop_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(qop_push),
      .in_ready(qop_in_ready),
      .in_data(qop_push_data),
      .out_valid(qop_valid),
      .out_ready(qop_ready),
      .out_data(qop),
      .count(qop_count_unused)
  );

  // Functions with work here. The output queues count their entries per
  // function; every payload carries its function.
  logic [Cfg.num_fn-1:0] be_fn_busy;
  logic [Cfg.num_fn-1:0] cpl_fn_busy;
  logic [Cfg.num_fn-1:0] qop_fn_busy;

  tnv_cmd_fn_count #(
      .NumFn(Cfg.num_fn),
      .Depth(OutDepth)
  ) u_be_count (
      .clk(clk),
      .rst_n(rst_n),
      .push(be_push && be_in_ready),
      .push_fn(be_push_data.fn),
      .pop(be_cmd_valid && be_cmd_ready),
      .pop_fn(be_cmd.fn),
      .busy(be_fn_busy)
  );

  tnv_cmd_fn_count #(
      .NumFn(Cfg.num_fn),
      .Depth(OutDepth)
  ) u_cpl_count (
      .clk(clk),
      .rst_n(rst_n),
      .push(cpl_push),
      .push_fn(cpl_push_data.fn),
      .pop(cpl_valid && cpl_ready),
      .pop_fn(cpl_req.fn),
      .busy(cpl_fn_busy)
  );

  tnv_cmd_fn_count #(
      .NumFn(Cfg.num_fn),
      .Depth(2)
  ) u_qop_count (
      .clk(clk),
      .rst_n(rst_n),
      .push(qop_push),
      .push_fn(qop_push_data.fn),
      .pop(qop_valid && qop_ready),
      .pop_fn(qop.fn),
      .busy(qop_fn_busy)
  );

  assign fn_busy = be_fn_busy | cpl_fn_busy | qop_fn_busy | late_fn_busy | front_fn_busy;

`ifndef SYNTHESIS
  a_cpl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) c_cpl_direct |-> cpl_in_ready);
  a_late_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_cpl && c_deleting |-> late_in_ready || front_in_ready);
  a_be_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) be_push |-> be_in_ready);
  a_be_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_cmd_valid && !be_cmd_ready |=> be_cmd_valid && $stable(
      be_cmd
  ));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_req
  ));
  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
`endif

endmodule
