// Back-end message layer. Commands from tnv_cmd, transfer ends from the movers
// and the sequence messages of tnv_rst share one output register towards the
// back end, with the two halves of a fused pair kept adjacent. Every GRANT and
// DONE is checked against a per-tag state in flops and queued in RAM queues
// deep enough for every tag, so the response stream is never stalled by
// tnv_cmd or tnv_cpl. A response that the tag's state does not expect is
// dropped and sets CFS in every function. A fused Write's transfer end is held
// in tnv_be_fused until its Compare's result, and a killed tag's GRANT is
// answered here with its TRANSFER_DONE instead of starting a walk. FLUSH waits
// for the TRANSFER_DONE of every granted tag of its function, and a GRANT that
// meets it on the way out is dropped.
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
    output logic event_ack_sent_valid,
    output logic [FnW-1:0] event_ack_sent_fn,
    output logic cfs_set_all,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] fn_stop,
    input logic seq_msg_valid,
    output logic seq_msg_ready,
    input tnv_seq_msg_t seq_msg,
    output logic seq_evt_valid,
    output tnv_seq_evt_t seq_evt,
    output logic flr_done_valid,
    output logic [FnW-1:0] flr_done_fn,
    output logic [Cfg.num_fn-1:0] be_fn_xfer,
    output logic [Cfg.num_fn-1:0] be_fn_tags,
    input logic tag_free_valid,
    input logic [TagW-1:0] tag_free,
    input logic kill_tag_valid,
    output logic kill_tag_ready,
    input tnv_kill_tag_t kill_tag,
    output logic kill_tag_rsp_valid,
    output tnv_kill_tag_rsp_t kill_tag_rsp
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned TagIdxW = (NumTags > 1) ? $clog2(NumTags) : 1;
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
    logic [FnW-1:0] fn;
    logic linked;
    logic first;
    logic [TagIdxW-1:0] partner;
  } tag_info_t;

  tag_state_e tag_state_q[NumTags];
  logic [NumTags-1:0] xfer_failed_q;
  logic [NumTags-1:0] admin_q;
  logic [NumTags-1:0] kill_q;
  logic [NumTags-1:0] kill_del_q;
  logic [NumTags-1:0] sent_q;

  // Inputs open one cycle after reset
  logic enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Stop input register, the last of the stop's registers, so no port of
  // tnv_rst reaches be_req_valid in the same cycle
  logic [Cfg.num_fn-1:0] fn_stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_stop_q <= '0;
    end else begin
      fn_stop_q <= fn_stop;
    end
  end

  // Transfer ends wait in a stage while the tag's function and fused link are
  // read, with a spare entry in front so that xdone_ready comes from a flop. A
  // held Write leaves the stage without a message.
  logic take_xdone;
  logic spare_valid_q;
  tnv_xdone_t spare_q;
  logic xd_load;
  tnv_xdone_t load_xdone;
  logic xd_valid_q;
  tnv_xdone_t xd_q;
  tag_info_t xd_info;
  logic xd_pick;
  logic xd_hold;
  logic xd_wait;
  logic xd_retire;
  tnv_status_t xd_status;

  assign xd_retire = xd_pick || (xd_valid_q && xd_hold && !xd_wait);
  assign xdone_ready = enable_q && !spare_valid_q;
  assign take_xdone = xdone_valid && xdone_ready;
  assign xd_load = (!xd_valid_q || xd_retire) && (spare_valid_q || take_xdone);
  assign load_xdone = spare_valid_q ? spare_q : xdone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xd_valid_q <= 1'b0;
      xd_q <= '0;
      spare_valid_q <= 1'b0;
      spare_q <= '0;
    end else begin
      if (xd_load) begin
        xd_valid_q <= 1'b1;
        xd_q <= load_xdone;
      end else if (xd_retire) begin
        xd_valid_q <= 1'b0;
      end
      if (take_xdone && !xd_load) begin
        spare_valid_q <= 1'b1;
        spare_q <= xdone;
      end else if (xd_load && spare_valid_q) begin
        spare_valid_q <= 1'b0;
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
  logic [TagW-1:0] out_tag;
  logic [FnW-1:0] out_fn;
  logic out_stopped;
  tnv_status_t send_status;
  logic send;
  logic send_tagged;
  logic [TagIdxW-1:0] send_tag;
  logic ack_pick;
  logic seq_pick;
  logic release_valid;
  tnv_xdone_t release_xdone;
  logic [FnW-1:0] release_fn;
  logic kill_td_valid;
  logic [TagW-1:0] kill_td_tag;
  logic [FnW-1:0] kill_td_fn;
  tnv_status_t kill_td_status;
  logic xd_send;
  logic td_waiting;
  logic td_valid;
  logic td_pick;
  logic release_pick;
  logic kill_td_pick;
  logic seq_flush;
  logic seq_wait;
  logic seq_open_q;
  logic out_busy;

  // Sequence message input register, so that the output pick sees a flop
  logic seq_valid;
  logic seq_ready;
  tnv_seq_msg_t seq_in;

  tnv_skid #(
      .data_t(tnv_seq_msg_t)
  ) u_seq_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seq_msg_valid),
      .in_ready(seq_msg_ready),
      .in_data(seq_msg),
      .out_valid(seq_valid),
      .out_ready(seq_ready),
      .out_data(seq_in)
  );

  // Event acknowledgement input register, so that event_ack_ready comes from
  // a flop and no input reaches it in the same cycle
  typedef struct packed {
    logic [FnW-1:0] fn;
    logic [31:0] dw0;
  } ack_msg_t;

  logic ack_valid;
  logic ack_ready;
  ack_msg_t ack_port;
  ack_msg_t ack_in;

  assign ack_port.fn  = event_ack_fn;
  assign ack_port.dw0 = event_ack_dw0;

  tnv_skid #(
      .data_t(ack_msg_t)
  ) u_ack_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(event_ack_valid),
      .in_ready(event_ack_ready),
      .in_data(ack_port),
      .out_valid(ack_valid),
      .out_ready(ack_ready),
      .out_data(ack_in)
  );

  // Sequence messages go first, since they are rare and tnv_rst waits on
  // them. Released Writes and killed tags go ahead of the stage, all as
  // transfer ends. The command side looks only at the stage's valid, to keep
  // the link lookup off its ready.
  assign xd_send = xd_valid_q && !xd_hold && !xd_wait;
  assign td_waiting = release_valid || kill_td_valid || xd_valid_q;
  assign td_valid = release_valid || kill_td_valid || xd_send;
  assign seq_flush = seq_valid && (seq_in.kind == BeFlush);
  assign seq_wait = seq_flush && !seq_open_q;
  assign seq_pick = seq_valid && !seq_wait && !(seq_flush && out_busy) && enable_q &&
      out_in_ready && !pair_lock_q;
  assign seq_ready = seq_pick;
  assign be_cmd_ready = enable_q && out_in_ready &&
      (pair_lock_q || (!seq_valid && (!td_waiting || !prefer_xdone_q)));
  assign td_pick = td_valid && out_in_ready && !pair_lock_q && (!seq_valid || seq_wait) &&
      (!be_cmd_valid || prefer_xdone_q || seq_wait);
  assign release_pick = td_pick && release_valid;
  assign kill_td_pick = td_pick && !release_valid && kill_td_valid;
  assign xd_pick = td_pick && !release_valid && !kill_td_valid;
  assign take_cmd = be_cmd_valid && be_cmd_ready;
  // Event acknowledgements take the output only when nothing else wants it
  assign ack_pick = ack_valid && enable_q && out_in_ready && !pair_lock_q &&
      !seq_valid && !be_cmd_valid && !td_valid;
  assign ack_ready = ack_pick;
  assign out_in_valid = seq_pick || take_cmd || td_pick || ack_pick;

  always_comb begin
    out_in = '0;
    if (seq_pick) begin
      out_in.kind = seq_in.kind;
      out_in.fn   = seq_in.fn;
    end else if (take_cmd) begin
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
    end else if (kill_td_pick) begin
      out_in.kind = BeTransferDone;
      out_in.tag = kill_td_tag;
      out_in.fn = kill_td_fn;
      out_in.status = kill_td_status;
    end else if (xd_pick) begin
      out_in.kind = BeTransferDone;
      out_in.tag = xd_q.tag;
      out_in.fn = xd_info.fn;
      out_in.status = xd_status;
    end else begin
      out_in.kind = BeEventAck;
      out_in.fn = ack_in.fn;
      out_in.xfer_len = ack_in.dw0;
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

  // Output register. A COMMAND or ADMIN of a stopped function or a killed tag
  // leaves it as a completion instead.
  logic drop_valid;
  logic drop_ready;
  logic drop;
  logic drop_killed;
  logic kill_take;
  logic [TagIdxW-1:0] kill_index;
  logic kill_queued;
  logic kill_shown;
  logic kill_shown_xfer;

  tnv_be_out #(
      .data_t(out_msg_t),
      .Cfg(Cfg)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_in_valid),
      .in_ready(out_in_ready),
      .in_data(out_in),
      .in_tag(out_in.tag),
      .in_fn(out_in.fn),
      .in_command(take_cmd),
      .in_linked(out_in.linked),
      .in_xfer(out_in.xfer),
      .in_killed(take_cmd && kill_q[be_cmd.tag[TagIdxW-1:0]]),
      .out_valid(out_valid),
      .out_ready(be_req_ready),
      .out_data(out_msg),
      .out_tag(out_tag),
      .out_fn(out_fn),
      .out_stopped(out_stopped),
      .out_busy(out_busy),
      .fn_stop(fn_stop_q),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_killed(drop_killed),
      .kill_valid(kill_take),
      .kill_tag(kill_tag.tag),
      .kill_queued(kill_queued),
      .kill_shown(kill_shown),
      .kill_shown_xfer(kill_shown_xfer)
  );

  assign be_req_valid = out_valid;
  assign send = out_valid && be_req_ready;
  assign send_tagged = send && (out_msg.kind == BeCommand || out_msg.kind == BeAdmin ||
                                out_msg.kind == BeTransferDone);
  assign send_tag = out_tag[TagIdxW-1:0];
  assign drop = drop_valid && drop_ready;

  // The FLR window ends as FLR_DONE is taken on be_req, not when tnv_rst
  // hands it over
  assign flr_done_valid = send && (out_msg.kind == BeFlrDone);
  assign flr_done_fn = out_fn;

  // EVENT_ACK taken on be_req, registered for tnv_cmd, whose next AER
  // completion of the function waits for it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_ack_sent_valid <= 1'b0;
      event_ack_sent_fn <= '0;
    end else begin
      event_ack_sent_valid <= send && (out_msg.kind == BeEventAck);
      event_ack_sent_fn <= out_fn;
    end
  end

  // A clean transfer end of a function whose reset has begun goes out with
  // Data Transfer Error, as the gated movers report, unless it was shown
  // before the reset
  always_comb begin
    send_status = out_msg.status;
    if (out_msg.kind == BeTransferDone && out_stopped && out_msg.status.sct == SctGeneric &&
        out_msg.status.sc == ScSuccess) begin
      send_status.sc = ScDataXferError;
    end
  end

  always_comb begin
    be_req = '0;
    be_req.kind = out_msg.kind;
    be_req.tag = out_msg.tag;
    be_req.fn = out_msg.fn;
    be_req.linked = out_msg.linked;
    be_req.link_tag = out_msg.link_tag;
    be_req.status = send_status;
    be_req.xfer_len = out_msg.xfer_len;
    be_req.sqe = out_msg.sqe;
  end

  // Kill of one tag, decided against its state in this cycle. A direct tag
  // that has not been sent or dropped yet is still on its way from tnv_cmd,
  // so the kill is kept for it and its command is dropped when it comes.
  tag_state_e kill_state;
  tnv_kill_res_e kill_res;
  logic kill_mark;
  logic kill_deletion;
  logic kill_freed;

  assign kill_tag_ready = enable_q;
  assign kill_take = kill_tag_valid && kill_tag_ready;
  assign kill_index = kill_tag.tag[TagIdxW-1:0];
  assign kill_state = tag_state_q[kill_index];
  assign kill_deletion = (kill_tag.status.sc == ScAbortSqDeleted);
  assign kill_freed = tag_free_valid && (tag_free[TagIdxW-1:0] == kill_index);

  // The first mark of a tag decides its status. A later kill of the other
  // kind leaves it and is answered as late, so an Abort that meets a
  // deletion's mark returns DW0 bit 0 set.
  logic kill_again;

  assign kill_again = kill_q[kill_index] && !kill_freed;

  always_comb begin
    if (kill_again) begin
      kill_res = (kill_del_q[kill_index] == kill_deletion) ? KillMarked : KillLate;
    end else if (kill_queued) begin
      kill_res = KillMarked;
    end else if (kill_shown) begin
      kill_res = kill_shown_xfer ? KillMarked : KillLate;
    end else if (kill_state == TagWaitGrant) begin
      kill_res = KillMarked;
    end else if (kill_state == TagFree) begin
      if (sent_q[kill_index] || kill_freed) kill_res = KillLate;
      else if (kill_tag.direct) kill_res = KillPending;
      else kill_res = KillUnknown;
    end else begin
      kill_res = KillLate;
    end
  end

  assign kill_mark = kill_take && (kill_res == KillMarked || kill_res == KillPending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_tag_rsp_valid <= 1'b0;
      kill_tag_rsp <= '0;
    end else begin
      kill_tag_rsp_valid <= kill_take;
      if (kill_take) begin
        kill_tag_rsp.tag <= kill_tag.tag;
        kill_tag_rsp.res <= kill_res;
      end
    end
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
  logic rsp_fn_ready;
  logic rsp_fn_flush;
  logic rsp_fn_shutdown;
  logic grant_len_ok;
  logic grant_ok;
  logic done_ok;
  logic other_ok;
  logic rsp_fault;
  logic [EventCountW-1:0] event_count;
  logic event_in_ready;
  logic event_push;
  logic [NumFn-1:0] fn_ready;
  logic [NumFn-1:0] flush_out;
  logic [NumFn-1:0] shutdown_out;
  logic [31:0] fn_ready_all;
  logic [31:0] flush_out_all;
  logic [31:0] shutdown_out_all;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_ready[f] = fn_ctl[f].rdy;
    end
  end

  assign fn_ready_all = 32'(fn_ready);
  assign flush_out_all = 32'(flush_out);
  assign shutdown_out_all = 32'(shutdown_out);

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
  assign rsp_fn_ready = fn_ready_all[be_rsp.fn];
  assign rsp_fn_flush = flush_out_all[be_rsp.fn];
  assign rsp_fn_shutdown = shutdown_out_all[be_rsp.fn];

  // An ADMIN gets its length from the GRANT, so only there is it checked
  assign grant_len_ok = !admin_q[rsp_tag] || ((be_rsp.payload.grant.xfer_len != '0) &&
      (be_rsp.payload.grant.xfer_len <= LenW'(Cfg.mdts_bytes)));

  // A DONE may come straight from waiting for GRANT, when the back end
  // ends a command with data without moving any. A GRANT of a function being
  // flushed is found one stage later, once the tag's function is read.
  assign grant_ok = rsp_take && rsp_is_grant && rsp_tag_known && (rsp_state == TagWaitGrant) &&
      (be_rsp.payload.grant.buf_addr[5:0] == '0) && grant_len_ok;
  assign done_ok = rsp_take && rsp_is_done && rsp_tag_known &&
      ((rsp_state == TagWaitDone) || (rsp_state == TagWaitGrant));

  assign other_ok = rsp_take && rsp_kind_known && !rsp_is_grant && !rsp_is_done &&
      (!rsp_names_fn || rsp_fn_known) &&
      !(be_rsp.kind == BeFlushDone && !rsp_fn_flush) &&
      !(be_rsp.kind == BeShutdownDone && !rsp_fn_shutdown) &&
      !(be_rsp.kind == BeFnConfig && rsp_fn_ready);
  assign rsp_fault = rsp_take && !grant_ok && !done_ok && !other_ok;

  // Each tag's state is written from a check against its own state, so the
  // num_tags-wide select behind grant_ok and done_ok stays off the write
  // path. Assertions at the end tie the two forms together.
  logic grant_fields_ok;
  logic grant_len_in_range;
  logic [NumTags-1:0] rsp_tag_hit;
  logic [NumTags-1:0] grant_hit;
  logic [NumTags-1:0] done_hit;

  assign grant_fields_ok = rsp_take && rsp_is_grant && rsp_tag_known &&
      (be_rsp.payload.grant.buf_addr[5:0] == '0);
  assign grant_len_in_range = (be_rsp.payload.grant.xfer_len != '0) &&
      (be_rsp.payload.grant.xfer_len <= LenW'(Cfg.mdts_bytes));

  always_comb begin
    for (int unsigned i = 0; i < NumTags; i++) begin
      rsp_tag_hit[i] = (rsp_tag == TagIdxW'(i));
      grant_hit[i] = grant_fields_ok && rsp_tag_hit[i] && (tag_state_q[i] == TagWaitGrant) &&
          (!admin_q[i] || grant_len_in_range);
      done_hit[i] = rsp_take && rsp_is_done && rsp_tag_known && rsp_tag_hit[i] &&
          ((tag_state_q[i] == TagWaitDone) || (tag_state_q[i] == TagWaitGrant));
    end
  end

  // Second stage
  logic grant_s1;
  logic done_s1;
  logic grant_fault;
  logic grant_taken;
  logic fault_q;
  logic [TagIdxW-1:0] tag_s1;
  logic [FnW-1:0] fn_s1;
  logic [NumFn-1:0] flushing;
  logic [NumFn-1:0] closing;
  logic [FnW-1:0] cpl_fn;

  // Tag walk after FLUSH_DONE
  logic [TagIdxW-1:0] scan_tag;
  logic [FnW-1:0] scan_fn;
  logic scan_busy;
  logic scan_hold;
  logic scan_push_ready;
  logic scan_free;

  // Per-tag state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumTags; i++) begin
        tag_state_q[i] <= TagFree;
      end
      xfer_failed_q <= '0;
      admin_q <= '0;
      kill_q <= '0;
      kill_del_q <= '0;
      sent_q <= '0;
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
      for (int unsigned i = 0; i < NumTags; i++) begin
        if (grant_hit[i]) tag_state_q[i] <= TagGranted;
        if (done_hit[i]) tag_state_q[i] <= TagFree;
      end
      if (grant_s1 && !grant_taken) tag_state_q[tag_s1] <= TagWaitGrant;
      if (scan_free) tag_state_q[scan_tag] <= TagFree;

      // A tag leaves tnv_be by its COMMAND or ADMIN or by a drop, and its
      // kill mark stays until the tag is freed
      if ((send_tagged && out_msg.kind != BeTransferDone) || drop) sent_q[send_tag] <= 1'b1;
      if (tag_free_valid) begin
        sent_q[tag_free[TagIdxW-1:0]] <= 1'b0;
        kill_q[tag_free[TagIdxW-1:0]] <= 1'b0;
      end
      if (kill_mark) begin
        kill_q[kill_index] <= 1'b1;
        kill_del_q[kill_index] <= kill_deletion;
      end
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
      .re(xd_load),
      .raddr(load_xdone.tag[TagIdxW-1:0]),
      .rdata(xd_info),
      .we(send_tagged && out_msg.kind != BeTransferDone),
      .waddr(send_tag),
      .wdata(send_info)
  );

  // Fused pairs
  logic free_valid;
  logic [TagIdxW-1:0] free_tag;

  assign free_valid = drop || scan_free;
  assign free_tag   = drop ? send_tag : scan_tag;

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
      .xd_load(xd_load),
      .xd_load_tag(load_xdone.tag[TagIdxW-1:0]),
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
      .done_hit(done_hit),
      .free_valid(free_valid),
      .free_tag(free_tag),
      .free_partner_valid(drop && out_msg.linked),
      .free_partner(out_msg.link_tag[TagIdxW-1:0]),
      .release_valid(release_valid),
      .release_ready(release_pick),
      .release_xdone(release_xdone),
      .release_fn(release_fn)
  );

  // Second stage and its queues
  logic kill_hit_rsp;
  logic drop_deletion;

  assign kill_hit_rsp = kill_mark && (kill_index == rsp_tag);
  assign drop_ready = !done_s1;
  // A kill of the head command in the cycle it is dropped marks it unless the
  // tag already holds a mark, whose kind stands. This is what kill_mark gives
  // for the head, without the command being pushed behind it.
  assign drop_deletion = (kill_take && kill_index == send_tag && !out_msg.linked && !kill_again)
      ? kill_deletion : kill_del_q[send_tag];

  tnv_be_post #(
      .Cfg(Cfg)
  ) u_post (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(take_cmd),
      .cmd_tag(be_cmd.tag[TagIdxW-1:0]),
      .cmd_fn(be_cmd.fn),
      .td_valid(td_pick),
      .td_tag(out_in.tag[TagIdxW-1:0]),
      .td_status(out_in.status),
      .rsp_grant(grant_ok),
      .rsp_done(done_ok),
      .rsp_tag(be_rsp.tag),
      .rsp_payload(be_rsp.payload),
      .rsp_xfer_failed(xfer_failed_q[rsp_tag]),
      .rsp_killed(kill_q[rsp_tag] || kill_hit_rsp),
      .rsp_kill_deletion(kill_hit_rsp ? kill_deletion : kill_del_q[rsp_tag]),
      .flushing(flushing),
      .closing(closing),
      .grant_s1(grant_s1),
      .tag_s1(tag_s1),
      .fn_s1(fn_s1),
      .grant_fault(grant_fault),
      .grant_taken(grant_taken),
      .done_s1(done_s1),
      .drop_valid(drop),
      .drop_tag(out_tag),
      .drop_fn(out_fn),
      .drop_killed(drop_killed),
      .drop_deletion(drop_deletion),
      .scan_free(scan_free),
      .scan_tag(scan_tag),
      .scan_fn(scan_fn),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .kill_td_valid(kill_td_valid),
      .kill_td_ready(kill_td_pick),
      .kill_td_tag(kill_td_tag),
      .kill_td_fn(kill_td_fn),
      .kill_td_status(kill_td_status),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .cpl_fn(cpl_fn)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= 1'b0;
      cfs_set_all <= 1'b0;
    end else begin
      fault_q <= rsp_fault;
      cfs_set_all <= fault_q || grant_fault;
    end
  end

  // A FLUSH is picked only when its function owes no TRANSFER_DONE, counting
  // every GRANT taken up to the cycle before, and only into an empty output
  // register, so that it shows in the next cycle. A GRANT of the function
  // taken in the pick cycle or later is dropped (tnv_be_flush closing), so
  // none can slip in behind FLUSH. A GRANT of any function in the last two
  // cycles holds the pick, because its function is read only a cycle after
  // it is taken. Commands wait meanwhile and transfer ends go on.
  logic [31:0] xfer_busy_all;

  assign xfer_busy_all = 32'(be_fn_xfer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_open_q <= 1'b0;
    end else begin
      seq_open_q <= seq_flush && !seq_ready && !xfer_busy_all[seq_in.fn] && !grant_s1 &&
          !(rsp_take && rsp_is_grant);
    end
  end

  // Function bookkeeping for tnv_rst
  logic rsp_flush_done;
  logic rsp_shutdown_done;

  assign rsp_flush_done = other_ok && (be_rsp.kind == BeFlushDone);
  assign rsp_shutdown_done = other_ok && (be_rsp.kind == BeShutdownDone);

  // A walked tag must not change in this cycle, nor be a GRANT on its way
  // back. Any response naming the tag holds the walk, to keep the response
  // check out of this path.
  assign scan_busy = (tag_state_q[scan_tag] == TagWaitGrant) ||
      (tag_state_q[scan_tag] == TagWaitDone);
  assign scan_hold = (be_rsp_valid && rsp_tag == scan_tag) || (grant_s1 && tag_s1 == scan_tag);
  assign scan_push_ready = !done_s1 && !drop;

  // A granted transfer is counted in the cycle after its function is read,
  // which comes late out of the tag table's macros
  logic grant_count_q;
  logic [FnW-1:0] grant_fn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count_q <= 1'b0;
      grant_fn_q <= '0;
    end else begin
      grant_count_q <= grant_taken;
      if (grant_taken) grant_fn_q <= fn_s1;
    end
  end

  tnv_be_flush #(
      .Cfg(Cfg)
  ) u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .tag_in_valid(take_cmd),
      .tag_in_tag(be_cmd.tag[TagIdxW-1:0]),
      .tag_in_fn(be_cmd.fn),
      .tag_out_valid(cpl_valid && cpl_ready),
      .tag_out_fn(cpl_fn),
      .xfer_in_valid(grant_count_q),
      .xfer_in_fn(grant_fn_q),
      .xfer_now_valid(grant_taken),
      .xfer_now_fn(fn_s1),
      .xfer_out_valid(send && out_msg.kind == BeTransferDone),
      .xfer_out_fn(out_fn),
      .flush_pick(seq_pick && seq_in.kind == BeFlush),
      .pick_fn(seq_in.fn),
      .flush_sent(send && out_msg.kind == BeFlush),
      .shutdown_sent(send && out_msg.kind == BeShutdown),
      .sent_fn(out_fn),
      .flush_done(rsp_flush_done),
      .shutdown_done(rsp_shutdown_done),
      .done_fn(be_rsp.fn),
      .flush_out(flush_out),
      .shutdown_out(shutdown_out),
      .flushing(flushing),
      .closing(closing),
      .be_fn_tags(be_fn_tags),
      .be_fn_xfer(be_fn_xfer),
      .scan_tag(scan_tag),
      .scan_fn(scan_fn),
      .scan_busy(scan_busy),
      .scan_hold(scan_hold),
      .scan_push_ready(scan_push_ready),
      .scan_free(scan_free)
  );

  // Sequence events, one cycle after the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_evt_valid <= 1'b0;
      seq_evt <= '0;
    end else begin
      seq_evt_valid <= other_ok && (be_rsp.kind == BeFlushDone || be_rsp.kind == BeShutdownDone ||
                                    be_rsp.kind == BeFlrRequest);
      if (other_ok) begin
        seq_evt.kind <= be_rsp.kind;
        seq_evt.fn   <= be_rsp.fn;
      end
    end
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
  a_grant_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_hit == (grant_ok ? (NumTags'(1) << rsp_tag) : '0));
  a_done_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_hit == (done_ok ? (NumTags'(1) << rsp_tag) : '0));
  a_drop_deletion :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && drop_killed |-> drop_deletion == ((kill_mark && kill_index == send_tag) ?
      kill_deletion : kill_del_q[send_tag]));
  // Pair shadow for the fused order check. A Compare's clean TRANSFER_DONE
  // marks its Write, and only while the Write's tag still names it.
  logic [NumTags-1:0] shadow_compare_q;
  logic [NumTags-1:0] shadow_write_q;
  logic [NumTags-1:0] shadow_matched_q;
  logic [TagIdxW-1:0] shadow_partner_q[NumTags];
  logic send_clean;
  logic [TagIdxW-1:0] send_partner;

  assign send_clean   = (send_status.sct == SctGeneric) && (send_status.sc == ScSuccess);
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
  logic [31:0] flushing_all;

  assign flushing_all = 32'(flushing);

  a_no_transfer_done_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && out_msg.kind == BeTransferDone |-> !flushing_all[out_fn]);
  a_walk_frees_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_free |-> !(send_tagged && send_tag == scan_tag) && !(grant_fault &&
      tag_s1 == scan_tag));

  // Kills
  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free_valid |-> 32'(tag_free) < NumTags);
  a_kill_tag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) kill_take |-> 32'(kill_tag.tag) < NumTags);
  a_kill_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_take |-> (kill_tag.status.sc == ScAbortRequested || kill_deletion) &&
      kill_tag.status.sct == SctGeneric);

  // Sequence messages
  a_seq_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_msg_valid |-> (seq_msg.kind == BeFlush || seq_msg.kind == BeShutdown ||
      seq_msg.kind == BeFlrDone) && 32'(seq_msg.fn) < NumFn);
  a_seq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_msg_valid && !seq_msg_ready |=> seq_msg_valid && $stable(
      seq_msg
  ));
  a_kill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_tag_valid && !kill_tag_ready |=> kill_tag_valid && $stable(
      kill_tag
  ));
  a_xdone_ready_flop :
  assert property (@(posedge clk) disable iff (!rst_n) xdone_ready == (enable_q && !spare_valid_q));

  // Queues never overflow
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
