// Formal harness of the per-tag back-end state of tnv_be at two tags, enough
// for one fused pair, or at four. The back end answers anything at any time;
// tnv_cmd and the movers follow their rules. The reset sequencer stays idle:
// no function stops, no sequence message and no kill.
module tnv_be_formal
  import tnv_pkg::*;
#(
    parameter int unsigned NumTags = 2
) (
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

  localparam int unsigned IdxW = $clog2(NumTags);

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
      .event_ack_sent_valid(),
      .event_ack_sent_fn(),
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
      .tag_free_valid(1'b0),
      .tag_free('0),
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

  // Fused pair in progress on be_cmd
  logic pair_open_q;
  logic [TagW-1:0] pair_compare_q;
  logic [TagW-1:0] pair_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
      pair_compare_q <= '0;
      pair_write_q <= '0;
    end else if (cmd_take) begin
      pair_open_q <= be_cmd.linked && !pair_open_q;
      pair_compare_q <= be_cmd.tag;
      pair_write_q <= be_cmd.link_tag;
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
      // A fused pair comes as tnv_cmd sends it: the Compare names a free tag
      // for its Write, and the Write follows at once, naming the Compare
      if (be_cmd_valid && be_cmd.linked && !pair_open_q) begin
        assume (be_cmd.sqe.fuse == FuseFirst && 32'(be_cmd.link_tag) < NumTags &&
                be_cmd.link_tag != be_cmd.tag && !in_use[be_cmd.link_tag[IdxW-1:0]]);
      end
      if (pair_open_q) begin
        assume (be_cmd_valid && be_cmd.linked && be_cmd.sqe.fuse == FuseSecond && be_cmd.tag == pair_write_q &&
                be_cmd.link_tag == pair_compare_q);
      end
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


  // Induction strengthening. Every tag in use is in exactly one place in the
  // unit, and the place matches its life above. The reset sequencer is idle,
  // so nothing is flushed, stopped or killed.
  localparam int unsigned BufDepth = 4;
  localparam int unsigned ReleaseDepth = NumTags / 2;
  localparam int unsigned GrantW = $bits(tnv_grant_t);
  localparam int unsigned CplW = TagW + FnW + $bits(tnv_status_t) + 32;
  localparam int unsigned ReleaseW = $bits(tnv_xdone_t) + FnW;

  typedef logic [3:0] count_t;

  // Tags held in one queue: RAM words from the read pointer, the word being
  // read, and the output buffer
  function automatic count_t queue_copies(
      input int unsigned t, input int unsigned depth, input int unsigned ram_count,
      input int unsigned rd_ptr, input logic [TagW-1:0] ram_tags[NumTags], input logic pending,
      input logic [TagW-1:0] pending_tag, input int unsigned buf_count, input int unsigned buf_rd,
      input logic [TagW-1:0] buf_tags[BufDepth]);
    count_t n;
    n = '0;
    // Tag NumTags stands for every tag out of range
    for (int unsigned k = 0; k < NumTags; k++) begin
      if (k < depth && k < ram_count && (32'(ram_tags[(rd_ptr + k) % depth]) == t ||
          (t == NumTags && 32'(ram_tags[(rd_ptr + k) % depth]) > NumTags))) begin
        n += 1'b1;
      end
    end
    if (pending && (32'(pending_tag) == t || (t == NumTags && 32'(pending_tag) > NumTags))) begin
      n += 1'b1;
    end
    for (int unsigned k = 0; k < BufDepth; k++) begin
      if (k < buf_count && (32'(buf_tags[(buf_rd + k) % BufDepth]) == t ||
          (t == NumTags && 32'(buf_tags[(buf_rd + k) % BufDepth]) > NumTags))) begin
        n += 1'b1;
      end
    end
    return n;
  endfunction

  logic [TagW-1:0] grant_ram[NumTags];
  logic [TagW-1:0] grant_buf[BufDepth];
  logic [TagW-1:0] cpl_ram[NumTags];
  logic [TagW-1:0] cpl_buf[BufDepth];
  logic [TagW-1:0] release_ram[NumTags];
  logic [TagW-1:0] release_buf[BufDepth];

  for (genvar i = 0; i < NumTags; i++) begin : g_ram
    assign grant_ram[i] = dut.u_post.u_grant_queue.u_ram.g_flops.mem[i][GrantW-TagW+:TagW];
    assign cpl_ram[i] = dut.u_post.u_cpl_queue.u_ram.g_flops.mem[i][CplW-TagW+:TagW];
    if (i < ReleaseDepth) begin : g_release
      assign release_ram[i] = dut.u_fused.u_release_queue.u_ram.g_flops.mem[i][ReleaseW-TagW+:TagW];
    end else begin : g_none
      assign release_ram[i] = '0;
    end
  end

  for (genvar i = 0; i < BufDepth; i++) begin : g_buf
    assign grant_buf[i] = dut.u_post.u_grant_queue.u_buf.mem[i].tag;
    assign cpl_buf[i] = dut.u_post.u_cpl_queue.u_buf.mem[i].tag;
    assign release_buf[i] = dut.u_fused.u_release_queue.u_buf.mem[i].xdone.tag;
  end

  // Places of each tag
  count_t command_copies[NumTags];
  count_t td_copies[NumTags];
  count_t stage_copies[NumTags];
  count_t grant_copies[NumTags+1];
  count_t release_copies[NumTags+1];
  count_t cpl_copies[NumTags+1];
  logic out_main_full;
  logic out_spare_full;
  logic out_main_command;
  logic out_spare_command;
  logic [IdxW-1:0] out_main_tag;
  logic [IdxW-1:0] out_spare_tag;

  assign out_main_full = dut.u_out.main_full;
  assign out_spare_full = dut.u_out.spare_full;
  assign out_main_command = dut.u_out.main_meta.command;
  assign out_spare_command = dut.u_out.spare_meta.command;
  assign out_main_tag = dut.u_out.main_meta.tag[IdxW-1:0];
  assign out_spare_tag = dut.u_out.spare_meta.tag[IdxW-1:0];

  always_comb begin
    for (int unsigned t = 0; t <= NumTags; t++) begin
      grant_copies[t] = queue_copies(
          t, NumTags, 32'(dut.u_post.u_grant_queue.ram_count_q),
          32'(dut.u_post.u_grant_queue.rd_ptr_q), grant_ram,
          dut.u_post.u_grant_queue.read_pending_q,
          dut.u_post.u_grant_queue.u_ram.rdata[GrantW-TagW+:TagW],
          32'(dut.u_post.u_grant_queue.u_buf.count), 32'(dut.u_post.u_grant_queue.u_buf.rd_ptr),
          grant_buf);
      release_copies[t] = queue_copies(
          t, ReleaseDepth, 32'(dut.u_fused.u_release_queue.ram_count_q),
          32'(dut.u_fused.u_release_queue.rd_ptr_q), release_ram,
          dut.u_fused.u_release_queue.read_pending_q,
          dut.u_fused.u_release_queue.u_ram.rdata[ReleaseW-TagW+:TagW],
          32'(dut.u_fused.u_release_queue.u_buf.count),
          32'(dut.u_fused.u_release_queue.u_buf.rd_ptr), release_buf);
      cpl_copies[t] = queue_copies(
          t, NumTags, 32'(dut.u_post.u_cpl_queue.ram_count_q),
          32'(dut.u_post.u_cpl_queue.rd_ptr_q), cpl_ram, dut.u_post.u_cpl_queue.read_pending_q,
          dut.u_post.u_cpl_queue.u_ram.rdata[CplW-TagW+:TagW],
          32'(dut.u_post.u_cpl_queue.u_buf.count), 32'(dut.u_post.u_cpl_queue.u_buf.rd_ptr),
          cpl_buf);
    end
    for (int unsigned t = 0; t < NumTags; t++) begin
      command_copies[t] = '0;
      td_copies[t] = '0;
      if (out_main_full && out_main_tag == IdxW'(t)) begin
        if (out_main_command) command_copies[t] += 1'b1;
        if (dut.u_out.main_data.kind == BeTransferDone) td_copies[t] += 1'b1;
      end
      if (out_spare_full && out_spare_tag == IdxW'(t)) begin
        if (out_spare_command) command_copies[t] += 1'b1;
        if (dut.u_out.spare_data.kind == BeTransferDone) td_copies[t] += 1'b1;
      end
      stage_copies[t] = '0;
      if (dut.xd_valid_q && dut.xd_q.tag[IdxW-1:0] == IdxW'(t)) stage_copies[t] += 1'b1;
      if (dut.spare_valid_q && dut.spare_q.tag[IdxW-1:0] == IdxW'(t)) stage_copies[t] += 1'b1;
      if (dut.u_fused.held_q[t]) stage_copies[t] += 1'b1;
      if (dut.u_post.grant_s1_q && dut.u_post.tag_s1_q[IdxW-1:0] == IdxW'(t)) begin
        grant_copies[t] += 1'b1;
      end
      if (dut.u_post.done_s1_q && dut.u_post.tag_s1_q[IdxW-1:0] == IdxW'(t)) begin
        cpl_copies[t] += 1'b1;
      end
      // Input registers of the grant and completion queues
      if (dut.u_post.grant_push_q && dut.u_post.grant_in_q.tag[IdxW-1:0] == IdxW'(t)) begin
        grant_copies[t] += 1'b1;
      end
      if (dut.u_post.cpl_push_q && dut.u_post.cpl_in_q.tag[IdxW-1:0] == IdxW'(t)) begin
        cpl_copies[t] += 1'b1;
      end
    end
  end

  // Held and released Writes, which the release queue must have room for
  int unsigned release_total;

  always_comb begin
    release_total = 32'(release_copies[NumTags]);
    for (int unsigned t = 0; t < NumTags; t++) begin
      release_total += 32'(release_copies[t]) + 32'(dut.u_fused.held_q[t]);
    end
  end

  // Queue bookkeeping
  always_comb begin
    if (rst_n) begin
      s_grant_queue : assert (dut.u_post.u_grant_queue.count ==
                              dut.u_post.u_grant_queue.ram_count_q +
                              dut.u_post.u_grant_queue.read_pending_q +
                              dut.u_post.u_grant_queue.u_buf.count &&
                              32'(dut.u_post.u_grant_queue.wr_ptr_q) ==
                              (32'(dut.u_post.u_grant_queue.rd_ptr_q) +
                               32'(dut.u_post.u_grant_queue.ram_count_q)) % NumTags &&
                              dut.u_post.u_grant_queue.u_buf.wr_ptr == 2'(
                              dut.u_post.u_grant_queue.u_buf.rd_ptr +
                              dut.u_post.u_grant_queue.u_buf.count) &&
                              32'(dut.u_post.u_grant_queue.u_buf.count) +
                              32'(dut.u_post.u_grant_queue.read_pending_q) <= BufDepth &&
                              32'(dut.u_post.u_grant_queue.ram_count_q) <= NumTags);
      s_cpl_queue : assert (dut.u_post.u_cpl_queue.count ==
                            dut.u_post.u_cpl_queue.ram_count_q +
                            dut.u_post.u_cpl_queue.read_pending_q +
                            dut.u_post.u_cpl_queue.u_buf.count &&
                            32'(dut.u_post.u_cpl_queue.wr_ptr_q) ==
                            (32'(dut.u_post.u_cpl_queue.rd_ptr_q) +
                             32'(dut.u_post.u_cpl_queue.ram_count_q)) % NumTags &&
                            dut.u_post.u_cpl_queue.u_buf.wr_ptr == 2'(
                            dut.u_post.u_cpl_queue.u_buf.rd_ptr +
                            dut.u_post.u_cpl_queue.u_buf.count) &&
                            32'(dut.u_post.u_cpl_queue.u_buf.count) +
                            32'(dut.u_post.u_cpl_queue.read_pending_q) <= BufDepth &&
                            32'(dut.u_post.u_cpl_queue.ram_count_q) <= NumTags);
      s_release_queue : assert (dut.u_fused.u_release_queue.count ==
                                dut.u_fused.u_release_queue.ram_count_q +
                                dut.u_fused.u_release_queue.read_pending_q +
                                dut.u_fused.u_release_queue.u_buf.count &&
                                32'(dut.u_fused.u_release_queue.wr_ptr_q) ==
                                (32'(dut.u_fused.u_release_queue.rd_ptr_q) +
                                 32'(dut.u_fused.u_release_queue.ram_count_q)) % ReleaseDepth &&
                                dut.u_fused.u_release_queue.u_buf.wr_ptr == 2'(
                                dut.u_fused.u_release_queue.u_buf.rd_ptr +
                                dut.u_fused.u_release_queue.u_buf.count) &&
                                32'(dut.u_fused.u_release_queue.u_buf.count) +
                                32'(dut.u_fused.u_release_queue.read_pending_q) <= BufDepth &&
                                32'(dut.u_fused.u_release_queue.ram_count_q) <= ReleaseDepth);
      s_kill_queue_empty : assert (!dut.u_post.kill_td_push_q &&
                                   dut.u_post.u_kill_td_queue.count == '0 &&
                                   dut.u_post.u_kill_td_queue.ram_count_q == '0 &&
                                   !dut.u_post.u_kill_td_queue.read_pending_q &&
                                   dut.u_post.u_kill_td_queue.u_buf.count == '0);
      s_sequencer_idle : assert (dut.kill_q == '0 && dut.u_flush.flush_q == '0 &&
                                 dut.u_flush.shutdown_q == '0 && dut.u_flush.scan_mask_q == '0 &&
                                 dut.u_post.flushing_q == '0 && !dut.u_out.main_killed &&
                                 !dut.u_out.spare_killed && dut.fn_stop_q == '0 &&
                                 !dut.u_seq_in.main_full && !dut.u_seq_in.spare_full);
      s_queue_tags : assert (grant_copies[NumTags] == '0 && release_copies[NumTags] == '0 &&
                             cpl_copies[NumTags] == '0);
      s_release_bound : assert (release_total <= ReleaseDepth);
      s_held_open : assert ((dut.u_fused.held_q & ~dut.u_fused.open_q) == '0);
      s_pair_lock : assert (dut.pair_lock_q == pair_open_q);
      s_one_response : assert (!(dut.u_post.grant_s1_q && dut.u_post.done_s1_q));
      s_s1_tag : assert (!(dut.u_post.grant_s1_q || dut.u_post.done_s1_q) ||
                         32'(dut.u_post.tag_s1_q) < NumTags);
      s_push_tags : assert ((!dut.u_post.grant_push_q ||
                             32'(dut.u_post.grant_in_q.tag) < NumTags) &&
                            (!dut.u_post.cpl_push_q || 32'(dut.u_post.cpl_in_q.tag) < NumTags));
      s_out_order : assert (!out_spare_full || out_main_full);
      s_out_kinds : assert (!out_main_full || dut.u_out.main_data.kind == BeCommand ||
                            dut.u_out.main_data.kind == BeAdmin ||
                            dut.u_out.main_data.kind == BeTransferDone ||
                            dut.u_out.main_data.kind == BeEventAck);
      s_out_spare_kinds : assert (!out_spare_full || dut.u_out.spare_data.kind == BeCommand ||
                                  dut.u_out.spare_data.kind == BeAdmin ||
                                  dut.u_out.spare_data.kind == BeTransferDone ||
                                  dut.u_out.spare_data.kind == BeEventAck);
      s_out_meta : assert ((!out_main_full ||
                            (dut.u_out.main_meta.tag == dut.u_out.main_data.tag &&
                             dut.u_out.main_meta.command == (dut.u_out.main_data.kind == BeCommand ||
                             dut.u_out.main_data.kind == BeAdmin) &&
                             dut.u_out.main_meta.xfer == dut.u_out.main_data.xfer &&
                             32'(dut.u_out.main_data.tag) < NumTags)) &&
                           (!out_spare_full ||
                            (dut.u_out.spare_meta.tag == dut.u_out.spare_data.tag &&
                             dut.u_out.spare_meta.command == (dut.u_out.spare_data.kind == BeCommand ||
                             dut.u_out.spare_data.kind == BeAdmin) &&
                             dut.u_out.spare_meta.xfer == dut.u_out.spare_data.xfer &&
                             32'(dut.u_out.spare_data.tag) < NumTags)));
      s_stage_tags : assert ((!dut.xd_valid_q || 32'(dut.xd_q.tag) < NumTags) &&
                             (!dut.spare_valid_q || 32'(dut.spare_q.tag) < NumTags) &&
                             (!dut.spare_valid_q || dut.xd_valid_q));
    end
  end

  // Life of each tag against its place and its state in tnv_be
  for (genvar t = 0; t < NumTags; t++) begin : g_life
    logic [1:0] state;
    logic command_xfer;

    assign state = dut.tag_state_q[t];
    assign command_xfer = (out_main_full && out_main_command && out_main_tag == IdxW'(t)) ?
        dut.u_out.main_data.xfer : dut.u_out.spare_data.xfer;

    always_comb begin
      if (rst_n) begin
        s_places : assert (32'(command_copies[t]) + 32'(td_copies[t]) + 32'(stage_copies[t]) +
                           32'(grant_copies[t]) + 32'(release_copies[t]) + 32'(cpl_copies[t]) <= 1);
        s_pool : assert (in_use[t] || (state == 2'd0 && command_copies[t] == '0 &&
                                       td_copies[t] == '0 && stage_copies[t] == '0 &&
                                       grant_copies[t] == '0 && release_copies[t] == '0 &&
                                       cpl_copies[t] == '0 && !commanded[t] && !granted[t] &&
                                       !ended[t] && !transfer_done[t]));
        s_taken : assert (!in_use[t] || commanded[t] ||
                          (command_copies[t] == 4'd1 && state == 2'd0 &&
                           command_xfer == wants_grant[t] && !granted[t] && !ended[t] &&
                           !transfer_done[t] && td_copies[t] == '0 && stage_copies[t] == '0 &&
                           grant_copies[t] == '0 && release_copies[t] == '0 &&
                           cpl_copies[t] == '0));
        s_commanded : assert (!commanded[t] || (in_use[t] && command_copies[t] == '0));
        s_wait_grant : assert (state != 2'd1 || (commanded[t] && wants_grant[t] && !granted[t] &&
                                                 !ended[t] && !transfer_done[t] &&
                                                 grant_copies[t] == '0 && stage_copies[t] == '0 &&
                                                 release_copies[t] == '0 && td_copies[t] == '0 &&
                                                 cpl_copies[t] == '0));
        s_granted : assert (state != 2'd2 || (commanded[t] && wants_grant[t] && !transfer_done[t] &&
                                              cpl_copies[t] == '0 &&
                                              (granted[t] || (grant_copies[t] == 4'd1 && !ended[t])) &&
                                              (!granted[t] || grant_copies[t] == '0) &&
                                              (ended[t] || (stage_copies[t] == '0 &&
                                               release_copies[t] == '0 && td_copies[t] == '0)) &&
                                              (!ended[t] || 32'(stage_copies[t]) +
                                               32'(release_copies[t]) + 32'(td_copies[t]) == 1)));
        s_wait_done : assert (state != 2'd3 || (commanded[t] && (transfer_done[t] ||
                                                (!wants_grant[t] && !granted[t])) &&
                                                grant_copies[t] == '0 && stage_copies[t] == '0 &&
                                                release_copies[t] == '0 && td_copies[t] == '0 &&
                                                cpl_copies[t] == '0));
        s_done : assert (state != 2'd0 || !commanded[t] || (cpl_copies[t] == 4'd1 &&
                                                           !dut.u_fused.open_q[t] &&
                                                           (!granted[t] || transfer_done[t]) &&
                                                           grant_copies[t] == '0 &&
                                                           stage_copies[t] == '0 &&
                                                           release_copies[t] == '0 &&
                                                           td_copies[t] == '0));
        s_transfer_done : assert (!transfer_done[t] || (granted[t] && ended[t]));
        s_ended : assert (!ended[t] || granted[t]);
        s_granted_wanted : assert (!granted[t] || wants_grant[t]);
      end
    end
  end

  // Fused pairs. A tag's role comes from the tag information RAM once its
  // COMMAND is sent, and from the output register before. The two halves of
  // an open pair name each other, except for the cycle after one of them
  // ends with DONE, when the fused stage closes the other.
  localparam int unsigned InfoW = FnW + 2 + IdxW;

  logic [NumTags-1:0] role_linked;
  logic [NumTags-1:0] role_first;
  logic [IdxW-1:0] role_partner[NumTags];
  logic [NumTags-1:0] role_partner_ok;
  logic [InfoW-1:0] info_mem[NumTags];
  logic [InfoW-1:0] link_mem[NumTags];

  for (genvar t = 0; t < NumTags; t++) begin : g_role
    assign info_mem[t] = dut.u_tag_info.g_flops.mem[t];
    assign link_mem[t] = dut.u_fused.u_link.g_flops.mem[t];

    always_comb begin
      if (commanded[t]) begin
        role_linked[t] = info_mem[t][IdxW+1];
        role_first[t] = info_mem[t][IdxW];
        role_partner[t] = info_mem[t][IdxW-1:0];
        role_partner_ok[t] = 1'b1;
      end else if (!in_use[t]) begin
        // The Write of a pair whose Compare is taken, still on be_cmd
        role_linked[t] = pair_open_q && pair_write_q == TagW'(t);
        role_first[t] = 1'b0;
        role_partner[t] = pair_compare_q[IdxW-1:0];
        role_partner_ok[t] = 32'(pair_compare_q) < NumTags;
      end else if (out_main_full && out_main_command && out_main_tag == IdxW'(t)) begin
        role_linked[t] = dut.u_out.main_data.linked;
        role_first[t] = dut.u_out.main_data.sqe.fuse == FuseFirst;
        role_partner[t] = dut.u_out.main_data.link_tag[IdxW-1:0];
        role_partner_ok[t] = 32'(dut.u_out.main_data.link_tag) < NumTags;
      end else begin
        role_linked[t] = dut.u_out.spare_data.linked;
        role_first[t] = dut.u_out.spare_data.sqe.fuse == FuseFirst;
        role_partner[t] = dut.u_out.spare_data.link_tag[IdxW-1:0];
        role_partner_ok[t] = 32'(dut.u_out.spare_data.link_tag) < NumTags;
      end
    end
  end

  logic fused_done_s1;
  logic [IdxW-1:0] fused_done_tag;
  logic [InfoW-1:0] fused_done_link;

  assign fused_done_s1 = dut.u_fused.done_s1_q;
  assign fused_done_tag = dut.u_post.tag_s1_q[IdxW-1:0];
  assign fused_done_link = dut.u_fused.done_link;

  always_comb begin
    if (rst_n) begin
      s_fused_done : assert (fused_done_s1 == dut.u_post.done_s1_q &&
                             (!fused_done_s1 || fused_done_link == link_mem[fused_done_tag]));
      s_stage_info : assert (!dut.xd_valid_q ||
                             (dut.xd_info == info_mem[dut.xd_q.tag[IdxW-1:0]] &&
                              dut.u_fused.xd_open_q == dut.u_fused.open_q[dut.xd_q.tag[IdxW-1:0]]));
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_pair
    logic [IdxW-1:0] p;

    assign p = role_partner[t];

    always_comb begin
      if (rst_n) begin
        s_info_copies : assert (!commanded[t] || info_mem[t] == link_mem[t]);
        s_open_in_use : assert (!dut.u_fused.open_q[t] || ((in_use[t] || (pair_open_q &&
                                                           pair_write_q == TagW'(t))) &&
                                                           role_linked[t] && role_partner_ok[t] &&
                                                           p != IdxW'(t)));
        s_pair_pending : assert (!pair_open_q || (!in_use[pair_write_q[IdxW-1:0]] &&
                                                  32'(pair_write_q) < NumTags &&
                                                  in_use[pair_compare_q[IdxW-1:0]] &&
                                                  !commanded[pair_compare_q[IdxW-1:0]] &&
                                                  (out_spare_full ? (out_spare_command &&
                                                   out_spare_tag == pair_compare_q[IdxW-1:0]) :
                                                   (out_main_full && out_main_command &&
                                                    out_main_tag == pair_compare_q[IdxW-1:0])) &&
                                                  32'(pair_compare_q) < NumTags &&
                                                  dut.pair_lock_q));
        s_open_pair : assert (!dut.u_fused.open_q[t] || (dut.u_fused.open_q[p] &&
                              role_linked[p] && role_partner[p] == IdxW'(t) &&
                              role_first[p] == !role_first[t]) ||
                              (fused_done_s1 && dut.u_fused.done_open_s1_q &&
                               fused_done_tag == p && fused_done_link[IdxW+1] &&
                               fused_done_link[IdxW-1:0] == IdxW'(t)));
        s_held_write : assert (!dut.u_fused.held_q[t] || (role_linked[t] && !role_first[t]));
        s_released_write : assert (release_copies[t] == '0 || (role_linked[t] && !role_first[t] &&
                                                               !dut.u_fused.open_q[t]));
      end
    end
  end

  // Room in the release queue. A Write of an open pair whose COMMAND has
  // reached the back end may still be held, so it counts against the queue
  // too. This rests on the output arbitration, which picks a released Write
  // ahead of any other transfer end and right after a COMMAND.
  int unsigned live_sent;
  logic out_main_write;

  always_comb begin
    live_sent = 0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (dut.u_fused.open_q[t] && commanded[t] && role_linked[t] && !role_first[t] &&
          !dut.u_fused.held_q[t]) begin
        live_sent += 1;
      end
    end
  end

  logic out_spare_write;
  logic out_tail_write;

  assign out_main_write = out_main_full && out_main_command && dut.u_out.main_data.linked &&
      dut.u_out.main_data.sqe.fuse == FuseSecond;
  assign out_spare_write = out_spare_full && out_spare_command && dut.u_out.spare_data.linked &&
      dut.u_out.spare_data.sqe.fuse == FuseSecond;
  assign out_tail_write = out_spare_full ? out_spare_write : out_main_write;

  always_comb begin
    if (rst_n) begin
      s_release_room : assert (release_total + live_sent <= ReleaseDepth);
      s_write_last : assert (!out_tail_write || (dut.prefer_xdone_q && !dut.pair_lock_q));
    end
  end

  // Every Write of an open pair may still end up in the release queue, so
  // queued releases and open Writes together must fit in it. While the
  // output prefers commands, fewer Writes than the queue holds can still be
  // held, since the transfer end picked last was not one of them. While
  // releases wait there, that transfer end is still the last entry of the
  // output register, so its tag is in use and, at four tags, no new pair
  // can be taken. We keep the tag of the last transfer end picked and
  // whether anything entered the output register after it.
  logic last_td_after_q;
  logic [IdxW-1:0] last_td_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_td_after_q <= 1'b0;
      last_td_tag_q <= '0;
    end else if (dut.out_in_valid && dut.out_in_ready) begin
      last_td_after_q <= !dut.td_pick;
      if (dut.td_pick) last_td_tag_q <= dut.out_in.tag[IdxW-1:0];
    end
  end

  int unsigned queued_releases;
  int unsigned open_writes;
  int unsigned open_holdable;
  logic arbiter_free;
  logic last_td_tail;

  always_comb begin
    queued_releases = 0;
    open_writes = 0;
    open_holdable = 0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      queued_releases += 32'(release_copies[t]);
      if (dut.u_fused.open_q[t] && role_linked[t] && !role_first[t]) begin
        open_writes += 1;
        if (!ended[t] || stage_copies[t] != '0) open_holdable += 1;
      end
    end
  end

  assign arbiter_free = !dut.prefer_xdone_q && !dut.pair_lock_q;
  assign last_td_tail = !last_td_after_q &&
      (out_spare_full ? (dut.u_out.spare_data.kind == BeTransferDone &&
                         out_spare_tag == last_td_tag_q) :
                        (out_main_full && dut.u_out.main_data.kind == BeTransferDone &&
                         out_main_tag == last_td_tag_q));

  always_comb begin
    if (rst_n) begin
      s_release_bypass : assert (dut.u_fused.u_release_queue.ram_count_q == '0 &&
                                 !dut.u_fused.u_release_queue.read_pending_q);
      s_release_open : assert (queued_releases + open_writes <= ReleaseDepth);
      s_holdable : assert (!arbiter_free || open_holdable < ReleaseDepth);
      if (arbiter_free && queued_releases != 0 &&
          (queued_releases == ReleaseDepth || open_holdable != 0)) begin
        s_release_first : assert (last_td_tail);
      end
    end
  end

  // Reachability of the fused release and of both ends of a tag's life
  always_comb begin
    if (rst_n) begin
      c_pair_taken : cover (cmd_take && pair_open_q);
      c_both_granted : cover (granted == '1);
      c_write_released : cover (dut.release_pick);
      c_done_after_transfer : cover (cpl_take && transfer_done[cpl_tag]);
      c_release_full : cover (queued_releases == ReleaseDepth);
    end
  end

endmodule
