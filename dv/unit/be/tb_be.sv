// Unit testbench of tnv_be with a back-end model, a transfer model and faults
module tb_be;
  import tnv_pkg::*;

`ifdef TB_BE_ENTERPRISE
  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
`else
  localparam tnv_cfg_t Cfg = TNV_CLIENT;
`endif
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned NumCmds = 3000;
  localparam int unsigned Watchdog = 400000;

  // Tag life as the testbench sees it
  typedef enum int {
    Pool,
    Queued,
    AtBackEnd,
    Granted,
    Moving,
    Finished,
    WaitDone,
    DoneSent
  } life_e;

  typedef struct {
    int due;
    tnv_be_rsp_kind_e kind;
    int tag;
    logic [FnW-1:0] fn;
    tnv_be_payload_t payload;
    bit fault;
  } rsp_item_t;

  typedef struct {
    int due;
    tnv_xdone_t xdone;
  } xdone_item_t;

  // Result of a fused Compare as the Write sees it
  typedef enum int {
    VerdictNone,
    VerdictMatch,
    VerdictFail
  } verdict_e;

  localparam tnv_status_t CompareFailure = '{
      dnr: 1'b1,
      more: 1'b0,
      crd: 2'b00,
      sct: SctMediaIntegrity,
      sc: ScCompareFailure
  };
  localparam tnv_status_t FailedFused = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SctGeneric,
      sc: ScAbortFailedFused
  };

  logic clk;
  logic rst_n;
  logic be_req_valid;
  logic be_req_ready;
  tnv_be_req_t be_req;
  logic be_rsp_valid;
  logic be_rsp_ready;
  tnv_be_rsp_t be_rsp;
  logic be_cmd_valid;
  logic be_cmd_ready;
  tnv_be_cmd_t be_cmd;
  logic xdone_valid;
  logic xdone_ready;
  tnv_xdone_t xdone;
  logic grant_valid;
  logic grant_ready;
  tnv_grant_t grant;
  logic cpl_valid;
  logic cpl_ready;
  tnv_cpl_req_t cpl_req;
  logic ns_wr_valid;
  tnv_be_ns_t ns_wr;
  logic fw_event_valid;
  logic fw_event_ready;
  tnv_event_t fw_event;
  logic msix_ctl_valid;
  logic [FnW-1:0] msix_ctl_fn;
  tnv_be_msix_t msix_ctl;
  logic cfs_set_all;
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] fn_stop;
  logic seq_msg_valid;
  logic seq_msg_ready;
  tnv_seq_msg_t seq_msg;
  logic seq_evt_valid;
  tnv_seq_evt_t seq_evt;
  logic [Cfg.num_fn-1:0] be_fn_xfer;
  logic [Cfg.num_fn-1:0] be_fn_tags;
  logic flr_done_valid;
  logic [FnW-1:0] flr_done_fn;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic kill_tag_valid;
  logic kill_tag_ready;
  tnv_kill_tag_t kill_tag;
  logic kill_tag_rsp_valid;
  tnv_kill_tag_rsp_t kill_tag_rsp;
  logic ev_ack_valid;
  logic ev_ack_ready;
  logic [FnW-1:0] ev_ack_fn;
  logic [31:0] ev_ack_dw0;
  logic ev_ack_sent_valid;
  logic [FnW-1:0] ev_ack_sent_fn;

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
      .fn_cfg_fn(),
      .fn_cfg(),
      .event_ack_valid(ev_ack_valid),
      .event_ack_ready(ev_ack_ready),
      .event_ack_fn(ev_ack_fn),
      .event_ack_dw0(ev_ack_dw0),
      .event_ack_sent_valid(ev_ack_sent_valid),
      .event_ack_sent_fn(ev_ack_sent_fn),
      .cfs_set_all(cfs_set_all),
      .fn_ctl(fn_ctl),
      .fn_stop(fn_stop),
      .seq_msg_valid(seq_msg_valid),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg(seq_msg),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .flr_done_valid(flr_done_valid),
      .flr_done_fn(flr_done_fn),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  life_e life[NumTags];
  bit cmd_xfer[NumTags];
  bit cmd_admin[NumTags];
  logic [FnW-1:0] cmd_fn[NumTags];
  tnv_status_t xfer_status[NumTags];
  tnv_status_t exp_status[NumTags];
  logic [31:0] exp_dw0[NumTags];
  tnv_be_grant_t granted[NumTags];

  // Fused pairs, set up when the Compare's COMMAND is seen
  bit pair_first[NumTags];
  bit pair_second[NumTags];
  int pair_link[NumTags];
  verdict_e verdict[NumTags];

  // Directed cases: fixed GRANT delays and transfer results per tag
  bit directed;
  bit force_on[NumTags];
  bit force_no_grant[NumTags];
  int force_delay[NumTags];
  tnv_status_t force_status[NumTags];

  // Event record of the directed cases
  int xdone_cycle[NumTags];
  int td_cycle[NumTags];
  tnv_status_t td_status[NumTags];
  tnv_status_t cpl_status[NumTags];
  int cpl_cycle[NumTags];
  int done_cycle[NumTags];

  int cycle;
  int passed;
  int failed;
  int issued;
  int completed;
  int aborted;
  bit hold_rsp;

  // Reset sequences and kills
  bit hold_req;
  bit req_always;
  bit killed[NumTags];
  tnv_status_t kill_stat[NumTags];
  bit expect_free[NumTags];
  tnv_status_t free_status[NumTags];
  int force_xd_delay[NumTags];
  int seq_sent[tnv_be_req_kind_e];
  int seq_evt_seen[tnv_be_rsp_kind_e];
  tnv_seq_evt_t last_evt;
  bit flush_drops;
  // The next response shows together with be_req_ready, for a GRANT that
  // meets a held FLUSH at the same edge
  bit rsp_sync;
  int flush_cycle;
  int grant_cycle[NumTags];
  int grants_passed;
  int issue_fn;
  int issue_tag;
  bit hold_cpl;
  bit kill_direct;
  int faults_sent;
  int cfs_seen;
  logic fn_cfg_valid;
  int fn_cfg_seen;
  int ns_seen;
  int ns_sent;
  int msix_sent;
  int msix_seen;
  int events_seen;
  int events_sent;
  bit traffic_on;

  // EVENT_ACKs given during the random traffic, expected on be_req in order,
  // each reported sent in the cycle after it leaves
  logic [FnW+31:0] ack_expect[$];
  int acks_given;
  int acks_left;
  bit ack_left_prev;
  logic [FnW-1:0] ack_left_prev_fn;
  bit expect_partner;
  int partner_tag;
  int cmd_plan[$];
  tnv_be_cmd_t cmd_next[$];
  rsp_item_t rsp_list[$];
  xdone_item_t xdone_list[$];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_be: %s at cycle %0d", what, cycle);
    end
  endtask

  function automatic tnv_status_t random_error();
    tnv_status_t s;
    s = '0;
    s.sct = SctGeneric;
    s.sc = ($urandom_range(0, 1) != 0) ? ScDataXferError : ScInternalError;
    return s;
  endfunction

  // Compares fail on data more often than on the transfer
  function automatic tnv_status_t random_transfer_result(input int tag);
    if (pair_first[tag] && $urandom_range(0, 3) == 0) return CompareFailure;
    return ($urandom_range(0, 5) == 0) ? random_error() : '0;
  endfunction

  // A Compare's result goes to its Write while the Write's tag still names it
  function automatic void compare_result(input int tag, input bit matched);
    int write_tag;
    write_tag = pair_link[tag];
    if (pair_first[tag] && pair_second[write_tag] && pair_link[write_tag] == tag &&
        verdict[write_tag] == VerdictNone) begin
      verdict[write_tag] = matched ? VerdictMatch : VerdictFail;
    end
  endfunction

  function automatic int free_tag();
    int start;
    start = $urandom_range(0, NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      if (life[(start+i)%NumTags] == Pool) return (start + i) % NumTags;
    end
    return -1;
  endfunction

  function automatic tnv_be_cmd_t make_cmd(input int tag, input bit fused_first,
                                           input bit fused_second, input int link);
    tnv_be_cmd_t c;
    c = '0;
    c.tag = TagW'(tag);
    c.fn = FnW'($urandom_range(0, Cfg.num_fn - 1));
    c.admin = !fused_first && !fused_second && ($urandom_range(0, 7) == 0);
    c.xfer = fused_first || fused_second || ($urandom_range(0, 3) != 0);
    c.linked = fused_first || fused_second;
    c.link_tag = TagW'(link);
    c.xfer_len = 32'($urandom_range(1, 64) * 4096);
    c.sqe.opc = fused_first ? OpcCompare : OpcRead;
    c.sqe.fuse = fused_first ? FuseFirst : (fused_second ? FuseSecond : FuseNone);
    c.sqe.cid = 16'($urandom);
    c.sqe.cdw10 = $urandom;
    return c;
  endfunction

  // Commands, with fused pairs back to back
  always @(posedge clk) begin
    if (!rst_n) begin
      be_cmd_valid <= 1'b0;
    end else begin
      if (be_cmd_valid && be_cmd_ready) begin
        void'(cmd_next.pop_front());
      end
      if (cmd_next.size() == 0 && traffic_on && issued < NumCmds && $urandom_range(0, 3) != 0) begin
        int first;
        int second;
        first = free_tag();
        if (first >= 0) begin
          life[first] = Queued;
          second = free_tag();
          if (second >= 0 && $urandom_range(0, 7) == 0) begin
            life[second] = Queued;
            cmd_next.push_back(make_cmd(first, 1'b1, 1'b0, second));
            cmd_next.push_back(make_cmd(second, 1'b0, 1'b1, first));
            // Both halves come from one SQ
            cmd_next[1].fn = cmd_next[0].fn;
            issued += 2;
          end else begin
            life[first] = Queued;
            cmd_next.push_back(make_cmd(first, 1'b0, 1'b0, 0));
            issued++;
          end
          cmd_xfer[first] = cmd_next[0].xfer;
          cmd_admin[first] = cmd_next[0].admin;
          cmd_fn[first] = cmd_next[0].fn;
          if (cmd_next.size() > 1) begin
            cmd_xfer[second] = cmd_next[1].xfer;
            cmd_admin[second] = cmd_next[1].admin;
            cmd_fn[second] = cmd_next[1].fn;
          end
        end
      end
      // Valid may drop only between commands of different pairs
      be_cmd_valid <= cmd_next.size() != 0;
      if (cmd_next.size() != 0) be_cmd <= cmd_next[0];
    end
  end

  // Back-end model
  function automatic void schedule(input tnv_be_rsp_kind_e kind, input int tag, input int delay);
    rsp_item_t item;
    item.due = cycle + delay;
    item.kind = kind;
    item.tag = tag;
    item.fn = '0;
    item.payload = '0;
    item.fault = 1'b0;
    if (kind == BeGrant) begin
      item.payload.grant.buf_addr = BaddrW'({$urandom, $urandom}) & ~BaddrW'(63);
      item.payload.grant.xfer_len = ($urandom_range(0, 3) == 0) ? 32'($urandom_range(1, 262144)) :
          32'($urandom_range(1, 64) * 512);
    end else begin
      item.payload.done.status = (!directed && $urandom_range(0, 9) == 0) ? random_error() : '0;
      item.payload.done.dw0 = $urandom;
    end
    rsp_list.push_back(item);
  endfunction

  function automatic int pick_fault_tag(input life_e want);
    int start;
    start = $urandom_range(0, NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      if (life[(start+i)%NumTags] == want) return (start + i) % NumTags;
    end
    return -1;
  endfunction

  function automatic bit make_fault(output rsp_item_t item);
    int tag;
    item.due = cycle;
    item.payload = '0;
    item.fault = 1'b1;
    item.fn = '0;
    case ($urandom_range(
        0, 5
    ))
      0: begin
        // Only a build with fewer tags than codes has a tag out of range
        if (NumTags >= (1 << TagW)) return 1'b0;
        item.kind = ($urandom_range(0, 1) != 0) ? BeGrant : BeDone;
        item.tag  = NumTags + $urandom_range(0, (1 << TagW) - 1 - NumTags);
        return 1'b1;
      end
      1: begin
        tag = pick_fault_tag(Pool);
        item.kind = BeDone;
        item.tag = tag;
        return tag >= 0;
      end
      2: begin
        tag = pick_fault_tag(($urandom_range(0, 1) != 0) ? Finished : WaitDone);
        item.kind = BeGrant;
        item.tag = tag;
        return tag >= 0;
      end
      3: begin
        tag = pick_fault_tag(Moving);
        item.kind = ($urandom_range(0, 1) != 0) ? BeGrant : BeDone;
        item.tag = tag;
        return tag >= 0;
      end
      4: begin
        // Misaligned buffer, or an ADMIN length out of range
        tag = pick_fault_tag(AtBackEnd);
        item.kind = BeGrant;
        item.tag = tag;
        if (tag < 0 || !cmd_xfer[tag]) return 1'b0;
        item.payload.grant.buf_addr = BaddrW'($urandom_range(1, 63));
        item.payload.grant.xfer_len = 32'(4096);
        if (cmd_admin[tag] && $urandom_range(0, 1) != 0) begin
          item.payload.grant.buf_addr = '0;
          item.payload.grant.xfer_len = ($urandom_range(0, 1) != 0) ? '0 :
              32'($urandom_range(262145, 1 << 30));
        end
        return 1'b1;
      end
      default: begin
        // Answers to nothing sent, unknown kinds and unknown functions
        item.tag = 0;
        case ($urandom_range(
            0, 3
        ))
          0: item.kind = BeFlushDone;
          1: item.kind = BeShutdownDone;
          2: item.kind = tnv_be_rsp_kind_e'($urandom_range(10, 15));
          default: begin
            item.kind = ($urandom_range(0, 1) != 0) ? BeEventRaise : BeMsixControl;
            item.fn   = FnW'($urandom_range(Cfg.num_fn, (1 << FnW) - 1));
            if (Cfg.num_fn >= (1 << FnW)) item.kind = tnv_be_rsp_kind_e'($urandom_range(10, 15));
          end
        endcase
        return 1'b1;
      end
    endcase
  endfunction

  rsp_item_t rsp_now;

  // EVENT_ACK source, one at a time during the random traffic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ack_valid <= 1'b0;
      ev_ack_fn <= '0;
      ev_ack_dw0 <= '0;
      ack_expect.delete();
    end else begin
      if (ev_ack_valid && ev_ack_ready) begin
        ack_expect.push_back({ev_ack_fn, ev_ack_dw0});
        acks_given++;
      end
      if (!ev_ack_valid || ev_ack_ready) begin
        ev_ack_valid <= traffic_on && !hold_rsp && $urandom_range(0, 15) == 0;
        ev_ack_fn <= FnW'($urandom_range(0, Cfg.num_fn - 1));
        ev_ack_dw0 <= $urandom;
      end
    end
  end

  // Whether the function of the message on be_req was stopped when it was
  // first shown, which turns a clean TRANSFER_DONE into Data Transfer Error
  bit req_shown;
  bit req_stopped;
  bit stop_at_show;

  // tnv_be registers fn_stop, so a message shows the stop of the cycle before
  logic [Cfg.num_fn-1:0] fn_stop_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fn_stop_seen <= '0;
    else fn_stop_seen <= fn_stop;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      be_rsp_valid <= 1'b0;
      be_req_ready <= 1'b0;
      expect_partner = 1'b0;
      req_shown = 1'b0;
      req_stopped = 1'b0;
      ack_left_prev = 1'b0;
    end else begin
      stop_at_show = req_shown ? req_stopped : fn_stop_seen[be_req.fn];
      req_shown = be_req_valid && !be_req_ready;
      req_stopped = stop_at_show;
      check(flr_done_valid == (be_req_valid && be_req_ready && be_req.kind == BeFlrDone) &&
            (!flr_done_valid || flr_done_fn == be_req.fn), "FLR_DONE reported as it leaves");
      check(ev_ack_sent_valid == ack_left_prev &&
            (!ack_left_prev || ev_ack_sent_fn == ack_left_prev_fn),
            "EVENT_ACK reported in the cycle after it left");
      ack_left_prev = be_req_valid && be_req_ready && be_req.kind == BeEventAck;
      ack_left_prev_fn = be_req.fn;
      // Messages from the unit
      if (be_req_valid && be_req_ready) begin
        int tag;
        tag = int'(be_req.tag);
        if (expect_partner) begin
          check(be_req.kind == BeCommand && tag == partner_tag, "fused pair split on be_req");
          expect_partner = 1'b0;
        end
        if (be_req.kind == BeCommand || be_req.kind == BeAdmin) begin
          check(life[tag] == Queued, "COMMAND for a tag not queued");
          check(!expect_free[tag], "COMMAND of a dropped tag sent");
          check(be_req.fn == cmd_fn[tag], "COMMAND function");
          check((be_req.kind == BeAdmin) == cmd_admin[tag], "COMMAND or ADMIN");
          check(!cmd_admin[tag] || be_req.xfer_len == '0, "ADMIN carries no length");
          life[tag] = AtBackEnd;
          pair_first[tag] = be_req.linked && be_req.sqe.fuse == FuseFirst;
          if (!(be_req.linked && be_req.sqe.fuse == FuseSecond)) pair_second[tag] = 1'b0;
          if (pair_first[tag]) begin
            expect_partner = 1'b1;
            partner_tag = int'(be_req.link_tag);
            pair_link[tag] = partner_tag;
            pair_second[partner_tag] = 1'b1;
            pair_link[partner_tag] = tag;
            verdict[partner_tag] = VerdictNone;
          end
          if (force_on[tag]) begin
            if (cmd_xfer[tag] && !force_no_grant[tag]) schedule(BeGrant, tag, force_delay[tag]);
            else schedule(BeDone, tag, force_delay[tag]);
          end else if (cmd_xfer[tag] && $urandom_range(0, 7) != 0) begin
            schedule(BeGrant, tag, $urandom_range(1, 40));
          end else begin
            schedule(BeDone, tag, $urandom_range(1, 40));
          end
        end else if (be_req.kind == BeTransferDone) begin
          tnv_status_t want;
          check(life[tag] == Finished || (killed[tag] && life[tag] == Granted),
                "TRANSFER_DONE for a tag not finished");
          // A clean Write of a pair goes out after its Compare's result, and
          // fails when the Compare did. A killed tag ends at once with its kill.
          want = killed[tag] ? kill_stat[tag] : xfer_status[tag];
          if (pair_second[tag] && want == '0) begin
            check(verdict[tag] != VerdictNone,
                  "fused Write TRANSFER_DONE before its Compare's result");
            if (verdict[tag] == VerdictFail) want = FailedFused;
          end
          // The completion request keeps the clean status, and tnv_cpl drops
          // it for a stopped function
          xfer_status[tag] = want;
          if (want == '0 && stop_at_show) want.sc = ScDataXferError;
          check(be_req.status == want, "TRANSFER_DONE status");
          check(be_req.fn == cmd_fn[tag], "TRANSFER_DONE function");
          td_cycle[tag] = cycle;
          td_status[tag] = be_req.status;
          if (pair_first[tag]) compare_result(tag, be_req.status == '0);
          life[tag] = WaitDone;
          schedule(BeDone, tag, $urandom_range(1, 40));
        end else if (be_req.kind == BeFlush || be_req.kind == BeShutdown ||
                     be_req.kind == BeFlrDone) begin
          seq_sent[be_req.kind]++;
          if (be_req.kind == BeFlush) flush_cycle = cycle;
          // After FLUSH the back end drops what it still owed the function
          if (be_req.kind == BeFlush && flush_drops) begin
            for (int i = rsp_list.size() - 1; i >= 0; i--) begin
              if (!rsp_list[i].fault && (rsp_list[i].kind == BeGrant || rsp_list[i].kind == BeDone) &&
                  cmd_fn[rsp_list[i].tag] == be_req.fn) begin
                rsp_list.delete(i);
              end
            end
          end
        end else if (be_req.kind == BeEventAck) begin
          check(ack_expect.size() > 0 && ack_expect[0] == {be_req.fn, be_req.xfer_len},
                "EVENT_ACK out of order or not given");
          if (ack_expect.size() > 0) void'(ack_expect.pop_front());
          acks_left++;
        end else begin
          check(1'b0, "unexpected message kind");
        end
      end
      be_req_ready <= !hold_req && (req_always || $urandom_range(0, 3) != 0);

      // Responses: one at a time, held until taken
      if (be_rsp_valid && be_rsp_ready) begin
        if (rsp_now.fault) begin
          faults_sent++;
        end else if (rsp_now.kind == BeGrant) begin
          grant_cycle[rsp_now.tag] = cycle;
          check(life[rsp_now.tag] == AtBackEnd, "GRANT model order");
          life[rsp_now.tag] = Granted;
          granted[rsp_now.tag] = rsp_now.payload.grant;
        end else if (rsp_now.kind == BeDone) begin
          check(life[rsp_now.tag] == AtBackEnd || life[rsp_now.tag] == WaitDone,
                "DONE model order");
          // A Compare ended without a transfer never matched
          if (life[rsp_now.tag] == AtBackEnd && pair_first[rsp_now.tag]) begin
            compare_result(rsp_now.tag, 1'b0);
          end
          life[rsp_now.tag] = DoneSent;
          done_cycle[rsp_now.tag] = cycle;
          exp_status[rsp_now.tag] = killed[rsp_now.tag] ? kill_stat[rsp_now.tag] :
              (xfer_status[rsp_now.tag] != '0) ? xfer_status[rsp_now.tag] :
              rsp_now.payload.done.status;
          exp_dw0[rsp_now.tag] = rsp_now.payload.done.dw0;
        end else if (rsp_now.kind == BeNsConfig) begin
          ns_sent++;
        end else if (rsp_now.kind == BeEventRaise) begin
          events_sent++;
        end else if (rsp_now.kind == BeMsixControl) begin
          msix_sent++;
        end
        be_rsp_valid <= 1'b0;
      end
      if (!(be_rsp_valid && !be_rsp_ready) && !hold_rsp &&
          (rsp_sync || $urandom_range(0, 1) != 0)) begin
        int idx;
        idx = -1;
        for (int i = 0; i < rsp_list.size(); i++) begin
          if (rsp_list[i].due <= cycle) begin
            idx = i;
            break;
          end
        end
        // A fault goes out only when it will be taken next cycle, so the tag
        // cannot change state while it waits.
        if (!directed && dut.event_count < 2 && $urandom_range(
                0, 60
            ) == 0 && make_fault(
                rsp_now
            )) begin
          be_rsp_valid <= 1'b1;
        end else if (!rsp_sync && $urandom_range(0, 200) == 0) begin
          rsp_now.fault = 1'b0;
          rsp_now.tag = 0;
          rsp_now.payload = '0;
          rsp_now.fn = '0;
          case ($urandom_range(
              0, 2
          ))
            0: rsp_now.kind = BeNsConfig;
            1: rsp_now.kind = BeEventRaise;
            default: rsp_now.kind = BeMsixControl;
          endcase
          rsp_now.payload.ns.nsze = {$urandom, $urandom};
          be_rsp_valid <= 1'b1;
        end else if (idx >= 0) begin
          rsp_now = rsp_list[idx];
          rsp_list.delete(idx);
          be_rsp_valid <= 1'b1;
          if (rsp_sync) be_req_ready <= 1'b1;
        end
      end
      be_rsp.kind <= rsp_now.kind;
      be_rsp.tag <= TagW'(rsp_now.tag);
      be_rsp.fn <= rsp_now.fn;
      be_rsp.payload <= rsp_now.payload;
    end
  end

  // Transfer model: takes grants, reports transfer ends
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_ready <= 1'b0;
      xdone_valid <= 1'b0;
    end else begin
      if (grant_valid && grant_ready) begin
        int tag;
        xdone_item_t item;
        tag = int'(grant.tag);
        grants_passed++;
        check(life[tag] == Granted, "grant for a tag not granted");
        check(grant.buf_addr == granted[tag].buf_addr && grant.xfer_len == granted[tag].xfer_len,
              "grant payload");
        check(!killed[tag], "walk of a killed tag");
        life[tag] = Moving;
        item.due = cycle + (force_on[tag] ? force_xd_delay[tag] : $urandom_range(1, 60));
        item.xdone.tag = grant.tag;
        item.xdone.status = force_on[tag] ? force_status[tag] : random_transfer_result(tag);
        xfer_status[tag] = item.xdone.status;
        xdone_list.push_back(item);
      end
      grant_ready <= ($urandom_range(0, 2) != 0);

      if (xdone_valid && xdone_ready) begin
        life[int'(xdone.tag)] = Finished;
        xdone_cycle[int'(xdone.tag)] = cycle;
        void'(xdone_list.pop_front());
      end
      xdone_valid <= (xdone_list.size() != 0) && (xdone_list[0].due <= cycle);
      if (xdone_list.size() != 0) xdone <= xdone_list[0].xdone;
    end
  end

  // Completions and side outputs
  // Tags go back to the pool as their completions are taken
  assign tag_free_valid = cpl_valid && cpl_ready;
  assign tag_free = cpl_req.tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
      fw_event_ready <= 1'b0;
    end else begin
      cycle++;
      if (cpl_valid && cpl_ready) begin
        int tag;
        tag = int'(cpl_req.tag);
        check(cpl_req.has_tag, "completion without tag");
        if (expect_free[tag]) begin
          check(cpl_req.status == free_status[tag], "status of a tag freed without DONE");
          check(cpl_req.dw0 == '0, "DW0 of a tag freed without DONE");
          expect_free[tag] = 1'b0;
        end else begin
          check(life[tag] == DoneSent, $sformatf("completion for tag %0d without DONE", tag));
          check(cpl_req.status == exp_status[tag], "completion status");
          check(cpl_req.dw0 == exp_dw0[tag], "completion DW0");
        end
        killed[tag] = 1'b0;
        cpl_status[tag] = cpl_req.status;
        cpl_cycle[tag] = cycle;
        xfer_status[tag] = '0;
        life[tag] = Pool;
        completed++;
      end
      cpl_ready <= !hold_cpl && ($urandom_range(0, 2) != 0);
      if (fw_event_valid && fw_event_ready) events_seen++;
      fw_event_ready <= ($urandom_range(0, 1) != 0);
      if (cfs_set_all) cfs_seen++;
      if (fn_cfg_valid) fn_cfg_seen++;
      if (seq_evt_valid) begin
        seq_evt_seen[seq_evt.kind]++;
        last_evt = seq_evt;
      end
      if (ns_wr_valid) ns_seen++;
      if (msix_ctl_valid) msix_seen++;
    end
  end

  // Directed fused pair. The GRANT delays set the order of the two transfer
  // ends, since the transfer model reports them in grant order.
  task automatic fused_case(input tnv_status_t compare_status, input tnv_status_t write_status,
                            input int compare_delay, input int write_delay,
                            input bit compare_no_grant, output int compare_tag,
                            output int write_tag);
    tnv_be_cmd_t c;
    tnv_be_cmd_t w;
    int start;
    compare_tag = free_tag();
    life[compare_tag] = Queued;
    write_tag = free_tag();
    life[write_tag] = Queued;
    c = make_cmd(compare_tag, 1'b1, 1'b0, write_tag);
    w = make_cmd(write_tag, 1'b0, 1'b1, compare_tag);
    w.fn = c.fn;
    cmd_xfer[compare_tag] = c.xfer;
    cmd_admin[compare_tag] = c.admin;
    cmd_fn[compare_tag] = c.fn;
    cmd_xfer[write_tag] = w.xfer;
    cmd_admin[write_tag] = w.admin;
    cmd_fn[write_tag] = w.fn;
    force_on[compare_tag] = 1'b1;
    force_status[compare_tag] = compare_status;
    force_delay[compare_tag] = compare_delay;
    force_no_grant[compare_tag] = compare_no_grant;
    force_on[write_tag] = 1'b1;
    force_status[write_tag] = write_status;
    force_delay[write_tag] = write_delay;
    force_no_grant[write_tag] = 1'b0;
    xdone_cycle[compare_tag] = -1;
    xdone_cycle[write_tag] = -1;
    td_cycle[compare_tag] = -1;
    td_cycle[write_tag] = -1;
    issued += 2;
    cmd_next.push_back(c);
    cmd_next.push_back(w);
    start = cycle;
    while ((life[compare_tag] != Pool || life[write_tag] != Pool) && cycle - start < 2000) begin
      @(posedge clk);
    end
    check(life[compare_tag] == Pool && life[write_tag] == Pool, "directed pair completed");
    force_on[compare_tag] = 1'b0;
    force_on[write_tag]   = 1'b0;
  endtask

  // A GRANT or DONE naming tag num_tags, one past the last tag, while tag 0
  // (the same low bits) waits for exactly that response. It must be taken as a
  // protocol fault and leave tag 0 alone, which then ends normally.
  task automatic tag_limit_case(input tnv_be_rsp_kind_e kind);
    tnv_be_cmd_t c;
    rsp_item_t bad;
    int start;
    int cfs_before;
    int faults_before;
    start = cycle;
    while (life[0] != Pool && cycle - start < 2000) @(posedge clk);
    check(life[0] == Pool, "tag 0 free for the tag limit case");
    c = make_cmd(0, 1'b0, 1'b0, 0);
    c.admin = 1'b0;
    c.xfer = 1'b1;
    cmd_xfer[0] = 1'b1;
    cmd_admin[0] = 1'b0;
    cmd_fn[0] = c.fn;
    force_on[0] = 1'b1;
    force_status[0] = '0;
    force_delay[0] = 80;
    force_no_grant[0] = (kind == BeDone);
    life[0] = Queued;
    issued++;
    cmd_next.push_back(c);
    while (life[0] != AtBackEnd && cycle - start < 2000) @(posedge clk);

    bad.due = cycle;
    bad.kind = kind;
    bad.tag = NumTags;
    bad.fn = '0;
    bad.payload = '0;
    if (kind == BeGrant) begin
      bad.payload.grant.buf_addr = '0;
      bad.payload.grant.xfer_len = 32'(4096);
    end else begin
      bad.payload.done.dw0 = $urandom;
    end
    bad.fault = 1'b1;
    cfs_before = cfs_seen;
    faults_before = faults_sent;
    rsp_list.push_front(bad);
    while (faults_sent == faults_before && cycle - start < 2000) @(posedge clk);
    repeat (20) begin
      @(posedge clk);
      check(!grant_valid && !cpl_valid, $sformatf("%s for tag %0d passed on", kind.name(), NumTags
            ));
    end
    check(cfs_seen == cfs_before + 1, $sformatf(
          "%s for tag %0d not a protocol fault", kind.name(), NumTags));
    check(life[0] == AtBackEnd, "tag 0 still waits after the fault");
    while (life[0] != Pool && cycle - start < 2000) @(posedge clk);
    check(life[0] == Pool, "tag 0 completed after the tag limit case");
    force_on[0] = 1'b0;
  endtask


  // One directed command on a free tag, with its GRANT or DONE delay
  task automatic issue_cmd(input bit xfer, input int delay, input bit no_grant, output int tag);
    tnv_be_cmd_t c;
    tag = (issue_tag >= 0) ? issue_tag : free_tag();
    c = make_cmd(tag, 1'b0, 1'b0, 0);
    c.admin = 1'b0;
    c.xfer = xfer;
    c.fn = FnW'(issue_fn);
    cmd_xfer[tag] = xfer;
    cmd_admin[tag] = 1'b0;
    cmd_fn[tag] = c.fn;
    force_on[tag] = 1'b1;
    force_status[tag] = '0;
    force_delay[tag] = delay;
    force_no_grant[tag] = no_grant;
    force_xd_delay[tag] = 1;
    td_cycle[tag] = -1;
    xdone_cycle[tag] = -1;
    life[tag] = Queued;
    issued++;
    cmd_next.push_back(c);
  endtask

  task automatic wait_life(input int tag, input life_e want, input string what);
    int start;
    start = cycle;
    while (life[tag] != want && cycle - start < 3000) @(posedge clk);
    check(life[tag] == want, what);
  endtask

  task automatic wait_pool(input int tag, input string what);
    wait_life(tag, Pool, what);
    force_on[tag] = 1'b0;
  endtask

  // Kill one tag; the answer comes in the next cycle
  task automatic kill(input int tag, input bit deletion, output tnv_kill_res_e res);
    tnv_status_t status;
    status = '0;
    status.sct = SctGeneric;
    status.sc = deletion ? ScAbortSqDeleted : ScAbortRequested;
    @(negedge clk);
    kill_tag_valid = 1'b1;
    kill_tag.tag = TagW'(tag);
    kill_tag.status = status;
    kill_tag.direct = kill_direct;
    @(posedge clk);
    check(kill_tag_ready, "kill taken at once");
    #0.1;
    kill_tag_valid = 1'b0;
    @(posedge clk);
    #0.1;
    check(kill_tag_rsp_valid && kill_tag_rsp.tag == TagW'(tag), "kill answered in the next cycle");
    res = kill_tag_rsp.res;
    if (res == KillMarked || res == KillPending) begin
      killed[tag] = 1'b1;
      kill_stat[tag] = status;
    end
  endtask

  task automatic send_seq(input tnv_be_req_kind_e kind, input int fn);
    @(negedge clk);
    seq_msg_valid = 1'b1;
    seq_msg.kind = kind;
    seq_msg.fn = FnW'(fn);
    do @(posedge clk); while (!seq_msg_ready);
    #0.1;
    seq_msg_valid = 1'b0;
  endtask

  // Back-end response outside the model's schedule
  task automatic send_rsp(input tnv_be_rsp_kind_e kind, input int fn, input int tag,
                          input bit fault);
    rsp_item_t item;
    item.due = cycle;
    item.kind = kind;
    item.tag = tag;
    item.fn = FnW'(fn);
    item.payload = '0;
    if (kind == BeGrant) item.payload.grant.xfer_len = 32'(4096);
    item.fault = fault;
    rsp_list.push_front(item);
    while (rsp_list.size() != 0 && rsp_list[0].kind == kind && rsp_list[0].tag == tag &&
           rsp_list[0].due == item.due) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Transfer ends while be_req is held: two in the output register, one in
  // the stage and one in the spare entry in front of it. Then the rest are
  // taken one a cycle.
  task automatic xdone_buffer_case();
    int tags  [8];
    int taken;
    int last;
    for (int i = 0; i < 8; i++) issue_cmd(1'b1, 30 + i, 1'b0, tags[i]);
    for (int i = 0; i < 8; i++) wait_life(tags[i], AtBackEnd, "xdone case command sent");
    hold_req = 1'b1;
    for (int i = 0; i < 8; i++) wait_life(tags[i], Moving, "xdone case granted");
    repeat (30) @(posedge clk);
    taken = 0;
    for (int i = 0; i < 8; i++) if (life[tags[i]] == Finished) taken++;
    check(taken == 4, $sformatf("%0d transfer ends taken while be_req is held, 4 wanted", taken));
    check(!xdone_ready && xdone_valid, "xdone_ready low once the spare is full");
    @(negedge clk);
    req_always = 1'b1;
    hold_req   = 1'b0;
    for (int i = 0; i < 8; i++) wait_life(tags[i], WaitDone, "xdone case TRANSFER_DONE");
    last = -1;
    for (int i = 0; i < 8; i++) begin
      if (last >= 0 && xdone_cycle[tags[i]] > last + 1 && i >= 5) begin
        check(
            1'b0, $sformatf(
            "transfer end %0d taken %0d cycles after the one before", i, xdone_cycle[tags[i]] - last
            ));
      end
      last = xdone_cycle[tags[i]];
    end
    req_always = 1'b0;
    for (int i = 0; i < 8; i++) wait_pool(tags[i], "xdone case completed");
  endtask

  // Kills against each tag state
  task automatic kill_case();
    int t;
    int a;
    int b;
    tnv_kill_res_e res;
    tnv_status_t deleted;
    deleted = '0;
    deleted.sc = ScAbortSqDeleted;

    // Waiting for its GRANT: marked, no walk, TRANSFER_DONE and CQE carry the kill
    issue_cmd(1'b1, 40, 1'b0, t);
    wait_life(t, AtBackEnd, "kill: command sent");
    kill(t, 1'b1, res);
    check(res == KillMarked, "kill of a tag waiting for GRANT is marked");
    wait_life(t, WaitDone, "kill: TRANSFER_DONE sent");
    check(td_status[t] == deleted, "kill: TRANSFER_DONE carries the kill status");
    wait_pool(t, "kill: completed");
    check(cpl_status[t] == deleted, "kill: completion status");

    // DONE without GRANT after the kill
    issue_cmd(1'b1, 40, 1'b1, t);
    wait_life(t, AtBackEnd, "kill before DONE: command sent");
    kill(t, 1'b0, res);
    check(res == KillMarked, "kill before DONE is marked");
    wait_pool(t, "kill before DONE: completed");
    check(cpl_status[t].sc == ScAbortRequested, "kill before DONE: completion status");

    // Transfer started: late, and the command ends normally
    issue_cmd(1'b1, 2, 1'b0, t);
    force_xd_delay[t] = 40;
    wait_life(t, Moving, "late kill: granted");
    kill(t, 1'b0, res);
    check(res == KillLate, "kill of a moving tag is late");
    check(!killed[t], "late kill leaves the tag alone");
    wait_pool(t, "late kill: completed");

    // Command without data at the back end: late
    issue_cmd(1'b0, 40, 1'b0, t);
    wait_life(t, AtBackEnd, "kill without data: command sent");
    kill(t, 1'b0, res);
    check(res == KillLate, "kill of a command without data at the back end is late");
    wait_pool(t, "kill without data: completed");

    // Not received yet: a fused half is asked again later, and a direct tag
    // keeps the kill and is freed with it when its command comes
    t = free_tag();
    kill(t, 1'b0, res);
    check(res == KillUnknown, "kill of a fused half not received is unknown");
    killed[t] = 1'b0;
    kill_direct = 1'b1;
    kill(t, 1'b0, res);
    kill_direct = 1'b0;
    check(res == KillPending, "kill of a direct tag not received is pending");
    repeat (5) @(posedge clk);
    expect_free[t] = 1'b1;
    free_status[t] = '0;
    free_status[t].sc = ScAbortRequested;
    issue_tag = t;
    issue_cmd(1'b1, 20, 1'b0, t);
    issue_tag = -1;
    wait_pool(t, "pending kill: command freed when it comes");
    check(cpl_status[t] == free_status[t], "pending kill: completed with the kill status");

    // DONE taken and the tag not yet freed: late
    hold_cpl = 1'b1;
    issue_cmd(1'b0, 5, 1'b0, t);
    wait_life(t, DoneSent, "kill after DONE: DONE sent");
    repeat (10) @(posedge clk);
    kill_direct = 1'b1;
    kill(t, 1'b0, res);
    kill_direct = 1'b0;
    check(res == KillLate, "kill of a direct tag after its DONE is late");
    @(negedge clk);
    hold_cpl = 1'b0;
    wait_pool(t, "kill after DONE: completed");

    // Queued behind a shown command: the queued one is marked and never sent
    hold_req  = 1'b1;
    repeat (3) @(posedge clk);
    issue_cmd(1'b0, 20, 1'b0, a);
    issue_cmd(1'b1, 20, 1'b0, b);
    repeat (6) @(posedge clk);
    check(life[a] == Queued && life[b] == Queued, "queued case: both in the output register");
    kill(b, 1'b1, res);
    check(res == KillMarked, "kill of a queued command is marked");
    expect_free[b] = 1'b1;
    free_status[b] = deleted;
    kill(a, 1'b0, res);
    check(res == KillLate, "kill of a shown command without data is late");
    @(negedge clk);
    hold_req = 1'b0;
    wait_pool(a, "queued case: shown command completed");
    wait_pool(b, "queued case: killed command freed");
    check(cpl_status[b] == deleted, "queued case: completion status");
  endtask

  // Stop, FLUSH, walk, SHUTDOWN and FLR of function 0
  task automatic reset_case();
    int x;
    int y;
    int z;
    int n;
    int w;
    int cfs_before;
    int start;
    flush_drops = 1'b1;
    issue_cmd(1'b1, 400, 1'b0, x);
    issue_cmd(1'b0, 400, 1'b0, y);
    issue_cmd(1'b1, 2, 1'b0, z);
    force_xd_delay[z] = 60;
    wait_life(x, AtBackEnd, "reset: waiting GRANT");
    wait_life(y, AtBackEnd, "reset: waiting DONE");
    wait_life(z, Moving, "reset: moving");
    $display("tb_be: reset case tags %0d %0d %0d", x, y, z);
    repeat (3) @(posedge clk);
    check(be_fn_tags[0] && be_fn_xfer[0], "reset: tags and transfers counted");

    // Stopped: a new command is dropped and freed, the transfer still ends
    @(negedge clk);
    fn_stop[0] = 1'b1;
    issue_cmd(1'b1, 2, 1'b0, w);
    expect_free[w] = 1'b1;
    free_status[w] = '0;
    free_status[w].dnr = 1'b1;
    free_status[w].sc = ScInternalError;
    wait_pool(w, "reset: dropped command freed");

    wait_life(z, WaitDone, "reset: TRANSFER_DONE while stopped");
    repeat (2) @(posedge clk);
    check(!be_fn_xfer[0], "reset: no transfer owed after TRANSFER_DONE");
    check(be_fn_tags[0], "reset: tags still held");
    wait_pool(z, "reset: DONE during the drain frees the tag");
    // Other functions go on
    if (Cfg.num_fn > 1) begin
      int v;
      issue_fn = Cfg.num_fn - 1;
      issue_cmd(1'b1, 2, 1'b0, v);
      issue_fn = 0;
      wait_pool(v, "reset: command of another function completed");
      check(td_cycle[v] >= 0, "reset: another function's transfer ran");
      check(be_fn_tags[0] && !be_fn_tags[Cfg.num_fn-1], "reset: tags held per function");
    end

    // FLUSH; a GRANT before FLUSH_DONE is a fault and the walk frees both
    send_seq(BeFlush, 0);
    start = cycle;
    while (seq_sent[BeFlush] == 0 && cycle - start < 100) @(posedge clk);
    check(seq_sent[BeFlush] == 1, "reset: FLUSH sent");
    cfs_before = cfs_seen;
    send_rsp(BeGrant, 0, x, 1'b1);
    repeat (4) @(posedge clk);
    check(cfs_seen == cfs_before + 1, "reset: GRANT after FLUSH is a fault");
    check(!grant_valid, "reset: GRANT after FLUSH not passed on");
    expect_free[x] = 1'b1;
    free_status[x] = free_status[w];
    expect_free[y] = 1'b1;
    free_status[y] = free_status[w];
    send_rsp(BeFlushDone, 0, 0, 1'b0);
    check(seq_evt_seen[BeFlushDone] == 1 && last_evt.fn == '0, "reset: FLUSH_DONE event");
    wait_pool(x, "reset: walk frees the tag waiting for GRANT");
    wait_pool(y, "reset: walk frees the tag waiting for DONE");
    start = cycle;
    while (be_fn_tags[0] && cycle - start < NumTags + 20) @(posedge clk);
    check(!be_fn_tags[0], "reset: no tag held after the walk");
    check(cfs_seen == cfs_before + 1, "reset: FLUSH_DONE outstanding is no fault");

    // A second FLUSH_DONE has nothing outstanding
    send_rsp(BeFlushDone, 0, 0, 1'b1);
    check(cfs_seen == cfs_before + 2 && seq_evt_seen[BeFlushDone] == 1,
          "reset: FLUSH_DONE with none outstanding is a fault");

    // SHUTDOWN, FLR_REQUEST and FLR_DONE
    send_seq(BeShutdown, 0);
    start = cycle;
    while (seq_sent[BeShutdown] == 0 && cycle - start < 100) @(posedge clk);
    check(seq_sent[BeShutdown] == 1, "reset: SHUTDOWN sent");
    send_rsp(BeShutdownDone, 0, 0, 1'b0);
    check(seq_evt_seen[BeShutdownDone] == 1, "reset: SHUTDOWN_DONE event");
    send_rsp(BeFlrRequest, 0, 0, 1'b0);
    check(seq_evt_seen[BeFlrRequest] == 1, "reset: FLR_REQUEST event");
    send_seq(BeFlrDone, 0);
    start = cycle;
    while (seq_sent[BeFlrDone] == 0 && cycle - start < 100) @(posedge clk);
    check(seq_sent[BeFlrDone] == 1, "reset: FLR_DONE sent");
    check(cfs_seen == cfs_before + 2, "reset: sequence messages are no faults");

    // FN_CONFIG is a fault only while the function is ready, and only one
    // that is not a fault reaches the function manager
    fn_ctl[0].rdy = 1'b1;
    n = fn_cfg_seen;
    send_rsp(BeFnConfig, 0, 0, 1'b1);
    check(cfs_seen == cfs_before + 3, "reset: FN_CONFIG while ready is a fault");
    check(fn_cfg_seen == n, "reset: FN_CONFIG while ready is dropped");
    fn_ctl[0].rdy = 1'b0;
    send_rsp(BeFnConfig, 0, 0, 1'b0);
    check(cfs_seen == cfs_before + 3, "reset: FN_CONFIG while not ready is taken");
    check(fn_cfg_seen == n + 1, "reset: FN_CONFIG while not ready is passed on");
    @(negedge clk);
    fn_stop[0]  = 1'b0;
    flush_drops = 1'b0;
  endtask

  // GRANTs that meet FLUSH of their function: one while FLUSH is held on
  // be_req and one at the edge FLUSH is taken. Both are dropped without a
  // fault, move no data and their tags are freed by the walk.
  task automatic flush_grant_case();
    int a;
    int b;
    int c;
    int start;
    int cfs_before;
    int passed_before;
    int sent_before;
    tnv_status_t stop_status;
    stop_status = '0;
    stop_status.dnr = 1'b1;
    stop_status.sc = ScInternalError;
    flush_drops = 1'b1;
    issue_cmd(1'b1, 2000, 1'b0, a);
    issue_cmd(1'b1, 2000, 1'b0, b);
    issue_cmd(1'b1, 2000, 1'b0, c);
    wait_life(a, AtBackEnd, "flush grant: first command sent");
    wait_life(b, AtBackEnd, "flush grant: second command sent");
    wait_life(c, AtBackEnd, "flush grant: third command sent");
    for (int i = rsp_list.size() - 1; i >= 0; i--) begin
      if (rsp_list[i].tag == a || rsp_list[i].tag == b || rsp_list[i].tag == c) rsp_list.delete(i);
    end
    @(negedge clk);
    fn_stop[0] = 1'b1;
    repeat (8) @(posedge clk);
    cfs_before = cfs_seen;
    passed_before = grants_passed;
    sent_before = seq_sent[BeFlush];

    // FLUSH held on be_req, then a GRANT while it waits
    hold_req = 1'b1;
    repeat (2) @(posedge clk);
    send_seq(BeFlush, 0);
    start = cycle;
    while (!(be_req_valid && be_req.kind == BeFlush) && cycle - start < 50) @(posedge clk);
    check(be_req_valid && be_req.kind == BeFlush, "flush grant: FLUSH shown");
    send_rsp(BeGrant, 0, b, 1'b0);
    check(seq_sent[BeFlush] == sent_before, "flush grant: FLUSH still held");
    life[b] = AtBackEnd;

    // A GRANT taken at the edge that takes FLUSH
    @(negedge clk);
    rsp_sync = 1'b1;
    send_rsp(BeGrant, 0, a, 1'b0);
    rsp_sync = 1'b0;
    hold_req = 1'b0;
    life[a] = AtBackEnd;
    check(seq_sent[BeFlush] == sent_before + 1, "flush grant: FLUSH sent");
    check(flush_cycle == grant_cycle[a], $sformatf("flush grant: FLUSH taken at %0d, GRANT at %0d",
                                                   flush_cycle, grant_cycle[a]));
    repeat (6) @(posedge clk);
    check(cfs_seen == cfs_before, "flush grant: dropped GRANTs are no faults");
    check(grants_passed == passed_before, "flush grant: dropped GRANTs not passed on");
    check(!be_fn_xfer[0], "flush grant: dropped GRANTs owe no TRANSFER_DONE");

    // The walk frees all three, and no TRANSFER_DONE follows
    expect_free[a] = 1'b1;
    expect_free[b] = 1'b1;
    expect_free[c] = 1'b1;
    free_status[a] = stop_status;
    free_status[b] = stop_status;
    free_status[c] = stop_status;
    send_rsp(BeFlushDone, 0, 0, 1'b0);
    wait_pool(a, "flush grant: walk frees the tag granted with FLUSH");
    wait_pool(b, "flush grant: walk frees the tag granted while FLUSH waited");
    wait_pool(c, "flush grant: walk frees the tag waiting for GRANT");
    start = cycle;
    while (be_fn_tags[0] && cycle - start < NumTags + 20) @(posedge clk);
    check(!be_fn_tags[0], "flush grant: no tag held after the walk");
    repeat (40) @(posedge clk);
    check(td_cycle[a] < 0 && td_cycle[b] < 0, "flush grant: no TRANSFER_DONE for dropped GRANTs");
    check(grants_passed == passed_before && cfs_seen == cfs_before,
          "flush grant: quiet after the walk");
    @(negedge clk);
    fn_stop[0]  = 1'b0;
    flush_drops = 1'b0;
  endtask

  // A GRANT taken just before FLUSH reaches tnv_be is granted as usual, and
  // FLUSH goes out only after its TRANSFER_DONE
  task automatic flush_wait_case();
    int d;
    int start;
    int sent_before;
    int passed_before;
    rsp_item_t item;
    tnv_status_t stop_status;
    stop_status = '0;
    stop_status.dnr = 1'b1;
    stop_status.sc = ScInternalError;
    flush_drops = 1'b1;
    issue_cmd(1'b1, 2000, 1'b0, d);
    wait_life(d, AtBackEnd, "flush wait: command sent");
    for (int i = rsp_list.size() - 1; i >= 0; i--) begin
      if (rsp_list[i].tag == d) rsp_list.delete(i);
    end
    force_xd_delay[d] = 40;
    @(negedge clk);
    fn_stop[0] = 1'b1;
    repeat (4) @(posedge clk);
    sent_before = seq_sent[BeFlush];
    passed_before = grants_passed;

    item.due = cycle;
    item.kind = BeGrant;
    item.tag = d;
    item.fn = '0;
    item.payload = '0;
    item.payload.grant.xfer_len = 32'(4096);
    item.fault = 1'b0;
    rsp_list.push_front(item);
    wait_life(d, Granted, "flush wait: GRANT taken");
    send_seq(BeFlush, 0);
    start = cycle;
    while (seq_sent[BeFlush] == sent_before && cycle - start < 500) @(posedge clk);
    check(seq_sent[BeFlush] == sent_before + 1, "flush wait: FLUSH sent");
    check(grants_passed == passed_before + 1, "flush wait: GRANT passed on");
    check(td_cycle[d] >= 0 && td_cycle[d] < flush_cycle,
          $sformatf("flush wait: TRANSFER_DONE at %0d, FLUSH at %0d", td_cycle[d], flush_cycle));

    // A DONE already on be_rsp still frees the tag, else the walk does
    repeat (4) @(posedge clk);
    if (life[d] == WaitDone) begin
      expect_free[d] = 1'b1;
      free_status[d] = stop_status;
    end
    send_rsp(BeFlushDone, 0, 0, 1'b0);
    wait_pool(d, "flush wait: tag freed");
    start = cycle;
    while (be_fn_tags[0] && cycle - start < NumTags + 20) @(posedge clk);
    check(!be_fn_tags[0], "flush wait: no tag held after the walk");
    @(negedge clk);
    fn_stop[0]  = 1'b0;
    flush_drops = 1'b0;
  endtask

  // Response stream must stay open
  always @(posedge clk) begin
    if (rst_n && dut.enable_q && !be_rsp_ready && dut.event_count != 4) begin
      check(1'b0, "be_rsp_ready low with room");
    end
  end

  initial begin
    for (int f = 0; f < Cfg.num_fn; f++) fn_ctl[f] = '0;
    fn_stop = '0;
    issue_fn = 0;
    issue_tag = -1;
    seq_msg_valid = 1'b0;
    seq_msg = '0;
    kill_tag_valid = 1'b0;
    kill_tag = '0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    directed = 1'b0;
    for (int i = 0; i < NumTags; i++) begin
      life[i] = Pool;
      xfer_status[i] = '0;
      pair_first[i] = 1'b0;
      pair_second[i] = 1'b0;
      force_on[i] = 1'b0;
      force_xd_delay[i] = 1;
      killed[i] = 1'b0;
      expect_free[i] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Idle latency from be_cmd to be_req
    begin
      int start;
      tnv_be_cmd_t c;
      c = make_cmd(7, 1'b0, 1'b0, 0);
      cmd_xfer[7] = c.xfer;
      cmd_admin[7] = c.admin;
      cmd_fn[7] = c.fn;
      life[7] = Queued;
      issued++;
      cmd_next.push_back(c);
      @(posedge clk);
      start = cycle;
      while (!(be_req_valid && be_req.tag == 7)) @(posedge clk);
      check(cycle - start <= 2, $sformatf("idle latency %0d cycles", cycle - start));
    end

    // Directed fused pairs, each with a Write that is held or not
    begin
      int ct;
      int wt;
      tnv_status_t xfer_error;
      xfer_error = '0;
      xfer_error.sct = SctGeneric;
      xfer_error.sc = ScDataXferError;
      directed = 1'b1;

      fused_case('0, '0, 2, 30, 1'b0, ct, wt);
      check(td_cycle[ct] >= 0 && td_cycle[wt] > td_cycle[ct], "match, Compare first: order");
      check(td_status[wt] == '0 && cpl_status[wt] == '0 && cpl_status[ct] == '0,
            "match, Compare first: statuses");

      fused_case('0, '0, 40, 2, 1'b0, ct, wt);
      check(xdone_cycle[wt] >= 0 && xdone_cycle[wt] < td_cycle[ct] && td_cycle[wt] > td_cycle[ct],
            "match, Write first: Write held until the Compare's TRANSFER_DONE");
      check(td_status[wt] == '0 && cpl_status[wt] == '0 && cpl_status[ct] == '0,
            "match, Write first: statuses");

      fused_case(CompareFailure, '0, 40, 2, 1'b0, ct, wt);
      check(
          xdone_cycle[wt] >= 0 && xdone_cycle[wt] < xdone_cycle[ct] && td_cycle[wt] > td_cycle[ct],
          "failed Compare, Write first: order");
      check(td_status[ct] == CompareFailure && td_status[wt] == FailedFused,
            "failed Compare, Write first: TRANSFER_DONE statuses");
      check(cpl_status[ct] == CompareFailure && cpl_status[wt] == FailedFused,
            "failed Compare, Write first: completion statuses");

      fused_case(CompareFailure, '0, 2, 40, 1'b0, ct, wt);
      check(
          xdone_cycle[ct] >= 0 && xdone_cycle[ct] < xdone_cycle[wt] && td_cycle[wt] > td_cycle[ct],
          "failed Compare, Write last: order");
      check(td_status[ct] == CompareFailure && td_status[wt] == FailedFused,
            "failed Compare, Write last: TRANSFER_DONE statuses");
      check(cpl_status[ct] == CompareFailure && cpl_status[wt] == FailedFused,
            "failed Compare, Write last: completion statuses");

      fused_case('0, xfer_error, 40, 2, 1'b0, ct, wt);
      check(td_cycle[wt] >= 0 && td_cycle[wt] < td_cycle[ct],
            "Write transfer error: failed TRANSFER_DONE not held");
      check(td_status[wt] == xfer_error && cpl_status[wt] == xfer_error && cpl_status[ct] == '0,
            "Write transfer error: statuses");

      fused_case(CompareFailure, xfer_error, 40, 2, 1'b0, ct, wt);
      check(
          td_status[wt] == xfer_error && cpl_status[wt] == xfer_error &&
                cpl_status[ct] == CompareFailure,
          "both fail: the Write keeps its own error");

      fused_case('0, '0, 60, 2, 1'b1, ct, wt);
      check(
          td_cycle[ct] < 0 && xdone_cycle[wt] >= 0 && xdone_cycle[wt] < done_cycle[ct] &&
                td_cycle[wt] > done_cycle[ct],
          "Compare without GRANT: Write released after the Compare's DONE");
      check(td_status[wt] == FailedFused && cpl_status[wt] == FailedFused && cpl_status[ct] == '0,
            "Compare without GRANT: statuses");

      // Tag num_tags has no code in the enterprise build
      if (NumTags < (1 << TagW)) begin
        tag_limit_case(BeGrant);
        tag_limit_case(BeDone);
      end

      $display("tb_be: transfer end buffering at cycle %0d", cycle);
      xdone_buffer_case();
      $display("tb_be: kills at cycle %0d", cycle);
      kill_case();
      $display("tb_be: reset sequence messages at cycle %0d", cycle);
      reset_case();
      $display("tb_be: GRANTs against FLUSH at cycle %0d", cycle);
      flush_grant_case();
      flush_wait_case();

      directed = 1'b0;
    end

    traffic_on = 1'b1;
    while (issued < NumCmds / 2) @(posedge clk);

    // Reset in mid-traffic, once the pulses of earlier responses are counted
    hold_rsp = 1'b1;
    repeat (4) @(posedge clk);
    check(cfs_seen == faults_sent && ns_seen == ns_sent && msix_seen == msix_sent,
          "pulses before the reset");
    check(completed < issued, "commands in flight at the reset");
    @(negedge clk);
    rst_n   = 1'b0;
    aborted = issued - completed;
    cmd_next.delete();
    rsp_list.delete();
    xdone_list.delete();
    expect_partner = 1'b0;
    for (int i = 0; i < NumTags; i++) begin
      life[i] = Pool;
      xfer_status[i] = '0;
      pair_first[i] = 1'b0;
      pair_second[i] = 1'b0;
    end
    repeat (4) begin
      @(posedge clk);
      check(
          !be_req_valid && !be_rsp_ready && !be_cmd_ready && !xdone_ready && !grant_valid &&
                !cpl_valid && !fw_event_valid && !ns_wr_valid && !msix_ctl_valid && !cfs_set_all,
          "valid or ready high in reset");
    end
    events_sent = events_seen;
    @(negedge clk);
    rst_n = 1'b1;
    hold_rsp = 1'b0;

    while (completed + aborted < issued || issued < NumCmds) begin
      @(posedge clk);
      if (cycle > Watchdog) begin
        check(1'b0, "watchdog");
        break;
      end
    end
    // Random faults and side messages go on after the last completion, and one taken in the
    // last two cycles has not pulsed yet, so they stop before the counts are compared
    hold_rsp = 1'b1;
    repeat (50) @(posedge clk);
    check(rsp_list.size() == 0 && xdone_list.size() == 0, "model queues drained");
    check(cfs_seen == faults_sent, $sformatf("CFS pulses %0d for %0d faults", cfs_seen, faults_sent
          ));
    check(faults_sent > 10, "enough faults injected");
    check(ns_seen == ns_sent, "NS_CONFIG pulses");
    check(msix_seen == msix_sent, "MSIX_CONTROL pulses");
    check(events_seen == events_sent, "events passed on");
    check(acks_left > 10 && ack_expect.size() == 0, $sformatf(
          "%0d EVENT_ACKs left of %0d given, %0d waiting", acks_left, acks_given, ack_expect.size()));
    check(completed + aborted == issued, "every command completed once");
    $display("tb_be: %0d commands, %0d faults, %0d cycles", completed, faults_sent, cycle);
    $display("tb_be: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_be failed");
    $finish;
  end

endmodule
