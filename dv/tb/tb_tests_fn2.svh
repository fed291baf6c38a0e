  // All 32 functions: ranges, isolation, arbitration, shared slots and resets (enterprise build)

  localparam int FnCount = 32;
  localparam int FnLbaSpan = 65536;
  localparam longint unsigned FnStallBound = 20000;

  int unsigned fn_io_base[FnCount];
  int unsigned fn_io_count[FnCount];
  int unsigned fn_vec_base[FnCount];
  int unsigned fn_vec_count[FnCount];
  int unsigned fn_quota[FnCount];
  bit fn_valid[FnCount];
  tb_host fn_host[FnCount];
  int fn_qids[FnCount][$];
  int unsigned fn_sent[FnCount];

  // Layouts

  // 16 queues and 17 vectors each, which is exactly the pool
  function void fn_layout_equal(int unsigned quota = 32);
    for (int f = 0; f < FnCount; f++) begin
      fn_io_base[f] = 16 * f;
      fn_io_count[f] = 16;
      fn_vec_base[f] = 17 * f;
      fn_vec_count[f] = 17;
      fn_quota[f] = quota;
      fn_valid[f] = 1;
    end
  endfunction

  // Function 0 keeps its reset ranges. The others get 1 to 23 queues, one to three spare vectors
  // and quotas of 4 to 64, placed from function 31 down, so function 31 sits right above function 0.
  function void fn_layout_unequal();
    int unsigned q = 64;
    int unsigned v = 65;
    fn_io_base[0] = 0;
    fn_io_count[0] = 64;
    fn_vec_base[0] = 0;
    fn_vec_count[0] = 65;
    fn_quota[0] = 128;
    fn_valid[0] = 1;
    for (int f = FnCount - 1; f >= 1; f--) begin
      fn_io_count[f] = 1 + (7 * f) % 23;
      fn_vec_count[f] = fn_io_count[f] + 1 + f % 3;
      fn_io_base[f] = q;
      fn_vec_base[f] = v;
      fn_quota[f] = 4 + (13 * f) % 61;
      fn_valid[f] = 1;
      q += fn_io_count[f];
      v += fn_vec_count[f];
    end
    check(q <= 512 && v <= 544, $sformatf("layout: %0d queues and %0d vectors, beyond the pool", q, v));
  endfunction

  // Configuration messages

  task fn_wait_outq();
    while (be.outq.size() != 0) @(posedge vif.clk);
    wait_cycles(20);
  endtask

  task fn_send_config(int f);
    tnv_pkg::tnv_be_rsp_t r = '0;
    r.kind = tnv_pkg::BeFnConfig;
    r.fn = 5'(f);
    r.payload.fn_cfg.io_q_base = 10'(fn_io_base[f]);
    r.payload.fn_cfg.io_q_count = 10'(fn_io_count[f]);
    r.payload.fn_cfg.vec_base = 10'(fn_vec_base[f]);
    r.payload.fn_cfg.vec_count = 10'(fn_vec_count[f]);
    r.payload.fn_cfg.tag_quota = 11'(fn_quota[f]);
    r.payload.fn_cfg.valid = fn_valid[f];
    be.outq.push_back(r);
    if (fn_valid[f]) begin
      r = '0;
      r.kind = tnv_pkg::BeMsixControl;
      r.fn = 5'(f);
      r.payload.msix.msix_enable = 1;
      be.outq.push_back(r);
    end
  endtask

  // Every namespace attached to every function
  task fn_attach_all();
    foreach (be_store[n]) begin
      tnv_pkg::tnv_be_rsp_t r = '0;
      r.kind = tnv_pkg::BeNsConfig;
      r.payload.ns.ns_index = n - 1;
      r.payload.ns.valid = 1;
      r.payload.ns.nsze = be_store[n].nsze;
      r.payload.ns.lbaf.lbads = (be_store[n].block == 4096) ? 12 : 9;
      r.payload.ns.lbaf.ms = be_store[n].ms;
      r.payload.ns.attach = 32'hFFFF_FFFF;
      be.outq.push_back(r);
    end
  endtask

  task fn_configure_all();
    for (int f = 0; f < FnCount; f++) fn_send_config(f);
    fn_attach_all();
    fn_wait_outq();
  endtask

  // Host of one function, enabled with its admin queues and vector 0
  task fn_bring_up(int f, bit [2:0] ams = 0, int unsigned asq = 32, int unsigned acq = 32);
    tb_host h;
    if (f == 0) h = host;
    else begin
      tb_model m = new();
      m.ns = model.ns;
      m.ns_attached = model.ns_attached;
      h = new(host_mem, regions, m);
      h.fn = f;
      h.next_page = 64'h0000_0040_0000_0000 * longint'(f + 1);
      fn_hosts[f] = h;
    end
    h.model.io_q_count = fn_io_count[f];
    h.model.vec_count = fn_vec_count[f];
    h.model.nsq_alloc = fn_io_count[f];
    h.model.ncq_alloc = fn_io_count[f];
    fn_host[f] = h;
    fn_qids[f].delete();
    fork
      h.poll();
    join_none
    h.enable(asq, acq, 1, ams);
    fn_msix_entry(h, 0);
  endtask

  task fn_msix_entry(tb_host h, int v);
    longint unsigned a = h.alloc_pages(1) + 4 * $urandom_range(0, 1000);
    h.msix_addr[v] = a;
    h.msix_data[v] = 32'hC000_0000 | (32'(h.fn) << 16) | 32'(v);
    if (h.msix_region.exists(v)) regions.remove(h.msix_region[v]);
    h.msix_region[v] = regions.add(RegionMsix, a, 4, 0, v, h.fn);
    h.wr(RegMsixTable + 16 * v, a[31:0]);
    h.wr(RegMsixTable + 16 * v + 4, a[63:32]);
    h.wr(RegMsixTable + 16 * v + 8, h.msix_data[v]);
    h.wr(RegMsixTable + 16 * v + 12, 32'h0);
  endtask

  // Queue pair q of function f on vector vec, programmed first if new
  task fn_make_pair(int f, int q, int unsigned entries, int vec, bit ien = 1, int unsigned cq_entries = 0,
                    bit listed = 1);
    tb_host h = fn_host[f];
    tb_cmd c;
    if (cq_entries == 0) cq_entries = entries;
    if (ien && !h.msix_data.exists(vec)) fn_msix_entry(h, vec);
    c = tb_build::create_cq(q, cq_entries, vec, ien);
    h.model.predict_admin(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_cq(q, c.sqe.dptr1, cq_entries, vec, ien));
    fn_admin(h, c);
    check(c.succeeded(), $sformatf("function %0d: Create I/O CQ %0d failed", f, q));
    c = tb_build::create_sq(q, entries, q);
    h.model.predict_admin(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) void'(h.add_sq(q, c.sqe.dptr1, entries, q));
    fn_admin(h, c);
    check(c.succeeded(), $sformatf("function %0d: Create I/O SQ %0d failed", f, q));
    if (listed) fn_qids[f].push_back(q);
  endtask

  // Queue 1, the middle queue and the last queue of the function's range, the last on its last vector
  task fn_std_queues(int f, int unsigned entries = 32);
    int n = fn_io_count[f];
    int unsigned nv = fn_vec_count[f];
    fn_make_pair(f, 1, entries, 1 % nv);
    if (n >= 3) fn_make_pair(f, (n + 1) / 2, entries, ((n + 1) / 2) % nv);
    if (n >= 2) fn_make_pair(f, n, entries, nv - 1);
  endtask

  // Reads and Writes of a function on its own LBAs of namespace 2, buffers marked as its own
  function tb_cmd fn2_cmd(int f);
    tb_cmd c = random_rw(2, longint'(FnLbaSpan) * f + 16 * longint'(fn_sent[f]), 16, 8192);
    fn_sent[f]++;
    foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = f;
    return c;
  endfunction

  task fn2_traffic(int f, int count, ref tb_cmd sent[$]);
    for (int i = 0; i < count; i++) begin
      tb_cmd c = fn2_cmd(f);
      sent.push_back(c);
      fn_host[f].submit(c, fn_qids[f][i%fn_qids[f].size()]);
    end
  endtask

  // Traffic on the listed functions at once; returns when all of it has completed
  task fn_traffic_on(int fns[$], int count);
    int busy = fns.size();
    foreach (fns[i]) begin
      automatic int f = fns[i];
      fork
        begin
          tb_cmd sent[$];
          fn2_traffic(f, count, sent);
          fn_host[f].wait_idle();
          busy--;
        end
      join_none
    end
    wait (busy == 0);
  endtask

  function void fn_all(ref int fns[$]);
    fns.delete();
    for (int f = 0; f < FnCount; f++) fns.push_back(f);
  endfunction

  task fn_finish(int fns[$]);
    foreach (fns[i]) fn_host[fns[i]].wait_idle();
    wait_cycles(300);
    foreach (fns[i]) fn_host[fns[i]].check_interrupts();
  endtask

  // Completion latency of a set of commands, printed and bounded
  function void fn_latency_report(string what, tb_cmd cmds[$], longint unsigned bound, string measure = "");
    longint unsigned worst = 0;
    longint unsigned sum = 0;
    int unsigned n = 0;
    // a command still open counts with its age so far
    foreach (cmds[i]) begin
      longint unsigned age = (cmds[i].done ? cmds[i].t_done : now()) - cmds[i].t_submit;
      if (age > worst) worst = age;
      if (!cmds[i].done) continue;
      n++;
      sum += age;
    end
    note($sformatf("%s: %0d of %0d completed, latency of the completed mean %0d, worst %0d cycles counting open ones",
                   what, n, cmds.size(), n == 0 ? 0 : sum / n, worst));
    if (measure != "") $display("MEASURE %s%s %0d %0d", measure, build_suffix, worst, bound);
    check(n == cmds.size(), $sformatf("%s: %0d of %0d commands completed", what, n, cmds.size()));
    check(worst <= bound, $sformatf("%s: worst latency %0d cycles, bound %0d", what, worst, bound));
  endfunction

  // Test dispatch

  task run_fn2(string name, output bit found);
    found = 1;
    if (!TbEnterprise && name inside {"fn32_equal", "fn32_unequal", "arb_fn32_rr", "arb_fn32_wrr", "slot_delete_sq",
                                      "slot_aer_park", "slot_sgl_chase", "fn32_reset", "fn32_flr"}) begin
      fail($sformatf("%s needs the 32 functions of the enterprise build", name));
      return;
    end
    case (name)
      "fn32_equal": t_fn32(0);
      "fn32_unequal": t_fn32(1);
      "arb_fn32_rr": t_arb_fn32_rr();
      "arb_fn32_wrr": t_arb_fn32_wrr();
      "slot_delete_sq": t_slot_delete_sq();
      "slot_aer_park": t_slot_aer_park();
      "slot_sgl_chase": t_slot_sgl_chase();
      "fn32_reset": t_fn32_reset(0);
      "fn32_flr": t_fn32_reset(1);
      default: found = 0;
    endcase
  endtask

  // 32 functions with their own queues, traffic and isolation

  // Function whose I/O range holds global queue q, or -1
  function int fn_owner_of_queue(int unsigned q);
    for (int f = 0; f < FnCount; f++)
      if (fn_valid[f] && q >= fn_io_base[f] && q < fn_io_base[f] + fn_io_count[f]) return f;
    return -1;
  endfunction

  function int fn_owner_of_vector(int unsigned v);
    for (int f = 0; f < FnCount; f++)
      if (fn_valid[f] && v >= fn_vec_base[f] && v < fn_vec_base[f] + fn_vec_count[f]) return f;
    return -1;
  endfunction

  // Queue ids, vectors, doorbells and MSI-X entries just past function f's allocation. The
  // functions that own the next global queue and vector keep an AER outstanding, which must stay
  // so, and their table entries must read back unchanged.
  task fn_probe_outside(int f);
    tb_host h = fn_host[f];
    int unsigned over = fn_io_count[f] + 1;
    int unsigned nv = fn_vec_count[f];
    int gq = fn_owner_of_queue(fn_io_base[f] + fn_io_count[f]);
    int gv = fn_owner_of_vector(fn_vec_base[f] + fn_vec_count[f]);
    int free_q = 0;
    int watch[$];
    tb_cmd aer_watch[$];
    tb_cmd c, aer;
    if (gq < 0) gq = (f + 1) % FnCount;
    if (gv < 0) gv = (f + 1) % FnCount;
    watch.push_back(gq);
    if (gv != gq) watch.push_back(gv);
    foreach (watch[i]) begin
      fn_aer(fn_host[watch[i]], aer);
      aer_watch.push_back(aer);
    end
    note($sformatf("function %0d: %0d queues from %0d, %0d vectors from %0d; next queue owned by %0d, next vector by %0d", f,
                   fn_io_count[f], fn_io_base[f], nv, fn_vec_base[f], gq, gv));

    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_admin(h, c);
    check(c.dw0 == {16'(fn_io_count[f] - 1), 16'(fn_io_count[f] - 1)},
          $sformatf("function %0d Number of Queues %08h, expected %0d - 1 of each", f, c.dw0, fn_io_count[f]));
    fn_admin_expect(h, tb_build::create_cq(over, 16, 0, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    $sformatf("Create I/O CQ %0d", over));
    fn_admin_expect(h, tb_build::create_sq(over, 16, 1), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    $sformatf("Create I/O SQ %0d", over));
    fn_admin_expect(h, tb_build::delete_q(1, over), tnv_pkg::SctCmdSpecific, tnv_pkg::ScInvalidQueueId,
                    $sformatf("Delete I/O SQ %0d", over));
    for (int q = 1; q <= int'(fn_io_count[f]) && free_q == 0; q++) if (!h.cqs.exists(q)) free_q = q;
    if (free_q != 0) begin
      fn_admin_expect(h, tb_build::create_cq(free_q, 16, nv, 1), tnv_pkg::SctCmdSpecific,
                      tnv_pkg::ScInvalidInterruptVector, $sformatf("Create I/O CQ %0d on vector %0d", free_q, nv));
      fn_admin_expect(h, tb_build::create_sq(free_q, 16, over), tnv_pkg::SctCmdSpecific,
                      tnv_pkg::ScCompletionQueueInvalid, $sformatf("Create I/O SQ %0d on CQ %0d", free_q, over));
    end else note($sformatf("function %0d: every queue id in use, no Create I/O CQ probe of vector %0d", f, nv));
    fn_admin_expect(h, tb_build::features(1, tnv_pkg::FidIntVectorConfig, 32'(nv)), tnv_pkg::SctGeneric,
                    tnv_pkg::ScInvalidField, $sformatf("Set Interrupt Vector Configuration of vector %0d", nv));
    fn_admin_expect(h, tb_build::features(0, tnv_pkg::FidIntVectorConfig, 32'(nv)), tnv_pkg::SctGeneric,
                    tnv_pkg::ScInvalidField, $sformatf("Get Interrupt Vector Configuration of vector %0d", nv));

    // Doorbells past the range are absent queues of this function
    fn_aer(h, aer);
    h.wr(tb_host::sq_doorbell(over), 1);
    fn_expect_event(h, aer, tnv_pkg::AerInfoInvalidDoorbell, $sformatf("SQ %0d doorbell", over));
    fn_read_error_log(h);
    fn_aer(h, aer);
    h.wr(tb_host::cq_doorbell(over), 0);
    fn_expect_event(h, aer, tnv_pkg::AerInfoInvalidDoorbell, $sformatf("CQ %0d doorbell", over));
    fn_read_error_log(h);

    // MSI-X entry and pending bits past the range
    h.wr(RegMsixTable + 16 * nv + 8, 32'hDEAD_0000 | nv);
    h.wr(RegMsixTable + 16 * nv, 32'hDEAD_0004);
    h.wr(RegMsixTable + 16 * nv + 12, 32'h0);
    fn_rd_expect(h, RegMsixTable + 16 * nv + 8, 32'h0, $sformatf("entry %0d data past vec_count", nv));
    fn_rd_expect(h, RegMsixTable + 16 * nv, 32'h0, $sformatf("entry %0d address past vec_count", nv));
    fn_rd_expect(h, RegMsixTable + 16 * nv + 12, 32'h0, $sformatf("entry %0d control past vec_count", nv));
    if (nv % 32 != 0) begin
      bit [31:0] v;
      h.rd(RegMsixPba + 8 * (nv / 64) + 4 * ((nv % 64) / 32), v);
      check((v >> (nv % 32)) == 0, $sformatf("function %0d PBA dword of vector %0d reads %08h, bits past vec_count set",
                                              f, nv, v));
    end

    // The neighbours saw nothing
    wait_cycles(500);
    foreach (watch[i]) begin
      tb_host g = fn_host[watch[i]];
      tnv_pkg::tnv_be_rsp_t r = '0;
      bit [31:0] dw0 = tb_model::event_dw0(tnv_pkg::AerTypeNotice, 8'(f), 8'hC5);
      check(!aer_watch[i].done, $sformatf("function %0d: AER completed after function %0d's probes", watch[i], f));
      foreach (g.msix_data[v]) fn_rd_expect(g, RegMsixTable + 16 * v + 8, g.msix_data[v],
                                            $sformatf("entry %0d data after function %0d's probes", v, f));
      // a Notice of its own completes the watching AER
      r.kind = tnv_pkg::BeEventRaise;
      r.fn = 5'(watch[i]);
      r.payload.event_raise.event_type = tnv_pkg::AerTypeNotice;
      r.payload.event_raise.event_info = 8'(f);
      r.payload.event_raise.log_page = 8'hC5;
      be.outq.push_back(r);
      g.wait_cmd(aer_watch[i], 20000);
      check(aer_watch[i].done && aer_watch[i].dw0 == dw0,
            $sformatf("function %0d AER after its own Notice: DW0 %08h, expected %08h", watch[i], aer_watch[i].dw0, dw0));
    end
  endtask

  task t_fn32(bit unequal);
    int fns[$];
    int probes[$];
    knobs.stall_cycles = 100000;
    if (unequal) fn_layout_unequal();
    else fn_layout_equal();
    fn_configure_all();
    fn_all(fns);
    foreach (fns[i]) fn_bring_up(fns[i]);
    foreach (fns[i]) fn_std_queues(fns[i]);
    for (int f = 0; f < FnCount; f++)
      note($sformatf("function %0d: queues %0d to %0d, vectors %0d to %0d, quota %0d, I/O queues %p", f,
                     fn_io_base[f], fn_io_base[f] + fn_io_count[f] - 1, fn_vec_base[f],
                     fn_vec_base[f] + fn_vec_count[f] - 1, fn_quota[f], fn_qids[f]));

    // Every function at once, then the probes, then every function again
    fn_traffic_on(fns, knobs.scaled(24));
    probes = '{3, 12, 23, 31};
    foreach (probes[i]) fn_probe_outside(probes[i]);
    fn_traffic_on(fns, knobs.scaled(24));
    foreach (fns[i]) begin
      tb_host h = fn_host[fns[i]];
      foreach (h.cqs[q]) if (q != 0)
        check(h.msix_count.exists(h.cqs[q].vec) && h.msix_count[h.cqs[q].vec] != 0,
              $sformatf("function %0d vector %0d of CQ %0d sent no message", fns[i], h.cqs[q].vec, q));
    end
    fn_finish(fns);
  endtask

  // Arbitration across 32 functions

  // Fetch reads of every host, merged in cycle order
  longint unsigned log_t[$];
  int log_f[$];
  int log_sq[$];
  int log_count[$];

  function void fn_collect(int fns[$]);
    longint unsigned key[$];
    int owner[$];
    int which[$];
    int idx[$];
    log_t.delete();
    log_f.delete();
    log_sq.delete();
    log_count.delete();
    foreach (fns[i]) foreach (fn_host[fns[i]].fetches[k]) begin
      key.push_back(fn_host[fns[i]].fetches[k].t * 64 + fns[i]);
      owner.push_back(fns[i]);
      which.push_back(k);
    end
    foreach (key[i]) idx.push_back(i);
    idx.sort() with (key[item]);
    foreach (idx[i]) begin
      tb_fetch_rec r = fn_host[owner[idx[i]]].fetches[which[idx[i]]];
      log_t.push_back(r.t);
      log_f.push_back(owner[idx[i]]);
      log_sq.push_back(r.sqid);
      log_count.push_back(r.count);
    end
  endfunction

  // Longest run of SQEs of one function taken from one SQ in a row, in the window
  function int unsigned fn_longest_run(int f, longint unsigned t0, longint unsigned t1);
    int unsigned best = 0;
    int unsigned run = 0;
    int last = -1;
    foreach (log_t[i]) begin
      if (log_f[i] != f || log_t[i] < t0 || log_t[i] >= t1 || log_sq[i] == 0) continue;
      if (log_sq[i] == last) run += log_count[i];
      else run = log_count[i];
      last = log_sq[i];
      if (run > best) best = run;
    end
    return best;
  endfunction

  // Most tags held at the back end while the flag is set
  int unsigned fn_tags_most;
  bit fn_tags_watch;

  task fn_watch_tags();
    fn_tags_most = 0;
    fn_tags_watch = 1;
    fork
      while (fn_tags_watch) begin
        @(posedge vif.clk);
        if (be.busy_tags() > fn_tags_most) fn_tags_most = be.busy_tags();
      end
    join_none
  endtask

  // An admin command of function f sent into the flood: its I/O fetch reads between the doorbell
  // and the admin fetch, and its completion
  task fn_admin_first(int f, output tb_cmd c, output longint unsigned t_bell);
    c = tb_build::features(0, tnv_pkg::FidNumQueues);
    fn_host[f].model.predict_admin(c);
    fn_host[f].submit(c, 0, 0);
    fn_host[f].ring(0, t_bell);
  endtask

  function void fn_admin_first_check(int f, tb_cmd c, longint unsigned t_bell);
    longint unsigned t_fetch = 0;
    int unsigned io_between = 0;
    foreach (log_t[i]) if (log_f[i] == f && log_sq[i] == 0 && log_t[i] >= t_bell && t_fetch == 0) t_fetch = log_t[i];
    foreach (log_t[i])
      if (log_f[i] == f && log_sq[i] != 0 && log_t[i] > t_bell + 64 && log_t[i] < t_fetch) io_between++;
    note($sformatf("function %0d admin doorbell at %0d, fetched at %0d, completed at %0d, %0d I/O fetch reads of the function in between",
                   f, t_bell, t_fetch, c.t_done, io_between));
    check(t_fetch != 0, $sformatf("function %0d: admin SQE never fetched", f));
    check(io_between <= 4, $sformatf("function %0d: %0d I/O fetch reads between its admin doorbell and its admin fetch", f,
                                     io_between));
    check(c.done && c.t_done - t_bell <= FnStallBound,
          $sformatf("function %0d: admin command in the flood took %0d cycles, bound %0d", f, c.t_done - t_bell,
                    FnStallBound));
  endfunction

  // Round robin in every function with bursts of 1, 2, 4, 8 and 128 (AB 0, 1, 2, 3 and 7). With every
  // function busy, a function's share of the SQEs fetched is min(2^AB, 8) over the sum of all of them
  // (Unit interfaces, tnv_arb fetch); we accept 0.8 to 1.25 times that. Inside a function the two
  // SQs alternate with bursts of at most 2^AB and take equal shares within the same limits.
  task t_arb_fn32_rr();
    int fns[$];
    int unsigned ab[FnCount];
    int unsigned weight[FnCount];
    int unsigned per_sq[FnCount];
    int unsigned sum_weight = 0;
    int unsigned got[FnCount];
    int unsigned got_sq[FnCount][2];
    int unsigned total = 0;
    longint unsigned t0, t1, t;
    longint unsigned last_fetch[FnCount];
    tb_cmd adm[4];
    longint unsigned adm_bell[4];
    real lo = 0.0, hi = 0.0;
    int adm_fn[4] = '{5, 14, 22, 30};
    knobs.quiet();
    knobs.be_latency = 200;
    knobs.stall_cycles = 200000;
    knobs.max_cycles = 2_000_000;
    fn_layout_equal(64);
    fn_configure_all();
    fn_all(fns);
    foreach (fns[i]) begin
      int f = fns[i];
      tb_cmd c;
      ab[f] = (f % 5 == 4) ? 7 : f % 5;
      weight[f] = (1 << ab[f]) < 8 ? (1 << ab[f]) : 8;
      per_sq[f] = 60 * weight[f];
      sum_weight += weight[f];
      fn_bring_up(f);
      c = tb_build::features(1, tnv_pkg::FidArbitration, 32'(ab[f]));
      fn_admin(fn_host[f], c);
      // both SQs on one CQ without interrupts, so the completion path stays light
      begin
        tb_host h = fn_host[f];
        c = tb_build::create_cq(1, 1024, 0, 0);
        h.model.predict_admin(c);
        void'(h.add_cq(1, c.sqe.dptr1, 1024, 0, 0));
        fn_admin(h, c);
        for (int q = 1; q <= 2; q++) begin
          c = tb_build::create_sq(q, 512, 1);
          h.model.predict_admin(c);
          void'(h.add_sq(q, c.sqe.dptr1, 512, 1));
          fn_admin(h, c);
          fn_qids[f].push_back(q);
        end
      end
    end
    foreach (fns[i]) begin
      int f = fns[i];
      for (int q = 1; q <= 2; q++) for (int unsigned k = 0; k < per_sq[f]; k++) fn_host[f].place(tb_build::flush(1), q);
      fn_host[f].record_fetches = 1;
    end
    fn_watch_tags();
    foreach (fns[i]) for (int q = 1; q <= 2; q++) fn_host[fns[i]].ring(q, t);
    t0 = now();
    wait_cycles(3000);
    foreach (adm_fn[i]) fn_admin_first(adm_fn[i], adm[i], adm_bell[i]);
    foreach (fns[i]) fn_host[fns[i]].wait_idle();
    foreach (fns[i]) fn_host[fns[i]].record_fetches = 0;
    fn_tags_watch = 0;
    note($sformatf("at most %0d of %0d tags held at the back end", fn_tags_most, 1024));
    fn_collect(fns);
    foreach (adm_fn[i]) fn_admin_first_check(adm_fn[i], adm[i], adm_bell[i]);

    // window: from the last doorbell until the first function runs out of work
    foreach (log_t[i]) if (log_sq[i] != 0) last_fetch[log_f[i]] = log_t[i];
    t1 = 0;
    foreach (fns[i]) if (t1 == 0 || last_fetch[fns[i]] < t1) t1 = last_fetch[fns[i]];
    t0 += 200;
    foreach (log_t[i]) begin
      if (log_sq[i] == 0 || log_t[i] < t0 || log_t[i] >= t1) continue;
      got[log_f[i]] += log_count[i];
      got_sq[log_f[i]][log_sq[i]-1] += log_count[i];
      total += log_count[i];
    end
    note($sformatf("round robin window %0d to %0d: %0d SQEs", t0, t1, total));
    check(total >= 2000, $sformatf("window too short to judge: %0d SQEs", total));
    foreach (fns[i]) begin
      int f = fns[i];
      real expected = real'(weight[f]) / real'(sum_weight);
      real share = total == 0 ? 0.0 : real'(got[f]) / real'(total);
      real split = got_sq[f][1] == 0 ? 0.0 : real'(got_sq[f][0]) / real'(got_sq[f][1]);
      int unsigned run = fn_longest_run(f, t0, t1);
      note($sformatf("function %0d AB %0d weight %0d: expected share %0.4f measured %0.4f, SQ 1 to SQ 2 %0.2f, longest run %0d",
                     f, ab[f], weight[f], expected, share, split, run));
      if (i == 0 || share / expected < lo) lo = share / expected;
      if (i == 0 || share / expected > hi) hi = share / expected;
      check(share >= 0.8 * expected && share <= 1.25 * expected,
            $sformatf("function %0d (AB %0d): share %0.4f, expected %0.4f", f, ab[f], share, expected));
      check(split >= 0.8 && split <= 1.25, $sformatf("function %0d: SQ 1 to SQ 2 ratio %0.2f", f, split));
      check(run <= (1 << ab[f]), $sformatf("function %0d: %0d SQEs in a row from one SQ, burst is %0d", f, run,
                                           1 << ab[f]));
    end
    $display("MEASURE arb_fn32_rr_share_of_expected_min%s %0.3f 0.8", build_suffix, lo);
    $display("MEASURE arb_fn32_rr_share_of_expected_max%s %0.3f 1.25", build_suffix, hi);
    fn_finish(fns);
  endtask

  // Functions with different settings: even functions WRR with urgent (HPW 7, MPW 3, LPW 1), odd
  // functions below 24 WRR with HPW 3, MPW 1, LPW 0, functions 25 to 31 round robin, all with burst 1.
  // A WRR class takes weight + 1 picks a round (Unit interfaces, tnv_arb fetch), so high to low is 4
  // in both WRR groups and medium to low 2; we accept 0.75 to 1.33 times those. With burst 1 every
  // function takes one SQE a round, so the functions' shares are equal within the same limits. The
  // urgent SQ of a WRR function is rung after its other SQs, and until it runs dry at most
  // 8 + 1/20 of its count of the function's WRR SQEs may be fetched (the bound of arb_wrr).
  task t_arb_fn32_wrr();
    int fns[$];
    int unsigned got[FnCount];
    int unsigned cls_n[FnCount][4];
    int unsigned total = 0;
    bit wrr[FnCount];
    int unsigned hi_w[FnCount], mid_w[FnCount], lo_w[FnCount];
    int unsigned per_cls[FnCount][4];
    longint unsigned last_fetch[FnCount][5];
    longint unsigned t_bell[FnCount];
    longint unsigned t0, t1, t;
    real lo = 0.0, hi = 0.0;
    real ratio_lo = 100.0, ratio_hi = 0.0;
    knobs.quiet();
    knobs.be_latency = 200;
    knobs.stall_cycles = 200000;
    knobs.max_cycles = 2_000_000;
    fn_layout_equal(64);
    fn_configure_all();
    fn_all(fns);
    foreach (fns[i]) begin
      int f = fns[i];
      tb_host h;
      tb_cmd c;
      wrr[f] = f < 25;
      hi_w[f] = f % 2 == 0 ? 7 : 3;
      mid_w[f] = f % 2 == 0 ? 3 : 1;
      lo_w[f] = f % 2 == 0 ? 1 : 0;
      fn_bring_up(f, wrr[f] ? 3'b001 : 3'b000);
      h = fn_host[f];
      c = tb_build::features(1, tnv_pkg::FidArbitration, {8'(hi_w[f]), 8'(mid_w[f]), 8'(lo_w[f]), 8'h00});
      fn_admin(h, c);
      c = tb_build::create_cq(1, 1024, 0, 0);
      h.model.predict_admin(c);
      void'(h.add_cq(1, c.sqe.dptr1, 1024, 0, 0));
      fn_admin(h, c);
      // SQ q has class q - 1: urgent, high, medium, low
      for (int q = 1; q <= 4; q++) begin
        c = tb_build::create_sq(q, 512, 1, 2'(q - 1));
        h.model.predict_admin(c);
        void'(h.add_sq(q, c.sqe.dptr1, 512, 1));
        fn_admin(h, c);
        fn_qids[f].push_back(q);
      end
      // counts sized so that the three classes run dry together, 320 SQEs a function
      per_cls[f][0] = 40;
      per_cls[f][1] = 280 * (hi_w[f] + 1) / (hi_w[f] + mid_w[f] + lo_w[f] + 3);
      per_cls[f][2] = 280 * (mid_w[f] + 1) / (hi_w[f] + mid_w[f] + lo_w[f] + 3);
      per_cls[f][3] = 280 * (lo_w[f] + 1) / (hi_w[f] + mid_w[f] + lo_w[f] + 3);
      if (!wrr[f]) per_cls[f] = '{80, 80, 80, 80};
    end
    foreach (fns[i]) begin
      int f = fns[i];
      for (int q = 1; q <= 4; q++) for (int k = 0; k < int'(per_cls[f][q-1]); k++) fn_host[f].place(tb_build::flush(1), q);
      fn_host[f].record_fetches = 1;
    end
    fn_watch_tags();
    foreach (fns[i]) for (int q = 2; q <= 4; q++) fn_host[fns[i]].ring(q, t);
    t0 = now();
    wait_cycles(300);
    foreach (fns[i]) fn_host[fns[i]].ring(1, t_bell[fns[i]]);
    foreach (fns[i]) fn_host[fns[i]].wait_idle();
    foreach (fns[i]) fn_host[fns[i]].record_fetches = 0;
    fn_tags_watch = 0;
    note($sformatf("at most %0d of %0d tags held at the back end", fn_tags_most, 1024));
    fn_collect(fns);
    foreach (log_t[i]) last_fetch[log_f[i]][log_sq[i]] = log_t[i];

    // urgent first inside each WRR function
    foreach (fns[i]) begin
      int f = fns[i];
      int unsigned urgent_n = 0, other_n = 0;
      if (!wrr[f]) continue;
      foreach (log_t[k]) begin
        if (log_f[k] != f || log_sq[k] == 0 || log_t[k] <= t_bell[f] + 64 || log_t[k] >= last_fetch[f][1]) continue;
        if (log_sq[k] == 1) urgent_n += log_count[k];
        else other_n += log_count[k];
      end
      note($sformatf("function %0d urgent window: %0d urgent SQEs, %0d WRR SQEs", f, urgent_n, other_n));
      check(urgent_n > 0 && other_n <= 8 + urgent_n / 20,
            $sformatf("function %0d urgent window: %0d WRR SQEs beside %0d urgent ones", f, other_n, urgent_n));
    end

    // class ratios inside each WRR function, from its urgent SQ running dry to its first class running dry
    foreach (fns[i]) begin
      int f = fns[i];
      longint unsigned end_f = 0;
      real r_high, r_med;
      if (!wrr[f]) continue;
      for (int q = 2; q <= 4; q++) if (end_f == 0 || last_fetch[f][q] < end_f) end_f = last_fetch[f][q];
      foreach (log_t[k]) begin
        if (log_f[k] != f || log_sq[k] < 2 || log_t[k] <= last_fetch[f][1] || log_t[k] >= end_f) continue;
        cls_n[f][log_sq[k]-1] += log_count[k];
      end
      r_high = cls_n[f][3] == 0 ? 0.0 : real'(cls_n[f][1]) / real'(cls_n[f][3]);
      r_med = cls_n[f][3] == 0 ? 0.0 : real'(cls_n[f][2]) / real'(cls_n[f][3]);
      note($sformatf("function %0d weights %0d/%0d/%0d: high %0d medium %0d low %0d, ratios %0.2f %0.2f, expected %0.2f %0.2f",
                     f, hi_w[f], mid_w[f], lo_w[f], cls_n[f][1], cls_n[f][2], cls_n[f][3], r_high, r_med,
                     real'(hi_w[f] + 1) / real'(lo_w[f] + 1), real'(mid_w[f] + 1) / real'(lo_w[f] + 1)));
      if (r_high * (lo_w[f] + 1) / (hi_w[f] + 1) < ratio_lo) ratio_lo = r_high * (lo_w[f] + 1) / (hi_w[f] + 1);
      if (r_high * (lo_w[f] + 1) / (hi_w[f] + 1) > ratio_hi) ratio_hi = r_high * (lo_w[f] + 1) / (hi_w[f] + 1);
      check(cls_n[f][3] >= 10, $sformatf("function %0d: WRR window too short, %0d low SQEs", f, cls_n[f][3]));
      check(r_high >= 0.75 * (hi_w[f] + 1) / (lo_w[f] + 1) && r_high <= 1.33 * (hi_w[f] + 1) / (lo_w[f] + 1),
            $sformatf("function %0d: high to low %0.2f", f, r_high));
      check(r_med >= 0.75 * (mid_w[f] + 1) / (lo_w[f] + 1) && r_med <= 1.33 * (mid_w[f] + 1) / (lo_w[f] + 1),
            $sformatf("function %0d: medium to low %0.2f", f, r_med));
    end

    // equal shares across functions while all are busy
    t1 = 0;
    foreach (fns[i]) begin
      longint unsigned last_any = 0;
      for (int q = 1; q <= 4; q++) if (last_fetch[fns[i]][q] > last_any) last_any = last_fetch[fns[i]][q];
      if (t1 == 0 || last_any < t1) t1 = last_any;
    end
    foreach (log_t[k]) begin
      if (log_sq[k] == 0 || log_t[k] <= t0 + 400 || log_t[k] >= t1) continue;
      got[log_f[k]] += log_count[k];
      total += log_count[k];
    end
    note($sformatf("function window %0d to %0d: %0d SQEs", t0 + 400, t1, total));
    check(total >= 1000, $sformatf("function window too short to judge: %0d SQEs", total));
    foreach (fns[i]) begin
      real share = total == 0 ? 0.0 : real'(got[fns[i]]) * FnCount / real'(total);
      note($sformatf("function %0d (%s): %0.3f of an equal share", fns[i], wrr[fns[i]] ? "WRR" : "RR", share));
      if (i == 0 || share < lo) lo = share;
      if (i == 0 || share > hi) hi = share;
      check(share >= 0.75 && share <= 1.33, $sformatf("function %0d: %0.3f of an equal share", fns[i], share));
    end
    $display("MEASURE arb_fn32_wrr_high_to_low_of_weights_min%s %0.3f 0.75", build_suffix, ratio_lo);
    $display("MEASURE arb_fn32_wrr_high_to_low_of_weights_max%s %0.3f 1.33", build_suffix, ratio_hi);
    $display("MEASURE arb_fn32_wrr_share_of_equal_min%s %0.3f 0.75", build_suffix, lo);
    $display("MEASURE arb_fn32_wrr_share_of_equal_max%s %0.3f 1.33", build_suffix, hi);
    fn_finish(fns);
  endtask

  // Shared slots

  // Reads of function f at LBAs held by a back-end lock until the test lifts it
  function tb_be_lock fn_hold_lbas(int f);
    tb_be_lock l = new();
    l.owner = -1;
    l.partner = -1;
    l.nsid = 2;
    l.lo = longint'(FnLbaSpan) * f * 512;
    l.hi = longint'(FnLbaSpan) * (f + 1) * 512;
    be.locks.push_back(l);
    return l;
  endfunction

  function void fn_release_lbas(tb_be_lock l);
    foreach (be.locks[i]) if (be.locks[i] == l) begin
      be.locks.delete(i);
      break;
    end
  endfunction

  // Admin and I/O work of the other functions while one function fills a shared slot
  tb_cmd fn_watch_io[$];

  // Admin command whose loss fails the test without stopping it, so that the report still prints
  task fn_admin_bounded(tb_host h, tb_cmd c);
    h.model.predict_admin(c);
    h.submit(c, 0);
    h.wait_cmd(c, 2 * FnStallBound);
  endtask

  // Waits until every command is done or nothing has completed for limit cycles
  task fn_wait_done(tb_cmd cmds[$], longint unsigned limit);
    longint unsigned t_last = now();
    int unsigned open = cmds.size();
    while (open != 0 && now() - t_last < limit) begin
      int unsigned n = 0;
      @(posedge vif.clk);
      foreach (cmds[i]) if (!cmds[i].done) n++;
      if (n < open) t_last = now();
      open = n;
    end
  endtask
  tb_cmd fn_watch_adm[$];

  task fn_others_run(int others[$], int count);
    int busy = others.size();
    foreach (others[i]) begin
      automatic int f = others[i];
      fork
        begin
          tb_cmd c;
          tb_cmd sent[$];
          fn2_traffic(f, count, sent);
          foreach (sent[k]) fn_watch_io.push_back(sent[k]);
          c = tb_build::features(0, tnv_pkg::FidNumQueues);
          fn_watch_adm.push_back(c);
          fn_admin_bounded(fn_host[f], c);
          c = tb_build::features(0, tnv_pkg::FidArbitration);
          fn_watch_adm.push_back(c);
          fn_admin_bounded(fn_host[f], c);
          fn_wait_done(sent, 2 * FnStallBound);
          busy--;
        end
      join_none
    end
    wait (busy == 0);
  endtask

  // Nine Delete I/O SQ commands of function 4 wait on SQs whose reads the back end holds and whose
  // CQs have no credit left, while functions 9 and 20 run admin and I/O work, a Delete of their own
  // included. The others must finish within FnStallBound cycles of submission.
  task t_slot_delete_sq();
    int users[$] = '{0, 4, 9, 20};
    int others[$] = '{9, 20};
    int f = 4;
    int nsq = 9;
    tb_host h;
    tb_be_lock l;
    tb_cmd held[$];
    tb_cmd deletes[$];
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    foreach (users[i]) fn_bring_up(users[i]);
    foreach (others[i]) fn_std_queues(others[i]);
    fn_make_pair(others[0], 2, 16, 2, 1, 0, 0);
    h = fn_host[f];
    // CQs of 4 entries take 3 commands each
    for (int q = 1; q <= nsq; q++) fn_make_pair(f, q, 16, q, 1, 4);
    l = fn_hold_lbas(f);
    for (int q = 1; q <= nsq; q++) begin
      for (int k = 0; k < 5; k++) begin
        tb_cmd c = tb_build::read(2, longint'(FnLbaSpan) * f + 16 * fn_sent[f], 4);
        fn_sent[f]++;
        foreach (c.region_ids[j]) regions.by_id[c.region_ids[j]].fn = f;
        // two more than the CQ takes stay unfetched and are dropped by the Delete
        if (k < 3) begin
          c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortSqDeleted);
          held.push_back(c);
        end else c.no_completion = 1;
        h.submit(c, q, k == 4);
      end
    end
    wait_cycles(3000);
    check(be.busy_tags() >= 3 * nsq, $sformatf("%0d tags at the back end, expected the %0d held reads", be.busy_tags(),
                                              3 * nsq));
    for (int q = 1; q <= nsq; q++) begin
      tb_cmd c = tb_build::delete_q(1, q);
      h.model.predict_admin(c);
      deletes.push_back(c);
      h.submit(c, 0);
    end
    wait_cycles(2000);
    foreach (deletes[i]) check(!deletes[i].done, $sformatf("function %0d Delete I/O SQ %0d completed with its reads held",
                                                           f, i + 1));

    // the other functions, a Delete of an idle SQ of theirs included
    fork
      fn_others_run(others, 40);
      begin
        tb_cmd c = tb_build::delete_q(1, 2);
        fn_watch_adm.push_back(c);
        fn_admin_bounded(fn_host[others[0]], c);
        if (c.succeeded()) fn_host[others[0]].drop_sq(2);
      end
    join
    fn_latency_report("functions 9 and 20, I/O beside nine waiting Deletes", fn_watch_io, FnStallBound,
                      "slot_delete_sq_other_io_worst_cycles");
    fn_latency_report("functions 9 and 20, admin beside nine waiting Deletes", fn_watch_adm, FnStallBound,
                      "slot_delete_sq_other_admin_worst_cycles");

    // lift the hold: every read completes aborted, then its Delete
    fn_release_lbas(l);
    foreach (deletes[i]) h.wait_cmd(deletes[i], 50000);
    foreach (held[i]) h.wait_cmd(held[i], 50000);
    foreach (deletes[i]) begin
      longint unsigned last = 0;
      // entry write cycles, since the host may take the two CQs' entries in either order
      foreach (held[k]) if (held[k].sqid == i + 1 && held[k].t_cqe > last) last = held[k].t_cqe;
      check(deletes[i].done && deletes[i].t_cqe > last,
            $sformatf("function %0d Delete I/O SQ %0d: its CQE written at %0d, its SQ's last CQE at %0d", f, i + 1,
                      deletes[i].t_cqe, last));
    end
    for (int q = 1; q <= nsq; q++) h.drop_sq(q);
    fn_finish(users);
  endtask

  // Functions 6 and 13 each park four AER completions behind a full admin CQ, eight in all, while
  // functions 0 and 21 run admin and I/O work. AERL 3 allows four per function, so two functions
  // are needed to pass four.
  task t_slot_aer_park();
    int users[$] = '{0, 6, 13, 21};
    int parkers[$] = '{6, 13};
    int others[$] = '{0, 21};
    bit [2:0] types[4] = '{tnv_pkg::AerTypeError, tnv_pkg::AerTypeSmart, tnv_pkg::AerTypeNotice, tnv_pkg::AerTypeVendor};
    tb_cmd aers[int][$];
    tb_cmd fillers[$];
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    foreach (users[i]) fn_bring_up(users[i], 0, 32, parkers[0] == users[i] || parkers[1] == users[i] ? 4 : 32);
    foreach (others[i]) fn_std_queues(others[i]);

    // four AERs each, then three entries that fill the admin CQ of 4, then four events
    foreach (parkers[i]) begin
      int f = parkers[i];
      tb_host h = fn_host[f];
      for (int k = 0; k < 4; k++) begin
        tb_cmd a = tb_build::aer();
        h.model.predict_admin(a);
        h.submit(a, 0);
        aers[f].push_back(a);
        wait_cycles(200);
      end
      h.cqs[0].stalled = 1;
      for (int k = 0; k < 3; k++) begin
        tb_cmd c = tb_build::features(0, tnv_pkg::FidNumQueues);
        h.model.predict_admin(c);
        h.submit(c, 0);
        fillers.push_back(c);
      end
    end
    wait_cycles(2000);
    foreach (parkers[i]) check(fn_host[parkers[i]].cqs[0].held == 3,
                               $sformatf("function %0d admin CQ holds %0d entries, expected 3", parkers[i],
                                         fn_host[parkers[i]].cqs[0].held));
    foreach (parkers[i])
      for (int k = 0; k < 4; k++) begin
        tnv_pkg::tnv_be_rsp_t r = '0;
        r.kind = tnv_pkg::BeEventRaise;
        r.fn = 5'(parkers[i]);
        r.payload.event_raise.event_type = types[k];
        r.payload.event_raise.event_info = 8'(16 * parkers[i] + k);
        r.payload.event_raise.log_page = 8'(8'hC0 + k);
        be.outq.push_back(r);
        fn_wait_outq();
        wait_cycles(100);
      end
    wait_cycles(500);

    fn_others_run(others, 40);
    fn_latency_report("functions 0 and 21, I/O beside eight parked AER completions", fn_watch_io, FnStallBound,
                      "slot_aer_park_other_io_worst_cycles");
    fn_latency_report("functions 0 and 21, admin beside eight parked AER completions", fn_watch_adm, FnStallBound,
                      "slot_aer_park_other_admin_worst_cycles");

    // release the admin CQs: the fillers, then every AER with its event
    foreach (parkers[i]) fn_host[parkers[i]].release_cq(0);
    foreach (fillers[i]) fn_host[parkers[0]].wait_cmd(fillers[i], 20000);
    foreach (parkers[i]) begin
      int f = parkers[i];
      for (int k = 0; k < aers[f].size(); k++) begin
        bit [31:0] dw0 = tb_model::event_dw0(types[k], 8'(16 * f + k), 8'(8'hC0 + k));
        fn_host[f].wait_cmd(aers[f][k], 20000);
        check(aers[f][k].done && aers[f][k].dw0 == dw0,
              $sformatf("function %0d AER %0d: done %0d DW0 %08h, expected %08h", f, k, aers[f][k].done, aers[f][k].dw0,
                        dw0));
      end
    end
    fn_finish(users);
  endtask

  // Function 7 sends 28 SGL Reads whose segment descriptor points at itself, enough to fill its
  // walks, the chase tokens and the queue of deferred walks. Functions 15 and 26 then run PRP
  // Reads and Writes and SGL Reads and Writes with segment chains, with exact data, each of which
  // must complete within FnStallBound cycles.
  task t_slot_sgl_chase();
    int users[$] = '{0, 7, 15, 26};
    int others[$] = '{15, 26};
    int f = 7;
    tb_cmd loops[$];
    int busy;
    knobs.quiet();
    knobs.host_latency = 400;
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    foreach (users[i]) fn_bring_up(users[i]);
    foreach (users[i]) fn_std_queues(users[i], 64);
    for (int i = 0; i < 28; i++) begin
      longint unsigned seg = tb_sgl::segment_room(1);
      tb_cmd c = tb_sgl::command("sgl_loop", tnv_pkg::OpcRead, 2, longint'(FnLbaSpan) * f + 16 * fn_sent[f], 8);
      fn_sent[f]++;
      tb_sgl::write_desc(host.mem, seg, tb_sgl::desc(seg, SglDescBytes, SglSegment));
      tb_sgl::attach(c, tb_sgl::desc(seg, SglDescBytes, SglSegment), 1);
      foreach (c.region_ids[k]) regions.by_id[c.region_ids[k]].fn = f;
      loops.push_back(c);
      fn_host[f].submit(c, fn_qids[f][i%fn_qids[f].size()]);
    end
    wait_cycles(3000);

    busy = others.size();
    foreach (others[i]) begin
      automatic int g = others[i];
      fork
        begin
          for (int k = 0; k < 40; k++) begin
            tb_cmd c;
            longint unsigned lba = longint'(FnLbaSpan) * g + 16 * fn_sent[g];
            fn_sent[g]++;
            case (k % 4)
              0: c = tb_build::read(2, lba, 8);
              1: c = tb_build::write(2, lba, 8);
              2: c = tb_sgl::rw(tnv_pkg::OpcRead, 2, lba, 8, 12, 4);
              default: c = tb_sgl::rw(tnv_pkg::OpcWrite, 2, lba, 8, 12, 4);
            endcase
            foreach (c.region_ids[j]) regions.by_id[c.region_ids[j]].fn = g;
            fn_watch_io.push_back(c);
            fn_host[g].submit(c, fn_qids[g][k%fn_qids[g].size()]);
          end
          fn_host[g].wait_idle();
          busy--;
        end
      join_none
    end
    wait (busy == 0);
    fn_latency_report("functions 15 and 26, PRP and SGL beside 28 looping SGLs", fn_watch_io, FnStallBound,
                      "slot_sgl_chase_other_worst_cycles");
    begin
      int unsigned open = 0;
      foreach (loops[i]) if (!loops[i].done) open++;
      note($sformatf("function %0d: %0d of %0d looping SGLs still open when the others finished", f, open, loops.size()));
    end
    fn_host[f].wait_idle();
    fn_finish(users);
  endtask

  // Controller reset or FLR of function 19 while functions 0, 3, 11, 27 and 31 run traffic
  task t_fn32_reset(bit flr);
    int users[$] = '{0, 3, 11, 19, 27, 31};
    int runners[$] = '{0, 3, 11, 27, 31};
    int f = 19;
    tb_host h;
    tb_cmd sent[$];
    int unsigned flushes[int];
    bit [31:0] v;
    bit [31:0] aqa = 0;
    longint unsigned t_cc;
    int running;
    knobs.stall_cycles = 100000;
    fn_layout_equal(64);
    fn_configure_all();
    foreach (users[i]) fn_bring_up(users[i]);
    foreach (users[i]) fn_std_queues(users[i]);
    h = fn_host[f];
    knobs.be_latency = 2500;
    running = runners.size();
    foreach (runners[i]) begin
      automatic int g = runners[i];
      fork
        begin
          tb_cmd s[$];
          fn2_traffic(g, knobs.scaled(120), s);
          fn_host[g].wait_idle();
          running--;
        end
      join_none
    end
    fn2_traffic(f, knobs.scaled(60), sent);
    wait_cycles(1500);
    foreach (runners[i]) flushes[runners[i]] = be.n_flush.exists(runners[i]) ? be.n_flush[runners[i]] : 0;
    if (flr) begin
      flr_under_traffic(h, aqa);
      check_reset_values(h, "after FLR", aqa);
    end else begin
      clear_enable(h, t_cc);
      wait_rdy_low(h, t_cc, v);
      check(v == 32'h0, $sformatf("function %0d CSTS %08h after its controller reset", f, v));
    end
    foreach (runners[i]) begin
      int g = runners[i];
      fn_rd_expect(fn_host[g], RegCsts, 32'h1, $sformatf("CSTS while function %0d was reset", f));
      check((be.n_flush.exists(g) ? be.n_flush[g] : 0) == flushes[g],
            $sformatf("FLUSH of function %0d during the reset of function %0d", g, f));
    end
    disarm_reset(f);
    settle_writes(sent);
    h.forget_all();

    // the reset function again, beside the others
    knobs.be_latency = 200;
    if (flr) msix_control_fn(f, 1, 0);
    h.msix_data.delete();
    h.msix_addr.delete();
    h.enable(32, 32);
    fn_msix_entry(h, 0);
    fn_qids[f].delete();
    fn_std_queues(f);
    sent.delete();
    fn2_traffic(f, 40, sent);
    h.wait_idle();
    wait (running == 0);
    note($sformatf("function %0d ran %0d commands after its %s; the others finished", f, sent.size(),
                   flr ? "FLR" : "controller reset"));
    fn_finish(users);
  endtask
