  // Doorbell strobes, CC.SHN kept through a reset or an enable, FN_CONFIG during an enable

  task run_port_ctl(string name, output bit found);
    found = 1;
    case (name)
      "doorbell_strobes": t_doorbell_strobes();
      "shn_kept_reenable": t_shn_kept_reenable();
      "shn_kept_in_shutdown": t_shn_kept_in_shutdown();
      "fn_config_in_enable": begin
        if (TbEnterprise) t_fn_config_in_enable();
        else fail("fn_config_in_enable needs function 1, which only the enterprise build has");
      end
      default: found = 0;
    endcase
  endtask

  // Bound on an admin command of an idle function, doorbell to completion entry
  localparam longint unsigned CtlAdminBound = 3000;

  // Admin queue registers of a function whose CC.EN is 0, with the host's own copy of the queues
  task ctl_admin_regs(tb_host h, int unsigned asq_entries, int unsigned acq_entries);
    longint unsigned asq = h.alloc_pages((asq_entries * 64 + 4095) / 4096);
    longint unsigned acq = h.alloc_pages((acq_entries * 16 + 4095) / 4096);
    h.forget_all();
    void'(h.add_sq(0, asq, asq_entries, 0));
    void'(h.add_cq(0, acq, acq_entries, 0, 1));
    h.model.set_admin(asq_entries, acq_entries);
    h.wr(RegAqa, {4'h0, 12'(acq_entries - 1), 4'h0, 12'(asq_entries - 1)});
    h.wr(RegAsq, asq[31:0]);
    h.wr(RegAsq + 4, asq[63:32]);
    h.wr(RegAcq, acq[31:0]);
    h.wr(RegAcq + 4, acq[63:32]);
  endtask

  // CSTS read until RDY is set or the bound has passed
  task ctl_wait_ready(tb_host h, output bit [31:0] csts);
    longint unsigned t0 = now();
    do h.rd(RegCsts, csts); while (!csts[0] && now() - t0 < 5000);
  endtask

  // Get Features (Number of Queues) on the admin SQ, which the block answers itself. Gives 0 when
  // the command has no completion within the bound, and says whether its SQE was read.
  task ctl_admin_probe(tb_host h, string what, output bit ok);
    tb_cmd c = tb_build::features(0, tnv_pkg::FidNumQueues);
    int unsigned admins = be.n_admin;
    bit read_seen = 0;
    h.model.predict_admin(c);
    h.record_fetches = 1;
    h.fetches.delete();
    h.submit(c, 0);
    h.wait_cmd(c, CtlAdminBound);
    foreach (h.fetches[i]) if (h.fetches[i].sqid == 0 && h.fetches[i].slot == c.slot) read_seen = 1;
    h.record_fetches = 0;
    ok = c.done;
    check(c.done, $sformatf("%s: Get Features on the admin SQ (slot %0d) not completed within %0d cycles of its doorbell, SQE read %0s",
                            what, c.slot, CtlAdminBound, read_seen ? "presented" : "never presented"));
    if (c.done) note($sformatf("%s: Get Features completed %0d cycles after its doorbell", what, c.t_done - c.t_doorbell));
    check(be.n_admin == admins, $sformatf("%s: %0d ADMIN messages sent for a command that the block executes", what,
                                          be.n_admin - admins));
  endtask

  // Tail doorbells of the admin SQ written with byte strobes other than 1111b. The value is
  // w_data[15:0] whatever the strobes, and bits 31:16 are ignored.
  localparam int CtlStrobeRounds = 6;

  task t_doorbell_strobes();
    bit [3:0] strobes[CtlStrobeRounds] = '{4'b1100, 4'b0000, 4'b0001, 4'b1110, 4'b0100, 4'b1000};
    bit [15:0] upper[CtlStrobeRounds] = '{16'h0000, 16'hA5A5, 16'h0000, 16'hFFFF, 16'h1234, 16'h0001};
    tb_sq_state s;
    knobs.be_ready_pct = 100;
    start(64, 32, 2);
    s = host.sqs[0];

    // three admin commands one at a time, so the tail stands at 3
    for (int i = 0; i < 3; i++) admin(tb_build::features(0, tnv_pkg::FidNumQueues));
    check(s.tail == 3, $sformatf("admin SQ tail %0d after three commands, expected 3", s.tail));

    for (int r = 0; r < CtlStrobeRounds; r++) begin
      tb_cmd c = tb_build::features(0, tnv_pkg::FidNumQueues);
      tb_axil_op op = new();
      int unsigned admins = be.n_admin;
      int unsigned commands = be.n_command;
      int unsigned reads = 0;
      int unsigned slots = 0;
      bit exact = 1;
      int unsigned slot;
      host.record_fetches = 1;
      host.fetches.delete();
      host.place(c, 0);
      slot = c.slot;

      // tail doorbell with the new tail in bits 15:0 and only some strobes set
      s.rung = s.tail;
      op.write = 1;
      op.addr = tb_host::sq_doorbell(0);
      op.data = {upper[r], 16'(s.tail)};
      op.strb = strobes[r];
      op.fn = 0;
      host.reg_op(op);
      c.t_doorbell = op.t_w;
      note($sformatf("round %0d: SQE in slot %0d, tail doorbell %08h with strobes %b", r, slot, op.data, op.strb));
      check(op.resp == tnv_pkg::AxiRespOkay, $sformatf("round %0d: tail doorbell answered %0d", r, op.resp));

      // the fetch reads go out long before any SQE returns, so they are judged first
      wait_cycles(100);
      foreach (host.fetches[i]) begin
        if (host.fetches[i].sqid != 0) continue;
        reads++;
        slots += host.fetches[i].count;
      end
      check(reads == 1 && slots == 1,
            $sformatf("round %0d: tail doorbell %08h with strobes %b (tail %0d): %0d SQE reads of %0d slots from slot %0d within 100 cycles, expected one read of slot %0d alone",
                      r, op.data, op.strb, s.tail, reads, slots, host.fetches.size() != 0 ? host.fetches[0].slot : 0,
                      slot));
      reads = 0;
      slots = 0;
      host.wait_cmd(c, CtlAdminBound);
      check(c.done, $sformatf("round %0d: admin command in slot %0d not completed within %0d cycles of its doorbell", r,
                              slot, CtlAdminBound));
      wait_cycles(500);

      // exactly one SQE read, that of the new slot
      foreach (host.fetches[i]) begin
        if (host.fetches[i].sqid != 0) continue;
        reads++;
        slots += host.fetches[i].count;
        if (host.fetches[i].slot != slot || host.fetches[i].count != 1) exact = 0;
      end
      host.record_fetches = 0;
      check(reads == 1 && slots == 1 && exact,
            $sformatf("round %0d: tail doorbell %08h with strobes %b (tail %0d): %0d SQE reads of %0d slots from slot %0d in all, expected one read of slot %0d alone",
                      r, op.data, op.strb, s.tail, reads, slots, host.fetches.size() != 0 ? host.fetches[0].slot : 0,
                      slot));
      check(be.n_admin == admins && be.n_command == commands,
            $sformatf("round %0d: %0d ADMIN and %0d COMMAND messages sent after the doorbell, expected none", r,
                      be.n_admin - admins, be.n_command - commands));
      if (checks_failed != 0) return;
    end

    // the SQ runs on from the tail the strobed doorbells left
    for (int i = 0; i < 4; i++) admin(tb_build::features(0, tnv_pkg::FidNumQueues));
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    finish_checks();
  endtask

  // Shutdown, then a controller reset that keeps CC.SHN at 01b, then an enabling write that
  // leaves SHN at 01b as a read-modify-write of CC does. SHN does not change on that write, so no
  // shutdown starts, and the reset has ended the old one.
  task t_shn_kept_reenable();
    bit [31:0] cc, csts;
    longint unsigned t_shn, t_cc, t0;
    bit ok;
    knobs.be_ready_pct = 100;
    be.sequence_delay = 50;
    start(32, 32, 2);
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    host.wait_idle();

    // normal shutdown to its end
    host.rd(RegCc, cc);
    host.reg_write(RegCc, cc | 32'h4000, t_shn);
    t0 = now();
    do host.rd(RegCsts, csts); while (csts[3:2] != 2'b10 && now() - t0 < 5000);
    check(csts == 32'h9, $sformatf("CSTS %08h after SHUTDOWN_DONE, expected RDY 1 and SHST 10b", csts));
    check(be.t_shutdown.exists(0) && be.t_shutdown[0] > t_shn, "no SHUTDOWN after the SHN write");

    // controller reset with SHN left at 01b
    clear_enable(host, t_cc);
    wait_rdy_low(host, t_cc, csts);
    check(csts == 32'h0, $sformatf("CSTS %08h after the controller reset, expected 0", csts));
    host.rd(RegCc, cc);
    check(cc == 32'h0046_4000, $sformatf("CC %08h after the reset, expected 0046_4000h (SHN 01b kept)", cc));
    disarm_reset(0);
    host.forget_all();

    // enabling write with SHN still 01b
    ctl_admin_regs(host, 32, 32);
    host.rd(RegCc, cc);
    host.wr(RegCc, cc | 32'h1);
    ctl_wait_ready(host, csts);
    note($sformatf("enabling write %08h: CSTS %08h", cc | 32'h1, csts));
    check(csts == 32'h1, $sformatf("CSTS %08h after the enabling write with SHN 01b, expected RDY 1 and SHST 00b", csts));
    if (!csts[0]) return;
    host.setup_msix(2);
    ctl_admin_probe(host, "enabled with CC.SHN 01b after a shutdown and a controller reset", ok);
    if (!ok) return;
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    finish_checks();
  endtask

  // SHN write while CC.EN is 0, with SHUTDOWN_DONE held, then an enabling write that keeps SHN at
  // 01b. The enable lets fetch run at once, and the late SHUTDOWN_DONE leaves SHST at 00b.
  task t_shn_kept_in_shutdown();
    bit [31:0] csts;
    longint unsigned t_shn, t0;
    bit ok;
    knobs.be_ready_pct = 100;
    be.sequence_delay = 50;
    be.hold_shutdown_done = 1;
    fork
      host.poll();
    join_none
    ctl_admin_regs(host, 32, 32);

    // shutdown with CSTS.RDY 0
    host.reg_write(RegCc, 32'h0046_4000, t_shn);
    host.rd(RegCsts, csts);
    check(csts == 32'h4, $sformatf("CSTS %08h right after the SHN write with EN 0, expected SHST 01b", csts));
    t0 = now();
    while (!be.t_shutdown.exists(0) && now() - t0 < 2000) @(posedge vif.clk);
    check(be.t_shutdown.exists(0), "no SHUTDOWN within 2000 cycles of the SHN write with CSTS.RDY 0");
    if (be.t_shutdown.exists(0)) note($sformatf("SHUTDOWN %0d cycles after the SHN write", be.t_shutdown[0] - t_shn));
    check(!be.t_shutdown_done.exists(0), "SHUTDOWN_DONE sent while the back end holds it");

    // enabling write while the shutdown runs
    host.wr(RegCc, 32'h0046_4001);
    ctl_wait_ready(host, csts);
    note($sformatf("enabling write 0046_4001h during the shutdown: CSTS %08h", csts));
    check(csts == 32'h1, $sformatf("CSTS %08h after the enabling write during the shutdown, expected RDY 1 and SHST 00b",
                                   csts));
    if (!csts[0]) return;
    host.setup_msix(2);
    ctl_admin_probe(host, "enabled during a shutdown with CC.SHN 01b", ok);
    if (!ok) return;
    io_queues(1, 16, 16);
    traffic(8, 1, 16384);
    host.wait_idle();

    // the late SHUTDOWN_DONE
    be.hold_shutdown_done = 0;
    t0 = now();
    while (!be.t_shutdown_done.exists(0) && now() - t0 < 2000) @(posedge vif.clk);
    check(be.t_shutdown_done.exists(0), "SHUTDOWN_DONE not taken within 2000 cycles of its release");
    wait_cycles(10);
    host.rd(RegCsts, csts);
    check(csts == 32'h1, $sformatf("CSTS %08h after the late SHUTDOWN_DONE, expected RDY 1 and SHST 00b", csts));
    ctl_admin_probe(host, "after the late SHUTDOWN_DONE", ok);
    if (!ok) return;
    traffic(8, 1, 16384);
    finish_checks();
  endtask

  // Function 1 on vectors 100 to 103, then an enabling write of it and an FN_CONFIG taken while
  // the enable runs that moves it to vectors 200 to 203. The admin CQ signals on vector 0 of the
  // function, which is now pool vector 200, so every message goes to the address written into
  // that entry after CSTS.RDY.
  localparam longint unsigned CtlOldVecAddr = 64'hFEE1_0000;
  localparam longint unsigned CtlNewVecAddr = 64'hFEEA_0000;

  task ctl_fn_config(int f, int unsigned vec_base);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 5'(f);
    r.payload.fn_cfg.io_q_base = 10'd64;
    r.payload.fn_cfg.io_q_count = 10'd1;
    r.payload.fn_cfg.vec_base = 10'(vec_base);
    r.payload.fn_cfg.vec_count = 10'd4;
    r.payload.fn_cfg.tag_quota = 11'd64;
    r.payload.fn_cfg.valid = 1;
    be.outq.push_back(r);
  endtask

  task ctl_msix_entry(tb_host h, int v, longint unsigned addr, bit [31:0] data);
    h.wr(RegMsixTable + 16 * v, addr[31:0]);
    h.wr(RegMsixTable + 16 * v + 4, addr[63:32]);
    h.wr(RegMsixTable + 16 * v + 8, data);
    h.wr(RegMsixTable + 16 * v + 12, 32'h0);
  endtask

  // AWs first presented at addr from cycle t0 on
  function int unsigned ctl_aws_at(longint unsigned addr, longint unsigned t0);
    int unsigned n = 0;
    foreach (host_req_seen[i]) if (host_req_seen[i].write && host_req_seen[i].addr == addr && host_req_seen[i].t >= t0) n++;
    return n;
  endfunction

  task t_fn_config_in_enable();
    tb_host h;
    tb_model m = new();
    tnv_pkg::tnv_be_rsp_t r = '0;
    tb_axil_op op = new();
    bit [31:0] csts, v;
    longint unsigned t_cfg = 0, t0, t_msg;
    int unsigned at_new, at_old;
    knobs.be_ready_pct = 100;
    start();

    // function 1 valid on vectors 100 to 103, MSI-X enabled, its vector 0 pointing at the old address
    m.ns = model.ns;
    m.ns_attached = model.ns_attached;
    m.io_q_count = 1;
    m.vec_count = 4;
    m.nsq_alloc = 1;
    m.ncq_alloc = 1;
    h = new(host_mem, regions, m);
    h.fn = 1;
    h.next_page = 64'h0000_0040_0000_0000 * 2;
    fn_hosts[1] = h;
    ctl_fn_config(1, 100);
    r.kind = tnv_pkg::BeMsixControl;
    r.fn = 5'd1;
    r.payload.msix.msix_enable = 1;
    be.outq.push_back(r);
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
    fork
      h.poll();
    join_none
    ctl_msix_entry(h, 0, CtlOldVecAddr, 32'hC001_0100);
    h.rd(RegMsixTable, v);
    check(v == CtlOldVecAddr[31:0], $sformatf("function 1 entry 0 address %08h, expected %08h", v, CtlOldVecAddr[31:0]));
    ctl_admin_regs(h, 16, 16);

    // enabling write, and FN_CONFIG pushed in the cycle its data is taken
    op.write = 1;
    op.addr = RegCc;
    op.data = 32'h0046_0001;
    op.fn = 1;
    axil_mb.put(op);
    t0 = now();
    while (op.t_w == 0 && now() - t0 < 1000) @(posedge vif.clk);
    ctl_fn_config(1, 200);
    while (be.outq.size() != 0 && now() - t0 < 1000) @(posedge vif.clk);
    t_cfg = now();
    while (!op.finished) @(posedge vif.clk);
    ctl_wait_ready(h, csts);
    note($sformatf("function 1: enabling write taken at %0d, FN_CONFIG to vectors 200 to 203 taken by %0d, CSTS %08h",
                   op.t_w, t_cfg, csts));
    check(csts == 32'h1, $sformatf("function 1 CSTS %08h after the enable, expected RDY 1 and no CFS (FN_CONFIG taken while RDY was 0)",
                                   csts));
    host.rd(RegCsts, v);
    check(!v[1], $sformatf("function 0 CSTS %08h: CFS set by the FN_CONFIG taken during the enable", v));
    if (!csts[0]) return;

    // vector 0 of function 1 is now pool vector 200, reset and unprogrammed
    h.rd(RegMsixTable, v);
    check(v == 32'h0, $sformatf("function 1 entry 0 address %08h after the move, expected 0 (pool vector 200)", v));
    h.msix_addr[0] = CtlNewVecAddr;
    h.msix_data[0] = 32'hC001_0200;
    h.msix_region[0] = regions.add(RegionMsix, CtlNewVecAddr, 4, 0, 0, 1);
    ctl_msix_entry(h, 0, CtlNewVecAddr, h.msix_data[0]);

    // three admin commands, each with its message at the new address
    t_msg = now();
    for (int i = 0; i < 3; i++) begin
      tb_cmd c = tb_build::features(0, tnv_pkg::FidNumQueues);
      h.model.predict_admin(c);
      h.submit(c, 0);
      h.wait_cmd(c, CtlAdminBound);
      check(c.done, $sformatf("function 1 admin command %0d not completed within %0d cycles", i, CtlAdminBound));
    end
    wait_cycles(300);
    at_new = ctl_aws_at(CtlNewVecAddr, t_msg);
    at_old = ctl_aws_at(CtlOldVecAddr, t_msg);
    note($sformatf("function 1: %0d messages at %08h (its vector 0), %0d at %08h (pool vector 100)", at_new,
                   CtlNewVecAddr, at_old, CtlOldVecAddr));
    check(at_new == 3 && at_old == 0,
          $sformatf("function 1 admin CQ: %0d MSI-X writes at %08h and %0d at %08h, expected 3 at %08h (vector 0 after the FN_CONFIG) and none at %08h",
                    at_new, CtlNewVecAddr, at_old, CtlOldVecAddr, CtlNewVecAddr, CtlOldVecAddr));
    h.check_interrupts();
    finish_checks();
  endtask
