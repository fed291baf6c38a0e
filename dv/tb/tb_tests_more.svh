  // Random run with corrupted commands, MSI-X, arbitration, disable, deletion and full CQs

  // Blocks of 16 LBAs per queue, each held by one command in flight at a time
  tb_cmd lba_holder[int];
  bit aer_loop_stop;
  bit aer_loop_idle;
  int unsigned aer_events;

  task lba_slot(int q, output int k);
    longint unsigned t0 = now();
    forever begin
      int first = $urandom_range(0, 63);
      for (int i = 0; i < 64; i++) begin
        k = q * 64 + (first + i) % 64;
        if (!lba_holder.exists(k) || lba_holder[k].done) return;
      end
      @(posedge vif.clk);
      if (now() - t0 > knobs.stall_cycles) begin
        fail($sformatf("queue %0d: no free LBA block for %0d cycles", q, knobs.stall_cycles));
        stop_now = 1;
        wait (0);
      end
    end
  endtask

  // A valid command of up to 16 KiB inside the 16-block range at lba
  function tb_cmd valid_cmd(int nsid, longint unsigned lba);
    int unsigned block = model.ns[nsid].block;
    int unsigned max_nlb = 16384 / block;
    int unsigned nlb;
    int unsigned offset = $urandom_range(0, 3) == 0 ? 0 : 4 * $urandom_range(0, 1023);
    int unsigned pick = $urandom_range(0, 99);
    if (max_nlb > 16) max_nlb = 16;
    nlb = $urandom_range(1, max_nlb);
    if (pick < 40) return tb_build::read(nsid, lba, nlb, offset);
    if (pick < 75) return tb_build::write(nsid, lba, nlb, offset);
    if (pick < 82) return tb_build::flush(nsid);
    if (pick < 88) return tb_build::write_zeroes(nsid, lba, nlb);
    if (pick < 94) return tb_build::dsm(nsid, $urandom_range(1, 8));
    return tb_build::compare(nsid, lba, nlb);
  endfunction

  // One check failure of the I/O command checks, with the model's status
  function tb_cmd corrupt_cmd(int kind, longint unsigned lba);
    tb_cmd c;
    bit [7:0] bad_opc[$] = '{8'h03, 8'h04, 8'h0D, 8'h11, 8'h7E, 8'h80, 8'hFF};
    bit [31:0] bad_nsid[$] = '{32'h0, 32'h4, 32'h5, 32'h8, 32'h9, 32'h100, 32'hFFFF_FFFF};
    case (kind)
      0: begin
        c = tb_build::read(1, lba, 1);
        c.sqe.opc = bad_opc[$urandom_range(0, bad_opc.size() - 1)];
      end
      1: begin
        c = $urandom_range(0, 1) ? tb_build::read(1, lba, 2) : tb_build::write(1, lba, 1);
        c.sqe.nsid = bad_nsid[$urandom_range(0, bad_nsid.size() - 1)];
      end
      2: begin
        if ($urandom_range(0, 1)) c = tb_build::read(3, 4096 - $urandom_range(0, 3), $urandom_range(5, 8));
        else c = tb_build::write(1, 64'hFFFF_FFFF_FFFF_FFF0 + $urandom_range(0, 15), 16);
      end
      3: begin
        if ($urandom_range(0, 1)) c = tb_build::read(1, lba, $urandom_range(65, 1024));
        else c = tb_build::write(2, lba, $urandom_range(513, 4096));
      end
      4: begin
        c = tb_build::read(1, lba, $urandom_range(1, 4));
        c.sqe.psdt = 2'b11;
      end
      5: begin
        c = tb_build::write(1, lba, $urandom_range(1, 4), 4 * $urandom_range(0, 1023));
        c.sqe.dptr1[1:0] = $urandom_range(1, 3);
      end
      6: begin
        // exactly two pages: PRP2 must be page aligned
        c = tb_build::read(1, lba, 2, 0);
        c.sqe.dptr2 += 8 * $urandom_range(1, 511);
      end
      7: begin
        // more than two pages: PRP2 is a list pointer and must be qword aligned
        c = tb_build::write(1, lba, 4, 0);
        c.sqe.dptr2 += $urandom_range(1, 7);
      end
      8: begin
        c = tb_build::read(1, lba, 1);
        c.sqe.fuse = 2'b11;
      end
      9: begin
        c = $urandom_range(0, 1) ? tb_build::read(1, lba, 1) : tb_build::write(1, lba, 1);
        c.sqe.fuse = 2'b01;
      end
      10: begin
        c = tb_build::read(1, lba, 1);
        c.sqe.fuse = 2'b10;
      end
      11: begin
        c = tb_build::write(1, lba, 1);
        c.sqe.fuse = 2'b10;
      end
      default: begin
        c = tb_build::compare(1, lba, 1);
        c.sqe.fuse = 2'b01;
      end
    endcase
    model.predict_io(c);
    // the model sees one command; the neighbours decide a missing partner
    if (kind >= 11 && c.exp_sct == 0 && c.exp_sc == 0)
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortMissingFused);
    c.corrupt = 1;
    c.check_data = 0;
    // the block may touch none of its buffers
    host.release_cmd(c);
    return c;
  endfunction

  // One bad doorbell of the kinds rejected whatever the timing
  task bad_doorbell(int nq);
    case ($urandom_range(0, 3))
      0: host.wr(tb_host::sq_doorbell($urandom_range(nq + 1, 64)), $urandom_range(0, 7));
      1: host.wr(tb_host::cq_doorbell($urandom_range(nq + 1, 64)), 0);
      2: begin
        int q = $urandom_range(1, nq);
        host.wr(tb_host::sq_doorbell(q), host.sqs[q].size + $urandom_range(0, 200));
      end
      default: begin
        int q = $urandom_range(1, nq);
        if (host.cqs.exists(q)) host.wr(tb_host::cq_doorbell(q), host.cqs[q].size + $urandom_range(0, 200));
        else host.wr(tb_host::cq_doorbell(1), host.cqs[1].size + $urandom_range(0, 200));
      end
    endcase
  endtask

  // Keeps one AER outstanding; each Error event is read and unmasked through the log page
  task aer_loop();
    forever begin
      tb_cmd aer = tb_build::aer();
      bit [31:0] dw0_a = tb_model::event_dw0(tnv_pkg::AerTypeError, tnv_pkg::AerInfoInvalidDoorbell,
                                             tnv_pkg::LogPageError);
      bit [31:0] dw0_b = tb_model::event_dw0(tnv_pkg::AerTypeError, tnv_pkg::AerInfoInvalidDoorbellValue,
                                             tnv_pkg::LogPageError);
      host.submit(aer, 0);
      aer_loop_idle = 1;
      while (!aer.done && !aer_loop_stop) @(posedge vif.clk);
      aer_loop_idle = 0;
      if (!aer.done) begin
        aer.no_completion = 1;
        host.outstanding.delete({16'h0, aer.sqe.cid});
        return;
      end
      aer_events++;
      check(aer.dw0 == dw0_a || aer.dw0 == dw0_b, $sformatf("AER DW0 %08h is not a doorbell Error event", aer.dw0));
      read_error_log();
    end
  endtask

  task t_corrupt_20k(int unsigned commands);
    int nq = 8;
    int unsigned bad_doorbells = 0;
    int unsigned corrupted = 0;
    bit [1:0] last_fuse[int];
    bit need_plain[int];
    real pct;
    void'($value$plusargs("commands=%d", commands));
    commands = knobs.scaled(commands);
    knobs.host_err_per_100k_beats = 100;
    start();
    io_queues(nq, 32, 64, 2);
    fork
      aer_loop();
    join_none
    for (int q = 1; q <= nq; q++) begin
      last_fuse[q] = 0;
      need_plain[q] = 0;
    end
    for (int unsigned i = 0; i < commands; i++) begin
      int q = $urandom_range(1, nq);
      int k;
      int nsid = $urandom_range(1, 2);
      longint unsigned lba;
      tb_cmd c;
      bit bad = !need_plain[q] && $urandom_range(0, 4) == 0;
      lba_slot(q, k);
      lba = 200000 + 16 * longint'(k);
      if (bad) begin
        int kind = $urandom_range(0, 12);
        // a FUSE 10b right after a FUSE 01b would make a pair
        while (kind inside {10, 11} && last_fuse[q] == 2'b01) kind = $urandom_range(0, 9);
        c = corrupt_cmd(kind, lba);
        corrupted++;
      end else begin
        c = valid_cmd(nsid, lba);
        lba_holder[k] = c;
      end
      host.submit(c, q, $urandom_range(0, 2) != 0);
      last_fuse[q] = c.sqe.fuse;
      need_plain[q] = c.sqe.fuse == 2'b01;
      if ($urandom_range(0, 149) == 0) begin
        bad_doorbell(nq);
        bad_doorbells++;
      end
      if (i % 2000 == 1999) note($sformatf("%0d commands submitted, %0d completed", i + 1, host.completions));
    end
    for (int s = 1; s <= nq; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end

    // drain everything but the AER, then let the last event settle
    host.last_progress = now();
    while (host.outstanding.size() > (aer_loop_idle ? 1 : 0) || !aer_loop_idle) begin
      @(posedge vif.clk);
      if (now() - host.last_progress > knobs.stall_cycles) begin
        fail($sformatf("%0d commands outstanding, no completion for %0d cycles", host.outstanding.size(),
                       knobs.stall_cycles));
        foreach (host.outstanding[key]) note($sformatf("  outstanding %s", host.outstanding[key].describe()));
        stop_now = 1;
        wait (0);
      end
    end
    wait_cycles(3000);
    aer_loop_stop = 1;
    wait_cycles(10);
    finish_checks();

    note($sformatf("%0d commands, %0d corrupted (%0d completed as corrupted), %0d misses, %0d bad doorbells, %0d AER events, %0d host read errors on commands",
                   commands, corrupted, host.corrupt_total, host.corrupt_miss, bad_doorbells, aer_events,
                   host_read_error_hit.size()));
    check(host.corrupt_total == corrupted, $sformatf("%0d corrupted commands submitted, %0d completed", corrupted,
                                                     host.corrupt_total));
    if (bad_doorbells != 0) check(aer_events != 0, "bad doorbells raised no Error event");
    if (host.corrupt_total != 0) begin
      pct = 100.0 * real'(host.corrupt_total - host.corrupt_miss) / real'(host.corrupt_total);
      $display("MEASURE corrupt_status_match_pct%s %0.2f 99.5", build_suffix, pct);
      check(pct >= 99.5, $sformatf("corrupted commands: status matches the model on %0.2f%%, below 99.5%%", pct));
    end else begin
      $display("MEASURE corrupt_status_match_pct%s none 99.5", build_suffix);
      fail("no corrupted command completed");
    end
  endtask

  // MSI-X: vector mask and PBA, Function Mask, MSI-X disabled, a CQ without interrupts

  task read_pba_bit(int vec, output bit pending);
    bit [31:0] v;
    host.rd(RegMsixPba + 8 * (vec / 64) + 4 * ((vec % 64) / 32), v);
    pending = v[vec%32];
  endtask

  task run_reads(int q, int n, longint unsigned lba);
    tb_cmd c[$];
    for (int i = 0; i < n; i++) begin
      tb_cmd r = tb_build::read(1, lba + i, 1);
      c.push_back(r);
      host.submit(r, q);
    end
    foreach (c[i]) host.wait_cmd(c[i]);
  endtask

  task msix_control(bit enable, bit fn_mask);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeMsixControl;
    r.payload.msix.msix_enable = enable;
    r.payload.msix.fn_mask = fn_mask;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
  endtask

  task t_msix_mask();
    tb_cmd c;
    bit pending;
    int unsigned sent_before;
    int vec = 5;
    int quiet_vec = 6;
    start();
    create_cq(1, 16, vec, 1, c);
    create_sq(1, 16, 1, c);
    create_cq(2, 16, quiet_vec, 0, c);
    create_sq(2, 16, 2, c);

    // unmasked: one message per entry, each after its entry (checked by the host on every message)
    run_reads(1, 4, 100);
    wait_cycles(300);
    check(host.msix_count[vec] == 4, $sformatf("vector %0d sent %0d messages for 4 entries", vec, host.msix_count[vec]));

    // vector mask: the pending bit is set instead, and unmasking sends one message
    host.wr(RegMsixTable + 16 * vec + 12, 32'h1);
    host.msix_masked[vec] = 1;
    sent_before = host.msix_count[vec];
    run_reads(1, 3, 200);
    wait_cycles(500);
    check(host.msix_count[vec] == sent_before, $sformatf("masked vector %0d sent %0d messages", vec, host.msix_count[vec] - sent_before));
    read_pba_bit(vec, pending);
    check(pending, $sformatf("PBA bit of masked vector %0d not set after 3 entries", vec));
    host.msix_masked[vec] = 0;
    host.vec_pending[vec] = 1;
    host.wr(RegMsixTable + 16 * vec + 12, 32'h0);
    for (int i = 0; i < 2000 && host.msix_count[vec] == sent_before; i++) @(posedge vif.clk);
    wait_cycles(300);
    check(host.msix_count[vec] == sent_before + 1, $sformatf("unmasking vector %0d sent %0d messages, expected 1", vec,
                                                         host.msix_count[vec] - sent_before));
    read_pba_bit(vec, pending);
    check(!pending, $sformatf("PBA bit of vector %0d still set after the unmask", vec));

    // Function Mask from firmware behaves as a mask of every vector
    msix_control(1, 1);
    host.msix_fn_mask = 1;
    sent_before = host.msix_count[vec];
    run_reads(1, 2, 300);
    wait_cycles(500);
    check(host.msix_count[vec] == sent_before, "Function Mask set: a message was sent");
    read_pba_bit(vec, pending);
    check(pending, "Function Mask set: PBA bit not set");
    host.msix_fn_mask = 0;
    host.vec_pending[vec] = 1;
    msix_control(1, 0);
    for (int i = 0; i < 2000 && host.msix_count[vec] == sent_before; i++) @(posedge vif.clk);
    wait_cycles(300);
    check(host.msix_count[vec] == sent_before + 1, $sformatf("clearing Function Mask sent %0d messages, expected 1",
                                                         host.msix_count[vec] - sent_before));
    read_pba_bit(vec, pending);
    check(!pending, "PBA bit still set after Function Mask cleared");

    // MSI-X disabled: nothing sent, nothing pending, and nothing sent once enabled again
    msix_control(0, 0);
    host.msix_off = 1;
    sent_before = host.msix_count[vec];
    run_reads(1, 3, 400);
    wait_cycles(500);
    read_pba_bit(vec, pending);
    check(!pending, "MSI-X disabled: PBA bit set");
    host.msix_off = 0;
    msix_control(1, 0);
    wait_cycles(1000);
    check(host.msix_count[vec] == sent_before, $sformatf("MSI-X disabled: %0d messages sent", host.msix_count[vec] - sent_before));

    // a CQ created with interrupts disabled sends nothing on its vector
    run_reads(2, 6, 500);
    wait_cycles(500);
    check(!host.msix_count.exists(quiet_vec) || host.msix_count[quiet_vec] == 0,
          $sformatf("CQ without interrupts: vector %0d sent messages", quiet_vec));
    read_pba_bit(quiet_vec, pending);
    check(!pending, "CQ without interrupts: PBA bit set");

    // back to normal
    run_reads(1, 4, 600);
    finish_checks();
  endtask

  // Arbitration seen as SQE fetch order at the host port. Several SQs per class keep every
  // class eligible while some of its SQs wait for their fetch reads, and a long back-end
  // latency makes tags, not fetch reads, decide how fast commands enter.
  task t_arb(bit wrr);
    int nper = 6;
    int nurgent = 3;
    int per_sq = 120;
    int nsq;
    int sq_class[int];
    int unsigned fetched[int];
    longint unsigned last_fetch[int];
    longint unsigned t_wrr, t_urgent, t_urgent_end, t_end, t_admin, t_admin_fetch;
    tb_cmd c;
    tb_cmd adm;
    knobs.quiet();
    knobs.host_latency = 40;
    knobs.be_latency = 1500;
    fork
      host.poll();
    join_none
    host.enable(32, 32, 1, wrr ? 3'b001 : 3'b000);
    host.setup_msix(4);
    // burst 1, HPW 7, MPW 3, LPW 1: rounds of 8, 4 and 2 commands
    c = tb_build::features(1, tnv_pkg::FidArbitration, 32'h0703_0100);
    admin(c);
    c = tb_build::features(0, tnv_pkg::FidArbitration);
    c.check_dw0 = 1;
    c.exp_dw0 = 32'h0703_0100;
    admin(c);
    nsq = nurgent + 3 * nper;
    for (int q = 1; q <= nsq; q++) begin
      int cls = q <= nurgent ? 0 : 1 + (q - nurgent - 1) / nper;
      create_cq(q, 512, q % 4, 1, c);
      create_sq(q, 256, q, c, 2'(cls));
      sq_class[q] = cls;
      fetched[q] = 0;
    end
    for (int q = 1; q <= nsq; q++) for (int i = 0; i < per_sq; i++) host.place(tb_build::flush(1), q);
    host.record_fetches = 1;

    // WRR classes first, then the urgent SQs
    for (int q = nurgent + 1; q <= nsq; q++) host.ring(q, t_wrr);
    wait_cycles(300);
    for (int q = 1; q <= nurgent; q++) host.ring(q, t_urgent);
    wait_cycles(400);
    adm = tb_build::features(0, tnv_pkg::FidNumQueues);
    host.submit(adm, 0, 0);
    host.ring(0, t_admin);
    host.wait_idle(200000);
    host.record_fetches = 0;

    // where each SQ ran out of work
    foreach (host.fetches[i]) last_fetch[host.fetches[i].sqid] = host.fetches[i].t;
    t_admin_fetch = 0;
    foreach (host.fetches[i]) if (host.fetches[i].sqid == 0 && host.fetches[i].t >= t_admin && t_admin_fetch == 0)
      t_admin_fetch = host.fetches[i].t;

    // the admin SQ goes ahead of every I/O SQ with work
    begin
      int unsigned io_between = 0;
      foreach (host.fetches[i])
        if (host.fetches[i].sqid != 0 && host.fetches[i].t > t_admin + 64 && host.fetches[i].t < t_admin_fetch)
          io_between++;
      check(t_admin_fetch != 0, "admin SQE never fetched");
      note($sformatf("admin doorbell at %0d, fetched at %0d, %0d I/O fetches in between", t_admin, t_admin_fetch,
                     io_between));
      check(io_between <= 4, $sformatf("%0d I/O fetch reads issued between the admin doorbell and its fetch",
                                       io_between));
    end

    if (wrr) begin
      int unsigned urgent_n = 0, other_n = 0;
      int unsigned cls_n[4] = '{0, 0, 0, 0};
      real r_high, r_med;
      // urgent window: from the urgent doorbells to the last urgent fetch
      t_urgent_end = 0;
      for (int q = 1; q <= nurgent; q++) if (last_fetch[q] > t_urgent_end) t_urgent_end = last_fetch[q];
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid == 0 || f.t <= t_urgent + 64 || f.t >= t_urgent_end) continue;
        if (sq_class[f.sqid] == 0) urgent_n += f.count;
        else other_n += f.count;
      end
      note($sformatf("urgent window %0d to %0d: %0d urgent SQEs, %0d of the WRR classes", t_urgent, t_urgent_end,
                     urgent_n, other_n));
      check(urgent_n > 0 && other_n <= 8 + urgent_n / 20,
            $sformatf("urgent window: %0d WRR SQEs fetched beside %0d urgent ones", other_n, urgent_n));
      // WRR window: after the urgent class is done until the first class runs dry
      t_end = 0;
      for (int q = nurgent + 1; q <= nsq; q++) if (t_end == 0 || last_fetch[q] < t_end) t_end = last_fetch[q];
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid == 0 || f.t <= t_urgent_end || f.t >= t_end) continue;
        cls_n[sq_class[f.sqid]] += f.count;
      end
      note($sformatf("WRR window %0d to %0d: high %0d, medium %0d, low %0d SQEs", t_urgent_end, t_end, cls_n[1],
                     cls_n[2], cls_n[3]));
      check(cls_n[3] >= 20, $sformatf("WRR window too short to judge: %0d low SQEs", cls_n[3]));
      if (cls_n[3] != 0) begin
        r_high = real'(cls_n[1]) / real'(cls_n[3]);
        r_med = real'(cls_n[2]) / real'(cls_n[3]);
        check(r_high >= 3.0 && r_high <= 5.0, $sformatf("high to low fetch ratio %0.2f, weights give 4", r_high));
        check(r_med >= 1.5 && r_med <= 2.5, $sformatf("medium to low fetch ratio %0.2f, weights give 2", r_med));
      end
    end else begin
      int unsigned lo = 0, hi = 0;
      t_end = 0;
      for (int q = 1; q <= nsq; q++) if (t_end == 0 || last_fetch[q] < t_end) t_end = last_fetch[q];
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid == 0 || f.t <= t_urgent + 64 || f.t >= t_end) continue;
        fetched[f.sqid] += f.count;
      end
      for (int q = 1; q <= nsq; q++) begin
        if (q == 1 || fetched[q] < lo) lo = fetched[q];
        if (fetched[q] > hi) hi = fetched[q];
      end
      note($sformatf("round robin window %0d to %0d: %0d to %0d SQEs per SQ", t_urgent, t_end, lo, hi));
      check(hi >= 10, $sformatf("round robin window too short to judge: at most %0d SQEs per SQ", hi));
      check(real'(hi) <= 1.5 * real'(lo) + 2.0,
            $sformatf("round robin: SQs fetched %0d to %0d SQEs over the same window", lo, hi));
    end
    finish_checks();
  endtask

  // Controller disable with nothing in flight, then enable again on reused CIDs
  task t_disable_reenable();
    tb_cmd c, r, aer1, aer2, aer;
    bit [31:0] v, aqa, asq, acq;
    bit [15:0] cid_aer1, cid_aer2, cid_read;
    start();
    io_queues(2, 16, 16);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(1, 50 + i, 1), 1 + i % 2);
    host.wait_idle();
    r = tb_build::read(1, 70, 1);
    host.submit(r, 1);
    host.wait_cmd(r);
    cid_read = r.sqe.cid;
    aer1 = tb_build::aer();
    host.submit(aer1, 0);
    aer2 = tb_build::aer();
    host.submit(aer2, 0);
    wait_cycles(1000);
    check(!aer1.done && !aer2.done, "AER completed with no event");
    cid_aer1 = aer1.sqe.cid;
    cid_aer2 = aer2.sqe.cid;
    host.rd(RegAqa, aqa);
    host.rd(RegAsq, asq);
    host.rd(RegAcq, acq);

    host.disable_controller(v);
    check(v == 32'h0, $sformatf("CSTS %08h after the disable, expected 0", v));
    host.rd(RegAqa, v);
    check(v == aqa, $sformatf("AQA %08h after the disable, was %08h", v, aqa));
    host.rd(RegAsq, v);
    check(v == asq, $sformatf("ASQ %08h after the disable, was %08h", v, asq));
    host.rd(RegAcq, v);
    check(v == acq, $sformatf("ACQ %08h after the disable, was %08h", v, acq));
    // the old queues leave the host map, so any late entry or message is an access outside every buffer
    host.forget_all();
    wait_cycles(2000);

    host.enable(32, 32);
    host.setup_msix(17);
    // the first AER's CID again; the old AERs must not answer for it
    aer = tb_build::aer();
    aer.fixed_cid = 1;
    aer.sqe.cid = cid_aer1;
    host.submit(aer, 0);
    wait_cycles(500);
    check(!aer.done, "AER after the re-enable completed with no event");
    host.wr(tb_host::sq_doorbell(1), 1);
    expect_event(aer, tnv_pkg::AerInfoInvalidDoorbell, "SQ doorbell of an I/O queue deleted by the disable");
    read_error_log();
    // no AER is outstanding now: an event stays pending and nothing is written
    host.wr(tb_host::cq_doorbell(2), 1);
    wait_cycles(3000);
    aer = tb_build::aer();
    aer.fixed_cid = 1;
    aer.sqe.cid = cid_aer2;
    host.submit(aer, 0);
    expect_event(aer, tnv_pkg::AerInfoInvalidDoorbell, "CQ doorbell of an I/O queue deleted by the disable");
    read_error_log();
    wait_cycles(2000);

    // I/O queues again, with the old command's CID
    io_queues(2, 16, 16);
    r = tb_build::read(1, 70, 1);
    r.fixed_cid = 1;
    r.sqe.cid = cid_read;
    host.submit(r, 1);
    host.wait_cmd(r);
    for (int i = 0; i < 12; i++) host.submit(tb_build::read(2, 80 + i, 2), 1 + i % 2);
    finish_checks();
  endtask

  // Register accesses presented in the first cycle after rst_n rises, and right after CC.EN changes
  task reset_with_access(tb_axil_op op);
    reset_request = 6;
    wait (vif.rst_n == 1'b0);
    axil_preload = 1;
    axil_mb.put(op);
    wait (vif.rst_n == 1'b1);
    host.forget_all();
    while (!op.finished) @(posedge vif.clk);
  endtask

  task t_axil_first_access();
    tb_axil_op op;
    bit [31:0] v;
    longint unsigned t0;
    int unsigned admin_fetches;
    fork
      host.poll();
    join_none
    knobs.axil_gap_max = 0;

    // a write in the first cycle
    op = new();
    op.write = 1;
    op.addr = RegAqa;
    op.data = 32'h000F_0007;
    reset_with_access(op);
    check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("AQA write in the first cycle answered %0d", op.resp));
    host.rd(RegAqa, v);
    check(v == 32'h000F_0007, $sformatf("AQA reads %08h after a write in the first cycle after reset", v));

    // a read in the first cycle sees reset values
    op = new();
    op.write = 0;
    op.addr = RegVs;
    reset_with_access(op);
    check(op.resp == tnv_pkg::AxiRespOkay && op.data == 32'h0002_0000,
          $sformatf("VS read in the first cycle after reset: %08h, response %0d", op.data, op.resp));
    host.rd(RegAqa, v);
    check(v == 32'h0, $sformatf("AQA reads %08h after the second reset", v));

    // CC.EN set in the first cycle with AQA at its reset value: the enable is refused
    op = new();
    op.write = 1;
    op.addr = RegCc;
    op.data = 32'h0046_0001;
    reset_with_access(op);
    t0 = now();
    do host.rd(RegCsts, v); while (!v[1] && now() - t0 < 5000);
    check(v == 32'h2, $sformatf("CSTS %08h after CC.EN set in the first cycle with AQA 0, expected CFS", v));
    host.wr(RegCc, 32'h0046_0000);
    host.rd(RegCsts, v);
    check(v == 32'h0, $sformatf("CSTS %08h after clearing EN of the refused enable", v));

    // accesses right after the enabling write and right after the disabling write
    host.enable(8, 8);
    begin
      tb_cmd c = tb_build::features(0, tnv_pkg::FidNumQueues);
      admin(c);
    end
    host.record_fetches = 1;
    host.fetches.delete();
    host.wr(RegCc, 32'h0046_0000);
    // a doorbell during the drain or after it is ignored
    host.wr(tb_host::sq_doorbell(0), (host.sqs[0].tail + 1) % 8);
    host.rd(RegCsts, v);
    check(v[3:1] == 0, $sformatf("CSTS %08h right after the disabling write", v));
    t0 = now();
    while (v[0] && now() - t0 < 50000) host.rd(RegCsts, v);
    check(!v[0], "CSTS.RDY did not clear after the disabling write");
    admin_fetches = host.fetches.size();
    check(admin_fetches == 0, $sformatf("%0d admin SQ fetches after the disabling write", admin_fetches));
    host.record_fetches = 0;
    host.forget_all();
    // the enabling write as the first access after RDY falls
    host.enable(8, 8);
    host.rd(RegCsts, v);
    check(v == 32'h1, $sformatf("CSTS %08h after the second enable", v));
    begin
      tb_cmd c = tb_build::features(0, tnv_pkg::FidArbitration);
      c.check_dw0 = 1;
      c.exp_dw0 = 32'h7;
      admin(c);
    end
    finish_checks();
  endtask

  // Delete I/O SQ with commands in flight, and Delete I/O CQ with an SQ attached
  task t_delete_sq_inflight();
    tb_cmd c, del, delcq;
    tb_cmd sq1[$];
    tb_cmd must[$];
    longint unsigned t;
    start();
    create_cq(1, 8, 1, 1, c);
    create_sq(1, 64, 1, c);
    create_cq(2, 16, 2, 1, c);
    create_sq(2, 16, 2, c);
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    for (int i = 0; i < 30; i++) begin
      c = tb_build::read(1, 7000 + 2 * i, 2);
      // a command not yet transferred may end as aborted once that status is built
      c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      sq1.push_back(c);
      host.place(c, 1);
    end
    host.ring(1, t);
    wait_cycles(1500);

    del = tb_build::delete_q(1, 1);
    host.submit(del, 0);
    // SQEs already returned when the Delete itself is read must reach their CQEs
    while (!host.sqs[0].returned[del.slot]) @(posedge vif.clk);
    foreach (sq1[i]) if (host.sqs[1].returned[sq1[i].slot] && !sq1[i].done) must.push_back(sq1[i]);
    note($sformatf("Delete I/O SQ read with %0d of the SQ's commands fetched and open", must.size()));
    host.wait_cmd(del, 100000);
    check(del.done && del.succeeded(), "Delete I/O SQ with commands in flight did not succeed");
    foreach (must[i]) check(must[i].done, $sformatf("%s: fetched before the Delete, no CQE before the Delete's", must[i].describe()));
    // entries never fetched are dropped; a late CQE of the SQ names a queue that no longer exists
    foreach (sq1[i]) if (!sq1[i].done) begin
      host.outstanding.delete({16'h1, sq1[i].sqe.cid});
      host.release_cmd(sq1[i]);
    end
    host.drop_sq(1);
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    wait_cycles(6000);
    begin
      tb_cmd aer = tb_build::aer();
      host.submit(aer, 0);
      wait_cycles(200);
      host.wr(tb_host::sq_doorbell(1), 1);
      expect_event(aer, tnv_pkg::AerInfoInvalidDoorbell, "SQ doorbell of a deleted SQ");
      read_error_log();
    end

    // a CQ with an SQ attached is not deleted
    create_cq(3, 16, 3, 1, c);
    create_sq(3, 16, 3, c);
    delete_q(0, 3, c);
    check(c.exp_sct == tnv_pkg::SctCmdSpecific && c.exp_sc == tnv_pkg::ScInvalidQueueDeletion,
          "model: Delete I/O CQ with SQs attached");
    // nor while its SQ is being deleted with commands in flight
    knobs.be_latency = 3000;
    knobs.be_jitter = 0;
    // Reads still waiting at the back end end with Command Aborted due to SQ Deletion
    for (int i = 0; i < 4; i++) begin
      tb_cmd r = tb_build::read(1, 8000 + i, 1);
      r.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      host.submit(r, 3);
    end
    wait_cycles(1500);
    del = tb_build::delete_q(1, 3);
    delcq = tb_build::delete_q(0, 3);
    delcq.any_status = 1;
    host.submit(del, 0, 0);
    host.submit(delcq, 0);
    host.wait_cmd(del, 100000);
    host.wait_cmd(delcq, 100000);
    check(del.succeeded(), "Delete I/O SQ 3 did not succeed");
    check(delcq.succeeded() || (delcq.status.sct == tnv_pkg::SctCmdSpecific &&
                                delcq.status.sc == tnv_pkg::ScInvalidQueueDeletion),
          $sformatf("Delete I/O CQ 3 status %0h/%02h", delcq.status.sct, delcq.status.sc));
    if (delcq.t_done < del.t_done)
      check(!delcq.succeeded(), "Delete I/O CQ 3 succeeded before the deletion of its SQ had completed");
    host.drop_sq(3);
    if (delcq.succeeded()) host.drop_cq(3);
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    delete_q(0, 1, c);
    check(c.succeeded(), "Delete I/O CQ 1 after its SQ was deleted");
    // the queues come back and run
    create_cq(1, 8, 1, 1, c);
    create_sq(1, 16, 1, c);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(2, 900 + i, 1), 1);
    finish_checks();
  endtask

  // Urgent and low SQs on one 2-entry CQ that the host keeps stalling
  bit stall_toggling;

  task t_cq2_two_prio();
    tb_cmd c;
    fork
      host.poll();
    join_none
    host.enable(32, 32, 1, 3'b001);
    host.setup_msix(4);
    create_cq(1, 2, 1, 1, c);
    create_sq(1, 16, 1, c, 2'b00);
    create_sq(2, 16, 1, c, 2'b11);
    create_cq(2, 16, 2, 1, c);
    create_sq(3, 16, 2, c, 2'b10);
    stall_toggling = 1;
    fork
      while (stall_toggling) begin
        host.cqs[1].stalled = $urandom_range(0, 1);
        wait_cycles($urandom_range(50, 1500));
      end
    join_none
    for (int i = 0; i < 160; i++) begin
      int q = 1 + i % 3;
      int k;
      lba_slot(q, k);
      c = $urandom_range(0, 1) ? tb_build::read(1, 300000 + 16 * k, $urandom_range(1, 4), 4 * $urandom_range(0, 1023)) :
                                 tb_build::write(1, 300000 + 16 * k, $urandom_range(1, 4), 4 * $urandom_range(0, 1023));
      lba_holder[k] = c;
      host.submit(c, q, $urandom_range(0, 3) != 0);
    end
    for (int q = 1; q <= 3; q++) begin
      longint unsigned t;
      host.ring(q, t);
    end
    host.wait_idle(200000);
    stall_toggling = 0;
    host.cqs[1].stalled = 0;
    note($sformatf("CQ 1 found full %0d times", host.cqs[1].full_seen));
    check(host.cqs[1].full_seen > 10, $sformatf("CQ 1 was full only %0d times, the test did not fill it",
                                                host.cqs[1].full_seen));
    finish_checks();
  endtask
