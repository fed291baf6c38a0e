// Command unit. SQE beats from the reorder buffer pass the fetch table and a
// two-stage check pipeline, and the last stage gives each command its tag and
// hands it on. This level holds the output queues and merges the completion
// and queue context streams of the last stage, the executor and the events.
module tnv_cmd
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic [Cfg.num_fn-1:0] fn_stop,
    output logic [Cfg.num_fn-1:0] cmd_fn_busy,
    output tnv_arb_weights_t arb_weights[Cfg.num_fn],
    output logic [15:0] coalesce[Cfg.num_fn],
    output logic [Cfg.num_vec-1:0] vec_cd,
    input logic sqe_valid,
    output logic sqe_ready,
    input tnv_hrd_beat_t sqe_beat,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    input tnv_qres_t qres,
    output logic [1:0] tag_return,
    output logic [FnW-1:0] tag_return_fn[2],
    output logic [1:0] tag_return_admin,
    output logic fetch_entry_free,
    output logic refetch_valid,
    input logic refetch_ready,
    output tnv_fetch_req_t refetch_req,
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output tnv_be_cmd_t be_cmd,
    input logic grant_valid,
    output logic grant_ready,
    input tnv_grant_t grant,
    input logic [Cfg.num_fn-1:0] xfer_fn_room,
    output logic xfer_valid,
    input logic xfer_ready,
    output tnv_xfer_t xfer,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    output logic tagtab_valid,
    output tnv_tagtab_t tagtab,
    input logic tag_free_valid,
    input logic [TagW-1:0] tag_free,
    input logic reg_event_valid,
    output logic reg_event_ready,
    input tnv_event_t reg_event,
    input logic fw_event_valid,
    output logic fw_event_ready,
    input tnv_event_t fw_event,
    input logic ns_wr_valid,
    input tnv_be_ns_t ns_wr,
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    output logic event_ack_valid,
    input logic event_ack_ready,
    output logic [FnW-1:0] event_ack_fn,
    output logic [31:0] event_ack_dw0,
    input logic event_ack_sent_valid,
    input logic [FnW-1:0] event_ack_sent_fn,
    input logic [Cfg.num_fn-1:0] cpl_aer_done,
    input logic [Cfg.num_fn-1:0] cpl_aer_written,
    output logic kill_req_valid,
    input logic kill_req_ready,
    output tnv_kill_req_t kill_req,
    input logic kill_rsp_valid,
    input tnv_kill_rsp_t kill_rsp
);

  localparam int unsigned TagIdxW = $clog2(Cfg.num_tags);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);
  localparam int unsigned SqGroups = (Cfg.num_q + SqGroupSize - 1) / SqGroupSize;

  // Input register
  logic a_valid;
  logic a_take;
  tnv_hrd_beat_t a_beat;
  tnv_fetch_ctx_t a_ctx;
  logic advance;

  tnv_skid #(
      .data_t(tnv_hrd_beat_t)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sqe_valid),
      .in_ready(sqe_ready),
      .in_data(sqe_beat),
      .out_valid(a_valid),
      .out_ready(advance),
      .out_data(a_beat)
  );

  assign a_ctx  = tnv_fetch_ctx_t'(a_beat.ctx);
  assign a_take = a_valid && advance;

  // Tag given in the last stage, also kept by the fetch table
  logic alloc_ready;
  logic [TagW-1:0] alloc_tag;

  // Fetch table
  logic [Cfg.num_q-1:0] cq_small;
  logic a_normal;
  logic [EntW-1:0] a_entry;
  logic [SlotOffW-1:0] a_off;
  logic a_first;
  logic a_last;
  logic a_retry;
  logic a_at_tail;
  logic a_small_cq;

  logic settle_valid;
  logic start_valid;
  logic fix_valid;
  logic query_next_bad;
  logic query_next_done;
  logic [EntW-1:0] query_next_entry;
  logic [SlotOffW-1:0] query_next_off;
  logic query_prev_bad;
  logic [EntW-1:0] query_prev_entry;
  logic [SlotOffW-1:0] query_prev_off;
  logic query_consumed;
  logic query_front;
  logic query_bounce_ok;
  logic bounce;
  logic front_in_ready;
  logic cover_valid;
  logic [EntW-1:0] cover_entry;
  logic [SlotOffW:0] cover_upto;
  logic consume_issue;
  logic late_in_ready;
  logic [Cfg.num_q-1:0] sq_deleting;
  logic [Cfg.num_fn-1:0] delete_unchecked;
  logic rewind_start;
  logic link_set;
  logic link_take;
  logic query_later;
  logic [EntW-1:0] query_later_entry;
  logic query_rewind_busy;
  logic query_link_valid;
  logic [TagW-1:0] query_link_tag;

  logic drop_valid;
  logic drop_ready;
  logic [TagW-1:0] drop_tag;
  logic orphan_valid;
  logic orphan_ready;
  logic [TagW-1:0] orphan_tag;
  logic [FnW-1:0] orphan_fn;
  logic [QidW-1:0] orphan_sq;
  logic [EntW-1:0] orphan_entry;
  logic [SlotOffW-1:0] orphan_off;
  logic [Cfg.num_fn-1:0] fetch_fn_busy;

  logic consume_valid;
  logic consume_ready;
  tnv_qop_t consume_qop;
  logic rewind_valid;
  logic rewind_ready;
  tnv_qop_t rewind_qop;

  logic c_valid;
  tnv_cmd_dec_t c;
  logic [Cfg.num_fn-1:0] c_fn_hot;
  logic [SqGroups-1:0] c_sq_group;
  logic [SqGroupSize-1:0] c_sq_member;
  logic [QidW-1:0] b_sq;
  logic b_busy;
  logic [FnW-1:0] b_fn;

  tnv_cmd_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .qres_valid(qres_valid),
      .qres(qres),
      .cq_small(cq_small),
      .fn_stop(fn_stop),
      .fn_busy(fetch_fn_busy),
      .beat_take(a_take),
      .beat_ctx(a_ctx),
      .beat_err(a_beat.err),
      .beat_normal(a_normal),
      .beat_entry(a_entry),
      .beat_off(a_off),
      .beat_first(a_first),
      .beat_last(a_last),
      .beat_retry(a_retry),
      .beat_at_tail(a_at_tail),
      .beat_small_cq(a_small_cq),
      .settle_valid(settle_valid),
      .settle_entry(c.entry),
      .start_valid(start_valid),
      .start_entry(c.entry),
      .fix_valid(fix_valid),
      .fix_entry(c.entry),
      .fix_off(c.off),
      .rewind_start(rewind_start),
      .rewind_entry(c.entry),
      .rewind_tag(alloc_tag),
      .link_set(link_set),
      .link_set_entry(query_later_entry),
      .link_set_tag(alloc_tag),
      .link_take(link_take),
      .link_take_entry(c.entry),
      .query_sq(c.sq),
      .busy_sq(b_sq),
      .busy_advance(advance),
      .query_entry(c.entry),
      .query_off(c.off),
      .query_later(query_later),
      .query_later_entry(query_later_entry),
      .query_rewind_busy(query_rewind_busy),
      .query_link_valid(query_link_valid),
      .query_link_tag(query_link_tag),
      .query_next_bad(query_next_bad),
      .query_next_done(query_next_done),
      .query_next_entry(query_next_entry),
      .query_next_off(query_next_off),
      .query_prev_bad(query_prev_bad),
      .query_prev_entry(query_prev_entry),
      .query_prev_off(query_prev_off),
      .query_consumed(query_consumed),
      .query_front(query_front),
      .query_bounce_ok(query_bounce_ok),
      .bounce_valid(bounce),
      .bounce_entry(c.entry),
      .bounce_off(c.off),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_tag(drop_tag),
      .orphan_valid(orphan_valid),
      .orphan_ready(orphan_ready),
      .orphan_tag(orphan_tag),
      .orphan_fn(orphan_fn),
      .orphan_sq(orphan_sq),
      .orphan_entry(orphan_entry),
      .orphan_off(orphan_off),
      .entry_free(fetch_entry_free),
      .consume_valid(consume_valid),
      .consume_ready(consume_ready),
      .consume_qop(consume_qop),
      .consume_load(cover_valid),
      .consume_load_entry(cover_entry),
      .consume_load_upto(cover_upto),
      .consume_issue(consume_issue),
      .rewind_valid(rewind_valid),
      .rewind_ready(rewind_ready),
      .rewind_qop(rewind_qop),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req)
  );

  // Checks
  logic [31:0] lookup_nsid;
  tnv_lbaf_t lookup_lbaf;

  tnv_cmd_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .a_valid(a_valid),
      .a_beat(a_beat),
      .a_normal(a_normal),
      .a_entry(a_entry),
      .a_off(a_off),
      .a_first(a_first),
      .a_last(a_last),
      .a_retry(a_retry),
      .a_at_tail(a_at_tail),
      .a_small_cq(a_small_cq),
      .advance(advance),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .lookup_nsid(lookup_nsid),
      .lookup_lbaf(lookup_lbaf),
      .c_valid(c_valid),
      .c(c),
      .c_fn_hot(c_fn_hot),
      .c_sq_group(c_sq_group),
      .c_sq_member(c_sq_member),
      .b_sq(b_sq),
      .b_busy(b_busy),
      .b_fn(b_fn)
  );

  // Tags and credits
  logic alloc;
  logic untagged;
  logic c_admin_sq;

  assign c_admin_sq = (32'(c.sq) < Cfg.num_fn);

  tnv_cmd_tags #(
      .NumTags(Cfg.num_tags)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_ready(alloc_ready),
      .alloc_tag(alloc_tag),
      .alloc(alloc),
      .alloc_fn(c.fn),
      .alloc_admin(c_admin_sq),
      .free_valid(tag_free_valid),
      .free_tag(tag_free),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_tag(drop_tag),
      .untagged(untagged),
      .untagged_fn(c.fn),
      .untagged_admin(c_admin_sq),
      .tag_return(tag_return),
      .tag_return_fn(tag_return_fn),
      .tag_return_admin(tag_return_admin)
  );

  // Command table read data, for the grant reader
  tnv_cmd_entry_t table_rdata;

  // Hand-off to the output queues
  logic be_push;
  tnv_be_cmd_t be_push_data;
  logic be_in_ready;
  logic [OutCountW-1:0] be_count;
  logic cpl_in_ready;

  // Admin executor and events
  logic admin_valid;
  logic admin_ready;
  tnv_cmd_admin_t admin_cmd;
  logic admin_qop_valid;
  logic admin_qop_ready;
  tnv_qop_t admin_qop;
  logic admin_cpl_valid;
  logic admin_cpl_ready;
  tnv_cpl_req_t admin_cpl;
  logic [Cfg.num_fn-1:0] admin_fn_busy;

  tnv_cmd_admin #(
      .Cfg(Cfg)
  ) u_admin (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_map(fn_map),
      .cmd_valid(admin_valid),
      .cmd_ready(admin_ready),
      .cmd(admin_cmd),
      .qop_valid(admin_qop_valid),
      .qop_ready(admin_qop_ready),
      .qop(admin_qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .cpl_valid(admin_cpl_valid),
      .cpl_ready(admin_cpl_ready),
      .cpl_req(admin_cpl),
      .arb_weights(arb_weights),
      .cq_small(cq_small),
      .sq_deleting(sq_deleting),
      .delete_unchecked(delete_unchecked),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .fn_busy(admin_fn_busy),
      .coalesce_out(coalesce),
      .vec_cd_out(vec_cd)
  );

  logic [Cfg.num_fn-1:0] aer_full;
  logic aer_room;
  logic aer_push;
  logic event_cpl_valid;
  logic event_cpl_ready;
  tnv_cpl_req_t event_cpl;
  logic unreserve_valid;
  logic unreserve_ready;
  tnv_qop_t unreserve_qop;

  tnv_cmd_event #(
      .Cfg(Cfg)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .reg_event_valid(reg_event_valid),
      .reg_event_ready(reg_event_ready),
      .reg_event(reg_event),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .unmask_valid(fw_event_valid && fw_event.unmask),
      .unmask_fn(fw_event.fn),
      .unmask_type(fw_event.event_type),
      .aer_full(aer_full),
      .aer_room(aer_room),
      .aer_push(aer_push),
      .aer_fn(c.fn),
      .aer_cid(c.sqe.cid),
      .cpl_valid(event_cpl_valid),
      .cpl_ready(event_cpl_ready),
      .cpl_req(event_cpl),
      .cpl_aer_done(cpl_aer_done),
      .cpl_aer_written(cpl_aer_written),
      .unreserve_valid(unreserve_valid),
      .unreserve_ready(unreserve_ready),
      .unreserve_qop(unreserve_qop),
      .ack_valid(event_ack_valid),
      .ack_ready(event_ack_ready),
      .ack_fn(event_ack_fn),
      .ack_dw0(event_ack_dw0),
      .ack_sent_valid(event_ack_sent_valid),
      .ack_sent_fn(event_ack_sent_fn)
  );

  // Grant reader
  logic g1_go;
  logic g1_urgent;
  logic [TagIdxW-1:0] g1_addr;
  logic c_port;

  tnv_cmd_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .alloc_tag(alloc_tag),
      .alloc_fn(c.fn),
      .alloc_admin(c_admin_sq),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .port_busy(c_port),
      .read_req(g1_go),
      .read_addr(g1_addr),
      .urgent(g1_urgent),
      .rdata(table_rdata),
      .lookup_nsid(lookup_nsid),
      .lookup_lbaf(lookup_lbaf),
      .xfer_fn_room(xfer_fn_room),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer)
  );

  // Last stage and command table
  logic c_cpl;
  logic c_deleting;
  tnv_cpl_req_t c_cpl_data;

  tnv_cmd_last #(
      .Cfg(Cfg)
  ) u_last (
      .clk(clk),
      .rst_n(rst_n),
      .c_valid(c_valid),
      .c(c),
      .c_fn_hot(c_fn_hot),
      .c_sq_group(c_sq_group),
      .c_sq_member(c_sq_member),
      .advance(advance),
      .sq_deleting(sq_deleting),
      .c_deleting(c_deleting),
      .delete_unchecked(delete_unchecked),
      .fn_stop(fn_stop),
      .query_later(query_later),
      .query_rewind_busy(query_rewind_busy),
      .query_link_valid(query_link_valid),
      .query_link_tag(query_link_tag),
      .query_next_bad(query_next_bad),
      .query_next_done(query_next_done),
      .query_next_entry(query_next_entry),
      .query_next_off(query_next_off),
      .query_prev_bad(query_prev_bad),
      .query_prev_entry(query_prev_entry),
      .query_prev_off(query_prev_off),
      .query_consumed(query_consumed),
      .query_front(query_front),
      .query_bounce_ok(query_bounce_ok),
      .settle_valid(settle_valid),
      .start_valid(start_valid),
      .fix_valid(fix_valid),
      .rewind_start(rewind_start),
      .link_set(link_set),
      .link_take(link_take),
      .bounce(bounce),
      .alloc_ready(alloc_ready),
      .alloc_tag(alloc_tag),
      .alloc(alloc),
      .untagged(untagged),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .aer_full(aer_full),
      .aer_room(aer_room),
      .aer_push(aer_push),
      .g1_go(g1_go),
      .g1_urgent(g1_urgent),
      .g1_addr(g1_addr),
      .c_port(c_port),
      .table_rdata(table_rdata),
      .be_push(be_push),
      .be_push_data(be_push_data),
      .be_in_ready(be_in_ready),
      .be_count(be_count),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin_cmd(admin_cmd),
      .c_cpl(c_cpl),
      .c_cpl_data(c_cpl_data),
      .cpl_in_ready(cpl_in_ready),
      .late_in_ready(late_in_ready),
      .front_in_ready(front_in_ready)
  );

  // Output queues
  logic [Cfg.num_fn-1:0] out_fn_busy;

  tnv_cmd_out #(
      .Cfg(Cfg)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .be_push(be_push),
      .be_push_data(be_push_data),
      .be_in_ready(be_in_ready),
      .be_count(be_count),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .c_cpl(c_cpl),
      .c_cpl_data(c_cpl_data),
      .c_deleting(c_deleting),
      .c_entry(c.entry),
      .c_off(c.off),
      .c_consumed(query_consumed),
      .cpl_in_ready(cpl_in_ready),
      .late_in_ready(late_in_ready),
      .front_in_ready(front_in_ready),
      .admin_cpl_valid(admin_cpl_valid),
      .admin_cpl_ready(admin_cpl_ready),
      .admin_cpl(admin_cpl),
      .event_cpl_valid(event_cpl_valid),
      .event_cpl_ready(event_cpl_ready),
      .event_cpl(event_cpl),
      .orphan_valid(orphan_valid),
      .orphan_ready(orphan_ready),
      .orphan_tag(orphan_tag),
      .orphan_fn(orphan_fn),
      .orphan_deleting(32'(orphan_sq) < Cfg.num_q && sq_deleting[QIdxW'(orphan_sq)]),
      .orphan_entry(orphan_entry),
      .orphan_off(orphan_off),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .cover_valid(cover_valid),
      .cover_entry(cover_entry),
      .cover_upto(cover_upto),
      .consume_issue(consume_issue),
      .admin_qop_valid(admin_qop_valid),
      .admin_qop_ready(admin_qop_ready),
      .admin_qop(admin_qop),
      .rewind_valid(rewind_valid),
      .rewind_ready(rewind_ready),
      .rewind_qop(rewind_qop),
      .consume_valid(consume_valid),
      .consume_ready(consume_ready),
      .consume_qop(consume_qop),
      .unreserve_valid(unreserve_valid),
      .unreserve_ready(unreserve_ready),
      .unreserve_qop(unreserve_qop),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .fn_busy(out_fn_busy)
  );

  // Functions with work here
  logic [Cfg.num_fn-1:0] stage_fn_busy;

  always_comb begin
    stage_fn_busy = '0;
    if (a_valid && 32'(a_ctx.fn) < Cfg.num_fn) stage_fn_busy[FnIdxW'(a_ctx.fn)] = 1'b1;
    if (b_busy && 32'(b_fn) < Cfg.num_fn) stage_fn_busy[FnIdxW'(b_fn)] = 1'b1;
    if (c_valid && 32'(c.fn) < Cfg.num_fn) stage_fn_busy[FnIdxW'(c.fn)] = 1'b1;
    if (event_cpl_valid && 32'(event_cpl.fn) < Cfg.num_fn) begin
      stage_fn_busy[FnIdxW'(event_cpl.fn)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_fn_busy <= '0;
    end else begin
      cmd_fn_busy <= fetch_fn_busy | admin_fn_busy | out_fn_busy | stage_fn_busy;
    end
  end

`ifndef SYNTHESIS
  // Credits: every SQE of a FETCH result is paid back once
  logic [TagW+1:0] credits_out;
  logic fetch_result;

  assign fetch_result = qres_valid && qres.op == QopFetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_out <= '0;
    end else begin
      credits_out <= credits_out + (fetch_result ? (TagW + 2)'(qres.count) : '0)
          - (TagW + 2)'(tag_return);
    end
  end

  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= (TagW + 2)'(Cfg.num_tags));
`endif

endmodule
