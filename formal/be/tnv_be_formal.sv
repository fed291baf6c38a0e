// Formal harness of the per-tag back-end state of tnv_be at four tags. The back
// end answers anything at any time; tnv_cmd and the movers follow their rules.
// The reset sequencer stays idle: no function stops, no sequence message and
// no kill.
module tnv_be_formal
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic be_req_ready,
    input logic be_rsp_valid,
    input tnv_be_rsp_t be_rsp,
    input logic be_cmd_valid,
    input tnv_be_cmd_t be_cmd,
    input logic xdone_valid,
    input tnv_xdone_t xdone,
    input logic grant_ready,
    input logic cpl_ready,
    input logic fw_event_ready,
    input logic event_ack_valid,
    input logic [FnW-1:0] event_ack_fn,
    input logic [31:0] event_ack_dw0
);

  localparam int unsigned NumTags = 4;
  localparam int unsigned IdxW = 2;

  localparam tnv_cfg_t Cfg = '{
      num_fn: 1,
      num_q: 65,
      num_tags: NumTags,
      num_vec: 65,
      num_ns: 8,
      num_walks: 16,
      fn_walks: 16,
      chase_walks: 4,
      num_rid: 128,
      rob_beats: 1024,
      fetch_max: 8,
      fetch_reads: 32,
      max_segs: 64,
      max_burst: 128,
      mdts_bytes: 262144,
      has_pi: 1'b0,
      has_fn: 1'b0
  };

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  logic be_req_valid;
  tnv_be_req_t be_req;
  logic be_rsp_ready;
  logic be_cmd_ready;
  logic xdone_ready;
  logic grant_valid;
  tnv_grant_t grant;
  logic cpl_valid;
  tnv_cpl_req_t cpl_req;
  logic ns_wr_valid;
  tnv_be_ns_t ns_wr;
  logic fw_event_valid;
  tnv_event_t fw_event;
  logic msix_ctl_valid;
  logic [FnW-1:0] msix_ctl_fn;
  tnv_be_msix_t msix_ctl;
  logic fn_cfg_valid;
  logic [FnW-1:0] fn_cfg_fn;
  tnv_be_fn_t fn_cfg;
  logic event_ack_ready;
  logic cfs_set_all;
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic seq_msg_ready;
  logic seq_evt_valid;
  tnv_seq_evt_t seq_evt;
  logic [Cfg.num_fn-1:0] be_fn_xfer;
  logic [Cfg.num_fn-1:0] be_fn_tags;
  logic kill_tag_ready;
  logic kill_tag_rsp_valid;
  tnv_kill_tag_rsp_t kill_tag_rsp;

  assign fn_ctl[0] = '0;

  tnv_be #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .be_req_valid(be_req_valid),
      .be_req_ready(be_req_ready),
      .be_req(be_req),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .xdone_valid(xdone_valid),
      .xdone_ready(xdone_ready),
      .xdone(xdone),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .fn_cfg_valid(fn_cfg_valid),
      .fn_cfg_fn(fn_cfg_fn),
      .fn_cfg(fn_cfg),
      .event_ack_valid(event_ack_valid),
      .event_ack_ready(event_ack_ready),
      .event_ack_fn(event_ack_fn),
      .event_ack_dw0(event_ack_dw0),
      .cfs_set_all(cfs_set_all),
      .fn_ctl(fn_ctl),
      .fn_stop('0),
      .seq_msg_valid(1'b0),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg('0),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .kill_tag_valid(1'b0),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag('0),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

  // Life of each tag as seen at the ports
  logic cmd_take;
  logic xdone_take;
  logic send;
  logic send_command;
  logic send_transfer_done;
  logic grant_take;
  logic cpl_take;

  assign cmd_take = be_cmd_valid && be_cmd_ready;
  assign xdone_take = xdone_valid && xdone_ready;
  assign send = be_req_valid && be_req_ready;
  assign send_command = send && (be_req.kind == BeCommand || be_req.kind == BeAdmin);
  assign send_transfer_done = send && be_req.kind == BeTransferDone;
  assign grant_take = grant_valid && grant_ready;
  assign cpl_take = cpl_valid && cpl_ready;

  logic [NumTags-1:0] in_use;
  logic [NumTags-1:0] wants_grant;
  logic [NumTags-1:0] commanded;
  logic [NumTags-1:0] granted;
  logic [NumTags-1:0] ended;
  logic [NumTags-1:0] transfer_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      wants_grant <= '0;
      commanded <= '0;
      granted <= '0;
      ended <= '0;
      transfer_done <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (cmd_take && be_cmd.tag == TagW'(t)) begin
          in_use[t] <= 1'b1;
          wants_grant[t] <= be_cmd.xfer;
        end
        if (send_command && be_req.tag == TagW'(t)) commanded[t] <= 1'b1;
        if (grant_take && grant.tag == TagW'(t)) granted[t] <= 1'b1;
        if (xdone_take && xdone.tag == TagW'(t)) ended[t] <= 1'b1;
        if (send_transfer_done && be_req.tag == TagW'(t)) transfer_done[t] <= 1'b1;
        if (cpl_take && cpl_req.tag == TagW'(t)) begin
          // The tag goes back to the pool once its completion is taken
          in_use[t] <= 1'b0;
          commanded[t] <= 1'b0;
          granted[t] <= 1'b0;
          ended[t] <= 1'b0;
          transfer_done[t] <= 1'b0;
        end
      end
    end
  end

  // tnv_cmd hands over a free tag once; the movers end only granted transfers, once
  logic cmd_wait;
  logic xdone_wait;
  tnv_be_cmd_t cmd_q;
  tnv_xdone_t xdone_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wait <= 1'b0;
      xdone_wait <= 1'b0;
    end else begin
      cmd_wait <= be_cmd_valid && !be_cmd_ready;
      xdone_wait <= xdone_valid && !xdone_ready;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= be_cmd;
    xdone_q <= xdone;
  end

  always_comb begin
    if (rst_n) begin
      if (be_cmd_valid) begin
        assume (32'(be_cmd.tag) < NumTags && !in_use[be_cmd.tag[IdxW-1:0]]);
        assume (!be_cmd.admin || be_cmd.xfer);
      end
      if (cmd_wait) assume (be_cmd_valid && be_cmd == cmd_q);
      if (xdone_valid) begin
        assume (32'(xdone.tag) < NumTags && granted[xdone.tag[IdxW-1:0]] &&
                !ended[xdone.tag[IdxW-1:0]]);
      end
      if (xdone_wait) assume (xdone_valid && xdone == xdone_q);
      if (be_cmd_valid && xdone_valid) assume (be_cmd.tag != xdone.tag);
    end
  end

  // Message order per tag
  logic [IdxW-1:0] req_tag;
  logic [IdxW-1:0] grant_tag;
  logic [IdxW-1:0] cpl_tag;

  assign req_tag = be_req.tag[IdxW-1:0];
  assign grant_tag = grant.tag[IdxW-1:0];
  assign cpl_tag = cpl_req.tag[IdxW-1:0];

  always_comb begin
    if (rst_n) begin
      if (send_command) begin
        a_command_once : assert (32'(be_req.tag) < NumTags && in_use[req_tag] &&
                                 !commanded[req_tag]);
      end
      if (grant_take) begin
        a_grant_once : assert (32'(grant.tag) < NumTags && commanded[grant_tag] &&
                               wants_grant[grant_tag] && !granted[grant_tag]);
      end
      if (send_transfer_done) begin
        a_transfer_done_after_grant : assert (32'(be_req.tag) < NumTags && granted[req_tag] &&
                                              ended[req_tag] && !transfer_done[req_tag]);
      end
      if (cpl_take) begin
        a_done_once : assert (cpl_req.has_tag && 32'(cpl_req.tag) < NumTags &&
                              commanded[cpl_tag] &&
                              (!granted[cpl_tag] || transfer_done[cpl_tag]));
      end
    end
  end

endmodule
