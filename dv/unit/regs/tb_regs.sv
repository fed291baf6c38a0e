// Directed testbench of tnv_regs with queue context, MMIO and event stand-ins
module tb_regs;
  import tnv_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_CLIENT;
  localparam int ResultLatency = 5;
  localparam int WatchdogCycles = 100000;
  localparam int DoorbellBudget = 2;
  localparam int NumQueues = 65;
  localparam int SeqSettleCycles = 4;

  logic clk;
  logic rst_n;
  longint cycle;

  tnv_axil_req_t s_axil_req;
  tnv_axil_rsp_t s_axil_rsp;
  logic qop_valid;
  logic qop_ready;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic mmio_valid;
  logic mmio_ready;
  tnv_mmio_req_t mmio_req;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic event_valid;
  logic event_ready;
  tnv_event_t event_out;
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic seq_req_valid;
  logic seq_req_ready;
  tnv_seq_t seq_req;
  logic seq_done_valid;
  tnv_seq_t seq_done;
  logic [Cfg.num_fn-1:0] fn_flr;
  logic [Cfg.num_fn-1:0] fn_stop;
  tnv_be_fn_t fn_map[Cfg.num_fn];

  tnv_be_fn_t map_entry;

  assign fn_map[0] = map_entry;
  logic cfs_set_all;
  logic cfs_set_valid;
  logic [FnW-1:0] cfs_set_fn;
  logic [Cfg.num_fn-1:0] regs_fn_busy;

  tnv_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .event_valid(event_valid),
      .event_ready(event_ready),
      .event_out(event_out),
      .fn_ctl(fn_ctl),
      .seq_req_valid(seq_req_valid),
      .seq_req_ready(seq_req_ready),
      .seq_req(seq_req),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .fn_flr(fn_flr),
      .fn_stop(fn_stop),
      .fn_map(fn_map),
      .cfs_set_all(cfs_set_all),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn),
      .regs_fn_busy(regs_fn_busy)
  );

  int checks_failed;
  int tests_passed;
  int tests_failed;

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_regs: %s", what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_regs: watchdog expired at cycle %0d", cycle);
      $display("tb_regs: %0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "tb_regs: hung");
    end
  end

  // Queue context stand-in: queues exist once created, doorbell values are
  // checked against the size only
  typedef struct {
    tnv_qres_t res;
    longint due;
  } result_t;

  result_t results[$];
  tnv_qop_t ops[$];
  longint op_cycle[$];
  bit sq_valid[NumQueues];
  bit cq_valid[NumQueues];
  int sq_size[NumQueues];
  int cq_size[NumQueues];
  int qop_ready_pct;
  int result_latency;
  int clears[NumQueues];
  bit create_fail;

  function automatic tnv_qres_t apply_op(input tnv_qop_t op);
    tnv_qres_t r;
    r = '0;
    r.src = QsrcRegs;
    r.op = op.op;
    r.sq = op.sq;
    r.cq = op.cq;
    r.tag = op.tag;
    r.err = QerrNone;
    unique case (op.op)
      QopCreateCq: begin
        if (create_fail || cq_valid[op.cq]) r.err = QerrInUse;
        else begin
          cq_valid[op.cq] = 1'b1;
          cq_size[op.cq]  = int'(op.qsize_m1) + 1;
        end
      end
      QopCreateSq: begin
        if (sq_valid[op.sq]) r.err = QerrInUse;
        else if (!cq_valid[op.cq]) r.err = QerrNoQueue;
        else begin
          sq_valid[op.sq] = 1'b1;
          sq_size[op.sq]  = int'(op.qsize_m1) + 1;
        end
      end
      QopSqDoorbell: begin
        if (op.sq >= NumQueues || !sq_valid[op.sq]) r.err = QerrInvalidDoorbell;
        else if (int'(op.value) >= sq_size[op.sq]) r.err = QerrInvalidValue;
      end
      QopCqDoorbell: begin
        if (op.cq >= NumQueues || !cq_valid[op.cq]) r.err = QerrInvalidDoorbell;
        else if (int'(op.value) >= cq_size[op.cq]) r.err = QerrInvalidValue;
      end
      QopClear: begin
        check(op.sq == op.cq, "clear names one queue number");
        if (op.sq < NumQueues) begin
          clears[op.sq]++;
          sq_valid[op.sq] = 1'b0;
          cq_valid[op.cq] = 1'b0;
        end
      end
      default: begin
        checks_failed++;
        $error("tb_regs: unexpected operation %s", op.op.name());
      end
    endcase
    return r;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_ready <= 1'b0;
      qres_valid <= 1'b0;
      qres <= '0;
    end else begin
      if (qop_valid && qop_ready) begin
        ops.push_back(qop);
        op_cycle.push_back(cycle);
        results.push_back('{res: apply_op(qop), due: cycle + 64'(result_latency)});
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

  // The busy level covers every operation from the output register to its
  // result, and the creation between its two operations
  bit creating;

  always @(posedge clk) begin
    if (rst_n) begin
      if (qop_valid || results.size() > 0 || qres_valid || creating) begin
        check(regs_fn_busy[0], $sformatf("busy level low with %0d operations open",
                                         results.size() + int'(qop_valid)));
      end
      if (qop_valid && qop.op == QopCreateCq) creating = 1'b1;
      if (qres_valid && (qres.op == QopCreateSq || qres.err != QerrNone)) creating = 1'b0;
    end else begin
      creating = 1'b0;
    end
  end

  // MMIO stand-in: reads return a pattern of the offset
  tnv_mmio_req_t mmio_seen[$];
  int mmio_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mmio_ready <= 1'b0;
      mmio_rsp_valid <= 1'b0;
      mmio_rsp <= '0;
      mmio_wait <= -1;
    end else begin
      mmio_rsp_valid <= 1'b0;
      if (mmio_valid && mmio_ready) begin
        mmio_seen.push_back(mmio_req);
        mmio_wait  <= 3;
        mmio_ready <= 1'b0;
      end else if (mmio_wait > 0) begin
        mmio_wait <= mmio_wait - 1;
      end else if (mmio_wait == 0) begin
        mmio_rsp_valid <= 1'b1;
        mmio_rsp.rdata <= {16'hA5A5, mmio_seen[$].addr};
        mmio_rsp.err <= 1'b0;
        mmio_wait <= -1;
      end else begin
        mmio_ready <= $urandom_range(1);
      end
    end
  end

  // Event sink
  tnv_event_t events[$];
  int event_ready_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_ready <= 1'b0;
    end else begin
      if (event_valid && event_ready) events.push_back(event_out);
      event_ready <= ($urandom_range(99) < event_ready_pct);
    end
  end

  // Reset unit stand-in: takes sequence requests and sends done reports when
  // a test asks for them
  tnv_seq_t seq_reqs[$];
  longint seq_req_at[$];
  int seq_ready_pct;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_req_ready <= 1'b0;
    end else begin
      if (seq_req_valid && seq_req_ready) begin
        seq_reqs.push_back(seq_req);
        seq_req_at.push_back(cycle);
      end
      seq_req_ready <= ($urandom_range(99) < seq_ready_pct);
    end
  end

  task automatic send_done(input tnv_seq_e kind);
    // tnv_rst has cleared the function's queues by the time it reports a reset
    if (kind != SeqShutdown) begin
      for (int q = 0; q < NumQueues; q++) begin
        sq_valid[q] = 1'b0;
        cq_valid[q] = 1'b0;
      end
    end
    @(posedge clk);
    seq_done_valid <= 1'b1;
    seq_done <= '{kind: kind, fn: '0};
    @(posedge clk);
    seq_done_valid <= 1'b0;
  endtask

  // AXI-Lite master
  longint w_taken_at;

  task automatic axil_write(input logic [FnW-1:0] fn, input logic [15:0] addr,
                            input logic [31:0] data, input logic [3:0] strb,
                            output logic [1:0] resp);
    @(posedge clk);
    s_axil_req.aw_valid <= 1'b1;
    s_axil_req.aw <= '{addr: addr, prot: '0, user: fn};
    s_axil_req.w_valid <= 1'b1;
    s_axil_req.w_data <= data;
    s_axil_req.w_strb <= strb;
    s_axil_req.b_ready <= 1'b1;
    do @(posedge clk); while (!(s_axil_rsp.aw_ready && s_axil_rsp.w_ready));
    w_taken_at = cycle;
    s_axil_req.aw_valid <= 1'b0;
    s_axil_req.w_valid  <= 1'b0;
    while (!s_axil_rsp.b_valid) @(posedge clk);
    resp = s_axil_rsp.b_resp;
    s_axil_req.b_ready <= 1'b0;
  endtask

  task automatic axil_read(input logic [FnW-1:0] fn, input logic [15:0] addr,
                           output logic [31:0] data, output logic [1:0] resp);
    @(posedge clk);
    s_axil_req.ar_valid <= 1'b1;
    s_axil_req.ar <= '{addr: addr, prot: '0, user: fn};
    s_axil_req.r_ready <= 1'b1;
    do @(posedge clk); while (!s_axil_rsp.ar_ready);
    s_axil_req.ar_valid <= 1'b0;
    while (!s_axil_rsp.r_valid) @(posedge clk);
    data = s_axil_rsp.r_data;
    resp = s_axil_rsp.r_resp;
    s_axil_req.r_ready <= 1'b0;
  endtask

  // A CC write's sequence request leaves from a register after the write, so
  // we wait until tnv_rst has taken it
  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write('0, addr, data, 4'hF, resp);
    check(resp == AxiRespOkay, $sformatf("write %h answered %b", addr, resp));
    @(posedge clk);
    while (seq_req_valid) @(posedge clk);
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read('0, addr, data, resp);
    check(resp == AxiRespOkay, $sformatf("read %h answered %b", addr, resp));
    check(data == expected, $sformatf("read %h gave %h, expected %h", addr, data, expected));
  endtask

  // Takes the write and read handshakes of accesses already presented
  task automatic take_both(output bit write_was_first);
    bit w_done;
    bit r_done;
    w_done = 1'b0;
    r_done = 1'b0;
    write_was_first = 1'b0;
    while (!(w_done && r_done)) begin
      @(posedge clk);
      if (!w_done && s_axil_rsp.aw_ready) begin
        check(s_axil_rsp.w_ready, "AW and W taken together");
        w_done = 1'b1;
        write_was_first = !r_done;
        s_axil_req.aw_valid <= 1'b0;
        s_axil_req.w_valid  <= 1'b0;
      end
      if (!r_done && s_axil_rsp.ar_ready) begin
        check(!s_axil_rsp.aw_ready, "one access taken at a time");
        r_done = 1'b1;
        s_axil_req.ar_valid <= 1'b0;
      end
    end
  endtask

  task automatic settle();
    repeat (20) @(posedge clk);
    while (results.size() > 0 || qop_valid) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  task automatic finish_test(input string name, input int failed_at_start);
    if (checks_failed == failed_at_start) begin
      tests_passed++;
      $display("tb_regs: PASS %s at cycle %0d", name, cycle);
    end else begin
      tests_failed++;
      $display("tb_regs: FAIL %s", name);
    end
  endtask

  task automatic enable(input logic [11:0] asqs, input logic [11:0] acqs);
    wr(16'h0024, {4'h0, acqs, 4'h0, asqs});
    wr(16'h0028, 32'h1234_5000);
    wr(16'h002C, 32'h0000_0007);
    wr(16'h0030, 32'h89AB_C000);
    wr(16'h0034, 32'h0000_0008);
    wr(16'h0014, 32'h0046_0801);
  endtask

  task automatic wait_ready(input bit value);
    logic [31:0] data;
    logic [ 1:0] resp;
    do axil_read('0, 16'h001C, data, resp); while (data[0] != value);
  endtask

  initial begin
    int failed_at_start;
    logic [31:0] data;
    logic [1:0] resp;
    int n;
    longint first_op;
    bit write_was_first;

    cycle = 0;
    rst_n = 1'b0;
    map_entry = tnv_fn_pkg::fn_reset_entry(Cfg, 0);
    s_axil_req = '0;
    cfs_set_all = 1'b0;
    cfs_set_valid = 1'b0;
    cfs_set_fn = '0;
    seq_done_valid = 1'b0;
    seq_done = '0;
    fn_flr = '0;
    fn_stop = '0;
    seq_ready_pct = 70;
    qop_ready_pct = 80;
    result_latency = ResultLatency;
    event_ready_pct = 80;
    create_fail = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      sq_valid[q] = 1'b0;
      cq_valid[q] = 1'b0;
      clears[q]   = 0;
    end
    repeat (3) @(posedge clk);
    s_axil_req.aw_valid <= 1'b1;
    s_axil_req.w_valid  <= 1'b1;
    s_axil_req.ar_valid <= 1'b1;
    @(posedge clk);
    check(!s_axil_rsp.aw_ready && !s_axil_rsp.w_ready && !s_axil_rsp.ar_ready,
          "readies low in reset");
    s_axil_req <= '0;
    rst_n <= 1'b1;

    // Reset values
    failed_at_start = checks_failed;
    rd_expect(16'h0000, 32'h1403_FFFF);
    rd_expect(16'h0004, 32'h0000_0020);
    rd_expect(16'h0008, 32'h0002_0000);
    rd_expect(16'h000C, 32'h0);
    rd_expect(16'h0010, 32'h0);
    rd_expect(16'h0014, 32'h0);
    rd_expect(16'h001C, 32'h0);
    rd_expect(16'h0020, 32'h0);
    rd_expect(16'h0024, 32'h0);
    rd_expect(16'h0028, 32'h0);
    rd_expect(16'h0030, 32'h0);
    rd_expect(16'h0800, 32'h0);
    rd_expect(16'h1000, 32'h0);
    wr(16'h000C, 32'hFFFF_FFFF);
    rd_expect(16'h000C, 32'h0);
    wr(16'h0000, 32'h0);
    rd_expect(16'h0000, 32'h1403_FFFF);
    finish_test("reset_values", failed_at_start);

    // Function numbers past the build
    failed_at_start = checks_failed;
    axil_read(5'd1, 16'h0000, data, resp);
    check(resp == AxiRespSlverr && data == '0, "read of function 1 gets SLVERR and 0");
    axil_write(5'd1, 16'h0024, 32'h000F_000F, 4'hF, resp);
    check(resp == AxiRespSlverr, "write of function 1 gets SLVERR");
    rd_expect(16'h0024, 32'h0);
    finish_test("function_range", failed_at_start);

    // Enable creates the admin CQ, then the admin SQ, then sets RDY
    failed_at_start = checks_failed;
    n = ops.size();
    enable(12'd15, 12'd31);
    wait_ready(1'b1);
    check(ops.size() == n + 2, "two operations at enable");
    if (ops.size() == n + 2) begin
      check(
          ops[n].op == QopCreateCq && ops[n].cq == '0 && ops[n].base == 64'h8_89AB_C000
            && ops[n].qsize_m1 == 16'd31 && ops[n].vec == '0 && ops[n].ien,
          "admin CQ create");
      check(
          ops[n+1].op == QopCreateSq && ops[n+1].sq == '0 && ops[n+1].cq == '0
            && ops[n+1].base == 64'h7_1234_5000 && ops[n+1].qsize_m1 == 16'd15
            && ops[n+1].prio == 2'b00,
          "admin SQ create");
    end
    check(fn_ctl[0].en && fn_ctl[0].rdy && fn_ctl[0].ams == 3'b001, "function control");
    check(fn_ctl[0].iosqes == 4'd6 && fn_ctl[0].iocqes == 4'd4, "queue entry sizes");
    rd_expect(16'h0014, 32'h0046_0801);
    rd_expect(16'h0028, 32'h1234_5000);
    rd_expect(16'h002C, 32'h0000_0007);
    finish_test("enable", failed_at_start);

    // Doorbells reach the queue contexts within the budget
    failed_at_start = checks_failed;
    qop_ready_pct   = 100;
    settle();
    n = ops.size();
    wr(16'h1000, 32'h0000_0005);
    first_op = w_taken_at;
    settle();
    check(ops.size() == n + 1, "one operation for the SQ doorbell");
    if (ops.size() == n + 1) begin
      check(ops[n].op == QopSqDoorbell && ops[n].sq == '0 && ops[n].value == 16'd5,
            "SQ 0 tail doorbell");
      check(op_cycle[n] - first_op <= DoorbellBudget, $sformatf(
            "doorbell took %0d cycles", op_cycle[n] - first_op));
    end
    n = ops.size();
    wr(16'h1004, 32'hFFFF_0003);
    settle();
    check(
        ops.size() == n + 1 && ops[n].op == QopCqDoorbell && ops[n].cq == '0
          && ops[n].value == 16'd3,
        "CQ 0 head doorbell uses bits 15:0");
    check(events.size() == 0, "no event for good doorbells");
    finish_test("doorbell", failed_at_start);

    // Doorbell values ignore the strobes
    failed_at_start = checks_failed;
    n = ops.size();
    axil_write('0, 16'h1000, 32'h0000_0004, 4'b1100, resp);
    check(resp == AxiRespOkay, $sformatf("SQ doorbell with strobes 1100b answered %b", resp));
    axil_write('0, 16'h1004, 32'hFFFF_0005, 4'b0000, resp);
    check(resp == AxiRespOkay, $sformatf("CQ doorbell with no strobes answered %b", resp));
    settle();
    check(ops.size() == n + 2, $sformatf("%0d of 2 doorbell operations", ops.size() - n));
    if (ops.size() == n + 2) begin
      check(ops[n].op == QopSqDoorbell && ops[n].value == 16'd4,
            $sformatf("SQ 0 tail %0d with strobes 1100b, expected 4", ops[n].value));
      check(ops[n+1].op == QopCqDoorbell && ops[n+1].value == 16'd5,
            $sformatf("CQ 0 head %0d with no strobes, expected 5", ops[n+1].value));
    end
    check(events.size() == 0, "no event for doorbells with partial strobes");
    finish_test("doorbell_strobes", failed_at_start);

    // Bad doorbells raise the Error event and leave no operation behind
    failed_at_start = checks_failed;
    qop_ready_pct = 80;
    n = ops.size();
    wr(16'h1000 + 16'(65 * 8), 32'h1);
    settle();
    check(ops.size() == n, "no operation for an absent queue");
    check(
        events.size() == 1 && events[0].event_info == AerInfoInvalidDoorbell
          && events[0].event_type == AerTypeError && events[0].log_page == LogPageError
          && events[0].fn == '0,
        "Invalid Doorbell Register for queue 65");
    events.delete();
    wr(16'h1000 + 16'(3 * 8), 32'h1);
    settle();
    check(events.size() == 1 && events[0].event_info == AerInfoInvalidDoorbell,
          "Invalid Doorbell Register for an SQ not created");
    events.delete();
    wr(16'h1000, 32'd16);
    settle();
    check(events.size() == 1 && events[0].event_info == AerInfoInvalidDoorbellValue,
          "Invalid Doorbell Write Value for a tail past the size");
    events.delete();
    finish_test("bad_doorbell", failed_at_start);

    // Back-pressure on the queue contexts and the event channel loses nothing
    failed_at_start = checks_failed;
    qop_ready_pct = 0;
    event_ready_pct = 0;
    n = ops.size();
    fork
      begin
        for (int i = 0; i < 6; i++) wr(16'h1000, 32'(i));
        for (int i = 0; i < 12; i++) wr(16'h1000 + 16'(100 * 8), 32'(i));
      end
      begin
        repeat (200) @(posedge clk);
        qop_ready_pct = 50;
        repeat (200) @(posedge clk);
        event_ready_pct = 30;
      end
    join
    settle();
    repeat (200) @(posedge clk);
    check(ops.size() == n + 6, $sformatf("%0d of 6 doorbells arrived", ops.size() - n));
    for (int i = 0; i < 6 && n + i < ops.size(); i++) begin
      check(ops[n+i].value == 16'(i), "doorbells in order");
    end
    check(events.size() == 12, $sformatf("%0d of 12 events arrived", events.size()));
    events.delete();
    qop_ready_pct   = 80;
    event_ready_pct = 80;
    finish_test("backpressure", failed_at_start);

    // Slow results with the event channel held: every bad doorbell raises its
    // own event even once more of them are in flight than events fit
    failed_at_start = checks_failed;
    qop_ready_pct = 100;
    event_ready_pct = 0;
    result_latency = 60;
    n = ops.size();
    fork
      for (int i = 0; i < 16; i++) wr(16'h1000, 32'd16 + 32'(i));
      begin
        repeat (800) @(posedge clk);
        event_ready_pct = 100;
      end
    join
    settle();
    repeat (50) @(posedge clk);
    check(ops.size() == n + 16, $sformatf("%0d of 16 doorbells arrived", ops.size() - n));
    check(events.size() == 16, $sformatf("%0d of 16 events arrived", events.size()));
    foreach (events[i]) begin
      check(events[i].event_info == AerInfoInvalidDoorbellValue && events[i].fn == '0,
            $sformatf("event %0d is Invalid Doorbell Write Value", i));
    end
    events.delete();
    result_latency = ResultLatency;
    qop_ready_pct = 80;
    event_ready_pct = 80;
    finish_test("slow_results_held_events", failed_at_start);

    // MSI-X table accesses go to the completion unit
    failed_at_start = checks_failed;
    n = mmio_seen.size();
    wr(16'h4010, 32'hCAFE_0000);
    axil_read('0, 16'h6004, data, resp);
    check(mmio_seen.size() == n + 2, "two MMIO accesses");
    if (mmio_seen.size() == n + 2) begin
      check(
          mmio_seen[n].write && mmio_seen[n].addr == 16'h4010
            && mmio_seen[n].wdata == 32'hCAFE_0000 && mmio_seen[n].wstrb == 4'hF,
          "MMIO write");
      check(!mmio_seen[n+1].write && mmio_seen[n+1].addr == 16'h6004, "MMIO read");
    end
    check(resp == AxiRespOkay && data == 32'hA5A5_6004, "MMIO read data");
    finish_test("mmio", failed_at_start);

    // A read and a write presented together: the write goes first
    failed_at_start = checks_failed;
    @(posedge clk);
    s_axil_req.aw_valid <= 1'b1;
    s_axil_req.aw <= '{addr: 16'h0028, prot: '0, user: '0};
    s_axil_req.w_valid <= 1'b1;
    s_axil_req.w_data <= 32'h5555_5000;
    s_axil_req.w_strb <= 4'hF;
    s_axil_req.b_ready <= 1'b1;
    s_axil_req.ar_valid <= 1'b1;
    s_axil_req.ar <= '{addr: 16'h0028, prot: '0, user: '0};
    s_axil_req.r_ready <= 1'b1;
    take_both(write_was_first);
    check(write_was_first, "the write goes first");
    while (!s_axil_rsp.r_valid) @(posedge clk);
    check(s_axil_rsp.r_data == 32'h5555_5000, "read sees the write taken before it");
    s_axil_req <= '0;
    finish_test("write_first", failed_at_start);

    // A read that waits for its response slot goes before a later write
    // that waits for its own, when both slots free in the same cycle
    failed_at_start = checks_failed;
    @(posedge clk);
    s_axil_req.aw_valid <= 1'b1;
    s_axil_req.aw <= '{addr: 16'h0024, prot: '0, user: '0};
    s_axil_req.w_valid <= 1'b1;
    s_axil_req.w_data <= 32'h000F_000F;
    s_axil_req.w_strb <= 4'hF;
    s_axil_req.b_ready <= 1'b0;
    s_axil_req.r_ready <= 1'b0;
    do @(posedge clk); while (!s_axil_rsp.aw_ready);
    s_axil_req.aw_valid <= 1'b0;
    s_axil_req.w_valid <= 1'b0;
    s_axil_req.ar_valid <= 1'b1;
    s_axil_req.ar <= '{addr: 16'h001C, prot: '0, user: '0};
    do @(posedge clk); while (!s_axil_rsp.ar_ready);
    s_axil_req.ar_valid <= 1'b0;
    while (!(s_axil_rsp.b_valid && s_axil_rsp.r_valid)) @(posedge clk);
    s_axil_req.ar_valid <= 1'b1;
    s_axil_req.ar <= '{addr: 16'h0028, prot: '0, user: '0};
    @(posedge clk);
    s_axil_req.aw_valid <= 1'b1;
    s_axil_req.aw <= '{addr: 16'h0028, prot: '0, user: '0};
    s_axil_req.w_valid <= 1'b1;
    s_axil_req.w_data <= 32'h7777_7000;
    repeat (2) @(posedge clk);
    check(!s_axil_rsp.aw_ready && !s_axil_rsp.ar_ready, "no access taken while responses wait");
    s_axil_req.b_ready <= 1'b1;
    s_axil_req.r_ready <= 1'b1;
    take_both(write_was_first);
    check(!write_was_first, "the later write waits for the older read");
    while (!s_axil_rsp.r_valid) @(posedge clk);
    check(s_axil_rsp.r_data == 32'h5555_5000, "older read sees the value before the write");
    @(posedge clk);
    s_axil_req <= '0;
    rd_expect(16'h0028, 32'h7777_7000);
    finish_test("read_first", failed_at_start);

    // Controller reset: the write asks tnv_rst for the sequence, the function
    // drains with EN 0 and RDY 1, and RDY falls only at the done report
    failed_at_start = checks_failed;
    n = ops.size();
    seq_reqs.delete();
    wr(16'h0014, 32'h0046_0800);
    check(!fn_ctl[0].en, "EN falls at the write");
    check(seq_reqs.size() == 1 && seq_reqs[0].kind == SeqDisable && seq_reqs[0].fn == '0,
          "one disable request");
    wr(16'h1000, 32'h2);
    wr(16'h0014, 32'h0046_0801);
    repeat (50) @(posedge clk);
    rd_expect(16'h001C, 32'h1);
    check(fn_ctl[0].rdy && !fn_ctl[0].en, "RDY held while the reset drains");
    send_done(SeqDisable);
    wait_ready(1'b0);
    settle();
    rd_expect(16'h0014, 32'h0046_0800);
    check(ops.size() == n, "no queue operation from the registers during a reset");
    check(seq_reqs.size() == 1, "EN written during the drain starts nothing");
    check(events.size() == 0, "no event for a doorbell during the drain");
    finish_test("controller_reset", failed_at_start);

    // A refused enable sets CFS, and clearing EN undoes it at once
    failed_at_start = checks_failed;
    n = ops.size();
    wr(16'h0014, 32'h0046_0811);
    settle();
    rd_expect(16'h001C, 32'h2);
    check(ops.size() == n, "nothing created for a bad CC");
    n = ops.size();
    seq_reqs.delete();
    wr(16'h0014, 32'h0046_0800);
    rd_expect(16'h001C, 32'h0);
    settle();
    check(ops.size() == n && seq_reqs.size() == 0, "no reset sequence after a refused enable");
    wr(16'h0024, 32'h000F_0000);
    wr(16'h0014, 32'h0046_0801);
    settle();
    rd_expect(16'h001C, 32'h2);
    wr(16'h0014, 32'h0046_0800);
    finish_test("refused_enable", failed_at_start);

    // A failed admin queue creation also reports CFS
    failed_at_start = checks_failed;
    create_fail = 1'b1;
    enable(12'd7, 12'd7);
    settle();
    rd_expect(16'h001C, 32'h2);
    create_fail = 1'b0;
    wr(16'h0014, 32'h0046_0800);
    rd_expect(16'h001C, 32'h0);
    finish_test("create_failure", failed_at_start);

    // Shutdown: SHST is 01b from the write until tnv_rst reports it done
    failed_at_start = checks_failed;
    enable(12'd7, 12'd7);
    wait_ready(1'b1);
    seq_reqs.delete();
    wr(16'h0014, 32'h0046_4801);
    rd_expect(16'h001C, 32'h5);
    check(fn_ctl[0].shn == 2'b01, "SHN output");
    check(seq_reqs.size() == 1 && seq_reqs[0].kind == SeqShutdown, "one shutdown request");
    repeat (100) @(posedge clk);
    rd_expect(16'h001C, 32'h5);
    wr(16'h0014, 32'h0046_8801);
    check(seq_reqs.size() == 1, "a second SHN write starts nothing");
    send_done(SeqShutdown);
    rd_expect(16'h001C, 32'h9);
    wr(16'h1000, 32'h1);
    settle();
    check(ops.size() > 0 && ops[$].op == QopSqDoorbell, "doorbells still applied after a shutdown");
    @(posedge clk);
    cfs_set_valid <= 1'b1;
    cfs_set_fn <= '0;
    @(posedge clk);
    cfs_set_valid <= 1'b0;
    rd_expect(16'h001C, 32'hB);
    wr(16'h0014, 32'h0046_8800);
    check(seq_reqs.size() == 2 && seq_reqs[1].kind == SeqDisable, "disable after the shutdown");
    rd_expect(16'h001C, 32'hB);
    send_done(SeqDisable);
    wait_ready(1'b0);
    rd_expect(16'h001C, 32'h0);
    @(posedge clk);
    cfs_set_all <= 1'b1;
    @(posedge clk);
    cfs_set_all <= 1'b0;
    rd_expect(16'h001C, 32'h2);
    wr(16'h0014, 32'h0046_0811);
    wr(16'h0014, 32'h0046_0800);
    rd_expect(16'h001C, 32'h0);
    finish_test("shutdown_and_cfs", failed_at_start);

    // A write that clears EN and sets SHN together asks for the reset only
    failed_at_start = checks_failed;
    enable(12'd7, 12'd7);
    wait_ready(1'b1);
    seq_reqs.delete();
    wr(16'h0014, 32'h0046_4800);
    check(seq_reqs.size() == 1 && seq_reqs[0].kind == SeqDisable, "reset takes over");
    rd_expect(16'h001C, 32'h5);
    send_done(SeqDisable);
    wait_ready(1'b0);
    rd_expect(16'h001C, 32'h0);
    finish_test("disable_with_shutdown", failed_at_start);

    // A CC write's request waits in its register until tnv_rst takes it
    failed_at_start = checks_failed;
    wr(16'h0014, 32'h0046_0800);
    enable(12'd7, 12'd7);
    wait_ready(1'b1);
    seq_reqs.delete();
    seq_ready_pct = 0;
    fork
      wr(16'h0014, 32'h0046_0800);
      begin
        repeat (60) @(posedge clk);
        check(seq_reqs.size() == 0 && seq_req_valid && seq_req.kind == SeqDisable,
              "request held while tnv_rst is not ready");
        seq_ready_pct = 100;
      end
    join
    check(seq_reqs.size() == 1, "request taken once");
    seq_ready_pct = 70;
    send_done(SeqDisable);
    wait_ready(1'b0);
    finish_test("seq_backpressure", failed_at_start);

    // FLR: every access of the function gets SLVERR with no effect, and the
    // done report returns every register to its reset value
    failed_at_start = checks_failed;
    enable(12'd7, 12'd7);
    wait_ready(1'b1);
    wr(16'h0014, 32'h0046_4801);
    seq_reqs.delete();
    @(posedge clk);
    fn_flr[0] <= 1'b1;
    fn_stop[0] <= 1'b1;
    n = ops.size();
    first_op = longint'(mmio_seen.size());
    axil_read('0, 16'h0014, data, resp);
    check(resp == AxiRespSlverr && data == '0, "CC read in FLR gets SLVERR and 0");
    axil_read('0, 16'h0000, data, resp);
    check(resp == AxiRespSlverr && data == '0, "CAP read in FLR gets SLVERR and 0");
    axil_write('0, 16'h0024, 32'h0003_0003, 4'hF, resp);
    check(resp == AxiRespSlverr, "AQA write in FLR gets SLVERR");
    axil_write('0, 16'h0014, 32'h0046_0800, 4'hF, resp);
    check(resp == AxiRespSlverr, "CC write in FLR gets SLVERR");
    axil_write('0, 16'h1000, 32'h1, 4'hF, resp);
    check(resp == AxiRespSlverr, "doorbell in FLR gets SLVERR");
    axil_write('0, 16'h4000, 32'h1, 4'hF, resp);
    check(resp == AxiRespSlverr, "MSI-X write in FLR gets SLVERR");
    axil_read('0, 16'h6000, data, resp);
    check(resp == AxiRespSlverr && data == '0, "PBA read in FLR gets SLVERR");
    settle();
    check(ops.size() == n, "no queue operation in FLR");
    check(mmio_seen.size() == int'(first_op), "no MMIO access in FLR");
    check(seq_reqs.size() == 0, "no sequence request in FLR");
    check(fn_ctl[0].en, "CC kept until the register reset");
    send_done(SeqFlr);
    @(posedge clk);
    fn_flr[0] <= 1'b0;
    fn_stop[0] <= 1'b0;
    rd_expect(16'h0014, 32'h0);
    rd_expect(16'h001C, 32'h0);
    rd_expect(16'h0024, 32'h0);
    rd_expect(16'h0028, 32'h0);
    rd_expect(16'h002C, 32'h0);
    rd_expect(16'h0030, 32'h0);
    rd_expect(16'h0034, 32'h0);
    check(!fn_ctl[0].en && !fn_ctl[0].rdy && fn_ctl[0].shn == 2'b00, "function control reset");
    enable(12'd7, 12'd7);
    wait_ready(1'b1);
    finish_test("flr", failed_at_start);

    // Doorbells are ignored while the function is stopped
    failed_at_start = checks_failed;
    settle();
    n = ops.size();
    @(posedge clk);
    fn_stop[0] <= 1'b1;
    wr(16'h1000, 32'h1);
    wr(16'h1000 + 16'(65 * 8), 32'h1);
    settle();
    check(ops.size() == n, "no operation for a doorbell of a stopped function");
    check(events.size() == 0, "no event for a doorbell of a stopped function");
    @(posedge clk);
    fn_stop[0] <= 1'b0;
    wr(16'h1000, 32'h1);
    settle();
    check(ops.size() == n + 1, "doorbells applied again");
    finish_test("stopped_doorbells", failed_at_start);

    // FLR while the admin queue creation is held off by the queue contexts:
    // the busy level stays up until the creation's last result and the vector check
    failed_at_start = checks_failed;
    wr(16'h0014, 32'h0046_0800);
    send_done(SeqDisable);
    wait_ready(1'b0);
    seq_reqs.delete();
    settle();
    check(!regs_fn_busy[0], "busy level low when idle");
    qop_ready_pct = 0;
    enable(12'd7, 12'd7);
    repeat (5) @(posedge clk);
    check(regs_fn_busy[0], "busy level up once the creation starts");
    @(posedge clk);
    fn_flr[0] <= 1'b1;
    fn_stop[0] <= 1'b1;
    repeat (300) @(posedge clk);
    check(regs_fn_busy[0], "busy level up while the creation is held off in FLR");
    n = ops.size();
    qop_ready_pct = 100;
    while (creating) @(posedge clk);
    repeat (SeqSettleCycles + 3) @(posedge clk);
    check(ops.size() == n + 2, $sformatf("%0d of 2 creations issued", ops.size() - n));
    check(!regs_fn_busy[0], "busy level falls after the vector check");
    send_done(SeqFlr);
    @(posedge clk);
    fn_flr[0] <= 1'b0;
    fn_stop[0] <= 1'b0;
    rd_expect(16'h0014, 32'h0);
    rd_expect(16'h001C, 32'h0);
    finish_test("flr_during_enable", failed_at_start);

    // A vector move during the creation clears the pair and creates it again
    // on the new vector 0, once
    failed_at_start = checks_failed;
    qop_ready_pct = 100;
    n = ops.size();
    fork
      enable(12'd7, 12'd7);
      begin
        while (!(qop_valid && qop.op == QopCreateCq)) @(posedge clk);
        map_entry.vec_base <= 10'd9;
      end
    join
    wait_ready(1'b1);
    settle();
    check(ops.size() == n + 5, $sformatf("%0d of 5 operations for a move during the creation",
                                         ops.size() - n));
    if (ops.size() == n + 5) begin
      check(ops[n].op == QopCreateCq && ops[n].vec == 10'd0, "first admin CQ on vector 0");
      check(ops[n+1].op == QopCreateSq, "first admin SQ");
      check(ops[n+2].op == QopClear && ops[n+2].sq == '0, "admin pair cleared");
      check(ops[n+3].op == QopCreateCq && ops[n+3].vec == 10'd9 && ops[n+3].ien,
            $sformatf("admin CQ created again on vector %0d, expected 9", ops[n+3].vec));
      check(ops[n+4].op == QopCreateSq && ops[n+4].sq == '0, "admin SQ created again");
    end
    rd_expect(16'h001C, 32'h1);
    wr(16'h0014, 32'h0046_0800);
    send_done(SeqDisable);
    wait_ready(1'b0);
    finish_test("vector_move_in_enable", failed_at_start);

    // A move taken as CSTS.RDY is set reaches the map three cycles later. A
    // doorbell rung at once waits for the pair created again.
    failed_at_start = checks_failed;
    n = ops.size();
    fork
      enable(12'd7, 12'd7);
      begin
        while (!fn_ctl[0].rdy) @(posedge clk);
        @(posedge clk);
        map_entry.vec_base <= 10'd3;
      end
      begin
        while (!fn_ctl[0].rdy) @(posedge clk);
        axil_write('0, 16'h1000, 32'h0000_0002, 4'hF, resp);
      end
    join
    settle();
    check(ops.size() == n + 6, $sformatf("%0d of 6 operations for a move at RDY", ops.size() - n));
    if (ops.size() == n + 6) begin
      check(ops[n].op == QopCreateCq && ops[n].vec == 10'd9, "first admin CQ on vector 9");
      check(ops[n+2].op == QopClear, "admin pair cleared after RDY");
      check(ops[n+3].op == QopCreateCq && ops[n+3].vec == 10'd3,
            $sformatf("admin CQ created again on vector %0d, expected 3", ops[n+3].vec));
      check(ops[n+4].op == QopCreateSq, "admin SQ created again");
      check(ops[n+5].op == QopSqDoorbell && ops[n+5].value == 16'd2,
            "doorbell applied after the pair is created again");
    end
    check(events.size() == 0, "no event for the doorbell that waited");
    rd_expect(16'h001C, 32'h1);
    finish_test("vector_move_at_ready", failed_at_start);

    $display("tb_regs: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_regs: failures");
    $finish;
  end

endmodule
