  // GRANTs that meet FLUSH, and AER completions against their EVENT_ACKs

  task run_port_evt(string name, output bit found);
    found = 1;
    case (name)
      "flush_grant_same_edge": t_flush_grant_same_edge();
      "flush_grant_window": t_flush_grant_window();
      "aer_ack_before_next": t_aer_ack_before_next();
      "aer_failed_entry_rearm": t_aer_failed_entry_rearm();
      default: found = 0;
    endcase
  endtask

  // A reset ends within the tag walk (one tag a cycle over num_tags), then about 17 cycles plus
  // two per queue of the function. We allow EvtRdySlack on top for the "about" and the CSTS read.
  localparam int unsigned EvtRdySlack = 32;
  localparam int unsigned EvtRdyLimit = 3000;

  function int unsigned evt_rdy_bound();
    return (TbEnterprise ? 1024 : 256) + 17 + 2 * (host.model.io_q_count + 1) + EvtRdySlack;
  endfunction

  // The GRANT of a Read is kept back while the host clears CC.EN. be_req_ready stays low under
  // the FLUSH, then rises in the cycle the GRANT is presented, so both are taken at one edge,
  // and FLUSH_DONE follows at once. The GRANT is dropped, so the tag sees no buffer access and
  // no TRANSFER_DONE, nothing after the FLUSH_DONE that frees it, and the reset ends with
  // CSTS.RDY clear.
  task t_flush_grant_same_edge();
    tb_cmd r, c;
    tb_axil_op op;
    longint unsigned t_cc, t0, t_flush, t_grant, t_flush_done, t_rdy;
    bit [31:0] csts;
    int tag;
    int unsigned bound;
    int unsigned late_msgs = 0;
    int unsigned xfer_dones = 0;
    longint unsigned sequence_delay = be.sequence_delay;
    knobs.quiet();
    start();
    io_queues(1, 16, 16);
    for (int i = 0; i < 4; i++) host.submit(tb_build::read(1, 300 + i, 2), 1);
    host.wait_idle();
    bound = evt_rdy_bound();

    // a Read of 8 blocks whose GRANT the back end keeps
    be.hold_next_grant = 1;
    r = tb_build::read(1, 400, 8);
    host.submit(r, 1);
    t0 = now();
    while (!be.grant_held && now() - t0 < 5000) @(posedge vif.clk);
    check(be.grant_held, "the Read's GRANT was not made within 5000 cycles of its doorbell");
    if (!be.grant_held) begin
      stop_now = 1;
      wait (0);
    end
    tag = be.held_grant.tag;
    note($sformatf("Read cid %04h on tag %0d, its GRANT kept back", r.sqe.cid, tag));

    // FLUSH waits on be_req, then meets the GRANT; FLUSH_DONE comes in the next cycle
    be.log_req = 1;
    be.sequence_delay = 0;
    be_req_hold = 1;
    wait_cycles(4);
    clear_enable(host, t_cc);
    t0 = now();
    while (!(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_cc) && now() - t0 < 5000) @(posedge vif.clk);
    be.sequence_delay = sequence_delay;
    be_req_hold = 0;
    check(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_cc,
          "no FLUSH_DONE taken within 5000 cycles of the CC write clearing EN");
    if (!(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_cc)) begin
      stop_now = 1;
      wait (0);
    end
    t_flush = be.t_flush[0];
    t_grant = be.hist.exists(r.sqe.cid) ? be.hist[r.sqe.cid].t_grant : 0;
    t_flush_done = be.t_flush_done[0];
    note($sformatf("CC write at %0d, FLUSH taken at %0d, GRANT of tag %0d at %0d, FLUSH_DONE at %0d", t_cc, t_flush, tag,
                   t_grant, t_flush_done));
    check(t_grant != 0 && t_grant == t_flush, $sformatf(
          "stimulus: GRANT of tag %0d taken at %0d and FLUSH at %0d, not at one edge", tag, t_grant, t_flush));
    check(t_flush_done <= t_flush + 4, $sformatf("stimulus: FLUSH_DONE taken %0d cycles after FLUSH",
                                                 t_flush_done - t_flush));

    // CSTS read back to back until RDY clears
    do begin
      access(0, 0, RegCsts, 0, op);
      csts = op.data;
    end while (csts[0] && now() - t_flush_done < EvtRdyLimit);
    t_rdy = op.t_a;
    note($sformatf("CSTS %08h read at %0d, %0d cycles after FLUSH_DONE, bound %0d", csts, t_rdy, t_rdy - t_flush_done,
                   bound));
    check(!csts[0], $sformatf("CSTS.RDY still set %0d cycles after FLUSH_DONE (CSTS %08h), bound %0d",
                              t_rdy - t_flush_done, csts, bound));
    check(csts[0] || t_rdy - t_flush_done <= bound, $sformatf(
          "CSTS.RDY cleared %0d cycles after FLUSH_DONE, bound %0d", t_rdy - t_flush_done, bound));

    // the GRANT taken with FLUSH is dropped: no data and no TRANSFER_DONE, and nothing after FLUSH_DONE
    wait_cycles(200);
    check(!buf_ax_last.exists(tag) || buf_ax_last[tag] < t_grant, $sformatf(
          "buffer access to the region of tag %0d at %0d, after its GRANT taken with FLUSH at %0d (FLUSH_DONE at %0d)",
          tag, buf_ax_last.exists(tag) ? buf_ax_last[tag] : 0, t_grant, t_flush_done));
    foreach (be.req_log[i]) begin
      tb_be_req_seen_t m = be.req_log[i];
      if (m.tag != tag || !(m.kind inside {tnv_pkg::BeCommand, tnv_pkg::BeAdmin, tnv_pkg::BeTransferDone})) continue;
      if (m.kind == tnv_pkg::BeTransferDone) xfer_dones++;
      if (m.t > t_flush_done) late_msgs++;
      note($sformatf("be_req %s for tag %0d taken at %0d",
                     m.kind == tnv_pkg::BeTransferDone ? "TRANSFER_DONE" : (m.kind == tnv_pkg::BeAdmin ? "ADMIN" : "COMMAND"),
                     tag, m.t));
    end
    check(xfer_dones == 0, $sformatf("%0d TRANSFER_DONEs for tag %0d, whose GRANT was taken with FLUSH", xfer_dones,
                                     tag));
    check(late_msgs == 0, $sformatf("%0d be_req messages for tag %0d after the FLUSH_DONE at %0d that frees it",
                                    late_msgs, tag, t_flush_done));
    be.log_req = 0;
    if (csts[0]) begin
      stop_now = 1;
      wait (0);
    end

    // enabled again, the tag is used as any other
    disarm_reset(0);
    host.forget_all();
    host.msix_masked.delete();
    host.enable(32, 32);
    host.setup_msix(17);
    io_queues(1, 16, 16);
    for (int i = 0; i < 24; i++) begin
      c = tb_build::read(1, 500 + i, 8);
      host.submit(c, 1);
    end
    finish_checks();
  endtask

  // A first round takes the kept GRANT of a Read with FLUSH and measures when FLUSH comes. The
  // next rounds take the GRANT 3, 2 and 1 cycles before that edge, with be_req held until 8
  // cycles after the GRANT. A GRANT taken in the cycle before FLUSH is first presented, or later up
  // to FLUSH's own handshake, is dropped: no buffer access and no TRANSFER_DONE. One taken earlier
  // is granted as usual, so FLUSH comes later, after its TRANSFER_DONE. Every round ends with
  // CSTS.RDY clear within the bound and nothing for the tag after FLUSH_DONE.
  task t_flush_grant_window();
    tb_cmd r;
    tb_axil_op op;
    int unsigned lead_in = 0;
    int unsigned dropped = 0;
    int unsigned granted = 0;
    int unsigned edge_before = 0;
    int unsigned bound;
    longint unsigned sequence_delay = be.sequence_delay;
    knobs.quiet();
    start();
    io_queues(1, 16, 16);
    bound = evt_rdy_bound();
    for (int round = 0; round < 4; round++) begin
      longint unsigned t_cc, t0, t_start, t_grant, t_seen, t_flush, t_flush_done, t_rdy, t_xfer_done = 0;
      bit [31:0] csts;
      int tag;
      int unsigned xfer_dones = 0;
      int unsigned late_msgs = 0;
      bit in_window;

      // a Read whose GRANT is kept
      be.hold_next_grant = 1;
      r = tb_build::read(1, 600 + 8 * round, 8);
      host.submit(r, 1);
      t0 = now();
      while (!be.grant_held && now() - t0 < 5000) @(posedge vif.clk);
      check(be.grant_held, $sformatf("round %0d: the Read's GRANT was not made within 5000 cycles", round));
      if (!be.grant_held) begin
        stop_now = 1;
        wait (0);
      end
      tag = be.held_grant.tag;

      // the reset, with the GRANT placed against FLUSH
      be.grant_lag = round == 0 ? 0 : lead_in + round - 4;
      be.req_log.delete();
      be.log_req = 1;
      be.sequence_delay = 0;
      be_req_hold = 1;
      wait_cycles(4);
      clear_enable(host, t_cc);
      t_start = be.seq_start[0];
      t0 = now();
      while (!(be.hist.exists(r.sqe.cid) && be.hist[r.sqe.cid].t_grant > t_start) && now() - t0 < 2000)
        @(posedge vif.clk);
      wait_cycles(8);
      be_req_hold = 0;
      t0 = now();
      while (!(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_start) && now() - t0 < 5000) @(posedge vif.clk);
      be.sequence_delay = sequence_delay;
      check(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_start,
            $sformatf("round %0d: no FLUSH_DONE within 5000 cycles", round));
      if (!(be.t_flush_done.exists(0) && be.t_flush_done[0] > t_start)) begin
        stop_now = 1;
        wait (0);
      end
      t_grant = be.hist[r.sqe.cid].t_grant;
      t_seen = be.t_flush_seen[0];
      t_flush = be.t_flush[0];
      t_flush_done = be.t_flush_done[0];
      if (round == 0) lead_in = t_seen - t_start;
      in_window = t_grant + 1 >= t_seen && t_grant <= t_flush;
      note($sformatf("round %0d: reset at %0d, GRANT of tag %0d taken at %0d, FLUSH first seen at %0d and taken at %0d, FLUSH_DONE at %0d (%s)",
                     round, t_start, tag, t_grant, t_seen, t_flush, t_flush_done, in_window ? "dropped" : "granted"));
      check(t_grant > t_start && t_grant <= t_flush, $sformatf(
            "round %0d: stimulus: GRANT taken at %0d, FLUSH at %0d", round, t_grant, t_flush));
      if (t_grant + 1 == t_seen) edge_before++;

      // CSTS read back to back until RDY clears
      do begin
        access(0, 0, RegCsts, 0, op);
        csts = op.data;
      end while (csts[0] && now() - t_flush_done < EvtRdyLimit);
      t_rdy = op.t_a;
      check(!csts[0] && t_rdy - t_flush_done <= bound, $sformatf(
            "round %0d: CSTS %08h read %0d cycles after FLUSH_DONE, RDY must clear within %0d", round, csts,
            t_rdy - t_flush_done, bound));

      // the tag's messages and buffer accesses
      wait_cycles(200);
      foreach (be.req_log[i]) begin
        tb_be_req_seen_t m = be.req_log[i];
        if (m.tag != tag || !(m.kind inside {tnv_pkg::BeCommand, tnv_pkg::BeAdmin, tnv_pkg::BeTransferDone})) continue;
        if (m.kind == tnv_pkg::BeTransferDone) begin
          xfer_dones++;
          t_xfer_done = m.t;
        end
        if (m.t > t_flush_done) late_msgs++;
      end
      be.log_req = 0;
      if (in_window) begin
        dropped++;
        check(xfer_dones == 0, $sformatf("round %0d: %0d TRANSFER_DONEs for tag %0d, whose GRANT met FLUSH", round,
                                         xfer_dones, tag));
        check(!buf_ax_last.exists(tag) || buf_ax_last[tag] < t_grant, $sformatf(
              "round %0d: buffer access to the region of tag %0d at %0d, after its GRANT at %0d met FLUSH", round, tag,
              buf_ax_last.exists(tag) ? buf_ax_last[tag] : 0, t_grant));
      end else begin
        granted++;
        check(xfer_dones == 1 && t_xfer_done < t_flush, $sformatf(
              "round %0d: %0d TRANSFER_DONEs for granted tag %0d, the last at %0d, FLUSH at %0d", round, xfer_dones,
              tag, t_xfer_done, t_flush));
      end
      check(late_msgs == 0, $sformatf("round %0d: %0d be_req messages for tag %0d after FLUSH_DONE", round, late_msgs,
                                      tag));
      check(!buf_ax_last.exists(tag) || buf_ax_last[tag] <= t_flush_done, $sformatf(
            "round %0d: buffer access to the region of tag %0d at %0d, after FLUSH_DONE at %0d", round, tag,
            buf_ax_last.exists(tag) ? buf_ax_last[tag] : 0, t_flush_done));
      if (csts[0]) begin
        stop_now = 1;
        wait (0);
      end

      // enabled again for the next round
      disarm_reset(0);
      host.forget_all();
      host.msix_masked.delete();
      host.enable(32, 32);
      host.setup_msix(17);
      io_queues(1, 16, 16);
    end
    be.grant_lag = 0;
    note($sformatf("%0d GRANTs dropped and %0d granted, %0d of them taken in the cycle before FLUSH was first presented",
                   dropped, granted, edge_before));
    check(edge_before != 0 && granted != 0, $sformatf(
          "stimulus: %0d GRANTs granted and %0d taken in the cycle before FLUSH was first presented", granted,
          edge_before));
    for (int i = 0; i < 16; i++) host.submit(tb_build::read(1, 700 + i, 8), 1);
    finish_checks();
  endtask

  // Two AERs wait and be_req is held, so the EVENT_ACK of the first completion cannot be taken.
  // The second completion waits for that handshake, however long it is held.
  task t_aer_ack_before_next();
    tb_cmd a1, a2;
    longint unsigned t_ack, t_aw2 = 0;
    int unsigned written;
    a1 = tb_build::aer();
    a1.check_dw0 = 1;
    a1.exp_dw0 = tb_model::event_dw0(tnv_pkg::AerTypeSmart, 8'h11, 8'h02);
    a2 = tb_build::aer();
    a2.check_dw0 = 1;
    a2.exp_dw0 = tb_model::event_dw0(tnv_pkg::AerTypeNotice, 8'h22, 8'h04);
    knobs.quiet();
    start();
    host.submit(a1, 0);
    host.submit(a2, 0);
    wait_cycles(1000);
    check(!a1.done && !a2.done, "AER completed with no event raised");

    be_req_hold = 1;
    wait_cycles(4);
    raise_event(0, tnv_pkg::AerTypeSmart, 8'h11, 8'h02);
    raise_event(0, tnv_pkg::AerTypeNotice, 8'h22, 8'h04);
    wait_cycles(2000);
    written = (a1.t_cqe != 0) + (a2.t_cqe != 0);
    note($sformatf("be_req held 2000 cycles: %0d AER entries written, %0d EVENT_ACKs taken", written,
                   be.event_acks.size()));
    check(be.event_acks.size() == 0, "EVENT_ACK taken while be_req_ready was held low");
    check(a1.t_cqe != 0, "first AER entry not written while be_req was held");
    check(a2.t_cqe == 0, $sformatf("second AER entry written at %0d while the first EVENT_ACK waits on be_req",
                                   a2.t_cqe));

    be_req_hold = 0;
    host.wait_cmd(a1, 5000);
    host.wait_cmd(a2, 5000);
    if (!a2.done) begin
      a2.no_completion = 1;
      host.outstanding.delete({16'h0, a2.sqe.cid});
    end
    wait_cycles(100);
    check(be.event_acks.size() == 2, $sformatf("%0d EVENT_ACKs for two AER completions", be.event_acks.size()));
    if (be.event_acks.size() == 0) begin
      stop_now = 1;
      wait (0);
    end
    t_ack = be.event_ack_taken[0];
    check(be.event_acks[0] == a1.exp_dw0, $sformatf("first EVENT_ACK DW0 %08h, expected %08h", be.event_acks[0],
                                                    a1.exp_dw0));
    foreach (host_req_seen[i])
      if (host_req_seen[i].write && host_req_seen[i].addr == a2.cqe_addr && host_req_seen[i].t <= a2.t_cqe)
        t_aw2 = host_req_seen[i].t;
    note($sformatf("first EVENT_ACK taken at %0d, second AER entry AW at %0d and data at %0d", t_ack, t_aw2, a2.t_cqe));
    check(a2.t_cqe == 0 || t_aw2 != 0, $sformatf("no AW seen for the second AER entry at %h", a2.cqe_addr));
    check(a2.t_cqe == 0 || (t_aw2 != 0 && t_aw2 > t_ack), $sformatf(
          "second AER entry AW at %0d, not after the first EVENT_ACK taken at %0d", t_aw2, t_ack));
    if (be.event_acks.size() == 2)
      check(be.event_acks[1] == a2.exp_dw0, $sformatf("second EVENT_ACK DW0 %08h, expected %08h", be.event_acks[1],
                                                      a2.exp_dw0));
    finish_checks();
  endtask

  // The first AER entry's write is answered SLVERR, so CFS is set and no EVENT_ACK is sent. The
  // same event type raised again must complete the second AER.
  task t_aer_failed_entry_rearm();
    tb_cmd a1, a2;
    bit [31:0] v;
    tb_err_rule rule;
    longint unsigned t0;
    a1 = tb_build::aer();
    a1.check_dw0 = 1;
    a1.exp_dw0 = tb_model::event_dw0(tnv_pkg::AerTypeNotice, 8'h01, 8'h04);
    a2 = tb_build::aer();
    a2.check_dw0 = 1;
    a2.exp_dw0 = tb_model::event_dw0(tnv_pkg::AerTypeNotice, 8'h02, 8'h04);
    knobs.quiet();
    start();
    host.submit(a1, 0);
    host.submit(a2, 0);
    wait_cycles(1000);
    check(!a1.done && !a2.done, "AER completed with no event raised");

    // the next write into the admin CQ gets SLVERR
    add_error(1, 0, host.cqs[0].base, host.cqs[0].base + 16 * host.cqs[0].size, 1, tnv_pkg::AxiRespSlverr);
    rule = err_rules[$];
    raise_event(0, tnv_pkg::AerTypeNotice, 8'h01, 8'h04);
    host.wait_cmd(a1, 3000);
    wait_cycles(300);
    check(rule.hits == 1, $sformatf("stimulus: the error rule on the admin CQ hit %0d times", rule.hits));
    host.rd(RegCsts, v);
    check(v == 32'h3, $sformatf("CSTS %08h after the AER entry's write failed, expected RDY and CFS", v));
    check(be.event_acks.size() == 0, $sformatf("EVENT_ACK %08h for an AER entry whose write failed",
                                               be.event_acks.size() != 0 ? be.event_acks[0] : 0));

    // the dropped event raised again
    raise_event(0, tnv_pkg::AerTypeNotice, 8'h02, 8'h04);
    t0 = now();
    while (!a2.done && now() - t0 < 3000) @(posedge vif.clk);
    note($sformatf("second AER %s %0d cycles after the Notice was raised again", a2.done ? "completed" : "not completed",
                   now() - t0));
    check(a2.done, "second AER not completed within 3000 cycles of the Notice raised again after the failed entry");
    if (!a2.done) begin
      a2.no_completion = 1;
      host.outstanding.delete({16'h0, a2.sqe.cid});
    end else begin
      wait_cycles(100);
      check(be.event_acks.size() == 1 && be.event_acks[0] == a2.exp_dw0,
            $sformatf("%0d EVENT_ACKs after the second AER, first %08h, expected one with %08h", be.event_acks.size(),
                      be.event_acks.size() != 0 ? be.event_acks[0] : 0, a2.exp_dw0));
    end
    finish_checks();
  endtask
