// Resets racing traffic and other sequences, interrupt settings changed while held, queue rules at the ports

  task run_reset_race(string name, output bit found);
    found = 1;
    case (name)
      "reset_gate_traffic": t_reset_gate_traffic();
      "delete_sq_reset": t_delete_sq_reset();
      "msix_change_pending": t_msix_change_pending();
      "rewind_refetch_race": t_rewind_refetch_race();
      "rewind_partner_race": t_rewind_partner_race();
      "shutdown_fused_split": t_fused_split_stop(0);
      "delete_fused_split": t_fused_split_stop(1);
      "compare_beside_list_read": t_compare_beside_list_read();
      "delete_consume_race": t_delete_consume_race();
      "delete_last_before_consume": t_delete_last_before_consume();
      "fn_config_in_reset": begin
        if (TbEnterprise) t_fn_config_in_reset();
        else fail("fn_config_in_reset needs a second function, which only the enterprise build has");
      end
      "flr_reset_end": t_flr_reset_end();
      "reset_other_enable", "shutdown_other_enable", "flr_other_enable": begin
        if (TbEnterprise) t_reset_other_enable(name == "reset_other_enable" ? 0 : name == "shutdown_other_enable" ? 1 : 2);
        else fail($sformatf("%s needs a second function, which only the enterprise build has", name));
      end
      default: found = 0;
    endcase
  endtask

  // Host gate under traffic

  // New ARs of the function in the cycles up to and including t
  function int unsigned ar_cycles_before(int fn, longint unsigned t, int unsigned span);
    return host_request_cycles(fn, 0, t - span + 1, t);
  endfunction

  // FLR of h's function from an FLR_REQUEST already queued, waiting for its FLR_DONE
  task flr_finish(tb_host h, int unsigned dones);
    longint unsigned t0 = now();
    while ((be.n_flr_done.exists(h.fn) ? be.n_flr_done[h.fn] : 0) == dones && now() - t0 < 100000) @(posedge vif.clk);
    wait_cycles(8);
    h.in_flr = 0;
    check(be.n_flr_done.exists(h.fn) && be.n_flr_done[h.fn] == dones + 1,
          $sformatf("function %0d: no FLR_DONE within 100000 cycles of FLR_REQUEST", h.fn));
    if (!(be.n_flr_done.exists(h.fn) && be.n_flr_done[h.fn] == dones + 1)) begin
      stop_now = 1;
      wait (0);
    end
  endtask

  // A Read among cmds has written a whole 4 KiB burst to the host
  function bit reads_writing(tb_cmd cmds[$]);
    foreach (cmds[i]) if (host_w_by_cmd.exists(cmds[i].serial) && host_w_by_cmd[cmds[i].serial] >= 64) return 1;
    return 0;
  endfunction

  // Reads of 128 KiB write slowly to the host (W ready one cycle in seven, B 1,000 cycles late),
  // then Writes of 128 KiB are granted, and the reset comes while their SQE and payload reads
  // stream out on the ramp after the GRANTs. At that cycle reads wait for R, AWs for their W beats
  // and bursts for B. The assertions in tb_top refuse any AR or AW of the function first presented
  // more than the gate count after the CC write or FLR_REQUEST, and the back end refuses a FLUSH
  // presented while a host transaction of the function is open. A round counts as streaming when
  // new ARs were presented in 3 of the 4 cycles up to the reset with IDs still free, so a gate one
  // cycle late would let an AR through. Rounds alternate controller reset and FLR.
  task t_reset_gate_traffic();
    tb_cmd sent[$];
    int unsigned streaming = 0;
    int unsigned all_busy = 0;
    int unsigned rounds = 6;
    start();
    io_queues(2, 16, 16);
    be.check_host_at_flush = 1;
    for (int round = 0; round < int'(rounds); round++) begin
      bit flr = round % 2 == 1;
      longint unsigned t_seq, t0, t_flush;
      int unsigned want_open = 4 + 6 * round;
      int unsigned ar_seen, late_requests, ar_total, aw_total, dones;
      bit [31:0] v;
      knobs.host_latency = 1000;
      knobs.host_jitter = 100;
      knobs.host_ready_pct = 100;
      knobs.host_w_ready_pct = 15;
      knobs.host_bvalid_delay = 1000;
      knobs.be_latency = 60;
      knobs.be_jitter = 0;
      knobs.be_ready_pct = 100;
      sent.delete();

      // Reads first, until a burst of theirs waits for its B
      for (int i = 0; i < 4; i++) begin
        tb_cmd c = tb_build::read(1, 40000 + 64 * longint'(i), 32);
        sent.push_back(c);
        host.submit(c, 1);
      end
      t0 = now();
      while (!(reads_writing(sent) && host_b_open != 0) && now() - t0 < 40000) @(posedge vif.clk);
      check(reads_writing(sent), $sformatf("round %0d: no host write burst of the Reads completed", round));

      // then Writes, and the reset on the ramp of their reads
      for (int i = 0; i < 4; i++) begin
        tb_cmd c = tb_build::write(1, 41000 + 64 * longint'(i), 32);
        sent.push_back(c);
        host.submit(c, 2);
      end
      t0 = now();
      while (!(host_reads_open >= want_open && ar_cycles_before(0, now(), 4) >= 3) && now() - t0 < 40000)
        @(posedge vif.clk);
      dones = be.n_flr_done.exists(0) ? be.n_flr_done[0] : 0;
      if (flr) begin
        host.in_flr = 1;
        be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
        while (!be.seq_start.exists(0)) @(posedge vif.clk);
        // the counts of the cycle are taken by tb_top at this edge or the next
        wait_cycles(2);
      end else begin
        tb_axil_op op = new();
        op.write = 1;
        op.addr = RegCc;
        op.data = 32'h0046_0000;
        op.fn = 0;
        op.arm_reset = 0;
        host.reg_op(op);
        check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("round %0d: CC write clearing EN answered %0d", round, op.resp));
      end
      t_seq = be.seq_start[0];
      ar_seen = ar_cycles_before(0, t_seq, 4);
      note($sformatf("round %0d: %s at %0d with %0d reads open, %0d AWs owed %0d W beats, %0d bursts waiting for B, new ARs in %0d of the 4 cycles up to it",
                     round, seq_name(flr), t_seq, gate_reads_open, gate_aws_open, gate_w_owed, gate_b_open, ar_seen));
      check(gate_reads_open != 0, $sformatf("round %0d: no host read open when the %s began", round, seq_name(flr)));
      if (ar_seen >= 3 && gate_reads_open < 120) streaming++;
      if (gate_aws_open != 0 && gate_w_owed != 0 && gate_b_open != 0) all_busy++;

      if (flr) flr_finish(host, dones);
      else begin
        wait_rdy_low(host, t_seq, v);
        check(v == 32'h0, $sformatf("round %0d: CSTS %08h after the controller reset, expected 0", round, v));
      end
      t_flush = be.t_flush.exists(0) ? be.t_flush[0] : 0;
      check(t_flush > t_seq, $sformatf("round %0d: no FLUSH in the %s", round, seq_name(flr)));
      late_requests = 0;
      foreach (host_req_seen[i]) if (host_req_seen[i].fn == 0 && host_req_seen[i].t >= t_flush) late_requests++;
      check(late_requests == 0, $sformatf("round %0d: %0d host requests of the function from its FLUSH on", round,
                                         late_requests));
      check(!host_open_fn.exists(0) || host_open_fn[0] == 0,
            $sformatf("round %0d: %0d host transactions of the function open after the %s", round, host_open_fn[0],
                      seq_name(flr)));
      ar_total = host_ar_count;
      aw_total = host_aw_count;
      wait_cycles(2000);
      check(host_ar_count == ar_total && host_aw_count == aw_total,
            $sformatf("round %0d: %0d ARs and %0d AWs on the host port after the %s ended", round,
                      host_ar_count - ar_total, host_aw_count - aw_total, seq_name(flr)));
      if (flr) check_reset_values(host, "after FLR");
      disarm_reset(0);
      settle_writes(sent);
      host.forget_all();
      host.msix_masked.delete();
      knobs.host_latency = 400;
      knobs.host_jitter = 64;
      knobs.host_ready_pct = 90;
      knobs.host_w_ready_pct = -1;
      knobs.host_bvalid_delay = 4;
      knobs.be_latency = 200;
      knobs.be_jitter = 100;
      knobs.be_ready_pct = 90;
      reenable_fn0(flr);
      io_queues(2, 16, 16);
    end
    note($sformatf("%0d of %0d rounds began while ARs streamed", streaming, rounds));
    check(streaming >= rounds / 2, $sformatf("only %0d of %0d rounds began while ARs streamed", streaming, rounds));
    note($sformatf("%0d of %0d rounds began with AWs owed W beats and bursts waiting for B", all_busy, rounds));
    check(all_busy >= rounds / 2, $sformatf("only %0d of %0d rounds began with AWs owed W beats and bursts waiting for B",
                                            all_busy, rounds));
    be.check_host_at_flush = 0;
    traffic(60, 2, 16384);
    finish_checks();
  endtask

  // FLR_REQUEST around the end of a controller reset

  // One register read of the sweep, as the host saw it
  typedef struct {
    longint unsigned t;
    int unsigned addr;
    bit [31:0] data;
    bit [1:0] resp;
  } reg_seen_t;

  reg_seen_t sweep_reads[$];
  bit sweep_polling;

  // CSTS and CC read in turn, back to back, while sweep_polling is set
  task poll_csts_cc(int fn);
    int unsigned n = 0;
    while (sweep_polling) begin
      tb_axil_op op;
      reg_seen_t r;
      access(fn, 0, n % 2 == 0 ? RegCsts : RegCc, 0, op);
      r.t = op.t_a;
      r.addr = op.addr;
      r.data = op.data;
      r.resp = op.resp;
      sweep_reads.push_back(r);
      n++;
    end
  endtask

  // Vector 0 masked with an admin completion on it, so that its pending bit is set
  task pend_vector0();
    bit pending;
    tb_cmd c = tb_build::features(0, tnv_pkg::FidArbitration);
    host.wr(RegMsixTable + 12, 32'h1);
    host.msix_masked[0] = 1;
    admin(c);
    wait_cycles(100);
    read_pba_bit(0, pending);
    check(pending, "PBA bit of masked vector 0 not set");
  endtask

  // Admin queues of 8 entries and two MSI-X entries keep the rounds short
  task flr_sweep_enable(bit flr);
    if (flr) msix_control(1, 0);
    host.enable(8, 8);
    host.setup_msix(2);
  endtask

  // A controller reset whose FLR_REQUEST is taken at a swept distance from the cycle CSTS.RDY
  // falls without it. A calibration reset gives that cycle as an offset from FLUSH, taken with the
  // same queues. The FLR takes over a reset still running, or runs on its own once the reset has
  // ended. Either way one FLR_DONE comes, every access taken after FLR_REQUEST and before FLR_DONE
  // gets SLVERR, so CSTS.RDY is never seen at 0 while the registers hold their old values, and every
  // register reads its reset value afterwards. A reset seen to have ended before FLR_REQUEST must
  // be followed by a second FLUSH.
  task t_flr_reset_end();
    longint unsigned t_cc, t0, t_fall, t_flush;
    int fall_offset;
    bit [31:0] v;
    int unsigned merged = 0, after = 0;
    int unsigned gap = knobs.axil_gap_max;
    fork
      host.poll();
    join_none
    flr_sweep_enable(0);
    knobs.be_jitter = 0;
    knobs.be_ready_pct = 100;
    knobs.axil_gap_max = 0;

    // calibration
    clear_enable(host, t_cc);
    t0 = now();
    do begin
      tb_axil_op op;
      access(0, 0, RegCsts, 0, op);
      v = op.data;
      t_fall = op.t_a;
    end while (v[0] && now() - t0 < 100000);
    check(!v[0] && be.t_flush.exists(0) && be.t_flush[0] > t_cc, "calibration reset did not end");
    fall_offset = int'(t_fall) - int'(be.t_flush[0]);
    note($sformatf("calibration: FLUSH %0d cycles after the CC write, CSTS.RDY read 0 %0d cycles after FLUSH",
                   be.t_flush[0] - t_cc, fall_offset));
    disarm_reset(0);
    host.forget_all();
    flr_sweep_enable(0);

    for (int round = 0; round < 22; round++) begin
      int offset = fall_offset - 12 + round;
      int unsigned dones = be.n_flr_done.exists(0) ? be.n_flr_done[0] : 0;
      int unsigned flushes = be.n_flush.exists(0) ? be.n_flush[0] : 0;
      longint unsigned t_req, t_done;
      bit ended_before = 0;
      int unsigned refused = 0, bad = 0;
      pend_vector0();
      host.wr(RegAqa, 32'h000F_000F);
      sweep_reads.delete();
      clear_enable(host, t_cc);
      sweep_polling = 1;
      fork
        poll_csts_cc(0);
      join_none
      t0 = now();
      while (!(be.t_flush.exists(0) && be.t_flush[0] > t_cc) && now() - t0 < 20000) @(posedge vif.clk);
      t_flush = be.t_flush[0];
      // queued here, FLR_REQUEST is presented two edges later and taken at t_flush + offset
      while (longint'(now()) < longint'(t_flush) + offset - 1) @(posedge vif.clk);
      host.in_flr = 1;
      @(negedge vif.clk);
      be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
      flr_finish(host, dones);
      sweep_polling = 0;
      wait_cycles(40);
      host.in_flr = 0;
      t_req = be.t_flr_taken[0];
      t_done = be.t_flr_done[0];
      foreach (sweep_reads[i]) begin
        reg_seen_t r = sweep_reads[i];
        if (r.t <= t_req) begin
          if (r.resp != tnv_pkg::AxiRespOkay) bad++;
          if (r.addr == RegCsts && r.resp == tnv_pkg::AxiRespOkay && !r.data[0]) ended_before = 1;
        end else if (r.t < t_done) begin
          refused++;
          if (r.resp != tnv_pkg::AxiRespSlverr || r.data != 0) begin
            bad++;
            fail($sformatf("round %0d: %s read at %0d, in the FLR (FLR_REQUEST at %0d, FLR_DONE at %0d), answered %0d data %08h",
                           round, r.addr == RegCsts ? "CSTS" : "CC", r.t, t_req, t_done, r.resp, r.data));
          end
        end else if (r.t > t_done) begin
          if (r.resp != tnv_pkg::AxiRespOkay || r.data != 0) begin
            bad++;
            fail($sformatf("round %0d: %s read at %0d, after FLR_DONE at %0d, answered %0d data %08h", round,
                           r.addr == RegCsts ? "CSTS" : "CC", r.t, t_done, r.resp, r.data));
          end
        end
      end
      note($sformatf("round %0d: FLR_REQUEST taken %0d cycles after FLUSH (RDY fell at %0d without it), reset %s, %0d FLUSH, FLR_DONE %0d cycles after FLR_REQUEST, %0d reads refused",
                     round, longint'(t_req) - longint'(t_flush), fall_offset, ended_before ? "seen ended" : "not seen ended",
                     be.n_flush[0] - flushes, t_done - t_req, refused));
      check(bad == 0, $sformatf("round %0d: %0d reads of CSTS and CC with the wrong answer", round, bad));
      if (ended_before) after++;
      else merged++;
      check(be.n_flush[0] - flushes inside {1, 2}, $sformatf("round %0d: %0d FLUSHes", round, be.n_flush[0] - flushes));
      if (ended_before)
        check(be.n_flush[0] - flushes == 2 && be.t_flush[0] > t_req,
              $sformatf("round %0d: FLR_REQUEST after the reset ended, and no FLUSH of its own", round));
      check(be.t_flush_done[0] < t_done, $sformatf("round %0d: FLR_DONE before the last FLUSH_DONE", round));
      wait_cycles(300);
      check(be.n_flr_done[0] == dones + 1, $sformatf("round %0d: %0d FLR_DONEs, expected one", round,
                                                    be.n_flr_done[0] - dones));
      check_reset_values(host, $sformatf("round %0d after FLR", round));
      disarm_reset(0);
      host.forget_all();
      host.msix_masked.delete();
      flr_sweep_enable(1);
    end
    note($sformatf("%0d rounds met the reset still running, %0d after it ended", merged, after));
    check(merged >= 4 && after >= 4, $sformatf("FLR_REQUEST met the running reset %0d times and followed it %0d times",
                                               merged, after));
    knobs.axil_gap_max = gap;
    knobs.be_jitter = 100;
    knobs.be_ready_pct = 90;
    host.setup_msix(17);
    io_queues(2, 16, 16);
    traffic(40, 2, 16384);
    finish_checks();
  endtask

  // A reset, shutdown or FLR of one function during another's enable (enterprise build)

  // No SQE read of a function starts later than this after its SHN write is taken
  localparam int unsigned ShutdownFetchCycles = StopLagWrite;

  // The enable of h up to its CC write, which is taken at t_en; the admin queues are then created
  task enable_begin(tb_host h, int unsigned entries, output longint unsigned t_en);
    longint unsigned asq = h.alloc_pages((entries * 64 + 4095) / 4096);
    longint unsigned acq = h.alloc_pages((entries * 16 + 4095) / 4096);
    h.forget_all();
    void'(h.add_sq(0, asq, entries, 0));
    void'(h.add_cq(0, acq, entries, 0, 1));
    h.model.set_admin(entries, entries);
    h.wr(RegAqa, {4'h0, 12'(entries - 1), 4'h0, 12'(entries - 1)});
    h.wr(RegAsq, asq[31:0]);
    h.wr(RegAsq + 4, asq[63:32]);
    h.wr(RegAcq, acq[31:0]);
    h.wr(RegAcq + 4, acq[63:32]);
    h.reg_write(RegCc, 32'h0046_0001, t_en);
  endtask

  task enable_end(tb_host h, string what);
    bit [31:0] csts;
    longint unsigned t0 = now();
    do h.rd(RegCsts, csts); while (!csts[0] && now() - t0 < 20000);
    check(csts == 32'h1, $sformatf("function %0d %s: CSTS %08h after its enable", h.fn, what, csts));
    if (!csts[0]) begin
      stop_now = 1;
      wait (0);
    end
    h.last_progress = now();
  endtask

  // Function 1 enables while function 0, busy with Reads and Writes on CQs of 8 entries, gets a CC
  // write clearing EN (kind 0), a CC write setting SHN (1) or an FLR_REQUEST (2) at 0 to 28 cycles
  // after function 1's enabling write, which is while function 1's admin queues are created. For
  // the reset and the FLR the back-end model refuses any COMMAND or ADMIN of function 0 first
  // presented after the write (or FLR_REQUEST), and any TRANSFER_DONE with success presented after
  // it, and tb_top any AR or AW of function 0 past the gate. A doorbell of function 0 rung right
  // after the write must not be fetched. After a shutdown write no SQE read of function 0 may
  // start more than ShutdownFetchCycles later. Function 1 must become ready and run its own
  // commands every time.
  task t_reset_other_enable(int kind);
    tb_host h1;
    tb_cmd sent0[$], sent1[$];
    int unsigned live = 0;
    int unsigned rounds = 0;
    start();
    start_fn1(h1);
    knobs.be_ready_pct = 100;
    begin
      longint unsigned t_cc;
      bit [31:0] v;
      clear_enable(h1, t_cc);
      wait_rdy_low(h1, t_cc, v);
      disarm_reset(1);
      h1.forget_all();
    end
    io_queues(2, 32, 8);
    begin
      for (int distance = 0; distance <= 28; distance += 2) begin
        string what = kind == 0 ? "controller reset" : kind == 1 ? "shutdown" : "FLR";
        longint unsigned t_en, t_b, t0, t;
        int unsigned flowing = 0;
        tb_cmd late;
        bit [31:0] v, cc;
        int unsigned dones = be.n_flr_done.exists(0) ? be.n_flr_done[0] : 0;
        knobs.be_latency = 150;
        knobs.be_jitter = 50;
        sent0.delete();
        for (int i = 0; i < 48; i++) begin
          tb_cmd c = i % 2 == 0 ? tb_build::read(1, 60000 + 4 * longint'(i), 1) :
                                  tb_build::write(1, 60000 + 4 * longint'(i), 1);
          sent0.push_back(c);
          host.submit(c, 1 + i % 2, i % 24 >= 20);
        end
        wait_cycles(400);
        host.rd(RegCc, cc);

        // function 1's enabling write, then function 0's write or FLR_REQUEST
        enable_begin(h1, 16, t_en);
        while (now() < t_en + distance) @(posedge vif.clk);
        if (kind == 0) begin
          tb_axil_op op = new();
          op.write = 1;
          op.addr = RegCc;
          op.data = cc & ~32'h1;
          op.fn = 0;
          op.arm_reset = 0;
          host.reg_op(op);
          t_b = op.t_w;
        end else if (kind == 1) host.reg_write(RegCc, cc | 32'h4000, t_b);
        else begin
          host.in_flr = 1;
          be.send_fn_message(tnv_pkg::BeFlrRequest, 0);
          while (!be.seq_start.exists(0)) @(posedge vif.clk);
          t_b = be.seq_start[0];
        end
        // a doorbell of function 0 right behind it
        late = tb_build::read(1, 61000, 1);
        if (kind != 2) host.submit(late, 1);
        foreach (sent0[i]) if (be.hist.exists(sent0[i].sqe.cid) && be.hist[sent0[i].sqe.cid].t_command + 60 >= t_b &&
                               be.hist[sent0[i].sqe.cid].t_command <= t_b) flowing++;
        note($sformatf("%s of function 0 taken %0d cycles after function 1's enabling write, %0d COMMANDs of function 0 in the 60 cycles before",
                       what, t_b - t_en, flowing));
        rounds++;
        if (flowing != 0) live++;

        enable_end(h1, $sformatf("beside a %s of function 0", what));
        fn_queues(h1, 1, 16);
        sent1.delete();
        fn1_traffic(h1, 6, 1, sent1);
        h1.wait_idle();
        foreach (sent1[i]) check(sent1[i].succeeded(), $sformatf("function 1: %s status %0h/%02h", sent1[i].describe(),
                                                                 sent1[i].status.sct, sent1[i].status.sc));

        // the rest of function 0's sequence
        if (kind == 0) wait_rdy_low(host, t_b, v);
        else if (kind == 2) flr_finish(host, dones);
        else begin
          t0 = now();
          do host.rd(RegCsts, v); while (v[3:2] != 2'b10 && now() - t0 < 100000);
          check(v[3:0] == 4'b1001, $sformatf("shutdown: CSTS %08h, expected SHST 10b and RDY", v));
          foreach (host_req_seen[i]) begin
            tb_host_req_seen_t s = host_req_seen[i];
            if (s.fn == 0 && !s.write && s.kind == int'(RegionSq))
              check(s.t <= t_b + ShutdownFetchCycles, $sformatf("shutdown: SQE read at %h presented %0d cycles after the SHN write", s.addr,
                                              s.t - t_b));
          end
          clear_enable(host, t);
          wait_rdy_low(host, t, v);
        end
        check(!late.done, $sformatf("%s: the command rung right after the write completed", what));
        disarm_reset(0);
        settle_writes(sent0);
        host.forget_all();
        host.msix_masked.delete();
        knobs.be_latency = 200;
        reenable_fn0(kind == 2);
        io_queues(2, 32, 8);

        // function 1 down again
        clear_enable(h1, t);
        wait_rdy_low(h1, t, v);
        disarm_reset(1);
        h1.forget_all();
      end
    end
    note($sformatf("%0d of %0d rounds met function 0 sending COMMANDs", live, rounds));
    check(live * 2 >= rounds, $sformatf("only %0d of %0d rounds met function 0 sending COMMANDs", live, rounds));
    knobs.be_ready_pct = 90;
    knobs.be_jitter = 100;
    traffic(60, 2, 16384);
    finish_checks();
  endtask

  // FN_CONFIG during a reset or FLR (enterprise build)

  // Function 1's MSI-X entries, masks and pending bits against the host's record of them
  task check_msix_kept(tb_host h, string when);
    for (int v = 0; v < int'(h.model.vec_count); v++) begin
      bit [31:0] lo, hi, data, control;
      bit pending;
      bit masked = h.msix_masked.exists(v) && h.msix_masked[v];
      bit want_pending = masked && h.masked_entries.exists(v) && h.masked_entries[v] != 0;
      h.rd(RegMsixTable + 16 * v, lo);
      h.rd(RegMsixTable + 16 * v + 4, hi);
      h.rd(RegMsixTable + 16 * v + 8, data);
      h.rd(RegMsixTable + 16 * v + 12, control);
      fn_pba_bit(h, v, pending);
      check(lo == {h.msix_addr[v][31:2], 2'b00} && hi == h.msix_addr[v][63:32] && data == h.msix_data[v] &&
            control == 32'(masked) && pending == want_pending,
            $sformatf("function %0d %s: MSI-X %0d reads %08h_%08h data %08h control %08h pending %0d, expected %016h %08h %0d %0d",
                      h.fn, when, v, hi, lo, data, control, pending, h.msix_addr[v], h.msix_data[v], masked,
                      want_pending));
    end
  endtask

  // Vectors 3 and 5 of function 1 masked, with entries of CQs 3 and 5 pending on them
  task fn1_pending_on(tb_host h1);
    tb_cmd sent1[$];
    int vecs[2] = '{3, 5};
    foreach (vecs[k]) begin
      fn_pair(h1, vecs[k], 16, vecs[k]);
      h1.wr(RegMsixTable + 16 * vecs[k] + 12, 32'h1);
      h1.msix_masked[vecs[k]] = 1;
      for (int i = 0; i < 2; i++) begin
        tb_cmd c = fn1_cmd(3000 + 8 * i + vecs[k]);
        sent1.push_back(c);
        h1.submit(c, vecs[k]);
      end
    end
    h1.wait_idle();
    foreach (vecs[k]) begin
      bit pending;
      fn_pba_bit(h1, vecs[k], pending);
      check(pending, $sformatf("function 1: PBA bit of masked vector %0d not set", vecs[k]));
    end
  endtask

  // The FN_CONFIG of a function in a controller reset or FLR, with ranges that differ from its
  // own, is a protocol fault: it is dropped and sets CSTS.CFS in every function. Function 1 keeps
  // its 8 queues and 9 vectors, and after the controller reset its MSI-X entries, masks and pending
  // bits are as they were. After the FLR they read their reset values over all 9 vectors, which
  // an applied FN_CONFIG of 4 vectors would have cut short.
  task t_fn_config_in_reset();
    tb_host h1;
    tb_cmd c;
    bit [31:0] v;
    start();
    io_queues(1, 16, 16);
    start_fn1(h1);
    for (int round = 0; round < 2; round++) begin
      bit flr = round == 1;
      tnv_pkg::tnv_be_rsp_t r = '0;
      longint unsigned t_seq, t_cfg, t;
      bit pending;
      tb_cmd none[$];
      int unsigned dones = be.n_flr_done.exists(1) ? be.n_flr_done[1] : 0;
      fn_queues(h1, 2, 16);
      fn1_pending_on(h1);
      r.kind = tnv_pkg::BeFnConfig;
      r.fn = 1;
      r.payload.fn_cfg.io_q_base = 64;
      r.payload.fn_cfg.io_q_count = 2;
      r.payload.fn_cfg.vec_base = 65;
      r.payload.fn_cfg.vec_count = 4;
      r.payload.fn_cfg.tag_quota = 64;
      r.payload.fn_cfg.valid = 1;
      if (flr) begin
        h1.in_flr = 1;
        be.send_fn_message(tnv_pkg::BeFlrRequest, 1);
        while (!be.seq_start.exists(1)) @(posedge vif.clk);
      end else begin
        tb_axil_op op = new();
        op.write = 1;
        op.addr = RegCc;
        op.data = 32'h0046_0000;
        op.fn = 1;
        op.arm_reset = 1;
        h1.reg_op(op);
      end
      t_seq = be.seq_start[1];
      wait_cycles(4);
      be.outq.push_back(r);
      while (be.outq.size() != 0) @(posedge vif.clk);
      t_cfg = now();
      note($sformatf("round %0d: FN_CONFIG for function 1 taken by %0d, its %s began at %0d", round, t_cfg,
                     seq_name(flr), t_seq));
      if (flr) flr_finish(h1, dones);
      else wait_rdy_low(h1, t_seq, v);
      host.rd(RegCsts, v);
      check(v == 32'h3, $sformatf("round %0d: function 0 CSTS %08h after the FN_CONFIG in function 1's %s, expected RDY and CFS",
                                  round, v, seq_name(flr)));
      h1.rd(RegCsts, v);
      check(v == 32'h0, $sformatf("round %0d: function 1 CSTS %08h after its %s, expected 0", round, v, seq_name(flr)));
      if (flr) check_reset_values(h1, "after FLR");
      else check_msix_kept(h1, "after the controller reset");
      disarm_reset(1);
      h1.forget_all();

      // function 1 again with its old ranges
      if (flr) begin
        h1.msix_masked.delete();
        h1.masked_entries.delete();
        msix_control_fn(1, 1, 0);
      end
      h1.enable(16, 16);
      if (flr) h1.setup_msix(9);
      c = tb_build::features(0, tnv_pkg::FidNumQueues);
      fn_admin(h1, c);
      check(c.dw0 == 32'h0007_0007, $sformatf("round %0d: function 1 Number of Queues %08h, expected 0007_0007", round,
                                             c.dw0));
      if (!flr) begin
        // the pending bit kept through the reset sends its message at the unmask
        int unsigned sent = h1.msix_count.exists(3) ? h1.msix_count[3] : 0;
        h1.vec_pending[3] = 1;
        h1.wr(RegMsixTable + 16 * 3 + 12, 32'h0);
        h1.msix_masked[3] = 0;
        wait_cycles(200);
        fn_pba_bit(h1, 3, pending);
        check(!pending && (h1.msix_count.exists(3) ? h1.msix_count[3] : 0) == sent + 1,
              $sformatf("round %0d: unmasking vector 3 after the reset sent %0d messages, pending %0d", round,
                        (h1.msix_count.exists(3) ? h1.msix_count[3] : 0) - sent, pending));
        h1.vec_pending[5] = 1;
        h1.wr(RegMsixTable + 16 * 5 + 12, 32'h0);
        h1.msix_masked.delete();
        h1.masked_entries.delete();
        wait_cycles(200);
        h1.vec_pending.delete();
      end
      fn_queues(h1, 8, 16);
      begin
        tb_cmd sent1[$];
        fn1_traffic(h1, 16, 8, sent1);
        h1.wait_idle();
      end
      wait_cycles(300);
      h1.check_interrupts();
      // clear CFS of function 0 with a controller reset, and function 1's queues with another
      reset_fn0(0, none);
      reenable_fn0(0);
      io_queues(1, 16, 16);
      clear_enable(h1, t);
      wait_rdy_low(h1, t, v);
      disarm_reset(1);
      h1.forget_all();
      h1.enable(16, 16);
    end
    fn_config_idle_flr(h1);
    traffic(20, 1, 16384);
    finish_checks();
  endtask

  // Whether an FN_CONFIG taken during the FLR of a function whose CSTS.RDY is 0 is refused. The
  // specification refuses only an FN_CONFIG for a function whose CSTS.RDY is 1, so it is applied.
  localparam bit FnConfigInIdleFlrRefused = 1'b1;

  function tnv_pkg::tnv_be_rsp_t fn1_config(int unsigned queues, int unsigned vectors, int unsigned quota);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 1;
    r.payload.fn_cfg.io_q_base = 64;
    r.payload.fn_cfg.io_q_count = 10'(queues);
    r.payload.fn_cfg.vec_base = 65;
    r.payload.fn_cfg.vec_count = 10'(vectors);
    r.payload.fn_cfg.tag_quota = 11'(quota);
    r.payload.fn_cfg.valid = 1;
    return r;
  endfunction

  // The FN_CONFIG of 2 queues and 4 vectors taken during the FLR of function 1 while it is not
  // enabled. Refused, it sets CSTS.CFS in function 0 and function 1 keeps its 9 vectors, which
  // read their reset values. Applied, it leaves CFS clear and vectors 4 to 8 unowned.
  task fn_config_idle_flr(tb_host h1);
    longint unsigned t;
    bit [31:0] v;
    tb_axil_op op;
    tb_cmd c;
    int unsigned dones;
    longint unsigned t_cfg;
    clear_enable(h1, t);
    wait_rdy_low(h1, t, v);
    disarm_reset(1);
    h1.forget_all();
    host.rd(RegCsts, v);
    check(v == 32'h1, $sformatf("function 0 CSTS %08h before the idle FLR of function 1", v));
    dones = be.n_flr_done.exists(1) ? be.n_flr_done[1] : 0;
    h1.in_flr = 1;
    be.send_fn_message(tnv_pkg::BeFlrRequest, 1);
    while (!be.seq_start.exists(1)) @(posedge vif.clk);
    wait_cycles(4);
    be.outq.push_back(fn1_config(2, 4, 64));
    while (be.outq.size() != 0) @(posedge vif.clk);
    t_cfg = now();
    note($sformatf("idle FLR of function 1 taken at %0d, FN_CONFIG taken by %0d", be.seq_start[1], t_cfg));
    flr_finish(h1, dones);
    check(t_cfg < be.t_flr_done[1], $sformatf("FN_CONFIG taken by %0d, after FLR_DONE at %0d", t_cfg, be.t_flr_done[1]));
    host.rd(RegCsts, v);
    check(v == (FnConfigInIdleFlrRefused ? 32'h3 : 32'h1),
          $sformatf("function 0 CSTS %08h after an FN_CONFIG in function 1's idle FLR", v));
    if (FnConfigInIdleFlrRefused) check_reset_values(h1, "after the idle FLR");
    else begin
      h1.model.vec_count = 4;
      check_reset_values(h1, "after the idle FLR");
      for (int k = 4; k < 9; k++) begin
        access(1, 0, RegMsixTable + 16 * k + 12, 0, op);
        check(op.resp == tnv_pkg::AxiRespOkay && op.data == 0,
              $sformatf("function 1 vector %0d, past the 4 of the new FN_CONFIG, control reads %08h", k, op.data));
      end
      // the old ranges again
      be.outq.push_back(fn1_config(8, 9, 256));
      while (be.outq.size() != 0) @(posedge vif.clk);
      wait_cycles(20);
      h1.model.vec_count = 9;
    end
    disarm_reset(1);
    msix_control_fn(1, 1, 0);
    h1.enable(16, 16);
    h1.setup_msix(9);
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(h1, c);
    check(c.dw0 == 32'h0007_0007, $sformatf("function 1 Number of Queues %08h after the idle FLR, expected 0007_0007",
                                           c.dw0));
  endtask

  // Delete I/O SQ across a reset

  // A Delete I/O SQ waits for its SQ's Reads at the back end when a controller reset or FLR
  // begins. Neither the Delete nor the Reads may complete, on the old queues or on the new
  // admin CQ. After the new enable, and before any queue is created, Deletes of the old SQ and CQ
  // ids get Invalid Queue Identifier, as those queues no longer exist. The ids are then
  // created again, and a Delete of a busy SQ completes after its commands.
  task t_delete_sq_reset();
    tb_cmd sq1[$];
    tb_cmd c, del, gone;
    start();
    for (int round = 0; round < 2; round++) begin
      bit flr = round == 1;
      longint unsigned t0;
      io_queues(2, 16, 16);
      knobs.be_latency = 4000;
      knobs.be_jitter = 0;
      sq1.delete();
      for (int i = 0; i < 6; i++) begin
        c = tb_build::read(1, 7000 + 64 * round + 4 * i, 2);
        sq1.push_back(c);
        host.submit(c, 1, i == 5);
      end
      wait_cycles(1500);
      del = tb_build::delete_q(1, 1);
      host.submit(del, 0);
      t0 = now();
      while (!host.sqs[0].returned[del.slot] && now() - t0 < 20000) @(posedge vif.clk);
      wait_cycles(300);
      check(!del.done, $sformatf("round %0d: Delete I/O SQ done before its commands at the back end", round));
      reset_fn0(flr, sq1);
      check(!del.done, $sformatf("round %0d: the parked Delete I/O SQ completed across the %s", round, seq_name(flr)));
      foreach (sq1[i]) check(!sq1[i].done, $sformatf("round %0d: %s completed across the %s", round,
                                                     sq1[i].describe(), seq_name(flr)));
      knobs.be_latency = 200;
      knobs.be_jitter = 100;
      reenable_fn0(flr);

      // the old ids first, while nothing is created
      gone = tb_build::delete_q(1, 1);
      check(gone.exp_sct == tnv_pkg::SctCmdSpecific && gone.exp_sc == tnv_pkg::ScInvalidQueueId,
            $sformatf("round %0d: the model expects %0h/%02h for a Delete of an SQ that does not exist", round,
                      gone.exp_sct, gone.exp_sc));
      admin(gone);
      gone = tb_build::delete_q(0, 1);
      admin(gone);
      check(gone.status.sct == tnv_pkg::SctCmdSpecific && gone.status.sc == tnv_pkg::ScInvalidQueueId,
            $sformatf("round %0d: Delete I/O CQ of an old id ended %0h/%02h", round, gone.status.sct, gone.status.sc));
      // a stale completion of the old Delete would arrive here with a CID the host does not have open
      wait_cycles(3000);

      io_queues(2, 16, 16);
      knobs.host_ready_pct = 50;
      sq1.delete();
      for (int i = 0; i < 2; i++) begin
        c = tb_build::read(1, 7200 + 64 * round + 64 * i, 64);
        sq1.push_back(c);
        host.submit(c, 1);
      end
      t0 = now();
      while (!(host_w_by_cmd.exists(sq1[0].serial) && host_w_by_cmd.exists(sq1[1].serial)) && now() - t0 < 20000)
        @(posedge vif.clk);
      del = tb_build::delete_q(1, 1);
      admin(del);
      check(del.succeeded(), $sformatf("round %0d: Delete I/O SQ after the %s ended %0h/%02h", round, seq_name(flr),
                                       del.status.sct, del.status.sc));
      foreach (sq1[i]) check(sq1[i].done && sq1[i].t_cqe < del.t_cqe, $sformatf("round %0d: %s: no CQE before the Delete's",
                                                                              round, sq1[i].describe()));
      host.drop_sq(1);
      knobs.host_ready_pct = 90;
      create_sq(1, 16, 1, c);
      for (int i = 0; i < 8; i++) host.submit(tb_build::read(1, 7400 + 64 * round + i, 1), 1 + i % 2);
      host.wait_idle();
      if (round == 0) begin
        tb_cmd none[$];
        reset_fn0(0, none);
        reenable_fn0(0);
      end
    end
    finish_checks();
  endtask

  // Interrupt settings changed while messages are held

  function int unsigned scan_pass();
    return TbEnterprise ? 544 : 65;
  endfunction

  // The message of vector vec must follow within one scan pass of the setting's completion entry,
  // with a margin for the message path
  task expect_due(int vec, int unsigned sent, tb_cmd setting, string what);
    longint unsigned waited;
    wait_message(vec, sent, 5000, waited);
    note($sformatf("%s: vector %0d message %0d cycles after the setting's completion", what, vec,
                   host.msix_count.exists(vec) && msix_sent(vec) != sent ? now() - setting.t_cqe : -1));
    check(msix_sent(vec) == sent + 1 && now() <= setting.t_cqe + scan_pass() + 200,
          $sformatf("%s: vector %0d sent %0d messages, the last %0d cycles after the setting's entry, bound %0d", what, vec,
                    msix_sent(vec) - sent, now() - setting.t_cqe, scan_pass() + 200));
  endtask

  task set_feature_cmd(bit [7:0] fid, bit [31:0] cdw11, output tb_cmd c);
    c = tb_build::features(1, fid, cdw11);
    admin(c);
    check(c.succeeded(), $sformatf("Set Features %02h with %08h failed", fid, cdw11));
  endtask

  // CD, THR and TIME changed while entries are counted, and while the vector is masked with its
  // pending bit set or with entries counted below the threshold. The counted entries' message
  // falls due within one scan pass of the change, a masked vector only sets its pending bit, and
  // the unmask sends exactly one message. In the enterprise build function 1 then has vector 3
  // masked and pending and two entries counted on vector 4 when it is reset, and an FN_CONFIG
  // moves its vectors up by one global vector. Each new vector v reads the entry, mask and
  // pending bit of its old vector v + 1, the unmask of new vector 2 sends old vector 3's message,
  // and the counted entries never send one.
  task t_msix_change_pending();
    tb_cmd c, s;
    int unsigned sent;
    bit pending;
    start();
    create_cq(1, 32, 5, 1, c);
    create_sq(1, 32, 1, c);
    create_cq(2, 32, 6, 1, c);
    create_sq(2, 32, 2, c);
    set_feature(8'h08, 32'h0000_FF07);
    wait_cycles(2 * scan_pass());

    // CD set with three entries counted, then a message per entry
    sent = msix_sent(5);
    run_reads(1, 3, 100);
    wait_cycles(300);
    expect_sent(5, sent, 0, "3 entries below THR 7");
    set_feature_cmd(8'h09, 32'h0001_0005, s);
    expect_due(5, sent, s, "CD set with 3 entries counted");
    coal_settle(5);
    sent = msix_sent(5);
    run_reads(1, 2, 110);
    wait_cycles(300);
    expect_sent(5, sent, 2, "2 entries with CD set");

    // THR and TIME set to 0 with two entries counted
    set_feature(8'h09, 32'h0000_0005);
    sent = msix_sent(5);
    run_reads(1, 2, 120);
    wait_cycles(300);
    expect_sent(5, sent, 0, "2 entries with CD clear again");
    set_feature_cmd(8'h08, 32'h0000_0000, s);
    expect_due(5, sent, s, "THR and TIME 0 with 2 entries counted");
    coal_settle(5);
    sent = msix_sent(5);
    run_reads(1, 2, 130);
    wait_cycles(300);
    expect_sent(5, sent, 2, "2 entries with THR and TIME 0");

    // masked with its pending bit set, then CD and THR changed, then unmasked
    set_feature(8'h08, 32'h0000_FF03);
    host.wr(RegMsixTable + 16 * 6 + 12, 32'h1);
    host.msix_masked[6] = 1;
    sent = msix_sent(6);
    run_reads(2, 4, 140);
    wait_cycles(2 * scan_pass());
    read_pba_bit(6, pending);
    check(pending && msix_sent(6) == sent, $sformatf("4 entries with THR 3 on masked vector 6: pending %0d, %0d messages",
                                                     pending, msix_sent(6) - sent));
    set_feature(8'h09, 32'h0001_0006);
    set_feature(8'h08, 32'h0000_0000);
    wait_cycles(2 * scan_pass());
    read_pba_bit(6, pending);
    check(pending && msix_sent(6) == sent, $sformatf("CD and THR changed on masked vector 6: pending %0d, %0d messages",
                                                     pending, msix_sent(6) - sent));
    host.msix_masked[6] = 0;
    host.vec_pending[6] = 1;
    host.wr(RegMsixTable + 16 * 6 + 12, 32'h0);
    wait_cycles(300);
    read_pba_bit(6, pending);
    check(!pending && msix_sent(6) == sent + 1, $sformatf("unmask of vector 6: pending %0d, %0d messages, expected 1",
                                                          pending, msix_sent(6) - sent));
    host.masked_entries.delete();

    // masked with two entries counted below THR 3, then CD set
    set_feature(8'h09, 32'h0000_0006);
    set_feature(8'h08, 32'h0000_FF03);
    wait_cycles(2 * scan_pass());
    host.wr(RegMsixTable + 16 * 6 + 12, 32'h1);
    host.msix_masked[6] = 1;
    sent = msix_sent(6);
    run_reads(2, 2, 150);
    wait_cycles(2 * scan_pass());
    read_pba_bit(6, pending);
    check(!pending, "2 entries below THR 3 on masked vector 6 set its pending bit");
    set_feature(8'h09, 32'h0001_0006);
    wait_cycles(scan_pass() + 200);
    read_pba_bit(6, pending);
    check(pending && msix_sent(6) == sent, $sformatf("CD set on masked vector 6 with 2 entries counted: pending %0d, %0d messages",
                                                     pending, msix_sent(6) - sent));
    host.msix_masked[6] = 0;
    host.vec_pending[6] = 1;
    host.wr(RegMsixTable + 16 * 6 + 12, 32'h0);
    wait_cycles(300);
    read_pba_bit(6, pending);
    check(!pending && msix_sent(6) == sent + 1, $sformatf("unmask of vector 6: pending %0d, %0d messages, expected 1",
                                                          pending, msix_sent(6) - sent));
    host.masked_entries.delete();
    set_feature(8'h08, 32'h0000_0000);
    set_feature(8'h09, 32'h0000_0006);
    if (TbEnterprise) fn_config_pending();
    run_reads(1, 4, 160);
    run_reads(2, 4, 170);
    finish_checks();
  endtask

  // Function 1's vectors moved up by one global vector while vector 3 is pending and vector 4
  // holds counted entries
  task fn_config_pending();
    tb_host h1;
    tb_cmd c;
    tb_cmd sent1[$];
    tnv_pkg::tnv_be_rsp_t r = '0;
    longint unsigned old_addr[int];
    bit [31:0] old_data[int];
    longint unsigned t;
    bit [31:0] v;
    bit pending;
    int unsigned count3, count4;
    start_fn1(h1);
    fn1_pending_on(h1);
    fn_pair(h1, 4, 16, 4);
    c = tb_build::features(1, 8'h08, 32'h0000_FF07);
    fn_admin(h1, c);
    wait_cycles(2 * scan_pass());
    count4 = h1.msix_count.exists(4) ? h1.msix_count[4] : 0;
    for (int i = 0; i < 2; i++) begin
      tb_cmd x = fn1_cmd(3100 + i);
      sent1.push_back(x);
      h1.submit(x, 4);
    end
    h1.wait_idle();
    wait_cycles(300);
    check((h1.msix_count.exists(4) ? h1.msix_count[4] : 0) == count4, "function 1: 2 entries below THR 7 sent a message");
    h1.vec_pending.delete();
    foreach (h1.msix_addr[k]) begin
      old_addr[k] = h1.msix_addr[k];
      old_data[k] = h1.msix_data[k];
    end
    clear_enable(h1, t);
    wait_rdy_low(h1, t, v);
    disarm_reset(1);
    h1.forget_all();

    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 1;
    r.payload.fn_cfg.io_q_base = 64;
    r.payload.fn_cfg.io_q_count = 8;
    r.payload.fn_cfg.vec_base = 66;
    r.payload.fn_cfg.vec_count = 8;
    r.payload.fn_cfg.tag_quota = 256;
    r.payload.fn_cfg.valid = 1;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
    h1.model.vec_count = 8;
    for (int k = 0; k < 8; k++) begin
      bit [31:0] lo, hi, data, control;
      bit masked = k + 1 == 3 || k + 1 == 5;
      h1.rd(RegMsixTable + 16 * k, lo);
      h1.rd(RegMsixTable + 16 * k + 4, hi);
      h1.rd(RegMsixTable + 16 * k + 8, data);
      h1.rd(RegMsixTable + 16 * k + 12, control);
      fn_pba_bit(h1, k, pending);
      check(lo == {old_addr[k + 1][31:2], 2'b00} && hi == old_addr[k + 1][63:32] && data == old_data[k + 1] &&
            control == 32'(masked) && pending == masked,
            $sformatf("function 1 vector %0d after the move: %08h_%08h data %08h control %08h pending %0d, expected old vector %0d",
                      k, hi, lo, data, control, pending, k + 1));
    end
    h1.rd(RegMsixTable + 16 * 8 + 12, v);
    check(v == 0, $sformatf("function 1 vector 8, no longer its own, control reads %08h", v));

    // old vector 3 is new vector 2: its message goes to old vector 3's address
    h1.enable(16, 16);
    h1.vec_pending[3] = 1;
    count3 = h1.msix_count.exists(3) ? h1.msix_count[3] : 0;
    h1.wr(RegMsixTable + 16 * 2 + 12, 32'h0);
    wait_cycles(300);
    fn_pba_bit(h1, 2, pending);
    check(!pending && (h1.msix_count.exists(3) ? h1.msix_count[3] : 0) == count3 + 1,
          $sformatf("function 1 unmask of new vector 2: pending %0d, %0d messages of old vector 3", pending,
                    (h1.msix_count.exists(3) ? h1.msix_count[3] : 0) - count3));
    // the entries counted on old vector 4 when the reset began were dropped
    check((h1.msix_count.exists(4) ? h1.msix_count[4] : 0) == count4,
          $sformatf("function 1: %0d messages of old vector 4 after its counted entries met the reset",
                    (h1.msix_count.exists(4) ? h1.msix_count[4] : 0) - count4));
    h1.vec_pending.delete();
    h1.msix_masked.delete();
    h1.masked_entries.delete();
    // new vector 4 is old vector 5, masked and pending, and setup_msix unmasks it after writing its new address
    h1.vec_pending[4] = 1;
    count4 = h1.msix_count.exists(4) ? h1.msix_count[4] : 0;
    h1.setup_msix(8);
    wait_cycles(300);
    fn_pba_bit(h1, 4, pending);
    check(!pending && (h1.msix_count.exists(4) ? h1.msix_count[4] : 0) == count4 + 1,
          $sformatf("function 1 unmask of new vector 4 (old 5): pending %0d, %0d messages", pending,
                    (h1.msix_count.exists(4) ? h1.msix_count[4] : 0) - count4));
    fn_queues(h1, 2, 16);
    sent1.delete();
    fn1_traffic(h1, 8, 2, sent1);
    h1.wait_idle();
    wait_cycles(300);
    h1.check_interrupts();
  endtask

  // Queue protocol rules at the ports

  // The read latency of the next host read, set once the AR before it has been taken
  task latency_after_fetch(int sqid, int unsigned count_before, int unsigned latency);
    longint unsigned t0 = now();
    while (now() - t0 < 20000) begin
      int unsigned n = 0;
      foreach (host.fetches[i]) if (host.fetches[i].sqid == sqid) n++;
      if (n > count_before) break;
      @(posedge vif.clk);
    end
    knobs.host_latency = latency;
  endtask

  function int unsigned fetches_of(int sqid);
    int unsigned n = 0;
    foreach (host.fetches[i]) if (host.fetches[i].sqid == sqid) n++;
    return n;
  endfunction

  // A fused Compare ends a fetch read on a CQ with credit for that read only, so it is dropped
  // and its slot rewound, and its Write needs a later read. A beat of the same read three slots
  // earlier fails. The read's beats come one cycle in five at random, and the one-SQE read of the
  // failed slot returns after a latency swept one cycle a round from 0 to 31, which puts its
  // return before, on and after the Compare's beat and the rewind. The rewound pair must then be
  // read whole, no read of the Compare's slot may follow a read past it, the failed slot is read
  // exactly twice, and every command completes once with success.
  task t_rewind_refetch_race();
    tb_cmd cmp, wr, c;
    tb_cmd all[$];
    longint unsigned t;
    start();
    create_cq(1, 9, 1, 1, c);
    create_sq(1, 32, 1, c);
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.be_latency = 40;
    knobs.be_jitter = 0;
    host.record_fetches = 1;
    for (int round = 0; round < 32; round++) begin
      tb_sq_state s = host.sqs[1];
      int unsigned base = s.tail;
      int unsigned cslot = base + 7;
      int unsigned bad = base + 3;
      int unsigned bad_reads = 0;
      int past = -1, late = -1, pair_read = 0;
      string reads = "";
      knobs.host_latency = 600;
      all.delete();
      host.fetches.delete();
      host.cqs[1].stalled = 1;
      for (int i = 0; i < 7; i++) begin
        c = tb_build::read(1, 6000 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      fused_pair(1, 6100 + 16 * round, 2, 1, cmp, wr);
      host.place(cmp, 1);
      host.place(wr, 1);
      for (int i = 0; i < 7; i++) begin
        c = tb_build::read(1, 6008 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      add_beat_error(s.base + 64 * bad, s.base + 64 * bad + 64, 1, tnv_pkg::AxiRespSlverr);
      knobs.host_rvalid_pct = 20;
      host.ring(1, t);
      latency_after_fetch(1, 0, round);
      wait_cycles(1500);
      knobs.host_rvalid_pct = 100;
      host.release_cq(1);
      host.wait_idle();
      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair ended %0h/%02h and %0h/%02h", round,
                                                         cmp.status.sct, cmp.status.sc, wr.status.sct, wr.status.sc));
      foreach (all[i]) check(all[i].succeeded(), $sformatf("round %0d: %s status %0h/%02h", round, all[i].describe(),
                                                           all[i].status.sct, all[i].status.sc));
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid != 1) continue;
        reads = {reads, $sformatf(" %0d+%0d@%0d", f.slot, f.count, f.t)};
        if (f.slot <= bad && bad < f.slot + f.count) bad_reads++;
        if (past < 0 && f.slot > cslot && f.slot < base + 16) past = i;
        if (past >= 0 && i > past && f.slot == cslot && late < 0) late = i;
        // the read after the rewind holds the Compare and its Write, in one read or two pieces
        if (i > 0 && f.slot == cslot) begin
          int unsigned whole = f.count;
          if (i + 1 < host.fetches.size() && host.fetches[i + 1].slot == cslot + 1 && host.fetches[i + 1].t == f.t + 1)
            whole += host.fetches[i + 1].count;
          if (whole >= 2) pair_read++;
          else fail($sformatf("round %0d: read of the rewound Compare's slot %0d at %0d takes %0d SQE", round, cslot, f.t,
                              whole));
        end
      end
      note($sformatf("round %0d: slot %0d read again with latency %0d, reads (slot+count@cycle):%s", round, bad, round,
                     reads));
      check(bad_reads == 2, $sformatf("round %0d: slot %0d read %0d times, expected twice", round, bad, bad_reads));
      check(pair_read != 0, $sformatf("round %0d: the Compare was never read again with its Write", round));
      check(late < 0, $sformatf("round %0d: SQ 1 read from slot %0d, then the Compare's slot %0d again", round,
                                past >= 0 ? host.fetches[past].slot : 0, cslot));
      err_rules.delete();
    end
    host.record_fetches = 0;
    knobs.host_latency = 400;
    finish_checks();
  endtask

  // A fused Compare ends a fetch read of SQ 1 because the CQ has credit for that read only, and
  // the host gives one entry back at a time swept one cycle a round around the return of the
  // Compare's beat. The read of the Write's block then either misses the Compare, which is
  // rewound and read again with its Write, or is already in flight, in which case the rewind
  // finds the head moved and the Compare must pair with the first SQE of that read. The Write's
  // read returns at once. After the first 48 rounds the sweep narrows to 11 cycles around the
  // point where the rewind fails, repeated with the back end taking 2 to 16 cycles, so that the
  // completions of the first read, and doorbells of SQs 2 to 4 that repeat their tails, meet the
  // rewind at the queue context and delay its result. The last 44 rounds sweep the same 11
  // cycles with one of slots 3 to 6 failing once, so that its second read goes out on the
  // channel that carries the rewind's notice and returns while the rewind is out. Every command
  // must complete once with success.
  bit rewind_load;

  // Doorbells that repeat each SQ's tail reach the queue context without a fetch
  task rewind_background();
    while (rewind_load) begin
      for (int q = 2; q <= 4; q++) host.wr(tb_host::sq_doorbell(q), host.sqs[q].tail);
      @(posedge vif.clk);
    end
  endtask

  task t_rewind_partner_race();
    tb_cmd cmp, wr, c, primer;
    tb_cmd all[$];
    longint unsigned t;
    int unsigned joined = 0, rewound = 0;
    int unsigned slow = 120;
    start();
    create_cq(1, 9, 1, 1, c);
    create_sq(1, 32, 1, c);
    create_cq(2, 64, 2, 1, c);
    for (int q = 2; q <= 4; q++) create_sq(q, 32, 2, c);
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.host_rvalid_pct = 100;
    knobs.axil_gap_max = 0;
    knobs.be_latency = 20;
    knobs.be_jitter = 0;
    host.record_fetches = 1;
    for (int round = 0; round < 180; round++) begin
      tb_sq_state s = host.sqs[1];
      int unsigned base = s.tail;
      int unsigned cslot = base + 7;
      int first = -1, reads_of_cmp = 0;
      bit load = round >= 48 && round < 136;
      bit refetch = round >= 136;
      int offset = load ? -10 + (round - 48) % 11 : refetch ? -10 + (round - 136) % 11 : -16 + round;
      int unsigned be_wait = load ? 2 + 2 * ((round - 48) / 11) : 20;
      longint unsigned t_first;
      string reads = "";
      if (!knobs.kept(round)) continue;
      check(base % 16 == 0, $sformatf("round %0d: SQ 1 tail %0d not at the start of a round", round, base));
      all.delete();
      host.fetches.delete();
      knobs.host_latency = slow;

      // one entry held at the host leaves credit for slots 1 to 7
      host.cqs[1].stalled = 1;
      primer = tb_build::read(1, 7000 + 16 * round, 1);
      all.push_back(primer);
      host.submit(primer, 1);
      wait_cycles(3 * slow + 200);

      for (int i = 1; i < 7; i++) begin
        c = tb_build::read(1, 7000 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      fused_pair(1, 7100 + 16 * round, 2, 1, cmp, wr);
      host.place(cmp, 1);
      host.place(wr, 1);
      for (int i = 9; i < 16; i++) begin
        c = tb_build::read(1, 7000 + 16 * round + i, 1);
        all.push_back(c);
        host.place(c, 1);
      end
      if (refetch) add_beat_error(s.base + 64 * (cslot - 1 - (round - 136) / 11),
                                  s.base + 64 * (cslot - (round - 136) / 11), 1, tnv_pkg::AxiRespSlverr);
      knobs.be_latency = be_wait;
      host.ring(1, t);

      // the read up to the Compare, then fast reads
      t = now();
      while (first < 0 && now() - t < 20000) begin
        @(posedge vif.clk);
        foreach (host.fetches[i]) if (host.fetches[i].sqid == 1 && host.fetches[i].slot == base + 1) first = i;
      end
      check(first >= 0, $sformatf("round %0d: no read of slot %0d", round, base + 1));
      t_first = first >= 0 ? host.fetches[first].t : now();
      knobs.host_latency = 0;
      if (load) begin
        rewind_load = 1;
        fork
          rewind_background();
        join_none
      end
      while (longint'(now()) < longint'(t_first) + longint'(slow) + 7 + offset) @(posedge vif.clk);
      host.release_cq(1);
      wait_cycles(100);
      rewind_load = 0;
      host.wait_idle();
      knobs.be_latency = 20;
      err_rules.delete();

      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair ended %0h/%02h and %0h/%02h", round,
                                                         cmp.status.sct, cmp.status.sc, wr.status.sct, wr.status.sc));
      foreach (all[i]) check(all[i].succeeded(), $sformatf("round %0d: %s status %0h/%02h", round, all[i].describe(),
                                                           all[i].status.sct, all[i].status.sc));
      foreach (host.fetches[i]) begin
        tb_fetch_rec f = host.fetches[i];
        if (f.sqid != 1) continue;
        if (f.slot <= cslot && cslot < f.slot + f.count) reads_of_cmp++;
        reads = {reads, $sformatf(" %0d+%0d@%0d", f.slot - base, f.count, longint'(f.t) - longint'(t_first))};
      end
      if (reads_of_cmp == 1) joined++;
      else rewound++;
      check(reads_of_cmp <= 2, $sformatf("round %0d: the Compare's slot read %0d times", round, reads_of_cmp));
      note($sformatf("round %0d: one entry given back %0d cycles after the read of slot 1%s, reads (slot+count@cycle):%s",
                     round, int'(slow) + 7 + offset,
                     load ? $sformatf(" beside doorbells, back end %0d cycles", be_wait) :
                     refetch ? $sformatf(", slot %0d failing once", 6 - (round - 136) / 11) : "", reads));
    end
    note($sformatf("%0d rounds paired the Compare with a read already in flight, %0d rewound it", joined, rewound));
    check(joined != 0 && rewound != 0, "the sweep never crossed from a rewound Compare to one paired with a later read");
    host.record_fetches = 0;
    knobs.host_latency = 400;
    knobs.be_latency = 200;
    finish_checks();
  endtask

  // Fused pairs split by a shutdown or a deletion

  // A fused pair whose one half is taken while the other is read again after one failed beat, or
  // whose Compare ends one fetch read and whose Write sits in a later read that fails once. Once
  // the second read of the failed slot is out at the host (1,500 cycles), either a shutdown starts
  // (CC.SHN 01b) or the SQ is deleted, with the Delete's SQE read in 100 cycles. A shutdown lets
  // both fetched halves run, so the pair succeeds before SHUTDOWN, and a command rung after the
  // SHN write is never fetched. A deletion completes each half once with success or Command
  // Aborted due to SQ Deletion, the same for both, and the Delete completes after them.
  task t_fused_split_stop(bit by_delete);
    tb_cmd cmp, wr, c, del, late;
    tb_cmd cut[$];
    tb_cmd none[$];
    longint unsigned t0, t, t_stop;
    bit [31:0] v, cc;
    start();
    io_queues(1, 32, 32);
    knobs.host_jitter = 0;
    knobs.be_jitter = 0;
    host.record_fetches = 1;
    for (int round = 0; round < 6; round++) begin
      tb_sq_state s = host.sqs[1];
      int kind = round % 3;
      int waiting;
      int reread = -1;
      string what = kind == 0 ? "Compare taken, Write read again" : kind == 1 ? "Write taken, Compare read again" :
                                "Compare ending a fetch, Write in a later failing read";
      knobs.host_latency = 400;
      host.fetches.delete();
      cut.delete();
      fused_pair(1, 9000 + 8 * round, 2, 1, cmp, wr);
      if (by_delete) begin
        cmp.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        wr.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      end
      if (kind < 2) begin
        host.place(cmp, 1);
        host.place(wr, 1);
        waiting = kind == 0 ? wr.slot : cmp.slot;
        add_beat_error(s.base + 64 * waiting, s.base + 64 * waiting + 64, 1, tnv_pkg::AxiRespSlverr);
        host.ring(1, t);
      end else begin
        // seven reads and the Compare fill one block, the Write opens the next
        while (s.tail % 8 != 0) begin
          c = tb_build::read(1, 9200 + 8 * round + s.tail % 8, 1);
          host.submit(c, 1);
          host.wait_cmd(c, 20000);
        end
        for (int i = 0; i < 7; i++) begin
          c = tb_build::read(1, 9100 + 8 * round + i, 1);
          cut.push_back(c);
          host.place(c, 1);
        end
        host.place(cmp, 1);
        host.ring(1, t);
        wait_cycles(20);
        host.place(wr, 1);
        waiting = wr.slot;
        add_beat_error(s.base + 64 * waiting, s.base + 64 * waiting + 64, 1, tnv_pkg::AxiRespSlverr);
        host.ring(1, t);
      end
      // the second read of the failed slot, slow
      t0 = now();
      while (reread < 0 && now() - t0 < 20000) begin
        @(posedge vif.clk);
        foreach (host.fetches[i]) begin
          tb_fetch_rec f = host.fetches[i];
          if (f.sqid == 1 && f.slot <= waiting && waiting < f.slot + f.count) reread = 0;
        end
      end
      knobs.host_latency = 1500;
      reread = -1;
      foreach (cut[i]) host.wait_cmd(cut[i], 20000);
      t0 = now();
      while (s.error_returns[waiting] == 0 && now() - t0 < 20000) @(posedge vif.clk);
      check(s.error_returns[waiting] != 0, $sformatf("round %0d: the failing SQE read never returned", round));
      t0 = now();
      while (reread < 0 && now() - t0 < 20000) begin
        int n = 0;
        @(posedge vif.clk);
        foreach (host.fetches[i]) begin
          tb_fetch_rec f = host.fetches[i];
          if (f.sqid == 1 && f.slot <= waiting && waiting < f.slot + f.count) n++;
        end
        if (n >= 2) reread = n;
      end
      check(reread >= 0, $sformatf("round %0d: slot %0d was not read again", round, waiting));
      knobs.host_latency = 100;
      wait_cycles(100);
      check(!cmp.done && !wr.done, $sformatf("round %0d: a half of the split pair completed before the %s", round,
                                             by_delete ? "Delete" : "SHN write"));
      note($sformatf("round %0d: %s with %s, slot %0d read again", round, by_delete ? "Delete I/O SQ" : "shutdown", what,
                     waiting));

      if (!by_delete) begin
        host.rd(RegCc, cc);
        host.reg_write(RegCc, cc | 32'h4000, t_stop);
        host.fetches.delete();
        late = tb_build::read(1, 9300 + round, 1);
        host.submit(late, 1);
        t0 = now();
        while (!(be.t_shutdown.exists(0) && be.t_shutdown[0] > t_stop) && now() - t0 < 20000) @(posedge vif.clk);
        check(be.t_shutdown.exists(0) && be.t_shutdown[0] > t_stop,
              $sformatf("round %0d: SHUTDOWN not sent within 20000 cycles of the SHN write", round));
        check(cmp.done && wr.done && cmp.succeeded() && wr.succeeded(),
              $sformatf("round %0d: fused pair ended %0d:%0h/%02h and %0d:%0h/%02h across the shutdown", round,
                        cmp.done, cmp.status.sct, cmp.status.sc, wr.done, wr.status.sct, wr.status.sc));
        if (be.t_shutdown.exists(0) && be.t_shutdown[0] > t_stop)
          check(cmp.t_cqe < be.t_shutdown[0] && wr.t_cqe < be.t_shutdown[0],
                $sformatf("round %0d: the pair's entries at %0d and %0d, SHUTDOWN at %0d", round, cmp.t_cqe, wr.t_cqe,
                          be.t_shutdown[0]));
        t0 = now();
        do host.rd(RegCsts, v); while (v[3:2] != 2'b10 && now() - t0 < 20000);
        check(v[3:0] == 4'b1001, $sformatf("round %0d: CSTS %08h after the shutdown, expected SHST 10b and RDY", round, v));
        foreach (host.fetches[i])
          check(host.fetches[i].t <= t_stop + StopLagWrite,
                $sformatf("round %0d: SQ %0d slot %0d read %0d cycles after the SHN write", round, host.fetches[i].sqid,
                          host.fetches[i].slot, host.fetches[i].t - t_stop));
        check(!late.done, $sformatf("round %0d: %s rung during the shutdown and completed", round, late.describe()));
        reset_fn0(0, none);
        err_rules.delete();
        reenable_fn0(0);
        io_queues(1, 32, 32);
      end else begin
        del = tb_build::delete_q(1, 1);
        host.submit(del, 0);
        host.wait_cmd(del, 20000);
        check(del.done && del.succeeded(), $sformatf("round %0d: Delete I/O SQ did not succeed", round));
        check(cmp.done && wr.done, $sformatf("round %0d: a half of the split pair had no entry after the Delete's",
                                             round));
        check(cmp.done && wr.done && cmp.status == wr.status,
              $sformatf("round %0d: the pair's halves ended %0h/%02h and %0h/%02h", round, cmp.status.sct,
                        cmp.status.sc, wr.status.sct, wr.status.sc));
        check(cmp.t_cqe < del.t_cqe && wr.t_cqe < del.t_cqe,
              $sformatf("round %0d: the pair's entries at %0d and %0d, the Delete's at %0d", round, cmp.t_cqe,
                        wr.t_cqe, del.t_cqe));
        note($sformatf("round %0d: pair ended %0h/%02h", round, cmp.status.sct, cmp.status.sc));
        knobs.host_latency = 400;
        wait_cycles(2000);
        host.drop_sq(1);
        err_rules.delete();
        create_sq(1, 32, 1, c);
      end

      // the pair's LBAs again, with a fused pair that must succeed
      knobs.host_latency = 400;
      fused_pair(1, 9000 + 8 * round, 2, 1, cmp, wr);
      submit_pair(cmp, wr, 1);
      host.wait_idle();
      check(cmp.succeeded() && wr.succeeded(), $sformatf("round %0d: fused pair after the %s ended %0h/%02h and %0h/%02h",
                                                         round, by_delete ? "Delete" : "shutdown", cmp.status.sct,
                                                         cmp.status.sc, wr.status.sct, wr.status.sc));
    end
    host.record_fetches = 0;
    for (int i = 0; i < 40; i++) host.submit(tb_build::read(1, 9400 + i, 1), 1, i % 8 == 7);
    finish_checks();
  endtask

  // Compare beside a Read with a PRP list

  // A Compare of 8 to 24 KiB on SQ 1 and a 128 KiB Read, whose PRP list is read from the host, on
  // SQ 2 or right behind the Compare on SQ 1. The Read is rung 0 to 28 cycles after the Compare,
  // and host reads come back after 300 cycles with up to 200 more, reordered, and with read data
  // valid one cycle in two, so that the Compare's host data can be read while the Read waits for
  // its list beat behind them. A round counts as reaching that order when the Read's first list
  // read is issued after the Compare's first data read and before its last data beat, and at
  // least 6 rounds must. One Compare in four is given altered data. Every command must complete
  // with its status and the Read's data must match the model.
  task t_compare_beside_list_read();
    tb_cmd cmp, rd;
    tb_cmd all[$];
    int unsigned block;
    int unsigned reached = 0;
    longint unsigned t;
    start();
    io_queues(2, 32, 32);
    block = model.ns[1].block;
    knobs.host_latency = 300;
    knobs.host_jitter = 200;
    knobs.host_reorder = 1;
    knobs.host_rvalid_pct = 50;
    knobs.be_latency = 20;
    knobs.be_jitter = 0;
    host.record_reads = 1;
    for (int round = 0; round < 24; round++) begin
      int unsigned cmp_nlb = (8192 + 8192 * (round % 3)) / block;
      bit same_sq = round % 2 == 1;
      all.delete();
      cmp = tb_build::compare(1, 20000 + 64 * round, cmp_nlb, round % 4 == 3);
      rd = tb_build::read(1, 40000 + 256 * round, 131072 / block);
      check(rd.list_pages.size() != 0, $sformatf("round %0d: the Read of %0d bytes has no PRP list", round, rd.nbytes));
      all.push_back(cmp);
      all.push_back(rd);
      if (same_sq) begin
        host.place(cmp, 1);
        host.place(rd, 1);
        host.ring(1, t);
      end else begin
        host.submit(cmp, 1);
        wait_cycles(4 * (round / 2 % 8));
        host.submit(rd, 2);
      end
      host.wait_idle();
      foreach (all[i])
        check(all[i].done && all[i].status_ok(), $sformatf("round %0d: %s ended %0h/%02h", round, all[i].describe(),
                                                            all[i].status.sct, all[i].status.sc));
      begin
        bit behind = host.list_ar_t.exists(rd.serial) && host.data_ar_t.exists(cmp.serial) &&
                     host.data_beat_t.exists(cmp.serial) && host.list_ar_t[rd.serial][0] > host.data_ar_t[cmp.serial][0] &&
                     host.list_ar_t[rd.serial][0] < host.data_beat_t[cmp.serial];
        if (behind) reached++;
        note($sformatf("round %0d: Compare of %0d bytes%s, Read %s, Compare %0h/%02h%s", round, cmp.nbytes,
                       round % 4 == 3 ? " with altered data" : "", same_sq ? "behind it on SQ 1" :
                       $sformatf("on SQ 2 after %0d cycles", 4 * (round / 2 % 8)), cmp.status.sct, cmp.status.sc,
                       behind ? ", list read among the Compare's data reads" : ""));
      end
    end
    note($sformatf("%0d of 24 rounds read the Read's PRP list among the Compare's data reads", reached));
    check(reached >= 6, $sformatf("only %0d rounds read the Read's PRP list among the Compare's data reads", reached));
    host.record_reads = 0;
    knobs.host_latency = 400;
    knobs.host_rvalid_pct = 100;
    knobs.be_latency = 200;
    finish_checks();
  endtask

  // The Delete I/O SQ of an SQ is fetched just ahead of the SQ's one fetch read of 8 Reads, both
  // slow (1,200 cycles), so the Delete is ahead of those SQEs in fetch order. The third SQE fails
  // once and is read again after a latency swept from 40 to 720 cycles, 40 more each round.
  // Commands that the block completes itself (Command Aborted due to SQ Deletion without reaching
  // the back end) must have their entries wait for the consumed head: each carries an SQHD past
  // its own slot, so those of the slots past the failed one wait for its second read. The Delete
  // completes after the SQ's last entry.
  task t_delete_consume_race();
    tb_cmd c, del;
    tb_cmd sq1[$];
    int unsigned own = 0, held = 0;
    start();
    create_cq(1, 64, 1, 1, c);
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.be_latency = 1500;
    knobs.be_jitter = 0;
    host.record_fetches = 1;
    for (int round = 0; round < 18; round++) begin
      tb_sq_state s;
      longint unsigned t, t_round, t_fetch, t_del_ret;
      int unsigned admin_reads;
      int unsigned reread = 40 + 40 * round;
      knobs.host_latency = 400;
      create_sq(1, 16, 1, c);
      s = host.sqs[1];
      t_round = now();
      sq1.delete();
      host.fetches.delete();
      for (int i = 0; i < 8; i++) begin
        c = tb_build::read(1, 11000 + 32 * round + 2 * i, 2);
        c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
        sq1.push_back(c);
        host.place(c, 1);
      end
      add_beat_error(s.base + 64 * 2, s.base + 64 * 3, 1, tnv_pkg::AxiRespSlverr);
      del = tb_build::delete_q(1, 1);
      host.place(del, 0);
      admin_reads = fetches_of(0);
      knobs.host_latency = 1200;
      host.ring(0, t);
      latency_after_fetch(0, admin_reads, 1200);
      host.ring(1, t);
      latency_after_fetch(1, 0, reread);
      t_fetch = host.fetches[host.fetches.size() - 1].t;
      while (!host.sqs[0].returned[del.slot]) @(posedge vif.clk);
      t_del_ret = now();
      host.wait_cmd(del, 100000);
      check(del.done && del.succeeded(), $sformatf("round %0d: Delete I/O SQ did not succeed", round));
      foreach (sq1[i]) begin
        tb_cmd x = sq1[i];
        bit at_be = be.hist.exists(x.sqe.cid) && be.hist[x.sqe.cid].t_command > t_round;
        check(x.done && x.t_cqe < del.t_cqe, $sformatf("round %0d: %s: no entry before the Delete's", round, x.describe()));
        if (x.done && !at_be) begin
          own++;
          check(x.cqe_slot_consumed, $sformatf("round %0d: %s: status %0h/%02h written with SQHD %0d, short of its slot",
                                               round, x.describe(), x.status.sct, x.status.sc, x.cqe_sqhd));
          if (x.slot > 2) held++;
        end
      end
      begin
        string seen = "";
        foreach (sq1[i]) begin
          tb_cmd x = sq1[i];
          bit at_be = be.hist.exists(x.sqe.cid) && be.hist[x.sqe.cid].t_command > t_round;
          seen = {seen, $sformatf(" %0d:%0h/%02h@%0d%s", x.slot, x.status.sct, x.status.sc,
                                  longint'(x.t_cqe) - longint'(t_fetch), at_be ? "(back end)" : "")};
        end
        note($sformatf("round %0d: slot 2 read again after %0d cycles, Delete's SQE back %0d cycles after the SQ's read was taken, entries (slot:status@cycle):%s",
                       round, reread, longint'(t_del_ret) - longint'(t_fetch), seen));
      end
      host.drop_sq(1);
      err_rules.delete();
    end
    note($sformatf("%0d entries completed by the block, %0d of them behind the failed slot", own, held));
    check(held >= 10, $sformatf("only %0d entries of slots behind the failed one were completed by the block", held));
    host.record_fetches = 0;
    knobs.host_latency = 400;
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    create_sq(1, 16, 1, c);
    for (int i = 0; i < 10; i++) host.submit(tb_build::read(1, 11900 + i, 1), 1);
    finish_checks();
  endtask

  function int unsigned own_completions(tb_cmd cmds[$], longint unsigned t_round);
    int unsigned n = 0;
    foreach (cmds[i])
      if (cmds[i].done && !(be.hist.exists(cmds[i].sqe.cid) && be.hist[cmds[i].sqe.cid].t_command > t_round)) n++;
    return n;
  endfunction

  // A Flush, the only command of its SQ, completes at once at the back end (DONE one cycle after
  // COMMAND), and a Delete I/O SQ of that SQ is rung from 8 cycles before to 23 cycles after the
  // SQ's doorbell, one cycle more each round, with SQE reads returning after 4 cycles and SQ 2
  // kept busy beside it. The SQ is created again as soon as the Delete completes. A Flush that
  // was fetched must complete before the Delete, with success or Command Aborted due to SQ
  // Deletion and an SQHD past its slot, and the new SQ's first entries must carry SQHDs of its
  // own slots only, which a CONSUME of the old SQ applied late would break.
  bit consume_flood;

  task t_delete_last_before_consume();
    tb_cmd c, del, fl;
    tb_cmd fresh[$];
    int unsigned fetched = 0;
    start();
    create_cq(1, 16, 1, 1, c);
    create_sq(1, 16, 1, c);
    create_cq(2, 64, 2, 1, c);
    create_sq(2, 64, 2, c);
    knobs.host_latency = 4;
    knobs.host_jitter = 0;
    knobs.host_ready_pct = 100;
    knobs.be_latency = 1;
    knobs.be_jitter = 0;
    knobs.be_ready_pct = 100;
    knobs.axil_gap_max = 0;
    consume_flood = 1;
    fork
      while (consume_flood) begin
        tb_cmd r = tb_build::read(1, 12500 + $urandom_range(0, 63), 1);
        host.submit(r, 2);
        if (host.outstanding.size() > 40) host.wait_cmd(r, 20000);
      end
    join_none
    for (int round = 0; round < 32; round++) begin
      int offset = round - 8;
      longint unsigned t;
      tb_sq_state s = host.sqs[1];
      fl = tb_build::flush(1);
      fl.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
      del = tb_build::delete_q(1, 1);
      host.place(fl, 1);
      host.place(del, 0);
      if (offset < 0) begin
        host.ring(0, t);
        wait_cycles(-offset);
        host.ring(1, t);
      end else begin
        host.ring(1, t);
        wait_cycles(offset);
        host.ring(0, t);
      end
      host.wait_cmd(del, 20000);
      check(del.succeeded(), $sformatf("round %0d: Delete I/O SQ ended %0h/%02h", round, del.status.sct, del.status.sc));
      // the host takes entries a few cycles after they land
      if (s.returned[fl.slot]) host.wait_cmd(fl, 200);
      wait_cycles(20);
      if (s.returned[fl.slot]) begin
        fetched++;
        check(fl.done && fl.t_cqe < del.t_cqe && fl.cqe_slot_consumed,
              $sformatf("round %0d: fetched Flush done %0d status %0h/%02h, entry at %0d with SQHD %0d, Delete's at %0d", round,
                        fl.done, fl.status.sct, fl.status.sc, fl.t_cqe, fl.cqe_sqhd, del.t_cqe));
        note($sformatf("round %0d: Delete rung %0d cycles after the SQ, Flush %0h/%02h %0s, its entry %0d cycles before the Delete's",
                       round, offset, fl.status.sct, fl.status.sc, be.hist.exists(fl.sqe.cid) ? "at the back end" : "kept in the block",
                       longint'(del.t_cqe) - longint'(fl.t_cqe)));
      end else begin
        check(!fl.done, $sformatf("round %0d: Flush completed without its SQE read", round));
        note($sformatf("round %0d: Delete rung %0d cycles after the SQ, Flush never fetched", round, offset));
        host.outstanding.delete({16'h1, fl.sqe.cid});
      end
      host.drop_sq(1);
      create_sq(1, 16, 1, c);
      fresh.delete();
      for (int i = 0; i < 3; i++) begin
        c = tb_build::read(1, 12000 + 4 * round + i, 1);
        fresh.push_back(c);
        host.submit(c, 1, i == 2);
      end
      foreach (fresh[i]) host.wait_cmd(fresh[i], 20000);
      foreach (fresh[i]) check(fresh[i].succeeded() && fresh[i].cqe_slot_consumed,
                               $sformatf("round %0d: %s on the new SQ ended %0h/%02h with SQHD %0d", round,
                                         fresh[i].describe(), fresh[i].status.sct, fresh[i].status.sc, fresh[i].cqe_sqhd));
    end
    consume_flood = 0;
    note($sformatf("%0d of 32 Flushes were fetched before their Delete took the SQ", fetched));
    check(fetched >= 4, $sformatf("only %0d Flushes fetched before their Delete", fetched));
    knobs.be_latency = 200;
    knobs.be_jitter = 100;
    knobs.be_ready_pct = 90;
    knobs.axil_gap_max = 2;
    knobs.host_latency = 400;
    knobs.host_jitter = 64;
    knobs.host_ready_pct = 90;
    finish_checks();
  endtask
