// Directed test of the tnv_cmd checks, fused pairing and CONSUME
module tb_cmd;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_CLIENT;
  localparam int unsigned Watchdog = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  tnv_be_fn_t fn_map[Cfg.num_fn];

  assign fn_map[0] = tnv_fn_pkg::fn_reset_entry(Cfg, 0);
  logic [Cfg.num_fn-1:0] fn_stop;
  logic [Cfg.num_fn-1:0] cmd_fn_busy;
  logic kill_req_valid;
  logic kill_req_ready;
  tnv_kill_req_t kill_req;
  logic kill_rsp_valid;
  tnv_kill_rsp_t kill_rsp;
  tnv_arb_weights_t arb_weights[Cfg.num_fn];
  logic sqe_valid;
  logic sqe_ready;
  tnv_hrd_beat_t sqe_beat;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic [1:0] tag_return;
  logic refetch_valid;
  logic refetch_ready;
  tnv_fetch_req_t refetch_req;
  logic be_cmd_valid;
  logic be_cmd_ready;
  tnv_be_cmd_t be_cmd;
  logic grant_valid;
  logic grant_ready;
  tnv_grant_t grant;
  logic xfer_valid;
  logic xfer_ready;
  logic [Cfg.num_fn-1:0] xfer_fn_room = '1;
  tnv_xfer_t xfer;
  logic cpl_valid;
  logic cpl_ready;
  tnv_cpl_req_t cpl_req;
  logic tagtab_valid;
  tnv_tagtab_t tagtab;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic reg_event_valid;
  logic reg_event_ready;
  tnv_event_t reg_event;
  logic fw_event_valid;
  logic fw_event_ready;
  tnv_event_t fw_event;
  logic ns_wr_valid;
  logic event_ack_valid;
  logic event_ack_ready;
  logic [FnW-1:0] event_ack_fn;
  logic [31:0] event_ack_dw0;
  logic event_ack_sent_valid;
  logic [FnW-1:0] event_ack_sent_fn;
  logic [31:0] ack_seen[$];
  tnv_be_ns_t ns_wr;

  // Stand-in for tnv_cpl: an event completion is reported done RspDelay
  // cycles after it is taken, when the answer to its entry write would come
  // back, and written unless lane_drop is set. Every EVENT_ACK must follow a
  // written report of its own.
  localparam int RspDelay = 12;
  logic [Cfg.num_fn-1:0] cpl_aer_done;
  logic [Cfg.num_fn-1:0] cpl_aer_written;
  bit lane_drop = 1'b0;
  int answer_at[$];
  int answer_fn[$];
  bit answer_ok[$];
  int answer_cycle = 0;
  int acks_owed = 0;
  int acks_early = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_aer_done <= '0;
      cpl_aer_written <= '0;
    end else begin
      answer_cycle++;
      cpl_aer_done <= '0;
      cpl_aer_written <= '0;
      if (cpl_valid && cpl_ready && cpl_req.reserve) begin
        answer_at.push_back(answer_cycle + RspDelay);
        answer_fn.push_back(int'(cpl_req.fn));
        answer_ok.push_back(!lane_drop);
      end
      if (answer_at.size() > 0 && answer_at[0] <= answer_cycle) begin
        cpl_aer_done[answer_fn[0]] <= 1'b1;
        cpl_aer_written[answer_fn[0]] <= answer_ok[0];
        if (answer_ok[0]) acks_owed++;
        void'(answer_at.pop_front());
        void'(answer_fn.pop_front());
        void'(answer_ok.pop_front());
      end
      if (event_ack_valid && event_ack_ready) begin
        if (acks_owed == 0) acks_early++;
        else acks_owed--;
      end
    end
  end

  // Stand-in for the be_req side of tnv_be: a taken EVENT_ACK leaves on
  // be_req AckDelay cycles later, or once ack_hold is released, and is
  // reported back as sent. An event completion is open from the cycle tnv_cpl
  // takes it until its EVENT_ACK is sent or tnv_cpl reports it not written,
  // and the next one of the function must not be taken while one is open.
  localparam int AckDelay = 3;
  bit ack_hold = 1'b0;
  int ack_due_at[$];
  int ack_due_fn[$];
  int acks_sent = 0;
  int aer_open = 0;
  int aer_ahead = 0;

  assign event_ack_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_ack_sent_valid <= 1'b0;
      event_ack_sent_fn <= '0;
    end else begin
      event_ack_sent_valid <= 1'b0;
      if (event_ack_valid && event_ack_ready) begin
        ack_due_at.push_back(answer_cycle + AckDelay);
        ack_due_fn.push_back(int'(event_ack_fn));
      end
      if (ack_due_at.size() > 0 && ack_due_at[0] <= answer_cycle && !ack_hold) begin
        event_ack_sent_valid <= 1'b1;
        event_ack_sent_fn <= FnW'(ack_due_fn[0]);
        acks_sent++;
        aer_open--;
        void'(ack_due_at.pop_front());
        void'(ack_due_fn.pop_front());
      end
      if (cpl_aer_done != '0 && cpl_aer_written == '0) aer_open--;
      if (cpl_valid && cpl_ready && cpl_req.reserve) begin
        if (aer_open > 0) aer_ahead++;
        aer_open++;
      end
    end
  end

  tnv_cmd #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .cmd_fn_busy(cmd_fn_busy),
      .arb_weights(arb_weights),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe_beat(sqe_beat),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .tag_return(tag_return),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .xfer_fn_room(xfer_fn_room),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .reg_event_valid(reg_event_valid),
      .reg_event_ready(reg_event_ready),
      .reg_event(reg_event),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .fn_map(fn_map),
      .event_ack_valid(event_ack_valid),
      .event_ack_ready(event_ack_ready),
      .event_ack_fn(event_ack_fn),
      .event_ack_dw0(event_ack_dw0),
      .event_ack_sent_valid(event_ack_sent_valid),
      .event_ack_sent_fn(event_ack_sent_fn),
      .cpl_aer_done(cpl_aer_done),
      .cpl_aer_written(cpl_aer_written),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp)
  );

  // Stand-in for the search of tnv_rst: one request at a time, answered
  // kill_delay cycles later, or once kill_hold is released
  tnv_kill_req_t kill_seen[$];
  bit kill_hit = 1'b0;
  bit kill_hold = 1'b0;
  int kill_delay = 3;

  initial begin
    tnv_kill_req_t r;
    kill_req_ready = 1'b1;
    kill_rsp_valid = 1'b0;
    kill_rsp = '0;
    forever begin
      @(posedge clk);
      if (kill_req_valid && kill_req_ready) begin
        r = kill_req;
        kill_seen.push_back(r);
        @(negedge clk);
        kill_req_ready = 1'b0;
        repeat (kill_delay) @(posedge clk);
        while (kill_hold) @(posedge clk);
        @(negedge clk);
        kill_rsp_valid = 1'b1;
        kill_rsp = '{kind: r.kind, hit: kill_hit};
        @(negedge clk);
        kill_rsp_valid = 1'b0;
        kill_req_ready = 1'b1;
      end
    end
  end

  int passed = 0;
  int failed = 0;

  // Output monitors
  tnv_be_cmd_t be_seen[$];
  tnv_cpl_req_t cpl_seen[$];
  tnv_qop_t qop_seen[$];
  tnv_qop_t ctl_seen[$];
  tnv_tagtab_t tagtab_seen[$];
  int credits = 0;
  int fetched = 0;
  int consumes_seen = 0;
  int consumes_at_cpl[$];

  // Grant reader of the enterprise build alone, beside a model of its command table
  localparam tnv_cfg_t CfgEnt = TNV_ENTERPRISE;
  localparam int unsigned EntTagIdxW = $clog2(CfgEnt.num_tags);

  logic ent_alloc = 1'b0;
  logic [TagW-1:0] ent_alloc_tag = '0;
  logic [FnW-1:0] ent_alloc_fn = '0;
  logic ent_alloc_admin = 1'b0;
  logic ent_grant_valid = 1'b0;
  logic ent_grant_ready;
  tnv_grant_t ent_grant = '0;
  logic ent_read_req;
  logic [EntTagIdxW-1:0] ent_read_addr;
  logic ent_urgent;
  tnv_cmd_pkg::tnv_cmd_entry_t ent_table[CfgEnt.num_tags];
  tnv_cmd_pkg::tnv_cmd_entry_t ent_rdata;
  logic [31:0] ent_lookup_nsid;
  logic [CfgEnt.num_fn-1:0] ent_fn_room = '1;
  logic ent_xfer_valid;
  logic ent_xfer_ready = 1'b1;
  tnv_xfer_t ent_xfer;

  tnv_cmd_grant #(
      .Cfg(CfgEnt)
  ) u_ent_grant (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(ent_alloc),
      .alloc_tag(ent_alloc_tag),
      .alloc_fn(ent_alloc_fn),
      .alloc_admin(ent_alloc_admin),
      .grant_valid(ent_grant_valid),
      .grant_ready(ent_grant_ready),
      .grant(ent_grant),
      .port_busy(1'b0),
      .read_req(ent_read_req),
      .read_addr(ent_read_addr),
      .urgent(ent_urgent),
      .rdata(ent_rdata),
      .lookup_nsid(ent_lookup_nsid),
      .lookup_lbaf('0),
      .xfer_fn_room(ent_fn_room),
      .xfer_valid(ent_xfer_valid),
      .xfer_ready(ent_xfer_ready),
      .xfer(ent_xfer)
  );

  always @(posedge clk) begin
    if (ent_read_req) ent_rdata <= ent_table[ent_read_addr];
  end

  // A command of function fn under tag t, its PRP1 naming the tag
  task automatic ent_command(input int t, input int fn, input bit admin = 1'b0);
    ent_table[t] = '0;
    ent_table[t].fn = FnW'(fn);
    ent_table[t].dir = DirB2H;
    ent_table[t].len = 32'd4096;
    ent_table[t].sqe.dptr1 = 64'h1000_0000 + 64'(t);
    @(negedge clk);
    ent_alloc = 1'b1;
    ent_alloc_tag = TagW'(t);
    ent_alloc_fn = FnW'(fn);
    ent_alloc_admin = admin;
    @(negedge clk);
    ent_alloc = 1'b0;
    ent_alloc_admin = 1'b0;
  endtask

  task automatic ent_grant_tags(input int tags[$]);
    foreach (tags[k]) begin
      @(negedge clk);
      ent_grant_valid = 1'b1;
      ent_grant.tag = TagW'(tags[k]);
      ent_grant.buf_addr = 40'h40_0000 + 40'(tags[k] * 4096);
      ent_grant.xfer_len = 32'd4096;
      @(posedge clk);
      check(ent_grant_ready, "functions: grant not taken at once");
    end
    @(negedge clk);
    ent_grant_valid = 1'b0;
  endtask

  // Tags 10 to 19 belong to function 7, 20 to 29 to function 15 and 30 on to function 26
  function automatic int ent_fn_of(input int t);
    return (t < 20) ? 7 : (t < 30) ? 15 : 26;
  endfunction

  function automatic string ent_tags_seen();
    string text = "";
    foreach (ent_xfer_seen[k]) text = {text, $sformatf(" %0d", ent_xfer_seen[k].tag)};
    return text;
  endfunction

  tnv_xfer_t xfer_seen[$];
  tnv_xfer_t ent_xfer_seen[$];
  tnv_fetch_req_t refetch_seen[$];
  int cycle = 0;
  int last_beat_cycle = 0;
  int be_latency = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (sqe_valid && sqe_ready) last_beat_cycle = cycle;
      if (be_cmd_valid && be_cmd_ready && be_seen.size() == 0 && be_latency == 0) begin
        be_latency = cycle - last_beat_cycle;
      end
      if (xfer_valid && xfer_ready) xfer_seen.push_back(xfer);
      if (ent_xfer_valid && ent_xfer_ready) ent_xfer_seen.push_back(ent_xfer);
      // A request of no SQE is the notice of a REWIND, not a read
      if (refetch_valid && refetch_ready && refetch_req.count != '0) refetch_seen.push_back(refetch_req);
      if (be_cmd_valid && be_cmd_ready) be_seen.push_back(be_cmd);
      if (cpl_valid && cpl_ready) begin
        cpl_seen.push_back(cpl_req);
        consumes_at_cpl.push_back(consumes_seen);
      end
      if (qop_valid && qop_ready && qop.op == QopConsume) consumes_seen++;
      if (event_ack_valid && event_ack_ready) ack_seen.push_back(event_ack_dw0);
      if (qop_valid && qop_ready) qop_seen.push_back(qop);
      if (qop_valid && qop_ready && !(qop.op inside {QopConsume, QopRewind}))
        ctl_seen.push_back(qop);
      if (tagtab_valid) tagtab_seen.push_back(tagtab);
      credits += int'(tag_return);
    end
  end

  // Route of every tag: a back-end command goes to tnv_be alone or as a
  // fused half, and a command completed here never goes there
  tnv_tag_route_e route_of[int];

  // The second half of a pair can be taken in the cycle its entry is written
  always @(posedge clk) begin
    if (rst_n) begin
      if (tagtab_valid) route_of[int'(tagtab.tag)] = tagtab.route;
      if (be_cmd_valid && be_cmd_ready) begin
        check(route_of.exists(int'(be_cmd.tag)) && route_of[int'(be_cmd.tag)] ==
              (be_cmd.linked ? RouteFused : RouteBackEnd), "tag route of a back-end command");
      end
      if (cpl_valid && cpl_ready && cpl_req.has_tag) begin
        check(route_of.exists(int'(cpl_req.tag)) && route_of[int'(cpl_req.tag)] != RouteBackEnd,
              "tag route of a command completed in tnv_cmd");
      end
    end
  end

  initial begin
    int cycles;
    cycles = 0;
    while (cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "tb_cmd: watchdog expired after %0d cycles", Watchdog);
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_cmd: %s", what);
    end
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  // A FETCH result of count SQEs of SQ sq from slot, as tnv_qctx reports it
  task automatic fetch_result(input int sq, input int slot, input int count, input int avail);
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcArb;
    qres.op = QopFetch;
    qres.sq = QidW'(sq);
    qres.cq = QidW'(sq);
    qres.count = QcntW'(count);
    qres.slot = QptrW'(slot);
    qres.addr = 64'h1_0000 + 64'(slot * 64);
    qres.sq_avail = QcntW'(avail);
    fetched += count;
    @(negedge clk);
    qres_valid = 1'b0;
  endtask

  task automatic send_sqe(input int sq, input int slot, input tnv_sqe_t sqe);
    send_beat(sq, slot, sqe, 1'b0);
  endtask

  task automatic send_beat(input int sq, input int slot, input tnv_sqe_t sqe, input logic err);
    tnv_fetch_ctx_t ctx;
    ctx = '0;
    ctx.sq = QidW'(sq);
    ctx.slot = QptrW'(slot);
    @(negedge clk);
    sqe_valid = 1'b1;
    sqe_beat = '0;
    sqe_beat.ctx = CtxW'(ctx);
    sqe_beat.data = DataW'(sqe);
    sqe_beat.byte_count = 7'd64;
    sqe_beat.err = err;
    do @(posedge clk); while (!sqe_ready);
    @(negedge clk);
    sqe_valid = 1'b0;
  endtask

  task automatic qres_pulse(input tnv_qop_e op, input tnv_qerr_e err, input int sq,
                            input logic [TagW-1:0] tag);
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCmd;
    qres.op = op;
    qres.err = err;
    qres.sq = QidW'(sq);
    qres.tag = tag;
    @(negedge clk);
    qres_valid = 1'b0;
  endtask

  function automatic tnv_sqe_t admin_sqe(input logic [7:0] opc, input logic [15:0] cid,
                                         input logic [31:0] cdw10, input logic [31:0] cdw11);
    tnv_sqe_t sqe;
    sqe = '0;
    sqe.opc = opc;
    sqe.cid = cid;
    sqe.cdw10 = cdw10;
    sqe.cdw11 = cdw11;
    sqe.dptr1 = 64'h3000_0000;
    return sqe;
  endfunction

  // One admin SQE on the admin SQ of function 0
  task automatic run_admin(input tnv_sqe_t sqe, input int slot);
    fetch_result(0, slot, 1, 0);
    send_sqe(0, slot, sqe);
    idle(12);
  endtask

  function automatic tnv_sqe_t io_sqe(input logic [7:0] opc, input logic [15:0] cid,
                                      input logic [31:0] nsid, input logic [63:0] slba,
                                      input logic [15:0] nlb);
    tnv_sqe_t sqe;
    sqe = '0;
    sqe.opc = opc;
    sqe.cid = cid;
    sqe.nsid = nsid;
    sqe.cdw10 = slba[31:0];
    sqe.cdw11 = slba[63:32];
    sqe.cdw12 = {16'h0, nlb};
    sqe.dptr1 = 64'h2000_0000;
    return sqe;
  endfunction

  // One SQE alone in a fetch; returns once every output has settled
  task automatic run_one(input tnv_sqe_t sqe, input int slot);
    fetch_result(1, slot, 1, 5);
    send_sqe(1, slot, sqe);
    idle(12);
  endtask

  task automatic expect_cpl(input string name, input logic [2:0] sct, input logic [7:0] sc);
    check(cpl_seen.size() == 1, $sformatf("%s: %0d completions", name, cpl_seen.size()));
    if (cpl_seen.size() == 1) begin
      check(cpl_seen[0].status.sct == sct && cpl_seen[0].status.sc == sc, $sformatf(
            "%s: status %0h/%02h", name, cpl_seen[0].status.sct, cpl_seen[0].status.sc));
      check(cpl_seen[0].has_tag, $sformatf("%s: completion without tag", name));
    end
    check(be_seen.size() == 0, $sformatf("%s: back-end command sent", name));
    be_seen.delete();
    cpl_seen.delete();
  endtask

  task automatic expect_pair(input string name, input logic [15:0] cid_first,
                             input logic [15:0] cid_second);
    check(be_seen.size() == 2 && cpl_seen.size() == 0, $sformatf(
          "%s: %0d commands and %0d completions", name, be_seen.size(), cpl_seen.size()));
    if (be_seen.size() == 2) begin
      check(
          be_seen[0].sqe.cid == cid_first && be_seen[1].sqe.cid == cid_second
            && be_seen[0].sqe.opc == OpcCompare && be_seen[1].sqe.opc == OpcWrite,
          $sformatf("%s: Compare first", name));
      check(
          be_seen[0].linked && be_seen[1].linked && be_seen[0].link_tag == be_seen[1].tag
            && be_seen[1].link_tag == be_seen[0].tag,
          $sformatf("%s: links", name));
    end
    be_seen.delete();
    cpl_seen.delete();
  endtask

  function automatic int consumed_of(input int sq);
    int n;
    n = 0;
    foreach (qop_seen[i]) begin
      if (qop_seen[i].op == QopConsume && qop_seen[i].sq == QidW'(sq)) n += int'(qop_seen[i].value);
    end
    return n;
  endfunction

  task automatic free_all_tags();
    foreach (tagtab_seen[i]) begin
      @(negedge clk);
      tag_free_valid = 1'b1;
      tag_free = tagtab_seen[i].tag;
      @(negedge clk);
      tag_free_valid = 1'b0;
    end
    tagtab_seen.delete();
  endtask

  initial begin
    tnv_sqe_t sqe;
    tnv_sqe_t second;
    int slot;
    slot = 0;

    fn_ctl[0] = '0;
    fn_ctl[0].en = 1'b1;
    fn_ctl[0].rdy = 1'b1;
    fn_ctl[0].iosqes = 4'd6;
    fn_ctl[0].iocqes = 4'd4;
    ctrl_reset = '0;
    fn_stop = '0;
    sqe_valid = 1'b0;
    sqe_beat = '0;
    qop_ready = 1'b1;
    qres_valid = 1'b0;
    qres = '0;
    refetch_ready = 1'b1;
    be_cmd_ready = 1'b1;
    grant_valid = 1'b0;
    grant = '0;
    xfer_ready = 1'b1;
    cpl_ready = 1'b1;
    tag_free_valid = 1'b0;
    tag_free = '0;
    reg_event_valid = 1'b0;
    reg_event = '0;
    fw_event_valid = 1'b0;
    fw_event = '0;
    ns_wr_valid = 1'b0;
    ns_wr = '0;

    idle(3);
    rst_n = 1'b1;
    idle(3);

    // Namespace 1: 1,000 blocks of 512 bytes, attached to function 0
    @(negedge clk);
    ns_wr_valid = 1'b1;
    ns_wr.ns_index = '0;
    ns_wr.valid = 1'b1;
    ns_wr.nsze = 64'd1000;
    ns_wr.lbaf.lbads = 4'd9;
    ns_wr.attach = 32'h1;
    @(negedge clk);
    ns_wr_valid = 1'b0;

    // Good Read of 8 blocks
    run_one(io_sqe(OpcRead, 16'h11, 32'd1, 64'd0, 16'd7), slot++);
    check(be_seen.size() == 1, "read: no back-end command");
    if (be_seen.size() == 1) begin
      check(
          be_seen[0].xfer && be_seen[0].xfer_len == 32'd4096 && !be_seen[0].admin
            && !be_seen[0].linked,
          "read: command fields");
      check(
          tagtab_seen.size() == 1 && tagtab_seen[0].tag == be_seen[0].tag
            && tagtab_seen[0].cid == 16'h11 && tagtab_seen[0].sq == QidW'(1),
          "read: tag table");
    end
    check(cpl_seen.size() == 0, "read: completed at decode");
    $display("tb_cmd: SQE beat to back-end command in %0d cycles", be_latency);
    check(be_latency >= 1 && be_latency <= 6, $sformatf(
          "read: %0d cycles to the back end", be_latency));

    // GRANT of the Read starts its walk
    if (be_seen.size() == 1) begin
      @(negedge clk);
      grant_valid = 1'b1;
      grant.tag = be_seen[0].tag;
      grant.buf_addr = 40'h12_3400;
      grant.xfer_len = 32'd4096;
      do @(posedge clk); while (!grant_ready);
      @(negedge clk);
      grant_valid = 1'b0;
      idle(8);
      check(xfer_seen.size() == 1, "grant: no transfer");
      if (xfer_seen.size() == 1) begin
        check(
            xfer_seen[0].tag == be_seen[0].tag && xfer_seen[0].dir == DirB2H
              && xfer_seen[0].len == 32'd4096 && xfer_seen[0].buf_addr == 40'h12_3400
              && xfer_seen[0].dptr1 == 64'h2000_0000 && xfer_seen[0].psdt == 2'b00,
            "grant: transfer fields");
      end
      xfer_seen.delete();
    end
    check(
        qop_seen.size() == 1 && qop_seen[0].op == QopConsume && qop_seen[0].value == 16'd1
          && qop_seen[0].sq == QidW'(1),
        "read: CONSUME");
    be_seen.delete();
    qop_seen.delete();

    // Check failures, one at a time
    run_one(io_sqe(8'h7F, 16'h12, 32'd1, 64'd0, 16'd0), slot++);
    expect_cpl("opcode", SctGeneric, ScInvalidOpcode);
    sqe = io_sqe(OpcRead, 16'h13, 32'd1, 64'd0, 16'd0);
    sqe.fuse = 2'b11;
    run_one(sqe, slot++);
    expect_cpl("fuse 11b", SctGeneric, ScInvalidField);
    run_one(io_sqe(OpcRead, 16'h14, 32'd0, 64'd0, 16'd0), slot++);
    expect_cpl("nsid 0", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h15, 32'hFFFF_FFFF, 64'd0, 16'd0), slot++);
    expect_cpl("nsid all on read", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h16, 32'd2, 64'd0, 16'd0), slot++);
    expect_cpl("inactive namespace", SctGeneric, ScInvalidNamespace);
    run_one(io_sqe(OpcRead, 16'h17, 32'd1, 64'd0, 16'd512), slot++);
    expect_cpl("mdts", SctGeneric, ScInvalidField);
    sqe = io_sqe(OpcWrite, 16'h18, 32'd1, 64'd0, 16'd0);
    sqe.dptr1 = 64'h2000_0002;
    run_one(sqe, slot++);
    expect_cpl("prp offset", SctGeneric, ScInvalidPrpOffset);
    run_one(io_sqe(OpcRead, 16'h19, 32'd1, 64'd996, 16'd3), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0, "last blocks in range");
    be_seen.delete();
    run_one(io_sqe(OpcRead, 16'h1A, 32'd1, 64'd997, 16'd3), slot++);
    expect_cpl("lba range", SctGeneric, ScLbaOutOfRange);
    sqe = io_sqe(8'h7F, 16'h1B, 32'd0, 64'd0, 16'd0);
    sqe.fuse = 2'b11;
    run_one(sqe, slot++);
    expect_cpl("opcode before fuse", SctGeneric, ScInvalidOpcode);

    // Flush to every namespace and Write Zeroes past MDTS are accepted
    run_one(io_sqe(OpcFlush, 16'h1C, 32'hFFFF_FFFF, 64'd0, 16'd0), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0 && !be_seen[0].xfer, "flush all");
    be_seen.delete();
    run_one(io_sqe(OpcWriteZeroes, 16'h1D, 32'd1, 64'd0, 16'd900), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0 && be_seen[0].xfer_len == '0, "write zeroes");
    be_seen.delete();
    qop_seen.delete();
    free_all_tags();

    // Namespace 3: 4096 + 8 extended blocks with PI type 1. With PRACT the host
    // moves no metadata, so 64 blocks are MDTS exactly, and without it the
    // same command is 512 bytes over.
    @(negedge clk);
    ns_wr_valid = 1'b1;
    ns_wr = '0;
    ns_wr.ns_index = NsW'(2);
    ns_wr.valid = 1'b1;
    ns_wr.nsze = 64'd4096;
    ns_wr.lbaf.lbads = 4'd12;
    ns_wr.lbaf.ms = 5'd8;
    ns_wr.lbaf.extended = 1'b1;
    ns_wr.lbaf.pi_type = 3'd1;
    ns_wr.attach = 32'h1;
    @(negedge clk);
    ns_wr_valid = 1'b0;
    sqe = io_sqe(OpcRead, 16'h31, 32'd3, 64'd0, 16'd63);
    sqe.cdw12[29:26] = 4'b1111;
    run_one(sqe, slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0, "pract mdts: Read failed at decode");
    if (be_seen.size() == 1) check(be_seen[0].xfer_len == 32'd262144, "pract mdts: Read length");
    be_seen.delete();
    sqe = io_sqe(OpcWrite, 16'h32, 32'd3, 64'd64, 16'd63);
    sqe.cdw12[29] = 1'b1;
    run_one(sqe, slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0, "pract mdts: Write failed at decode");
    be_seen.delete();
    run_one(io_sqe(OpcRead, 16'h33, 32'd3, 64'd0, 16'd63), slot++);
    expect_cpl("interleaved metadata over mdts", SctGeneric, ScInvalidField);

    // The PRP span follows the host length too. 4096 bytes from offset FFCh
    // span two pages, so PRP2 must be page aligned, where the 4104 bytes of
    // the same Read without PRACT would make PRP2 a list pointer.
    sqe = io_sqe(OpcRead, 16'h34, 32'd3, 64'd0, 16'd0);
    sqe.cdw12[29] = 1'b1;
    sqe.dptr1 = 64'h2000_0FFC;
    sqe.dptr2 = 64'h5000_0008;
    run_one(sqe, slot++);
    expect_cpl("pract prp span", SctGeneric, ScInvalidPrpOffset);
    sqe.cid = 16'h35;
    sqe.cdw12[29] = 1'b0;
    run_one(sqe, slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0, "prp span with interleaved metadata");
    be_seen.delete();
    qop_seen.delete();
    free_all_tags();

    // A grant that waited for transfer room holds off later commands only while it waits. We fill
    // the transfer queue so that the fifth grant waits, drain it, then send one more Read with no
    // grant left to come.
    xfer_ready = 1'b0;
    for (int k = 0; k < 5; k++) begin
      run_one(io_sqe(OpcRead, 16'h81 + 16'(k), 32'd1, 64'(8 * k), 16'd7), slot++);
    end
    check(be_seen.size() == 5, $sformatf("waited grant: %0d commands of 5", be_seen.size()));
    foreach (be_seen[k]) begin
      @(negedge clk);
      grant_valid = 1'b1;
      grant.tag = be_seen[k].tag;
      grant.buf_addr = 40'h20_0000 + 40'(k * 4096);
      grant.xfer_len = 32'd4096;
      do @(posedge clk); while (!grant_ready);
      @(negedge clk);
      grant_valid = 1'b0;
    end
    idle(10);
    check(xfer_seen.size() == 0, "waited grant: transfer taken while not ready");
    @(negedge clk);
    xfer_ready = 1'b1;
    idle(10);
    check(xfer_seen.size() == 5, $sformatf("waited grant: %0d transfers of 5", xfer_seen.size()));
    be_seen.delete();
    xfer_seen.delete();
    run_one(io_sqe(OpcRead, 16'h86, 32'd1, 64'd40, 16'd7), slot++);
    check(be_seen.size() == 1 && cpl_seen.size() == 0,
          "waited grant: next command held after the grant was read");
    be_seen.delete();
    qop_seen.delete();
    free_all_tags();

    // Fused pair inside one fetch
    sqe = io_sqe(OpcCompare, 16'h21, 32'd1, 64'd10, 16'd0);
    sqe.fuse = FuseFirst;
    second = io_sqe(OpcWrite, 16'h22, 32'd1, 64'd10, 16'd0);
    second.fuse = FuseSecond;
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(be_seen.size() == 2 && cpl_seen.size() == 0, "pair: two commands");
    if (be_seen.size() == 2) begin
      check(be_seen[0].sqe.opc == OpcCompare && be_seen[1].sqe.opc == OpcWrite,
            "pair: Compare first");
      check(
          be_seen[0].linked && be_seen[1].linked && be_seen[0].link_tag == be_seen[1].tag
            && be_seen[1].link_tag == be_seen[0].tag,
          "pair: links");
    end
    check(qop_seen.size() == 1 && qop_seen[0].value == 16'd2, "pair: CONSUME of two");
    be_seen.delete();
    qop_seen.delete();

    // Fused first as the last entry below the tail
    sqe.cid = 16'h23;
    fetch_result(1, slot, 1, 0);
    send_sqe(1, slot++, sqe);
    idle(12);
    expect_cpl("first at tail", SctGeneric, ScAbortMissingFused);

    // Second without its first
    second.cid = 16'h24;
    run_one(second, slot++);
    expect_cpl("second alone", SctGeneric, ScAbortMissingFused);

    // Pair whose Write fails a check: Compare gets Failed Fused
    sqe.cid = 16'h25;
    second = io_sqe(OpcWrite, 16'h26, 32'd1, 64'd999, 16'd3);
    second.fuse = FuseSecond;
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(cpl_seen.size() == 2 && be_seen.size() == 0, "failed pair: two completions");
    if (cpl_seen.size() == 2) begin
      check(
          (cpl_seen[0].status.sc == ScAbortFailedFused && cpl_seen[1].status.sc == ScLbaOutOfRange)
            || (cpl_seen[1].status.sc == ScAbortFailedFused
                && cpl_seen[0].status.sc == ScLbaOutOfRange),
          "failed pair: statuses");
    end
    cpl_seen.delete();
    be_seen.delete();

    // Fused first at a fetch end with entries left: REWIND, then drop
    sqe.cid = 16'h27;
    qop_seen.delete();
    fetch_result(1, slot, 1, 4);
    send_sqe(1, slot, sqe);
    idle(8);
    check(qop_seen.size() == 1 && qop_seen[0].op == QopRewind && qop_seen[0].value == QptrW'(slot),
          "rewind requested");
    if (qop_seen.size() >= 1) begin
      @(negedge clk);
      qres_valid = 1'b1;
      qres = '0;
      qres.src = QsrcCmd;
      qres.op = QopRewind;
      qres.err = QerrNone;
      qres.sq = QidW'(1);
      qres.tag = qop_seen[0].tag;
      @(negedge clk);
      qres_valid = 1'b0;
    end
    idle(10);
    check(cpl_seen.size() == 0 && be_seen.size() == 0, "rewound Compare left quietly");
    // The unit frees the dropped Compare's tag itself
    if (tagtab_seen.size() > 0) void'(tagtab_seen.pop_back());
    check(qop_seen.size() == 1, "no CONSUME for a rewound slot");
    qop_seen.delete();

    // Compare at a fetch end, Write in a later fetch already in flight
    sqe = io_sqe(OpcCompare, 16'h31, 32'd1, 64'd20, 16'd0);
    sqe.fuse = FuseFirst;
    second = io_sqe(OpcWrite, 16'h32, 32'd1, 64'd20, 16'd0);
    second.fuse = FuseSecond;
    qop_seen.delete();
    fetch_result(1, slot, 1, 3);
    fetch_result(1, slot + 1, 1, 2);
    send_sqe(1, slot, sqe);
    idle(4);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(be_seen.size() == 2 && cpl_seen.size() == 0, "later fetch: pair sent");
    if (be_seen.size() == 2) begin
      check(
          be_seen[0].sqe.cid == 16'h31 && be_seen[1].sqe.cid == 16'h32
            && be_seen[0].link_tag == be_seen[1].tag,
          "later fetch: order and links");
    end
    check(qop_seen.size() == 2 && qop_seen[0].op == QopConsume && qop_seen[1].op == QopConsume,
          "later fetch: no REWIND");
    be_seen.delete();
    qop_seen.delete();

    // REWIND passed by a fetch: the Compare waits for the later fetch
    sqe.cid = 16'h33;
    second.cid = 16'h34;
    fetch_result(1, slot, 1, 4);
    send_sqe(1, slot, sqe);
    idle(8);
    check(qop_seen.size() == 1 && qop_seen[0].op == QopRewind, "race: REWIND requested");
    fetch_result(1, slot + 1, 1, 3);
    if (qop_seen.size() == 1) qres_pulse(QopRewind, QerrNoEffect, 1, qop_seen[0].tag);
    send_sqe(1, slot + 1, second);
    slot += 2;
    idle(15);
    check(be_seen.size() == 2 && cpl_seen.size() == 0, "race: pair sent");
    if (be_seen.size() == 2) begin
      check(be_seen[0].sqe.cid == 16'h33 && be_seen[1].sqe.cid == 16'h34, "race: Compare first");
    end
    be_seen.delete();
    qop_seen.delete();

    // SQE read failing three times
    fetch_result(1, slot, 2, 3);
    send_beat(1, slot, io_sqe(OpcRead, 16'h41, 32'd1, 64'd0, 16'd0), 1'b1);
    send_sqe(1, slot + 1, io_sqe(OpcRead, 16'h42, 32'd1, 64'd0, 16'd0));
    idle(10);
    check(
        refetch_seen.size() == 1 && refetch_seen[0].count == 4'd1
          && refetch_seen[0].slot == QptrW'(slot) && refetch_seen[0].sq == QidW'(1)
          && refetch_seen[0].addr == 64'h1_0000 + 64'(slot * 64),
        "refetch: first request");
    check(qop_seen.size() == 0, "refetch: consumed over a failed slot");
    check(be_seen.size() == 1 && be_seen[0].sqe.cid == 16'h42, "refetch: good neighbour runs");
    send_beat(1, slot, io_sqe(OpcRead, 16'h41, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(10);
    check(refetch_seen.size() == 2, "refetch: second request");
    send_beat(1, slot, io_sqe(OpcRead, 16'h41, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(10);
    check(refetch_seen.size() == 2, "refetch: no fourth read");
    check(
        cpl_seen.size() == 1 && !cpl_seen[0].has_tag && cpl_seen[0].cid == 16'hFFFF
          && cpl_seen[0].status.sc == ScDataXferError && cpl_seen[0].sq == QidW'(1),
        "refetch: Data Transfer Error");
    check(qop_seen.size() == 1 && qop_seen[0].op == QopConsume && qop_seen[0].value == 16'd2,
          "refetch: CONSUME after the last read");
    be_seen.delete();
    cpl_seen.delete();
    qop_seen.delete();
    refetch_seen.delete();

    // The consumed head stops at a slot being read again, which then runs
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, io_sqe(OpcRead, 16'h43, 32'd1, 64'd0, 16'd0));
    send_beat(1, slot + 1, io_sqe(OpcRead, 16'h44, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(10);
    check(qop_seen.size() == 1 && qop_seen[0].op == QopConsume && qop_seen[0].value == 16'd1,
          "refetch: CONSUME up to the failed slot");
    check(refetch_seen.size() == 1 && refetch_seen[0].slot == QptrW'(slot + 1),
          "refetch: request for the second slot");
    send_sqe(1, slot + 1, io_sqe(OpcRead, 16'h44, 32'd1, 64'd0, 16'd0));
    slot += 2;
    idle(10);
    check(be_seen.size() == 2 && be_seen[1].sqe.cid == 16'h44, "refetch: good second read");
    check(qop_seen.size() == 2 && qop_seen[1].op == QopConsume && qop_seen[1].value == 16'd1,
          "refetch: CONSUME of the refetched slot");
    be_seen.delete();
    qop_seen.delete();
    refetch_seen.delete();

    // Fused pairs whose reads failed are paired once the refetch is back
    sqe = io_sqe(OpcCompare, 16'hA1, 32'd1, 64'd30, 16'd0);
    sqe.fuse = FuseFirst;
    second = io_sqe(OpcWrite, 16'hA2, 32'd1, 64'd30, 16'd0);
    second.fuse = FuseSecond;
    qop_seen.delete();
    refetch_seen.delete();
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_beat(1, slot + 1, second, 1'b1);
    idle(8);
    check(refetch_seen.size() == 1 && refetch_seen[0].slot == QptrW'(slot + 1),
          "refetched Write: request");
    check(be_seen.size() == 0 && cpl_seen.size() == 0, "refetched Write: Compare held");
    send_sqe(1, slot + 1, second);
    idle(12);
    expect_pair("refetched Write", 16'hA1, 16'hA2);
    check(consumed_of(1) == 2, "refetched Write: both slots consumed");
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();

    sqe.cid = 16'hA3;
    second.cid = 16'hA4;
    fetch_result(1, slot, 2, 3);
    send_beat(1, slot, sqe, 1'b1);
    send_sqe(1, slot + 1, second);
    idle(8);
    check(be_seen.size() == 0 && cpl_seen.size() == 0, "refetched Compare: Write held");
    send_sqe(1, slot, sqe);
    idle(12);
    expect_pair("refetched Compare", 16'hA3, 16'hA4);
    check(consumed_of(1) == 2, "refetched Compare: both slots consumed");
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();

    sqe.cid = 16'hA5;
    second.cid = 16'hA6;
    fetch_result(1, slot, 2, 3);
    send_beat(1, slot, sqe, 1'b1);
    send_beat(1, slot + 1, second, 1'b1);
    idle(8);
    check(refetch_seen.size() == 2, "both refetched: two requests");
    send_beat(1, slot, sqe, 1'b1);
    send_sqe(1, slot + 1, second);
    idle(8);
    check(be_seen.size() == 0 && cpl_seen.size() == 0, "both refetched: Write waits");
    send_sqe(1, slot, sqe);
    idle(12);
    expect_pair("both refetched", 16'hA5, 16'hA6);
    check(consumed_of(1) == 2, "both refetched: both slots consumed");
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();

    // Six Compares wait at once for their refetched Writes, more than the fetch
    // table's old four wait places
    for (int k = 0; k < 6; k++) begin
      sqe.cid = 16'hD0 + 16'(2 * k);
      second.cid = 16'hD1 + 16'(2 * k);
      fetch_result(1, slot + 2 * k, 2, 3);
      send_sqe(1, slot + 2 * k, sqe);
      send_beat(1, slot + 2 * k + 1, second, 1'b1);
    end
    idle(8);
    check(refetch_seen.size() == 6, $sformatf("six waits: %0d refetch requests", refetch_seen.size()));
    check(be_seen.size() == 0 && cpl_seen.size() == 0, "six waits: a Compare did not wait");
    for (int k = 0; k < 6; k++) begin
      second.cid = 16'hD1 + 16'(2 * k);
      send_sqe(1, slot + 2 * k + 1, second);
      idle(12);
      expect_pair($sformatf("six waits, pair %0d", k), 16'hD0 + 16'(2 * k), 16'hD1 + 16'(2 * k));
    end
    check(consumed_of(1) == 12, $sformatf("six waits: %0d slots consumed of 12", consumed_of(1)));
    slot += 12;
    qop_seen.delete();
    refetch_seen.delete();
    free_all_tags();

    // A Compare and a Write both wait for the failed slot between them. The
    // refetched SQE pairs with one of them and the other completes alone.
    for (int variant = 0; variant < 2; variant++) begin
      tnv_sqe_t middle;
      sqe.cid = 16'hE0 + 16'(4 * variant);
      second.cid = 16'hE2 + 16'(4 * variant);
      middle = variant == 0 ? second : sqe;
      middle.cid = 16'hE1 + 16'(4 * variant);
      fetch_result(1, slot, 3, 3);
      send_sqe(1, slot, sqe);
      send_beat(1, slot + 1, middle, 1'b1);
      send_sqe(1, slot + 2, second);
      idle(8);
      check(be_seen.size() == 0 && cpl_seen.size() == 0,
            $sformatf("two waits %0d: sent before the refetch", variant));
      send_sqe(1, slot + 1, middle);
      idle(16);
      check(be_seen.size() == 2 && cpl_seen.size() == 1,
            $sformatf("two waits %0d: %0d commands and %0d completions", variant, be_seen.size(),
                      cpl_seen.size()));
      if (be_seen.size() == 2 && cpl_seen.size() == 1) begin
        check(
            be_seen[0].sqe.opc == OpcCompare && be_seen[1].sqe.opc == OpcWrite
              && be_seen[0].sqe.cid == (variant == 0 ? sqe.cid : middle.cid)
              && be_seen[1].sqe.cid == (variant == 0 ? middle.cid : second.cid)
              && be_seen[0].link_tag == be_seen[1].tag && be_seen[1].link_tag == be_seen[0].tag,
            $sformatf("two waits %0d: pair", variant));
        check(
            cpl_seen[0].status.sc == ScAbortMissingFused && route_of.exists(int'(cpl_seen[0].tag))
              && cpl_seen[0].tag != be_seen[0].tag && cpl_seen[0].tag != be_seen[1].tag,
            $sformatf("two waits %0d: the other completes with Missing Fused", variant));
      end
      check(consumed_of(1) == 3, $sformatf("two waits %0d: %0d slots consumed of 3", variant,
                                           consumed_of(1)));
      be_seen.delete();
      cpl_seen.delete();
      slot += 3;
      qop_seen.delete();
      refetch_seen.delete();
    end
    free_all_tags();

    // Across two fetches: the Write of the later one fails, then the Compare of the earlier
    sqe.cid = 16'hA7;
    second.cid = 16'hA8;
    fetch_result(1, slot, 1, 3);
    fetch_result(1, slot + 1, 1, 2);
    send_sqe(1, slot, sqe);
    send_beat(1, slot + 1, second, 1'b1);
    idle(8);
    send_sqe(1, slot + 1, second);
    idle(12);
    expect_pair("linked Write refetched", 16'hA7, 16'hA8);
    slot += 2;
    sqe.cid = 16'hA9;
    second.cid = 16'hAA;
    fetch_result(1, slot, 1, 3);
    fetch_result(1, slot + 1, 1, 2);
    send_beat(1, slot, sqe, 1'b1);
    send_sqe(1, slot + 1, second);
    idle(8);
    send_sqe(1, slot, sqe);
    idle(12);
    expect_pair("linked Compare refetched", 16'hA9, 16'hAA);
    check(consumed_of(1) == 4, "linked refetches: all slots consumed");
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();

    // A refetched partner that is no Write leaves the Compare with Missing Fused
    sqe.cid = 16'hAB;
    fetch_result(1, slot, 2, 3);
    send_sqe(1, slot, sqe);
    send_beat(1, slot + 1, io_sqe(OpcRead, 16'hAC, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(8);
    send_sqe(1, slot + 1, io_sqe(OpcRead, 16'hAC, 32'd1, 64'd0, 16'd0));
    idle(12);
    check(
        cpl_seen.size() == 1 && cpl_seen[0].status.sc == ScAbortMissingFused
          && be_seen.size() == 1 && be_seen[0].sqe.cid == 16'hAC,
        "refetched non-Write: Compare alone");
    be_seen.delete();
    cpl_seen.delete();
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();
    free_all_tags();

    // Nothing of an SQ is taken while its REWIND is out, refetched SQEs included
    fetch_result(1, slot, 1, 5);
    send_beat(1, slot, io_sqe(OpcRead, 16'hB1, 32'd1, 64'd0, 16'd0), 1'b1);
    sqe.cid = 16'hB2;
    fetch_result(1, slot + 1, 1, 4);
    send_sqe(1, slot + 1, sqe);
    idle(8);
    check(qop_seen.size() == 1 && qop_seen[0].op == QopRewind, "rewind hold: REWIND requested");
    send_sqe(1, slot, io_sqe(OpcRead, 16'hB1, 32'd1, 64'd0, 16'd0));
    idle(10);
    check(be_seen.size() == 0, "rewind hold: refetched SQE taken while the REWIND is out");
    if (qop_seen.size() == 1) qres_pulse(QopRewind, QerrNone, 1, qop_seen[0].tag);
    idle(10);
    check(be_seen.size() == 1 && be_seen[0].sqe.cid == 16'hB1, "rewind hold: taken after the result");
    check(consumed_of(1) == 1, "rewind hold: only the refetched slot consumed");
    if (tagtab_seen.size() > 0) begin
      foreach (tagtab_seen[i]) begin
        if (tagtab_seen[i].cid == 16'hB2) tagtab_seen.delete(i);
      end
    end
    be_seen.delete();
    slot += 2;
    qop_seen.delete();
    refetch_seen.delete();
    free_all_tags();

    // An SQ whose refetch does not come back holds up only its own CONSUMEs, even past the 32
    // table entries
    fetch_result(3, 0, 1, 4);
    send_beat(3, 0, io_sqe(OpcRead, 16'h91, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(6);
    check(refetch_seen.size() == 1 && refetch_seen[0].sq == QidW'(3), "stuck SQ: refetch");
    for (int k = 0; k < 40; k++) begin
      fetch_result(1, slot, 1, 5);
      send_sqe(1, slot++, io_sqe(OpcRead, 16'h200 + 16'(k), 32'd1, 64'd0, 16'd0));
    end
    fetch_result(3, 1, 1, 3);
    send_sqe(3, 1, io_sqe(OpcRead, 16'h92, 32'd1, 64'd0, 16'd0));
    idle(10);
    begin
      int sq1_consumed;
      int sq3_consumes;
      sq1_consumed = 0;
      sq3_consumes = 0;
      foreach (qop_seen[i]) begin
        if (qop_seen[i].op == QopConsume && qop_seen[i].sq == QidW'(1)) begin
          sq1_consumed += int'(qop_seen[i].value);
        end
        if (qop_seen[i].op == QopConsume && qop_seen[i].sq == QidW'(3)) sq3_consumes++;
      end
      check(sq1_consumed == 40, $sformatf("stuck SQ: %0d of 40 SQEs of another SQ consumed",
                                          sq1_consumed));
      check(sq3_consumes == 0, "stuck SQ: consumed over the slot being read");
    end
    check(be_seen.size() == 41 && be_seen[40].sqe.cid == 16'h92, "stuck SQ: later fetch runs");
    qop_seen.delete();
    send_sqe(3, 0, io_sqe(OpcRead, 16'h91, 32'd1, 64'd0, 16'd0));
    idle(10);
    check(
        qop_seen.size() == 2 && qop_seen[0].op == QopConsume && qop_seen[0].sq == QidW'(3)
          && qop_seen[0].value == 16'd1 && qop_seen[1].op == QopConsume
          && qop_seen[1].sq == QidW'(3) && qop_seen[1].value == 16'd1,
        "stuck SQ: both fetches consumed once the refetch is back");
    be_seen.delete();
    qop_seen.delete();
    refetch_seen.delete();
    free_all_tags();

    // Admin: create a CQ and an SQ
    ctl_seen.delete();
    run_admin(admin_sqe(OpcCreateIoCq, 16'h51, {16'd15, 16'd1}, {16'd1, 14'h0, 1'b1, 1'b1}), 0);
    check(
        ctl_seen.size() == 1 && ctl_seen[0].op == QopCreateCq && ctl_seen[0].cq == QidW'(1)
          && ctl_seen[0].qsize_m1 == 16'd15 && ctl_seen[0].vec == VecW'(1) && ctl_seen[0].ien,
        "create cq: operation");
    if (ctl_seen.size() == 1) qres_pulse(QopCreateCq, QerrNone, 0, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].has_tag,
          "create cq: success");
    cpl_seen.delete();
    ctl_seen.delete();
    run_admin(admin_sqe(OpcCreateIoSq, 16'h52, {16'd15, 16'd1}, {16'd1, 13'h0, 2'b10, 1'b1}), 1);
    check(
        ctl_seen.size() == 1 && ctl_seen[0].op == QopCreateSq && ctl_seen[0].sq == QidW'(1)
          && ctl_seen[0].cq == QidW'(1) && ctl_seen[0].prio == 2'b10,
        "create sq: operation");
    if (ctl_seen.size() == 1) qres_pulse(QopCreateSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0, "create sq: success");
    cpl_seen.delete();
    ctl_seen.delete();
    run_admin(admin_sqe(OpcCreateIoCq, 16'h53, {16'd0, 16'd1}, 32'h1), 2);
    expect_cpl("create cq: exists before size", SctCmdSpecific, ScInvalidQueueId);
    run_admin(admin_sqe(OpcCreateIoCq, 16'h54, {16'd15, 16'd2}, 32'h0), 3);
    expect_cpl("create cq: PC 0", SctGeneric, ScInvalidField);
    run_admin(admin_sqe(OpcCreateIoCq, 16'h55, {16'd15, 16'd65}, 32'h1), 4);
    expect_cpl("create cq: QID above count", SctCmdSpecific, ScInvalidQueueId);
    run_admin(admin_sqe(OpcCreateIoCq, 16'h56, {16'd15, 16'd2}, {16'd65, 14'h0, 1'b1, 1'b1}), 5);
    expect_cpl("create cq: vector", SctCmdSpecific, ScInvalidInterruptVector);
    run_admin(admin_sqe(OpcCreateIoSq, 16'h57, {16'd15, 16'd2}, {16'd3, 15'h0, 1'b1}), 6);
    expect_cpl("create sq: CQ absent", SctCmdSpecific, ScCompletionQueueInvalid);
    run_admin(admin_sqe(OpcDeleteIoCq, 16'h58, {16'd0, 16'd1}, 32'h0), 7);
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteCq, "delete cq: operation");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteCq, QerrInUse, 0, ctl_seen[0].tag);
    idle(6);
    ctl_seen.delete();
    expect_cpl("delete cq: SQ attached", SctCmdSpecific, ScInvalidQueueDeletion);

    // A deleting SQ's completion waits until the CONSUME of its slot has left
    run_admin(admin_sqe(OpcDeleteIoSq, 16'h59, {16'd0, 16'd1}, 32'h0), 8);
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq, "deleting: DELETE_SQ");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrInUse, 1, ctl_seen[0].tag);
    idle(6);
    check(kill_seen.size() == 1 && kill_seen[0].kind == KillSqDelete && kill_seen[0].sq == QidW'(1),
          "deleting: live commands of the SQ searched");
    check(cpl_seen.size() == 0, "deleting: Delete parked");
    kill_seen.delete();
    ctl_seen.delete();
    qop_seen.delete();
    @(negedge clk);
    qop_ready = 1'b0;
    fetch_result(1, slot, 1, 0);
    send_sqe(1, slot, io_sqe(8'h7F, 16'h5A, 32'd1, 64'd0, 16'd0));
    slot++;
    idle(10);
    check(cpl_seen.size() == 0, "deleting: completed before its CONSUME left");
    @(negedge clk);
    qop_ready = 1'b1;
    idle(10);
    check(cpl_seen.size() == 1 && cpl_seen[0].status.sc == ScAbortSqDeleted,
          "deleting: completed after its CONSUME, as deleted");
    if (cpl_seen.size() == 1) begin
      check(consumes_at_cpl[consumes_at_cpl.size()-1] == consumes_seen && consumed_of(1) == 1,
            "deleting: CONSUME ahead of the completion");
    end
    cpl_seen.delete();
    qop_seen.delete();
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCpl;
    qres.op = QopPost;
    qres.sq = QidW'(1);
    qres.count = '0;
    @(negedge clk);
    qres_valid = 1'b0;
    idle(6);
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq, "deleting: DELETE_SQ again");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].cid == 16'h0,
          "deleting: Delete completes");
    cpl_seen.delete();
    ctl_seen.delete();

    // The SQ's last POST can come while the deletion search still runs
    run_admin(admin_sqe(OpcCreateIoSq, 16'h5B, {16'd15, 16'd1}, {16'd1, 13'h0, 2'b10, 1'b1}), 9);
    if (ctl_seen.size() == 1) qres_pulse(QopCreateSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    kill_hold = 1'b1;
    run_admin(admin_sqe(OpcDeleteIoSq, 16'h5C, {16'd0, 16'd1}, 32'h0), 10);
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrInUse, 1, ctl_seen[0].tag);
    ctl_seen.delete();
    idle(4);
    check(kill_seen.size() == 1 && kill_seen[0].kind == KillSqDelete, "early POST: search asked");
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCpl;
    qres.op = QopPost;
    qres.sq = QidW'(1);
    qres.count = '0;
    @(negedge clk);
    qres_valid = 1'b0;
    idle(10);
    check(ctl_seen.size() == 0 && cpl_seen.size() == 0, "early POST: Delete went on before the search answered");
    kill_hold = 1'b0;
    idle(12);
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq, "early POST: DELETE_SQ again");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0, "early POST: Delete completes");
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();

    // A Compare left alone by a REWIND that did nothing, on an SQ that started deleting
    // meanwhile, also completes only after its CONSUME has left
    run_admin(admin_sqe(OpcCreateIoSq, 16'h5D, {16'd15, 16'd1}, {16'd1, 13'h0, 2'b10, 1'b1}), 11);
    if (ctl_seen.size() == 1) qres_pulse(QopCreateSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    cpl_seen.delete();
    ctl_seen.delete();
    qop_seen.delete();
    sqe = io_sqe(OpcCompare, 16'hD1, 32'd1, 64'd40, 16'd0);
    sqe.fuse = FuseFirst;
    fetch_result(1, 0, 1, 4);
    send_sqe(1, 0, sqe);
    idle(8);
    begin
      logic [TagW-1:0] rewind_tag;
      rewind_tag = '0;
      foreach (qop_seen[i]) if (qop_seen[i].op == QopRewind) rewind_tag = qop_seen[i].tag;
      check(qop_seen.size() == 1 && qop_seen[0].op == QopRewind, "orphan: REWIND requested");
      run_admin(admin_sqe(OpcDeleteIoSq, 16'h5E, {16'd0, 16'd1}, 32'h0), 12);
      if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrInUse, 1, ctl_seen[0].tag);
      ctl_seen.delete();
      idle(12);
      check(cpl_seen.size() == 0, "orphan: Delete completed early");
      @(negedge clk);
      qop_ready = 1'b0;
      qres_pulse(QopRewind, QerrNoEffect, 1, rewind_tag);
      idle(10);
      check(cpl_seen.size() == 0, "orphan: completed before its CONSUME left");
      @(negedge clk);
      qop_ready = 1'b1;
      idle(10);
      check(cpl_seen.size() == 1 && cpl_seen[0].status.sc == ScAbortMissingFused,
            "orphan: Missing Fused after the CONSUME");
      if (cpl_seen.size() == 1) begin
        check(consumes_at_cpl[consumes_at_cpl.size()-1] == consumes_seen,
              "orphan: CONSUME ahead of the completion");
      end
    end
    cpl_seen.delete();
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCpl;
    qres.op = QopPost;
    qres.sq = QidW'(1);
    qres.count = '0;
    @(negedge clk);
    qres_valid = 1'b0;
    idle(12);
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0, "orphan: Delete completes");
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    qop_seen.delete();
    free_all_tags();

    // A Delete waits for the CONSUME of a command that the back end ran. Two
    // CONSUMEs of SQ 5 fill the operation queue, so the Delete's DELETE SQ
    // passes the Flush's CONSUME, which tnv_qctx then holds back.
    run_admin(admin_sqe(OpcCreateIoSq, 16'h5F, {16'd15, 16'd1}, {16'd1, 13'h0, 2'b10, 1'b1}), 13);
    if (ctl_seen.size() == 1) qres_pulse(QopCreateSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    be_seen.delete();
    @(negedge clk);
    qop_ready = 1'b0;
    qop_seen.delete();
    fetch_result(5, 0, 1, 1);
    send_sqe(5, 0, io_sqe(OpcFlush, 16'hE1, 32'd1, 64'd0, 16'd0));
    fetch_result(5, 1, 1, 0);
    send_sqe(5, 1, io_sqe(OpcFlush, 16'hE2, 32'd1, 64'd0, 16'd0));
    fetch_result(1, 0, 1, 0);
    send_sqe(1, 0, io_sqe(OpcFlush, 16'hE3, 32'd1, 64'd0, 16'd0));
    idle(10);
    check(be_seen.size() == 3, "held CONSUME: Flushes sent to the back end");
    run_admin(admin_sqe(OpcDeleteIoSq, 16'h60, {16'd0, 16'd1}, 32'h0), 14);
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      qop_ready = 1'b1;
      @(negedge clk);
      qop_ready = 1'b0;
      idle(2);
    end
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq && consumed_of(1) == 0,
          "held CONSUME: DELETE SQ ahead of the Flush's CONSUME");
    // Fetched and neither consumed nor written: two in the count
    if (ctl_seen.size() == 1) begin
      @(negedge clk);
      qres_valid = 1'b1;
      qres = '0;
      qres.src = QsrcCmd;
      qres.op = QopDeleteSq;
      qres.err = QerrInUse;
      qres.sq = QidW'(1);
      qres.count = QcntW'(2);
      qres.tag = ctl_seen[0].tag;
      @(negedge clk);
      qres_valid = 1'b0;
    end
    ctl_seen.delete();
    idle(12);
    check(kill_seen.size() == 1 && kill_seen[0].kind == KillSqDelete, "held CONSUME: search asked");
    // The Flush's entry is written while its CONSUME still waits
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCpl;
    qres.op = QopPost;
    qres.sq = QidW'(1);
    qres.count = QcntW'(1);
    @(negedge clk);
    qres_valid = 1'b0;
    idle(20);
    check(ctl_seen.size() == 0 && cpl_seen.size() == 0 && consumed_of(1) == 0,
          "held CONSUME: Delete went on before the CONSUME was taken");
    @(negedge clk);
    qop_ready = 1'b1;
    idle(6);
    check(consumed_of(1) == 1, "held CONSUME: CONSUME taken");
    check(ctl_seen.size() == 0 && cpl_seen.size() == 0,
          "held CONSUME: Delete went on before the CONSUME's result");
    @(negedge clk);
    qres_valid = 1'b1;
    qres = '0;
    qres.src = QsrcCmd;
    qres.op = QopConsume;
    qres.sq = QidW'(1);
    qres.count = '0;
    @(negedge clk);
    qres_valid = 1'b0;
    idle(12);
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq, "held CONSUME: DELETE SQ again");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0, "held CONSUME: Delete completes");
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    qop_seen.delete();
    be_seen.delete();
    free_all_tags();

    // A Delete that waits behind an Abort's search has not marked its SQ yet. A Flush of that SQ
    // decoded meanwhile waits in the last stage, never reaches the back end, and completes here
    // with Command Aborted due to SQ Deletion once the Delete is checked.
    run_admin(admin_sqe(OpcCreateIoSq, 16'h6B, {16'd15, 16'd1}, {16'd1, 13'h0, 2'b10, 1'b1}), 15);
    if (ctl_seen.size() == 1) qres_pulse(QopCreateSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    qop_seen.delete();
    be_seen.delete();
    kill_hit = 1'b0;
    kill_hold = 1'b1;
    run_admin(admin_sqe(OpcAbort, 16'h6C, {16'h4321, 16'd1}, 32'h0), 16);
    run_admin(admin_sqe(OpcDeleteIoSq, 16'h6D, {16'd0, 16'd1}, 32'h0), 17);
    check(ctl_seen.size() == 0, "unchecked Delete: checked behind the Abort");
    fetch_result(1, 0, 1, 0);
    send_sqe(1, 0, io_sqe(OpcFlush, 16'hE5, 32'd1, 64'd0, 16'd0));
    idle(30);
    check(be_seen.size() == 0 && cpl_seen.size() == 0,
          $sformatf("unchecked Delete: Flush left the last stage (%0d sent, %0d completed)", be_seen.size(),
                    cpl_seen.size()));
    kill_hold = 1'b0;
    idle(30);
    check(be_seen.size() == 0, "unchecked Delete: Flush sent to the back end");
    check(ctl_seen.size() == 1 && ctl_seen[0].op == QopDeleteSq && ctl_seen[0].sq == QidW'(1),
          "unchecked Delete: DELETE SQ");
    begin
      int aborted = 0;
      foreach (cpl_seen[i]) begin
        if (cpl_seen[i].status.sct == SctGeneric && cpl_seen[i].status.sc == ScAbortSqDeleted
            && cpl_seen[i].sq == QidW'(1) && cpl_seen[i].cid == 16'hE5) aborted++;
      end
      check(cpl_seen.size() == 2 && aborted == 1, $sformatf(
            "unchecked Delete: %0d completions, %0d of the Flush with 0/08", cpl_seen.size(), aborted));
    end
    check(consumed_of(1) == 1, "unchecked Delete: Flush's slot consumed");
    if (ctl_seen.size() == 1) qres_pulse(QopDeleteSq, QerrNone, 1, ctl_seen[0].tag);
    idle(6);
    check(cpl_seen.size() == 3 && cpl_seen[2].status == '0, "unchecked Delete: Delete completes");
    cpl_seen.delete();
    ctl_seen.delete();
    kill_seen.delete();
    qop_seen.delete();
    be_seen.delete();
    free_all_tags();

    // Admin: features
    run_admin(admin_sqe(OpcGetFeatures, 16'h61, {21'h0, 3'd0, FidNumQueues}, 32'h0), 8);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].dw0 == 32'h003F_003F,
          "get number of queues");
    cpl_seen.delete();
    run_admin(admin_sqe(OpcSetFeatures, 16'h62, {24'h0, FidNumQueues}, 32'h0001_0001), 9);
    expect_cpl("set number of queues after create", SctGeneric, ScCmdSeqError);
    run_admin(admin_sqe(OpcSetFeatures, 16'h63, {24'h0, FidArbitration}, 32'h0102_0303), 10);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].dw0 == '0,
          "set arbitration");
    check(
        arb_weights[0].ab == 3'd3 && arb_weights[0].lpw == 8'd3 && arb_weights[0].mpw == 8'd2
          && arb_weights[0].hpw == 8'd1,
        "arbitration weights");
    cpl_seen.delete();
    run_admin(admin_sqe(OpcGetFeatures, 16'h64, {21'h0, 3'd1, FidArbitration}, 32'h0), 11);
    check(cpl_seen.size() == 1 && cpl_seen[0].dw0 == 32'h0000_0007, "get arbitration default");
    cpl_seen.delete();
    run_admin(admin_sqe(OpcSetFeatures, 16'h65, {1'b1, 23'h0, FidIntCoalescing}, 32'h0), 12);
    expect_cpl("set saveable", SctCmdSpecific, ScFeatureNotSaveable);
    run_admin(admin_sqe(OpcAbort, 16'h66, 32'h0, 32'h0), 13);
    idle(10);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].dw0 == 32'h1,
          "abort not aborted");
    check(kill_seen.size() == 1 && kill_seen[0].kind == KillAbort && kill_seen[0].sq == '0
            && kill_seen[0].cid == '0, "abort: admin SQ searched");
    cpl_seen.delete();
    kill_seen.delete();

    // Abort of a command that was found, held until the search answers
    kill_hit = 1'b1;
    kill_hold = 1'b1;
    run_admin(admin_sqe(OpcAbort, 16'h69, {16'h1234, 16'd1}, 32'h0), 13);
    check(
        kill_seen.size() == 1 && kill_seen[0].kind == KillAbort && kill_seen[0].sq == QidW'(1)
          && kill_seen[0].cid == 16'h1234 && kill_seen[0].fn == '0,
        "abort: request for SQ 1");
    idle(20);
    check(cpl_seen.size() == 0, "abort: completed before the search answered");
    kill_hold = 1'b0;
    idle(10);
    check(cpl_seen.size() == 1 && cpl_seen[0].status == '0 && cpl_seen[0].dw0 == 32'h0,
          "abort: DW0 bit 0 clear when found");
    cpl_seen.delete();
    kill_seen.delete();
    kill_hit = 1'b0;

    // An SQID past the function's queues is not searched for
    run_admin(admin_sqe(OpcAbort, 16'h6A, {16'h1, 16'd65}, 32'h0), 13);
    idle(10);
    check(kill_seen.size() == 0, "abort: search for a queue that cannot exist");
    check(cpl_seen.size() == 1 && cpl_seen[0].dw0 == 32'h1, "abort: unknown SQ not aborted");
    cpl_seen.delete();
    run_admin(admin_sqe(8'h06, 16'h67, 32'h1, 32'h0), 14);
    check(be_seen.size() == 1 && be_seen[0].admin && be_seen[0].xfer && cpl_seen.size() == 0,
          "identify to firmware");
    be_seen.delete();
    sqe = admin_sqe(8'h06, 16'h68, 32'h1, 32'h0);
    sqe.fuse = FuseFirst;
    run_admin(sqe, 15);
    expect_cpl("admin fuse", SctGeneric, ScInvalidField);

    // AERs and events
    for (int k = 0; k < 4; k++) begin
      run_admin(admin_sqe(OpcAsyncEventReq, 16'h70 + 16'(k), 32'h0, 32'h0), 16 + k);
    end
    check(cpl_seen.size() == 0, "aer: completed early");
    check(ctl_seen.size() == 4 && ctl_seen[0].op == tnv_qop_e'(4'hC) && ctl_seen[0].sq == '0,
          "aer: reservations returned");
    ctl_seen.delete();
    run_admin(admin_sqe(OpcAsyncEventReq, 16'h74, 32'h0, 32'h0), 20);
    check(
        cpl_seen.size() == 1 && !cpl_seen[0].has_tag && cpl_seen[0].cid == 16'h74
          && cpl_seen[0].status.sc == ScAerLimitExceeded
          && cpl_seen[0].status.sct == SctCmdSpecific,
        "aer: limit");
    cpl_seen.delete();
    @(negedge clk);
    reg_event_valid = 1'b1;
    reg_event = '{fn: '0, event_type: AerTypeError, event_info: 8'h01, log_page: 8'h01, unmask: 1'b0};
    @(negedge clk);
    reg_event_valid = 1'b0;
    idle(6);
    check(
        cpl_seen.size() == 1 && !cpl_seen[0].has_tag && cpl_seen[0].reserve
          && cpl_seen[0].cid == 16'h70 && cpl_seen[0].sq == '0 && cpl_seen[0].dw0 == 32'h0001_0100,
        "event: completes the oldest AER");
    check(ack_seen.size() == 0, "event: acknowledged before its entry write was answered");
    idle(RspDelay + 6);
    check(ack_seen.size() == 1 && ack_seen[0] == 32'h0001_0100, "event: acknowledged to firmware");
    ack_seen.delete();
    cpl_seen.delete();
    @(negedge clk);
    reg_event_valid = 1'b1;
    @(negedge clk);
    reg_event_valid = 1'b0;
    idle(6);
    check(cpl_seen.size() == 0, "event: masked type dropped");
    @(negedge clk);
    lane_drop = 1'b1;
    fw_event_valid = 1'b1;
    fw_event = '{fn: '0, event_type: AerTypeNotice, event_info: 8'h02, log_page: 8'h04, unmask: 1'b0};
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].cid == 16'h71 && cpl_seen[0].dw0 == 32'h0004_0202,
          "event: firmware notice");
    idle(RspDelay + 6);
    check(ack_seen.size() == 0, "event: acknowledged although its entry was never written");
    lane_drop = 1'b0;
    cpl_seen.delete();

    // A failed write releases the function, and its next event completes
    @(negedge clk);
    fw_event_valid = 1'b1;
    fw_event = '{fn: '0, event_type: AerTypeSmart, event_info: 8'h00, log_page: 8'h02, unmask: 1'b0};
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].cid == 16'h72
          && cpl_seen[0].dw0 == (32'h0002_0000 | 32'(AerTypeSmart)),
          "event: next completion after a failed write");
    idle(RspDelay + 6);
    check(ack_seen.size() == 1 && ack_seen[0] == (32'h0002_0000 | 32'(AerTypeSmart)),
          "event: acknowledged after a failed write before it");
    check(acks_early == 0, $sformatf("event: %0d EVENT_ACKs ahead of their answers", acks_early));
    check(acks_owed == 0, $sformatf("event: %0d written completions not acknowledged", acks_owed));
    ack_seen.delete();
    cpl_seen.delete();

    // The next event completion waits for the EVENT_ACK of the one before to
    // leave on be_req, however long the back end holds it
    for (int k = 0; k < 3; k++) begin
      run_admin(admin_sqe(OpcAsyncEventReq, 16'h75 + 16'(k), 32'h0, 32'h0), 21 + k);
    end
    ctl_seen.delete();
    acks_sent = 0;
    @(negedge clk);
    ack_hold = 1'b1;
    fw_event_valid = 1'b1;
    fw_event = '{fn: '0, event_type: AerTypeIoCmdSet, event_info: 8'h05, log_page: 8'h81, unmask: 1'b0};
    @(negedge clk);
    fw_event = '{fn: '0, event_type: AerTypeVendor, event_info: 8'h06, log_page: 8'hC0, unmask: 1'b0};
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(RspDelay + 60);
    check(cpl_seen.size() == 1 && cpl_seen[0].cid == 16'h73 && cpl_seen[0].dw0 == 32'h0081_0506,
          "ack order: first completion");
    check(ack_seen.size() == 1 && acks_sent == 0, $sformatf(
          "ack order: %0d EVENT_ACKs taken and %0d sent while be_req is held", ack_seen.size(),
          acks_sent));
    @(negedge clk);
    ack_hold = 1'b0;
    idle(RspDelay + 20);
    check(cpl_seen.size() == 2 && cpl_seen[1].cid == 16'h75 && cpl_seen[1].dw0 == 32'h00C0_0607,
          "ack order: second completion after the first EVENT_ACK left");
    check(ack_seen.size() == 2 && ack_seen[1] == 32'h00C0_0607 && acks_sent == 2, $sformatf(
          "ack order: %0d EVENT_ACKs taken and %0d sent", ack_seen.size(), acks_sent));
    check(aer_ahead == 0, $sformatf(
          "ack order: %0d event completions ahead of the EVENT_ACK before", aer_ahead));
    ack_seen.delete();
    cpl_seen.delete();

    // A failed entry write releases the mask of its type, so the event raised
    // again completes the next AER
    @(negedge clk);
    lane_drop = 1'b1;
    fw_event_valid = 1'b1;
    fw_event = '{fn: '0, event_type: 3'd5, event_info: 8'h07, log_page: 8'hC1, unmask: 1'b0};
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(6);
    check(cpl_seen.size() == 1 && cpl_seen[0].cid == 16'h76 && cpl_seen[0].dw0 == 32'h00C1_0705,
          "failed mask: first completion");
    idle(RspDelay + 6);
    @(negedge clk);
    lane_drop = 1'b0;
    fw_event_valid = 1'b1;
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(RspDelay + 20);
    check(cpl_seen.size() == 2 && cpl_seen[1].cid == 16'h77 && cpl_seen[1].dw0 == 32'h00C1_0705,
          "failed mask: event raised again after a failed write is dropped");
    check(ack_seen.size() == 1 && ack_seen[0] == 32'h00C1_0705,
          "failed mask: EVENT_ACK of the written completion only");
    check(acks_early == 0 && acks_owed == 0 && aer_ahead == 0, $sformatf(
          "failed mask: %0d early, %0d owed EVENT_ACKs, %0d completions ahead", acks_early,
          acks_owed, aer_ahead));
    ack_seen.delete();
    cpl_seen.delete();

    @(negedge clk);
    ctrl_reset = 1'b1;
    @(negedge clk);
    ctrl_reset = 1'b0;
    fw_event_valid = 1'b1;
    fw_event = '{fn: '0, event_type: AerTypeSmart, event_info: 8'h00, log_page: 8'h02, unmask: 1'b0};
    @(negedge clk);
    fw_event_valid = 1'b0;
    idle(6);
    check(cpl_seen.size() == 0, "event: AERs dropped at controller reset");

    // A stopped function's SQEs are dropped with their credits, and its busy level follows the
    // fetch table
    free_all_tags();
    idle(4);
    check(cmd_fn_busy == '0, "stop: busy with nothing held");
    be_seen.delete();
    cpl_seen.delete();
    refetch_seen.delete();
    credits = 0;
    fetched = 0;
    fetch_result(2, 0, 2, 3);
    idle(2);
    check(cmd_fn_busy == 1'b1, "stop: not busy with a fetch open");
    @(negedge clk);
    fn_stop = 1'b1;
    send_sqe(2, 0, io_sqe(OpcRead, 16'hC1, 32'd1, 64'd0, 16'd0));
    send_beat(2, 1, io_sqe(OpcRead, 16'hC2, 32'd1, 64'd0, 16'd0), 1'b1);
    idle(12);
    check(be_seen.size() == 0 && cpl_seen.size() == 0, "stop: command or completion sent");
    check(refetch_seen.size() == 0, "stop: gated read sent again");
    check(credits == 2, $sformatf("stop: %0d credits of 2 returned", credits));
    check(tagtab_seen.size() == 0, "stop: tag given");
    check(cmd_fn_busy == '0, "stop: busy after the fetch was dropped");
    @(negedge clk);
    fn_stop = 1'b0;
    qop_seen.delete();

    // Credits: every fetched SQE that took no tag or whose tag came back
    free_all_tags();
    idle(10);
    check(credits == fetched, $sformatf("credits %0d for %0d SQEs", credits, fetched));

    // A function tnv_dptr cannot take from holds its own granted transfers back and
    // not the others'. Function 7's come out in grant order once its level rises.
    begin
      int grants[$] = '{10, 20, 11, 30, 12, 21, 31};
      int others = 0;
      int other_sum = 0;
      int mine[$];
      foreach (grants[k]) ent_command(grants[k], ent_fn_of(grants[k]));
      ent_fn_room[7] = 1'b0;
      ent_grant_tags(grants);
      idle(30);
      foreach (ent_xfer_seen[k]) begin
        automatic int t = int'(ent_xfer_seen[k].tag);
        check(ent_xfer_seen[k].dptr1 == 64'h1000_0000 + 64'(t) && ent_xfer_seen[k].buf_addr ==
              40'h40_0000 + 40'(t * 4096) && int'(ent_xfer_seen[k].fn) == ent_fn_of(t),
              $sformatf("functions: record of tag %0d", t));
        check(ent_fn_of(t) != 7, $sformatf("functions: tag %0d of function 7 passed its level", t));
        others++;
        other_sum += t;
      end
      check(others == 4 && other_sum == 20 + 21 + 30 + 31, $sformatf(
            "functions: transfers%s while function 7 had no room, expected 20 21 30 31",
            ent_tags_seen()));
      ent_xfer_seen.delete();
      @(negedge clk);
      ent_fn_room[7] = 1'b1;
      idle(30);
      foreach (ent_xfer_seen[k]) mine.push_back(int'(ent_xfer_seen[k].tag));
      check(mine.size() == 3 && mine[0] == 10 && mine[1] == 11 && mine[2] == 12, $sformatf(
            "functions: transfers%s once function 7 had room, expected 10 11 12", ent_tags_seen()));
      ent_xfer_seen.delete();

      // With the channel stopped, four transfers of a function wait on it and
      // its fifth is not picked
      @(negedge clk);
      ent_xfer_ready = 1'b0;
      for (int t = 20; t < 25; t++) ent_command(t, 15);
      ent_grant_tags('{20, 21, 22, 23, 24});
      idle(30);
      @(negedge clk);
      check(u_ent_grant.xfer_count == 4 && !u_ent_grant.p_valid_q && !u_ent_grant.q_valid_q,
            $sformatf("functions: %0d transfers on the stopped channel, picked %0d, reading %0d",
                      u_ent_grant.xfer_count, u_ent_grant.p_valid_q, u_ent_grant.q_valid_q));
      ent_xfer_ready = 1'b1;
      idle(30);
      check(ent_xfer_seen.size() == 5, $sformatf(
            "functions: %0d of 5 transfers after the channel opened", ent_xfer_seen.size()));
      ent_xfer_seen.delete();

      // An admin transfer granted behind five I/O transfers of its function
      // waits for at most one of them
      for (int t = 10; t < 15; t++) ent_command(t, 7);
      ent_command(15, 7, 1'b1);
      @(negedge clk);
      ent_fn_room[7] = 1'b0;
      ent_grant_tags('{10, 11, 12, 13, 14, 15});
      idle(10);
      @(negedge clk);
      ent_fn_room[7] = 1'b1;
      idle(40);
      check(ent_xfer_seen.size() == 6 && (ent_xfer_seen[0].tag == TagW'(15) || ent_xfer_seen[1].tag == TagW'(15)),
            $sformatf("functions: admin tag 15 not among the first two transfers of%s", ent_tags_seen()));
      ent_xfer_seen.delete();
    end

    $display("tb_cmd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cmd: failures");
    $finish;
  end

endmodule
