// Host driver: registers, queues, submission, completion and MSI-X

class tb_axil_op;
  bit write;
  int unsigned addr;
  bit [31:0] data;
  bit [3:0] strb = 4'hF;
  int fn;
  bit [1:0] resp;
  bit aborted;
  bit hold;
  bit finished;
  longint unsigned t_w;
  // cycle the access was taken, for reads and writes alike
  longint unsigned t_a;
  // function whose reset this write starts, armed in the cycle it is taken
  int arm_reset = -1;
endclass

mailbox #(tb_axil_op) axil_mb = new();
bit axil_preload;

class tb_sq_state;
  int qid;
  longint unsigned base;
  int unsigned size;
  int unsigned tail;
  int unsigned sqhd;
  int unsigned ring_count;
  int unsigned rung;
  int cqid;
  int region;
  tb_cmd slot_cmd[];
  bit returned[];
  int unsigned error_returns[];
  bit read_ok[];
  bit [15:0] next_cid;
endclass

class tb_cq_state;
  int qid;
  longint unsigned base;
  int unsigned size;
  int unsigned head;
  bit phase;
  int vec;
  bit ien;
  bit stalled;
  bit hold_doorbell;
  int region;
  int unsigned entries;
  int unsigned entries_since_msi;
  // entries written and not yet released by a head doorbell the host has sent
  int unsigned held;
  int unsigned released_head;
  int unsigned full_seen;
endclass

// One SQE fetch read as the host memory port saw its address
class tb_fetch_rec;
  longint unsigned t;
  int sqid;
  int unsigned slot;
  int unsigned count;
endclass

class tb_host;
  tb_sparse_mem mem;
  tb_region_map regions;
  tb_model model;
  int fn;

  tb_sq_state sqs[int];
  tb_cq_state cqs[int];
  tb_cmd outstanding[bit [31:0]];
  tb_cmd finished[$];
  int unsigned completions;
  longint unsigned last_progress;
  longint unsigned next_page = 64'h0000_0040_0000_0000;
  bit poll_enable = 1;
  bit poll_running;
  bit allow_cfs;
  bit verbose;
  // set by a test while the function is in FLR, where every access gets SLVERR
  bit in_flr;

  // MSI-X
  longint unsigned msix_addr[int];
  bit [31:0] msix_data[int];
  int unsigned msix_count[int];
  int msix_region[int];
  int unsigned vec_pending[int];
  // what the host has told the block through the mask bits and MSIX_CONTROL
  bit msix_masked[int];
  bit msix_fn_mask;
  bit msix_off;
  int unsigned masked_entries[int];

  // SQE fetch reads, recorded when a test asks for them
  bit record_fetches;
  // host reads of data and PRP lists, by command
  bit record_reads;
  longint unsigned list_ar_t[int][$];
  longint unsigned data_ar_t[int][$];
  longint unsigned data_beat_t[int];
  tb_fetch_rec fetches[$];

  // status of corrupted commands against the model
  int unsigned corrupt_total;
  int unsigned corrupt_miss;

  // latest entries of interest
  tnv_pkg::tnv_cqe_t last_entry;

  function new(tb_sparse_mem mem, tb_region_map regions, tb_model model);
    this.mem = mem;
    this.regions = regions;
    this.model = model;
  endfunction

  // Register access

  task reg_op(tb_axil_op op);
    longint unsigned t0 = now();
    axil_mb.put(op);
    while (!op.finished) begin
      @(posedge vif.clk);
      if (now() - t0 > 5000) begin
        fail($sformatf("register %s at %04h not answered in 5000 cycles", op.write ? "write" : "read", op.addr));
        stop_now = 1;
        wait (0);
      end
    end
  endtask

  task reg_write(int unsigned addr, bit [31:0] data, output longint unsigned t_w);
    tb_axil_op op = new();
    if (trace) note($sformatf("register write %04h = %08h", addr, data));
    op.write = 1;
    op.addr = addr;
    op.data = data;
    op.fn = fn;
    if (cover_points != null) cover_points.doorbell(this, addr, data);
    reg_op(op);
    t_w = op.t_w;
    if (op.resp != tnv_pkg::AxiRespOkay && !op.aborted && !(in_flr && op.resp == tnv_pkg::AxiRespSlverr))
      fail($sformatf("register write %04h answered %0d", addr, op.resp));
  endtask

  task wr(int unsigned addr, bit [31:0] data);
    longint unsigned t;
    reg_write(addr, data, t);
  endtask

  task rd(int unsigned addr, output bit [31:0] data);
    tb_axil_op op = new();
    op.write = 0;
    op.addr = addr;
    op.fn = fn;
    reg_op(op);
    data = op.data;
    if (op.resp != tnv_pkg::AxiRespOkay && !op.aborted)
      fail($sformatf("register read %04h answered %0d", addr, op.resp));
  endtask

  // Host pages, spaced apart so that a stray access lands outside every region
  function longint unsigned alloc_pages(int unsigned n);
    longint unsigned p = next_page;
    next_page += longint'(n + 1 + $urandom_range(0, 3)) * 4096;
    return p;
  endfunction

  static function int unsigned sq_doorbell(int qid);
    return RegDoorbell + 8 * qid;
  endfunction

  static function int unsigned cq_doorbell(int qid);
    return RegDoorbell + 8 * qid + 4;
  endfunction

  // Queue bookkeeping

  function tb_sq_state add_sq(int qid, longint unsigned base, int unsigned size, int cqid);
    tb_sq_state s = new();
    s.qid = qid;
    s.base = base;
    s.size = size;
    s.cqid = cqid;
    s.slot_cmd = new[size];
    s.returned = new[size];
    s.error_returns = new[size];
    s.read_ok = new[size];
    s.next_cid = $urandom_range(0, 1000);
    s.region = regions.add(RegionSq, base, longint'(size) * 64, qid, 0, fn);
    sqs[qid] = s;
    return s;
  endfunction

  function tb_cq_state add_cq(int qid, longint unsigned base, int unsigned size, int vec, bit ien);
    tb_cq_state c = new();
    c.qid = qid;
    c.base = base;
    c.size = size;
    c.phase = 1;
    c.vec = vec;
    c.ien = ien;
    c.region = regions.add(RegionCq, base, longint'(size) * 16, qid, 0, fn);
    for (int unsigned i = 0; i < size; i++) mem.write_line(base + 16 * i, '0, 64'hFFFF << (16 * (i % 4)));
    cqs[qid] = c;
    return c;
  endfunction

  function void drop_sq(int qid);
    if (!sqs.exists(qid)) return;
    regions.remove(sqs[qid].region);
    sqs.delete(qid);
  endfunction

  function void drop_cq(int qid);
    if (!cqs.exists(qid)) return;
    regions.remove(cqs[qid].region);
    cqs.delete(qid);
  endfunction

  function void forget_all();
    vec_pending.delete();
    foreach (outstanding[k]) release_cmd(outstanding[k]);
    outstanding.delete();
    foreach (sqs[q]) regions.remove(sqs[q].region);
    foreach (cqs[q]) regions.remove(cqs[q].region);
    sqs.delete();
    cqs.delete();
  endfunction

  // Controller enable

  task enable(int unsigned asq_entries = 32, int unsigned acq_entries = 32, bit expect_ready = 1,
              bit [2:0] ams = 0);
    longint unsigned asq = alloc_pages((asq_entries * 64 + 4095) / 4096);
    longint unsigned acq = alloc_pages((acq_entries * 16 + 4095) / 4096);
    bit [31:0] csts;
    longint unsigned t0;
    forget_all();
    void'(add_sq(0, asq, asq_entries, 0));
    void'(add_cq(0, acq, acq_entries, 0, 1));
    model.set_admin(asq_entries, acq_entries);
    wr(RegAqa, {4'h0, 12'(acq_entries - 1), 4'h0, 12'(asq_entries - 1)});
    wr(RegAsq, asq[31:0]);
    wr(RegAsq + 4, asq[63:32]);
    wr(RegAcq, acq[31:0]);
    wr(RegAcq + 4, acq[63:32]);
    // IOCQES 4, IOSQES 6, CSS NVM, MPS 4 KiB, arbitration from ams
    wr(RegCc, 32'h0046_0001 | (32'(ams) << 11));
    t0 = now();
    do begin
      rd(RegCsts, csts);
      if (csts[1] && !allow_cfs) begin
        fail("CSTS.CFS set while enabling");
        break;
      end
    end while (!csts[0] && now() - t0 < 20000);
    if (expect_ready) begin
      check(csts[0], $sformatf("CSTS.RDY after CC.EN (CSTS %08h)", csts));
      if (!csts[0]) begin
        stop_now = 1;
        wait (0);
      end
    end
    note($sformatf("enable: CSTS %08h after %0d cycles", csts, now() - t0));
    last_progress = now();
  endtask

  task disable_controller(output bit [31:0] csts);
    longint unsigned t0;
    wr(RegCc, 32'h0046_0000);
    t0 = now();
    do rd(RegCsts, csts); while (csts[0] && now() - t0 < 50000);
    check(!csts[0], $sformatf("CSTS.RDY clears after CC.EN cleared (CSTS %08h)", csts));
  endtask

  // MSI-X table entries point at host addresses that the host watches
  task setup_msix(int unsigned vectors);
    for (int v = 0; v < int'(vectors); v++) begin
      longint unsigned a = alloc_pages(1) + 4 * $urandom_range(0, 1000);
      msix_addr[v] = a;
      msix_data[v] = 32'hC0DE_0000 | v;
      if (msix_region.exists(v)) regions.remove(msix_region[v]);
      msix_region[v] = regions.add(RegionMsix, a, 4, 0, v, fn);
      wr(RegMsixTable + 16 * v, a[31:0]);
      wr(RegMsixTable + 16 * v + 4, a[63:32]);
      wr(RegMsixTable + 16 * v + 8, msix_data[v]);
      wr(RegMsixTable + 16 * v + 12, 32'h0);
    end
  endtask

  // Submission

  function int unsigned sq_free(tb_sq_state s);
    return s.size - 1 - ((s.tail - s.sqhd + s.size) % s.size);
  endfunction

  function bit [15:0] new_cid(tb_sq_state s);
    bit [15:0] cid;
    do begin
      cid = s.next_cid++;
    end while (cid == 16'hFFFF || outstanding.exists({16'(s.qid), cid}));
    return cid;
  endfunction

  // Place the command in the next slot; the doorbell is rung separately
  task place(tb_cmd c, int sqid);
    tb_sq_state s;
    longint unsigned t0 = now();
    if (!sqs.exists(sqid)) begin
      fail($sformatf("%s: SQ %0d does not exist on the host", c.describe(), sqid));
      stop_now = 1;
      wait (0);
    end
    s = sqs[sqid];
    // a full SQ whose last entries were never announced must be rung first
    if (sq_free(s) == 0 && s.rung != s.tail) begin
      longint unsigned t;
      ring(sqid, t);
    end
    while (sq_free(s) == 0) begin
      @(posedge vif.clk);
      if (now() - t0 > knobs.stall_cycles) begin
        fail($sformatf("SQ %0d never frees a slot", sqid));
        stop_now = 1;
        wait (0);
      end
    end
    c.sqid = sqid;
    c.slot = s.tail;
    if (c.admin && c.sqe.opc == tnv_pkg::OpcAbort && cover_points != null)
      c.abort_stage = cover_points.abort_stage(this, c);
    if (!c.fixed_cid && (!c.exp_cid_ffff || c.sqe.cid == 0)) c.sqe.cid = new_cid(s);
    mem.write_line(s.base + 64 * s.tail, c.sqe, '1);
    s.slot_cmd[s.tail] = c;
    s.returned[s.tail] = 0;
    s.error_returns[s.tail] = 0;
    s.read_ok[s.tail] = 0;
    s.tail = (s.tail + 1) % s.size;
    c.submitted = 1;
    c.t_submit = now();
    if (!c.no_completion) outstanding[{16'(sqid), c.sqe.cid}] = c;
  endtask

  task ring(int sqid, output longint unsigned t_w);
    tb_sq_state s = sqs[sqid];
    s.rung = s.tail;
    reg_write(sq_doorbell(sqid), s.tail, t_w);
    s.ring_count++;
  endtask

  task submit(tb_cmd c, int sqid, bit do_ring = 1);
    longint unsigned t;
    place(c, sqid);
    if (do_ring) begin
      ring(sqid, t);
      c.t_doorbell = t;
    end
  endtask

  // Completion handling

  task poll();
    poll_running = 1;
    forever begin
      int ids[$];
      @(posedge vif.clk);
      if (!poll_enable) continue;
      foreach (cqs[q]) ids.push_back(q);
      foreach (ids[n]) begin
        int q = ids[n];
        tb_cq_state c;
        int unsigned taken = 0;
        if (!cqs.exists(q)) continue;
        c = cqs[q];
        if (c.stalled) continue;
        while (1) begin
          bit [511:0] line = mem.read_line(c.base + 16 * c.head);
          tnv_pkg::tnv_cqe_t e = line[128*((c.head)%4)+:128];
          if (e.phase != c.phase) break;
          take_entry(c, e);
          c.head++;
          if (c.head == c.size) begin
            c.head = 0;
            c.phase = !c.phase;
          end
          taken++;
          if (taken == c.size - 1) break;
        end
        if (taken != 0 && !c.hold_doorbell) begin
          release_entries(c, c.head);
          wr(cq_doorbell(q), c.head);
        end
      end
    end
  endtask

  // Entries up to the new head count as free from the moment the doorbell is sent
  function void release_entries(tb_cq_state c, int unsigned head);
    int unsigned n = (head - c.released_head + c.size) % c.size;
    if (n > c.held) n = c.held;
    c.held -= n;
    c.released_head = head;
  endfunction

  // SQE fetch reads in the order the port took their addresses
  function void on_fetch_ar(longint unsigned addr, longint unsigned nbytes);
    tb_region r;
    tb_fetch_rec f;
    if (record_reads) begin
      r = regions.find(addr, 0);
      if (r != null && r.kind == RegionPrpList) list_ar_t[r.owner].push_back(now());
      if (r != null && r.kind == RegionDataOut) data_ar_t[r.owner].push_back(now());
    end
    if (!record_fetches) return;
    r = regions.find(addr, 0);
    if (r == null || r.kind != RegionSq || !sqs.exists(r.owner)) return;
    f = new();
    f.t = now();
    f.sqid = r.owner;
    f.slot = (addr - sqs[r.owner].base) / 64;
    f.count = (nbytes + 63) / 64;
    fetches.push_back(f);
  endfunction

  task release_cq(int qid);
    cqs[qid].stalled = 0;
  endtask

  function void on_read_beat(longint unsigned line_addr, bit ok);
    tb_region r = regions.find(line_addr, 0);
    tb_sq_state s;
    int unsigned slot;
    if (regions.payload_line(line_addr)) host_r_payload_beats++;
    if (record_reads && r != null && r.kind == RegionDataOut) data_beat_t[r.owner] = now();
    if (r == null || r.kind != RegionSq || !sqs.exists(r.owner)) return;
    s = sqs[r.owner];
    slot = (line_addr - s.base) / 64;
    if (ok) begin
      s.returned[slot] = 1;
      s.read_ok[slot] = 1;
    end else begin
      s.error_returns[slot]++;
      if (s.error_returns[slot] >= 3) s.returned[slot] = 1;
    end
  endfunction

  function void on_write(longint unsigned line_addr, bit [511:0] data, bit [63:0] strb);
    for (int i = 0; i < 64; i++) begin
      tb_region r;
      if (!strb[i]) continue;
      r = regions.find(line_addr + i, 1);
      if (r == null) continue;
      if (r.kind == RegionCq && i % 16 == 0 && cqs.exists(r.owner)) begin
        tnv_pkg::tnv_cqe_t e = data[8*i+:128];
        bit [31:0] key = {e.sqid, e.cid};
        if (outstanding.exists(key)) begin
          outstanding[key].t_cqe = now();
          outstanding[key].cqe_addr = line_addr + i;
        end
        // every host transaction of the command has its response before the entry
        if (outstanding.exists(key) && open_xfers.exists(outstanding[key].serial))
          check(open_xfers[outstanding[key].serial] == 0,
                $sformatf("%s: completion entry written with %0d of its host transactions unanswered",
                          outstanding[key].describe(), open_xfers[outstanding[key].serial]));
        cqs[r.owner].entries++;
        // no entry goes into a CQ whose size - 1 entries are all held by the host
        check(cqs[r.owner].held < cqs[r.owner].size - 1,
              $sformatf("CQ %0d: entry for SQ %0d cid %04h written while the CQ was full (%0d entries held, head %0d)",
                        r.owner, e.sqid, e.cid, cqs[r.owner].held, cqs[r.owner].released_head));
        cqs[r.owner].held++;
        if (cqs[r.owner].held == cqs[r.owner].size - 1) begin
          cqs[r.owner].full_seen++;
          if (cover_points != null) cover_points.cq_full(this, r.owner);
        end
        // every entry on a programmed, unmasked vector sends its own message
        if (cqs[r.owner].ien && msix_data.exists(cqs[r.owner].vec) && !msix_off) begin
          if (msix_fn_mask || (msix_masked.exists(cqs[r.owner].vec) && msix_masked[cqs[r.owner].vec]))
            masked_entries[cqs[r.owner].vec]++;
          else begin
            cqs[r.owner].entries_since_msi++;
            vec_pending[cqs[r.owner].vec]++;
          end
        end
      end else if (r.kind == RegionMsix && line_addr + i == r.base) begin
        on_msix(r.index, data[8*i+:32], strb[i+:4]);
      end
    end
  endfunction

  function void on_msix(int vec, bit [31:0] data, bit [3:0] strb);
    msix_count[vec]++;
    check(strb == 4'hF && data == msix_data[vec],
          $sformatf("MSI-X vector %0d message %08h strobes %b", vec, data, strb));
    check(vec_pending.exists(vec) && vec_pending[vec] != 0,
          $sformatf("MSI-X vector %0d message with no completion entry waiting for one", vec));
    if (fn == 0 && vec_pending.exists(vec) && cover_points != null) cover_points.msix(vec, vec_pending[vec]);
    if (vec_pending.exists(vec) && vec_pending[vec] != 0) vec_pending[vec]--;
    foreach (cqs[q]) begin
      if (cqs[q].vec == vec && cqs[q].ien && cqs[q].entries_since_msi != 0) begin
        cqs[q].entries_since_msi--;
        break;
      end
    end
  endfunction

  // The command of a CID FFFFh entry. An SQE whose completion was sent back
  // after its third failed read can be read again, and once read it completes
  // with its own CID, so a slot that never returned its SQE is taken first.
  function tb_cmd find_ffff(tb_sq_state s);
    foreach (outstanding[k]) begin
      tb_cmd c = outstanding[k];
      if (c.sqid == s.qid && c.exp_cid_ffff && !c.done && s.error_returns[c.slot] >= 3 &&
          !s.read_ok[c.slot])
        return c;
    end
    foreach (outstanding[k]) begin
      tb_cmd c = outstanding[k];
      if (c.sqid == s.qid && c.exp_cid_ffff && !c.done) return c;
    end
    return null;
  endfunction

  function void take_entry(tb_cq_state cq, tnv_pkg::tnv_cqe_t e);
    tb_sq_state s;
    tb_cmd c;
    bit [31:0] key = {e.sqid, e.cid};
    last_entry = e;
    completions++;
    last_progress = now();
    if (!sqs.exists(e.sqid)) begin
      fail($sformatf("CQ %0d entry names SQ %0d that does not exist (cid %04h)", cq.qid, e.sqid, e.cid));
      return;
    end
    s = sqs[e.sqid];
    if (s.cqid != cq.qid) fail($sformatf("SQ %0d entry posted to CQ %0d, mapped to CQ %0d", e.sqid, cq.qid, s.cqid));

    // SQHD moves forward only over slots whose entries have been read back
    begin
      int unsigned adv = (e.sqhd - s.sqhd + s.size) % s.size;
      int unsigned pend = (s.tail - s.sqhd + s.size) % s.size;
      if (e.sqhd >= s.size || adv > pend) begin
        fail($sformatf("SQ %0d SQHD %0d outside head %0d tail %0d", s.qid, e.sqhd, s.sqhd, s.tail));
      end else begin
        for (int unsigned i = 0; i < adv; i++) begin
          int unsigned slot = (s.sqhd + i) % s.size;
          if (!s.returned[slot]) fail($sformatf("SQ %0d SQHD %0d passes slot %0d whose entry has not returned", s.qid, e.sqhd, slot));
        end
        s.sqhd = e.sqhd;
      end
    end

    if (e.cid == 16'hFFFF) c = find_ffff(s);
    else if (outstanding.exists(key)) c = outstanding[key];
    if (c == null) begin
      fail($sformatf("entry for SQ %0d cid %04h matches no outstanding command (status %0h/%02h)",
                     e.sqid, e.cid, e.status.sct, e.status.sc));
      return;
    end
    outstanding.delete({16'(c.sqid), c.sqe.cid});
    c.cqe_sqhd = e.sqhd;
    c.cqe_slot_consumed = (c.slot - s.sqhd + s.size) % s.size >= (s.tail - s.sqhd + s.size) % s.size;
    c.done = 1;
    c.t_done = now();
    c.status = e.status;
    c.dw0 = e.dw0;
    finished.push_back(c);
    if (verbose || c.admin) note($sformatf("completed %s: status %0h/%02h dw0 %08h", c.describe(), c.status.sct, c.status.sc, c.dw0));
    verify(c);
    release_cmd(c);
  endfunction

  // Expected outcome from the model
  function void verify(tb_cmd c);
    // a random read error on any of the command's host reads fails it with Data Transfer Error
    if (host_read_error_hit.exists(c.serial) && c.exp_sct == 0 && c.exp_sc == 0 && !c.any_status) begin
      c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
      c.alt_status.delete();
    end
    // a host error takes precedence over a Write's PI check, and may come before or after a Read's
    if (host_read_error_hit.exists(c.serial) && c.pi != null) begin
      if (c.sqe.opc == tnv_pkg::OpcWrite) begin
        c.alt_status.delete();
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
      end else c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
    end
    // a buffer write error fails the Write with Internal Error, beside a PI status the order is open
    if (buf_write_error_hit.exists(c.serial) && !host_read_error_hit.exists(c.serial) && !c.any_status) begin
      if (c.exp_sct == 0 && c.exp_sc == 0) begin
        c.alt_status.delete();
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInternalError);
      end else c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScInternalError);
    end
    if (c.corrupt) begin
      corrupt_total++;
      if (!c.status_ok()) begin
        corrupt_miss++;
        note($sformatf("MISS %s: status %0h/%02h, model %0h/%02h", c.describe(), c.status.sct, c.status.sc,
                       c.exp_sct, c.exp_sc));
      end
    end else
      check(c.status_ok(), $sformatf("%s: status %0h/%02h, expected %0h/%02h", c.describe(),
                                     c.status.sct, c.status.sc, c.exp_sct, c.exp_sc));
    if (cover_points != null) cover_points.completion(c, fn);
    if (c.status_ok()) begin
      bit dnr = c.done_status ? c.exp_dnr : tb_model::status_dnr(c.status.sct, c.status.sc);
      check(c.status.dnr == dnr && c.status.more == 0 && c.status.crd == 0,
            $sformatf("%s: DNR %0d More %0d CRD %0d, expected DNR %0d", c.describe(), c.status.dnr,
                      c.status.more, c.status.crd, dnr));
    end
    // DW0 is the DONE's for commands that reached the back end, else 0
    // an abort, by Abort or SQ deletion, may come before or after the back end, so its DW0 is either
    if (!c.check_dw0 && c.status_ok() && !c.exp_cid_ffff && c.sqe.fuse == 0 &&
        !(c.status.sct == tnv_pkg::SctGeneric && c.status.sc inside {tnv_pkg::ScAbortSqDeleted, tnv_pkg::ScAbortRequested}) &&
        !(c.admin && tb_model::hw_admin(c.sqe.opc))) begin
      bit [31:0] exp = (!c.admin && tb_model::decode_status(c.status.sct, c.status.sc)) ? 0 :
                       tb_model::done_dw0(c.sqe.cid);
      check(c.dw0 == exp, $sformatf("%s: DW0 %08h, expected %08h", c.describe(), c.dw0, exp));
    end
    if (c.check_dw0)
      check(c.dw0 == c.exp_dw0, $sformatf("%s: DW0 %08h, expected %08h", c.describe(), c.dw0, c.exp_dw0));
    if (c.admin) begin
      model.apply_admin(c);
      if (c.succeeded() && !tb_model::hw_admin(c.sqe.opc) && c.nbytes != 0) begin
        if (tb_model::firmware_to_host(c.sqe.opc)) check_host_data(c, null);
        else check_firmware_rx(c);
      end
      return;
    end
    if (c.pi != null) begin
      if (c.check_data) tb_pi::verify(c, mem);
      return;
    end
    if (!c.succeeded() || !c.check_data) return;
    if (c.meta_len != 0) check_meta(c);
    case (c.sqe.opc)
      tnv_pkg::OpcRead: check_host_data(c, model.ns[c.sqe.nsid]);
      tnv_pkg::OpcWrite: begin
        longint unsigned off = c.slba() * model.ns[c.sqe.nsid].block;
        model.ns_write(c.sqe.nsid, off, c.wdata);
        check_store(c.sqe.nsid, off, c.nbytes, c.describe());
      end
      tnv_pkg::OpcWriteZeroes: begin
        longint unsigned off = c.slba() * model.ns[c.sqe.nsid].block;
        model.ns_zero(c.sqe.nsid, off, longint'(c.nlb()) * model.ns[c.sqe.nsid].block);
        check_store(c.sqe.nsid, off, longint'(c.nlb()) * model.ns[c.sqe.nsid].block, c.describe());
      end
      default: ;
    endcase
  endfunction

  // Host buffer against the namespace (or the firmware pattern when ns is null)
  function void check_host_data(tb_cmd c, tb_ns_data ns);
    longint unsigned pos = 0;
    int unsigned bad = 0;
    longint unsigned first_bad;
    byte unsigned exp[];
    if (ns != null) model.ns_read(c.sqe.nsid, c.slba() * ns.block, c.nbytes, exp);
    else begin
      exp = new[c.nbytes];
      foreach (exp[i]) exp[i] = tb_model::firmware_byte(c.sqe, i);
    end
    foreach (c.seg_addr[s]) begin
      if (s < c.seg_bucket.size() && c.seg_bucket[s]) begin
        pos += c.seg_len[s];
        continue;
      end
      for (int unsigned i = 0; i < c.seg_len[s]; i++) begin
        byte unsigned got = mem.read_byte(c.seg_addr[s] + i);
        if (got != exp[pos]) begin
          if (bad == 0) first_bad = pos;
          bad++;
        end
        pos++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d data bytes wrong, first at byte %0d", c.describe(), bad,
                              c.nbytes, first_bad));
  endfunction

  // Separate metadata: a Read's host buffers against the model, a Write's bytes into the model and the media
  function void check_meta(tb_cmd c);
    tb_ns_data ns = model.ns[c.sqe.nsid];
    longint unsigned key = c.slba() * ns.ms;
    longint unsigned pos = 0;
    int unsigned bad = 0;
    foreach (c.meta_addr[s]) begin
      for (longint unsigned i = 0; i < c.meta_seg_len[s]; i++) begin
        if (c.sqe.opc == tnv_pkg::OpcRead) begin
          if (mem.read_byte(c.meta_addr[s] + i) != ns.get_meta(key + pos)) bad++;
        end else if (c.sqe.opc == tnv_pkg::OpcWrite) ns.meta[key + pos] = c.meta_wdata[pos];
        pos++;
      end
    end
    if (c.sqe.opc == tnv_pkg::OpcWrite && be_store.exists(c.sqe.nsid))
      for (longint unsigned i = 0; i < c.meta_len; i++)
        if (be_store[c.sqe.nsid].get_meta(key + i) != ns.get_meta(key + i)) bad++;
    check(bad == 0 && pos == c.meta_len, $sformatf("%s: %0d of %0d metadata bytes wrong", c.describe(), bad, c.meta_len));
  endfunction

  function void check_store(int nsid, longint unsigned off, longint unsigned n, string what);
    int unsigned bad = 0;
    for (longint unsigned i = 0; i < n; i += 64) begin
      if (be_store.exists(nsid) && be_store[nsid].get_line(off + i) != model.ns[nsid].get_line(off + i)) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d media lines differ from the model after completion", what, bad));
  endfunction

  function void check_firmware_rx(tb_cmd c);
    bit ok = fw_rx.exists(c.sqe.cid) && fw_rx[c.sqe.cid].b.size() == c.wdata.size();
    if (ok) foreach (c.wdata[i]) if (fw_rx[c.sqe.cid].b[i] != c.wdata[i]) ok = 0;
    check(ok, $sformatf("%s: data seen by firmware differs from the host buffer", c.describe()));
  endfunction

  function void release_cmd(tb_cmd c);
    foreach (c.region_ids[i]) regions.remove(c.region_ids[i]);
    c.region_ids.delete();
    foreach (c.seg_addr[i]) if (!(i < c.seg_bucket.size() && c.seg_bucket[i])) mem.forget(c.seg_addr[i], c.seg_len[i]);
  endfunction

  // Waiting

  task wait_cmd(tb_cmd c, longint unsigned limit = 0);
    longint unsigned t0 = now();
    if (limit == 0) limit = knobs.stall_cycles;
    while (!c.done) begin
      @(posedge vif.clk);
      if (now() - t0 > limit) begin
        fail($sformatf("%s: no completion within %0d cycles", c.describe(), limit));
        return;
      end
    end
  endtask

  task wait_idle(longint unsigned limit = 0);
    longint unsigned t0 = now();
    if (limit == 0) limit = knobs.stall_cycles;
    last_progress = now();
    while (outstanding.size() != 0) begin
      @(posedge vif.clk);
      if (now() - last_progress > limit) begin
        fail($sformatf("%0d commands outstanding, no completion for %0d cycles", outstanding.size(), limit));
        foreach (outstanding[k]) begin
          note($sformatf("  outstanding %s", outstanding[k].describe()));
          if (errors_shown++ > 60) break;
        end
        stop_now = 1;
        wait (0);
      end
    end
  endtask

  // Every entry on an interrupting CQ is followed by a message
  function void check_interrupts();
    foreach (vec_pending[v]) begin
      if (vec_pending[v] != 0) fail($sformatf("vector %0d: %0d completion entries with no MSI-X message", v, vec_pending[v]));
    end
  endfunction
endclass

tb_host host;

// Hosts of further functions in multi-function tests, beside host for function 0
tb_host fn_hosts[int];

function automatic tb_host host_for(longint unsigned addr, bit write);
  int fn = regions.addr_fn(addr, write);
  if (fn > 0 && fn_hosts.exists(fn)) return fn_hosts[fn];
  return host;
endfunction

function automatic tb_host host_for_line(longint unsigned line, bit [63:0] strb);
  for (int i = 0; i < 64; i++) if (strb[i]) return host_for(line + i, 1);
  return host;
endfunction

// A buffer write burst into the region of tag drew an error: the tag and the host command that owns it
// are marked, and false comes back when no outstanding command of the tag's function holds its SQE
function automatic bit note_buffer_write_error(int tag, bit in_meta);
  tb_host h;
  tb_be_tag t;
  if (!be.tags.exists(tag)) return 0;
  t = be.tags[tag];
  t.buf_errors++;
  if (in_meta) begin
    t.buf_meta_errors++;
    buf_err_meta_bursts++;
  end else buf_err_data_bursts++;
  h = t.msg.fn == 0 ? host : (fn_hosts.exists(t.msg.fn) ? fn_hosts[t.msg.fn] : null);
  if (h == null) return 0;
  foreach (h.outstanding[k]) begin
    if (h.outstanding[k].sqe == t.msg.sqe) begin
      buf_write_error_hit[h.outstanding[k].serial] = 1;
      return 1;
    end
  end
  return 0;
endfunction
