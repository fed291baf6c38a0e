  // Controller reset, shutdown and FLR under traffic, Abort, SQ deletion and fetch ordering

  // Register access of any function, with its response left to the caller
  task access(int fn, bit write, int unsigned addr, bit [31:0] data, output tb_axil_op op);
    op = new();
    op.write = write;
    op.addr = addr;
    op.data = data;
    op.fn = fn;
    host.reg_op(op);
  endtask

  // CC write that clears EN. The reset checks of the function start in the cycle it is taken.
  task clear_enable(tb_host h, output longint unsigned t);
    bit [31:0] cc;
    tb_axil_op op = new();
    h.rd(RegCc, cc);
    op.write = 1;
    op.addr = RegCc;
    op.data = cc & ~32'h1;
    op.fn = h.fn;
    op.arm_reset = h.fn;
    h.reg_op(op);
    check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("function %0d: CC write clearing EN answered %0d", h.fn, op.resp));
    t = op.t_w;
    note($sformatf("function %0d: CC.EN cleared with %0d commands open at the host, %0d tags busy at the back end", h.fn,
                   h.outstanding.size(), be.busy_tags()));
  endtask

  // CSTS read back to back until RDY clears. A read may see RDY 0 only after FLUSH_DONE of a
  // FLUSH sent in this reset has been taken.
  task wait_rdy_low(tb_host h, longint unsigned t_start, output bit [31:0] csts, input longint unsigned limit = 100000);
    longint unsigned t0 = now();
    longint unsigned t_flush, t_flush_done;
    int unsigned gap = knobs.axil_gap_max;
    tb_axil_op op;
    knobs.axil_gap_max = 0;
    do begin
      access(h.fn, 0, RegCsts, 0, op);
      csts = op.data;
    end while (csts[0] && now() - t0 < limit);
    knobs.axil_gap_max = gap;
    check(!csts[0], $sformatf("function %0d: CSTS.RDY still set %0d cycles after its reset began (CSTS %08h)", h.fn,
                              now() - t_start, csts));
    if (csts[0]) begin
      stop_now = 1;
      wait (0);
    end
    t_flush = be.t_flush.exists(h.fn) ? be.t_flush[h.fn] : 0;
    t_flush_done = be.t_flush_done.exists(h.fn) ? be.t_flush_done[h.fn] : 0;
    check(t_flush > t_start, $sformatf("function %0d: no FLUSH sent in its reset", h.fn));
    check(t_flush_done > t_flush && t_flush_done < op.t_a,
          $sformatf("function %0d: CSTS.RDY read 0 at %0d, FLUSH at %0d, FLUSH_DONE taken at %0d", h.fn, op.t_a, t_flush,
                    t_flush_done));
  endtask

  // A Write cut short by a reset may or may not have reached the media
  function void settle_writes(tb_cmd cmds[$]);
    foreach (cmds[i]) begin
      tb_cmd c = cmds[i];
      longint unsigned off;
      if (c.sqe.opc != tnv_pkg::OpcWrite || c.done || c.nbytes == 0) continue;
      off = c.slba() * model.ns[c.sqe.nsid].block;
      for (longint unsigned b = 0; b < c.nbytes; b += 64)
        model.ns[c.sqe.nsid].put_line(off + b, be_store[c.sqe.nsid].get_line(off + b));
    end
  endfunction

  // Every BAR0 register of h's function at its reset value. AQA holds aqa, the value of a write
  // that may have landed just after the FLR.
  task check_reset_values(tb_host h, string when, bit [31:0] aqa = 0);
    tb_reg_reset_t t[$];
    tb_axil_op op;
    model.reset_table(t);
    foreach (t[i]) begin
      bit [31:0] exp = t[i].value;
      if (t[i].offset >= RegMsixTable && t[i].offset < RegMsixPba && (t[i].offset - RegMsixTable) / 16 >= h.model.vec_count)
        exp = 0;
      if (t[i].offset == RegAqa) exp = aqa & 32'h0FFF_0FFF;
      access(h.fn, 0, t[i].offset, 0, op);
      check(op.resp == tnv_pkg::AxiRespOkay && (op.data & t[i].mask) == (exp & t[i].mask),
            $sformatf("function %0d %s: %s at %04h reads %08h (response %0d), expected %08h", h.fn, when, t[i].name,
                      t[i].offset, op.data, op.resp, exp));
    end
    for (int v = 0; v < int'(h.model.vec_count); v++) begin
      access(h.fn, 0, RegMsixTable + 16 * v + 12, 0, op);
      check(op.data == 32'h1, $sformatf("function %0d %s: MSI-X %0d control reads %08h, expected 1", h.fn, when, v,
                                        op.data));
    end
  endtask

  task ring_all(tb_host h);
    longint unsigned t;
    foreach (h.sqs[q]) if (q != 0) h.ring(q, t);
  endtask

  // Controller reset with 500 commands open, then a new enable and traffic
  task t_reset_inflight();
    tb_cmd sent[$];
    longint unsigned t_cc, t0;
    bit [31:0] v;
    int unsigned open_cmds;
    knobs.be_latency = 2000;
    knobs.be_jitter = 2000;
    start();
    io_queues(8, 64, 64);
    for (int i = 0; i < 500; i++) begin
      tb_cmd c = random_rw(1 + i % 2, 700000 + 16 * longint'(i), 16, 65536);
      sent.push_back(c);
      host.submit(c, 1 + i % 8, i % 8 == 7);
    end
    ring_all(host);
    t0 = now();
    while (be.busy_tags() < 200 && now() - t0 < 5000) @(posedge vif.clk);
    open_cmds = host.outstanding.size();
    check(open_cmds >= 400, $sformatf("only %0d of 500 commands open when CC.EN is cleared", open_cmds));

    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, v);
    check(v == 32'h0, $sformatf("CSTS %08h after the controller reset, expected 0", v));
    check(be.n_flush.exists(0) && be.n_flush[0] == 1, "not exactly one FLUSH in the controller reset");

    // the first access after RDY falls is a doorbell, which is ignored
    host.record_fetches = 1;
    host.fetches.delete();
    host.wr(tb_host::sq_doorbell(1), (host.sqs[1].tail + 1) % host.sqs[1].size);
    wait_cycles(1000);
    check(host.fetches.size() == 0, $sformatf("%0d SQE reads after a doorbell with CSTS.RDY 0", host.fetches.size()));
    host.record_fetches = 0;
    disarm_reset(0);
    settle_writes(sent);
    host.forget_all();

    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(4, 32, 32);
    traffic(200, 4, 32768);
    finish_checks();
  endtask

  // A DONE ahead of its TRANSFER_DONE sets CFS and leaves its tag held, and clearing CC.EN recovers
  task t_reset_after_fault();
    tb_cmd stuck, c;
    tb_cmd sent[$];
    longint unsigned t_cc, t0;
    bit [31:0] v;
    start();
    io_queues(4, 64, 64);
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 10 * i, 2), 1 + i % 2);
    host.wait_idle();
    be.early_done = 1;
    stuck = tb_build::read(1, 500, 8);
    stuck.fixed_cid = 1;
    stuck.sqe.cid = 16'hA300;
    host.submit(stuck, 1);
    t0 = now();
    while (!(be.hist.exists(16'hA300) && be.hist[16'hA300].t_grant != 0) && now() - t0 < 20000) @(posedge vif.clk);
    wait_cycles(2000);
    host.rd(RegCsts, v);
    check(v == 32'h3, $sformatf("CSTS %08h after a DONE ahead of its TRANSFER_DONE, expected RDY and CFS", v));
    // the function keeps running beside the held tag
    for (int i = 0; i < 6; i++) begin
      c = tb_build::read(1, 600 + i, 1);
      sent.push_back(c);
      host.submit(c, 2);
    end
    foreach (sent[i]) host.wait_cmd(sent[i]);
    check(!stuck.done, "the command whose DONE was dropped completed");

    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, v);
    check(v == 32'h0, $sformatf("CSTS %08h after the controller reset, expected CFS and RDY clear", v));
    disarm_reset(0);
    host.forget_all();

    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(4, 64, 64);
    // more commands than tags, so that the held tag is used again
    for (int i = 0; i < 600; i++) host.submit(tb_build::read(1, 2000 + i % 64, 1), 1 + i % 4, i % 4 == 3);
    ring_all(host);
    finish_checks();
    host.rd(RegCsts, v);
    check(v == 32'h1, $sformatf("CSTS %08h after traffic on the new enable", v));
  endtask

  // Normal shutdown under traffic, then a controller reset and a new enable
  task t_shutdown_traffic();
    tb_cmd sent[$];
    tb_cmd late[$];
    tb_cmd c;
    tb_axil_op op;
    longint unsigned t_shn, t_cc, t0, t_sent;
    bit [31:0] v, cc;
    knobs.be_latency = 800;
    start();
    io_queues(4, 32, 32);
    for (int i = 0; i < 100; i++) begin
      c = random_rw(1, 800000 + 16 * longint'(i), 16, 32768);
      sent.push_back(c);
      host.submit(c, 1 + i % 4, i % 4 == 3);
    end
    ring_all(host);
    wait_cycles(1500);

    host.record_fetches = 1;
    host.fetches.delete();
    host.rd(RegCc, cc);
    host.reg_write(RegCc, cc | 32'h4000, t_shn);
    host.rd(RegCsts, v);
    check(v[3:0] == 4'b0101, $sformatf("CSTS %08h right after the SHN write, expected SHST 01b and RDY", v));
    // doorbells are still applied, and nothing more is fetched
    for (int q = 1; q <= 4; q++) begin
      c = tb_build::read(1, 900 + q, 1);
      late.push_back(c);
      host.submit(c, q);
    end

    t0 = now();
    while (!be.t_shutdown.exists(0) && now() - t0 < 100000) begin
      access(0, 0, RegCsts, 0, op);
      if (!be.t_shutdown.exists(0))
        check(op.data[3:2] == 2'b01, $sformatf("CSTS %08h before SHUTDOWN was sent, expected SHST 01b", op.data));
      wait_cycles(50);
    end
    check(be.t_shutdown.exists(0), "SHUTDOWN not sent within 100000 cycles of the SHN write");
    if (!be.t_shutdown.exists(0)) begin
      stop_now = 1;
      wait (0);
    end
    t_sent = be.t_shutdown[0];
    // a command whose SQE had returned completes before SHUTDOWN, any other never
    foreach (sent[i]) begin
      if (host.sqs[sent[i].sqid].returned[sent[i].slot])
        check(sent[i].done && sent[i].t_cqe < t_sent,
              $sformatf("%s: no completion entry before SHUTDOWN at %0d", sent[i].describe(), t_sent));
      else late.push_back(sent[i]);
    end

    // SHST becomes 10b only once SHUTDOWN_DONE is taken
    t0 = now();
    do begin
      access(0, 0, RegCsts, 0, op);
      if (!be.t_shutdown_done.exists(0) || op.t_a <= be.t_shutdown_done[0])
        check(op.data[3:2] == 2'b01, $sformatf("CSTS %08h before SHUTDOWN_DONE was taken, expected SHST 01b", op.data));
    end while (op.data[3:2] != 2'b10 && now() - t0 < 20000);
    check(op.data[3:0] == 4'b1001, $sformatf("CSTS %08h after SHUTDOWN_DONE, expected SHST 10b and RDY", op.data));

    // the first access after the shutdown completes is a doorbell, applied with nothing fetched
    c = tb_build::read(1, 950, 1);
    late.push_back(c);
    host.submit(c, 1);
    wait_cycles(3000);
    foreach (host.fetches[i])
      check(host.fetches[i].t <= t_shn + StopLagWrite, $sformatf("SQ %0d slot %0d read at %0d, %0d cycles after the SHN write",
                                                      host.fetches[i].sqid, host.fetches[i].slot, host.fetches[i].t,
                                                      host.fetches[i].t - t_shn));
    foreach (late[i]) check(!late[i].done, $sformatf("%s: rung during the shutdown and completed", late[i].describe()));
    check(be.n_shutdown.exists(0) && be.n_shutdown[0] == 1, "not exactly one SHUTDOWN for one shutdown");

    // a further SHN write changes the field and nothing else
    host.wr(RegCc, cc);
    host.rd(RegCsts, v);
    check(v[3:0] == 4'b1001, $sformatf("CSTS %08h after SHN was written back to 00b", v));

    // a controller reset ends the shutdown state
    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, v);
    check(v == 32'h0, $sformatf("CSTS %08h after the controller reset that follows a shutdown", v));
    disarm_reset(0);
    host.record_fetches = 0;
    host.forget_all();
    knobs.be_latency = 200;
    host.enable(32, 32);
    host.rd(RegCsts, v);
    check(v == 32'h1, $sformatf("CSTS %08h after the enable that follows a shutdown", v));
    host.setup_msix(17);
    io_queues(2, 32, 32);
    traffic(60, 2, 16384);
    finish_checks();
  endtask

  // A controller reset during a shutdown, before SHUTDOWN is sent and while SHUTDOWN_DONE is held
  task t_shutdown_reset();
    tb_cmd c;
    tb_axil_op op;
    longint unsigned t_shn, t_cc, t0;
    bit [31:0] v, cc;
    int unsigned shutdowns;
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    start();
    io_queues(2, 32, 32);
    for (int i = 0; i < 40; i++) host.submit(tb_build::read(1, 100 + 4 * i, 4), 1 + i % 2, i % 2 == 1);
    wait_cycles(1000);
    host.rd(RegCc, cc);
    host.reg_write(RegCc, cc | 32'h4000, t_shn);
    wait_cycles(300);
    check(!be.t_shutdown.exists(0), "SHUTDOWN sent with commands in flight");
    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, v);
    check(v == 32'h0, $sformatf("CSTS %08h after a controller reset during a shutdown, expected 0", v));
    wait_cycles(3000);
    check(!be.t_shutdown.exists(0), "SHUTDOWN sent after a controller reset took over the shutdown");
    disarm_reset(0);
    host.forget_all();

    // abrupt shutdown with nothing in flight, SHUTDOWN_DONE held, then CC.EN cleared
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(2, 16, 16);
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 300 + i, 1), 1 + i % 2);
    host.wait_idle();
    be.hold_shutdown_done = 1;
    shutdowns = be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0;
    host.rd(RegCc, cc);
    host.reg_write(RegCc, cc | 32'h8000, t_shn);
    t0 = now();
    while (!be.t_shutdown.exists(0) && now() - t0 < 20000) @(posedge vif.clk);
    check(be.t_shutdown.exists(0), "abrupt shutdown with nothing in flight sent no SHUTDOWN");
    clear_enable(host, t_cc);
    t0 = now();
    while (now() - t0 < 3000) begin
      access(0, 0, RegCsts, 0, op);
      check(op.data[0], $sformatf("CSTS %08h: RDY cleared while SHUTDOWN_DONE was held", op.data));
    end
    be.hold_shutdown_done = 0;
    wait_rdy_low(host, t_cc, v);
    check(v == 32'h0, $sformatf("CSTS %08h after the reset that waited for SHUTDOWN_DONE", v));
    check(be.t_shutdown_done.exists(0) && be.t_shutdown_done[0] > t_cc,
          "CSTS.RDY cleared before SHUTDOWN_DONE was taken");
    check(be.n_shutdown.exists(0) && be.n_shutdown[0] == shutdowns + 1, "not exactly one SHUTDOWN for the abrupt shutdown");
    disarm_reset(0);
    host.forget_all();

    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(2, 16, 16);
    traffic(40, 2, 16384);
    finish_checks();
  endtask

  // FLR of h's function under traffic, with a second FLR_REQUEST that must be ignored. Returns the
  // value of an AQA write that landed after FLR_DONE, or 0.
  task flr_under_traffic(tb_host h, output bit [31:0] aqa);
    tb_axil_op op;
    longint unsigned t0, t_req, t_done;
    int unsigned refused = 0;
    int unsigned flr_dones = be.n_flr_done.exists(h.fn) ? be.n_flr_done[h.fn] : 0;
    int unsigned gap = knobs.axil_gap_max;
    aqa = 0;
    be.send_fn_message(tnv_pkg::BeFlrRequest, h.fn);
    be.send_fn_message(tnv_pkg::BeFlrRequest, h.fn);
    knobs.axil_gap_max = 0;
    t0 = now();
    // accesses back to back until one is taken after FLR_DONE
    forever begin
      bit is_write = refused % 2 == 1 && !be.t_flr_done.exists(h.fn);
      access(h.fn, is_write, is_write ? RegAqa : RegCc, 32'h00FF_00FF, op);
      t_req = be.t_flr_request.exists(h.fn) ? be.t_flr_request[h.fn] : 0;
      t_done = be.t_flr_done.exists(h.fn) ? be.t_flr_done[h.fn] : 0;
      if (t_req != 0 && op.t_a > t_req && (t_done == 0 || op.t_a < t_done)) begin
        check(op.resp == tnv_pkg::AxiRespSlverr && (is_write || op.data == 0),
              $sformatf("function %0d in FLR: %s of %04h answered %0d data %08h, expected SLVERR and 0", h.fn,
                        is_write ? "write" : "read", op.addr, op.resp, op.data));
        refused++;
      end else if (t_done != 0 && op.t_a == t_done) begin
        // Taken in the cycle FLR_DONE is taken: either answer is allowed, and
        // a write that lands must be remembered
        if (is_write && op.resp == tnv_pkg::AxiRespOkay) aqa = 32'h00FF_00FF;
      end else if (t_done != 0 && op.t_a > t_done) begin
        check(op.resp == tnv_pkg::AxiRespOkay && (is_write || op.data == 0),
              $sformatf("function %0d: first access after FLR_DONE answered %0d data %08h, expected OKAY and reset value",
                        h.fn, op.resp, op.data));
        if (is_write) aqa = 32'h00FF_00FF;
        break;
      end
      if (now() - t0 > 100000) begin
        fail($sformatf("function %0d: no FLR_DONE within 100000 cycles of FLR_REQUEST", h.fn));
        stop_now = 1;
        wait (0);
      end
    end
    knobs.axil_gap_max = gap;
    note($sformatf("function %0d: FLR_REQUEST taken at %0d, FLR_DONE at %0d, %0d accesses refused", h.fn, t_req, t_done,
                   refused));
    check(refused >= 4, $sformatf("only %0d accesses met the FLR", refused));
    check(be.t_flush.exists(h.fn) && be.t_flush[h.fn] > t_req && be.t_flush_done.exists(h.fn) &&
          be.t_flush_done[h.fn] > be.t_flush[h.fn] && be.t_flush_done[h.fn] < t_done,
          $sformatf("function %0d: FLR_DONE without FLUSH and FLUSH_DONE before it", h.fn));
    wait_cycles(3000);
    check(be.n_flr_done.exists(h.fn) && be.n_flr_done[h.fn] == flr_dones + 1,
          $sformatf("function %0d: not exactly one FLR_DONE for two FLR_REQUESTs, the second during the FLR", h.fn));
  endtask

  task t_flr_traffic();
    tb_cmd sent[$];
    tb_cmd c;
    bit pending;
    bit [31:0] aqa;
    int unsigned sent_before;
    start();
    io_queues(4, 32, 32);
    // vector 5 masked with an entry on it, so that its pending bit is set
    create_cq(5, 16, 5, 1, c);
    create_sq(5, 16, 5, c);
    host.wr(RegMsixTable + 16 * 5 + 12, 32'h1);
    host.msix_masked[5] = 1;
    run_reads(5, 2, 100);
    wait_cycles(300);
    read_pba_bit(5, pending);
    check(pending, "PBA bit of masked vector 5 not set before the FLR");

    knobs.be_latency = 1500;
    for (int i = 0; i < 120; i++) begin
      c = random_rw(1, 900000 + 16 * longint'(i), 16, 32768);
      sent.push_back(c);
      host.submit(c, 1 + i % 4, i % 4 == 3);
    end
    ring_all(host);
    wait_cycles(2500);
    flr_under_traffic(host, aqa);
    check_reset_values(host, "after FLR", aqa);
    disarm_reset(0);
    settle_writes(sent);
    host.forget_all();
    host.msix_masked.delete();

    // MSI-X Enable is clear after the FLR: no message and no pending bit until firmware sets it
    knobs.be_latency = 200;
    host.msix_off = 1;
    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(2, 16, 16);
    sent_before = host.msix_count.exists(1) ? host.msix_count[1] : 0;
    run_reads(1, 4, 3000);
    wait_cycles(500);
    read_pba_bit(1, pending);
    check(!pending && (host.msix_count.exists(1) ? host.msix_count[1] : 0) == sent_before,
          "MSI-X Enable cleared by the FLR, yet a message was sent or a pending bit set");
    msix_control(1, 0);
    host.msix_off = 0;
    traffic(60, 2, 16384);
    finish_checks();
  endtask

  // Abort

  // Abort of cid on sqid, expecting DW0 bit 0 clear when the target is aborted
  function tb_cmd abort_cmd(int sqid, bit [15:0] cid, bit aborted);
    tb_cmd c = tb_build::admin(tnv_pkg::OpcAbort);
    c.name = "abort";
    c.sqe.cdw10 = {cid, 16'(sqid)};
    model.predict_admin(c);
    c.check_dw0 = 1;
    c.exp_dw0 = aborted ? 32'h0 : 32'h1;
    return c;
  endfunction

  // Target read with a CID of its own, aborted unless it reaches its transfer first
  function tb_cmd abort_target(bit [15:0] cid, longint unsigned lba, int unsigned nlb);
    tb_cmd c = tb_build::read(1, lba, nlb);
    c.fixed_cid = 1;
    c.sqe.cid = cid;
    return c;
  endfunction

  // An aborted target that reached the back end skipped its transfer at the GRANT and completed
  // after its DONE with the DONE's DW0. One that never reached it completed with DW0 0.
  function void check_aborted(tb_cmd c, bit [7:0] sc, string what);
    check(c.done && c.status.sct == tnv_pkg::SctGeneric && c.status.sc == sc && !c.status.dnr,
          $sformatf("%s: %s ended with status %0h/%02h DNR %0d, expected 0/%02h", what, c.describe(), c.status.sct,
                    c.status.sc, c.status.dnr, sc));
    check(!host_w_by_cmd.exists(c.serial), $sformatf("%s: %0d data beats written to the host for an aborted read", what,
                                                     host_w_by_cmd.exists(c.serial) ? host_w_by_cmd[c.serial] : 0));
    if (be.hist.exists(c.sqe.cid)) begin
      tb_be_hist h = be.hist[c.sqe.cid];
      if (h.t_grant != 0)
        check(h.t_xfer_done != 0 && h.xfer_status.sct == tnv_pkg::SctGeneric && h.xfer_status.sc == sc &&
              !h.xfer_status.dnr, $sformatf("%s: TRANSFER_DONE of the aborted target with status %0h/%02h", what,
                                             h.xfer_status.sct, h.xfer_status.sc));
      check(h.t_done != 0 && c.t_cqe > h.t_done, $sformatf("%s: aborted target completed before its DONE", what));
      check(c.dw0 == tb_model::done_dw0(c.sqe.cid), $sformatf("%s: DW0 %08h of a target that reached the back end",
                                                              what, c.dw0));
    end else check(c.dw0 == 0, $sformatf("%s: DW0 %08h of a target that never reached the back end", what, c.dw0));
  endfunction

  // Target held inside the block while be_req is held low
  task t_abort_before_be();
    tb_cmd tgt[$];
    tb_cmd ab, c;
    longint unsigned t0;
    bit at_once;
    start();
    io_queues(2, 16, 16);
    knobs.be_latency = 2000;
    knobs.be_jitter = 0;
    be_req_hold = 1;
    for (int i = 0; i < 4; i++) begin
      c = abort_target(16'hA000 + i, 1000 + 4 * i, 2);
      tgt.push_back(c);
      host.submit(c, 1, i == 3);
    end
    c = tgt[3];
    c.any_status = 1;
    t0 = now();
    while (!host.sqs[1].returned[c.slot] && now() - t0 < 5000) @(posedge vif.clk);
    wait_cycles(300);
    ab = abort_cmd(1, c.sqe.cid, 1);
    host.submit(ab, 0);
    t0 = now();
    while (!ab.done && now() - t0 < 3000) @(posedge vif.clk);
    at_once = ab.done;
    // the Abort may wait behind the held channel, and the target may then reach the back end first
    if (at_once) check(c.done, "Abort of a command not yet at the back end completed before its target");
    else note("Abort not completed while be_req is held; releasing be_req");
    be_req_hold = 0;
    host.wait_cmd(ab);
    finish_checks();
    if (at_once) check(!be.hist.exists(c.sqe.cid), "Abort target completed at once, yet its COMMAND reached the back end");
    check_aborted(c, tnv_pkg::ScAbortRequested, "Abort before the back end");
    for (int i = 0; i < 3; i++) check(tgt[i].succeeded(), $sformatf("%s: not the Abort target, status %0h/%02h",
                                                                    tgt[i].describe(), tgt[i].status.sct, tgt[i].status.sc));
  endtask

  // Target waiting at the back end for its GRANT
  task t_abort_at_be();
    tb_cmd c, ab, other;
    longint unsigned t0;
    start();
    io_queues(1, 16, 16);
    knobs.be_latency = 4000;
    knobs.be_jitter = 0;
    c = abort_target(16'hA100, 2000, 2);
    c.any_status = 1;
    host.submit(c, 1);
    t0 = now();
    while (!be.hist.exists(c.sqe.cid) && now() - t0 < 5000) @(posedge vif.clk);
    check(be.hist.exists(c.sqe.cid), "Abort target never reached the back end");
    ab = abort_cmd(1, c.sqe.cid, 1);
    host.submit(ab, 0);
    host.wait_cmd(ab, 3000);
    check(ab.done && be.hist[c.sqe.cid].t_grant == 0, "Abort of a target at the back end not completed before its GRANT");
    // an Abort of a CID that is not open leaves everything alone
    other = abort_cmd(1, 16'hA1FF, 0);
    admin(other);
    knobs.be_latency = 200;
    host.wait_cmd(c, 20000);
    check_aborted(c, tnv_pkg::ScAbortRequested, "Abort at the back end");
    for (int i = 0; i < 6; i++) host.submit(tb_build::read(1, 2100 + i, 1), 1);
    finish_checks();
  endtask

  // Target already in its transfer runs to completion and Abort reports it not aborted
  task t_abort_in_transfer();
    tb_cmd c, ab;
    longint unsigned t0;
    start();
    io_queues(1, 16, 16);
    knobs.host_ready_pct = 50;
    c = abort_target(16'hA200, 3000, 64);
    host.submit(c, 1);
    t0 = now();
    while (!host_w_by_cmd.exists(c.serial) && now() - t0 < 20000) @(posedge vif.clk);
    check(host_w_by_cmd.exists(c.serial), "Abort target never started its transfer");
    ab = abort_cmd(1, c.sqe.cid, 0);
    host.submit(ab, 0);
    host.wait_cmd(ab);
    note($sformatf("Abort completed with %0d of 4096 data beats of its target written", host_w_by_cmd[c.serial]));
    host.wait_cmd(c);
    check(c.succeeded(), "Abort target in its transfer did not complete successfully");
    finish_checks();
  endtask

  // A CQ shared by eight SQs fills up while an Abort targets one of its commands
  task t_abort_shared_cq();
    tb_cmd all[$];
    tb_cmd c, ab, tgt;
    longint unsigned t0, t_release;
    start();
    create_cq(1, 8, 1, 1, c);
    for (int q = 1; q <= 8; q++) create_sq(q, 16, 1, c);
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    host.cqs[1].stalled = 1;
    for (int i = 0; i < 32; i++) begin
      int q = 1 + i % 8;
      c = abort_target(16'hB000 + 16 * q + i / 8, 4000 + 4 * i, 1);
      all.push_back(c);
      host.submit(c, q, i >= 24);
    end
    // a target waiting at the back end
    t0 = now();
    while (tgt == null && now() - t0 < 5000) begin
      @(posedge vif.clk);
      foreach (all[i]) if (tgt == null && be.hist.exists(all[i].sqe.cid)) tgt = all[i];
    end
    check(tgt != null, "no command of the shared CQ reached the back end");
    if (tgt == null) begin
      stop_now = 1;
      wait (0);
    end
    tgt.any_status = 1;
    ab = abort_cmd(tgt.sqid, tgt.sqe.cid, 1);
    host.submit(ab, 0);
    // the Abort completes on the admin CQ while the shared CQ is stalled and fills
    host.wait_cmd(ab, 20000);
    check(ab.done, "Abort did not complete while the shared CQ was held");
    t0 = now();
    while (host.cqs[1].held < 7 && now() - t0 < 20000) @(posedge vif.clk);
    check(host.cqs[1].held == 7, $sformatf("shared CQ of 8 entries holds %0d entries, expected it full", host.cqs[1].held));
    t_release = now();
    host.release_cq(1);
    finish_checks();
    check(ab.t_done < t_release, "Abort waited for the shared CQ");
    check_aborted(tgt, tnv_pkg::ScAbortRequested, "Abort on a full shared CQ");
    foreach (all[i]) if (all[i] != tgt)
      check(all[i].succeeded(), $sformatf("%s: status %0h/%02h", all[i].describe(), all[i].status.sct, all[i].status.sc));
  endtask

  // Delete I/O SQ: commands at the back end are aborted at their GRANT, commands in transfer run on
  task t_delete_sq_abort();
    tb_cmd sq1[$];
    tb_cmd big[$];
    tb_cmd c, del;
    longint unsigned t_del, t0;
    int unsigned aborted = 0;
    start();
    create_cq(1, 8, 1, 1, c);
    create_sq(1, 64, 1, c);
    create_cq(2, 16, 2, 1, c);
    create_sq(2, 16, 2, c);
    knobs.be_latency = 4000;
    knobs.be_jitter = 0;
    for (int i = 0; i < 30; i++) begin
      c = abort_target(16'hC000 + i, 5000 + 2 * i, 2);
      c.any_status = 1;
      sq1.push_back(c);
      host.submit(c, 1, i == 29);
    end
    wait_cycles(1500);
    del = tb_build::delete_q(1, 1);
    host.submit(del, 0);
    t_del = del.t_doorbell;
    host.wait_cmd(del, 100000);
    check(del.done && del.succeeded(), "Delete I/O SQ with commands at the back end did not succeed");
    foreach (sq1[i]) begin
      if (!sq1[i].done) continue;
      check(sq1[i].t_cqe < del.t_cqe, $sformatf("%s: completion entry after the Delete's", sq1[i].describe()));
      if (be.hist.exists(sq1[i].sqe.cid) && be.hist[sq1[i].sqe.cid].t_grant != 0 && be.hist[sq1[i].sqe.cid].t_grant < t_del)
        check(sq1[i].succeeded(), $sformatf("%s: in transfer before the Delete, status %0h/%02h", sq1[i].describe(),
                                            sq1[i].status.sct, sq1[i].status.sc));
      else begin
        check_aborted(sq1[i], tnv_pkg::ScAbortSqDeleted, "Delete I/O SQ");
        aborted++;
      end
    end
    note($sformatf("Delete I/O SQ: %0d commands aborted", aborted));
    check(aborted != 0, "no command of the deleted SQ was aborted");
    foreach (sq1[i]) if (!sq1[i].done) begin
      host.outstanding.delete({16'h1, sq1[i].sqe.cid});
      host.release_cmd(sq1[i]);
    end
    host.drop_sq(1);

    // commands in their transfer run to their CQEs before the Delete's
    knobs.be_latency = 100;
    knobs.be_jitter = 0;
    knobs.host_ready_pct = 50;
    create_sq(3, 16, 2, c);
    for (int i = 0; i < 2; i++) begin
      c = tb_build::read(1, 6000 + 64 * i, 64);
      big.push_back(c);
      host.submit(c, 3);
    end
    t0 = now();
    while (!(host_w_by_cmd.exists(big[0].serial) && host_w_by_cmd.exists(big[1].serial)) && now() - t0 < 20000)
      @(posedge vif.clk);
    del = tb_build::delete_q(1, 3);
    admin(del);
    foreach (big[i]) check(big[i].done && big[i].t_cqe < del.t_cqe, $sformatf("%s: no CQE before the Delete's",
                                                                          big[i].describe()));
    host.drop_sq(3);
    knobs.host_ready_pct = 90;
    knobs.be_latency = 200;
    create_sq(1, 16, 1, c);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(1, 7000 + i, 1), 1 + i % 2);
    finish_checks();
  endtask

  // Fetch ordering

  // Cycles per command of count 4 KiB reads on SQ 1, first to last completion
  task read_run(int count, longint unsigned lba, output real cycles);
    tb_cmd cmds[$];
    longint unsigned first = 0, last = 0;
    for (int i = 0; i < count; i++) begin
      tb_cmd c = tb_build::read(1, lba + i % 256, 1);
      cmds.push_back(c);
      host.submit(c, 1, i % 8 == 7);
    end
    ring_all(host);
    foreach (cmds[i]) host.wait_cmd(cmds[i], 200000);
    foreach (cmds[i]) begin
      if (first == 0 || cmds[i].t_done < first) first = cmds[i].t_done;
      if (cmds[i].t_done > last) last = cmds[i].t_done;
    end
    cycles = real'(last - first) / real'(count - 1);
  endtask

  // Flags that stop a join_none loop are members, because Verilator 5.052
  // hands such a block a copy of a local that the block only reads, so the
  // loop would never see the flag fall.
  bit bad_sq_feeding;

  // One SQ whose SQE reads always fail beside an SQ of 4 KiB reads. The good SQ must keep at
  // least half of the throughput it has alone.
  task t_fetch_bad_sq();
    real alone, beside;
    int unsigned bad_done = 0;
    int unsigned bad_before;
    knobs.quiet();
    start();
    io_queues(2, 64, 64);
    read_run(512, 20000, alone);

    add_error(0, 0, host.sqs[2].base, host.sqs[2].base + 64 * host.sqs[2].size, 1 << 30, tnv_pkg::AxiRespDecerr);
    // eight commands of the failing SQ open at all times
    bad_sq_feeding = 1;
    fork
      begin
        tb_cmd open_bad[$];
        while (bad_sq_feeding) begin
          tb_cmd b = tb_build::read(1, 30000, 1);
          b.exp_cid_ffff = 1;
          b.check_data = 0;
          b.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
          host.submit(b, 2);
          open_bad.push_back(b);
          if (open_bad.size() == 8) begin
            host.wait_cmd(open_bad[0], 100000);
            if (open_bad[0].done) bad_done++;
            void'(open_bad.pop_front());
          end
        end
      end
    join_none
    wait_cycles(2000);
    bad_before = bad_done;
    read_run(512, 20000, beside);
    note($sformatf("%0d commands of the failing SQ completed beside the 512 reads", bad_done - bad_before));
    check(bad_done - bad_before >= 16, "the failing SQ was not kept busy beside the reads");
    bad_sq_feeding = 0;
    finish_checks();
    $display("MEASURE fetch_bad_sq_good_alone_cycles_per_command%s %0.1f -", build_suffix, alone);
    $display("MEASURE fetch_bad_sq_good_beside_cycles_per_command%s %0.1f -", build_suffix, beside);
    $display("MEASURE fetch_bad_sq_good_share_pct%s %0.1f 50", build_suffix, 100.0 * alone / beside);
    check(bad_done != 0, "no command of the failing SQ completed");
    check(beside <= 2.0 * alone, $sformatf("4 KiB reads beside a failing SQ take %0.1f cycles each, %0.1f alone", beside,
                                           alone));
  endtask

  // A fused pair whose Compare or Write beat fails once is read again and completes normally
  task t_fused_refetch();
    tb_cmd cmp, wr, r;
    longint unsigned t;
    start();
    io_queues(1, 32, 32);
    for (int round = 0; round < 4; round++) begin
      tb_sq_state s = host.sqs[1];
      int first = round < 2 ? 0 : 7;
      int bad;
      while (s.tail % 8 != first) begin
        tb_cmd f = tb_build::flush(1);
        host.submit(f, 1);
        host.wait_cmd(f);
      end
      fused_pair(1, 2000 + 4 * round, 2, 1, cmp, wr);
      submit_pair(cmp, wr, 1, 0);
      bad = round % 2 == 0 ? cmp.slot : wr.slot;
      add_beat_error(s.base + 64 * bad, s.base + 64 * bad + 64, 1, tnv_pkg::AxiRespSlverr);
      host.place(tb_build::read(1, 2100 + round, 1), 1);
      host.ring(1, t);
      host.wait_idle();
      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair with a failed %s beat ended %0h/%02h and %0h/%02h",
                                                         round, round % 2 == 0 ? "Compare" : "Write", cmp.status.sct,
                                                         cmp.status.sc, wr.status.sct, wr.status.sc));
      r = tb_build::read(1, 2000 + 4 * round, 2);
      host.submit(r, 1);
      host.wait_cmd(r);
    end
    foreach (err_rules[i]) check(err_rules[i].hits == 1, $sformatf("beat error %0d fired %0d times", i, err_rules[i].hits));
    finish_checks();
  endtask

  // Enterprise build: function 1 beside function 0

  // Function 1 with its own host: I/O queues 64 to 71 of the pool and vectors 65 to 73
  task start_fn1(output tb_host h1);
    tnv_pkg::tnv_be_rsp_t r = '0;
    tb_model m1 = new();
    m1.ns = model.ns;
    m1.ns_attached = model.ns_attached;
    m1.io_q_count = 8;
    m1.vec_count = 9;
    m1.nsq_alloc = 8;
    m1.ncq_alloc = 8;
    h1 = new(host_mem, regions, m1);
    h1.fn = 1;
    h1.next_page = 64'h0000_0080_0000_0000;
    fn_hosts[1] = h1;
    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 1;
    r.payload.fn_cfg.io_q_base = 64;
    r.payload.fn_cfg.io_q_count = 8;
    r.payload.fn_cfg.vec_base = 65;
    r.payload.fn_cfg.vec_count = 9;
    r.payload.fn_cfg.tag_quota = 256;
    r.payload.fn_cfg.valid = 1;
    be.outq.push_back(r);
    r = '0;
    r.kind = tnv_pkg::BeMsixControl;
    r.fn = 1;
    r.payload.msix.msix_enable = 1;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    fork
      h1.poll();
    join_none
    h1.enable(16, 16);
    h1.setup_msix(9);
  endtask

  task fn_admin(tb_host h, tb_cmd c);
    h.model.predict_admin(c);
    h.submit(c, 0);
    h.wait_cmd(c);
    if (!c.done) begin
      stop_now = 1;
      wait (0);
    end
  endtask

  task fn_queues(tb_host h, int n, int unsigned entries);
    tb_cmd c;
    for (int q = 1; q <= n; q++) begin
      c = tb_build::create_cq(q, entries, q, 1);
      h.model.predict_admin(c);
      if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_cq(q, c.sqe.dptr1, entries, q, 1));
      fn_admin(h, c);
      c = tb_build::create_sq(q, entries, q);
      h.model.predict_admin(c);
      if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_sq(q, c.sqe.dptr1, entries, q));
      fn_admin(h, c);
    end
  endtask

  // A command of function 1, with its buffers marked as that function's
  function tb_cmd fn1_cmd(int i);
    tb_cmd c = random_rw(2, 1000000 + 16 * longint'(i), 16, 8192);
    foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = 1;
    return c;
  endfunction

  task fn1_traffic(tb_host h1, int count, int nq, ref tb_cmd sent[$]);
    for (int i = 0; i < count; i++) begin
      tb_cmd c = fn1_cmd(sent.size());
      sent.push_back(c);
      h1.submit(c, 1 + i % nq);
    end
  endtask

  // Controller reset or FLR of function 1 while function 0 runs traffic
  task t_fn_reset(bit flr);
    tb_host h1;
    tb_cmd sent1[$];
    longint unsigned t_cc;
    bit [31:0] v;
    bit [31:0] aqa = 0;
    bit fn0_running = 1;
    int unsigned flush0;
    start();
    io_queues(4, 32, 32);
    start_fn1(h1);
    fn_queues(h1, 4, 32);
    knobs.be_latency = 2500;
    fork
      begin
        traffic(knobs.scaled(300), 4, 32768);
        fn0_running = 0;
      end
    join_none
    fn1_traffic(h1, knobs.scaled(100), 4, sent1);
    wait_cycles(1500);
    flush0 = be.n_flush.exists(0) ? be.n_flush[0] : 0;
    if (flr) begin
      flr_under_traffic(h1, aqa);
      check_reset_values(h1, "after FLR", aqa);
    end else begin
      clear_enable(h1, t_cc);
      wait_rdy_low(h1, t_cc, v);
      check(v == 32'h0, $sformatf("function 1 CSTS %08h after its controller reset", v));
    end
    host.rd(RegCsts, v);
    check(v == 32'h1, $sformatf("function 0 CSTS %08h while function 1 was reset", v));
    check((be.n_flush.exists(0) ? be.n_flush[0] : 0) == flush0, "FLUSH of function 0 during a reset of function 1");
    disarm_reset(1);
    settle_writes(sent1);
    h1.forget_all();

    // function 1 again, beside function 0's traffic
    knobs.be_latency = 200;
    if (flr) msix_control_fn(1, 1, 0);
    h1.enable(16, 16);
    h1.setup_msix(9);
    fn_queues(h1, 2, 16);
    fn1_traffic(h1, 40, 2, sent1);
    h1.wait_idle();
    while (fn0_running) @(posedge vif.clk);
    finish_checks();
    h1.check_interrupts();
  endtask

  task msix_control_fn(int fn, bit enable, bit fn_mask);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeMsixControl;
    r.fn = fn;
    r.payload.msix.msix_enable = enable;
    r.payload.msix.fn_mask = fn_mask;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
  endtask

  // Review cases of resets and deletion, queue protocol rules at the ports, first accesses and Abort

  task run_reset(string name, output bit found);
    found = 1;
    case (name)
      "reset_fused_split": t_reset_fused_split();
      "reset_aer_discard": t_reset_aer_discard();
      "reset_stale_writes": t_reset_stale_writes();
      "rewind_hold": t_rewind_hold(0);
      "rewind_fetch_whole": t_rewind_hold(1);
      "delete_consume": t_delete_consume(0);
      "delete_refetch": t_delete_consume(1);
      "first_access_after": t_first_access_after();
      "flr_done_offered": t_flr_window(1);
      "flr_first_access": t_flr_window(0);
      "abort_stages": t_abort_stages();
      "abort_busy_targets": t_abort_busy_targets();
      "abort_delete_race": t_abort_delete_race();
      default: found = 0;
    endcase
  endtask

  // FLR of h's function, waiting for its FLR_DONE
  task flr_wait(tb_host h);
    longint unsigned t0 = now();
    int unsigned dones = be.n_flr_done.exists(h.fn) ? be.n_flr_done[h.fn] : 0;
    bit ok;
    h.in_flr = 1;
    be.send_fn_message(tnv_pkg::BeFlrRequest, h.fn);
    while ((be.n_flr_done.exists(h.fn) ? be.n_flr_done[h.fn] : 0) == dones && now() - t0 < 100000) @(posedge vif.clk);
    wait_cycles(8);
    h.in_flr = 0;
    ok = be.n_flr_done.exists(h.fn) && be.n_flr_done[h.fn] == dones + 1;
    check(ok, $sformatf("function %0d: no FLR_DONE within 100000 cycles of FLR_REQUEST", h.fn));
    if (!ok) begin
      stop_now = 1;
      wait (0);
    end
    check(be.t_flush.exists(h.fn) && be.t_flush[h.fn] > be.t_flr_request[h.fn] && be.t_flush_done[h.fn] < be.t_flr_done[h.fn],
          $sformatf("function %0d: FLR_DONE without FLUSH and FLUSH_DONE before it", h.fn));
  endtask

  // Controller reset or FLR of function 0, with the host's queues forgotten afterwards
  task reset_fn0(bit flr, tb_cmd cmds[$]);
    longint unsigned t_cc;
    bit [31:0] v;
    if (flr) flr_wait(host);
    else begin
      clear_enable(host, t_cc);
      wait_rdy_low(host, t_cc, v);
      check(v == 32'h0, $sformatf("CSTS %08h after the controller reset, expected 0", v));
    end
    disarm_reset(0);
    settle_writes(cmds);
    host.forget_all();
    host.msix_masked.delete();
  endtask

  task reenable_fn0(bit flr);
    if (flr) msix_control(1, 0);
    host.enable(32, 32);
    host.setup_msix(17);
  endtask

  function string seq_name(bit flr);
    return flr ? "FLR" : "controller reset";
  endfunction

  // Fused pairs split by a reset

  // A fused pair whose one half is taken while the other is read again, or whose Compare ends one
  // fetch read and whose Write sits in a later read that fails. The reset or FLR comes while the
  // taken half waits, and neither half may reach the back end or complete.
  task t_reset_fused_split();
    tb_cmd cmp, wr, c;
    tb_cmd cut[$];
    longint unsigned t0, t;
    start();
    io_queues(1, 32, 32);
    knobs.host_latency = 1500;
    knobs.host_jitter = 0;
    for (int round = 0; round < 6; round++) begin
      tb_sq_state s = host.sqs[1];
      bit flr = round >= 3;
      int kind = round % 3;
      int waiting;
      string what = kind == 0 ? "Compare taken, Write read again" : kind == 1 ? "Write taken, Compare read again" :
                                "Compare ending a fetch, Write in a later failing read";
      cut.delete();
      fused_pair(1, 3000 + 8 * round, 2, 1, cmp, wr);
      cmp.fixed_cid = 1;
      cmp.sqe.cid = 16'hF100 + 16'(2 * round);
      wr.fixed_cid = 1;
      wr.sqe.cid = 16'hF101 + 16'(2 * round);
      cut.push_back(cmp);
      cut.push_back(wr);
      if (kind < 2) begin
        host.place(cmp, 1);
        host.place(wr, 1);
        waiting = kind == 0 ? wr.slot : cmp.slot;
        add_beat_error(s.base + 64 * waiting, s.base + 64 * waiting + 64, 3, tnv_pkg::AxiRespSlverr);
        host.ring(1, t);
      end else begin
        // seven reads and the Compare fill one block, the Write opens the next
        for (int i = 0; i < 7; i++) begin
          c = tb_build::read(1, 3200 + i, 1);
          cut.push_back(c);
          host.place(c, 1);
        end
        host.place(cmp, 1);
        host.ring(1, t);
        wait_cycles(20);
        host.place(wr, 1);
        waiting = wr.slot;
        add_beat_error(s.base + 64 * waiting, s.base + 64 * waiting + 64, 3, tnv_pkg::AxiRespSlverr);
        host.ring(1, t);
      end
      // the reads that fill the block complete before the reset, only the pair is cut
      foreach (cut[i]) if (cut[i] != cmp && cut[i] != wr) host.wait_cmd(cut[i], 20000);
      t0 = now();
      while (s.error_returns[waiting] == 0 && now() - t0 < 20000) @(posedge vif.clk);
      check(s.error_returns[waiting] != 0, $sformatf("round %0d: the failing SQE read never returned", round));
      // the read again is now in flight for the host latency
      wait_cycles(300);
      note($sformatf("round %0d: %s with %s, %0d failed reads of slot %0d", round, seq_name(flr), what,
                     s.error_returns[waiting], waiting));
      reset_fn0(flr, cut);
      check(!cmp.done && !wr.done, $sformatf("round %0d: a half of the split pair completed across the %s", round,
                                             seq_name(flr)));
      check(!be.hist.exists(cmp.sqe.cid) && !be.hist.exists(wr.sqe.cid),
            $sformatf("round %0d: a half of the split pair reached the back end", round));
      err_rules.delete();
      reenable_fn0(flr);
      io_queues(1, 32, 32);
      // the pair's LBAs again, with a fused pair that must succeed
      fused_pair(1, 3000 + 8 * round, 2, 1, cmp, wr);
      submit_pair(cmp, wr, 1);
      host.wait_idle();
      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair after the %s ended %0h/%02h and %0h/%02h",
                                                         round, seq_name(flr), cmp.status.sct, cmp.status.sc,
                                                         wr.status.sct, wr.status.sc));
    end
    // every tag again, so that a tag held by a lost half would be met
    knobs.host_latency = 400;
    for (int i = 0; i < (TbEnterprise ? 1100 : 300); i++) host.submit(tb_build::read(1, 4000 + i % 64, 1), 1, i % 8 == 7);
    ring_all(host);
    finish_checks();
  endtask

  // AERs and events across resets

  function void raise_event(int fn, bit [2:0] event_type, bit [7:0] info, bit [7:0] log_page);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeEventRaise;
    r.fn = fn;
    r.payload.event_raise.event_type = event_type;
    r.payload.event_raise.event_info = info;
    r.payload.event_raise.log_page = log_page;
    be.outq.push_back(r);
  endfunction

  task expect_aer(tb_cmd aer, bit [2:0] event_type, bit [7:0] info, bit [7:0] log_page, string what);
    bit [31:0] dw0 = tb_model::event_dw0(event_type, info, log_page);
    host.wait_cmd(aer, 20000);
    check(aer.done && aer.dw0 == dw0, $sformatf("%s: AER done %0d DW0 %08h, expected %08h", what, aer.done, aer.dw0, dw0));
    wait_cycles(50);
    check(be.event_acks.size() != 0 && be.event_acks[$] == dw0,
          $sformatf("%s: last EVENT_ACK %08h, expected %08h", what, be.event_acks.size() != 0 ? be.event_acks[$] : 0, dw0));
  endtask

  // Outstanding AERs, a pending event and a masked type meet a controller reset and an FLR. After
  // the new enable no old AER completes, the pending event is gone and the mask is clear.
  task t_reset_aer_discard();
    tb_cmd a, b, old1, old2, late;
    tb_cmd none[$];
    longint unsigned t_cc;
    bit [31:0] v;
    int unsigned acks;
    start();
    for (int round = 0; round < 2; round++) begin
      bit flr = round == 1;
      // SMART reported and masked, then raised again (dropped) and a Notice left pending
      a = tb_build::aer();
      host.submit(a, 0);
      wait_cycles(300);
      raise_event(0, tnv_pkg::AerTypeSmart, 8'h01, 8'h02);
      expect_aer(a, tnv_pkg::AerTypeSmart, 8'h01, 8'h02, $sformatf("round %0d SMART", round));
      raise_event(0, tnv_pkg::AerTypeSmart, 8'h02, 8'h02);
      raise_event(0, tnv_pkg::AerTypeNotice, 8'h00, 8'h04);
      wait_cycles(300);
      acks = be.event_acks.size();
      reset_fn0(flr, none);
      reenable_fn0(flr);
      // the old AER's CID again: the pending Notice must not answer it
      b = tb_build::aer();
      b.fixed_cid = 1;
      b.sqe.cid = a.sqe.cid;
      host.submit(b, 0);
      wait_cycles(2000);
      check(!b.done, $sformatf("round %0d: AER after the %s completed with DW0 %08h, a discarded pending event",
                               round, seq_name(flr), b.dw0));
      // SMART is no longer masked
      raise_event(0, tnv_pkg::AerTypeSmart, 8'h03, 8'h02);
      expect_aer(b, tnv_pkg::AerTypeSmart, 8'h03, 8'h02, $sformatf("round %0d SMART after the %s", round, seq_name(flr)));
      check(be.event_acks.size() == acks + 1, $sformatf("round %0d: %0d EVENT_ACKs after the %s, expected 1", round,
                                                        be.event_acks.size() - acks, seq_name(flr)));

      // two AERs outstanding at the reset, and an event raised while it drains
      old1 = tb_build::aer();
      host.submit(old1, 0);
      old2 = tb_build::aer();
      host.submit(old2, 0);
      wait_cycles(1000);
      check(!old1.done && !old2.done, $sformatf("round %0d: AER completed with no event", round));
      acks = be.event_acks.size();
      if (flr) begin
        host.in_flr = 1;
        be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
        while (!be.seq_start.exists(0)) @(posedge vif.clk);
        wait_cycles(4);
        raise_event(0, tnv_pkg::AerTypeNotice, 8'h01, 8'h04);
        while (be.outq.size() != 0) @(posedge vif.clk);
        note($sformatf("round %0d: Notice raised during the FLR, taken by %0d, FLR_REQUEST taken at %0d", round, now(),
                       be.t_flr_request[0]));
        flr_wait_started(host);
      end else begin
        clear_enable(host, t_cc);
        raise_event(0, tnv_pkg::AerTypeNotice, 8'h01, 8'h04);
        while (be.outq.size() != 0) @(posedge vif.clk);
        note($sformatf("round %0d: Notice raised during the controller reset, taken by %0d, CC write taken at %0d", round,
                       now(), t_cc));
        wait_rdy_low(host, t_cc, v);
      end
      check(!old1.done && !old2.done, $sformatf("round %0d: an AER outstanding at the %s completed", round,
                                                seq_name(flr)));
      check(be.event_acks.size() == acks, $sformatf("round %0d: EVENT_ACK during the %s", round, seq_name(flr)));
      disarm_reset(0);
      host.forget_all();
      reenable_fn0(flr);
      // a new AER with a new CID: an old AER answering would name a CID the host does not have open
      late = tb_build::aer();
      host.submit(late, 0);
      wait_cycles(2000);
      check(!late.done, $sformatf("round %0d: AER after the %s completed with DW0 %08h", round, seq_name(flr), late.dw0));
      raise_event(0, tnv_pkg::AerTypeNotice, 8'h02, 8'h04);
      expect_aer(late, tnv_pkg::AerTypeNotice, 8'h02, 8'h04, $sformatf("round %0d Notice after the %s", round,
                                                                     seq_name(flr)));
      wait_cycles(2000);
    end
    io_queues(2, 16, 16);
    for (int i = 0; i < 20; i++) host.submit(tb_build::read(1, 60 + i, 1), 1 + i % 2);
    finish_checks();
  endtask

  // Rest of an FLR whose FLR_REQUEST has already been taken
  task flr_wait_started(tb_host h);
    longint unsigned t0 = now();
    while (!(be.t_flr_done.exists(h.fn) && be.t_flr_done[h.fn] > be.t_flr_request[h.fn]) && now() - t0 < 100000)
      @(posedge vif.clk);
    check(be.t_flr_done.exists(h.fn) && be.t_flr_done[h.fn] > be.t_flr_request[h.fn],
          $sformatf("function %0d: no FLR_DONE within 100000 cycles of FLR_REQUEST", h.fn));
    if (!(be.t_flr_done.exists(h.fn) && be.t_flr_done[h.fn] > be.t_flr_request[h.fn])) begin
      stop_now = 1;
      wait (0);
    end
    wait_cycles(8);
    h.in_flr = 0;
  endtask

  // Host writes and buffer reads of Reads in flight at the gate

  // Reads of 128 KiB move slowly to a host that takes few write beats, from a slow data buffer.
  // The reset comes while their host writes and buffer reads are open. No host request of the
  // function may start after the gate (the assertions in tb_top), every TRANSFER_DONE waits for
  // the buffer responses of its region, and no old write lands after the new enable, when the
  // same tags and buffers serve new commands.
  task t_reset_stale_writes();
    tb_cmd big[$];
    longint unsigned t0;
    int unsigned aw_at_low;
    start();
    io_queues(2, 32, 32);
    for (int round = 0; round < 2; round++) begin
      bit flr = round == 1;
      int unsigned moving = 0;
      knobs.host_ready_pct = 25;
      knobs.buf_latency = 400;
      big.delete();
      for (int i = 0; i < 6; i++) begin
        tb_cmd c = tb_build::read(1, 6000 + 64 * i, 32);
        big.push_back(c);
        host.submit(c, 1 + i % 2);
      end
      t0 = now();
      do begin
        @(posedge vif.clk);
        moving = 0;
        foreach (big[i])
          if (host_w_by_cmd.exists(big[i].serial) && host_w_by_cmd[big[i].serial] >= 64 &&
              host_w_by_cmd[big[i].serial] < 2048) moving++;
      end while (moving == 0 && now() - t0 < 40000);
      moving = 0;
      foreach (big[i])
        if (host_w_by_cmd.exists(big[i].serial) && host_w_by_cmd[big[i].serial] < 2048) moving++;
      note($sformatf("round %0d: %s with %0d Reads part way through their host writes, %0d buffer transactions open",
                     round, seq_name(flr), moving, buf_open.sum()));
      check(moving != 0, $sformatf("round %0d: no Read in its host writes when the %s began", round, seq_name(flr)));
      reset_fn0(flr, big);
      aw_at_low = host_aw_count;
      wait_cycles(3000);
      check(host_aw_count == aw_at_low, $sformatf("round %0d: %0d host AWs more than 3000 cycles into the idle function",
                                                 round, host_aw_count - aw_at_low));
      foreach (big[i]) check(!big[i].done, $sformatf("round %0d: %s completed across the %s", round, big[i].describe(),
                                                     seq_name(flr)));
      knobs.host_ready_pct = 90;
      knobs.buf_latency = 40;
      reenable_fn0(flr);
      io_queues(2, 32, 32);
      traffic(TbEnterprise ? 300 : 260, 2, 16384);
    end
    finish_checks();
  endtask

  // Queue protocol rules at the ports

  // A fused pair crosses a block, and the CQ has credit for the first block only, so the Compare
  // ends a fetch read with no later read in flight. Its beat fails once, and the host holds the
  // CQ entries of the reads ahead of it until a sweep of times around the return of the Compare's
  // one-SQE read. The credits then come back in the cycles where a rewind of the Compare's slot
  // can be outstanding while a fetch of the Write's block becomes possible. Were an SQE taken in
  // that window, a stale rewind would read the Write twice or break the pair. At the port, no
  // read starting at the Compare's slot may follow a read that started past it. With check_whole,
  // the read that follows a rewind must also take the Write with the Compare.
  task t_rewind_hold(bit check_whole);
    tb_cmd cmp, wr, c;
    tb_cmd all[$];
    longint unsigned t, t_reread;
    start();
    create_cq(1, 9, 1, 1, c);
    create_sq(1, 32, 1, c);
    knobs.host_latency = 600;
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.be_latency = 40;
    knobs.be_jitter = 0;
    host.record_fetches = 1;
    for (int round = 0; round < 24; round++) begin
      tb_sq_state s = host.sqs[1];
      int unsigned base = s.tail;
      int unsigned cslot = base + 7;
      int past = -1, late = -1, reread = -1;
      // one cycle a round across the return of the Compare's second read
      int offset = -8 + round;
      all.delete();
      check(base % 16 == 0, $sformatf("round %0d: SQ 1 tail %0d not at the start of a round", round, base));
      host.fetches.delete();
      host.cqs[1].stalled = 1;
      for (int i = 0; i < 7; i++) begin
        c = tb_build::read(1, 5000 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      fused_pair(1, 5100 + 16 * round, 2, 1, cmp, wr);
      host.place(cmp, 1);
      host.place(wr, 1);
      add_beat_error(s.base + 64 * cslot, s.base + 64 * cslot + 64, 1, tnv_pkg::AxiRespSlverr);
      for (int i = 0; i < 7; i++) begin
        c = tb_build::read(1, 5008 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      host.ring(1, t);
      // the Compare's one-SQE read
      t = now();
      while (reread < 0 && now() - t < 20000) begin
        @(posedge vif.clk);
        foreach (host.fetches[i]) if (i > 0 && host.fetches[i].sqid == 1 && host.fetches[i].slot == cslot) reread = i;
      end
      check(reread >= 0, $sformatf("round %0d: the Compare's failed SQE was not read again", round));
      t_reread = reread >= 0 ? host.fetches[reread].t : now();
      while (longint'(now()) < longint'(t_reread) + longint'(knobs.host_latency) + offset) @(posedge vif.clk);
      host.release_cq(1);
      host.wait_idle();
      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair ended %0h/%02h and %0h/%02h", round,
                                                         cmp.status.sct, cmp.status.sc, wr.status.sct, wr.status.sc));
      foreach (all[i]) check(all[i].succeeded(), $sformatf("round %0d: %s status %0h/%02h", round, all[i].describe(),
                                                           all[i].status.sct, all[i].status.sc));
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid != 1) continue;
        if (past < 0 && f.slot > cslot && f.slot < base + 16) past = i;
        if (past >= 0 && i > past && f.slot == cslot && late < 0) late = i;
        // a read of the Compare after its second one follows a rewind. The Compare ends an 8-entry
        // block, so that read reaches the port as two pieces split at 512 bytes, in consecutive cycles.
        if (check_whole && i > reread && reread >= 0 && f.slot == cslot) begin
          int unsigned whole = f.count;
          if (i + 1 < host.fetches.size() && host.fetches[i + 1].sqid == 1 && host.fetches[i + 1].slot == cslot + 1 &&
              host.fetches[i + 1].t == f.t + 1)
            whole += host.fetches[i + 1].count;
          check(whole >= 2, $sformatf("round %0d: read of the rewound Compare's slot %0d at %0d takes %0d SQE", round,
                                      cslot, f.t, whole));
        end
      end
      begin
        string reads = "";
        foreach (host.fetches[i])
          if (host.fetches[i].sqid == 1)
            reads = {reads, $sformatf(" %0d+%0d@%0d", host.fetches[i].slot, host.fetches[i].count,
                                      longint'(host.fetches[i].t) - longint'(t_reread))};
        note($sformatf("round %0d: CQ released %0d cycles after the Compare's second read, reads (slot+count@cycle):%s",
                       round, int'(knobs.host_latency) + offset, reads));
      end
      check(late < 0, $sformatf("round %0d: SQ 1 read from slot %0d at %0d, then the Compare's slot %0d again at %0d",
                                round, past >= 0 ? host.fetches[past].slot : 0, past >= 0 ? host.fetches[past].t : 0,
                                cslot, late >= 0 ? host.fetches[late].t : 0));
      err_rules.delete();
    end
    host.record_fetches = 0;
    finish_checks();
  endtask

  // Commands of a deleting SQ that the block completes itself: decoded after the Delete, an SQE
  // whose reads all failed, and a Compare left without its Write. Each entry written after the
  // Delete's SQE returned is written only once the consumed head has moved past its slot, which
  // the entry's own SQHD shows. An entry written before then is not of a deleting SQ. Slow SQE reads
  // returned out of order keep the consumed head behind the decoded commands, and with
  // with_errors some SQEs fail three reads.
  task t_delete_consume(bit with_errors);
    tb_cmd c, del, cmp;
    tb_cmd sq1[$];
    int unsigned own = 0, checked = 0;
    longint unsigned t_del_ret;
    start();
    create_cq(1, 64, 1, 1, c);
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    for (int round = 0; round < 4; round++) begin
      tb_sq_state s;
      longint unsigned t, t_round;
      knobs.host_latency = 400;
      create_sq(1, 64, 1, c);
      s = host.sqs[1];
      knobs.host_latency = 1200;
      knobs.host_jitter = 600;
      t_round = now();
      sq1.delete();
      for (int i = 0; i < 23; i++) begin
        c = tb_build::read(1, 9000 + 64 * round + 2 * i, 2);
        c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        if (with_errors && i % 5 == 3) begin
          c.exp_cid_ffff = 1;
          c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
          c.check_data = 0;
        end
        sq1.push_back(c);
        host.place(c, 1);
        if (with_errors && i % 5 == 3) add_beat_error(s.base + 64 * c.slot, s.base + 64 * c.slot + 64, 3, tnv_pkg::AxiRespSlverr);
      end
      // a Compare that is the last entry below the tail
      fused_pair(1, 9040 + 64 * round, 1, 1, cmp, c);
      cmp.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortMissingFused);
      cmp.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      cmp.check_data = 0;
      sq1.push_back(cmp);
      host.place(cmp, 1);
      del = tb_build::delete_q(1, 1);
      // the Delete ahead of the SQ's doorbell, beside it, or after its reads returned
      case (round)
        0: begin
          host.submit(del, 0);
          host.ring(1, t);
        end
        1: begin
          host.ring(1, t);
          host.submit(del, 0);
        end
        default: begin
          host.ring(1, t);
          wait_cycles(round == 2 ? 1300 : 2600);
          host.submit(del, 0);
        end
      endcase
      while (!host.sqs[0].returned[del.slot] && !del.done) @(posedge vif.clk);
      t_del_ret = now();
      host.wait_cmd(del, 100000);
      check(del.done && del.succeeded(), $sformatf("round %0d: Delete I/O SQ did not succeed", round));
      // the poller takes CQ 0 ahead of CQ 1, so an entry written just before the Delete's is
      // given time to be taken before the SQ is dropped
      wait_cycles(30);
      if (!del.done) begin
        foreach (sq1[i])
          if (!sq1[i].done)
            note($sformatf("round %0d: open %s, SQE returned %0d after %0d failed reads, at the back end %0d", round,
                           sq1[i].describe(), s.returned[sq1[i].slot], s.error_returns[sq1[i].slot],
                           be.hist.exists(sq1[i].sqe.cid) && be.hist[sq1[i].sqe.cid].t_command > t_round));
        stop_now = 1;
        wait (0);
      end
      foreach (sq1[i]) begin
        tb_cmd x = sq1[i];
        if (!x.done) continue;
        check(x.t_cqe < del.t_cqe, $sformatf("round %0d: %s: entry after the Delete's", round, x.describe()));
        // completed by the block itself: never at the back end
        if (!x.succeeded() && !(be.hist.exists(x.sqe.cid) && be.hist[x.sqe.cid].t_command > t_round) ||
            x.status.sc == tnv_pkg::ScDataXferError) begin
          own++;
          if (x.t_cqe > t_del_ret) begin
            check(x.cqe_slot_consumed, $sformatf("round %0d: %s: status %0h/%02h written with SQHD %0d, short of its slot",
                                                 round, x.describe(), x.status.sct, x.status.sc, x.cqe_sqhd));
            checked++;
          end
        end
      end
      note($sformatf("round %0d: %0d of %0d commands done, %0d completed by the block itself so far", round,
                     sq1.size() - outstanding_of(sq1), sq1.size(), own));
      foreach (sq1[i]) if (!sq1[i].done) begin
        host.outstanding.delete({16'h1, sq1[i].sqe.cid});
        host.release_cmd(sq1[i]);
      end
      host.drop_sq(1);
      err_rules.delete();
      // the CQ stays; wait out the back end so that the next round's CIDs are fresh there
      wait_cycles(8000);
    end
    check(own >= 8, $sformatf("only %0d commands completed by the block itself during deletions", own));
    check(checked >= 8, $sformatf("only %0d entries written after a Delete had their SQHD checked", checked));
    knobs.host_latency = 400;
    knobs.host_jitter = 64;
    knobs.be_latency = 200;
    create_sq(1, 16, 1, c);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(1, 9800 + i, 1), 1);
    finish_checks();
  endtask

  function int unsigned outstanding_of(tb_cmd cmds[$]);
    int unsigned n = 0;
    foreach (cmds[i]) if (!cmds[i].done) n++;
    return n;
  endfunction

  // First accesses after a sequence ends

  // Controller reset: CC writes setting EN, each followed by a CC read, from the disabling write
  // on. EN stays 0 while the reset drains, and the first write after CSTS.RDY falls starts an
  // enable with the AQA, ASQ and ACQ kept from before. Then doorbells through a second reset.
  // Shutdown: an invalid doorbell in the cycle after SHUTDOWN_DONE is taken is checked and
  // applied, and CSTS reads SHST 10b.
  task t_first_access_after();
    tb_cmd c, aer;
    tb_cmd none[$];
    tb_axil_op op;
    longint unsigned t_cc, t0, t_en, t_last_ignored, t_shn, t;
    bit [31:0] cc, v;
    bit [63:0] asq, acq;
    int unsigned ignored = 0;
    int unsigned gap = knobs.axil_gap_max;
    start();
    io_queues(2, 16, 16);
    knobs.be_latency = 1500;
    for (int i = 0; i < 16; i++) host.submit(tb_build::read(1, 100 + i, 2), 1 + i % 2);
    wait_cycles(800);
    host.rd(RegCc, cc);
    host.rd(RegAsq, asq[31:0]);
    host.rd(RegAsq + 4, asq[63:32]);
    host.rd(RegAcq, acq[31:0]);
    host.rd(RegAcq + 4, acq[63:32]);
    clear_enable(host, t_cc);
    knobs.axil_gap_max = 0;
    t0 = now();
    forever begin
      access(0, 1, RegCc, cc, op);
      check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("CC write during the reset answered %0d", op.resp));
      t_en = op.t_a;
      access(0, 0, RegCc, 0, op);
      if (op.data[0]) break;
      ignored++;
      t_last_ignored = t_en;
      if (now() - t0 > 100000) begin
        fail("CC.EN never rose from writes during and after the controller reset");
        stop_now = 1;
        wait (0);
      end
    end
    knobs.axil_gap_max = gap;
    note($sformatf("controller reset: %0d CC writes setting EN ignored, the write %0d cycles after the last of them took",
                   ignored, t_en - t_last_ignored));
    check(ignored >= 4, $sformatf("only %0d CC writes met the drain", ignored));
    check(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_cc && be.t_flush_done[0] < t_en,
          "CC.EN set by a write taken before the reset's FLUSH_DONE");
    check(t_en - t_last_ignored <= 8, $sformatf("CC writes %0d cycles apart around the fall of CSTS.RDY", t_en - t_last_ignored));
    if (ignored != 0 && t_en - t_last_ignored <= 8) cover_points.cg_reset_first_access.sample(ResetController);
    disarm_reset(0);
    host.forget_all();
    // the enable uses the kept admin queue registers
    void'(host.add_sq(0, asq, 32, 0));
    void'(host.add_cq(0, acq, 32, 0, 1));
    model.set_admin(32, 32);
    t0 = now();
    do host.rd(RegCsts, v); while (!v[0] && now() - t0 < 20000);
    check(v == 32'h1, $sformatf("CSTS %08h after the enable started right after the reset", v));
    host.setup_msix(17);
    c = tb_build::features(0, tnv_pkg::FidArbitration);
    c.check_dw0 = 1;
    c.exp_dw0 = 32'h7;
    admin(c);
    io_queues(2, 16, 16);

    // doorbells back to back through the fall of CSTS.RDY, none of them fetched
    host.record_fetches = 1;
    host.fetches.delete();
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 200 + i, 2), 1 + i % 2, 0);
    clear_enable(host, t_cc);
    knobs.axil_gap_max = 0;
    t0 = now();
    do begin
      access(0, 1, tb_host::sq_doorbell(1), host.sqs[1].tail, op);
      check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("doorbell during the reset answered %0d", op.resp));
      access(0, 0, RegCsts, 0, op);
    end while (op.data[0] && now() - t0 < 100000);
    access(0, 1, tb_host::sq_doorbell(2), host.sqs[2].tail, op);
    check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("doorbell right after CSTS.RDY fell answered %0d", op.resp));
    knobs.axil_gap_max = gap;
    wait_cycles(2000);
    foreach (host.fetches[i])
      check(host.fetches[i].t <= t_cc + StopLagWrite, $sformatf("SQ %0d slot %0d read %0d cycles after the disabling write",
                                                     host.fetches[i].sqid, host.fetches[i].slot, host.fetches[i].t - t_cc));
    host.record_fetches = 0;
    disarm_reset(0);
    host.forget_all();

    // shutdown with an AER outstanding, SHUTDOWN_DONE sent by hand
    knobs.be_latency = 200;
    knobs.be_ready_pct = 100;
    reenable_fn0(0);
    io_queues(1, 16, 16);
    aer = tb_build::aer();
    host.submit(aer, 0);
    wait_cycles(300);
    be.hold_shutdown_done = 1;
    host.record_fetches = 1;
    host.fetches.delete();
    host.reg_write(RegCc, cc | 32'h4000, t_shn);
    t0 = now();
    while (!be.t_shutdown.exists(0) && now() - t0 < 20000) @(posedge vif.clk);
    check(be.t_shutdown.exists(0), "no SHUTDOWN with nothing in flight");
    wait_cycles(sequence_wait());
    host.rd(RegCsts, v);
    check(v[3:0] == 4'b0101, $sformatf("CSTS %08h while SHUTDOWN_DONE is held", v));
    for (int i = be.jobs.size() - 1; i >= 0; i--) if (be.jobs[i].kind == JobShutdownDone) be.jobs.delete(i);
    @(negedge vif.clk);
    be.send_fn_message(tnv_pkg::BeShutdownDone, 0);
    @(negedge vif.clk);
    access(0, 1, tb_host::sq_doorbell(1), host.sqs[1].size, op);
    t = be.t_shutdown_done.exists(0) ? be.t_shutdown_done[0] : 0;
    note($sformatf("shutdown: SHUTDOWN_DONE taken at %0d, doorbell taken at %0d", t, op.t_a));
    // the register driver gets the doorbell taken two or three cycles after the message, depending on the build
    check(t != 0 && op.t_a > t && op.t_a <= t + 3, $sformatf("doorbell taken at %0d, SHUTDOWN_DONE at %0d", op.t_a, t));
    check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("doorbell right after the shutdown answered %0d", op.resp));
    host.rd(RegCsts, v);
    check(v[3:0] == 4'b1001, $sformatf("CSTS %08h after SHUTDOWN_DONE, expected SHST 10b and RDY", v));
    expect_event(aer, tnv_pkg::AerInfoInvalidDoorbellValue, "invalid SQ tail right after the shutdown");
    be.hold_shutdown_done = 0;
    knobs.be_ready_pct = 90;
    // a valid doorbell is applied and nothing is fetched, the admin SQ included
    c = tb_build::read(1, 300, 1);
    host.submit(c, 1);
    wait_cycles(2000);
    check(!c.done, "command rung after the shutdown completed");
    foreach (host.fetches[i])
      check(host.fetches[i].sqid == 0 || host.fetches[i].t <= t_shn + StopLagWrite,
            $sformatf("SQ %0d read %0d cycles after the SHN write", host.fetches[i].sqid, host.fetches[i].t - t_shn));
    host.record_fetches = 0;
    reset_fn0(0, none);
    reenable_fn0(0);
    io_queues(1, 16, 16);
    traffic(40, 1, 16384);
    finish_checks();
  endtask

  function int unsigned sequence_wait();
    return be.sequence_delay + 200;
  endfunction

  // FLR with be_req held from FLUSH_DONE on, so that FLR_DONE waits on the port. With window,
  // accesses while it waits must get SLVERR. An access taken in the cycle after FLR_DONE is taken
  // is served against reset values.
  task t_flr_window(bit window);
    tb_cmd cmds[$];
    tb_axil_op op;
    longint unsigned t0, t_req, t_offer, t_done;
    int unsigned held = 0;
    int unsigned gap = knobs.axil_gap_max;
    start();
    io_queues(2, 16, 16);
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    for (int i = 0; i < 20; i++) begin
      tb_cmd c = random_rw(1, 10000 + 16 * longint'(i), 16, 16384);
      cmds.push_back(c);
      host.submit(c, 1 + i % 2);
    end
    // commands wait at the back end, none in its transfer
    wait_cycles(600);
    knobs.be_latency = 200;
    be.hold_req_after_flush_done = 1;
    host.in_flr = 1;
    be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
    t0 = now();
    while (!be.t_flr_request.exists(0) && now() - t0 < 2000) @(posedge vif.clk);
    t_req = be.t_flr_request[0];
    while (!(flr_done_offered.exists(0) && flr_done_offered[0] > t_req) && now() - t0 < 100000) @(posedge vif.clk);
    check(flr_done_offered.exists(0) && flr_done_offered[0] > t_req, "FLR_DONE never presented");
    if (!(flr_done_offered.exists(0) && flr_done_offered[0] > t_req)) begin
      stop_now = 1;
      wait (0);
    end
    t_offer = flr_done_offered[0];
    knobs.axil_gap_max = 0;
    for (int i = 0; i < (window ? 6 : 0); i++) begin
      bit is_write = i % 2 == 1;
      access(0, is_write, is_write ? RegAqa : RegCc, 32'h00FF_00FF, op);
      check(op.resp == tnv_pkg::AxiRespSlverr && (is_write || op.data == 0),
            $sformatf("%s of %04h taken at %0d while FLR_DONE waits on be_req (presented at %0d) answered %0d data %08h, expected SLVERR",
                      is_write ? "write" : "read", op.addr, op.t_a, t_offer, op.resp, op.data));
      held++;
    end
    check(!be.t_flr_done.exists(0) || be.t_flr_done[0] < t_req, "FLR_DONE taken while be_req was held");
    // FLR_DONE taken two edges after the release, the access presented for the edge after that
    knobs.be_ready_pct = 100;
    @(negedge vif.clk);
    be_req_hold = 0;
    be.hold_req_after_flush_done = 0;
    @(negedge vif.clk);
    access(0, 1, RegAqa, 32'h001F_001F, op);
    knobs.axil_gap_max = gap;
    knobs.be_ready_pct = 90;
    t_done = be.t_flr_done.exists(0) ? be.t_flr_done[0] : 0;
    note($sformatf("FLR_REQUEST taken at %0d, FLR_DONE presented at %0d and taken at %0d, %0d accesses between, AQA write taken at %0d",
                   t_req, t_offer, t_done, held, op.t_a));
    check(t_done > t_offer && op.t_a == t_done + 1, $sformatf("AQA write taken at %0d, FLR_DONE at %0d", op.t_a, t_done));
    check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("AQA write in the cycle after FLR_DONE answered %0d", op.resp));
    host.in_flr = 0;
    check_reset_values(host, "after FLR", 32'h001F_001F);
    disarm_reset(0);
    settle_writes(cmds);
    host.forget_all();
    reenable_fn0(1);
    io_queues(2, 16, 16);
    traffic(40, 2, 16384);
    finish_checks();
  endtask

  // Abort at each stage of its target

  // Cycles from an Abort's SQE returning to its completion entry, with the admin CQ free
  localparam int unsigned AbortBound = 300;

  task abort_timed(tb_cmd ab, string key, string what, output longint unsigned t_ret);
    longint unsigned t0, cycles;
    host.submit(ab, 0);
    t0 = now();
    while (!host.sqs[0].returned[ab.slot] && now() - t0 < 20000) @(posedge vif.clk);
    t_ret = now();
    host.wait_cmd(ab, 20000);
    cycles = ab.done ? ab.t_cqe - t_ret : now() - t_ret;
    note($sformatf("Abort of %s: completion entry %0d cycles after its SQE returned, DW0 %08h", what, cycles, ab.dw0));
    $display("MEASURE abort_%s_cycles%s %0d %0d", key, build_suffix, cycles, AbortBound);
    check(ab.done && cycles <= AbortBound, $sformatf("Abort of %s: %0d cycles from its SQE to its completion entry, bound %0d",
                                                     what, cycles, AbortBound));
  endtask

  task abort_time(tb_cmd ab, string key, string what);
    longint unsigned t_ret;
    abort_timed(ab, key, what, t_ret);
  endtask

  // A target waiting for its GRANT, one already completed, a CID with no open command, an SQ that
  // does not exist, an SQID above the function's queues and an outstanding AER, which is not
  // aborted
  task t_abort_stages();
    tb_cmd c, aer;
    longint unsigned t0;
    start();
    io_queues(2, 16, 16);
    knobs.be_latency = 4000;
    knobs.be_jitter = 0;
    c = abort_target(16'hD100, 2000, 2);
    c.any_status = 1;
    host.submit(c, 1);
    t0 = now();
    while (!be.hist.exists(c.sqe.cid) && now() - t0 < 5000) @(posedge vif.clk);
    check(be.hist.exists(c.sqe.cid), "Abort target never reached the back end");
    abort_time(abort_cmd(1, c.sqe.cid, 1), "at_be", "a command waiting for its GRANT");
    host.wait_cmd(c, 20000);
    check_aborted(c, tnv_pkg::ScAbortRequested, "Abort at the back end");
    knobs.be_latency = 200;
    knobs.be_jitter = 100;

    abort_time(abort_cmd(1, c.sqe.cid, 0), "completed", "a command already completed");
    abort_time(abort_cmd(2, 16'hD1FF, 0), "no_command", "a CID with no open command");
    abort_time(abort_cmd(5, 16'hD1FE, 0), "absent_sq", "a CID on an SQ that does not exist");
    abort_time(abort_cmd(int'(model.io_q_count) + 1, 16'hD1FD, 0), "sqid_range", "an SQID above the function's queues");

    aer = tb_build::aer();
    host.submit(aer, 0);
    wait_cycles(500);
    abort_time(abort_cmd(0, aer.sqe.cid, 0), "aer", "an outstanding AER");
    check(!aer.done, "AER completed after an Abort that did not abort it");
    // the AER still answers an event
    raise_event(0, tnv_pkg::AerTypeSmart, 8'h01, 8'h02);
    expect_aer(aer, tnv_pkg::AerTypeSmart, 8'h01, 8'h02, "AER that an Abort named");
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 2200 + i, 1), 1 + i % 2);
    finish_checks();
  endtask

  // Targets that are open and cannot be aborted: a Read in its transfer, a Delete I/O SQ waiting
  // for its commands, an Abort waiting for its search, and an Abort naming itself
  task t_abort_busy_targets();
    tb_cmd c, del, ab1, ab2, self;
    tb_cmd sq2[$];
    longint unsigned t0, t_ret, cycles;
    start();
    io_queues(2, 16, 16);

    // the transfer is held back by the data buffer, so that host writes do not queue the Abort's entry
    knobs.buf_ready_pct = 3;
    c = abort_target(16'hD101, 2100, 16);
    host.submit(c, 1);
    t0 = now();
    while (!host_w_by_cmd.exists(c.serial) && now() - t0 < 20000) @(posedge vif.clk);
    check(host_w_by_cmd.exists(c.serial), "Abort target never started its transfer");
    abort_time(abort_cmd(1, c.sqe.cid, 0), "in_transfer", "a command in its transfer");
    note($sformatf("target had %0d of 256 data beats written when the Abort completed", host_w_by_cmd[c.serial]));
    host.wait_cmd(c);
    check(c.succeeded(), "Abort target in its transfer did not complete successfully");
    knobs.buf_ready_pct = 90;

    // a Delete I/O SQ waiting for commands at the back end, named by an Abort, which is named by another
    knobs.be_latency = 4000;
    knobs.be_jitter = 0;
    for (int i = 0; i < 6; i++) begin
      c = tb_build::read(1, 2300 + 2 * i, 2);
      c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      sq2.push_back(c);
      host.submit(c, 2);
    end
    wait_cycles(1500);
    del = tb_build::delete_q(1, 2);
    host.submit(del, 0);
    t0 = now();
    while (!host.sqs[0].returned[del.slot] && now() - t0 < 20000) @(posedge vif.clk);
    wait_cycles(200);
    check(!del.done, "Delete I/O SQ done before its commands at the back end");
    ab1 = abort_cmd(0, del.sqe.cid, 0);
    ab1.fixed_cid = 1;
    ab1.sqe.cid = 16'hD200;
    host.place(ab1, 0);
    ab2 = abort_cmd(0, 16'hD200, 0);
    abort_timed(ab2, "abort", "an Abort", t_ret);
    host.wait_cmd(ab1, 20000);
    cycles = ab1.done ? ab1.t_cqe - t_ret : now() - t_ret;
    note($sformatf("Abort of a Delete I/O SQ waiting for its commands: completion entry %0d cycles after its SQE returned, DW0 %08h",
                   cycles, ab1.dw0));
    $display("MEASURE abort_delete_sq_cycles%s %0d %0d", build_suffix, cycles, AbortBound);
    check(ab1.done && cycles <= AbortBound, $sformatf("Abort of a Delete I/O SQ: %0d cycles from its SQE to its completion entry, bound %0d",
                                                      cycles, AbortBound));
    host.wait_cmd(del, 100000);
    check(del.succeeded(), $sformatf("Delete I/O SQ named by an Abort ended %0h/%02h", del.status.sct, del.status.sc));
    foreach (sq2[i]) check(sq2[i].done && sq2[i].t_cqe < del.t_cqe, $sformatf("%s: no entry before the Delete's",
                                                                            sq2[i].describe()));
    host.drop_sq(2);
    knobs.be_latency = 200;
    knobs.be_jitter = 100;

    // an Abort naming its own CID
    self = abort_cmd(0, 16'hD201, 0);
    self.fixed_cid = 1;
    self.sqe.cid = 16'hD201;
    abort_time(self, "itself", "itself");
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 2400 + i, 1), 1);
    finish_checks();
  endtask

  // An Abort and a Delete I/O SQ of the same SQ in one admin doorbell, in both orders, while the
  // target and its neighbours wait at the back end for their GRANTs
  task t_abort_delete_race();
    tb_cmd c, ab, del, tgt;
    tb_cmd sq1[$];
    longint unsigned t0, t_round, t;
    start();
    create_cq(1, 16, 1, 1, c);
    for (int round = 0; round < 2; round++) begin
      bit abort_first = round == 0;
      int unsigned at_be;
      create_sq(1, 16, 1, c);
      knobs.be_latency = 4000;
      knobs.be_jitter = 0;
      t_round = now();
      sq1.delete();
      for (int i = 0; i < 4; i++) begin
        c = abort_target(16'hD300 + 16'(16 * round + i), 2500 + 8 * round + 2 * i, 2);
        c.any_status = 1;
        sq1.push_back(c);
        host.submit(c, 1, i == 3);
      end
      tgt = sq1[2];
      t0 = now();
      do begin
        @(posedge vif.clk);
        at_be = 0;
        foreach (sq1[i]) if (be.hist.exists(sq1[i].sqe.cid) && be.hist[sq1[i].sqe.cid].t_command > t_round) at_be++;
      end while (at_be < 4 && now() - t0 < 5000);
      check(at_be == 4, $sformatf("round %0d: only %0d commands at the back end", round, at_be));
      ab = abort_cmd(1, tgt.sqe.cid, 1);
      ab.check_dw0 = 0;
      del = tb_build::delete_q(1, 1);
      if (abort_first) begin
        host.place(ab, 0);
        host.place(del, 0);
      end else begin
        host.place(del, 0);
        host.place(ab, 0);
      end
      host.ring(0, t);
      host.wait_cmd(ab, 20000);
      host.wait_cmd(del, 100000);
      note($sformatf("round %0d: %s first, Abort DW0 %08h completed %0d cycles after the doorbell, target %0h/%02h", round,
                     abort_first ? "Abort" : "Delete", ab.dw0, ab.t_cqe - t, tgt.status.sct, tgt.status.sc));
      check(ab.done && ab.t_cqe - t <= AbortBound + 2 * knobs.host_latency + 200,
            $sformatf("round %0d: Abort racing a Delete took %0d cycles from its doorbell", round, ab.t_cqe - t));
      check(del.done && del.succeeded(), $sformatf("round %0d: Delete I/O SQ racing an Abort did not succeed", round));
      foreach (sq1[i]) begin
        bit [7:0] sc = sq1[i].status.sc;
        check(sq1[i].done && sq1[i].t_cqe < del.t_cqe, $sformatf("round %0d: %s: no entry before the Delete's", round,
                                                                sq1[i].describe()));
        if (sq1[i] == tgt && sc == tnv_pkg::ScAbortRequested) check_aborted(sq1[i], sc, "Abort racing a Delete");
        else check_aborted(sq1[i], tnv_pkg::ScAbortSqDeleted, "Delete racing an Abort");
      end
      // DW0 bit 0 is clear exactly when the target completes with Command Abort Requested
      check((tgt.status.sc == tnv_pkg::ScAbortRequested) == (ab.dw0[0] == 0),
            $sformatf("round %0d: target ended %0h/%02h, Abort DW0 %08h", round, tgt.status.sct, tgt.status.sc, ab.dw0));
      host.drop_sq(1);
      knobs.be_latency = 200;
      wait_cycles(500);
    end
    create_sq(1, 16, 1, c);
    for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 2600 + i, 1), 1);
    finish_checks();
  endtask
