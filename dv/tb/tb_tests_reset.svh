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
      check(host.fetches[i].t <= t_shn + 2, $sformatf("SQ %0d slot %0d read at %0d, %0d cycles after the SHN write",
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
        check(op.resp == tnv_pkg::AxiRespSlverr && op.data == 0,
              $sformatf("function %0d in FLR: %s of %04h answered %0d data %08h, expected SLVERR and 0", h.fn,
                        is_write ? "write" : "read", op.addr, op.resp, op.data));
        refused++;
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

  // One SQ whose SQE reads always fail beside an SQ of 4 KiB reads. The good SQ must keep at
  // least half of the throughput it has alone.
  task t_fetch_bad_sq();
    real alone, beside;
    bit feeding = 1;
    int unsigned bad_done = 0;
    int unsigned bad_before;
    knobs.quiet();
    start();
    io_queues(2, 64, 64);
    read_run(512, 20000, alone);

    add_error(0, 0, host.sqs[2].base, host.sqs[2].base + 64 * host.sqs[2].size, 1 << 30, tnv_pkg::AxiRespDecerr);
    // eight commands of the failing SQ open at all times
    fork
      begin
        tb_cmd open_bad[$];
        while (feeding) begin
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
    feeding = 0;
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
        traffic(300, 4, 32768);
        fn0_running = 0;
      end
    join_none
    fn1_traffic(h1, 100, 4, sent1);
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
