  // Function manager: functions 1 and 2 beside function 0 (enterprise build)

  // Host of function f with I/O queues from io_base and vectors from vec_base
  task start_fn(int f, int io_base, int io_count, int vec_base, int vec_count, output tb_host h);
    tnv_pkg::tnv_be_rsp_t r = '0;
    tb_model m = new();
    m.ns = model.ns;
    m.ns_attached = model.ns_attached;
    m.io_q_count = io_count;
    m.vec_count = vec_count;
    m.nsq_alloc = io_count;
    m.ncq_alloc = io_count;
    h = new(host_mem, regions, m);
    h.fn = f;
    h.next_page = 64'h0000_0040_0000_0000 * longint'(f + 1);
    fn_hosts[f] = h;
    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 5'(f);
    r.payload.fn_cfg.io_q_base = 10'(io_base);
    r.payload.fn_cfg.io_q_count = 10'(io_count);
    r.payload.fn_cfg.vec_base = 10'(vec_base);
    r.payload.fn_cfg.vec_count = 10'(vec_count);
    r.payload.fn_cfg.tag_quota = 11'd256;
    r.payload.fn_cfg.valid = 1;
    be.outq.push_back(r);
    r = '0;
    r.kind = tnv_pkg::BeMsixControl;
    r.fn = 5'(f);
    r.payload.msix.msix_enable = 1;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
    fork
      h.poll();
    join_none
    h.enable(16, 16);
    h.setup_msix(vec_count);
  endtask

  // Admin command of a function whose outcome the test states itself
  task fn_admin_expect(tb_host h, tb_cmd c, bit [2:0] sct, bit [7:0] sc, string what);
    h.model.predict_admin(c);
    check(c.exp_sct == sct && c.exp_sc == sc,
          $sformatf("function %0d %s: the model predicts SCT %0d SC %02h, the specification %0d %02h", h.fn, what,
                    c.exp_sct, c.exp_sc, sct, sc));
    fn_admin(h, c);
    check(c.status.sct == sct && c.status.sc == sc,
          $sformatf("function %0d %s: SCT %0d SC %02h, expected %0d %02h", h.fn, what, c.status.sct, c.status.sc, sct,
                    sc));
  endtask

  task fn_pair(tb_host h, int q, int unsigned entries, int vec);
    tb_cmd c;
    c = tb_build::create_cq(q, entries, vec, 1);
    h.model.predict_admin(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_cq(q, c.sqe.dptr1, entries, vec, 1));
    fn_admin(h, c);
    c = tb_build::create_sq(q, entries, q);
    h.model.predict_admin(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_sq(q, c.sqe.dptr1, entries, q));
    fn_admin(h, c);
  endtask

  // Reads and Writes of function f on LBAs of its own, with its buffers marked as its own
  function tb_cmd fn_cmd(int f, int i);
    tb_cmd c = random_rw(2, 100000 + 300000 * longint'(f) + 16 * longint'(i), 16, 8192);
    foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = f;
    return c;
  endfunction

  task fn_traffic(tb_host h, int count, int first_q, int nq, ref tb_cmd sent[$]);
    for (int i = 0; i < count; i++) begin
      tb_cmd c = fn_cmd(h.fn, sent.size());
      sent.push_back(c);
      h.submit(c, first_q + i % nq);
    end
  endtask

  // An Error event of the function completes its outstanding AER
  task fn_expect_event(tb_host h, tb_cmd aer, bit [7:0] info, string what);
    bit [31:0] dw0 = tb_model::event_dw0(tnv_pkg::AerTypeError, info, tnv_pkg::LogPageError);
    h.wait_cmd(aer, 20000);
    check(aer.done, $sformatf("function %0d %s: the outstanding AER did not complete", h.fn, what));
    if (aer.done) begin
      check(aer.dw0 == dw0, $sformatf("function %0d %s: AER DW0 %08h, expected %08h", h.fn, what, aer.dw0, dw0));
    end
  endtask

  task fn_read_error_log(tb_host h);
    tb_cmd c = tb_build::firmware(tb_model::OpcGetLogPage, {4'h0, 12'd15, 8'h0, 8'h01});
    fn_admin(h, c);
    wait_cycles(100);
  endtask

  task fn_aer(tb_host h, output tb_cmd aer);
    aer = tb_build::aer();
    h.model.predict_admin(aer);
    h.submit(aer, 0);
    wait_cycles(200);
  endtask

  task fn_rd_expect(tb_host h, int unsigned addr, bit [31:0] expected, string what);
    bit [31:0] v;
    h.rd(addr, v);
    check(v == expected, $sformatf("function %0d %s: %04h reads %08h, expected %08h", h.fn, what, addr, v, expected));
  endtask

  task fn_pba_bit(tb_host h, int vec, output bit pending);
    bit [31:0] v;
    h.rd(RegMsixPba + 8 * (vec / 64) + 4 * ((vec % 64) / 32), v);
    pending = v[vec%32];
  endtask

  task fn_absent_access(int f, bit write, int unsigned addr);
    tb_axil_op op;
    access(f, write, addr, 32'h0000_0001, op);
    check(op.resp == tnv_pkg::AxiRespSlverr && (write || op.data == 32'h0),
          $sformatf("function %0d, not valid: %s of %04h answered %0d data %08h, expected SLVERR and 0", f,
                    write ? "write" : "read", addr, op.resp, op.data));
  endtask

  // Namespace 2 attached to functions 0 to 2; the default attaches it to 0 and 1
  task attach_ns2();
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeNsConfig;
    r.payload.ns.ns_index = 1;
    r.payload.ns.valid = 1;
    r.payload.ns.nsze = be_store[2].nsze;
    r.payload.ns.lbaf.lbads = 9;
    r.payload.ns.attach = 32'h7;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
  endtask

  task t_fn_isolation();
    tb_host h1, h2;
    tb_cmd c, aer;
    tb_cmd sent0[$], sent1[$], sent2[$];
    bit pending;
    bit [31:0] v;
    int unsigned sent_before;

    // Function 0 keeps the default of 64 queues and 65 vectors
    start(32, 32, 65);
    create_cq(1, 32, 1, 1, c);
    create_sq(1, 32, 1, c);
    create_cq(40, 32, 50, 1, c);
    create_sq(40, 32, 40, c);

    // Function 1: queues 64 to 71 of the pool, vectors 65 to 73. Function 2:
    // queues 72 to 75, vectors 74 to 78. Queue id 9 of function 1 would be
    // function 2's queue 1 if nothing checked it.
    start_fn(1, 64, 8, 65, 9, h1);
    start_fn(2, 72, 4, 74, 5, h2);
    attach_ns2();
    for (int q = 1; q <= 6; q++) fn_pair(h1, q, 16, q);
    for (int q = 1; q <= 3; q++) fn_pair(h2, q, 16, q);

    // Reads and Writes on every function at once
    fn_traffic(host, 40, 1, 1, sent0);
    for (int i = 0; i < 20; i++) begin
      c = fn_cmd(0, sent0.size());
      sent0.push_back(c);
      host.submit(c, 40);
    end
    fn_traffic(h1, 60, 1, 6, sent1);
    fn_traffic(h2, 40, 1, 3, sent2);
    host.wait_idle();
    h1.wait_idle();
    h2.wait_idle();
    check(host.msix_count.exists(50) && host.msix_count[50] != 0, "function 0 vector 50 sent no message");
    check(h1.msix_count.exists(6) && h1.msix_count[6] != 0, "function 1 vector 6 sent no message");
    check(h2.msix_count.exists(3) && h2.msix_count[3] != 0, "function 2 vector 3 sent no message");

    // Number of Queues from the allocation
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(h1, c);
    check(c.dw0 == 32'h0007_0007, $sformatf("function 1 Number of Queues %08h, expected 0007_0007", c.dw0));
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(h2, c);
    check(c.dw0 == 32'h0003_0003, $sformatf("function 2 Number of Queues %08h, expected 0003_0003", c.dw0));
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(host, c);
    check(c.dw0 == 32'h003F_003F, $sformatf("function 0 Number of Queues %08h, expected 003F_003F", c.dw0));

    // Queue ids and vectors outside the allocation
    fn_admin_expect(h1, tb_build::create_cq(9, 16, 1, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    "Create I/O CQ 9");
    fn_admin_expect(h1, tb_build::create_sq(9, 16, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    "Create I/O SQ 9");
    fn_admin_expect(h2, tb_build::create_sq(5, 16, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    "Create I/O SQ 5");
    fn_admin_expect(h2, tb_build::create_sq(4, 16, 5), tnv_pkg::SctCmdSpecific, tnv_pkg::ScCompletionQueueInvalid,
                    "Create I/O SQ 4 on CQ 5");
    fn_admin_expect(h1, tb_build::create_cq(7, 16, 9, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidInterruptVector,
                    "Create I/O CQ 7 on vector 9");
    fn_admin_expect(h2, tb_build::create_cq(4, 16, 5, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidInterruptVector,
                    "Create I/O CQ 4 on vector 5");
    fn_admin_expect(h2, tb_build::delete_q(1, 5), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    "Delete I/O SQ 5");
    fn_admin_expect(host, tb_build::create_cq(65, 16, 1, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    "Create I/O CQ 65");
    fn_pair(h1, 7, 16, 8);
    fn_pair(h2, 4, 16, 4);

    // Doorbells outside the allocation are absent queues of the writing function
    fn_aer(h1, aer);
    h1.wr(tb_host::sq_doorbell(9), 1);
    fn_expect_event(h1, aer, tnv_pkg::AerInfoInvalidDoorbell, "SQ 9 doorbell");
    fn_read_error_log(h1);
    fn_aer(h1, aer);
    h1.wr(tb_host::cq_doorbell(12), 0);
    fn_expect_event(h1, aer, tnv_pkg::AerInfoInvalidDoorbell, "CQ 12 doorbell");
    fn_read_error_log(h1);
    fn_aer(h2, aer);
    h2.wr(tb_host::sq_doorbell(5), 3);
    fn_expect_event(h2, aer, tnv_pkg::AerInfoInvalidDoorbell, "SQ 5 doorbell");
    fn_read_error_log(h2);
    fn_aer(host, aer);
    host.wr(tb_host::sq_doorbell(65), 1);
    fn_expect_event(host, aer, tnv_pkg::AerInfoInvalidDoorbell, "SQ 65 doorbell");
    fn_read_error_log(host);

    // MSI-X entries: each function reaches its own, and nothing past vec_count
    h1.rd(RegMsixTable, v);
    check(v == h1.msix_addr[0][31:0], $sformatf("function 1 entry 0 address %08h", v));
    h2.rd(RegMsixTable, v);
    check(v == h2.msix_addr[0][31:0], $sformatf("function 2 entry 0 address %08h", v));
    host.rd(RegMsixTable + 16 * 64, v);
    check(v == host.msix_addr[64][31:0], $sformatf("function 0 entry 64 address %08h", v));
    fn_rd_expect(host, RegMsixTable + 16 * 50 + 8, host.msix_data[50], "entry 50 data");
    h1.wr(RegMsixTable + 16 * 9 + 8, 32'hDEAD_0009);
    fn_rd_expect(h1, RegMsixTable + 16 * 9 + 8, 32'h0, "entry 9 data past vec_count");
    fn_rd_expect(h1, RegMsixTable + 16 * 9 + 12, 32'h0, "entry 9 control past vec_count");
    h2.wr(RegMsixTable + 16 * 5, 32'hDEAD_0000);
    fn_rd_expect(h2, RegMsixTable + 16 * 5, 32'h0, "entry 5 address past vec_count");
    host.wr(RegMsixTable + 16 * 65 + 8, 32'hDEAD_0041);
    fn_rd_expect(host, RegMsixTable + 16 * 65 + 8, 32'h0, "entry 65 data past vec_count");
    fn_rd_expect(h2, RegMsixTable + 16 * 0 + 8, h2.msix_data[0], "entry 0 data after the writes of others");
    fn_rd_expect(h1, RegMsixTable + 16 * 8 + 8, h1.msix_data[8], "entry 8 data after the writes of others");

    // Pending bits: a masked vector of function 2 shows in its own PBA only
    h2.wr(RegMsixTable + 16 * 2 + 12, 32'h1);
    h2.msix_masked[2] = 1;
    sent_before = h2.msix_count.exists(2) ? h2.msix_count[2] : 0;
    fn_traffic(h2, 2, 2, 1, sent2);
    h2.wait_idle();
    wait_cycles(300);
    fn_pba_bit(h2, 2, pending);
    check(pending, "function 2 PBA bit 2 clear with vector 2 masked and entries written");
    fn_pba_bit(h1, 2, pending);
    check(!pending, "function 1 PBA bit 2 set by function 2's vector");
    fn_rd_expect(host, RegMsixPba + 8, 32'h0, "PBA dword 2 with vectors 64 to 95");
    fn_rd_expect(h2, RegMsixPba + 4, 32'h0, "PBA dword 1 past vec_count");
    h2.msix_masked[2] = 0;
    h2.vec_pending[2] = 1;
    h2.wr(RegMsixTable + 16 * 2 + 12, 32'h0);
    for (int i = 0; i < 2000 && h2.msix_count[2] == sent_before; i++) @(posedge vif.clk);
    wait_cycles(300);
    check(h2.msix_count[2] == sent_before + 1,
          $sformatf("unmasking function 2 vector 2 sent %0d messages, expected 1", h2.msix_count[2] - sent_before));
    fn_pba_bit(h2, 2, pending);
    check(!pending, "function 2 PBA bit 2 still set after the unmask");

    // Functions that firmware has not made valid
    fn_absent_access(3, 0, RegCap);
    fn_absent_access(3, 0, RegCsts);
    fn_absent_access(3, 1, RegCc);
    fn_absent_access(3, 1, RegDoorbell);
    fn_absent_access(31, 0, RegMsixTable);

    // Every queue of every function still runs after all of the above
    fn_traffic(host, 20, 1, 1, sent0);
    fn_traffic(h1, 35, 1, 7, sent1);
    fn_traffic(h2, 20, 1, 4, sent2);
    host.wait_idle();
    h1.wait_idle();
    h2.wait_idle();

    // FN_CONFIG for a ready function is a protocol fault that changes nothing else
    begin
      tnv_pkg::tnv_be_rsp_t r = '0;
      r.kind = tnv_pkg::BeFnConfig;
      r.fn = 5'd2;
      r.payload.fn_cfg.io_q_base = 10'd100;
      r.payload.fn_cfg.io_q_count = 10'd2;
      r.payload.fn_cfg.vec_count = 10'd2;
      r.payload.fn_cfg.valid = 1;
      h1.allow_cfs = 1;
      h2.allow_cfs = 1;
      host.allow_cfs = 1;
      be.outq.push_back(r);
      while (be.outq.size() != 0) @(posedge vif.clk);
      wait_cycles(50);
    end
    fn_rd_expect(host, RegCsts, 32'h3, "CSTS after an FN_CONFIG for a ready function");
    fn_rd_expect(h1, RegCsts, 32'h3, "CSTS after an FN_CONFIG for a ready function");
    fn_rd_expect(h2, RegCsts, 32'h3, "CSTS after an FN_CONFIG for a ready function");
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(h2, c);
    check(c.dw0 == 32'h0003_0003, $sformatf("function 2 Number of Queues %08h after the dropped FN_CONFIG", c.dw0));
    fn_traffic(h2, 8, 1, 4, sent2);
    h2.wait_idle();

    finish_checks();
    h1.check_interrupts();
    h2.check_interrupts();
  endtask
