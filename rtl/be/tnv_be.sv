// Back-end message layer. Commands from tnv_cmd and transfer ends from the
// movers share one output register towards the back end, with the two halves
// of a fused pair kept adjacent. Every GRANT and DONE is checked against a
// per-tag state in flops and queued in RAM queues deep enough for every tag,
// so the response stream is never stalled by tnv_cmd or tnv_cpl. A response
// that the tag's state does not expect is dropped and sets CFS in every function.
// A fused Write's transfer end is held in tnv_be_fused until its Compare's result.
module tnv_be
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type be_req_t = tnv_be_req_t,
    parameter type be_rsp_t = tnv_be_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output logic be_req_valid,
    input logic be_req_ready,
    output be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,
    input logic be_cmd_valid,
    output logic be_cmd_ready,
    input tnv_be_cmd_t be_cmd,
    input logic xdone_valid,
    output logic xdone_ready,
    input tnv_xdone_t xdone,
    output logic grant_valid,
    input logic grant_ready,
    output tnv_grant_t grant,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    output logic ns_wr_valid,
    output tnv_be_ns_t ns_wr,
    output logic fw_event_valid,
    input logic fw_event_ready,
    output tnv_event_t fw_event,
    output logic msix_ctl_valid,
    output logic [FnW-1:0] msix_ctl_fn,
    output tnv_be_msix_t msix_ctl,
    output logic fn_cfg_valid,
    output logic [FnW-1:0] fn_cfg_fn,
    output tnv_be_fn_t fn_cfg,
    input logic event_ack_valid,
    output logic event_ack_ready,
    input logic [FnW-1:0] event_ack_fn,
    input logic [31:0] event_ack_dw0,
    output logic cfs_set_all
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned TagIdxW = (NumTags > 1) ? $clog2(NumTags) : 1;
  localparam int unsigned CountW = $clog2(NumTags + 1);
  localparam int unsigned EventDepth = 4;
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);

  typedef enum logic [1:0] {
    TagFree = 2'd0,
    TagWaitGrant = 2'd1,
    TagGranted = 2'd2,
    TagWaitDone = 2'd3
  } tag_state_e;

  // Outgoing message with the bit that says whether a GRANT will follow
  typedef struct packed {
    tnv_be_req_kind_e kind;
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic linked;
    logic [TagW-1:0] link_tag;
    tnv_status_t status;
    logic [LenW-1:0] xfer_len;
    tnv_sqe_t sqe;
    logic xfer;
  } out_msg_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    tnv_status_t status;
    logic [31:0] dw0;
  } cpl_entry_t;

  typedef struct packed {
    logic [FnW-1:0] fn;
    logic linked;
    logic first;
    logic [TagIdxW-1:0] partner;
  } tag_info_t;

  tag_state_e tag_state_q[NumTags];
  logic [NumTags-1:0] xfer_failed_q;
  logic [NumTags-1:0] admin_q;

  // Inputs open one cycle after reset
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Transfer ends wait one cycle in a stage while the tag's function and
  // fused link are read. A held Write leaves the stage without a message.
  logic take_xdone;
  logic xd_valid_q;
  tnv_xdone_t xd_q;
  tag_info_t xd_info;
  logic xd_pick;
  logic xd_hold;
  logic xd_wait;
  logic xd_retire;
  tnv_status_t xd_status;

  assign xd_retire   = xd_pick || (xd_valid_q && xd_hold && !xd_wait);
  assign xdone_ready = enable_q && (!xd_valid_q || xd_retire);
  assign take_xdone  = xdone_valid && xdone_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xd_valid_q <= 1'b0;
      xd_q <= '0;
    end else begin
      if (take_xdone) begin
        xd_valid_q <= 1'b1;
        xd_q <= xdone;
      end else if (xd_retire) begin
        xd_valid_q <= 1'b0;
      end
    end
  end

  // Output arbitration
  logic pair_lock_q;
  logic prefer_xdone_q;
  logic out_in_valid;
  logic out_in_ready;
  out_msg_t out_in;
  logic take_cmd;
  logic out_valid;
  out_msg_t out_msg;
  logic send;
  logic send_tagged;
  logic [TagIdxW-1:0] send_tag;
  logic ack_pick;
  logic release_valid;
  tnv_xdone_t release_xdone;
  logic [FnW-1:0] release_fn;
  logic xd_send;
  logic td_valid;
  logic td_pick;
  logic release_pick;

  // Released Writes go ahead of the stage, both as transfer ends. The command
  // side looks only at the stage's valid, to keep the link lookup off its ready.
  assign xd_send = xd_valid_q && !xd_hold && !xd_wait;
  assign td_valid = release_valid || xd_send;
  assign be_cmd_ready = enable_q && out_in_ready &&
      (pair_lock_q || !(release_valid || xd_valid_q) || !prefer_xdone_q);
  assign td_pick = td_valid && out_in_ready && !pair_lock_q && (!be_cmd_valid || prefer_xdone_q);
  assign release_pick = td_pick && release_valid;
  assign xd_pick = td_pick && !release_valid;
  assign take_cmd = be_cmd_valid && be_cmd_ready;
  // Event acknowledgements take the output only when nothing else wants it
  assign ack_pick = event_ack_valid && enable_q && out_in_ready && !pair_lock_q && !be_cmd_valid && !td_valid;
  assign event_ack_ready = ack_pick;
  assign out_in_valid = take_cmd || td_pick || ack_pick;

  always_comb begin
    out_in = '0;
    if (take_cmd) begin
      out_in.kind = be_cmd.admin ? BeAdmin : BeCommand;
      out_in.tag = be_cmd.tag;
      out_in.fn = be_cmd.fn;
      out_in.linked = be_cmd.linked;
      out_in.link_tag = be_cmd.link_tag;
      out_in.xfer_len = be_cmd.admin ? '0 : be_cmd.xfer_len;
      out_in.sqe = be_cmd.sqe;
      out_in.xfer = be_cmd.xfer;
    end else if (release_pick) begin
      out_in.kind = BeTransferDone;
      out_in.tag = release_xdone.tag;
      out_in.fn = release_fn;
      out_in.status = release_xdone.status;
    end else if (xd_pick) begin
      out_in.kind = BeTransferDone;
      out_in.tag = xd_q.tag;
      out_in.fn = xd_info.fn;
      out_in.status = xd_status;
    end else begin
      out_in.kind = BeEventAck;
      out_in.fn = event_ack_fn;
      out_in.xfer_len = event_ack_dw0;
    end
  end

  // Fused pair stays adjacent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_lock_q <= 1'b0;
      prefer_xdone_q <= 1'b0;
    end else begin
      if (take_cmd) begin
        pair_lock_q <= be_cmd.linked && (be_cmd.sqe.fuse == FuseFirst);
        prefer_xdone_q <= 1'b1;
      end else if (td_pick) begin
        prefer_xdone_q <= 1'b0;
      end
    end
  end

  tnv_skid #(
      .data_t(out_msg_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .out_valid(out_valid),
      .out_ready(be_req_ready),
      .out_data(out_msg)
  );

  assign be_req_valid = out_valid;
  assign send = out_valid && be_req_ready;
  assign send_tagged = send && (out_msg.kind != BeEventAck);
  assign send_tag = out_msg.tag[TagIdxW-1:0];

  always_comb begin
    be_req = '0;
    be_req.kind = out_msg.kind;
    be_req.tag = out_msg.tag;
    be_req.fn = out_msg.fn;
    be_req.linked = out_msg.linked;
    be_req.link_tag = out_msg.link_tag;
    be_req.status = out_msg.status;
    be_req.xfer_len = out_msg.xfer_len;
    be_req.sqe = out_msg.sqe;
  end

  // Response check
  logic rsp_take;
  logic [TagIdxW-1:0] rsp_tag;
  logic rsp_tag_known;
  tag_state_e rsp_state;
  logic rsp_is_grant;
  logic rsp_is_done;
  logic rsp_names_fn;
  logic rsp_fn_known;
  logic rsp_kind_known;
  logic grant_len_ok;
  logic grant_ok;
  logic done_ok;
  logic other_ok;
  logic rsp_fault;
  logic [EventCountW-1:0] event_count;
  logic event_in_ready;
  logic event_push;

  assign be_rsp_ready = enable_q && (event_count != EventCountW'(EventDepth));
  assign rsp_take = be_rsp_valid && be_rsp_ready;
  assign rsp_tag = be_rsp.tag[TagIdxW-1:0];
  assign rsp_tag_known = (32'(be_rsp.tag) < NumTags);
  assign rsp_state = tag_state_q[rsp_tag];
  assign rsp_is_grant = (be_rsp.kind == BeGrant);
  assign rsp_is_done = (be_rsp.kind == BeDone);
  assign rsp_kind_known = (be_rsp.kind <= BeEventUnmask);
  assign rsp_fn_known = (32'(be_rsp.fn) < NumFn);
  assign rsp_names_fn = !rsp_is_grant && !rsp_is_done && (be_rsp.kind != BeNsConfig);

  // An ADMIN gets its length from the GRANT, so only there is it checked
  assign grant_len_ok = !admin_q[rsp_tag] || ((be_rsp.payload.grant.xfer_len != '0) &&
      (be_rsp.payload.grant.xfer_len <= LenW'(Cfg.mdts_bytes)));

  // A DONE may come straight from waiting for GRANT, when the back end
  // ends a command with data without moving any.
  assign grant_ok = rsp_take && rsp_is_grant && rsp_tag_known && (rsp_state == TagWaitGrant) &&
      (be_rsp.payload.grant.buf_addr[5:0] == '0) && grant_len_ok;
  assign done_ok = rsp_take && rsp_is_done && rsp_tag_known &&
      ((rsp_state == TagWaitDone) || (rsp_state == TagWaitGrant));

  // FLUSH and SHUTDOWN are not sent yet, so their answers are always unexpected
  assign other_ok = rsp_take && rsp_kind_known && !rsp_is_grant && !rsp_is_done &&
      (!rsp_names_fn || rsp_fn_known) && (be_rsp.kind != BeFlushDone) &&
      (be_rsp.kind != BeShutdownDone);
  assign rsp_fault = rsp_take && !grant_ok && !done_ok && !other_ok;

  // Per-tag state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumTags; i++) begin
        tag_state_q[i] <= TagFree;
      end
      xfer_failed_q <= '0;
      admin_q <= '0;
    end else begin
      if (send_tagged) begin
        if (out_msg.kind == BeTransferDone) begin
          tag_state_q[send_tag] <= TagWaitDone;
        end else begin
          tag_state_q[send_tag] <= out_msg.xfer ? TagWaitGrant : TagWaitDone;
          xfer_failed_q[send_tag] <= 1'b0;
          admin_q[send_tag] <= (out_msg.kind == BeAdmin);
        end
      end
      // A fused Write's status may differ from what the mover reported, so
      // the transfer status is recorded as it goes out
      if (td_pick && (out_in.status.sct != SctGeneric || out_in.status.sc != ScSuccess)) begin
        xfer_failed_q[out_in.tag[TagIdxW-1:0]] <= 1'b1;
      end
      if (grant_ok) tag_state_q[rsp_tag] <= TagGranted;
      if (done_ok) tag_state_q[rsp_tag] <= TagFree;
    end
  end

  // Function and fused link by tag, written with the COMMAND and read for its
  // transfer end
  tag_info_t send_info;

  assign send_info.fn = out_msg.fn;
  assign send_info.linked = out_msg.linked;
  assign send_info.first = (out_msg.sqe.fuse == FuseFirst);
  assign send_info.partner = out_msg.link_tag[TagIdxW-1:0];

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(tag_info_t))
  ) u_tag_info (
      .clk(clk),
      .re(take_xdone),
      .raddr(xdone.tag[TagIdxW-1:0]),
      .rdata(xd_info),
      .we(send_tagged && out_msg.kind != BeTransferDone),
      .waddr(send_tag),
      .wdata(send_info)
  );

  // Fused pairs
  tnv_be_fused #(
      .Cfg(Cfg)
  ) u_fused (
      .clk(clk),
      .rst_n(rst_n),
      .pair_valid(take_cmd && be_cmd.linked && (be_cmd.sqe.fuse == FuseFirst)),
      .pair_compare_tag(be_cmd.tag[TagIdxW-1:0]),
      .pair_write_tag(be_cmd.link_tag[TagIdxW-1:0]),
      .link_we(send_tagged && out_msg.kind != BeTransferDone),
      .link_tag(send_tag),
      .link_fn(send_info.fn),
      .link_linked(send_info.linked),
      .link_first(send_info.first),
      .link_partner(send_info.partner),
      .xd_valid(xd_valid_q),
      .xd(xd_q),
      .xd_fn(xd_info.fn),
      .xd_linked(xd_info.linked),
      .xd_first(xd_info.first),
      .xd_partner(xd_info.partner),
      .xd_retire(xd_retire),
      .xd_hold(xd_hold),
      .xd_wait(xd_wait),
      .xd_status(xd_status),
      .done_valid(done_ok),
      .done_tag(rsp_tag),
      .release_valid(release_valid),
      .release_ready(release_pick),
      .release_xdone(release_xdone),
      .release_fn(release_fn)
  );

  // Transfer status by tag, read back at DONE
  tnv_status_t xfer_status_rdata;

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(tnv_status_t))
  ) u_xfer_status (
      .clk(clk),
      .re(done_ok),
      .raddr(rsp_tag),
      .rdata(xfer_status_rdata),
      .we(td_pick),
      .waddr(out_in.tag[TagIdxW-1:0]),
      .wdata(out_in.status)
  );

  // Second stage: queue grants and completions
  logic grant_s1_q;
  logic done_s1_q;
  logic xfer_failed_s1_q;
  logic fault_q;
  logic [TagW-1:0] tag_s1_q;
  tnv_be_payload_t payload_s1_q;
  tnv_grant_t grant_in;
  cpl_entry_t cpl_in;
  cpl_entry_t cpl_out;
  logic grant_in_ready;
  logic cpl_in_ready;
  logic [CountW-1:0] grant_count;
  logic [CountW-1:0] cpl_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1_q <= 1'b0;
      done_s1_q <= 1'b0;
      fault_q <= 1'b0;
    end else begin
      grant_s1_q <= grant_ok;
      done_s1_q <= done_ok;
      fault_q <= rsp_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_ok || done_ok) begin
      tag_s1_q <= be_rsp.tag;
      payload_s1_q <= be_rsp.payload;
      xfer_failed_s1_q <= xfer_failed_q[rsp_tag];
    end
  end

  assign cfs_set_all = fault_q;

  assign grant_in.tag = tag_s1_q;
  assign grant_in.buf_addr = payload_s1_q.grant.buf_addr;
  assign grant_in.xfer_len = payload_s1_q.grant.xfer_len;

  // The transfer's own error wins over the back end's status
  assign cpl_in.tag = tag_s1_q;
  assign cpl_in.status = xfer_failed_s1_q ? xfer_status_rdata : payload_s1_q.done.status;
  assign cpl_in.dw0 = payload_s1_q.done.dw0;

  tnv_be_queue #(
      .data_t(tnv_grant_t),
      .Depth (NumTags)
  ) u_grant_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant_s1_q),
      .in_ready(grant_in_ready),
      .in_data(grant_in),
      .out_valid(grant_valid),
      .out_ready(grant_ready),
      .out_data(grant),
      .count(grant_count)
  );

  tnv_be_queue #(
      .data_t(cpl_entry_t),
      .Depth (NumTags)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_s1_q),
      .in_ready(cpl_in_ready),
      .in_data(cpl_in),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl_out),
      .count(cpl_count)
  );

  always_comb begin
    cpl_req = '0;
    cpl_req.has_tag = 1'b1;
    cpl_req.tag = cpl_out.tag;
    cpl_req.dw0 = cpl_out.dw0;
    cpl_req.status = cpl_out.status;
  end

  // Configuration and events from firmware
  tnv_event_t event_in;

  assign event_push = other_ok && (be_rsp.kind == BeEventRaise || be_rsp.kind == BeEventUnmask);
  assign event_in.unmask = (be_rsp.kind == BeEventUnmask);
  assign event_in.fn = be_rsp.fn;
  assign event_in.event_type = be_rsp.payload.event_raise.event_type;
  assign event_in.event_info = be_rsp.payload.event_raise.event_info;
  assign event_in.log_page = be_rsp.payload.event_raise.log_page;

  tnv_fifo #(
      .data_t(tnv_event_t),
      .Depth (EventDepth)
  ) u_event_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(event_push),
      .in_ready(event_in_ready),
      .in_data(event_in),
      .out_valid(fw_event_valid),
      .out_ready(fw_event_ready),
      .out_data(fw_event),
      .count(event_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_wr_valid <= 1'b0;
      fn_cfg_valid <= 1'b0;
      msix_ctl_valid <= 1'b0;
    end else begin
      ns_wr_valid <= other_ok && (be_rsp.kind == BeNsConfig);
      fn_cfg_valid <= other_ok && (be_rsp.kind == BeFnConfig);
      msix_ctl_valid <= other_ok && (be_rsp.kind == BeMsixControl);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ns_wr <= '0;
      fn_cfg_fn <= '0;
      fn_cfg <= '0;
      msix_ctl_fn <= '0;
      msix_ctl <= '0;
    end else begin
      if (other_ok && (be_rsp.kind == BeNsConfig)) ns_wr <= be_rsp.payload.ns;
      if (other_ok && (be_rsp.kind == BeFnConfig)) begin
        fn_cfg_fn <= be_rsp.fn;
        fn_cfg <= be_rsp.payload.fn_cfg;
      end
      if (other_ok && (be_rsp.kind == BeMsixControl)) begin
        msix_ctl_fn <= be_rsp.fn;
        msix_ctl <= be_rsp.payload.msix;
      end
    end
  end

`ifndef SYNTHESIS
  // Pair shadow for the fused order check. A Compare's clean TRANSFER_DONE
  // marks its Write, and only while the Write's tag still names it.
  logic [NumTags-1:0] shadow_compare_q;
  logic [NumTags-1:0] shadow_write_q;
  logic [NumTags-1:0] shadow_matched_q;
  logic [TagIdxW-1:0] shadow_partner_q[NumTags];
  logic send_clean;
  logic [TagIdxW-1:0] send_partner;

  assign send_clean   = (out_msg.status.sct == SctGeneric) && (out_msg.status.sc == ScSuccess);
  assign send_partner = shadow_partner_q[send_tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_compare_q <= '0;
      shadow_write_q   <= '0;
      shadow_matched_q <= '0;
      for (int unsigned i = 0; i < NumTags; i++) begin
        shadow_partner_q[i] <= '0;
      end
    end else if (send_tagged) begin
      if (out_msg.kind != BeTransferDone) begin
        shadow_compare_q[send_tag] <= out_msg.linked && (out_msg.sqe.fuse == FuseFirst);
        shadow_write_q[send_tag]   <= out_msg.linked && (out_msg.sqe.fuse != FuseFirst);
        shadow_matched_q[send_tag] <= 1'b0;
        shadow_partner_q[send_tag] <= out_msg.link_tag[TagIdxW-1:0];
      end else if (send_clean && shadow_compare_q[send_tag] && shadow_write_q[send_partner] &&
                   shadow_partner_q[send_partner] == send_tag) begin
        shadow_matched_q[send_partner] <= 1'b1;
      end
    end
  end

  // A Write's release carries its Compare's function
  logic [FnW-1:0] shadow_pair_fn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pair_fn_q <= '0;
    end else if (take_cmd) begin
      shadow_pair_fn_q <= be_cmd.fn;
    end
  end

  a_pair_one_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cmd && pair_lock_q |-> be_cmd.fn == shadow_pair_fn_q);

  a_fused_write_after_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && out_msg.kind == BeTransferDone && send_clean && shadow_write_q[send_tag] |->
      shadow_matched_q[send_tag]);

  // Message order per tag
  a_command_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_tagged && out_msg.kind != BeTransferDone |-> tag_state_q[send_tag] == TagFree);
  a_transfer_done_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && out_msg.kind == BeTransferDone |-> tag_state_q[send_tag] == TagGranted);
  a_xdone_when_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_xdone |-> tag_state_q[xdone.tag[TagIdxW-1:0]] == TagGranted);
  a_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_cmd |-> 32'(be_cmd.tag) < NumTags) and (take_xdone |-> 32'(xdone.tag) < NumTags));
  a_pair_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n) pair_lock_q |-> !td_pick);
  a_one_state_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_tagged && (grant_ok || done_ok) |-> send_tag != rsp_tag);

  // Queues never overflow
  a_grant_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_s1_q |-> grant_in_ready && 32'(grant_count) < NumTags);
  a_cpl_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_s1_q |-> cpl_in_ready && 32'(cpl_count) < NumTags);
  a_event_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_in_ready);

  // Responses are held back only by a full event queue
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enable_q && event_in_ready |-> be_rsp_ready);
  a_fault_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fault |-> !grant_ok && !done_ok && !other_ok);
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_take |-> $onehot(
      {grant_ok, done_ok, other_ok, rsp_fault}
  ));

  // Handshake stability
  a_be_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_req_valid && !be_req_ready |=> be_req_valid && $stable(
      be_req
  ));
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_req
  ));
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fw_event_valid && !fw_event_ready |=> fw_event_valid && $stable(
      fw_event
  ));
  a_be_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_cmd_valid && !be_cmd_ready |=> be_cmd_valid && $stable(
      be_cmd
  ));
  a_xdone_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xdone_valid && !xdone_ready |=> xdone_valid && $stable(
      xdone
  ));
`endif

endmodule
