// Testbench of interrupt coalescing through the MSI-X block, against a model
module tb_coal;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int NumVec = Cfg.num_vec;
  localparam int NumFn = Cfg.num_fn;
  localparam int VecPerFn = NumVec / NumFn;
  localparam int TickCycles = 2000;
  localparam int TestFns = 4;
  localparam int TestVecs = TestFns * VecPerFn;
  localparam int Pass = NumVec;
  localparam int Window = 2 * Pass + 100;
  localparam int QuietBefore = 100;
  localparam int MaxLatency = Window + 200;
  localparam int WatchdogCycles = 400000;
  localparam logic [31:0] DataTag = 32'hC0DE_0000;

  logic clk;
  logic rst_n;
  longint cycle;

  // DUT ports
  logic raise_valid;
  logic raise_ready;
  logic [VecW-1:0] raise_vec;
  logic [FnW-1:0] raise_fn;
  logic msg_valid;
  logic msg_ready;
  tnv_hwr_req_t msg;
  logic mmio_valid;
  logic mmio_ready;
  tnv_mmio_req_t mmio_req;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic [NumFn-1:0] fn_live;
  logic msix_ctl_valid;
  logic [FnW-1:0] msix_ctl_fn;
  tnv_be_msix_t msix_ctl;
  logic [15:0] coalesce[NumFn];
  logic [NumVec-1:0] vec_cd;
  tnv_be_fn_t fn_map[NumFn];
  tnv_fn_pkg::tnv_vec_owner_t vec_owner[NumVec];

  // Every function gets VecPerFn vectors in order, as FN_CONFIG could lay them out
  for (genvar f = 0; f < NumFn; f++) begin : g_map
    always_comb begin
      fn_map[f] = '0;
      fn_map[f].vec_base = VecW'(f * VecPerFn);
      fn_map[f].vec_count = VecW'(VecPerFn);
      fn_map[f].valid = 1'b1;
    end
  end
  for (genvar v = 0; v < NumVec; v++) begin : g_owner
    assign vec_owner[v] = '{valid: (v < NumFn * VecPerFn), first: (v % VecPerFn == 0), fn: FnW'(v / VecPerFn)};
  end

  tnv_cpl_msix #(
      .Cfg(Cfg),
      .CoalTickCycles(TickCycles)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .raise_valid(raise_valid),
      .raise_ready(raise_ready),
      .raise_vec(raise_vec),
      .raise_fn(raise_fn),
      .msg_valid(msg_valid),
      .msg_ready(msg_ready),
      .msg(msg),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .fn_live(fn_live),
      .fn_map(fn_map),
      .vec_owner(vec_owner),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .coalesce(coalesce),
      .vec_cd(vec_cd)
  );

  // Scoreboard totals
  int checks_failed;
  int tests_passed;
  int tests_failed;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_coal: %s", what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycles since reset, the time base of the 100 us ticks
  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("tb_coal: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_coal: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic int tick_of(input longint c);
    return int'(c / TickCycles);
  endfunction

  // No request starts near a tick, so the model knows which tick an entry
  // falls in and that a timer message was decided in the pass after a tick
  function automatic bit quiet(input longint c);
    longint phase;
    phase = c % TickCycles;
    return phase >= TickCycles - QuietBefore || phase < Window;
  endfunction

  // Model
  bit m_live[NumFn];
  bit m_en[NumFn];
  bit m_fn_mask[NumFn];
  bit m_ready[NumFn];
  bit m_mask[NumVec];
  bit m_pend[NumVec];
  bit m_cd[NumVec];
  int m_thr[NumFn];
  int m_time[NumFn];
  int m_count[NumVec];
  int m_first[NumVec];
  longint m_owed[NumVec][$];
  int m_sent[NumVec];

  // In the stress phase requests ignore the ticks. A vector may then never
  // have more messages than entries, and its last entry must be followed by
  // a message.
  bit stress;
  int s_credit[NumVec];
  longint s_last_entry[NumVec];
  longint s_last_msg[NumVec];

  function automatic int fn_of(input int v);
    return v / VecPerFn;
  endfunction

  function automatic bit m_on(input int v);
    return m_en[fn_of(v)] && m_live[fn_of(v)];
  endfunction

  function automatic bit m_coal(input int v);
    int f;
    f = fn_of(v);
    return m_ready[f] && m_thr[f] != 0 && m_time[f] != 0 && !m_cd[v] && (v % VecPerFn) != 0;
  endfunction

  function automatic void m_due(input int v, input longint when);
    if (!m_on(v)) return;
    if (m_mask[v] || m_fn_mask[fn_of(v)]) m_pend[v] = 1'b1;
    else m_owed[v].push_back(when);
  endfunction

  function automatic void m_entry(input int v, input longint when);
    if (!m_on(v)) return;
    if (stress) begin
      s_credit[v]++;
      s_last_entry[v] = when;
      return;
    end
    if (!m_coal(v)) begin
      m_due(v, when);
      return;
    end
    m_count[v]++;
    if (m_count[v] == 1) m_first[v] = tick_of(when);
    if (m_count[v] == m_thr[fn_of(v)] + 1) begin
      m_count[v] = 0;
      m_due(v, when);
    end
  endfunction

  // Timer decisions at each tick
  always @(posedge clk) begin
    if (rst_n && !stress && cycle > 0 && cycle % TickCycles == 0) begin
      for (int v = 0; v < TestVecs; v++) begin
        if (m_count[v] != 0 && m_coal(v) && tick_of(cycle) - m_first[v] >= m_time[fn_of(v)]) begin
          m_count[v] = 0;
          m_due(v, cycle);
        end
      end
    end
  end

  // Messages
  always @(posedge clk) begin
    if (rst_n && msg_valid && msg_ready) begin
      int v;
      v = int'(msg.data[15:0]);
      check(msg.msi && msg.data[31:16] == DataTag[31:16] && v < TestVecs, $sformatf(
            "message %h to %h is not one of ours", msg.data, msg.addr));
      if (v < TestVecs) begin
        check(msg.fn == FnW'(fn_of(v)), $sformatf("vector %0d message with function %0d", v, msg.fn
              ));
        check(msg.addr == 64'hFEE0_0000 + 64'(4 * v), $sformatf(
              "vector %0d message to %h", v, msg.addr));
        if (stress) begin
          check(s_credit[v] != 0, $sformatf(
                "vector %0d message at cycle %0d, more messages than entries", v, cycle));
          s_credit[v]--;
          s_last_msg[v] = cycle;
        end else if (m_owed[v].size() == 0) begin
          check(0, $sformatf("vector %0d message at cycle %0d with none due", v, cycle));
        end else begin
          longint due;
          due = m_owed[v].pop_front();
          check(cycle - due <= MaxLatency, $sformatf(
                "vector %0d message at cycle %0d, due since %0d", v, cycle, due));
        end
        m_sent[v]++;
      end
    end
  end

  always @(posedge clk) begin
    for (int v = 0; v < TestVecs; v++) begin
      if (m_owed[v].size() != 0 && cycle - m_owed[v][0] > MaxLatency) begin
        check(0, $sformatf("vector %0d message due at %0d not sent by %0d", v, m_owed[v][0], cycle
              ));
        void'(m_owed[v].pop_front());
      end
    end
  end

  // Request driver: entries go in at the model when the block takes them
  int rq[$];

  assign raise_fn = FnW'(fn_of(int'(raise_vec)));

  always @(posedge clk) begin
    if (!rst_n) begin
      raise_valid <= 1'b0;
      raise_vec   <= '0;
    end else begin
      if (raise_valid && raise_ready) begin
        m_entry(int'(raise_vec), cycle);
        void'(rq.pop_front());
      end
      if (!raise_valid || raise_ready) begin
        raise_valid <= rq.size() != 0 && (stress || !quiet(cycle + 1));
        if (rq.size() != 0) raise_vec <= VecW'(rq[0]);
      end
    end
  end

  // Message path backpressure, some of the time
  bit slow_msg;

  always @(posedge clk) begin
    msg_ready <= !slow_msg || ($urandom_range(3) != 0);
  end

  // Register accesses
  task automatic mmio_access(input int f, input logic [15:0] addr, input bit write,
                             input logic [31:0] wdata, output logic [31:0] rdata);
    mmio_req   <= '{fn: FnW'(f), addr: AxilAddrW'(addr), write: write, wdata: wdata, wstrb: 4'hF};
    mmio_valid <= 1'b1;
    @(posedge clk);
    while (!mmio_ready) @(posedge clk);
    mmio_valid <= 1'b0;
    while (!mmio_rsp_valid) @(posedge clk);
    rdata = mmio_rsp.rdata;
  endtask

  task automatic mmio_write(input int f, input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    mmio_access(f, addr, 1'b1, wdata, unused);
  endtask

  task automatic set_mask(input int v, input bit masked);
    mmio_write(fn_of(v), 16'h400C + 16'(16 * (v % VecPerFn)), {31'h0, masked});
    m_mask[v] = masked;
    if (!masked && m_pend[v] && m_on(v) && !m_fn_mask[fn_of(v)]) begin
      m_pend[v] = 1'b0;
      m_owed[v].push_back(cycle);
    end
  endtask

  task automatic check_pba(input int v);
    logic [31:0] rd;
    int local_v;
    local_v = v % VecPerFn;
    mmio_access(fn_of(v), 16'h6000 + 16'(4 * (local_v / 32)), 1'b0, '0, rd);
    check(rd[local_v%32] == m_pend[v], $sformatf(
          "vector %0d pending bit %0b, model %0b", v, rd[local_v%32], m_pend[v]));
  endtask

  task automatic msix_control(input int f, input bit enable, input bit fn_mask);
    msix_ctl_valid <= 1'b1;
    msix_ctl_fn <= FnW'(f);
    msix_ctl <= '0;
    msix_ctl.msix_enable <= enable;
    msix_ctl.fn_mask <= fn_mask;
    @(posedge clk);
    msix_ctl_valid <= 1'b0;
    @(posedge clk);
    m_en[f] = enable;
    m_fn_mask[f] = fn_mask;
    if (!fn_mask && enable && m_live[f]) begin
      for (int v = f * VecPerFn; v < (f + 1) * VecPerFn; v++) begin
        if (m_pend[v] && !m_mask[v]) begin
          m_pend[v] = 1'b0;
          m_owed[v].push_back(cycle);
        end
      end
    end
  endtask

  // Settings change only with nothing gathered, except where a test turns
  // coalescing off to flush what was gathered
  task automatic set_coalesce(input int f, input int thr, input int ticks);
    coalesce[f] <= {8'(ticks), 8'(thr)};
    @(posedge clk);
    m_thr[f]  = thr;
    m_time[f] = ticks;
    for (int v = f * VecPerFn; v < (f + 1) * VecPerFn; v++) begin
      if (m_count[v] != 0 && !m_coal(v)) begin
        m_count[v] = 0;
        m_due(v, cycle);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_cd(input int v, input bit cd);
    vec_cd[v] <= cd;
    @(posedge clk);
    m_cd[v] = cd;
    if (m_count[v] != 0 && !m_coal(v)) begin
      m_count[v] = 0;
      m_due(v, cycle);
    end
    repeat (4) @(posedge clk);
  endtask

  // Coalescing of a function starts within two scan passes of it going live
  task automatic set_live(input int f, input bit live);
    fn_live[f] <= live;
    @(posedge clk);
    m_live[f] = live;
    if (!live) begin
      m_ready[f] = 1'b0;
      for (int v = f * VecPerFn; v < (f + 1) * VecPerFn; v++) m_count[v] = 0;
    end else begin
      repeat (2 * Pass + 20) @(posedge clk);
      m_ready[f] = 1'b1;
    end
  endtask

  task automatic send(input int v, input int n);
    repeat (n) rq.push_back(v);
  endtask

  function automatic int gathered();
    int n;
    n = rq.size() + int'(raise_valid);
    for (int v = 0; v < TestVecs; v++) n += m_owed[v].size();
    return n;
  endfunction

  task automatic drain();
    while (gathered() != 0) @(posedge clk);
    repeat (60) @(posedge clk);
  endtask

  task automatic wait_ticks(input int n);
    repeat (n * TickCycles) @(posedge clk);
  endtask

  task automatic expect_count(input int v, input int sent_before, input int n, input string what);
    check(m_sent[v] - sent_before == n, $sformatf(
          "%s: vector %0d sent %0d messages, expected %0d", what, v, m_sent[v] - sent_before, n));
  endtask

  task automatic finish_test(input string name, input int failed_before);
    if (checks_failed == failed_before) begin
      tests_passed++;
      $display("tb_coal: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_coal: FAIL %s", name);
    end
  endtask

  initial begin
    int fails_at_start;
    int sent0;

    rst_n = 1'b0;
    mmio_valid = 1'b0;
    mmio_req = '0;
    msix_ctl_valid = 1'b0;
    msix_ctl_fn = '0;
    msix_ctl = '0;
    fn_live = '0;
    vec_cd = '0;
    slow_msg = 1'b0;
    for (int f = 0; f < NumFn; f++) coalesce[f] = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Table entries of the test functions, unmasked
    for (int v = 0; v < TestVecs; v++) begin
      mmio_write(fn_of(v), 16'h4000 + 16'(16 * (v % VecPerFn)), 32'hFEE0_0000 + 32'(4 * v));
      mmio_write(fn_of(v), 16'h4008 + 16'(16 * (v % VecPerFn)), DataTag | 32'(v));
      set_mask(v, 1'b0);
    end
    for (int f = 0; f < TestFns; f++) begin
      msix_control(f, 1'b1, 1'b0);
      fn_live[f] <= 1'b1;
      m_live[f] = 1'b1;
    end
    repeat (2 * Pass + 20) @(posedge clk);
    for (int f = 0; f < TestFns; f++) m_ready[f] = 1'b1;

    // Defaults: a message per entry
    fails_at_start = checks_failed;
    sent0 = m_sent[5];
    send(5, 6);
    drain();
    expect_count(5, sent0, 6, "defaults");
    finish_test("coal_defaults", fails_at_start);

    // A vector never raised before starts with no entries counted
    fails_at_start = checks_failed;
    set_coalesce(2, 3, 200);
    sent0 = m_sent[2 * VecPerFn + 5];
    send(2 * VecPerFn + 5, 1);
    drain();
    expect_count(2 * VecPerFn + 5, sent0, 0, "first entry of a vector never written");
    send(2 * VecPerFn + 5, 2);
    drain();
    expect_count(2 * VecPerFn + 5, sent0, 0, "three entries of a vector never written");
    set_coalesce(2, 0, 0);
    drain();
    expect_count(2 * VecPerFn + 5, sent0, 1, "gathered entries after coalescing is off");
    finish_test("coal_unwritten", fails_at_start);

    // Threshold of 4 entries, time far off
    fails_at_start = checks_failed;
    set_coalesce(0, 3, 200);
    sent0 = m_sent[1];
    send(1, 8);
    drain();
    expect_count(1, sent0, 2, "threshold");
    send(1, 2);
    drain();
    expect_count(1, sent0, 2, "below threshold");
    set_coalesce(0, 0, 0);
    drain();
    expect_count(1, sent0, 3, "turned off with entries gathered");
    finish_test("coal_threshold", fails_at_start);

    // Time of 2 ticks with a threshold that is not reached
    fails_at_start = checks_failed;
    set_coalesce(0, 100, 2);
    sent0 = m_sent[2];
    send(2, 3);
    drain();
    expect_count(2, sent0, 0, "sent0 the time");
    wait_ticks(3);
    drain();
    expect_count(2, sent0, 1, "time expiry");
    finish_test("coal_time", fails_at_start);

    // CD set on one vector, the admin vectors of two functions
    fails_at_start = checks_failed;
    set_coalesce(0, 3, 2);
    set_coalesce(1, 3, 2);
    set_cd(3, 1'b1);
    sent0 = m_sent[3];
    send(3, 5);
    drain();
    expect_count(3, sent0, 5, "CD set");
    sent0 = m_sent[0];
    send(0, 5);
    drain();
    expect_count(0, sent0, 5, "admin vector of function 0");
    sent0 = m_sent[VecPerFn];
    send(VecPerFn, 5);
    drain();
    expect_count(VecPerFn, sent0, 5, "admin vector of function 1");
    set_cd(3, 1'b0);
    sent0 = m_sent[3];
    send(3, 5);
    drain();
    expect_count(3, sent0, 1, "CD cleared");
    wait_ticks(3);
    drain();
    expect_count(3, sent0, 2, "CD cleared, rest by time");
    finish_test("coal_disable_admin", fails_at_start);

    // Vector mask and function mask hold a due message in the pending bit
    fails_at_start = checks_failed;
    set_coalesce(0, 1, 2);
    set_mask(4, 1'b1);
    sent0 = m_sent[4];
    send(4, 2);
    drain();
    check(m_pend[4], "model: threshold on a masked vector sets pending");
    check_pba(4);
    expect_count(4, sent0, 0, "masked");
    set_mask(4, 1'b0);
    drain();
    check_pba(4);
    expect_count(4, sent0, 1, "unmasked");
    send(4, 1);
    drain();
    set_mask(4, 1'b1);
    wait_ticks(3);
    drain();
    check_pba(4);
    expect_count(4, sent0, 1, "time expiry while masked");
    set_mask(4, 1'b0);
    drain();
    check_pba(4);
    expect_count(4, sent0, 2, "unmasked after time expiry");
    msix_control(0, 1'b1, 1'b1);
    send(4, 2);
    drain();
    check_pba(4);
    expect_count(4, sent0, 2, "function masked");
    msix_control(0, 1'b1, 1'b0);
    drain();
    check_pba(4);
    expect_count(4, sent0, 3, "function unmasked");
    finish_test("coal_mask_pending", fails_at_start);

    // Several vectors and functions at once, with the message path slowed
    fails_at_start = checks_failed;
    slow_msg = 1'b1;
    set_coalesce(0, 3, 2);
    set_coalesce(1, 0, 5);
    set_coalesce(2, 7, 1);
    set_coalesce(3, 255, 3);
    set_cd(2 * VecPerFn + 5, 1'b1);
    for (int i = 0; i < 1500; i++) begin
      rq.push_back($urandom_range(TestVecs - 1));
      if ($urandom_range(7) == 0) repeat ($urandom_range(40)) @(posedge clk);
    end
    while (rq.size() != 0) @(posedge clk);
    wait_ticks(4);
    drain();
    for (int v = 0; v < TestVecs; v++) begin
      check(m_count[v] == 0, $sformatf("vector %0d: %0d entries still gathered", v, m_count[v]));
    end
    slow_msg = 1'b0;
    finish_test("coal_several", fails_at_start);

    // Requests in the passes after the ticks, against the scan's visits
    fails_at_start = checks_failed;
    set_coalesce(0, 1, 1);
    set_coalesce(1, 2, 1);
    stress = 1'b1;
    for (int i = 0; i < 4000; i++) begin
      int pick;
      pick = $urandom_range(7);
      rq.push_back((pick < 4) ? 1 + pick : VecPerFn + pick - 3);
      if ($urandom_range(15) == 0) repeat ($urandom_range(20)) @(posedge clk);
    end
    while (rq.size() != 0 || raise_valid) @(posedge clk);
    wait_ticks(3);
    for (int v = 0; v < TestVecs; v++) begin
      check(s_last_msg[v] >= s_last_entry[v], $sformatf(
            "vector %0d: entry at %0d with no message after it", v, s_last_entry[v]));
    end
    stress = 1'b0;
    finish_test("coal_scan_race", fails_at_start);

    // A function that goes down loses what it gathered and starts again from 0
    fails_at_start = checks_failed;
    set_coalesce(3, 0, 0);
    drain();
    set_cd(2 * VecPerFn + 5, 1'b0);
    set_coalesce(2, 3, 100);
    sent0 = m_sent[2*VecPerFn+1];
    send(2 * VecPerFn + 1, 2);
    drain();
    set_live(2, 1'b0);
    send(2 * VecPerFn + 1, 3);
    drain();
    set_live(2, 1'b1);
    send(2 * VecPerFn + 1, 3);
    drain();
    expect_count(2 * VecPerFn + 1, sent0, 0, "after the function came back");
    send(2 * VecPerFn + 1, 1);
    drain();
    expect_count(2 * VecPerFn + 1, sent0, 1, "after the function came back");
    finish_test("coal_fn_reset", fails_at_start);

    set_coalesce(0, 0, 0);
    set_coalesce(1, 0, 0);
    set_coalesce(2, 0, 0);
    drain();
    for (int v = 0; v < TestVecs; v++) begin
      check(m_count[v] == 0, $sformatf("vector %0d: %0d entries never sent", v, m_count[v]));
      check(!m_pend[v], $sformatf("vector %0d left pending", v));
    end

    $display("tb_coal: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_coal: failures");
    $finish;
  end

endmodule
