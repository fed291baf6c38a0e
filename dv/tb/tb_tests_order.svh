  // Deletion against CONSUME, failed SQE reads and resets, fused pairs across fetches, interrupt latency

  task run_order(string name, output bit found);
    found = 1;
    case (name)
      "delete_consume_busy": t_delete_consume_busy();
      "delete_sqe_read_fail": t_delete_sqe_read_fail();
      "delete_ctrl_reset": t_delete_reset(0);
      "delete_flr": t_delete_reset(1);
      "fused_many_sqs": t_fused_many_sqs();
      "irq_many_vectors": begin
        if (TbEnterprise) t_irq_many_vectors();
        else fail("irq_many_vectors needs the functions of the enterprise build");
      end
      default: found = 0;
    endcase
  endtask

  // Setup

  // Function 0 with vectors 0 to 16 on either build. On the enterprise build every function gets
  // 16 queues and 17 vectors, and functions 1 to others are brought up beside it.
  task order_start(int others = 0);
    if (!TbEnterprise) begin
      start();
      return;
    end
    fn_layout_equal(64);
    fn_configure_all();
    fn_bring_up(0);
    host.setup_msix(17);
    for (int f = 1; f <= others; f++) begin
      fn_bring_up(f);
      fn_make_pair(f, 1, 64, 1);
      fn_make_pair(f, 2, 16, 2);
    end
  endtask

  task order_default_knobs();
    knobs.host_latency = 400;
    knobs.host_jitter = 64;
    knobs.host_ready_pct = 90;
    knobs.host_w_ready_pct = -1;
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    knobs.be_ready_pct = 90;
    knobs.axil_gap_max = 2;
  endtask

  // Background traffic

  bit order_flood;
  int order_flood_busy;
  tb_cmd order_flood_cmds[$];

  // Single-block Reads on an SQ of h until order_flood clears, at most 32 open at once
  task order_flood_reads(tb_host h, int sqid, int nsid, longint unsigned lba);
    int unsigned n = 0;
    order_flood_busy++;
    fork
      begin
        while (order_flood) begin
          tb_cmd r = tb_build::read(nsid, lba + n % 256, 1);
          foreach (r.region_ids[k]) regions.by_id[r.region_ids[k]].fn = h.fn;
          order_flood_cmds.push_back(r);
          h.submit(r, sqid);
          n++;
          if (h.outstanding.size() > 32) h.wait_cmd(r, 20000);
        end
        order_flood_busy--;
      end
    join_none
  endtask

  // Doorbells that change nothing (an SQ tail and a CQ head written with the values they hold) on
  // an idle queue pair of h, back to back until order_flood clears
  task order_flood_doorbells(tb_host h, int qid);
    order_flood_busy++;
    fork
      begin
        while (order_flood) begin
          h.wr(tb_host::sq_doorbell(qid), h.sqs[qid].tail);
          h.wr(tb_host::cq_doorbell(qid), h.cqs[qid].head);
        end
        order_flood_busy--;
      end
    join_none
  endtask

  task order_flood_stop();
    order_flood = 0;
    wait (order_flood_busy == 0);
    foreach (order_flood_cmds[i]) begin
      tb_cmd c = order_flood_cmds[i];
      fn_wait_any(c);
      check(c.done, $sformatf("background %s never completed", c.describe()));
    end
    order_flood_cmds.delete();
  endtask

  // Waits for a command of any function, leaving the verdict to the caller
  task fn_wait_any(tb_cmd c, longint unsigned limit = 60000);
    longint unsigned t0 = now();
    while (!c.done && now() - t0 < limit) @(posedge vif.clk);
  endtask

  // An AER kept outstanding on h, so that any event of the function shows as its completion
  task order_watch_events(tb_host h, output tb_cmd aer);
    aer = tb_build::aer();
    h.model.predict_admin(aer);
    h.submit(aer, 0);
    wait_cycles(2000);
    check(!aer.done, $sformatf("function %0d: event raised before the test began (AER DW0 %08h)", h.fn, aer.dw0));
  endtask

  // The watching AER must still be outstanding; it is then taken off the host's list
  function void order_unwatch(tb_host h, tb_cmd aer, string what);
    check(!aer.done, $sformatf("function %0d: %s raised an event (AER DW0 %08h)", h.fn, what, aer.dw0));
    h.outstanding.delete({16'h0, aer.sqe.cid});
  endfunction

  // CONSUME against a Delete I/O SQ with the queue contexts busy

  // SQ 1 holds three Flushes that the back end ends one cycle after their COMMAND, and a Delete
  // I/O SQ of SQ 1 is rung from 0 to 11 cycles (7 on the enterprise build) after SQ 1's
  // doorbell, one cycle more every second round. In every second round SQ 1's fetch read takes
  // 400 cycles and the Delete's 4, and in the others the Delete's takes 300 cycles. Once the
  // Delete's address is out three more Flushes are rung on SQ 1, whose reads then go out behind
  // the Delete's and return ahead of it.
  // A Flush whose SQE read was issued after the Delete's is decoded after it, so the block must
  // complete it itself with Command Aborted due to SQ Deletion and never send it to the back end.
  // One read ahead of the Delete's may end either way. Meanwhile Reads on SQs 2 and 3 and
  // doorbells on the idle pair 4 keep the queue contexts busy, so the CONSUMEs of SQ 1 wait their
  // turn. On the enterprise build functions 1 and 2 add their own Reads and doorbells. Every
  // Flush whose SQE was read must complete ahead of the Delete, with the model's status and an
  // SQHD past its slot. SQ 1, created again at once, must give its first entries SQHDs of its own
  // slots and take every doorbell, which a late CONSUME of the old SQ would break. An AER kept
  // outstanding shows any doorbell refused.
  task t_delete_consume_busy();
    tb_cmd c, del, aer;
    tb_cmd flushes[$];
    tb_cmd fresh[$];
    int unsigned fetched = 0;
    int unsigned after = 0;
    int unsigned ahead = 0;
    // fewer rounds on the enterprise build, whose two further functions cost time
    int unsigned rounds = TbEnterprise ? 16 : 24;
    bit [31:0] csts;
    order_start(TbEnterprise ? 2 : 0);
    create_cq(1, 32, 1, 1, c);
    create_sq(1, 16, 1, c);
    create_cq(2, 64, 2, 1, c);
    create_sq(2, 64, 2, c);
    create_sq(3, 64, 2, c);
    create_cq(4, 16, 4, 1, c);
    create_sq(4, 16, 4, c);
    order_watch_events(host, aer);
    host.record_fetches = 1;
    knobs.host_latency = 4;
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.be_latency = 1;
    knobs.be_jitter = 0;
    knobs.be_ready_pct = 100;
    knobs.axil_gap_max = 0;
    order_flood = 1;
    order_flood_reads(host, 2, 2, 20000);
    order_flood_reads(host, 3, 2, 20400);
    order_flood_doorbells(host, 4);
    if (TbEnterprise)
      for (int f = 1; f <= 2; f++) begin
        order_flood_reads(fn_host[f], 1, 2, longint'(FnLbaSpan) * f);
        order_flood_doorbells(fn_host[f], 2);
      end
    for (int round = 0; round < rounds; round++) begin
      int offset = round / 2;
      bit slow_read = round % 2 == 1;
      longint unsigned t;
      int del_read;
      int unsigned admin_before;
      tb_sq_state s = host.sqs[1];
      flushes.delete();
      host.fetches.delete();
      for (int i = 0; i < 6; i++) begin
        c = tb_build::flush(1);
        c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        // CIDs of their own, so the back end's record of each is this command's
        c.fixed_cid = 1;
        c.sqe.cid = 16'hA000 + 16'(6 * round + i);
        flushes.push_back(c);
      end
      for (int i = 0; i < 3; i++) host.place(flushes[i], 1);
      del = tb_build::delete_q(1, 1);
      host.place(del, 0);
      knobs.host_latency = 4;
      if (slow_read) begin
        int unsigned reads_before = fetches_of(1);
        knobs.host_latency = 400;
        host.ring(1, t);
        latency_after_fetch(1, reads_before, 4);
      end else begin
        host.ring(1, t);
        wait_cycles(offset);
      end

      // the later Flushes are read behind the Delete, which waits for its own slow read or, in
      // the rounds of a slow SQ 1 read, for that read ahead of it
      admin_before = fetches_of(0);
      knobs.host_latency = slow_read ? 4 : 300;
      host.ring(0, t);
      latency_after_fetch(0, admin_before, 4);
      for (int i = 3; i < 6; i++) host.place(flushes[i], 1);
      host.ring(1, t);

      host.wait_cmd(del, 20000);
      check(del.done && del.status_ok(), $sformatf("round %0d: Delete I/O SQ ended %0h/%02h, model %0h/%02h", round,
                                                   del.status.sct, del.status.sc, del.exp_sct, del.exp_sc));
      // the host polls slowly behind the doorbells, so it is given time to take the entries written
      foreach (flushes[i]) if (s.returned[flushes[i].slot]) host.wait_cmd(flushes[i], 5000);
      wait_cycles(30);
      del_read = order_read_of(0, del.slot, host.sqs[0].size);
      check(del_read >= 0, $sformatf("round %0d: no fetch read of the Delete's slot %0d seen", round, del.slot));
      foreach (flushes[i]) begin
        tb_cmd f = flushes[i];
        int f_read = order_read_of(1, f.slot, s.size);
        if (s.returned[f.slot]) begin
          bit at_be = be.hist.exists(f.sqe.cid) && be.hist[f.sqe.cid].t_command > f.t_submit;
          fetched++;
          check(f.done && f.t_cqe < del.t_cqe && f.cqe_slot_consumed,
                $sformatf("round %0d: %s read back: done %0d status %0h/%02h, entry at %0d with SQHD %0d, Delete's at %0d",
                          round, f.describe(), f.done, f.status.sct, f.status.sc, f.t_cqe, f.cqe_sqhd, del.t_cqe));
          check(f_read >= 0, $sformatf("round %0d: %s returned with no fetch read seen", round, f.describe()));
          // read after the Delete's, so decoded after it: completed by the block, never sent to the back end
          if (f_read > del_read) begin
            after++;
            check(!at_be && f.status.sct == tnv_pkg::SctGeneric && f.status.sc == tnv_pkg::ScAbortSqDeleted,
                  $sformatf("round %0d: %s, SQE read issued %0d cycles after the Delete's: %s with %0h/%02h", round,
                            f.describe(), host.fetches[f_read].t - host.fetches[del_read].t,
                            at_be ? "sent to the back end" : "kept in the block", f.status.sct, f.status.sc));
          end else if (f_read >= 0) ahead++;
        end else begin
          check(!f.done, $sformatf("round %0d: %s completed without its SQE read", round, f.describe()));
          host.outstanding.delete({16'h1, f.sqe.cid});
        end
      end
      if (round % 6 == 0)
        note($sformatf("round %0d: Delete rung %0d cycles after SQ 1, %0d Flushes read so far, %0d of them behind their Delete",
                       round, offset, fetched, after));
      host.drop_sq(1);
      create_sq(1, 16, 1, c);
      fresh.delete();
      for (int i = 0; i < 3; i++) begin
        c = tb_build::read(1, 13000 + 4 * round + i, 1);
        fresh.push_back(c);
        host.submit(c, 1, i == 2);
      end
      foreach (fresh[i]) host.wait_cmd(fresh[i], 20000);
      foreach (fresh[i])
        check(fresh[i].succeeded() && fresh[i].cqe_slot_consumed && fresh[i].cqe_sqhd <= 3,
              $sformatf("round %0d: %s on the new SQ 1 ended %0h/%02h with SQHD %0d", round, fresh[i].describe(),
                        fresh[i].status.sct, fresh[i].status.sc, fresh[i].cqe_sqhd));
      host.rd(RegCsts, csts);
      check(csts == 32'h1, $sformatf("round %0d: CSTS %08h after the Delete and the new SQ", round, csts));
    end
    order_flood_stop();
    host.record_fetches = 0;
    note($sformatf("%0d of %0d Flushes were read before their Delete took the SQ, %0d by reads ahead of the Delete's and %0d behind it",
                   fetched, 6 * rounds, ahead, after));
    check(after >= rounds, $sformatf("only %0d Flushes read behind their Delete's read", after));
    check(ahead >= 12, $sformatf("only %0d Flushes read ahead of their Delete's read", ahead));
    order_unwatch(host, aer, "a doorbell during the Deletes");
    order_default_knobs();
    if (TbEnterprise) begin
      int fns[$] = '{0, 1, 2};
      fn_finish(fns);
    end else finish_checks();
  endtask

  // Delete I/O SQ while an SQE read of the SQ fails

  // Index in host.fetches of the last fetch read of an SQ that carried a slot, or -1. The SQEs of
  // a read are decoded in the order the reads were issued, so this orders a command against a
  // Delete.
  function int order_read_of(int sqid, int unsigned slot, int unsigned size);
    int found = -1;
    foreach (host.fetches[i]) begin
      tb_fetch_rec f = host.fetches[i];
      if (f.sqid == sqid && (slot + size - f.slot) % size < f.count) found = i;
    end
    return found;
  endfunction

  // SQ 1 gets 8 Reads in one fetch read that returns after 300 cycles with the beat of slot 3
  // failed, and 16 more Reads in two fetch reads that take 3,000 cycles. Once the failure is back
  // (and in rounds 2 and 3 once the read again of slot 3 is out, also slow), a Delete I/O SQ of
  // SQ 1 is rung, and its fetch read takes 300 cycles. Once its address is out, 4 more Reads are
  // rung on SQ 1, whose reads go out behind the Delete's. Slot 3 fails once (rounds 0 and 2), so
  // its read again succeeds, or three times (rounds 1 and 3), so it completes with Data Transfer
  // Error and CID FFFFh. Every command whose SQE was read must complete ahead of the Delete, which
  // then succeeds. One whose SQE came in a read issued after the Delete's is decoded after it, so
  // it never reaches the back end and completes with Command Aborted due to SQ Deletion (or, for
  // slot 3 after its third failure, Data Transfer Error). One whose SQE was never read must not
  // complete. The commands that the block completes itself carry an SQHD past their slots. Reads
  // on SQ 2, and on the enterprise build those of function 1, run throughout and must all
  // complete.
  task t_delete_sqe_read_fail();
    tb_cmd c, del;
    tb_cmd sq1[$];
    int unsigned own = 0;
    int unsigned after_all = 0;
    order_start(TbEnterprise ? 1 : 0);
    create_cq(1, 64, 1, 1, c);
    create_cq(2, 64, 2, 1, c);
    create_sq(2, 64, 2, c);
    host.record_fetches = 1;
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    order_flood = 1;
    order_flood_reads(host, 2, 2, 30000);
    if (TbEnterprise) order_flood_reads(fn_host[1], 1, 2, longint'(FnLbaSpan) + 500);
    for (int round = 0; round < 4; round++) begin
      tb_sq_state s;
      longint unsigned t, t0;
      int unsigned after = 0;
      int fails = round % 2 == 0 ? 1 : 3;
      bit slow_again = round >= 2;
      int unsigned reads_before, admin_before;
      int del_read;
      knobs.host_latency = 300;
      create_sq(1, 32, 1, c);
      s = host.sqs[1];
      host.fetches.delete();
      sq1.delete();
      add_beat_error(s.base + 64 * 3, s.base + 64 * 4, fails, tnv_pkg::AxiRespSlverr);
      for (int i = 0; i < 28; i++) begin
        c = tb_build::read(1, 14000 + 64 * round + 2 * i, 2);
        c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        // CIDs of their own, so the back end's record of each is this command's
        c.fixed_cid = 1;
        c.sqe.cid = 16'h8000 + 16'(64 * round + i);
        if (i == 3 && fails == 3) begin
          c.exp_cid_ffff = 1;
          c.check_data = 0;
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
          c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        end
        sq1.push_back(c);
      end
      for (int i = 0; i < 24; i++) begin
        host.place(sq1[i], 1);
        if (i == 7) begin
          host.ring(1, t);
          latency_after_fetch(1, 0, 3000);
        end
      end
      host.ring(1, t);
      t0 = now();
      while (fetches_of(1) < 3 && now() - t0 < 5000) @(posedge vif.clk);
      check(fetches_of(1) >= 3, $sformatf("round %0d: SQ 1 fetched in %0d reads, expected 3", round, fetches_of(1)));
      if (!slow_again) knobs.host_latency = 40;
      reads_before = fetches_of(1);
      while (s.error_returns[3] == 0 && now() - t0 < 5000) @(posedge vif.clk);
      check(s.error_returns[3] != 0, $sformatf("round %0d: the read of slot 3 did not fail", round));
      if (slow_again) while (fetches_of(1) == reads_before && now() - t0 < 8000) @(posedge vif.clk);
      del = tb_build::delete_q(1, 1);
      host.place(del, 0);

      // the Delete's read is slow, and 4 more Reads are read behind it
      admin_before = fetches_of(0);
      knobs.host_latency = 300;
      host.ring(0, t);
      del.t_doorbell = t;
      latency_after_fetch(0, admin_before, 40);
      for (int i = 24; i < 28; i++) host.place(sq1[i], 1);
      host.ring(1, t);

      host.wait_cmd(del, 60000);
      check(del.done && del.status_ok(), $sformatf("round %0d: Delete I/O SQ ended %0h/%02h", round, del.status.sct,
                                                   del.status.sc));
      foreach (sq1[i]) if (s.returned[sq1[i].slot]) host.wait_cmd(sq1[i], 5000);
      wait_cycles(30);
      del_read = order_read_of(0, del.slot, host.sqs[0].size);
      check(del_read >= 0, $sformatf("round %0d: no fetch read of the Delete's slot %0d seen", round, del.slot));
      foreach (sq1[i]) begin
        tb_cmd x = sq1[i];
        int x_read = order_read_of(1, x.slot, s.size);
        bit at_be = be.hist.exists(x.sqe.cid) && be.hist[x.sqe.cid].t_command > x.t_submit;
        bit aborted = x.done && x.status.sct == tnv_pkg::SctGeneric && x.status.sc == tnv_pkg::ScAbortSqDeleted;
        if (x_read < 0) begin
          // only the Reads rung behind the Delete can go unread, and those must not complete
          check(i >= 24 && !x.done, $sformatf("round %0d: %s with no SQE read: done %0d, status %0h/%02h", round,
                                              x.describe(), x.done, x.status.sct, x.status.sc));
          host.outstanding.delete({16'h1, x.sqe.cid});
          continue;
        end
        check(x.done && x.t_cqe < del.t_cqe, $sformatf("round %0d: %s: done %0d, entry at %0d, the Delete's at %0d", round,
                                                      x.describe(), x.done, x.t_cqe, del.t_cqe));
        if (aborted && !at_be) begin
          own++;
          check(x.cqe_slot_consumed, $sformatf("round %0d: %s completed by the block with SQHD %0d, short of its slot",
                                               round, x.describe(), x.cqe_sqhd));
        end
        // read after the Delete's, so decoded after it: completed by the block, never sent to the back end
        if (del_read >= 0 && x_read > del_read) begin
          after++;
          check(!at_be && (aborted || (x.exp_cid_ffff && x.done && x.status_ok())),
                $sformatf("round %0d: %s, SQE read issued %0d cycles after the Delete's: %s with %0h/%02h", round,
                          x.describe(), host.fetches[x_read].t - host.fetches[del_read].t,
                          at_be ? "sent to the back end" : "kept in the block", x.status.sct, x.status.sc));
        end
        if (!x.done) host.outstanding.delete({16'h1, x.sqe.cid});
      end
      after_all += after;
      begin
        string seen = "";
        foreach (sq1[i]) begin
          tb_cmd x = sq1[i];
          int x_read = order_read_of(1, x.slot, s.size);
          bit at_be = be.hist.exists(x.sqe.cid) && be.hist[x.sqe.cid].t_command > x.t_submit;
          seen = {seen, $sformatf(" %0d:%0h/%02h%s%s", x.slot, x.status.sct, x.status.sc, at_be ? "b" : "",
                                  x_read < 0 ? "-" : x_read > del_read ? "a" : "")};
        end
        note($sformatf("round %0d: slot 3 failed %0d of %0d reads, %0d fetch reads of SQ 1, %0d SQEs read behind the Delete's, Delete done %0d cycles after its doorbell, entries (slot:status, b at the back end, a read behind the Delete, - never read):%s",
                       round, s.error_returns[3], fails, fetches_of(1), after, del.t_cqe - del.t_doorbell, seen));
      end
      host.drop_sq(1);
      err_rules.delete();
    end
    order_flood_stop();
    note($sformatf("%0d entries of SQ 1 completed by the block as aborted, %0d read behind their Delete", own, after_all));
    check(after_all >= 8, $sformatf("only %0d commands of SQ 1 read behind their Delete's read", after_all));
    host.record_fetches = 0;
    order_default_knobs();
    create_sq(1, 32, 1, c);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(1, 14900 + i, 1), 1);
    if (TbEnterprise) begin
      int fns[$] = '{0, 1};
      fn_finish(fns);
    end else finish_checks();
  endtask

  // Delete I/O SQ parked across a controller reset or FLR

  // Function 0 on the client build, function 1 on the enterprise build with function 0 running
  // Reads beside it. SQ 11 holds Reads waiting at the back end (4,000 cycles), SQ 12 Reads moving
  // their data to a slow host (W ready one cycle in five), and SQ 13 Reads whose SQEs are still
  // being fetched (1,500 cycles). A Delete I/O SQ of each is rung and its SQE read, then the
  // function is reset. No completion of the Deletes or their commands may follow, the reset must
  // end with CSTS.RDY 0 after FLUSH_DONE (or FLR_DONE with every register at its reset value),
  // and after a new enable the same queue numbers are created again, take traffic, and a Delete
  // with commands in flight succeeds after their entries. The old Deletes' CIDs are kept out of
  // the new admin SQ, so a stale completion shows as an entry that matches no command.
  task t_delete_reset(bit flr);
    int f = TbEnterprise ? 1 : 0;
    tb_host h;
    tb_cmd c, aer;
    tb_cmd dels[$];
    tb_cmd cmds[$];
    bit [31:0] v;
    bit [15:0] old_cid;
    knobs.stall_cycles = 100000;
    order_start(f);
    h = TbEnterprise ? fn_host[f] : host;
    if (TbEnterprise) begin
      fn_make_pair(0, 1, 64, 1);
      order_flood = 1;
      order_flood_reads(host, 1, 2, 40000);
    end
    for (int round = 0; round < 2; round++) begin
      tb_sq_state s;
      longint unsigned t0;
      dels.delete();
      cmds.delete();
      for (int q = 1; q <= 3; q++) order_pair(h, 10 + q, 16);
      knobs.be_latency = 4000;
      knobs.be_jitter = 0;
      for (int i = 0; i < 6; i++) begin
        order_fn_read(h, 1, 15000 + 64 * round + 2 * i, 2, c);
        cmds.push_back(c);
      end
      wait_cycles(600);
      knobs.be_latency = 100;
      knobs.host_w_ready_pct = 20;
      for (int i = 0; i < 3; i++) begin
        order_fn_read(h, 2, 15200 + 64 * round + 16 * i, 16, c);
        cmds.push_back(c);
      end
      t0 = now();
      while (!reads_writing(cmds) && now() - t0 < 20000) @(posedge vif.clk);
      check(reads_writing(cmds), $sformatf("round %0d: no Read of SQ 12 moving its data", round));
      knobs.host_latency = 1500;
      knobs.host_jitter = 0;
      for (int i = 0; i < 4; i++) begin
        order_fn_read(h, 3, 15400 + 64 * round + i, 1, c);
        cmds.push_back(c);
      end
      wait_cycles(100);
      knobs.host_latency = 40;
      for (int q = 1; q <= 3; q++) begin
        c = tb_build::delete_q(1, 10 + q);
        h.model.predict_admin(c);
        dels.push_back(c);
        h.submit(c, 0);
      end
      s = h.sqs[0];
      t0 = now();
      while (!(s.returned[dels[0].slot] && s.returned[dels[1].slot] && s.returned[dels[2].slot]) && now() - t0 < 5000)
        @(posedge vif.clk);
      wait_cycles(100);
      foreach (dels[i]) check(!dels[i].done, $sformatf("round %0d: %s done with its SQ's commands in flight", round,
                                                       dels[i].describe()));
      old_cid = s.next_cid;
      if (flr) flr_wait(h);
      else begin
        longint unsigned t_cc;
        clear_enable(h, t_cc);
        wait_rdy_low(h, t_cc, v);
        check(v == 32'h0, $sformatf("round %0d: function %0d CSTS %08h after its controller reset", round, f, v));
      end
      foreach (dels[i]) check(!dels[i].done, $sformatf("round %0d: %s completed across the %s", round, dels[i].describe(),
                                                       seq_name(flr)));
      foreach (cmds[i]) check(!cmds[i].done, $sformatf("round %0d: %s completed across the %s", round, cmds[i].describe(),
                                                        seq_name(flr)));
      if (flr) begin
        fn_rd_expect(h, RegCsts, 32'h0, $sformatf("round %0d: CSTS after the FLR", round));
        fn_rd_expect(h, RegCc, 32'h0, $sformatf("round %0d: CC after the FLR", round));
      end
      disarm_reset(f);
      settle_writes(cmds);
      h.forget_all();
      h.msix_masked.delete();
      order_default_knobs();

      // enabled again, with the old CIDs out of the way
      if (flr) msix_control_fn(f, 1, 0);
      h.msix_data.delete();
      h.msix_addr.delete();
      h.enable(32, 32);
      h.sqs[0].next_cid = old_cid + 16'h4000;
      fn_msix_entry(h, 0);
      fn_rd_expect(h, RegCsts, 32'h1, $sformatf("round %0d: CSTS after the new enable", round));
      order_watch_events(h, aer);
      cmds.delete();
      for (int q = 1; q <= 3; q++) order_pair(h, 10 + q, 16);
      for (int i = 0; i < 12; i++) begin
        order_fn_read(h, 1 + i % 3, 15600 + 64 * round + i, 1, c);
        cmds.push_back(c);
      end
      foreach (cmds[i]) fn_wait_any(cmds[i]);
      foreach (cmds[i]) check(cmds[i].done, $sformatf("round %0d: %s after the %s not completed", round,
                                                      cmds[i].describe(), seq_name(flr)));
      cmds.delete();
      knobs.be_latency = 2000;
      knobs.be_jitter = 0;
      for (int i = 0; i < 4; i++) begin
        order_fn_read(h, 1, 15700 + 64 * round + i, 1, c, 1);
        cmds.push_back(c);
      end
      wait_cycles(500);
      c = tb_build::delete_q(1, 11);
      h.model.predict_admin(c);
      h.submit(c, 0);
      fn_wait_any(c, 20000);
      check(c.done && c.succeeded(), $sformatf("round %0d: Delete I/O SQ after the %s ended %0h/%02h", round, seq_name(flr),
                                               c.status.sct, c.status.sc));
      foreach (cmds[i]) check(cmds[i].done && cmds[i].t_cqe < c.t_cqe,
                              $sformatf("round %0d: %s: no entry before its Delete's", round, cmds[i].describe()));
      h.drop_sq(11);
      order_default_knobs();
      // a stale entry of an old Delete would land here
      wait_cycles(3000);
      order_unwatch(h, aer, $sformatf("round %0d", round));
      for (int q = 12; q <= 13; q++) begin
        c = tb_build::delete_q(1, q);
        h.model.predict_admin(c);
        h.submit(c, 0);
        fn_wait_any(c, 20000);
        check(c.done && c.succeeded(), $sformatf("round %0d: Delete I/O SQ %0d ended %0h/%02h", round, q, c.status.sct,
                                                 c.status.sc));
        h.drop_sq(q);
      end
      for (int q = 11; q <= 13; q++) begin
        c = tb_build::delete_q(0, q);
        h.model.predict_admin(c);
        h.submit(c, 0);
        fn_wait_any(c, 20000);
        check(c.done && c.succeeded(), $sformatf("round %0d: Delete I/O CQ %0d ended %0h/%02h", round, q, c.status.sct,
                                                 c.status.sc));
        h.drop_cq(q);
      end
    end
    if (TbEnterprise) begin
      int fns[$] = '{0, 1};
      order_flood_stop();
      fn_finish(fns);
    end else finish_checks();
  endtask

  // Queue pair q of h (SQ q on CQ q, vector 0) and a Read on it
  task order_pair(tb_host h, int q, int unsigned entries);
    tb_cmd c;
    c = tb_build::create_cq(q, entries, 0, 1);
    h.model.predict_admin(c);
    void'(h.add_cq(q, c.sqe.dptr1, entries, 0, 1));
    fn_admin(h, c);
    check(c.succeeded(), $sformatf("function %0d: Create I/O CQ %0d ended %0h/%02h", h.fn, q, c.status.sct, c.status.sc));
    c = tb_build::create_sq(q, entries, q);
    h.model.predict_admin(c);
    void'(h.add_sq(q, c.sqe.dptr1, entries, q));
    fn_admin(h, c);
    check(c.succeeded(), $sformatf("function %0d: Create I/O SQ %0d ended %0h/%02h", h.fn, q, c.status.sct, c.status.sc));
  endtask

  // A Read of nlb blocks on SQ 10 + n of h, on LBAs of h's own
  task order_fn_read(tb_host h, int n, longint unsigned lba, int unsigned nlb, output tb_cmd c,
                     input bit may_abort = 0);
    c = tb_build::read(2, longint'(FnLbaSpan) * h.fn + lba, nlb);
    if (may_abort) c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
    foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = h.fn;
    h.submit(c, 10 + n);
  endtask

  // Fused pairs across fetch reads on many SQs

  // 32 SQs of 32 entries, each on its own CQ. In each of two rounds every SQ gets 7 Flushes and a
  // fused Compare, rung so that the Compare ends a fetch read, and at once its Write and 7 more
  // Flushes, rung as the next block. Host reads take 1,500 to 3,000 cycles, so the 32 fetch reads
  // in flight are taken by the first blocks and a second block is fetched as a first one returns. A
  // Compare then either finds its SQ's later fetch in flight and waits for it, or is rewound and
  // read again with its Write. Every pair of these rounds must succeed. In a third round reads take
  // exactly 1,500 cycles and the second block of each SQ is rung by a doorbell of its own, on SQ q
  // 8q cycles after its first block's read was issued for SQs 1, 5, 9 and so on, 40q cycles after
  // it for SQs 3, 7, 11 and so on, 4q cycles before that read can return for SQs 2, 6, 10 and so
  // on, and only once the Compare has completed for every fourth SQ. A pair whose Write's read left
  // more than FusedRaceWindow cycles before the Compare's SQE came back must succeed, and a pair
  // whose Write was rung after its Compare completed must fail whole with Missing Fused Command.
  // Any other pair may go either way, since its Write's fetch races the Compare's rewind, and its
  // two halves must end alike. The round needs FusedKindMin pairs of each of the two decided kinds.
  // Every Write that succeeded must reach the media exactly. A monitor counts the Compares whose
  // SQE returned while the read of their Write was out, in all and at most at once.
  localparam int unsigned FusedSqs = 32;

  int unsigned fused_waited;
  int unsigned fused_peak;
  bit fused_watch;
  int unsigned fused_generation;
  // cycle each SQ's Compare came back, and the cycle its Write's doorbell was taken in the third round
  longint unsigned fused_cmp_back[int];
  longint unsigned fused_ring_t[int];
  // SQs whose Write was rung after its Compare completed, and Writes of the round not yet rung
  bit fused_alone[int];
  int unsigned fused_rings_left;

  // The read of slot w of SQ q has been issued
  function bit fused_read_out(int q, int unsigned w);
    foreach (host.fetches[i])
      if (host.fetches[i].sqid == q && host.fetches[i].slot <= w && w < host.fetches[i].slot + host.fetches[i].count)
        return 1;
    return 0;
  endfunction

  // Compares that returned while the read of their Write was out, in all and at once. With
  // issued_first set, only a Write read issued before its Compare came back counts.
  // SQs a watcher has counted. Members, not locals of the watch tasks, because Verilator
  // cannot build a fork that writes an associative array local to its parent task.
  bit fused_cmp_seen[int];
  bit fused_reread_seen[int];

  task fused_watch_compares(int unsigned cslot, bit issued_first = 0);
    int unsigned generation = ++fused_generation;
    fused_cmp_seen.delete();
    fused_waited = 0;
    fused_peak = 0;
    fused_watch = 1;
    fused_cmp_back.delete();
    // the slots' flags of an earlier round, long consumed
    for (int q = 1; q <= FusedSqs; q++) begin
      host.sqs[q].returned[cslot] = 0;
      host.sqs[q].returned[cslot + 1] = 0;
    end
    fork
      while (fused_watch && generation == fused_generation) begin
        int unsigned now_waiting = 0;
        @(posedge vif.clk);
        if (generation != fused_generation) break;
        for (int q = 1; q <= FusedSqs; q++) begin
          tb_sq_state s = host.sqs[q];
          if (s.returned[cslot] && !fused_cmp_back.exists(q)) fused_cmp_back[q] = now();
          if (!s.returned[cslot] || s.returned[cslot + 1] || !fused_read_out(q, cslot + 1)) continue;
          if (issued_first && fused_first_read(q, cslot + 1) >= fused_cmp_back[q]) continue;
          now_waiting++;
          if (!fused_cmp_seen.exists(q)) begin
            fused_cmp_seen[q] = 1;
            fused_waited++;
          end
        end
        if (now_waiting > fused_peak) fused_peak = now_waiting;
      end
    join_none
  endtask

  // The Write and 7 Flushes of SQ q, rung lead cycles before the Compare's read can return
  // (FusedLateLatency after its AR), so that the doorbell meets the return and the rewind
  localparam int unsigned FusedLateLatency = 1500;
  // A Write read this near the Compare's return may go either way, because the port does not
  // show when the block counts the read as in flight
  localparam longint unsigned FusedRaceWindow = 16;
  // pairs of each kind the third round needs, so that it cannot pass on one kind alone
  localparam int unsigned FusedKindMin = 4;
  // Write doorbells after the Compare's read, in cycles per SQ number. SQs 1, 5, 9 and so on ring
  // soon, so most of them find a fetch read free, and SQs 3, 7, 11 and so on ring later, when the
  // 32 reads of the first blocks may hold up their fetch.
  localparam int unsigned FusedEarlyStep = 8;
  localparam int unsigned FusedMidStep = 40;

  // AR cycle of the first read of slot w of SQ q this round, 0 if none was issued
  function longint unsigned fused_first_read(int q, int unsigned w);
    longint unsigned t = 0;
    foreach (host.fetches[i])
      if (host.fetches[i].sqid == q && host.fetches[i].slot <= w && w < host.fetches[i].slot + host.fetches[i].count &&
          (t == 0 || host.fetches[i].t < t))
        t = host.fetches[i].t;
    return t;
  endfunction

  // With after_cmp set the Write is rung only once its Compare has completed, which a Compare
  // left as the last entry below the tail must do
  task fused_ring_late(int q, int unsigned cslot, tb_cmd cmp, tb_cmd wr, int unsigned lead, bit after_cmp);
    fork
      begin
        longint unsigned t;
        longint unsigned t_ar = 0;
        longint unsigned t0 = now();
        while (t_ar == 0 && now() - t0 < 20000) begin
          foreach (host.fetches[i])
            if (host.fetches[i].sqid == q && host.fetches[i].slot <= cslot &&
                cslot < host.fetches[i].slot + host.fetches[i].count)
              t_ar = host.fetches[i].t;
          @(posedge vif.clk);
        end
        if (after_cmp) begin
          while (!cmp.done && now() - t0 < 20000) @(posedge vif.clk);
          check(cmp.done, $sformatf("%s, alone below the tail, not completed in 20000 cycles", cmp.describe()));
          fused_alone[q] = 1;
        end
        else
          while (now() + lead < t_ar + FusedLateLatency) @(posedge vif.clk);
        host.place(wr, q);
        for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
        host.ring(q, t);
        fused_ring_t[q] = t;
        fused_rings_left--;
      end
    join_none
  endtask

  // Many Compares waiting at once. Reads take exactly FusedLateLatency cycles and come back in
  // issue order. SQs 1 to FusedPeakSqs each get 7 Flushes, a Compare in the last slot of the block,
  // its Write and 7 more Flushes, all placed first and then rung by one doorbell per SQ. Both reads
  // of every SQ fit in the 32 fetch reads in flight, so each Compare comes back while the read of
  // its Write is out and must wait for it. Every pair must succeed, and the monitor must see at
  // least FusedPeakMin Compares at once whose Write's read left before they came back.
  localparam int unsigned FusedPeakSqs = 16;
  localparam int unsigned FusedPeakMin = 8;
  localparam int unsigned FusedPeakHold = 200;

  task fused_peak_round(int round);
    int unsigned cslot = (16 * round + 7) % 32;
    int unsigned whole = 0;
    tb_cmd cmp, wr;
    tb_cmd pairs[$];
    longint unsigned t;
    int unsigned ready_pct;
    bit reorder;
    knobs.host_latency = FusedLateLatency;
    knobs.host_jitter = 0;
    host.fetches.delete();
    fused_watch_compares(cslot, 1);
    for (int q = 1; q <= FusedPeakSqs; q++) begin
      for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
      fused_pair(2, 40000 + 64 * q + round, 1, 1, cmp, wr);
      pairs.push_back(cmp);
      pairs.push_back(wr);
      host.place(cmp, q);
      host.place(wr, q);
      for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
    end
    // The host holds ar_ready low over the doorbells, so that every fetch is queued before the
    // first read goes out and the reads of all Compares can leave ahead of those of their Writes
    ready_pct = knobs.host_ready_pct;
    reorder = knobs.host_reorder;
    knobs.host_ready_pct = 0;
    knobs.host_reorder = 0;
    for (int q = 1; q <= FusedPeakSqs; q++) host.ring(q, t);
    repeat (FusedPeakHold) @(posedge vif.clk);
    knobs.host_ready_pct = ready_pct;
    host.wait_idle();
    fused_watch = 0;
    knobs.host_reorder = reorder;
    for (int i = 0; i < pairs.size(); i += 2) begin
      tb_cmd pc = pairs[i];
      tb_cmd pw = pairs[i+1];
      if (pc.succeeded() && pw.succeeded()) whole++;
      check(pc.done && pw.done && pc.succeeded() && pw.succeeded(),
            $sformatf("round %0d: %s ended %0h/%02h and its Write %0h/%02h", round, pc.describe(),
                      pc.status.sct, pc.status.sc, pw.status.sct, pw.status.sc));
    end
    note($sformatf("round %0d: %0d Compares returned with their Write's read in flight, at most %0d at once, %0d pairs succeeded",
                   round, fused_waited, fused_peak, whole));
    check(fused_peak >= FusedPeakMin, $sformatf("round %0d: at most %0d Compares waited at once for their Write's read",
                                                round, fused_peak));
  endtask

  // Pairs whose partner is read again. Reads take exactly FusedLateLatency cycles. SQs 1 to
  // FusedPeakSqs each get a block as in the round above, placed first and rung with ar_ready held
  // low, and one beat of each pair fails with SLVERR once: the Write's on the first half of the
  // SQs, so the Compare waits for the Write's second read, and the Compare's on the second half,
  // so the Write waits for it. Every pair must succeed. The monitor counts the pairs with a failed
  // read, which must be all of them, and the pairs whose one half had returned while the other's
  // read had failed and not yet come back good, at most at once, which must reach FusedRereadMin.
  localparam int unsigned FusedRereadMin = 8;

  int unsigned fused_reread_failed;
  int unsigned fused_reread_peak;

  task fused_watch_rereads(int unsigned cslot);
    int unsigned generation = ++fused_generation;
    fused_reread_seen.delete();
    fused_reread_failed = 0;
    fused_reread_peak = 0;
    fused_watch = 1;
    fork
      while (fused_watch && generation == fused_generation) begin
        int unsigned now_waiting = 0;
        @(posedge vif.clk);
        if (generation != fused_generation) break;
        for (int q = 1; q <= FusedPeakSqs; q++) begin
          tb_sq_state s = host.sqs[q];
          bit cmp_failed = s.error_returns[cslot] != 0;
          bit wr_failed = s.error_returns[cslot + 1] != 0;
          if ((cmp_failed || wr_failed) && !fused_reread_seen.exists(q)) begin
            fused_reread_seen[q] = 1;
            fused_reread_failed++;
          end
          if ((wr_failed && s.read_ok[cslot] && !s.read_ok[cslot + 1]) ||
              (cmp_failed && s.read_ok[cslot + 1] && !s.read_ok[cslot]))
            now_waiting++;
        end
        if (now_waiting > fused_reread_peak) fused_reread_peak = now_waiting;
      end
    join_none
  endtask

  task fused_reread_round(int round);
    int unsigned cslot = (16 * round + 7) % 32;
    int unsigned whole = 0;
    tb_cmd cmp, wr;
    tb_cmd pairs[$];
    longint unsigned t;
    int unsigned ready_pct;
    bit reorder;
    knobs.host_latency = FusedLateLatency;
    knobs.host_jitter = 0;
    for (int q = 1; q <= FusedPeakSqs; q++) begin
      int unsigned failing = q <= FusedPeakSqs / 2 ? cslot + 1 : cslot;
      for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
      fused_pair(2, 40000 + 64 * q + round, 1, 1, cmp, wr);
      pairs.push_back(cmp);
      pairs.push_back(wr);
      host.place(cmp, q);
      host.place(wr, q);
      for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
      add_beat_error(host.sqs[q].base + 64 * failing, host.sqs[q].base + 64 * failing + 64, 1,
                     tnv_pkg::AxiRespSlverr);
    end
    fused_watch_rereads(cslot);
    ready_pct = knobs.host_ready_pct;
    reorder = knobs.host_reorder;
    knobs.host_ready_pct = 0;
    knobs.host_reorder = 0;
    for (int q = 1; q <= FusedPeakSqs; q++) host.ring(q, t);
    repeat (FusedPeakHold) @(posedge vif.clk);
    knobs.host_ready_pct = ready_pct;
    host.wait_idle();
    fused_watch = 0;
    knobs.host_reorder = reorder;
    for (int i = 0; i < pairs.size(); i += 2) begin
      tb_cmd pc = pairs[i];
      tb_cmd pw = pairs[i+1];
      if (pc.succeeded() && pw.succeeded()) whole++;
      check(pc.done && pw.done && pc.succeeded() && pw.succeeded(),
            $sformatf("round %0d: %s ended %0h/%02h and its Write %0h/%02h", round, pc.describe(),
                      pc.status.sct, pc.status.sc, pw.status.sct, pw.status.sc));
    end
    note($sformatf("round %0d: %0d pairs had a failed SQE read, at most %0d waited at once for a partner read again, %0d pairs succeeded",
                   round, fused_reread_failed, fused_reread_peak, whole));
    check(fused_reread_failed == FusedPeakSqs,
          $sformatf("round %0d: %0d of %0d pairs had a failed SQE read", round, fused_reread_failed, FusedPeakSqs));
    check(fused_reread_peak >= FusedRereadMin,
          $sformatf("round %0d: at most %0d pairs waited at once for a partner read again", round, fused_reread_peak));
  endtask

  task t_fused_many_sqs();
    tb_cmd c, cmp, wr;
    tb_cmd pairs[$];
    tb_cmd check_reads[$];
    start();
    knobs.host_latency = 40;
    knobs.host_jitter = 0;
    for (int q = 1; q <= FusedSqs; q++) create_cq(q, 32, -1, 1, c);
    for (int q = 1; q <= FusedSqs; q++) create_sq(q, 32, q, c);
    knobs.host_latency = 1500;
    knobs.host_jitter = 1500;
    host.record_fetches = 1;
    for (int round = 0; round < 3; round++) begin
      int unsigned cslot = (16 * round + 7) % 32;
      int unsigned rewound = 0;
      int unsigned whole = 0;
      int unsigned ahead = 0;
      int unsigned behind = 0;
      int unsigned racing = 0;
      int unsigned alone = 0;
      int unsigned behind_missing = 0;
      longint unsigned t;
      if (round == 2) begin
        knobs.host_latency = FusedLateLatency;
        knobs.host_jitter = 0;
        fused_rings_left = FusedSqs;
        fused_alone.delete();
      end
      pairs.delete();
      host.fetches.delete();
      fused_watch_compares(cslot);
      for (int q = 1; q <= FusedSqs; q++) begin
        for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
        fused_pair(2, 40000 + 64 * q + round, 1, 1, cmp, wr);
        pairs.push_back(cmp);
        pairs.push_back(wr);
        host.place(cmp, q);
        host.ring(q, t);
        if (round == 2) begin
          // the doorbell may come too late for the pair, which then fails whole
          cmp.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortMissingFused);
          wr.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortMissingFused);
          fused_ring_late(q, cslot, cmp, wr, q % 4 == 1 ? FusedLateLatency - FusedEarlyStep * q :
                                             q % 4 == 3 ? FusedLateLatency - FusedMidStep * q : 4 * q, q % 4 == 0);
        end
        else begin
          host.place(wr, q);
          for (int i = 0; i < 7; i++) host.place(tb_build::flush(2), q);
          host.ring(q, t);
        end
      end
      if (round == 2) begin
        t = now();
        while (fused_rings_left != 0 && now() - t < 40000) @(posedge vif.clk);
        check(fused_rings_left == 0, $sformatf("round %0d: %0d Writes never rung", round, fused_rings_left));
      end
      host.wait_idle();
      fused_watch = 0;
      for (int i = 0; i < pairs.size(); i += 2) begin
        int q = pairs[i].sqid;
        tb_cmd pc = pairs[i];
        tb_cmd pw = pairs[i+1];
        string outcome = $sformatf("round %0d: %s ended %0h/%02h and its Write %0h/%02h", round, pc.describe(),
                                   pc.status.sct, pc.status.sc, pw.status.sct, pw.status.sc);
        if (pc.succeeded()) whole++;
        if (round < 2)
          check(pc.done && pw.done && pc.succeeded() && pc.status == pw.status, outcome);
        else begin
          longint unsigned t_back = fused_cmp_back.exists(q) ? fused_cmp_back[q] : 0;
          longint unsigned t_wr = fused_first_read(q, cslot + 1);
          longint lag = longint'(t_wr) - longint'(t_back);
          bit missing = pc.status.sct == tnv_pkg::SctGeneric && pc.status.sc == tnv_pkg::ScAbortMissingFused;
          string timing = $sformatf(", the Write's read issued %0d cycles after the Compare came back (doorbell %0d)",
                                    lag, fused_ring_t.exists(q) ? longint'(fused_ring_t[q]) - longint'(t_back) : 0);
          check(pc.done && pw.done && pc.status == pw.status, {outcome, timing});
          check(t_back != 0 && t_wr != 0, {outcome, ": no return of the Compare or no read of the Write seen"});
          if (t_back == 0 || t_wr == 0) continue;
          if (fused_alone.exists(q)) begin
            alone++;
            check(missing && pw.status == pc.status, {outcome, timing, ", rung after the Compare completed"});
          end else if (lag < -longint'(FusedRaceWindow)) begin
            ahead++;
            check(pc.succeeded() && pw.succeeded(), {outcome, timing});
          end else begin
            // the read raced the Compare's rewind, which the port does not show
            if (lag > longint'(FusedRaceWindow)) behind++;
            else racing++;
            check(pc.succeeded() || missing, {outcome, timing});
            if (missing) behind_missing++;
          end
        end
      end
      for (int q = 1; q <= FusedSqs; q++) begin
        int unsigned reads = 0;
        foreach (host.fetches[i])
          if (host.fetches[i].sqid == q && host.fetches[i].slot <= cslot && cslot < host.fetches[i].slot + host.fetches[i].count)
            reads++;
        if (reads > 1) rewound++;
      end
      note($sformatf("round %0d: %0d Compares returned with their Write's read in flight, at most %0d at once, %0d read again, %0d pairs succeeded",
                     round, fused_waited, fused_peak, rewound, whole));
      if (round < 2)
        check(fused_waited >= 4, $sformatf("round %0d: only %0d Compares met a later fetch in flight", round, fused_waited));
      else begin
        note($sformatf({"round %0d: %0d Write reads issued before their Compare came back, %0d after and %0d within %0d ",
                        "cycles (%0d of these %0d pairs failed whole), %0d Writes rung after their Compare completed"},
                       round, ahead, behind, racing, FusedRaceWindow, behind_missing, behind + racing, alone));
        check(ahead >= FusedKindMin && alone >= FusedKindMin,
              $sformatf("round %0d: only %0d Write reads ahead of their Compare's return and %0d Writes rung after it completed",
                        round, ahead, alone));
      end
    end
    fused_peak_round(3);
    fused_reread_round(4);
    host.record_fetches = 0;
    order_default_knobs();
    // the media against the model through the host
    for (int q = 1; q <= FusedSqs; q++) begin
      int last = q <= FusedPeakSqs ? 4 : 2;
      for (int round = 0; round <= last; round++) begin
        c = tb_build::read(2, 40000 + 64 * q + round, 1);
        check_reads.push_back(c);
        host.submit(c, q, round == last);
      end
    end
    finish_checks();
  endtask

  // Interrupt latency with many vectors (enterprise build)

  // No bound for an entry with interrupts on is given in the specification yet, so this one is
  // generous: an entry must be written within it of its command's DONE.
  localparam longint unsigned IrqEntryBound = 4000;

  // Functions 0 to 7 each have eight queue pairs, every CQ on a vector of its own (64 vectors).
  // The host takes a write beat one cycle in five, so the entries and MSI-X messages of all 64
  // vectors queue for the host write channel, which sets the pace. Each SQ rings two Flushes at a
  // time, which the back end ends after 50 cycles, and rings the next two once both are done, six
  // times over, so at most 128 entries wait at once, about 1,300 cycles of the channel. Each entry
  // must be written within IrqEntryBound cycles of its command's DONE, and every entry gets its
  // message.
  localparam int unsigned IrqWaves = 6;

  int unsigned irq_next_cid;
  tb_cmd irq_cmds[$];

  task irq_sq_waves(tb_host h, int q);
    for (int wave = 0; wave < IrqWaves; wave++) begin
      tb_cmd pair[2];
      longint unsigned t;
      for (int k = 0; k < 2; k++) begin
        pair[k] = tb_build::flush(2);
        pair[k].fixed_cid = 1;
        pair[k].sqe.cid = 16'(irq_next_cid++);
        irq_cmds.push_back(pair[k]);
        h.place(pair[k], q);
      end
      h.ring(q, t);
      for (int k = 0; k < 2; k++) fn_wait_any(pair[k], 20000);
    end
  endtask

  task t_irq_many_vectors();
    int fns[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    tb_cmd cmds[$];
    int busy;
    longint unsigned worst = 0;
    tb_cmd worst_cmd;
    int unsigned late = 0;
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    busy = fns.size();
    foreach (fns[i]) begin
      automatic int f = fns[i];
      fork
        begin
          fn_bring_up(f);
          for (int q = 1; q <= 8; q++) fn_make_pair(f, q, 16, q);
          busy--;
        end
      join_none
    end
    wait (busy == 0);
    knobs.be_latency = 50;
    knobs.be_jitter = 0;
    knobs.be_ready_pct = 100;
    knobs.host_w_ready_pct = 20;
    // CIDs of their own, so the back end's record of each is this command's
    irq_next_cid = 16'h9000;
    busy = 8 * fns.size();
    foreach (fns[i])
      for (int q = 1; q <= 8; q++) begin
        automatic tb_host h = fn_host[fns[i]];
        automatic int sq = q;
        fork
          begin
            irq_sq_waves(h, sq);
            busy--;
          end
        join_none
      end
    wait (busy == 0);
    foreach (fns[i]) fn_host[fns[i]].wait_idle();
    cmds = irq_cmds;
    foreach (cmds[i]) begin
      tb_cmd c = cmds[i];
      longint unsigned wait_time;
      if (!c.done || !(be.hist.exists(c.sqe.cid) && be.hist[c.sqe.cid].t_done != 0)) begin
        fail($sformatf("%s: done %0d, no DONE seen at the back end", c.describe(), c.done));
        continue;
      end
      wait_time = c.t_cqe - be.hist[c.sqe.cid].t_done;
      if (wait_time > worst) begin
        worst = wait_time;
        worst_cmd = c;
      end
      if (wait_time > IrqEntryBound) late++;
    end
    note($sformatf("%0d entries on 64 vectors, worst wait from DONE to entry %0d cycles", cmds.size(), worst));
    $display("MEASURE irq_many_vectors_entry_worst_cycles%s %0d %0d", build_suffix, worst, IrqEntryBound);
    check(late == 0, $sformatf("%0d entries written more than %0d cycles after their DONE, worst %0d (%s)", late,
                               IrqEntryBound, worst, worst_cmd == null ? "none" : worst_cmd.describe()));
    order_default_knobs();
    fn_finish(fns);
  endtask
