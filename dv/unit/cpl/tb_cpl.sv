// Directed testbench of tnv_cpl with a behavioral queue context model
module tb_cpl;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_CLIENT;
  localparam int NumCq = 4;
  localparam int NumVecUsed = 16;
  localparam int CqSize = 16;
  localparam int ResultLatency = 5;
  localparam int WatchdogCycles = 200000;
  localparam int MaxCyclesPerCpl = 4;
  localparam logic [63:0] CqBase = 64'h0000_0001_0000_0000;
  localparam logic [63:0] MsgBase = 64'h0000_0002_FEE0_0000;

  logic clk;
  logic rst_n;
  longint cycle;

  // DUT ports
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  logic [Cfg.num_fn-1:0] fn_stop;
  logic seq_done_valid;
  tnv_seq_t seq_done;
  logic [Cfg.num_fn-1:0] cpl_fn_busy;
  logic [Cfg.num_fn-1:0] lane_done;
  logic [Cfg.num_fn-1:0] aer_done;
  logic [Cfg.num_fn-1:0] aer_written;
  tnv_be_fn_t fn_map[Cfg.num_fn];
  tnv_fn_pkg::tnv_vec_owner_t vec_owner[Cfg.num_vec];

  assign fn_map[0] = tnv_fn_pkg::fn_reset_entry(Cfg, 0);
  for (genvar v = 0; v < Cfg.num_vec; v++) begin : g_owner
    assign vec_owner[v] = tnv_fn_pkg::vec_reset_owner(Cfg, v);
  end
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
  logic hwr_ready;
  tnv_hwr_req_t hwr_req;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;
  logic mmio_valid;
  logic mmio_ready;
  tnv_mmio_req_t mmio_req;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic msix_ctl_valid;
  logic [FnW-1:0] msix_ctl_fn;
  tnv_be_msix_t msix_ctl;
  logic cfs_set_valid;
  logic [FnW-1:0] cfs_set_fn;
  logic [15:0] coalesce[Cfg.num_fn];
  logic [Cfg.num_vec-1:0] vec_cd;

  logic [15:0] coal_setting;
  logic cd_all;

  for (genvar f = 0; f < Cfg.num_fn; f++) begin : g_coal
    assign coalesce[f] = coal_setting;
  end
  assign vec_cd = {Cfg.num_vec{cd_all}};

  tnv_cpl #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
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
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .coalesce(coalesce),
      .vec_cd(vec_cd),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn)
  );

  // Scoreboard totals
  int checks_failed;
  int tests_passed;
  int tests_failed;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_cpl: %s", what);
    end
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A completion counts in the busy level from the cycle after it is taken,
  // also while its slot loads the tag table entry
  logic taken_q;
  logic [FnW-1:0] taken_fn_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      if (taken_q) begin
        check(cpl_fn_busy[taken_fn_q],
              $sformatf("busy level of function %0d low after its completion was taken",
                        taken_fn_q));
      end
      taken_q <= (cmd_cpl_valid && cmd_cpl_ready) || (be_cpl_valid && be_cpl_ready);
      taken_fn_q <= (cmd_cpl_valid && cmd_cpl_ready) ? cmd_cpl.fn : be_cpl.fn;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_cpl: watchdog expired at cycle %0d", cycle);
      $display("tb_cpl: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_cpl: hung");
    end
  end

  // Queue context model: CQ q is fed by SQ q, results come back in order
  typedef struct {
    tnv_qres_t res;
    longint due;
  } result_t;

  typedef struct {
    int cq;
    logic [QidW-1:0] sq;
    logic [15:0] sqhd;
    logic phase;
    logic [TagW-1:0] tag;
    int vec;
  } posted_t;

  result_t results[$];
  posted_t posted[logic [63:0]];
  int cq_tail[NumCq];
  int cq_used[NumCq];
  int cq_reserved[NumCq];
  logic cq_phase[NumCq];
  logic cq_ien[NumCq];
  logic [15:0] sq_head[NumCq];
  int qop_ready_pct;
  int posts_seen;
  int reserves_seen;
  bit spread_vec;

  function automatic int cq_credit(input int c);
    return CqSize - 1 - cq_used[c] - cq_reserved[c];
  endfunction

  function automatic tnv_qres_t apply_op(input tnv_qop_t op);
    tnv_qres_t r;
    int c;
    int v;
    r = '0;
    r.src = QsrcCpl;
    r.op = op.op;
    r.sq = op.sq;
    r.tag = op.tag;
    c = int'(op.sq);
    r.cq = QidW'(c);
    if (c >= NumCq) begin
      r.err = QerrNoQueue;
      return r;
    end
    if (op.op == QopReserve) begin
      reserves_seen++;
      if (cq_credit(c) == 0) begin
        r.err = QerrCqFull;
      end else begin
        cq_reserved[c]++;
        r.err = QerrNone;
      end
      r.cq_credit = QcntW'(cq_credit(c));
    end else if (op.op == QopPost) begin
      posts_seen++;
      if (cq_reserved[c] == 0) begin
        checks_failed++;
        $error("tb_cpl: POST on CQ %0d without a reservation", c);
      end else begin
        cq_reserved[c]--;
      end
      r.err = QerrNone;
      r.addr = CqBase + 64'(c) * 64'h1000 + 64'(cq_tail[c]) * 16;
      r.slot = QptrW'(cq_tail[c]);
      r.phase = cq_phase[c];
      r.sqhd = sq_head[c];
      v = spread_vec ? posts_seen % NumVecUsed : c;
      r.vec = VecW'(v);
      r.ien = cq_ien[c];
      r.fn = '0;
      posted[r.addr] = '{cq: c, sq: op.sq, sqhd: sq_head[c], phase: cq_phase[c], tag: op.tag,
                         vec: v};
      cq_used[c]++;
      cq_tail[c]++;
      if (cq_tail[c] == CqSize) begin
        cq_tail[c] = 0;
        cq_phase[c] = !cq_phase[c];
      end
      r.cq_credit = QcntW'(cq_credit(c));
    end else begin
      checks_failed++;
      $error("tb_cpl: unexpected operation %s", op.op.name());
    end
    return r;
  endfunction

  // A CQ head doorbell from the host, seen as a result of the register unit
  function automatic void release_cq(input int c, input int n);
    tnv_qres_t r;
    cq_used[c] -= n;
    r = '0;
    r.src = QsrcRegs;
    r.op = QopCqDoorbell;
    r.err = QerrNone;
    r.cq = QidW'(c);
    r.cq_credit = QcntW'(cq_credit(c));
    results.push_back('{res: r, due: cycle + 1});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_ready <= 1'b0;
      qres_valid <= 1'b0;
      qres <= '0;
    end else begin
      if (qop_valid && qop_ready) begin
        results.push_back('{res: apply_op(qop), due: cycle + ResultLatency});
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

  // Requests the testbench expects to see completed
  typedef struct {
    tnv_cpl_req_t req;
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
  } expect_t;

  expect_t by_tag[int];
  expect_t aer_req;
  bit aer_live;
  bit tag_out[int];
  int tags_freed;
  int cqes_seen;
  int msgs_seen;
  int msg_expect[NumVecUsed];
  bit pend_model[NumVecUsed];
  bit vec_masked[NumVecUsed];
  bit msix_on;
  bit fn_masked;
  bit auto_release;
  int hwr_ready_pct;
  logic [31:0] msg_data[NumVecUsed];

  tnv_cpl_req_t cmd_q[$];
  tnv_cpl_req_t be_q[$];
  tnv_tagtab_t tt_q[$];
  bit tt_done[int];
  int hwr_err_at;
  int rsp_delay[$];
  tnv_hwr_rsp_t rsp_q[$];
  int cfs_pulses;

  function automatic bit can_present(input tnv_cpl_req_t r);
    return !r.has_tag || (tt_done.exists(int'(r.tag)) && tt_done[int'(r.tag)]);
  endfunction

  // Tag table writes and completion requests. A request is shown once its
  // tag table write is done, which may be in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_cpl_valid <= 1'b0;
      cmd_cpl <= '0;
      be_cpl_valid <= 1'b0;
      be_cpl <= '0;
      tagtab_valid <= 1'b0;
      tagtab <= '0;
    end else begin
      if (cmd_cpl_valid && cmd_cpl_ready) begin
        tt_done[int'(cmd_q[0].tag)] = 1'b0;
        void'(cmd_q.pop_front());
      end
      if (be_cpl_valid && be_cpl_ready) begin
        tt_done[int'(be_q[0].tag)] = 1'b0;
        void'(be_q.pop_front());
      end

      if (tt_q.size() > 0) begin
        tagtab_valid <= 1'b1;
        tagtab <= tt_q[0];
        tt_done[int'(tt_q[0].tag)] = 1'b1;
        void'(tt_q.pop_front());
      end else begin
        tagtab_valid <= 1'b0;
      end

      if (cmd_q.size() > 0 && can_present(cmd_q[0])) begin
        cmd_cpl_valid <= 1'b1;
        cmd_cpl <= cmd_q[0];
      end else begin
        cmd_cpl_valid <= 1'b0;
      end
      if (be_q.size() > 0 && can_present(be_q[0])) begin
        be_cpl_valid <= 1'b1;
        be_cpl <= be_q[0];
      end else begin
        be_cpl_valid <= 1'b0;
      end

      if (cfs_set_valid) begin
        cfs_pulses++;
        check(cfs_set_fn == '0, "CFS function");
      end
    end
  end

  // Tags come back once each
  always @(posedge clk) begin
    if (rst_n && tag_free_valid) begin
      check(tag_out.exists(int'(tag_free)) && tag_out[int'(tag_free)],
            $sformatf("tag %0d freed but not outstanding", tag_free));
      tag_out[int'(tag_free)] = 1'b0;
      tags_freed++;
    end
  end

  // Requests taken in the cycle in which their tag table entry is written
  int same_cycle_takes;

  always @(posedge clk) begin
    if (!rst_n) begin
      same_cycle_takes <= 0;
    end else if (tagtab_valid && ((cmd_cpl_valid && cmd_cpl_ready && cmd_cpl.has_tag &&
                                   cmd_cpl.tag == tagtab.tag) ||
                                  (be_cpl_valid && be_cpl_ready && be_cpl.has_tag &&
                                   be_cpl.tag == tagtab.tag))) begin
      same_cycle_takes <= same_cycle_takes + 1;
    end
  end

  // Entry bound of the interface specification, counted from the cycle a
  // request enters its slot to the cycle the host takes its entry, leaving
  // out cycles in which the entry grant waits for the interrupt request
  // register. A request that needs a RESERVE has a longer bound.
  localparam int EntryBound = 48;
  localparam int ReserveEntryBound = 61;

  bit bound_on;
  bit slot_on[8];
  bit slot_resv[8];
  int slot_age[8];
  int bound_entries;
  int bound_largest;
  int irq_wait_cycles;
  logic irq_wait;

  assign irq_wait = dut.irq_hold_q && !dut.raise_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 8; s++) slot_on[s] = 1'b0;
      bound_entries = 0;
      bound_largest = 0;
      irq_wait_cycles = 0;
    end else begin
      if (irq_wait) irq_wait_cycles++;
      for (int s = 0; s < 8; s++) begin
        if (slot_on[s] && !irq_wait) slot_age[s]++;
      end
      if (dut.ent_write && slot_on[int'(dut.ent_slot)]) begin
        int s;
        s = int'(dut.ent_slot);
        // The host takes the entry in the next cycle
        check(slot_age[s] <= (slot_resv[s] ? ReserveEntryBound : EntryBound),
              $sformatf("entry of slot %0d taken after %0d counted cycles", s, slot_age[s]));
        if (slot_age[s] > bound_largest) bound_largest = slot_age[s];
        bound_entries++;
        slot_on[s] = 1'b0;
      end
      for (int s = 0; s < 8; s++) begin
        if (slot_on[s] && dut.st[s] == 0) slot_on[s] = 1'b0;
      end
      if (dut.admit && bound_on) begin
        slot_on[int'(dut.free_idx)] = 1'b1;
        slot_resv[int'(dut.free_idx)] = dut.in_req.reserve;
        slot_age[int'(dut.free_idx)] = 0;
      end
    end
  end

  // Host write sink and checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwr_ready <= 1'b0;
      hwr_rsp_valid <= 1'b0;
      hwr_rsp <= '0;
    end else begin
      hwr_ready <= ($urandom_range(99) < hwr_ready_pct);
      if (hwr_valid && hwr_ready) begin
        rsp_q.push_back('{msi: hwr_req.msi, fn: hwr_req.fn, err: (hwr_err_at == cqes_seen + msgs_seen)});
        rsp_delay.push_back(int'(cycle) + 3);
        if (!hwr_req.msi) check_cqe(hwr_req);
        else check_msg(hwr_req);
      end
      if (rsp_q.size() > 0 && rsp_delay[0] <= int'(cycle)) begin
        hwr_rsp_valid <= 1'b1;
        hwr_rsp <= rsp_q.pop_front();
        void'(rsp_delay.pop_front());
      end else begin
        hwr_rsp_valid <= 1'b0;
      end
    end
  end

  function automatic void check_cqe(input tnv_hwr_req_t w);
    tnv_cqe_t e;
    posted_t p;
    expect_t x;
    e = tnv_cqe_t'(w.data);
    cqes_seen++;
    if (!posted.exists(w.addr)) begin
      checks_failed++;
      $error("tb_cpl: entry at %h was never posted", w.addr);
      return;
    end
    p = posted[w.addr];
    posted.delete(w.addr);
    if (aer_live && p.sq == aer_req.sq && e.cid == aer_req.cid && p.tag == '0) begin
      x = aer_req;
      aer_live = 1'b0;
    end else if (by_tag.exists(int'(p.tag))) begin
      x = by_tag[int'(p.tag)];
      by_tag.delete(int'(p.tag));
    end else begin
      checks_failed++;
      $error("tb_cpl: entry at %h for tag %0d matches no request", w.addr, p.tag);
      return;
    end
    check(e.cid == x.cid, $sformatf("CID %h, expected %h", e.cid, x.cid));
    check(e.sqid == 16'(x.sq), $sformatf("SQID %h, expected %h", e.sqid, x.sq));
    check(e.sqhd == p.sqhd, $sformatf("SQHD %h, expected %h", e.sqhd, p.sqhd));
    check(e.phase == p.phase, "phase");
    check(e.dw0 == x.req.dw0, "DW0");
    check(e.dw1 == '0, "DW1");
    check(e.status == x.req.status, "status");
    check(w.fn == '0, "entry function");
    if (cq_ien[p.cq] && msix_on) begin
      if (fn_masked || vec_masked[p.vec]) pend_model[p.vec] = 1'b1;
      else msg_expect[p.vec]++;
    end
    if (auto_release) release_cq(p.cq, 1);
  endfunction

  function automatic void check_msg(input tnv_hwr_req_t w);
    int v;
    msgs_seen++;
    v = int'((w.addr - MsgBase) >> 4);
    if (v < 0 || v >= NumVecUsed || w.addr != MsgBase + 64'(v) * 16) begin
      checks_failed++;
      $error("tb_cpl: message to unexpected address %h", w.addr);
      return;
    end
    check(w.data[31:0] == msg_data[v], $sformatf("message data of vector %0d", v));
    check(w.data[CqeW-1:32] == '0, "message upper data");
    check(msg_expect[v] > 0, $sformatf("message for vector %0d without a due entry", v));
    if (msg_expect[v] > 0) msg_expect[v]--;
  endfunction

  // Register access through the MMIO channel
  task automatic mmio(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                      output logic [31:0] rdata);
    @(posedge clk);
    mmio_valid <= 1'b1;
    mmio_req <= '{fn: '0, addr: addr, write: write, wdata: wdata, wstrb: write ? 4'hF : 4'h0};
    do @(posedge clk); while (!mmio_ready);
    mmio_valid <= 1'b0;
    while (!mmio_rsp_valid) @(posedge clk);
    rdata = mmio_rsp.rdata;
    check(!mmio_rsp.err, "MMIO error");
  endtask

  task automatic mmio_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    mmio(1'b1, addr, wdata, unused);
  endtask

  task automatic mmio_read(input logic [15:0] addr, output logic [31:0] rdata);
    mmio(1'b0, addr, '0, rdata);
  endtask

  task automatic set_mask(input int v, input bit m);
    vec_masked[v] = m;
    mmio_write(16'h400C + 16'(v * 16), {31'h0, m});
  endtask

  task automatic send_msix_ctl(input bit enable, input bit mask);
    @(posedge clk);
    msix_ctl_valid <= 1'b1;
    msix_ctl_fn <= '0;
    msix_ctl <= '0;
    msix_ctl.msix_enable <= enable;
    msix_ctl.fn_mask <= mask;
    @(posedge clk);
    msix_ctl_valid <= 1'b0;
    msix_on = enable;
    fn_masked = mask;
  endtask

  // One command completion; the tag's CQ entry was reserved at fetch
  int next_tag;
  int next_cid;

  task automatic complete_cmd(input int c, input bit from_be, input bit same_cycle);
    tnv_cpl_req_t r;
    expect_t x;
    int t;
    while (cq_credit(c) == 0) @(posedge clk);
    cq_reserved[c]++;
    t = next_tag;
    next_tag = (next_tag + 1) % Cfg.num_tags;
    while (tag_out.exists(t) && tag_out[t]) @(posedge clk);
    r = '0;
    r.has_tag = 1'b1;
    r.tag = TagW'(t);
    r.dw0 = $urandom();
    r.status = tnv_status_t'($urandom_range(0, 32767));
    x.req = r;
    x.sq = QidW'(c);
    x.cid = CidW'(next_cid);
    next_cid++;
    by_tag[t] = x;
    tag_out[t] = 1'b1;
    tt_q.push_back('{tag: TagW'(t), sq: QidW'(c), cid: x.cid, fn: '0, route: RouteBackEnd});
    if (!same_cycle) begin
      while (tt_q.size() > 0) @(posedge clk);
      @(posedge clk);
    end
    if (from_be) be_q.push_back(r);
    else cmd_q.push_back(r);
  endtask

  task automatic send_aer(input int cid);
    tnv_cpl_req_t r;
    r = '0;
    r.has_tag = 1'b0;
    r.reserve = 1'b1;
    r.sq = '0;
    r.cid = CidW'(cid);
    r.fn = '0;
    r.dw0 = 32'h0001_0000 | 32'(cid);
    r.status = '0;
    aer_req.req = r;
    aer_req.sq = '0;
    aer_req.cid = CidW'(cid);
    aer_live = 1'b1;
    cmd_q.push_back(r);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if (cmd_q.size() == 0 && be_q.size() == 0 && !qop_valid && results.size() == 0
          && !hwr_valid) quiet++;
      else quiet = 0;
    end
  endtask

  function automatic bit all_messages_done();
    for (int v = 0; v < NumVecUsed; v++) if (msg_expect[v] != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic finish_test(input string name, input int failed_before);
    if (checks_failed == failed_before) begin
      tests_passed++;
      $display("tb_cpl: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_cpl: FAIL %s", name);
    end
  endtask

  // Every owned entry at its reset value: address and data 0, vector masked
  task automatic check_table_reset();
    logic [31:0] rd;
    for (int v = 0; v < Cfg.num_vec / Cfg.num_fn; v++) begin
      mmio_read(16'h4000 + 16'(v * 16), rd);
      check(rd == 32'h0, $sformatf("vector %0d address low %h after reset", v, rd));
      mmio_read(16'h4004 + 16'(v * 16), rd);
      check(rd == 32'h0, $sformatf("vector %0d address high %h after reset", v, rd));
      mmio_read(16'h4008 + 16'(v * 16), rd);
      check(rd == 32'h0, $sformatf("vector %0d data %h after reset", v, rd));
      mmio_read(16'h400C + 16'(v * 16), rd);
      check(rd == 32'h1, $sformatf("vector %0d control %h after reset", v, rd));
    end
    mmio_read(16'h6000, rd);
    check(rd == 32'h0, "PBA low after reset");
    mmio_read(16'h6004, rd);
    check(rd == 32'h0, "PBA high after reset");
  endtask

  // Tests
  initial begin
    int fails_at_start;
    logic [31:0] rd;
    longint start;
    int n;

    cycle = 0;
    rst_n = 1'b0;
    ctrl_reset = '0;
    fn_stop = '0;
    seq_done_valid = 1'b0;
    seq_done = '0;
    fn_ctl[0] = '{en: 1'b1, rdy: 1'b1, ams: '0, iosqes: 4'd6, iocqes: 4'd4, shn: '0};
    cfs_pulses = 0;
    mmio_valid = 1'b0;
    mmio_req = '0;
    msix_ctl_valid = 1'b0;
    msix_ctl_fn = '0;
    msix_ctl = '0;
    qop_ready_pct = 70;
    hwr_ready_pct = 70;
    hwr_err_at = -1;
    auto_release = 1'b1;
    next_tag = 0;
    next_cid = 16'h100;
    for (int c = 0; c < NumCq; c++) begin
      cq_tail[c] = 0;
      cq_used[c] = 0;
      cq_reserved[c] = 0;
      cq_phase[c] = 1'b1;
      cq_ien[c] = 1'b1;
      sq_head[c] = 16'(c * 3 + 1);
    end
    for (int v = 0; v < NumVecUsed; v++) begin
      msg_data[v] = 32'hD000 + 32'(v);
      msg_expect[v] = 0;
      pend_model[v] = 1'b0;
      vec_masked[v] = 1'b1;
    end
    coal_setting = '0;
    cd_all = 1'b0;
    spread_vec = 1'b0;
    bound_on = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fails_at_start = checks_failed;
    check_table_reset();
    finish_test("msix_reset_values", fails_at_start);

    // MSI-X table set-up; the first access waits for the reset sweep
    fails_at_start = checks_failed;
    for (int v = 0; v < NumVecUsed; v++) begin
      mmio_write(16'h4000 + 16'(v * 16), MsgBase[31:0] + 32'(v * 16));
      mmio_write(16'h4004 + 16'(v * 16), MsgBase[63:32]);
      mmio_write(16'h4008 + 16'(v * 16), msg_data[v]);
      mmio_read(16'h400C + 16'(v * 16), rd);
      check(rd == 32'h1, "vector control resets masked");
      set_mask(v, 1'b0);
    end
    for (int v = 0; v < NumVecUsed; v++) begin
      mmio_read(16'h4000 + 16'(v * 16), rd);
      check(rd == MsgBase[31:0] + 32'(v * 16), "address low readback");
      mmio_read(16'h4004 + 16'(v * 16), rd);
      check(rd == MsgBase[63:32], "address high readback");
      mmio_read(16'h4008 + 16'(v * 16), rd);
      check(rd == msg_data[v], "data readback");
      mmio_read(16'h400C + 16'(v * 16), rd);
      check(rd == 32'h0, "vector control readback");
    end
    mmio_read(16'h4000 + 16'(70 * 16), rd);
    check(rd == 32'h0, "unowned vector reads 0");
    mmio_read(16'h6000, rd);
    check(rd == 32'h0, "PBA starts clear");
    finish_test("msix_table", fails_at_start);

    send_msix_ctl(1'b1, 1'b0);

    // Completions from both sources on three CQs with back-pressure
    fails_at_start = checks_failed;
    for (int i = 0; i < 64; i++) complete_cmd(1 + (i % 3), i[0], 1'b0);
    wait_idle();
    check(by_tag.num() == 0, $sformatf("%0d completions missing", by_tag.num()));
    check(all_messages_done(), "messages missing");
    finish_test("basic", fails_at_start);

    // Tag table written in the cycle of the request
    fails_at_start = checks_failed;
    n = same_cycle_takes;
    for (int i = 0; i < 32; i++) complete_cmd(1 + (i % 3), i[1], 1'b1);
    wait_idle();
    check(by_tag.num() == 0, "completions missing with same-cycle tag table write");
    $display("tb_cpl: %0d requests taken in the cycle of their tag table write",
             same_cycle_takes - n);
    check(same_cycle_takes > n, "no request taken in the cycle of its tag table write");
    finish_test("tagtab_bypass", fails_at_start);

    // Many vectors raise interrupts while the MSI-X request queue is held by
    // coalescing fills, which the setting starts each time it turns on. CD is
    // set on every vector, so each entry still sends its own message. Every
    // entry must be written within the bound of the interface specification.
    fails_at_start = checks_failed;
    wait_idle();
    qop_ready_pct = 100;
    hwr_ready_pct = 100;
    spread_vec = 1'b1;
    cd_all = 1'b1;
    n = bound_entries;
    start = longint'(irq_wait_cycles);
    repeat (4) @(posedge clk);
    bound_on = 1'b1;
    fork
      begin
        for (int k = 0; k < 12; k++) begin
          coal_setting = 16'h0101;
          repeat (90) @(posedge clk);
          coal_setting = 16'h0000;
          repeat (12) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < 200; i++) complete_cmd(1 + (i % 3), i[0], 1'b0);
      end
    join
    coal_setting = 16'h0000;
    wait_idle();
    while (!all_messages_done() && (cycle - start) < 100000) @(posedge clk);
    bound_on = 1'b0;
    $display("tb_cpl: %0d entries within %0d counted cycles (largest %0d), %0d held cycles",
             bound_entries - n, EntryBound, bound_largest, longint'(irq_wait_cycles) - start);
    check(by_tag.num() == 0, "completions missing with the request queue held");
    check(all_messages_done(), "messages missing with the request queue held");
    check(bound_entries - n >= 200, "entries not all counted against the bound");
    check(longint'(irq_wait_cycles) > start + 100, "the request register was seldom busy");
    spread_vec = 1'b0;
    cd_all = 1'b0;
    qop_ready_pct = 70;
    hwr_ready_pct = 70;
    finish_test("irq_many_vectors_busy", fails_at_start);

    // Masked vector: pending bit, then one message at unmask
    fails_at_start = checks_failed;
    set_mask(2, 1'b1);
    for (int i = 0; i < 3; i++) complete_cmd(2, 1'b0, 1'b0);
    wait_idle();
    check(msg_expect[2] == 0, "no message while masked");
    mmio_read(16'h6000, rd);
    check(rd == 32'h4, $sformatf("PBA %h, expected bit 2", rd));
    msg_expect[2] = 1;
    pend_model[2] = 1'b0;
    set_mask(2, 1'b0);
    wait_idle();
    check(msg_expect[2] == 0, "pending message sent at unmask");
    mmio_read(16'h6000, rd);
    check(rd == 32'h0, "PBA clear after unmask");
    finish_test("vector_mask", fails_at_start);

    // Function mask
    fails_at_start = checks_failed;
    send_msix_ctl(1'b1, 1'b1);
    complete_cmd(1, 1'b1, 1'b0);
    wait_idle();
    mmio_read(16'h6000, rd);
    check(rd == 32'h2, $sformatf("PBA %h, expected bit 1", rd));
    msg_expect[1] = 1;
    send_msix_ctl(1'b1, 1'b0);
    wait_idle();
    check(msg_expect[1] == 0, "pending message sent at function unmask");
    finish_test("function_mask", fails_at_start);

    // MSI-X disabled: nothing sent and nothing set
    fails_at_start = checks_failed;
    send_msix_ctl(1'b0, 1'b0);
    for (int i = 0; i < 2; i++) complete_cmd(3, 1'b0, 1'b0);
    wait_idle();
    mmio_read(16'h6000, rd);
    check(rd == 32'h0, "no pending bit with MSI-X disabled");
    send_msix_ctl(1'b1, 1'b0);
    wait_idle();
    check(all_messages_done(), "no stray messages");
    finish_test("msix_disabled", fails_at_start);

    // AER on a full admin CQ parks and lets other CQs run
    fails_at_start = checks_failed;
    auto_release = 1'b0;
    while (cq_credit(0) > 0) complete_cmd(0, 1'b0, 1'b0);
    wait_idle();
    check(cq_credit(0) == 0, "admin CQ filled");
    send_aer(16'h0AE1);
    repeat (30) @(posedge clk);
    n = cqes_seen;
    auto_release = 1'b1;
    for (int i = 0; i < 6; i++) complete_cmd(1, 1'b1, 1'b0);
    wait_idle();
    check(cqes_seen == n + 6, "other CQ completed while the AER was parked");
    check(aer_live, "AER not posted into a full CQ");
    release_cq(0, 1);
    wait_idle();
    check(!aer_live, "AER posted after credit returned");
    release_cq(0, cq_used[0]);
    finish_test("aer_park", fails_at_start);

    // Completions of a function that is not ready are dropped
    fails_at_start = checks_failed;
    fn_ctl[0].rdy = 1'b0;
    n = cqes_seen;
    for (int i = 0; i < 3; i++) complete_cmd(2, 1'b0, 1'b0);
    wait_idle();
    check(cqes_seen == n, "no entry for a function that is not ready");
    for (int t = 0; t < Cfg.num_tags; t++) begin
      if (tag_out.exists(t)) check(!tag_out[t], $sformatf("tag %0d not freed", t));
    end
    by_tag.delete();
    for (int c = 0; c < NumCq; c++) begin
      cq_reserved[c] = 0;
    end
    fn_ctl[0].rdy = 1'b1;
    finish_test("not_ready_drop", fails_at_start);

    // A parked AER is discarded by a controller reset
    fails_at_start = checks_failed;
    auto_release = 1'b0;
    while (cq_credit(0) > 0) complete_cmd(0, 1'b0, 1'b0);
    wait_idle();
    send_aer(16'h0AE2);
    repeat (30) @(posedge clk);
    n = reserves_seen;
    @(posedge clk);
    ctrl_reset[0] <= 1'b1;
    fn_ctl[0].en <= 1'b0;
    @(posedge clk);
    ctrl_reset[0] <= 1'b0;
    repeat (20) @(posedge clk);
    fn_ctl[0].en <= 1'b1;
    release_cq(0, 1);
    n = cqes_seen;
    wait_idle();
    check(cqes_seen == n, "no entry for the discarded AER");
    aer_live = 1'b0;
    release_cq(0, cq_used[0]);
    auto_release = 1'b1;
    finish_test("reset_discards_aer", fails_at_start);

    // Error response to a host write sets CFS of its function
    fails_at_start = checks_failed;
    hwr_err_at = cqes_seen + msgs_seen;
    n = cfs_pulses;
    complete_cmd(1, 1'b0, 1'b0);
    wait_idle();
    check(cfs_pulses == n + 1, "CFS set once on a write error");
    hwr_err_at = -1;
    finish_test("write_error_cfs", fails_at_start);

    // The busy level follows completions in flight and host writes held
    fails_at_start = checks_failed;
    wait_idle();
    check(!cpl_fn_busy[0], "not busy when idle");
    hwr_ready_pct = 0;
    complete_cmd(1, 1'b0, 1'b0);
    repeat (40) @(posedge clk);
    check(cpl_fn_busy[0], "busy while an entry waits for the host write channel");
    hwr_ready_pct = 70;
    wait_idle();
    repeat (10) @(posedge clk);
    check(!cpl_fn_busy[0], "not busy once the entry and its message are written");
    finish_test("busy_level", fails_at_start);

    // A stopped function loses its entries and messages, and its tags come back
    fails_at_start = checks_failed;
    wait_idle();
    n = cqes_seen;
    start = longint'(msgs_seen);
    @(posedge clk);
    fn_stop[0] <= 1'b1;
    for (int i = 0; i < 6; i++) complete_cmd(1 + (i % 3), i[0], 1'b0);
    wait_idle();
    repeat (10) @(posedge clk);
    check(cqes_seen == n, "no entry of a stopped function");
    check(longint'(msgs_seen) == start, "no message of a stopped function");
    check(!cpl_fn_busy[0], "not busy once the dropped completions are gone");
    for (int t = 0; t < Cfg.num_tags; t++) begin
      if (tag_out.exists(t)) check(!tag_out[t], $sformatf("tag %0d not freed", t));
    end
    by_tag.delete();
    for (int c = 0; c < NumCq; c++) cq_reserved[c] = 0;
    @(posedge clk);
    fn_stop[0] <= 1'b0;
    complete_cmd(1, 1'b0, 1'b0);
    wait_idle();
    check(cqes_seen == n + 1, "entries written again once the stop ends");
    finish_test("stopped_drop", fails_at_start);

    // FLR register reset: the function's table entries, masks, pending bits,
    // MSI-X Enable and Function Mask return to reset values, while busy is high
    fails_at_start = checks_failed;
    set_mask(2, 1'b1);
    complete_cmd(2, 1'b0, 1'b0);
    wait_idle();
    mmio_read(16'h6000, rd);
    check(rd == 32'h4, $sformatf("PBA %h before the FLR, expected bit 2", rd));
    mmio_write(16'h4000 + 16'(40 * 16), 32'hFEE0_1230);
    mmio_write(16'h4008 + 16'(64 * 16), 32'h0000_B064);
    mmio_write(16'h400C + 16'(64 * 16), 32'h0);
    @(posedge clk);
    fn_stop[0] <= 1'b1;
    seq_done_valid <= 1'b1;
    seq_done <= '{kind: SeqFlr, fn: '0};
    @(posedge clk);
    seq_done_valid <= 1'b0;
    @(posedge clk);
    check(cpl_fn_busy[0], "busy while the FLR clear runs");
    n = 0;
    while (cpl_fn_busy[0] && n < 1000) begin
      @(posedge clk);
      n++;
    end
    check(n >= 60, $sformatf("FLR clear took %0d cycles, one a vector expected", n));
    check(!cpl_fn_busy[0], "FLR clear ends");
    @(posedge clk);
    fn_stop[0] <= 1'b0;
    msix_on = 1'b0;
    fn_masked = 1'b0;
    for (int v = 0; v < NumVecUsed; v++) begin
      vec_masked[v] = 1'b1;
      pend_model[v] = 1'b0;
    end
    check_table_reset();
    n = msgs_seen;
    complete_cmd(1, 1'b0, 1'b0);
    wait_idle();
    mmio_read(16'h6000, rd);
    check(rd == 32'h0 && msgs_seen == n, "MSI-X Enable clear after the FLR");
    finish_test("flr_clears_msix", fails_at_start);

    // Throughput with no back-pressure
    fails_at_start = checks_failed;
    qop_ready_pct = 100;
    hwr_ready_pct = 100;
    wait_idle();
    n = tags_freed;
    start = cycle;
    for (int i = 0; i < 240; i++) begin
      cq_reserved[1 + (i % 3)]++;
      by_tag[next_tag] = '{req: '{has_tag: 1'b1, tag: TagW'(next_tag), sq: '0, cid: '0, fn: '0,
                                  reserve: 1'b0, dw0: 32'(i), status: '0},
                           sq: QidW'(1 + (i % 3)), cid: CidW'(i)};
      tag_out[next_tag] = 1'b1;
      tt_q.push_back('{tag: TagW'(next_tag), sq: QidW'(1 + (i % 3)), cid: CidW'(i), fn: '0, route: RouteBackEnd});
      if (i[0]) be_q.push_back(by_tag[next_tag].req);
      else cmd_q.push_back(by_tag[next_tag].req);
      next_tag = (next_tag + 1) % Cfg.num_tags;
    end
    while (tags_freed < n + 240) @(posedge clk);
    wait_idle();
    $display("tb_cpl: %0d completions in %0d cycles", 240, cycle - start);
    check((cycle - start - 40) <= 240 * MaxCyclesPerCpl,
          $sformatf("%0d cycles for 240 completions", cycle - start - 40));
    check(by_tag.num() == 0, "throughput completions missing");
    check(all_messages_done(), "throughput messages missing");
    finish_test("throughput", fails_at_start);

    // A second reset clears an entry written with other values
    fails_at_start = checks_failed;
    for (int v = 0; v < Cfg.num_vec / Cfg.num_fn; v++) begin
      mmio_write(16'h4000 + 16'(v * 16), 32'hFEE0_0004 + 32'(v * 16));
      mmio_write(16'h4004 + 16'(v * 16), 32'h0000_0003);
      mmio_write(16'h4008 + 16'(v * 16), 32'h0000_A000 + 32'(v));
      mmio_write(16'h400C + 16'(v * 16), 32'h0);
    end
    for (int v = 0; v < Cfg.num_vec / Cfg.num_fn; v += 16) begin
      mmio_read(16'h4008 + 16'(v * 16), rd);
      check(rd == 32'h0000_A000 + 32'(v), $sformatf("vector %0d data before the reset", v));
      mmio_read(16'h400C + 16'(v * 16), rd);
      check(rd == 32'h0, $sformatf("vector %0d unmasked before the reset", v));
    end
    wait_idle();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    msix_on = 1'b0;
    for (int v = 0; v < NumVecUsed; v++) vec_masked[v] = 1'b1;
    check_table_reset();
    finish_test("msix_reset_clears_table", fails_at_start);

    check(posted.num() == 0, "posted entries never written");
    $display("tb_cpl: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_cpl: failures");
    $finish;
  end

endmodule
