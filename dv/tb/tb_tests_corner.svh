  // Shutdown bound, Abort on a full CQ, admin PSDT and AER completions on full admin CQs

  task run_corner(string name, output bit found);
    found = 1;
    case (name)
      "shutdown_idle_bound": t_shutdown_idle_bound();
      "shutdown_in_enable": t_shutdown_in_enable();
      "abort_full_cq": t_abort_full_cq();
      "admin_psdt": t_admin_psdt();
      "aer_full_fns": begin
        if (TbEnterprise) t_aer_full_fns();
        else fail("aer_full_fns needs further functions, which only the enterprise build has");
      end
      default: found = 0;
    endcase
  endtask

  // Shutdown with nothing in flight

  localparam int unsigned ShutdownIdleBound = 15;

  // SHN write, then SHUTDOWN on be_req and SHST 10b at SHUTDOWN_DONE. With be_req_ready held
  // high the cycle SHUTDOWN is taken is the cycle it is first presented.
  task shutdown_measure(string what, bit [1:0] shn, ref longint unsigned worst);
    bit [31:0] cc, csts;
    longint unsigned t_shn, t0, lag;
    int unsigned shutdowns = be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0;
    host.rd(RegCc, cc);
    host.reg_write(RegCc, (cc & ~32'hC000) | (32'(shn) << 14), t_shn);
    host.rd(RegCsts, csts);
    check(csts[3:2] == 2'b01, $sformatf("%s: CSTS %08h right after the SHN write, expected SHST 01b", what, csts));
    t0 = now();
    while ((be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0) == shutdowns && now() - t0 < 2000) @(posedge vif.clk);
    if ((be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0) != shutdowns + 1) begin
      fail($sformatf("%s: no SHUTDOWN within 2000 cycles of the SHN write", what));
      stop_now = 1;
      wait (0);
    end
    lag = be.t_shutdown[0] - t_shn;
    if (lag > worst) worst = lag;
    note($sformatf("%s: SHUTDOWN %0d cycles after the SHN write was taken", what, lag));
    check(lag <= ShutdownIdleBound, $sformatf("%s: SHUTDOWN %0d cycles after the SHN write, bound %0d", what, lag,
                                              ShutdownIdleBound));
    t0 = now();
    do host.rd(RegCsts, csts); while (csts[3:2] != 2'b10 && now() - t0 < 5000);
    check(csts[3:2] == 2'b10 && be.t_shutdown_done.exists(0) && be.t_shutdown_done[0] > be.t_shutdown[0],
          $sformatf("%s: CSTS %08h after SHUTDOWN_DONE, expected SHST 10b", what, csts));
  endtask

  // Controller reset that ends a shutdown, then a new enable with one queue pair
  task shutdown_reset_enable(bit queues = 1);
    longint unsigned t_cc;
    bit [31:0] csts;
    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, csts);
    check(csts == 32'h0, $sformatf("CSTS %08h after the controller reset that ends a shutdown", csts));
    disarm_reset(0);
    host.forget_all();
    if (!queues) return;
    host.enable(32, 32);
    host.setup_msix(2);
    io_queues(1, 16, 16);
  endtask

  task t_shutdown_idle_bound();
    tb_cmd aers[$];
    tb_cmd held[$];
    bit [31:0] cc, csts;
    longint unsigned worst = 0;
    longint unsigned t0;
    bit all_written;
    knobs.be_ready_pct = 100;
    knobs.host_latency = 100;
    be.sequence_delay = 50;
    start(32, 32, 2);
    io_queues(1, 16, 16);

    // normal shutdown after traffic, with two AERs outstanding
    for (int i = 0; i < 8; i++) host.submit(random_rw(1, 40000 + 64 * longint'(i), 64, 16384), 1, i == 7);
    host.wait_idle();
    for (int i = 0; i < 2; i++) begin
      tb_cmd a = tb_build::aer();
      aers.push_back(a);
      host.submit(a, 0);
    end
    foreach (aers[i]) wait_returned(0, aers[i], "AER ahead of the shutdown");
    wait_cycles(300);
    shutdown_measure("normal shutdown with two AERs outstanding", 2'b01, worst);
    foreach (aers[i]) check(!aers[i].done, "AER completed during a shutdown with no event raised");
    shutdown_reset_enable();
    foreach (aers[i]) check(!aers[i].done, "AER completed after the controller reset that discards it");

    // entries written and MSI-X messages sent, but the entries still held by the host
    host.cqs[1].stalled = 1;
    for (int i = 0; i < 4; i++) begin
      tb_cmd c = tb_build::read(1, 41000 + 4 * i, 4);
      held.push_back(c);
      host.submit(c, 1, i == 3);
    end
    t0 = now();
    do begin
      @(posedge vif.clk);
      all_written = 1;
      foreach (held[i]) if (held[i].t_cqe == 0) all_written = 0;
    end while (!all_written && now() - t0 < 20000);
    check(all_written, "entries of the held CQ never written");
    wait_cycles(300);
    shutdown_measure("normal shutdown with four entries held by the host", 2'b01, worst);
    host.release_cq(1);
    host.wait_idle();
    shutdown_reset_enable(0);

    // abrupt shutdown of a function that has only its admin queues
    host.enable(32, 32);
    host.setup_msix(1);
    wait_cycles(200);
    shutdown_measure("abrupt shutdown right after the enable", 2'b10, worst);
    shutdown_reset_enable(0);

    // shutdown while CSTS.RDY is 0, then an enabling write clears SHST. The reset kept CC.SHN
    // at 10b, so it is written back to 00b first.
    host.rd(RegCc, cc);
    host.wr(RegCc, cc & ~32'hC000);
    wait_cycles(100);
    shutdown_measure("normal shutdown with CSTS.RDY 0", 2'b01, worst);

    // shutdown after an enable refused for CC.MPS 1, whose CSTS.CFS the next CC write clearing EN
    // clears
    host.wr(RegCc, 32'h0046_0000);
    host.wr(RegCc, 32'h0046_0081);
    host.rd(RegCsts, csts);
    check(csts == 32'h2, $sformatf("CSTS %08h after an enable with CC.MPS 1, expected CFS alone", csts));
    host.allow_cfs = 1;
    shutdown_measure("abrupt shutdown after a refused enable", 2'b10, worst);
    host.wr(RegCc, 32'h0046_8080);
    host.rd(RegCsts, csts);
    check(csts[1:0] == 2'b00, $sformatf("CSTS %08h after EN cleared on a refused enable", csts));
    host.allow_cfs = 0;
    host.enable(32, 32);
    host.rd(RegCsts, csts);
    check(csts == 32'h1, $sformatf("CSTS %08h after the enable that follows a shutdown with CSTS.RDY 0", csts));
    host.setup_msix(2);
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    $display("MEASURE shutdown_idle_worst_cycles%s %0d %0d", build_suffix, worst, ShutdownIdleBound);
    finish_checks();
  endtask

  // SHN write taken while the function's own enable creates its admin queues (CSTS.RDY 0), one
  // cycle later each round. The enable finishes and sets CSTS.RDY, and SHUTDOWN follows within
  // the bound of that cycle. CSTS is read back to back after the SHN write, so the cycle RDY is
  // set lies after the last read of 0 (or the enabling write) and no later than the first read
  // of 1. The bound is taken from that first read, or from the SHN write if it came later.
  task t_shutdown_in_enable();
    longint unsigned worst = 0;
    longint unsigned widest = 0;
    bit [31:0] csts;
    knobs.be_ready_pct = 100;
    knobs.axil_gap_max = 0;
    be.sequence_delay = 50;
    start(32, 32, 2);

    // for the record, the same enable without the SHN write, with CSTS read back to back
    begin
      longint unsigned t_en, t_low, t0;
      tb_axil_op op;
      shutdown_reset_enable(0);
      host.reg_write(RegCc, 32'h0046_0001, t_en);
      t_low = t_en;
      t0 = now();
      do begin
        access(0, 0, RegCsts, 0, op);
        if (!op.data[0]) t_low = op.t_a;
      end while (!op.data[0] && now() - t0 < 2000);
      note($sformatf("enable alone: CSTS.RDY set %0d to %0d cycles after the enabling write", t_low + 1 - t_en,
                     op.t_a - t_en));
    end

    for (int d = 0; d < 8; d++) begin
      longint unsigned asq = host.alloc_pages(1);
      longint unsigned acq = host.alloc_pages(1);
      longint unsigned t_en, t_shn, t_low, t_high, t_ref, t0, lag;
      int unsigned shutdowns;
      tb_axil_op op;
      shutdown_reset_enable(0);
      host.wr(RegCc, 32'h0046_0000);
      host.wr(RegAqa, 32'h001F_001F);
      host.wr(RegAsq, asq[31:0]);
      host.wr(RegAsq + 4, asq[63:32]);
      host.wr(RegAcq, acq[31:0]);
      host.wr(RegAcq + 4, acq[63:32]);
      shutdowns = be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0;
      host.reg_write(RegCc, 32'h0046_0001, t_en);
      wait_cycles(d);
      host.reg_write(RegCc, 32'h0046_4001, t_shn);
      t_low = t_en;
      t_high = 0;
      t0 = now();
      do begin
        access(0, 0, RegCsts, 0, op);
        if (op.data[0]) t_high = op.t_a;
        else t_low = op.t_a;
      end while (t_high == 0 && now() - t0 < 2000);
      t0 = now();
      while ((be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0) == shutdowns && now() - t0 < 2000) @(posedge vif.clk);
      if (t_high == 0 || (be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0) == shutdowns) begin
        fail($sformatf("SHN write %0d cycles after the enabling write: CSTS.RDY %0s, SHUTDOWN %0s", t_shn - t_en,
                       t_high == 0 ? "never set" : "set", (be.n_shutdown.exists(0) ? be.n_shutdown[0] : 0) ==
                       shutdowns ? "never sent" : "sent"));
        continue;
      end
      t_ref = t_high > t_shn ? t_high : t_shn;
      lag = be.t_shutdown[0] - t_ref;
      if (lag > worst) worst = lag;
      if (t_high - t_low > widest) widest = t_high - t_low;
      note($sformatf("SHN write %0d cycles after the enabling write, CSTS.RDY set %0d to %0d cycles after it: SHUTDOWN %0d cycles after the write and %0d after the first read of RDY 1",
                     t_shn - t_en, t_low + 1 - t_en, t_high - t_en, be.t_shutdown[0] - t_shn, be.t_shutdown[0] - t_high));
      check(lag <= ShutdownIdleBound, $sformatf(
            "SHN write %0d cycles after the enabling write: SHUTDOWN %0d cycles after CSTS.RDY was last seen set late, bound %0d",
            t_shn - t_en, lag, ShutdownIdleBound));
      t0 = now();
      do host.rd(RegCsts, csts); while (csts[3:2] != 2'b10 && now() - t0 < 3000);
      check(csts[3:0] == 4'b1001, $sformatf("CSTS %08h after a shutdown taken during the enable", csts));
    end
    shutdown_reset_enable(0);
    host.enable(32, 32);
    host.setup_msix(2);
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    note($sformatf("CSTS.RDY set cycle known to within %0d cycles from the ports", widest));
    $display("MEASURE shutdown_in_enable_worst_cycles%s %0d %0d", build_suffix, worst, ShutdownIdleBound);
    finish_checks();
  endtask

  // Abort whose target holds the last free entry of its CQ

  // The outcomes that the specification allows once both have completed. A target that was
  // never sent has its entry written before its Abort's.
  function void check_abort_outcome(tb_cmd tgt, tb_cmd ab, string what);
    bit sent = be.hist.exists(tgt.sqe.cid);
    check(ab.done && ab.succeeded(), $sformatf("%s: Abort status %0h/%02h", what, ab.status.sct, ab.status.sc));
    check(tgt.done, $sformatf("%s: target not completed", what));
    if (ab.dw0 == 32'h0) begin
      check_aborted(tgt, tnv_pkg::ScAbortRequested, what);
      if (!sent)
        check(tgt.t_cqe != 0 && tgt.t_cqe < ab.t_cqe, $sformatf(
              "%s: Abort entry at %0d, target never sent has its entry at %0d", what, ab.t_cqe, tgt.t_cqe));
    end else if (ab.dw0 == 32'h1) begin
      // the target was not touched, so it had reached its transfer or completed
      check(tgt.succeeded() && sent && be.hist[tgt.sqe.cid].t_grant != 0,
            $sformatf("%s: Abort reports its target not aborted, target status %0h/%02h, sent %0d", what,
                      tgt.status.sct, tgt.status.sc, sent));
    end else fail($sformatf("%s: Abort DW0 %08h", what, ab.dw0));
    note($sformatf("%s: Abort DW0 %08h, target status %0h/%02h, target %s the back end", what, ab.dw0,
                   tgt.status.sct, tgt.status.sc, sent ? "reached" : "never reached"));
  endfunction

  task wait_written(tb_cmd c, longint unsigned limit, string what);
    longint unsigned t0 = now();
    while (c.t_cqe == 0 && now() - t0 < limit) @(posedge vif.clk);
    check(c.t_cqe != 0, $sformatf("%s: %s has no completion entry after %0d cycles", what, c.describe(), limit));
  endtask

  task wait_returned(int sqid, tb_cmd c, string what);
    longint unsigned t0 = now();
    while (!host.sqs[sqid].returned[c.slot] && now() - t0 < 5000) @(posedge vif.clk);
    check(host.sqs[sqid].returned[c.slot], $sformatf("%s: SQE of %s never read", what, c.describe()));
  endtask

  // Three Reads on SQ 2 whose COMMANDs wait ahead of the target on the held be_req
  task commands_ahead(ref tb_cmd ahead[$], input longint unsigned lba);
    for (int i = 0; i < 3; i++) begin
      tb_cmd c = tb_build::read(1, lba + 8 * i, 2);
      ahead.push_back(c);
      host.submit(c, 2, i == 2);
    end
    foreach (ahead[i]) wait_returned(2, ahead[i], "command ahead");
    wait_cycles(200);
  endtask

  task t_abort_full_cq();
    tb_cmd ahead[$];
    tb_cmd fill[$];
    tb_cmd c, tgt, ab, late;
    string what;
    knobs.host_latency = 100;
    knobs.be_latency = 300;
    knobs.be_jitter = 0;
    start(32, 4);
    create_cq(1, 4, 1, 1, c);
    create_sq(1, 8, 1, c);
    create_cq(2, 16, 2, 1, c);
    create_sq(2, 16, 2, c);

    // an I/O target that takes the last credit of CQ 1, whose other entries the host holds
    what = "Abort of an I/O command on a full CQ";
    host.cqs[1].stalled = 1;
    for (int i = 0; i < 2; i++) begin
      c = tb_build::flush(1);
      fill.push_back(c);
      host.submit(c, 1);
    end
    foreach (fill[i]) wait_written(fill[i], 5000, what);
    be_req_hold = 1;
    wait_cycles(4);
    commands_ahead(ahead, 7000);
    tgt = abort_target(16'hA700, 7100, 2);
    tgt.any_status = 1;
    host.submit(tgt, 1);
    wait_returned(1, tgt, what);
    late = tb_build::read(1, 7200, 1);
    host.submit(late, 1);
    wait_cycles(600);
    check(!host.sqs[1].returned[late.slot], $sformatf("%s: SQE read past the credit of CQ 1", what));
    ab = abort_cmd(1, tgt.sqe.cid, 1);
    ab.check_dw0 = 0;
    host.submit(ab, 0);
    wait_cycles(1200);
    if (ab.t_cqe != 0)
      check(!be.hist.exists(tgt.sqe.cid) && tgt.t_cqe != 0 && tgt.t_cqe < ab.t_cqe,
            $sformatf("%s: Abort completed while be_req was held, ahead of its target", what));
    else note($sformatf("%s: no Abort entry while be_req is held", what));
    be_req_hold = 0;
    wait_written(ab, 20000, what);
    wait_written(tgt, 20000, what);
    check(host.cqs[1].held == 3, $sformatf("%s: CQ 1 of 4 holds %0d entries, expected 3", what, host.cqs[1].held));
    check(!host.sqs[1].returned[late.slot], $sformatf("%s: SQE read while CQ 1 is full", what));
    host.release_cq(1);
    host.wait_cmd(tgt);
    host.wait_cmd(late);
    foreach (ahead[i]) host.wait_cmd(ahead[i]);
    check_abort_outcome(tgt, ab, what);
    foreach (fill[i]) check(fill[i].succeeded(), $sformatf("%s: %s failed", what, fill[i].describe()));
    foreach (ahead[i]) check(ahead[i].succeeded(), $sformatf("%s: %s failed", what, ahead[i].describe()));
    check(late.succeeded(), $sformatf("%s: %s failed", what, late.describe()));

    // a forwarded admin target, and its Abort, that take the last two credits of the admin CQ
    what = "Abort of a forwarded admin command on a full admin CQ";
    ahead.delete();
    fill.delete();
    host.cqs[0].stalled = 1;
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fill.push_back(c);
    host.submit(c, 0);
    wait_written(c, 5000, what);
    be_req_hold = 1;
    wait_cycles(4);
    commands_ahead(ahead, 7300);
    tgt = tb_build::firmware(tb_model::OpcIdentify, 32'h1);
    tgt.fixed_cid = 1;
    tgt.sqe.cid = 16'hA710;
    tgt.any_status = 1;
    host.submit(tgt, 0);
    wait_returned(0, tgt, what);
    wait_cycles(200);
    ab = abort_cmd(0, tgt.sqe.cid, 1);
    ab.check_dw0 = 0;
    host.submit(ab, 0);
    wait_returned(0, ab, what);
    late = tb_build::features(0, tnv_pkg::FidNumQueues);
    host.submit(late, 0);
    wait_cycles(1200);
    check(!host.sqs[0].returned[late.slot], $sformatf("%s: SQE read past the credit of the admin CQ", what));
    if (ab.t_cqe != 0)
      check(!be.hist.exists(tgt.sqe.cid) && tgt.t_cqe != 0 && tgt.t_cqe < ab.t_cqe,
            $sformatf("%s: Abort completed while be_req was held, ahead of its target", what));
    else note($sformatf("%s: no Abort entry while be_req is held", what));
    be_req_hold = 0;
    wait_written(ab, 20000, what);
    wait_written(tgt, 20000, what);
    check(host.cqs[0].held == 3, $sformatf("%s: admin CQ of 4 holds %0d entries, expected 3", what,
                                           host.cqs[0].held));
    check(!host.sqs[0].returned[late.slot], $sformatf("%s: SQE read while the admin CQ is full", what));
    host.release_cq(0);
    host.wait_cmd(late);
    foreach (ahead[i]) host.wait_cmd(ahead[i]);
    host.wait_cmd(tgt);
    host.wait_cmd(ab);
    check_abort_outcome(tgt, ab, what);
    foreach (ahead[i]) check(ahead[i].succeeded(), $sformatf("%s: %s failed", what, ahead[i].describe()));
    check(late.succeeded() && fill[0].succeeded(), $sformatf("%s: admin commands around the Abort failed", what));

    // both queues run again
    traffic(16, 2, 8192);
    finish_checks();
  endtask

  // Admin commands with PSDT 01b, 10b and 11b move their data with PRP1 and PRP2

  function tb_cmd psdt_firmware(bit [7:0] opc, bit [31:0] cdw10, int unsigned offset, bit [1:0] psdt);
    tb_cmd c = tb_build::admin(opc);
    c.name = $sformatf("psdt%0d%0d_opc%02h", psdt[1], psdt[0], opc);
    c.sqe.cdw10 = cdw10;
    tb_build::prp_setup(c, tb_model::firmware_bytes(c.sqe), tb_model::firmware_to_host(opc), offset);
    c.sqe.psdt = psdt;
    model.predict_admin(c);
    return c;
  endfunction

  // A member rather than a local, because Verilator's C++ for a fork that writes a local
  // associative array does not compile
  bit [1:0] seen_psdt[bit [15:0]];

  task t_admin_psdt();
    bit [1:0] kinds[3] = '{2'b01, 2'b10, 2'b11};
    tb_cmd sent[$];
    knobs.host_latency = 100;
    knobs.be_latency = 100;
    start();

    // PSDT of every ADMIN as the back end holds it
    fork
      forever begin
        @(posedge vif.clk);
        foreach (be.tags[i]) if (be.tags[i].admin) seen_psdt[be.tags[i].msg.sqe.cid] = be.tags[i].msg.sqe.psdt;
      end
    join_none

    foreach (kinds[k]) begin
      bit [1:0] psdt = kinds[k];
      int q = 1 + k;
      tb_cmd fw[$];
      tb_cmd c;
      // forwarded: one page, two pages, and PRP lists in both directions
      fw.push_back(psdt_firmware(tb_model::OpcIdentify, 32'h1, 'h800, psdt));
      fw.push_back(psdt_firmware(tb_model::OpcGetLogPage, {4'h0, 12'd127, 8'h0, 8'h02}, 'hF00, psdt));
      fw.push_back(psdt_firmware(tb_model::OpcVendorIn, 32'd3071, 'h100, psdt));
      fw.push_back(psdt_firmware(tb_model::OpcVendorOut, 32'd5119, 0, psdt));
      fw.push_back(psdt_firmware(tb_model::OpcVendorOut, 32'd2047, 'h40, psdt));
      foreach (fw[i]) host.submit(fw[i], 0, i == fw.size() - 1);
      foreach (fw[i]) host.wait_cmd(fw[i]);
      foreach (fw[i]) begin
        check(fw[i].succeeded(), $sformatf("%s: status %0h/%02h", fw[i].describe(), fw[i].status.sct,
                                           fw[i].status.sc));
        check(seen_psdt.exists(fw[i].sqe.cid) && seen_psdt[fw[i].sqe.cid] == psdt,
              $sformatf("%s: ADMIN message without the SQE's PSDT %b", fw[i].describe(), psdt));
      end

      // executed: queues created at PRP1, Get Features, and deletion
      c = tb_build::create_cq(q, 16, q, 1);
      c.sqe.psdt = psdt;
      void'(host.add_cq(q, c.sqe.dptr1, 16, q, 1));
      admin(c);
      check(c.succeeded(), $sformatf("Create I/O CQ with PSDT %b: status %0h/%02h", psdt, c.status.sct, c.status.sc));
      if (!c.succeeded()) host.drop_cq(q);
      c = tb_build::create_sq(q, 16, q);
      c.sqe.psdt = psdt;
      void'(host.add_sq(q, c.sqe.dptr1, 16, q));
      admin(c);
      check(c.succeeded(), $sformatf("Create I/O SQ with PSDT %b: status %0h/%02h", psdt, c.status.sct, c.status.sc));
      if (!c.succeeded()) begin
        host.drop_sq(q);
        continue;
      end
      c = tb_build::features(0, tnv_pkg::FidNumQueues);
      c.sqe.psdt = psdt;
      admin(c);
      for (int i = 0; i < 2; i++) begin
        tb_cmd w = tb_build::write(1, 50000 + 16 * k + 4 * i, 2, 4 * i);
        sent.push_back(w);
        host.submit(w, q);
        host.wait_cmd(w);
        sent.push_back(tb_build::read(1, 50000 + 16 * k + 4 * i, 2));
        host.submit(sent[$], q);
      end
      host.wait_idle();
      c = tb_build::delete_q(1, q);
      c.sqe.psdt = psdt;
      admin(c);
      if (c.succeeded()) host.drop_sq(q);
      c = tb_build::delete_q(0, q);
      c.sqe.psdt = psdt;
      admin(c);
      if (c.succeeded()) host.drop_cq(q);
    end
    foreach (sent[i]) check(sent[i].succeeded(), $sformatf("%s: status %0h/%02h", sent[i].describe(), sent[i].status.sct,
                                                          sent[i].status.sc));
    finish_checks();
  endtask

  // AER completions fill the admin CQs of several functions at once (enterprise build)

  function bit [7:0] aer_info(int f, int k);
    return 8'(8 * f + k);
  endfunction

  // After crossing the block, an EVENT_ACK can wait on be_req behind those of the other six
  // functions released in the same cycle, so we allow 64 cycles from B to its first presentation
  localparam int unsigned AerAckBound = 64;

  // The EVENT_ACKs with the DW0 of one AER completion: exactly one, first presented on be_req no
  // earlier than the write response of the completion's entry and within AerAckBound of it
  function void aer_ack_check(int f, int k, tb_cmd a, ref int unsigned ack_count[bit [31:0]],
                             ref longint unsigned worst);
    longint unsigned t_b = host_b_after(a.cqe_addr, a.t_cqe);
    check(ack_count.exists(a.exp_dw0) && ack_count[a.exp_dw0] == 1,
          $sformatf("function %0d AER %0d: %0d EVENT_ACKs with DW0 %08h", f, k,
                    ack_count.exists(a.exp_dw0) ? ack_count[a.exp_dw0] : 0, a.exp_dw0));
    check(t_b != 0, $sformatf("function %0d AER %0d: no write response seen for its entry at %h", f, k, a.cqe_addr));
    foreach (be.event_acks[i])
      if (be.event_acks[i] == a.exp_dw0) begin
        if (be.event_ack_t[i] > t_b + worst) worst = be.event_ack_t[i] - t_b;
        check(be.event_ack_t[i] >= t_b && be.event_ack_t[i] <= t_b + AerAckBound,
              $sformatf("function %0d AER %0d: EVENT_ACK presented at %0d, its entry's data at %0d and its B at %0d",
                        f, k, be.event_ack_t[i], a.t_cqe, t_b));
      end
  endfunction

  task t_aer_full_fns();
    int parked[$] = '{1, 4, 9, 14, 22, 27, 31};
    int reset_fn = 14;
    int users[$] = '{0, 1, 4, 9, 14, 22, 27, 31};
    bit [2:0] types[4] = '{tnv_pkg::AerTypeError, tnv_pkg::AerTypeSmart, tnv_pkg::AerTypeNotice,
                           tnv_pkg::AerTypeVendor};
    tb_cmd aers[int][$];
    tb_cmd side[$];
    tb_cmd written_before_reset[$];
    tb_cmd discarded[$];
    int unsigned acq[int];
    int unsigned acks_held;
    int unsigned written_held = 0;
    int unsigned ack_count[bit [31:0]];
    longint unsigned ack_worst = 0;
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    fn_bring_up(0);
    fn_std_queues(0);
    foreach (parked[i]) begin
      acq[parked[i]] = i % 2 == 0 ? 2 : 4;
      fn_bring_up(parked[i], 0, 32, acq[parked[i]]);
    end

    // four AERs each, decoded before any event
    foreach (parked[i]) begin
      int f = parked[i];
      for (int k = 0; k < 4; k++) begin
        tb_cmd a = tb_build::aer();
        fn_host[f].model.predict_admin(a);
        a.check_dw0 = 1;
        a.exp_dw0 = tb_model::event_dw0(types[k], aer_info(f, k), 8'(8'hC0 + k));
        aers[f].push_back(a);
        fn_host[f].submit(a, 0, k == 3);
      end
    end
    wait_cycles(1000);
    foreach (parked[i]) fn_host[parked[i]].cqs[0].stalled = 1;

    // four events a function, every function in turn, all queued at once
    for (int k = 0; k < 4; k++)
      foreach (parked[i]) begin
        tnv_pkg::tnv_be_rsp_t r = '0;
        r.kind = tnv_pkg::BeEventRaise;
        r.fn = 5'(parked[i]);
        r.payload.event_raise.event_type = types[k];
        r.payload.event_raise.event_info = aer_info(parked[i], k);
        r.payload.event_raise.log_page = 8'(8'hC0 + k);
        be.outq.push_back(r);
      end

    // function 0 runs admin and I/O work meanwhile
    for (int i = 0; i < 24; i++) begin
      tb_cmd c;
      if (i % 6 == 5) begin
        c = tb_build::features(0, tnv_pkg::FidNumQueues);
        host.model.predict_admin(c);
        host.submit(c, 0);
      end else begin
        c = fn2_cmd(0);
        host.submit(c, fn_qids[0][i%fn_qids[0].size()]);
      end
      side.push_back(c);
    end
    fn_wait_outq();
    wait_cycles(3000);

    // each held admin CQ is full with its oldest AERs, and the others wait
    foreach (parked[i]) begin
      int f = parked[i];
      tb_host h = fn_host[f];
      check(h.cqs[0].held == acq[f] - 1, $sformatf("function %0d: admin CQ of %0d holds %0d entries, expected %0d", f,
                                                    acq[f], h.cqs[0].held, acq[f] - 1));
      for (int k = 0; k < aers[f].size(); k++)
        check((aers[f][k].t_cqe != 0) == (k < acq[f] - 1),
              $sformatf("function %0d: AER %0d %s while the admin CQ of %0d is held", f, k,
                        aers[f][k].t_cqe != 0 ? "written" : "not written", acq[f]));
    end
    acks_held = be.event_acks.size();
    foreach (parked[i]) written_held += acq[parked[i]] - 1;
    note($sformatf("%0d EVENT_ACKs while the admin CQs are held with %0d AER completions written", acks_held,
                   written_held));
    check(acks_held == written_held, $sformatf("%0d EVENT_ACKs while the held admin CQs show %0d AER completions",
                                               acks_held, written_held));
    host.wait_idle(FnStallBound);
    fn_latency_report("function 0 beside full admin CQs of seven functions", side, FnStallBound,
                      "aer_full_fns_other_worst_cycles");

    // a controller reset of one function discards its completion still waiting for room, and
    // its next AER answers a new event
    begin
      tb_host h = fn_host[reset_fn];
      tb_cmd a = tb_build::aer();
      tnv_pkg::tnv_be_rsp_t r = '0;
      longint unsigned t_cc, t0;
      bit [31:0] csts;
      clear_enable(h, t_cc);
      wait_rdy_low(h, t_cc, csts);
      disarm_reset(reset_fn);
      h.forget_all();
      wait_cycles(300);
      check(aers[reset_fn][acq[reset_fn]-1].t_cqe == 0,
            $sformatf("function %0d: the AER completion waiting for room was written after its reset", reset_fn));
      h.enable(32, acq[reset_fn]);
      fn_msix_entry(h, 0);
      h.model.predict_admin(a);
      a.check_dw0 = 1;
      a.exp_dw0 = tb_model::event_dw0(tnv_pkg::AerTypeSmart, aer_info(reset_fn, 4), 8'hC4);
      h.submit(a, 0);
      t0 = now();
      while (!h.sqs[0].returned[a.slot] && now() - t0 < 5000) @(posedge vif.clk);
      wait_cycles(200);
      r.kind = tnv_pkg::BeEventRaise;
      r.fn = 5'(reset_fn);
      r.payload.event_raise.event_type = tnv_pkg::AerTypeSmart;
      r.payload.event_raise.event_info = aer_info(reset_fn, 4);
      r.payload.event_raise.log_page = 8'hC4;
      be.outq.push_back(r);
      h.wait_cmd(a, 20000);
      for (int k = 0; k < acq[reset_fn] - 1; k++) written_before_reset.push_back(aers[reset_fn][k]);
      for (int k = acq[reset_fn] - 1; k < aers[reset_fn].size(); k++) discarded.push_back(aers[reset_fn][k]);
      aers[reset_fn].delete();
      aers[reset_fn].push_back(a);
      check(fn_host[parked[0]].cqs[0].held == acq[parked[0]] - 1,
            $sformatf("function %0d: its held admin CQ changed during the reset of function %0d", parked[0], reset_fn));
    end

    // the others released in one cycle
    foreach (parked[i]) if (parked[i] != reset_fn) fn_host[parked[i]].release_cq(0);
    foreach (parked[i]) begin
      int f = parked[i];
      for (int k = 0; k < aers[f].size(); k++) fn_host[f].wait_cmd(aers[f][k], 20000);
    end

    // every entry's write response, then the bound for its EVENT_ACK
    begin
      longint unsigned t0 = now();
      longint unsigned t_last = 0;
      bit all_b = 0;
      while (!all_b && now() - t0 < 5000) begin
        all_b = 1;
        t_last = 0;
        foreach (parked[i])
          foreach (aers[parked[i]][k]) begin
            longint unsigned t_b = host_b_after(aers[parked[i]][k].cqe_addr, aers[parked[i]][k].t_cqe);
            if (t_b == 0) all_b = 0;
            else if (t_b > t_last) t_last = t_b;
          end
        if (!all_b) @(posedge vif.clk);
      end
      check(all_b, "AER entries without a write response 5000 cycles after their data");
      while (now() <= t_last + AerAckBound) @(posedge vif.clk);
    end
    foreach (be.event_acks[i]) begin
      if (ack_count.exists(be.event_acks[i])) ack_count[be.event_acks[i]]++;
      else ack_count[be.event_acks[i]] = 1;
    end
    // one EVENT_ACK for every completion written, none before its entry's B and none for the discarded one
    foreach (parked[i]) begin
      int f = parked[i];
      for (int k = 0; k < aers[f].size(); k++) aer_ack_check(f, k, aers[f][k], ack_count, ack_worst);
    end
    foreach (written_before_reset[k]) aer_ack_check(reset_fn, k, written_before_reset[k], ack_count, ack_worst);
    foreach (discarded[k])
      check(!ack_count.exists(discarded[k].exp_dw0),
            $sformatf("function %0d: %0d EVENT_ACKs with DW0 %08h of the AER completion its reset discarded", reset_fn,
                      ack_count.exists(discarded[k].exp_dw0) ? ack_count[discarded[k].exp_dw0] : 0,
                      discarded[k].exp_dw0));
    check(be.event_acks.size() == 4 * parked.size(),
          $sformatf("%0d EVENT_ACKs for %0d AER completions written", be.event_acks.size(), 4 * parked.size()));
    note($sformatf("EVENT_ACKs at most %0d cycles after their entry's write response, bound %0d", ack_worst,
                   AerAckBound));
    fn_finish(users);
  endtask
