// Enterprise testbench of the admin executor: parked Deletes of one function
// beside the admin commands of others
module tb_cmd;
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int NumFnUsed = 4;
  localparam int QPerFn = 16;
  localparam int Watchdog = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  always #5 clk = !clk;

  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  tnv_be_fn_t fn_map[Cfg.num_fn];
  logic cmd_valid;
  logic cmd_ready;
  tnv_cmd_admin_t cmd;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic cpl_valid;
  logic cpl_ready;
  tnv_cpl_req_t cpl_req;
  tnv_arb_weights_t arb_weights[Cfg.num_fn];
  logic [Cfg.num_q-1:0] cq_small;
  logic [Cfg.num_q-1:0] sq_deleting;
  logic [Cfg.num_fn-1:0] delete_unchecked;
  logic kill_req_valid;
  logic kill_req_ready;
  tnv_kill_req_t kill_req;
  logic kill_rsp_valid;
  tnv_kill_rsp_t kill_rsp;
  logic [Cfg.num_fn-1:0] fn_busy;
  logic [15:0] coalesce[Cfg.num_fn];
  logic [Cfg.num_vec-1:0] vec_cd;

  // Functions 0 to 3 own 16 I/O queues and 16 vectors each, until a test
  // moves function 2 as an FN_CONFIG would
  logic [Cfg.num_fn-1:0] fn_rdy = '1;
  tnv_be_fn_t map_set[Cfg.num_fn];

  initial begin
    for (int f = 0; f < Cfg.num_fn; f++) begin
      map_set[f] = '0;
      if (f < NumFnUsed) begin
        map_set[f].io_q_base = QidW'(f * QPerFn);
        map_set[f].io_q_count = QidW'(QPerFn);
        map_set[f].vec_base = VecW'(f * QPerFn);
        map_set[f].vec_count = VecW'(QPerFn);
        map_set[f].tag_quota = (TagW + 1)'(64);
        map_set[f].valid = 1'b1;
      end
    end
  end

  for (genvar f = 0; f < Cfg.num_fn; f++) begin : g_map
    always_comb begin
      fn_map[f] = map_set[f];
      fn_ctl[f] = '0;
      if (f < NumFnUsed) begin
        fn_ctl[f] = '{en: 1'b1, rdy: fn_rdy[f], ams: '0, iosqes: 4'd6, iocqes: 4'd4, shn: '0};
      end
    end
  end

  tnv_cmd_admin #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_map(fn_map),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd(cmd),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_req(cpl_req),
      .arb_weights(arb_weights),
      .cq_small(cq_small),
      .sq_deleting(sq_deleting),
      .delete_unchecked(delete_unchecked),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .fn_busy(fn_busy),
      .coalesce_out(coalesce),
      .vec_cd_out(vec_cd)
  );

  int checks_failed = 0;
  int tests_passed = 0;
  int tests_failed = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      checks_failed++;
      $error("tb_cmd: %s", what);
    end
  endfunction

  task automatic finish_test(input string name, input int failed_before);
    if (checks_failed == failed_before) begin
      tests_passed++;
      $display("tb_cmd: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_cmd: FAIL %s", name);
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) $fatal(1, "tb_cmd: watchdog expired after %0d cycles", Watchdog);
  end

  function automatic int global_q(input int f, input int qid);
    return Cfg.num_fn + f * QPerFn + qid - 1;
  endfunction

  // Queue context stand-in: an SQ with commands in flight answers DELETE SQ
  // with QerrInUse until its last POST, which the test sends
  bit sq_busy[int];
  tnv_qres_t res_q[$];
  tnv_qop_t ops_seen[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qres_valid <= 1'b0;
      qres <= '0;
      qop_ready <= 1'b0;
    end else begin
      qop_ready <= $urandom_range(3) != 0;
      if (qop_valid && qop_ready) begin
        tnv_qres_t r;
        ops_seen.push_back(qop);
        r = '0;
        r.src = QsrcCmd;
        r.op = qop.op;
        r.sq = qop.sq;
        r.cq = qop.cq;
        r.fn = qop.fn;
        r.tag = qop.tag;
        if (qop.op == QopDeleteSq && sq_busy.exists(int'(qop.sq)) && sq_busy[int'(qop.sq)]) begin
          r.err = QerrInUse;
        end
        res_q.push_back(r);
      end
      if (res_q.size() > 0 && $urandom_range(1) == 1) begin
        qres_valid <= 1'b1;
        qres <= res_q.pop_front();
      end else begin
        qres_valid <= 1'b0;
        qres <= '0;
      end
    end
  end

  task automatic last_post(input int sq);
    tnv_qres_t r;
    sq_busy[sq] = 1'b0;
    r = '0;
    r.src = QsrcCpl;
    r.op = QopPost;
    r.sq = QidW'(sq);
    r.count = '0;
    res_q.push_back(r);
  endtask

  // Search stand-in, never a hit
  tnv_kill_req_t kills_seen[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_req_ready <= 1'b0;
      kill_rsp_valid <= 1'b0;
      kill_rsp <= '0;
    end else begin
      kill_rsp_valid <= 1'b0;
      kill_req_ready <= 1'b1;
      if (kill_req_valid && kill_req_ready) begin
        kills_seen.push_back(kill_req);
        kill_rsp_valid <= 1'b1;
        kill_rsp <= '{kind: kill_req.kind, hit: 1'b0};
        kill_req_ready <= 1'b0;
      end
    end
  end

  // Completions by tag
  tnv_cpl_req_t cpl_by_tag[int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else begin
      cpl_ready <= $urandom_range(3) != 0;
      if (cpl_valid && cpl_ready) begin
        check(!cpl_by_tag.exists(int'(cpl_req.tag)), $sformatf(
              "tag %0d completed twice", cpl_req.tag));
        cpl_by_tag[int'(cpl_req.tag)] = cpl_req;
      end
    end
  end

  // Command input
  tnv_cmd_admin_t cmd_q[$];
  int next_tag = 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd <= '0;
    end else begin
      if (cmd_valid && cmd_ready) void'(cmd_q.pop_front());
      if (!cmd_valid || cmd_ready) begin
        cmd_valid <= cmd_q.size() > 0;
        if (cmd_q.size() > 0) cmd <= cmd_q[0];
      end
    end
  end

  function automatic int send(input int f, input logic [7:0] opc, input logic [31:0] cdw10,
                              input logic [31:0] cdw11);
    int t;
    t = next_tag;
    next_tag++;
    cmd_q.push_back('{tag: TagW'(t), fn: FnW'(f), opc: opc, cdw10: cdw10, cdw11: cdw11,
                    dptr1: 64'h4000_0000});
    return t;
  endfunction

  function automatic bit done(input int t);
    return cpl_by_tag.exists(t);
  endfunction

  task automatic wait_done(input int t, input int limit, input string what);
    int n;
    n = 0;
    while (!done(
        t
    ) && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(done(t), $sformatf("%s: no completion within %0d cycles", what, limit));
  endtask

  function automatic bit ok_status(input int t);
    return done(t) && cpl_by_tag[t].status == '0;
  endfunction

  function automatic bit has_status(input int t, input logic [2:0] sct, input logic [7:0] sc);
    return done(t) && cpl_by_tag[t].status.sct == sct && cpl_by_tag[t].status.sc == sc;
  endfunction

  // Function 2's entry after a move
  function automatic tnv_be_fn_t moved_entry(input int q_base, input int q_count, input int v_base,
                                             input int v_count);
    tnv_be_fn_t entry;
    entry = map_set[2];
    entry.io_q_base = QidW'(q_base);
    entry.io_q_count = QidW'(q_count);
    entry.vec_base = VecW'(v_base);
    entry.vec_count = VecW'(v_count);
    return entry;
  endfunction

  // One admin command of function 2 to an idle executor, with function 2's
  // entry changed at a negative edge. With shift 0 the DUT first samples the
  // new entry a cycle before it takes the command, with 1 in the same cycle
  // and with 2 a cycle after, the earliest that the command can be checked.
  task automatic send_beside_move(input int shift, input tnv_be_fn_t entry, input logic [7:0] opc,
                                  input logic [31:0] cdw10, input logic [31:0] cdw11,
                                  output int t);
    repeat (20) @(posedge clk);
    @(negedge clk);
    check(cmd_q.size() == 0 && !cmd_valid, "executor idle before the move");
    t = send(2, opc, cdw10, cdw11);
    repeat (shift) @(negedge clk);
    map_set[2] = entry;
  endtask

  function automatic tnv_qop_t op_of(input int t);
    tnv_qop_t found;
    found = '0;
    foreach (ops_seen[i]) if (int'(ops_seen[i].tag) == t) found = ops_seen[i];
    return found;
  endfunction

  initial begin
    int fails_at_start;
    int t;
    int parked[int];
    int busy_sqs;

    ctrl_reset = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Function 0 creates CQ 1 and SQs 1 to 12 on it, function 1 CQ 1 and SQ 1
    fails_at_start = checks_failed;
    for (int f = 0; f < 2; f++) begin
      t = send(f, OpcCreateIoCq, {16'd15, 16'd1}, 32'h1);
      wait_done(t, 200, "create CQ");
      check(ok_status(t), $sformatf("function %0d: CQ 1 created", f));
      for (int q = 1; q <= ((f == 0) ? 12 : 1); q++) begin
        t = send(f, OpcCreateIoSq, {16'd15, 16'(q)}, {16'd1, 13'h0, 2'b10, 1'b1});
        wait_done(t, 200, "create SQ");
        check(ok_status(t), $sformatf("function %0d: SQ %0d created", f, q));
      end
    end
    finish_test("create", fails_at_start);

    // Twelve Deletes of function 0 wait for their SQs to drain, more than the
    // executor ever held before, and function 1's commands pass them
    fails_at_start = checks_failed;
    for (int q = 1; q <= 12; q++) sq_busy[global_q(0, q)] = 1'b1;
    for (int q = 1; q <= 12; q++) parked[q] = send(0, OpcDeleteIoSq, {16'd0, 16'(q)}, 32'h0);
    t = send(1, OpcGetFeatures, {21'h0, 3'd0, 8'h01}, 32'h0);
    wait_done(t, 2000, "function 1 Get Features behind twelve parked Deletes");
    check(ok_status(t), "function 1 Get Features succeeds");
    t = send(1, OpcDeleteIoSq, {16'd0, 16'd1}, 32'h0);
    wait_done(t, 2000, "function 1 Delete behind twelve parked Deletes");
    check(ok_status(t), "function 1 Delete of an idle SQ succeeds at once");
    for (int q = 1; q <= 12; q++) begin
      check(!done(parked[q]), $sformatf("Delete of SQ %0d waits for its drain", q));
      check(sq_deleting[global_q(0, q)], $sformatf("SQ %0d marked deleting", q));
    end
    check(kills_seen.size() == 12, $sformatf("%0d deletion searches", kills_seen.size()));
    check(fn_busy[0] && !fn_busy[1], "only function 0 busy");
    finish_test("deletes_apart", fails_at_start);

    // A second Delete of an SQ that is being deleted fails at once
    fails_at_start = checks_failed;
    t = send(0, OpcDeleteIoSq, {16'd0, 16'd3}, 32'h0);
    wait_done(t, 500, "second Delete of a deleting SQ");
    check(has_status(t, SctCmdSpecific, ScInvalidQueueId),
          "second Delete: Invalid Queue Identifier");
    finish_test("delete_twice", fails_at_start);

    // The last POST of one SQ completes its Delete only
    fails_at_start = checks_failed;
    last_post(global_q(0, 5));
    wait_done(parked[5], 500, "Delete of SQ 5 after its last POST");
    check(ok_status(parked[5]), "Delete of SQ 5 succeeds");
    check(!sq_deleting[global_q(0, 5)], "SQ 5 no longer marked");
    repeat (50) @(posedge clk);
    for (int q = 1; q <= 12; q++) begin
      if (q != 5) check(!done(parked[q]), $sformatf("Delete of SQ %0d still waits", q));
    end
    finish_test("delete_drained", fails_at_start);

    // A reset of function 0 completes every parked Delete as aborted
    fails_at_start = checks_failed;
    @(posedge clk);
    ctrl_reset[0] <= 1'b1;
    @(posedge clk);
    ctrl_reset[0] <= 1'b0;
    for (int q = 1; q <= 12; q++) begin
      if (q != 5) begin
        wait_done(parked[q], 500, $sformatf("Delete of SQ %0d after the reset", q));
        check(has_status(parked[q], SctGeneric, ScAbortRequested), $sformatf(
              "Delete of SQ %0d aborted by the reset", q));
      end
    end
    repeat (5) @(posedge clk);
    check(!fn_busy[0], "function 0 idle after its parked Deletes end");
    finish_test("reset_ends_parked", fails_at_start);

    // Until the function is ready again, a Delete that finds commands in
    // flight ends as aborted at once, since the sweep has passed its SQ
    fails_at_start = checks_failed;
    t = send(0, OpcDeleteIoSq, {16'd0, 16'd7}, 32'h0);
    wait_done(t, 500, "Delete of SQ 7 after the reset");
    check(has_status(t, SctGeneric, ScAbortRequested), "Delete of SQ 7 aborted by the reset");
    @(posedge clk);
    fn_rdy[0] <= 1'b0;
    repeat (3) @(posedge clk);
    fn_rdy[0] <= 1'b1;
    repeat (3) @(posedge clk);
    t = send(0, OpcDeleteIoSq, {16'd0, 16'd8}, 32'h0);
    repeat (300) @(posedge clk);
    check(!done(t), "Delete of SQ 8 waits once the function is ready again");
    last_post(global_q(0, 8));
    wait_done(t, 500, "Delete of SQ 8 after its last POST");
    check(ok_status(t), "Delete of SQ 8 succeeds");
    finish_test("delete_after_reset", fails_at_start);

    // Function 2 moves between two ranges as FN_CONFIG would move it. Every
    // command taken near the move is checked against the new ranges: the
    // queue count of Number of Queues, the queue id check and the global
    // queue and vector numbers of Create I/O CQ.
    fails_at_start = checks_failed;
    for (int shift = 0; shift < 3; shift++) begin
      tnv_be_fn_t wide;
      tnv_be_fn_t narrow;
      int wide_cq;
      tnv_qop_t op;
      wide = moved_entry(200, 12, 300, 12);
      narrow = moved_entry(240, 4, 340, 4);
      wide_cq = 12 - shift;
      map_set[2] = wide;

      send_beside_move(shift, narrow, OpcGetFeatures, {24'h0, FidNumQueues}, 32'h0, t);
      wait_done(t, 200, "Number of Queues beside a move");
      check(ok_status(t) && cpl_by_tag[t].dw0 == {16'd3, 16'd3}, $sformatf(
            "shift %0d: Number of Queues gives 4 queues, dw0 %h", shift, cpl_by_tag[t].dw0));

      send_beside_move(shift, wide, OpcCreateIoCq, {16'd15, 16'(wide_cq)},
                       {16'(wide_cq - 1), 14'h0, 1'b1, 1'b1}, t);
      wait_done(t, 200, "Create I/O CQ beside a move");
      op = op_of(t);
      check(ok_status(t), $sformatf("shift %0d: Create I/O CQ %0d succeeds", shift, wide_cq));
      check(op.op == QopCreateCq && int'(op.cq) == Cfg.num_fn + 200 + wide_cq - 1, $sformatf(
            "shift %0d: CQ %0d is global queue %0d, not %0d", shift, wide_cq,
            Cfg.num_fn + 200 + wide_cq - 1, op.cq));
      check(int'(op.vec) == 300 + wide_cq - 1, $sformatf(
            "shift %0d: vector %0d is global vector %0d, not %0d", shift, wide_cq - 1,
            300 + wide_cq - 1, op.vec));

      send_beside_move(shift, narrow, OpcCreateIoCq, {16'd15, 16'd5}, 32'h1, t);
      wait_done(t, 200, "Create I/O CQ past the new count beside a move");
      check(has_status(t, SctCmdSpecific, ScInvalidQueueId), $sformatf(
            "shift %0d: CQ 5 of 4 is an Invalid Queue Identifier", shift));
    end
    finish_test("range_after_config", fails_at_start);

    $display("tb_cmd: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_cmd: failures");
    $finish;
  end

endmodule
