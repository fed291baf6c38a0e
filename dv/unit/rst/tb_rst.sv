// Directed testbench of tnv_rst with stand-ins for the registers, the busy
// levels, the back end and the queue contexts
module tb_rst;
  import tnv_pkg::*;

`ifdef TB_RST_ENTERPRISE
  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
`else
  localparam tnv_cfg_t Cfg = TNV_CLIENT;
`endif
  localparam int NumFn = Cfg.num_fn;
  localparam int NumTags = Cfg.num_tags;
  localparam int QuietCycles = 16;
  localparam int ResultLatency = 5;
  localparam int WatchdogCycles = 400000;
  localparam int OtherFn = (NumFn > 1) ? 3 : 0;

  logic clk;
  logic rst_n;
  longint cycle;

  // DUT ports
  tnv_fn_ctl_t fn_ctl[NumFn];
  tnv_be_fn_t fn_map[NumFn];
  logic seq_req_valid;
  logic seq_req_ready;
  tnv_seq_t seq_req;
  logic seq_done_valid;
  tnv_seq_t seq_done;
  logic [NumFn-1:0] fn_flr;
  logic [NumFn-1:0] ctrl_reset;
  logic [NumFn-1:0] fn_stop;
  logic flr_done_valid;
  logic [FnW-1:0] flr_done_fn;
  logic [NumFn-1:0] fn_quiesce;
  logic [NumFn-1:0] fn_gate;
  logic [NumFn-1:0] cmd_fn_busy;
  logic [NumFn-1:0] be_fn_xfer;
  logic [NumFn-1:0] be_fn_tags;
  logic [NumFn-1:0] cpl_fn_busy;
  logic [NumFn-1:0] cpl_busy_tb;
  logic [NumFn-1:0] cpl_busy_flr;
  logic [NumFn-1:0] dma_fn_busy;
  logic seq_msg_valid;
  logic seq_msg_ready;
  tnv_seq_msg_t seq_msg;
  logic seq_evt_valid;
  tnv_seq_evt_t seq_evt;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic tagtab_valid;
  tnv_tagtab_t tagtab;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic kill_req_valid;
  logic kill_req_ready;
  tnv_kill_req_t kill_req;
  logic kill_rsp_valid;
  tnv_kill_rsp_t kill_rsp;
  logic kill_tag_valid;
  logic kill_tag_ready;
  tnv_kill_tag_t kill_tag;
  logic kill_tag_rsp_valid;
  tnv_kill_tag_rsp_t kill_tag_rsp;

  tnv_rst #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .fn_map(fn_map),
      .seq_req_valid(seq_req_valid),
      .seq_req_ready(seq_req_ready),
      .seq_req(seq_req),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .fn_flr(fn_flr),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .fn_quiesce(fn_quiesce),
      .fn_gate(fn_gate),
      .cmd_fn_busy(cmd_fn_busy),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .cpl_fn_busy(cpl_fn_busy),
      .dma_fn_busy(dma_fn_busy),
      .seq_msg_valid(seq_msg_valid),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg(seq_msg),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .flr_done_valid(flr_done_valid),
      .flr_done_fn(flr_done_fn),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

  assign cpl_fn_busy = cpl_busy_tb | cpl_busy_flr;

  int checks_failed;
  int tests_passed;
  int tests_failed;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_rst: %s", what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_rst: watchdog expired at cycle %0d", cycle);
      $display("tb_rst: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_rst: hung");
    end
  end

  // Function map: function 0 has the reset entry's 64 I/O queues, and the
  // others 9 to 12 queues each at bases that leave gaps, unlike an even split
  function automatic int io_count(input int f);
    if (f == 0) return (Cfg.num_q - NumFn < 64) ? Cfg.num_q - NumFn : 64;
    return 9 + f % 4;
  endfunction

  function automatic int io_base(input int f);
    if (f == 0) return 0;
    return 64 + 14 * (f - 1);
  endfunction

  for (genvar f = 0; f < NumFn; f++) begin : g_map
    always_comb begin
      fn_map[f] = '0;
      fn_map[f].valid = 1'b1;
      fn_map[f].io_q_base = QidW'(io_base(f));
      fn_map[f].io_q_count = QidW'(io_count(f));
      fn_map[f].tag_quota = (TagW + 1)'(NumTags);
    end
  end

  // Queue numbers of a function, as the unit interfaces number them
  function automatic int global_q(input int f, input int i);
    if (i == 0) return f;
    return NumFn + io_base(f) + i - 1;
  endfunction

  // Monitors
  typedef struct {
    tnv_be_req_kind_e kind;
    int fn;
    longint at;
  } msg_rec_t;

  typedef struct {
    tnv_seq_e kind;
    int fn;
    longint at;
  } done_rec_t;

  msg_rec_t msgs[$];
  done_rec_t dones[$];
  int clears[int];
  longint last_clear_at;
  int ctrl_resets[NumFn];
  longint stop_rose_at[NumFn];
  longint gate_rose_at[NumFn];
  longint flr_rose_at[NumFn];
  longint flr_fell_at[NumFn];
  logic [NumFn-1:0] stop_q;
  logic [NumFn-1:0] gate_q;
  logic [NumFn-1:0] flr_q;
  longint flr_evt_at[NumFn];
  // First cycle of the done state of each function, read inside tnv_rst to aim the sweep
  localparam logic [3:0] RstDoneState = 4'd11;
  longint done_entered_at[NumFn];
  logic [3:0] done_st_q[NumFn];

  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_evt_valid && seq_evt.kind == BeFlrRequest) flr_evt_at[int'(seq_evt.fn)] = cycle;
      if (seq_msg_valid && seq_msg_ready) begin
        msgs.push_back('{kind: seq_msg.kind, fn: int'(seq_msg.fn), at: cycle});
      end
      if (seq_done_valid) dones.push_back('{kind: seq_done.kind, fn: int'(seq_done.fn), at: cycle});
      // A Disable report never follows an FLR_REQUEST of its function from the cycle before,
      // which met the report's grant and must have turned the reset into the FLR
      if (seq_done_valid && seq_done.kind == SeqDisable) begin
        check(flr_evt_at[int'(seq_done.fn)] != cycle - 1, $sformatf(
              "Disable report of function %0d at %0d after an FLR_REQUEST at %0d", seq_done.fn,
              cycle, cycle - 1));
      end
      for (int f = 0; f < NumFn; f++) begin
        if (dut.st[f] == RstDoneState && done_st_q[f] != RstDoneState) done_entered_at[f] = cycle;
        done_st_q[f] = dut.st[f];
      end
      for (int f = 0; f < NumFn; f++) begin
        if (ctrl_reset[f]) ctrl_resets[f]++;
        if (fn_stop[f] && !stop_q[f]) stop_rose_at[f] = cycle;
        if (fn_gate[f] && !gate_q[f]) gate_rose_at[f] = cycle;
        if (fn_flr[f] && !flr_q[f]) flr_rose_at[f] = cycle;
        if (!fn_flr[f] && flr_q[f]) flr_fell_at[f] = cycle;
        // A step that waits for busy levels never ends while one is high
        if (seq_msg_valid && seq_msg_ready && int'(seq_msg.fn) == f) begin
          if (seq_msg.kind == BeFlush) begin
            check(!be_fn_xfer[f] && !dma_fn_busy[f], $sformatf("FLUSH of %0d while busy", f));
          end
          if (seq_msg.kind == BeShutdown) begin
            check(!(cmd_fn_busy[f] || be_fn_xfer[f] || be_fn_tags[f] || cpl_fn_busy[f]
                    || dma_fn_busy[f]), $sformatf("SHUTDOWN of %0d while busy", f));
          end
          if (seq_msg.kind == BeFlrDone) begin
            check(!cpl_fn_busy[f], $sformatf("FLR_DONE of %0d while tnv_cpl is busy", f));
          end
        end
      end
      stop_q <= fn_stop;
      gate_q <= fn_gate;
      flr_q <= fn_flr;
    end else begin
      stop_q <= '0;
      gate_q <= '0;
      flr_q <= '0;
    end
  end

  // Queue context stand-in
  typedef struct {
    tnv_qres_t res;
    longint due;
  } result_t;

  result_t results[$];
  int qop_ready_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_ready <= 1'b0;
      qres_valid <= 1'b0;
      qres <= '0;
    end else begin
      if (qop_valid && qop_ready) begin
        tnv_qres_t r;
        check(qop.op == QopClear, $sformatf("operation %s from tnv_rst", qop.op.name()));
        check(qop.sq == qop.cq, "clear names one queue number");
        clears[int'(qop.sq)] = clears.exists(int'(qop.sq)) ? clears[int'(qop.sq)] + 1 : 1;
        last_clear_at = cycle;
        r = '0;
        r.src = QsrcRst;
        r.op = QopClear;
        r.sq = qop.sq;
        r.cq = qop.cq;
        r.tag = qop.tag;
        results.push_back('{res: r, due: cycle + ResultLatency});
      end
      qop_ready <= ($urandom_range(99) < qop_ready_pct);
      if (results.size() > 0 && results[0].due <= cycle) begin
        qres_valid <= 1'b1;
        qres <= results.pop_front().res;
      end else begin
        qres_valid <= 1'b0;
        qres <= '0;
      end
    end
  end

  // Back-end stand-in: FLUSH and SHUTDOWN answered after a delay unless a
  // test holds the answer, FLR_REQUEST sent on request
  int msg_ready_pct;
  int flush_delay;
  int shutdown_delay;
  bit hold_shutdown_done;
  tnv_seq_evt_t evt_q[$];
  longint evt_due[$];
  logic [FnW-1:0] flr_sent_q[$];
  longint flr_sent_due[$];
  longint flr_done_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_msg_ready <= 1'b0;
      seq_evt_valid <= 1'b0;
      flr_done_valid <= 1'b0;
      flr_done_fn <= '0;
      seq_evt <= '{kind: BeFlushDone, fn: '0};
    end else begin
      if (seq_msg_valid && seq_msg_ready) begin
        if (seq_msg.kind == BeFlush) begin
          evt_q.push_back('{kind: BeFlushDone, fn: seq_msg.fn});
          evt_due.push_back(cycle + flush_delay);
        end else if (seq_msg.kind == BeShutdown) begin
          evt_q.push_back('{kind: BeShutdownDone, fn: seq_msg.fn});
          evt_due.push_back(cycle + shutdown_delay);
        end else if (seq_msg.kind == BeFlrDone) begin
          // held in tnv_be's output register until be_req takes it
          flr_sent_q.push_back(seq_msg.fn);
          flr_sent_due.push_back(cycle + 1 + $urandom_range(0, 20));
        end
      end
      flr_done_valid <= 1'b0;
      if (flr_sent_q.size() > 0 && flr_sent_due[0] <= cycle) begin
        flr_done_valid <= 1'b1;
        flr_done_fn <= flr_sent_q.pop_front();
        void'(flr_sent_due.pop_front());
        flr_done_at = cycle + 1;
      end
      seq_msg_ready <= ($urandom_range(99) < msg_ready_pct);
      seq_evt_valid <= 1'b0;
      for (int i = 0; i < evt_q.size(); i++) begin
        if (evt_due[i] <= cycle && !(hold_shutdown_done && evt_q[i].kind == BeShutdownDone)) begin
          seq_evt_valid <= 1'b1;
          seq_evt <= evt_q[i];
          evt_q.delete(i);
          evt_due.delete(i);
          break;
        end
      end
    end
  end

  task automatic send_flr(input int f);
    evt_q.push_back('{kind: BeFlrRequest, fn: FnW'(f)});
    evt_due.push_back(cycle);
    while (evt_q.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Kill stand-in of tnv_be: each tag answers from its script, Unknown
  // a number of times first
  tnv_kill_res_e kill_res[int];
  int kill_unknown[int];
  int kill_tags_seen[int];
  tnv_status_t kill_status_seen[int];
  bit kill_direct_seen[int];
  int kill_tag_count;
  tnv_kill_tag_rsp_t krsp_q[$];
  longint krsp_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_tag_ready <= 1'b0;
      kill_tag_rsp_valid <= 1'b0;
      kill_tag_rsp <= '0;
    end else begin
      if (kill_tag_valid && kill_tag_ready) begin
        int t;
        tnv_kill_tag_rsp_t r;
        t = int'(kill_tag.tag);
        kill_tags_seen[t] = kill_tags_seen.exists(t) ? kill_tags_seen[t] + 1 : 1;
        kill_status_seen[t] = kill_tag.status;
        kill_direct_seen[t] = kill_tag.direct;
        kill_tag_count++;
        r.tag = kill_tag.tag;
        if (kill_unknown.exists(t) && kill_unknown[t] > 0) begin
          kill_unknown[t]--;
          r.res = KillUnknown;
        end else begin
          r.res = kill_res.exists(t) ? kill_res[t] : KillUnknown;
        end
        krsp_q.push_back(r);
        krsp_due.push_back(cycle + 3);
      end
      kill_tag_ready <= $urandom_range(1);
      if (krsp_q.size() > 0 && krsp_due[0] <= cycle) begin
        kill_tag_rsp_valid <= 1'b1;
        kill_tag_rsp <= krsp_q.pop_front();
        void'(krsp_due.pop_front());
      end else begin
        kill_tag_rsp_valid <= 1'b0;
      end
    end
  end

  // Tag table writes and frees. Tags are fused halves unless a test says
  // otherwise, so that the stand-in's answers alone decide.
  tnv_tag_route_e alloc_route = RouteFused;

  task automatic tag_alloc(input int t, input int f, input int sq, input int cid);
    @(posedge clk);
    tagtab_valid <= 1'b1;
    tagtab <= '{tag: TagW'(t), sq: QidW'(sq), cid: CidW'(cid), fn: FnW'(f), route: alloc_route};
    @(posedge clk);
    tagtab_valid <= 1'b0;
  endtask

  task automatic tag_release(input int t);
    @(posedge clk);
    tag_free_valid <= 1'b1;
    tag_free <= TagW'(t);
    @(posedge clk);
    tag_free_valid <= 1'b0;
  endtask

  longint kill_taken_at;
  longint kill_answered_at;

  task automatic kill(input tnv_kill_e kind, input int f, input int sq, input int cid,
                      output tnv_kill_rsp_t rsp);
    @(posedge clk);
    kill_req_valid <= 1'b1;
    kill_req <= '{kind: kind, fn: FnW'(f), sq: QidW'(sq), cid: CidW'(cid)};
    do @(posedge clk); while (!kill_req_ready);
    kill_req_valid <= 1'b0;
    kill_taken_at = cycle;
    while (!kill_rsp_valid) @(posedge clk);
    kill_answered_at = cycle;
    rsp = kill_rsp;
    @(posedge clk);
  endtask

  // tnv_cpl stand-in: its MSI-X clear keeps the busy level up for a while
  // after the FLR register reset
  int flr_clear_cycles;
  int flr_left[NumFn];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_busy_flr <= '0;
      for (int f = 0; f < NumFn; f++) flr_left[f] = 0;
    end else begin
      for (int f = 0; f < NumFn; f++) begin
        if (seq_done_valid && seq_done.kind == SeqFlr && int'(seq_done.fn) == f) begin
          flr_left[f] = flr_clear_cycles;
        end else if (flr_left[f] > 0) begin
          flr_left[f]--;
        end
        cpl_busy_flr[f] <= (flr_left[f] > 0);
      end
    end
  end

  // Register stand-in
  longint req_taken_at;

  task automatic request(input tnv_seq_e kind, input int f);
    @(posedge clk);
    seq_req_valid <= 1'b1;
    seq_req <= '{kind: kind, fn: FnW'(f)};
    do @(posedge clk); while (!seq_req_ready);
    req_taken_at = cycle;
    seq_req_valid <= 1'b0;
  endtask

  // Waits for one more done report of the function than it had at the call
  task automatic wait_done(input int f, input int limit);
    int n;
    int seen;
    int have;
    have = 0;
    foreach (dones[i]) if (dones[i].fn == f) have++;
    n = 0;
    while (n < limit) begin
      @(posedge clk);
      n++;
      seen = 0;
      foreach (dones[i]) if (dones[i].fn == f) seen++;
      if (seen > have) return;
    end
    check(0, $sformatf("no done report for function %0d in %0d cycles", f, limit));
  endtask

  task automatic wait_msg(input tnv_be_req_kind_e kind, input int f, input int limit);
    int n;
    n = 0;
    while (n < limit) begin
      @(posedge clk);
      n++;
      foreach (msgs[i]) if (msgs[i].kind == kind && msgs[i].fn == f) return;
    end
    check(0, $sformatf("no %s for function %0d in %0d cycles", kind.name(), f, limit));
  endtask

  // The FLR ends once FLR_DONE has left on be_req, some cycles after tnv_be took it
  task automatic wait_flr_end(input int f);
    int n;
    n = 0;
    while (fn_flr[f] && n < 100) begin
      @(posedge clk);
      n++;
    end
    check(!fn_flr[f], $sformatf("FLR of function %0d still open 100 cycles after FLR_DONE", f));
  endtask

  function automatic int count_msgs(input tnv_be_req_kind_e kind, input int f);
    int n;
    n = 0;
    foreach (msgs[i]) if (msgs[i].kind == kind && msgs[i].fn == f) n++;
    return n;
  endfunction

  // Every queue number of the function is cleared in both rounds
  function automatic void check_clears(input int f, input string what);
    for (int i = 0; i <= io_count(f); i++) begin
      int q;
      q = global_q(f, i);
      check(clears.exists(q) && clears[q] == 2,
            $sformatf("%s: queue %0d of function %0d cleared %0d times", what, i, f,
                      clears.exists(q) ? clears[q] : 0));
    end
    check(clears.num() == io_count(f) + 1,
          $sformatf("%s: %0d queue numbers cleared, expected %0d", what, clears.num(),
                    io_count(f) + 1));
  endfunction

  task automatic set_busy(input int f, input bit cmd, input bit xfer, input bit tags,
                          input bit cpl, input bit dma);
    @(posedge clk);
    cmd_fn_busy[f] <= cmd;
    be_fn_xfer[f] <= xfer;
    be_fn_tags[f] <= tags;
    cpl_busy_tb[f] <= cpl;
    dma_fn_busy[f] <= dma;
  endtask

  task automatic clear_records();
    msgs.delete();
    dones.delete();
    clears.delete();
    for (int f = 0; f < NumFn; f++) ctrl_resets[f] = 0;
  endtask

  task automatic finish_test(input string name, input int failed_at_start);
    if (checks_failed == failed_at_start) begin
      tests_passed++;
      $display("tb_rst: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_rst: FAIL %s", name);
    end
  endtask

  `include "tb_rst_tests.svh"

endmodule
