  // Protected Reads and Compares of separate metadata, included in tb_dma_e2e.
  // The data segments carry the blocks' data and the metadata segments after
  // them carry each block's metadata, in block order.

  class PiSepRead;
    logic [7:0] want[logic [63:0]];
    int block_of[logic [63:0]];
    int fail_block;
  endclass

  // Without escapes and with the whole application tag compared, a directed
  // case fails exactly where bad_block says
  function automatic Walk pi_sep_walk(input pi_case_t c, input bit prp, input bit directed,
                                      input PiSepRead r, input tnv_dir_e dir = DirB2H);
    Walk w;
    int unsigned bs;
    logic [63:0] md_cursor;
    logic [31:0] slba;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    logic [39:0] md_base;
    logic [7:0] data[$];
    logic [7:0] md[$];
    tnv_status_t block_status[$];
    int unsigned meta_left;
    int unsigned pieces;
    int unsigned pos;

    bs = c.big ? 4096 : 512;
    slba = $urandom;
    ilbrt = $urandom;
    lbat = $urandom;
    if (directed && lbat == 16'hFFFF) lbat = 16'h5A00;
    lbatm = (directed || $urandom % 2) ? 16'hFFFF : 16'($urandom);
    md_cursor = HostBase + 64'(walk_id) * 64'h100_0000 + 64'h80_0000 + 64'(4 * ($urandom % 16));
    w = make_walk(dir, prp, c.blocks * bs, 1'b0, 1'b0, 0);
    w.xfer.meta_len = LenW'(c.blocks * c.ms);
    w.xfer.pi.lbaf.lbads = c.big ? 4'd12 : 4'd9;
    w.xfer.pi.lbaf.ms = 5'(c.ms);
    w.xfer.pi.lbaf.extended = 1'b0;
    w.xfer.pi.lbaf.pi_type = 3'(c.pi_type);
    w.xfer.pi.lbaf.pi_first = c.pi_first;
    w.xfer.pi.pract = c.pract;
    w.xfer.pi.prchk = c.prchk;
    w.xfer.pi.ref_tag = ilbrt;
    w.xfer.pi.app_tag = lbat;
    w.xfer.pi.app_mask = lbatm;
    w.xfer.pi.lba = slba;
    md_base = w.xfer.buf_addr + 40'(c.blocks * bs);

    // Metadata segments: one at MPTR, or up to three SGL pieces
    meta_left = c.blocks * c.ms;
    pieces = prp ? 1 : 1 + $urandom % 3;
    while (meta_left != 0) begin
      tseg_t s;
      s.addr = md_cursor;
      s.len = (pieces == 1) ? meta_left : 1 + $urandom % meta_left;
      s.bucket = 1'b0;
      s.err = 1'b0;
      s.meta = 1'b1;
      w.segs.push_back(s);
      meta_left -= s.len;
      if (pieces > 1) pieces--;
      md_cursor = {md_cursor[63:2] + 62'(1 + (s.len + 3) / 4 + $urandom % 40), 2'b00};
    end

    // Blocks with their PI, and the status of each by the check order
    for (int unsigned k = 0; k < c.blocks; k++) begin
      logic [7:0] block_data[$];
      logic [7:0] block_md[$];
      logic [7:0] covered[$];
      logic [15:0] guard;
      logic [15:0] good_guard;
      logic [15:0] app;
      logic [31:0] ref_tag;
      logic [31:0] want_ref;
      int unsigned pi_at;
      bit escaped;
      tnv_status_t st;
      for (int unsigned b = 0; b < bs; b++) block_data.push_back(8'($urandom));
      for (int unsigned b = 0; b < c.ms; b++) block_md.push_back(8'($urandom));
      pi_at = c.pi_first ? 0 : c.ms - 8;
      covered = block_data;
      if (c.ms == 16 && !c.pi_first) for (int b = 0; b < 8; b++) covered.push_back(block_md[b]);
      want_ref = (c.pi_type == 1) ? slba + k : ilbrt + k;
      good_guard = crc_t10dif(covered);
      guard = good_guard;
      app = (16'($urandom) & ~lbatm) | (lbat & lbatm);
      if (app == 16'hFFFF) app = 16'hFFFE;
      ref_tag = (c.pi_type == 3) ? 32'($urandom) : want_ref;
      escaped = !directed && ($urandom % 8 == 0);
      if (escaped) begin
        app = 16'hFFFF;
        if (c.pi_type == 3) ref_tag = 32'hFFFF_FFFF;
        guard ^= 16'h0001;
      end
      if (int'(k) == c.bad_block && !escaped) begin
        if (c.bad_kind == 0) guard ^= 16'h0100;
        else if (c.bad_kind == 1) app ^= (lbatm == 16'h0000) ? 16'h0000 : (lbatm & -lbatm);
        else if (c.pi_type != 3) ref_tag ^= 32'h10;
      end
      block_md[pi_at] = guard[15:8];
      block_md[pi_at+1] = guard[7:0];
      block_md[pi_at+2] = app[15:8];
      block_md[pi_at+3] = app[7:0];
      for (int b = 0; b < 4; b++) block_md[pi_at+4+b] = ref_tag[31-8*b-:8];
      st = dma_status_tb(SctGeneric, ScSuccess);
      if (!escaped) begin
        if (c.prchk[2] && guard != good_guard) st = dma_status_tb(SctMediaIntegrity, ScGuardCheck);
        else if (c.prchk[1] && ((app ^ lbat) & lbatm) != 16'h0000)
          st = dma_status_tb(SctMediaIntegrity, ScAppTagCheck);
        else if (c.prchk[0] && c.pi_type != 3 && ref_tag != want_ref)
          st = dma_status_tb(SctMediaIntegrity, ScRefTagCheck);
      end
      block_status.push_back(st);
      foreach (block_data[b]) data.push_back(block_data[b]);
      foreach (block_md[b]) md.push_back(block_md[b]);
    end
    foreach (data[b]) u_buffer.poke(w.xfer.buf_addr + 40'(b), data[b]);
    foreach (md[b]) u_buffer.poke(md_base + 40'(b), md[b]);

    // Host bytes of both kinds of segment. Every block is checked, because
    // its metadata goes to the host even when its data falls in bit buckets.
    r.want.delete();
    r.block_of.delete();
    pos = 0;
    foreach (w.segs[i]) begin
      if (w.segs[i].meta) continue;
      for (int unsigned b = 0; b < w.segs[i].len && !w.segs[i].bucket; b++) begin
        r.want[w.segs[i].addr + 64'(b)] = data[pos+b];
        r.block_of[w.segs[i].addr + 64'(b)] = (pos + b) / bs;
      end
      pos += w.segs[i].len;
    end
    pos = 0;
    foreach (w.segs[i]) begin
      if (!w.segs[i].meta) continue;
      for (int unsigned b = 0; b < w.segs[i].len; b++) begin
        r.want[w.segs[i].addr + 64'(b)] = md[pos+b];
        r.block_of[w.segs[i].addr + 64'(b)] = (pos + b) / c.ms;
      end
      pos += w.segs[i].len;
    end
    foreach (r.want[a]) begin
      if (dir == DirCompare) host_placed[a] = r.want[a];
      else expect_host[a] = r.want[a];
    end
    r.fail_block = -1;
    w.expect_status = dma_status_tb(SctGeneric, ScSuccess);
    foreach (block_status[k]) begin
      if (r.fail_block < 0 && !status_ok_tb(block_status[k])) begin
        r.fail_block = k;
        w.expect_status = block_status[k];
        w.expect_status.dnr = 1'b1;
      end
    end
    u_buffer.open_bytes(w.xfer.buf_addr, c.blocks * (bs + c.ms));
    return w;
  endfunction

  // Every written byte is the one the rules give, none belongs to a block
  // after the failing one, and a Read that passes writes all of its bytes
  task automatic check_sep_reads(input string name, input Walk walks[$], input PiSepRead reads[$]);
    int unsigned bad;
    int unsigned late;
    int unsigned missing;
    int unsigned fails;
    int owner_of[logic [63:0]];
    foreach (reads[k]) foreach (reads[k].want[a]) owner_of[a] = k;
    bad = 0;
    late = 0;
    missing = 0;
    fails = 0;
    foreach (u_host.wmem[a]) begin
      int owner;
      if (!owner_of.exists(a)) begin
        bad++;
      end else begin
        owner = owner_of[a];
        if (u_host.wmem[a] != reads[owner].want[a]) bad++;
        if (reads[owner].fail_block >= 0 && reads[owner].block_of[a] > reads[owner].fail_block) late++;
      end
    end
    foreach (reads[k]) begin
      if (reads[k].fail_block >= 0) fails++;
      else foreach (reads[k].want[a]) if (!u_host.wmem.exists(a)) missing++;
    end
    foreach (walks[k]) u_buffer.close_bytes(walks[k].xfer.buf_addr, 2 * int'(walks[k].xfer.len) + 64);
    expect_host.delete();
    $display("tb_dma: %s, %0d Reads of which %0d fail their checks", name, walks.size(), fails);
    check(bad == 0, $sformatf("%s: %0d host bytes wrong", name, bad));
    check(late == 0, $sformatf("%s: %0d host bytes written after a failing block", name, late));
    check(missing == 0, $sformatf("%s: %0d host bytes not written", name, missing));
  endtask

  task automatic pi_sep_setup(input bit parked);
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    interleave = parked;
    min_delay = 1;
    max_delay = parked ? 80 : 20;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
  endtask

  // One Read for each kind of miss, in the middle of a separate transfer:
  // guard (type 1, 512 + 8, PI last), application tag (type 2, 512 + 16, PI
  // first) and reference tag (type 1, 4096 + 16, PI last over MPTR)
  task automatic test_pi_sep_misses();
    int unsigned e0;
    Walk walks[$];
    PiSepRead reads[$];
    e0 = errors;
    pi_sep_setup(1'b0);
    for (int unsigned kind = 0; kind < 3; kind++) begin
      pi_case_t c;
      PiSepRead r;
      c.pi_type = (kind == 1) ? 2 : 1;
      c.ms = (kind == 0) ? 8 : 16;
      c.pi_first = (kind == 1);
      c.big = (kind == 2);
      c.extended = 1'b0;
      c.pract = 1'b0;
      c.blocks = c.big ? 3 : 8;
      c.prchk = 3'b111;
      c.bad_block = c.big ? 1 : 5;
      c.bad_kind = kind;
      r = new();
      walks.push_back(pi_sep_walk(c, kind != 1, 1'b1, r));
      reads.push_back(r);
      check(walks[$].expect_status.sct == SctMediaIntegrity &&
            walks[$].expect_status.sc == ((kind == 0) ? ScGuardCheck :
                                          (kind == 1) ? ScAppTagCheck : ScRefTagCheck) &&
            r.fail_block == c.bad_block, $sformatf("separate PI misses: case %0d not built as a miss",
                                                   kind));
      b2h_walks.push_back(walks[$]);
    end
    wait_quiet("separate PI misses");
    check_sep_reads("separate PI misses", walks, reads);
    finish_test("separate PI misses on Reads", e0);
  endtask

  function automatic pi_case_t random_sep_read_case(input bit with_errors);
    pi_case_t c;
    c = random_pi_case(with_errors);
    c.extended = 1'b0;
    // PRACT with MS 8 hides the metadata from the host, which the other Read tests cover
    if (c.ms == 8) c.pract = 1'b0;
    if (with_errors && c.bad_block < 0 && $urandom % 2 == 0) begin
      c.bad_block = $urandom % c.blocks;
      c.bad_kind = $urandom % 3;
    end
    return c;
  endfunction

  task automatic test_pi_sep_read(input string name, input int unsigned count, input bit errors_on,
                                  input bit parked);
    int unsigned e0;
    Walk walks[$];
    PiSepRead reads[$];
    e0 = errors;
    pi_sep_setup(parked);
    for (int k = 0; k < count; k++) begin
      PiSepRead r;
      Walk w;
      r = new();
      w = pi_sep_walk(random_sep_read_case(errors_on), $urandom % 2, 1'b0, r);
      if (parked) w.gap = 20 + $urandom % 60;
      walks.push_back(w);
      reads.push_back(r);
      b2h_walks.push_back(w);
    end
    wait_quiet(name);
    check_sep_reads(name, walks, reads);
    finish_test(name, e0);
  endtask

  // A failed check outranks a miscompare of the data or the metadata
  task automatic test_pi_sep_compare(input string name, input int unsigned count);
    int unsigned e0;
    int unsigned fails;
    int unsigned differ;
    e0 = errors;
    pi_sep_setup(1'b1);
    max_delay = 40;
    fails = 0;
    differ = 0;
    for (int k = 0; k < count; k++) begin
      PiSepRead r;
      Walk w;
      r = new();
      w = pi_sep_walk(random_sep_read_case(1'b1), $urandom % 2, 1'b0, r, DirCompare);
      if ($urandom % 3 == 0) begin
        logic [63:0] a;
        int unsigned i;
        i = $urandom % w.segs.size();
        if (!w.segs[i].bucket && w.segs[i].len != 0) begin
          a = w.segs[i].addr + 64'($urandom % w.segs[i].len);
          host_placed[a] = host_placed[a] ^ 8'h40;
          differ++;
          if (status_ok_tb(w.expect_status)) begin
            w.expect_status = dma_status_tb(SctMediaIntegrity, ScCompareFailure);
          end
        end
      end
      if (!status_ok_tb(w.expect_status)) fails++;
      w.gap = $urandom % 40;
      b2h_walks.push_back(w);
    end
    wait_quiet(name);
    host_placed.delete();
    $display("tb_dma: %s, %0d Compares, %0d with differing bytes, %0d failing", name, count,
             differ, fails);
    finish_test(name, e0);
  endtask
