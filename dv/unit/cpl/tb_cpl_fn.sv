// Enterprise testbench of tnv_cpl: reserve lanes of several functions
module tb_cpl;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int NumFnUsed = 8;
  localparam int QPerFn = 4;
  localparam int CqSize = 8;
  localparam int ResultLatency = 4;
  localparam int WatchdogCycles = 100000;
  localparam logic [63:0] CqBase = 64'h0000_0001_0000_0000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always #5 clk = !clk;

  // Ports
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  logic [Cfg.num_fn-1:0] fn_stop;
  logic [Cfg.num_fn-1:0] cpl_fn_busy;
  logic [Cfg.num_fn-1:0] lane_done;
  logic [Cfg.num_fn-1:0] aer_done;
  logic [Cfg.num_fn-1:0] aer_written;
  tnv_be_fn_t fn_map[Cfg.num_fn];
  tnv_fn_pkg::tnv_vec_owner_t vec_owner[Cfg.num_vec];
  logic cmd_cpl_valid;
  logic cmd_cpl_ready;
  tnv_cpl_req_t cmd_cpl;
  logic be_cpl_valid;
  logic be_cpl_ready;
  tnv_cpl_req_t be_cpl;
  logic tagtab_valid;
  tnv_tagtab_t tagtab;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic hwr_valid;
  logic hwr_ready = 1'b0;
  tnv_hwr_req_t hwr_req;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;
  logic mmio_ready;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic cfs_set_valid;
  logic [FnW-1:0] cfs_set_fn;
  logic [15:0] coalesce[Cfg.num_fn];

  assign coalesce = '{default: '0};

  // Functions 0 to 7 each own four I/O queues and four vectors
  for (genvar f = 0; f < Cfg.num_fn; f++) begin : g_map
    always_comb begin
      fn_map[f] = '0;
      if (f < NumFnUsed) begin
        fn_map[f].io_q_base = QidW'(f * QPerFn);
        fn_map[f].io_q_count = QidW'(QPerFn);
        fn_map[f].vec_base = VecW'(f * QPerFn);
        fn_map[f].vec_count = VecW'(QPerFn);
        fn_map[f].tag_quota = (TagW + 1)'(64);
        fn_map[f].valid = 1'b1;
      end
    end
  end

  for (genvar v = 0; v < Cfg.num_vec; v++) begin : g_owner
    always_comb begin
      vec_owner[v] = '0;
      if (v < NumFnUsed * QPerFn) begin
        vec_owner[v].valid = 1'b1;
        vec_owner[v].first = (v % QPerFn) == 0;
        vec_owner[v].fn = FnW'(v / QPerFn);
      end
    end
  end

  tnv_cpl #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .seq_done_valid(1'b0),
      .seq_done('0),
      .cpl_fn_busy(cpl_fn_busy),
      .lane_done(lane_done),
      .aer_done(aer_done),
      .aer_written(aer_written),
      .fn_map(fn_map),
      .vec_owner(vec_owner),
      .cmd_cpl_valid(cmd_cpl_valid),
      .cmd_cpl_ready(cmd_cpl_ready),
      .cmd_cpl(cmd_cpl),
      .be_cpl_valid(be_cpl_valid),
      .be_cpl_ready(be_cpl_ready),
      .be_cpl(be_cpl),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .mmio_valid(1'b0),
      .mmio_ready(mmio_ready),
      .mmio_req('0),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .msix_ctl_valid(1'b0),
      .msix_ctl_fn('0),
      .msix_ctl('0),
      .coalesce(coalesce),
      .vec_cd('0),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn)
  );

  int checks_failed = 0;
  int tests_passed = 0;
  int tests_failed = 0;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_cpl: %s", what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_cpl: watchdog");
  end

  // Global queue numbers
  function automatic int admin_cq(input int f);
    return f;
  endfunction

  function automatic int io_cq(input int f, input int y);
    return Cfg.num_fn + f * QPerFn + y - 1;
  endfunction

  // Queue context model: every SQ posts to the CQ of the same number
  typedef struct {
    tnv_qres_t res;
    longint due;
  } result_t;

  result_t results[$];
  int cq_tail[int];
  int cq_used[int];
  int cq_reserved[int];
  int reserves_failed;

  function automatic int cq_credit(input int c);
    if (!cq_used.exists(c)) cq_used[c] = 0;
    if (!cq_reserved.exists(c)) cq_reserved[c] = 0;
    return CqSize - 1 - cq_used[c] - cq_reserved[c];
  endfunction

  function automatic tnv_qres_t apply_op(input tnv_qop_t op);
    tnv_qres_t r;
    int c;
    r = '0;
    r.src = QsrcCpl;
    r.op = op.op;
    r.sq = op.sq;
    r.tag = op.tag;
    r.fn = op.fn;
    c = int'(op.sq);
    r.cq = QidW'(c);
    if (op.op == QopReserve) begin
      if (cq_credit(c) == 0) begin
        r.err = QerrCqFull;
        reserves_failed++;
      end else begin
        cq_reserved[c]++;
      end
    end else if (op.op == QopPost) begin
      if (cq_credit(c) < 0 || cq_reserved[c] == 0) begin
        check(1'b0, $sformatf("POST on CQ %0d without a reservation", c));
      end else begin
        cq_reserved[c]--;
      end
      if (!cq_tail.exists(c)) cq_tail[c] = 0;
      r.addr  = CqBase + 64'(c) * 64'h1000 + 64'(cq_tail[c]) * 16;
      r.phase = 1'b1;
      r.sqhd  = '0;
      r.ien   = 1'b0;
      cq_used[c]++;
      cq_tail[c] = (cq_tail[c] + 1) % CqSize;
    end else begin
      check(1'b0, $sformatf("unexpected operation %s", op.op.name()));
    end
    r.cq_credit = QcntW'(cq_credit(c) < 0 ? 0 : cq_credit(c));
    return r;
  endfunction

  // A CQ head doorbell that hands back n entries
  task automatic release_cq(input int c, input int n);
    tnv_qres_t r;
    void'(cq_credit(c));
    cq_used[c] -= n;
    r = '0;
    r.src = QsrcRegs;
    r.op = QopCqDoorbell;
    r.cq = QidW'(c);
    r.cq_credit = QcntW'(cq_credit(c));
    results.push_back('{res: r, due: cycle + 1});
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_ready <= 1'b0;
      qres_valid <= 1'b0;
      qres <= '0;
    end else begin
      if (qop_valid && qop_ready)
        results.push_back('{res: apply_op(qop), due: cycle + ResultLatency});
      qop_ready <= $urandom_range(99) < 80;
      if (results.size() > 0 && results[0].due <= cycle) begin
        qres_valid <= 1'b1;
        qres <= results.pop_front().res;
      end else begin
        qres_valid <= 1'b0;
        qres <= '0;
      end
    end
  end

  // Entries written per CQ, and the AER completions seen per function
  int entries[int];
  int aer_entries[int];
  int done_pulses[int];
  int aer_acks[int];
  int tags_freed;

  // Every host write is answered without error, in order, a few cycles later
  tnv_hwr_rsp_t rsp_q[$];
  longint rsp_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwr_rsp_valid <= 1'b0;
      hwr_rsp <= '0;
    end else begin
      if (hwr_valid && hwr_ready) begin
        rsp_q.push_back('{msi: hwr_req.msi, fn: hwr_req.fn, err: 1'b0});
        rsp_due.push_back(cycle + 4 + $urandom_range(6));
      end
      if (rsp_q.size() > 0 && rsp_due[0] <= cycle) begin
        hwr_rsp_valid <= 1'b1;
        hwr_rsp <= rsp_q.pop_front();
        void'(rsp_due.pop_front());
      end else begin
        hwr_rsp_valid <= 1'b0;
      end
    end
  end

  // AER completions reported written, each checked against a written entry
  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < Cfg.num_fn; f++) begin
        if (aer_written[f]) begin
          if (!aer_acks.exists(f)) aer_acks[f] = 0;
          aer_acks[f]++;
          check(aer_done[f], $sformatf("AER of function %0d written without done", f));
          check(aer_acks[f] <= (aer_entries.exists(f) ? aer_entries[f] : 0), $sformatf(
                "AER of function %0d reported written before its entry", f));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) hwr_ready <= $urandom_range(99) < 80;
    if (rst_n && hwr_valid && hwr_ready && !hwr_req.msi) begin
      tnv_cqe_t e;
      int c;
      e = tnv_cqe_t'(hwr_req.data);
      c = int'((hwr_req.addr - CqBase) >> 12);
      if (!entries.exists(c)) entries[c] = 0;
      entries[c]++;
      if (e.cid[15:12] == 4'hA) begin
        check(c == int'(hwr_req.fn) && e.sqid == '0, $sformatf(
              "AER of function %0d on CQ %0d", hwr_req.fn, c));
        check(e.dw0 == 32'h0004_0000 + 32'(hwr_req.fn), "AER DW0");
        if (!aer_entries.exists(int'(hwr_req.fn))) aer_entries[int'(hwr_req.fn)] = 0;
        aer_entries[int'(hwr_req.fn)]++;
      end
    end
    if (rst_n && tag_free_valid) tags_freed++;
    if (rst_n) begin
      for (int f = 0; f < Cfg.num_fn; f++) begin
        if (lane_done[f]) begin
          if (!done_pulses.exists(f)) done_pulses[f] = 0;
          done_pulses[f]++;
        end
      end
    end
  end

  function automatic int count_of(input int m[int], input int k);
    return m.exists(k) ? m[k] : 0;
  endfunction

  // Requests on the command channel, shown once their tag table write is done
  tnv_cpl_req_t cmd_q[$];
  tnv_tagtab_t tt_q[$];
  int next_tag = 0;
  int next_cid = 16'h100;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_cpl_valid <= 1'b0;
      cmd_cpl <= '0;
      tagtab_valid <= 1'b0;
      tagtab <= '0;
    end else begin
      if (cmd_cpl_valid && cmd_cpl_ready) void'(cmd_q.pop_front());
      if (tt_q.size() > 0) begin
        tagtab_valid <= 1'b1;
        tagtab <= tt_q.pop_front();
      end else begin
        tagtab_valid <= 1'b0;
      end
      if (cmd_q.size() > 0 && tt_q.size() == 0 && !tagtab_valid) begin
        cmd_cpl_valid <= 1'b1;
        cmd_cpl <= cmd_q[0];
      end else if (!(cmd_cpl_valid && !cmd_cpl_ready)) begin
        cmd_cpl_valid <= 1'b0;
      end
    end
  end

  assign be_cpl_valid = 1'b0;
  assign be_cpl = '0;

  // A command completion of I/O queue y of function f; its CQ entry was
  // reserved at fetch
  task automatic complete_io(input int f, input int y);
    tnv_cpl_req_t r;
    int c;
    c = io_cq(f, y);
    while (cq_credit(c) == 0) @(posedge clk);
    cq_reserved[c]++;
    r = '0;
    r.has_tag = 1'b1;
    r.tag = TagW'(next_tag);
    r.fn = FnW'(f);
    tt_q.push_back('{tag: TagW'(next_tag), sq: QidW'(c), cid: CidW'(next_cid), fn: FnW'(f),
                     route: RouteBackEnd});
    cmd_q.push_back(r);
    next_tag = (next_tag + 1) % 256;
    next_cid++;
  endtask

  // An AER completion of function f, sent as tnv_cmd does: at most one per
  // function until it is done
  bit aer_out[int];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < Cfg.num_fn; f++) if (aer_done[f]) aer_out[f] = 1'b0;
    end
  end

  task automatic send_aer(input int f);
    tnv_cpl_req_t r;
    while (aer_out.exists(f) && aer_out[f]) @(posedge clk);
    aer_out[f] = 1'b1;
    r = '0;
    r.reserve = 1'b1;
    r.sq = QidW'(f);
    r.fn = FnW'(f);
    r.cid = 16'hA000 + CidW'(f);
    r.dw0 = 32'h0004_0000 + 32'(f);
    cmd_q.push_back(r);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (cmd_q.size() == 0 && !cmd_cpl_valid && !qop_valid && results.size() == 0 && !hwr_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic finish_test(input string name, input int failed_before);
    if (checks_failed == failed_before) begin
      tests_passed++;
      $display("tb_cpl: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_cpl: FAIL %s", name);
    end
  endtask

  // Waits up to n cycles for the command channel to drain
  task automatic drain_within(input int n, input string what);
    int waited;
    waited = 0;
    while ((cmd_q.size() != 0 || cmd_cpl_valid) && waited < n) begin
      @(posedge clk);
      waited++;
    end
    check(cmd_q.size() == 0 && !cmd_cpl_valid, what);
  endtask

  initial begin
    int fails_at_start;
    int n;

    ctrl_reset = '0;
    fn_stop = '0;
    reserves_failed = 0;
    tags_freed = 0;
    for (int f = 0; f < Cfg.num_fn; f++) begin
      fn_ctl[f] = '0;
      if (f < NumFnUsed) begin
        fn_ctl[f] = '{en: 1'b1, rdy: 1'b1, ams: '0, iosqes: 4'd6, iocqes: 4'd4, shn: '0};
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Six functions park an AER on a full admin CQ, more than the four slots
    // that reserve requests may use. The other functions' completions and
    // AERs still pass on the same channel.
    fails_at_start = checks_failed;
    for (int f = 0; f < 6; f++) begin
      void'(cq_credit(admin_cq(f)));
      cq_used[admin_cq(f)] = CqSize - 1;
    end
    for (int f = 0; f < 6; f++) send_aer(f);
    drain_within(400, "AERs of six functions taken while their admin CQs are full");
    for (int i = 0; i < 16; i++) complete_io(6 + (i % 2), 1 + (i % QPerFn));
    send_aer(6);
    send_aer(7);
    drain_within(2000, "completions of other functions pass the parked AERs");
    wait_idle();
    for (int f = 6; f < 8; f++) begin
      n = 0;
      for (int y = 1; y <= QPerFn; y++) n += count_of(entries, io_cq(f, y));
      check(n == 8, $sformatf("function %0d wrote %0d of its 8 entries", f, n));
      check(count_of(aer_entries, f) == 1, $sformatf("AER of function %0d written", f));
      check(count_of(done_pulses, f) == 1, $sformatf("lane of function %0d freed once", f));
      check(count_of(aer_acks, f) == 1, $sformatf("AER of function %0d reported written", f));
    end
    for (int f = 0; f < 6; f++) begin
      check(count_of(aer_entries, f) == 0, $sformatf("AER of function %0d into a full CQ", f));
      check(count_of(done_pulses, f) == 0, $sformatf("lane of function %0d freed early", f));
      check(cpl_fn_busy[f], $sformatf("function %0d busy while its AER waits", f));
    end
    check(reserves_failed >= 6, "every parked AER tried its RESERVE");
    check(tags_freed == 16, "tags of the I/O completions returned");
    finish_test("lanes_apart", fails_at_start);

    // Credit to one admin CQ lets that function's AER go, and its next AER
    // follows once the lane is free
    fails_at_start = checks_failed;
    release_cq(admin_cq(2), 1);
    wait_idle();
    check(count_of(aer_entries, 2) == 1, "AER of function 2 written after credit");
    check(count_of(done_pulses, 2) == 1, "lane of function 2 freed");
    release_cq(admin_cq(2), 2);
    send_aer(2);
    wait_idle();
    check(count_of(aer_entries, 2) == 2, "second AER of function 2 written");
    check(count_of(done_pulses, 2) == 2, "lane of function 2 freed again");
    check(count_of(aer_acks, 2) == 2, "both AERs of function 2 reported written");
    for (int f = 0; f < 6; f++) begin
      if (f != 2) check(count_of(aer_entries, f) == 0, $sformatf("AER of function %0d early", f));
    end
    finish_test("lane_wakes", fails_at_start);

    // A function that is no longer ready frees its waiting lane without an
    // entry, and the others keep waiting
    fails_at_start = checks_failed;
    fn_ctl[3].rdy <= 1'b0;
    repeat (10) @(posedge clk);
    check(count_of(done_pulses, 3) == 1, "lane of function 3 freed when it stopped");
    check(!cpl_fn_busy[3], "function 3 not busy after its lane is freed");
    release_cq(admin_cq(3), CqSize - 1);
    wait_idle();
    check(count_of(aer_entries, 3) == 0, "no AER entry of a stopped function");
    check(count_of(aer_acks, 3) == 0, "AER of a stopped function not reported written");
    fn_ctl[3].rdy <= 1'b1;
    finish_test("lane_stop", fails_at_start);

    // Every remaining AER goes out once its admin CQ has room
    fails_at_start = checks_failed;
    for (int f = 0; f < 6; f++) begin
      if (f != 2 && f != 3) release_cq(admin_cq(f), 1);
      repeat (2) @(posedge clk);
    end
    wait_idle();
    for (int f = 0; f < 6; f++) begin
      if (f != 2 && f != 3) begin
        check(count_of(aer_entries, f) == 1, $sformatf("AER of function %0d written", f));
        check(count_of(aer_acks, f) == 1, $sformatf("AER of function %0d reported written", f));
        check(!cpl_fn_busy[f], $sformatf("function %0d idle", f));
      end
    end
    finish_test("lanes_drain", fails_at_start);

    $display("tb_cpl: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_cpl: failures");
    $finish;
  end

endmodule
