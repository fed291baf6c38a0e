// Protected Writes with separate metadata, included in tb_dma_e2e

  // A Write whose data segments come first and whose metadata follows in
  // one to three segments of its own. Status and buffer bytes come from the
  // model above. Each entry of bad_blocks damages one block with bad_kind
  // (0 guard, 1 application tag, 2 reference tag).
  function automatic Walk sep_write_walk(input pi_case_t c, input bit prp, input int bad_blocks[$],
                                         input int unsigned bad_kinds[$],
                                         output logic [7:0] want_data[$],
                                         output logic [7:0] want_md[$]);
    Walk w;
    int unsigned bs;
    logic [31:0] slba;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    logic [7:0] stream[$];
    logic [63:0] cursor;
    int unsigned meta_len;
    int unsigned left;
    int unsigned pos;
    int unsigned md_pos;
    bit failed_yet;
    tnv_status_t st;
    bs = c.big ? 4096 : 512;
    meta_len = c.blocks * c.ms;
    slba = $urandom;
    ilbrt = $urandom;
    // Bit 15 of LBAT clear and checked, so that only the escapes below make
    // an application tag of FFFFh
    lbat = 16'($urandom) & 16'h7FFF;
    lbatm = ($urandom % 2) ? 16'hFFFF : 16'($urandom) | 16'h8000;
    w = make_walk(DirH2B, prp, c.blocks * bs, 1'b0, 1'b0, 0);
    w.xfer.meta_len = LenW'(meta_len);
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

    // Metadata segments after the data, split at dwords
    cursor = w.segs[w.segs.size()-1].addr + 64'(w.segs[w.segs.size()-1].len) +
        64'(4 * (1 + $urandom % 80));
    left = meta_len;
    while (left != 0) begin
      tseg_t s;
      s.len = (left <= 8 || $urandom % 3 == 0) ? left : 4 * (1 + $urandom % (left / 4));
      s.addr = cursor;
      s.bucket = 1'b0;
      s.err = 1'b0;
      s.meta = 1'b1;
      w.segs.push_back(s);
      cursor += 64'(s.len) + 64'(4 * ($urandom % 80));
      left -= s.len;
    end

    want_data.delete();
    want_md.delete();
    failed_yet = 1'b0;
    st = dma_status_tb(SctGeneric, ScSuccess);
    for (int unsigned k = 0; k < c.blocks; k++) begin
      logic [7:0] data[$];
      logic [7:0] md[$];
      logic [7:0] covered[$];
      logic [15:0] guard;
      logic [15:0] app;
      logic [31:0] ref_tag;
      logic [31:0] want_ref;
      int unsigned pi_at;
      bit escaped;
      for (int unsigned b = 0; b < bs; b++) data.push_back(8'($urandom));
      for (int unsigned b = 0; b < c.ms; b++) md.push_back(8'($urandom));
      pi_at = c.pi_first ? 0 : c.ms - 8;
      covered = data;
      if (c.ms == 16 && !c.pi_first) for (int b = 0; b < 8; b++) covered.push_back(md[b]);
      want_ref = (c.pi_type == 1) ? slba + k : (c.pi_type == 2) ? ilbrt + k : ilbrt;
      guard = crc_t10dif(covered);
      app = (16'($urandom) & ~lbatm) | (lbat & lbatm);
      ref_tag = (c.pi_type == 3) ? 32'($urandom) : want_ref;
      escaped = (bad_blocks.size() == 0) && ($urandom % 8 == 0);
      if (escaped) begin
        app = 16'hFFFF;
        if (c.pi_type == 3) ref_tag = 32'hFFFF_FFFF;
        guard ^= 16'h0001;
      end
      foreach (bad_blocks[i]) begin
        if (int'(k) == bad_blocks[i]) begin
          if (bad_kinds[i] == 0) guard ^= 16'h0100;
          else if (bad_kinds[i] == 1) app ^= (lbatm & -lbatm);
          else ref_tag ^= 32'h10;
        end
      end
      escaped = (app == 16'hFFFF) && (c.pi_type != 3 || ref_tag == 32'hFFFF_FFFF);
      md[pi_at] = guard[15:8];
      md[pi_at+1] = guard[7:0];
      md[pi_at+2] = app[15:8];
      md[pi_at+3] = app[7:0];
      for (int b = 0; b < 4; b++) md[pi_at+4+b] = ref_tag[31-8*b-:8];
      if (!failed_yet && !escaped) begin
        logic [15:0] good_guard;
        good_guard = crc_t10dif(covered);
        if (c.prchk[2] && guard != good_guard) begin
          st = dma_status_tb(SctMediaIntegrity, ScGuardCheck);
          failed_yet = 1'b1;
        end else if (c.prchk[1] && ((app ^ lbat) & lbatm) != 16'h0000) begin
          st = dma_status_tb(SctMediaIntegrity, ScAppTagCheck);
          failed_yet = 1'b1;
        end else if (c.prchk[0] && c.pi_type != 3 && ref_tag != want_ref) begin
          st = dma_status_tb(SctMediaIntegrity, ScRefTagCheck);
          failed_yet = 1'b1;
        end
      end
      foreach (data[b]) want_data.push_back(data[b]);
      foreach (md[b]) want_md.push_back(md[b]);
      foreach (data[b]) stream.push_back(data[b]);
    end
    st.dnr = !status_ok_tb(st);
    w.expect_status = st;

    // Data stream over the data segments, metadata over the rest
    pos = 0;
    md_pos = 0;
    foreach (w.segs[i]) begin
      for (int unsigned b = 0; b < w.segs[i].len; b++) begin
        if (w.segs[i].meta) host_placed[w.segs[i].addr+64'(b)] = want_md[md_pos+b];
        else host_placed[w.segs[i].addr+64'(b)] = stream[pos+b];
      end
      if (w.segs[i].meta) md_pos += w.segs[i].len;
      else pos += w.segs[i].len;
    end
    u_buffer.open_bytes(w.xfer.buf_addr, (c.blocks * bs) + meta_len);
    return w;
  endfunction

  function automatic pi_case_t random_sep_case();
    pi_case_t c;
    c.pi_type = 1 + $urandom % 3;
    c.ms = ($urandom % 2) ? 16 : 8;
    c.pi_first = $urandom % 2;
    c.big = ($urandom % 3 == 0);
    c.extended = 1'b0;
    // PRACT with MS 8 moves no metadata, so only MS 16 takes it here
    c.pract = (c.ms == 16) && ($urandom % 3 == 0);
    c.blocks = c.big ? 1 + $urandom % 4 : 1 + $urandom % 40;
    c.prchk = ($urandom % 4 == 0) ? 3'($urandom) : 3'b111;
    c.bad_block = -1;
    c.bad_kind = 0;
    return c;
  endfunction

  // Runs the Writes and checks every buffer byte, failing Writes included,
  // since a Write moves all its data whatever its checks find
  task automatic run_sep_writes(input string name, input Walk walks[$],
                                input logic [7:0] want_data[$][$],
                                input logic [7:0] want_md[$][$], input bit parked);
    int unsigned e0;
    int unsigned bad;
    int unsigned fails;
    e0 = errors;
    foreach (walks[k]) begin
      if (parked) walks[k].gap = 20 + $urandom % 60;
      h2b_walks.push_back(walks[k]);
    end
    wait_quiet(name);
    bad = 0;
    fails = 0;
    foreach (walks[k]) begin
      logic [39:0] md_base;
      md_base = walks[k].xfer.buf_addr + 40'(want_data[k].size());
      if (!status_ok_tb(walks[k].expect_status)) fails++;
      foreach (want_data[k][b]) if (u_buffer.peek(walks[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
      foreach (want_md[k][b]) if (u_buffer.peek(md_base + 40'(b)) != want_md[k][b]) bad++;
      u_buffer.close_bytes(walks[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    end
    host_placed.delete();
    $display("tb_dma: %s, %0d Writes of which %0d fail their checks", name, walks.size(), fails);
    check(bad == 0, $sformatf("%s: %0d buffer bytes wrong", name, bad));
    finish_test(name, e0);
  endtask

  // Separate metadata with PI: a guard, application tag and reference tag
  // miss on the first, a middle and the last block of each format, then
  // random formats with escapes, with walks in turn or interleaved
  task automatic test_pi_write_sep(input string name, input int unsigned count, input bit parked);
    Walk walks[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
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
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned where = 0; where < 3; where++) begin
        for (int unsigned ms = 8; ms <= 16; ms += 8) begin
          pi_case_t c;
          int bad_blocks[$];
          int unsigned bad_kinds[$];
          logic [7:0] d[$];
          logic [7:0] m[$];
          c = random_sep_case();
          c.ms = ms;
          c.pract = 1'b0;
          c.pi_type = (kind == 2) ? 1 + $urandom % 2 : 1 + $urandom % 3;
          c.prchk = 3'b111;
          c.blocks = c.big ? 3 + $urandom % 2 : 9 + $urandom % 24;
          bad_blocks.push_back((where == 0) ? 0 : (where == 1) ? int'(c.blocks / 2) : int'(c.blocks - 1));
          bad_kinds.push_back(kind);
          walks.push_back(sep_write_walk(c, $urandom % 2, bad_blocks, bad_kinds, d, m));
          want_data.push_back(d);
          want_md.push_back(m);
          check(!status_ok_tb(walks[$].expect_status), $sformatf("%s: a damaged Write expects success", name));
        end
      end
    end
    for (int unsigned k = 0; k < count; k++) begin
      pi_case_t c;
      int bad_blocks[$];
      int unsigned bad_kinds[$];
      logic [7:0] d[$];
      logic [7:0] m[$];
      c = random_sep_case();
      if ($urandom % 2 == 0) begin
        int unsigned where;
        where = $urandom % 3;
        bad_blocks.push_back((where == 0) ? 0 : (where == 1) ? int'(c.blocks / 2) : int'(c.blocks - 1));
        bad_kinds.push_back($urandom % 3);
        if ($urandom % 3 == 0) begin
          bad_blocks.push_back($urandom % c.blocks);
          bad_kinds.push_back($urandom % 3);
        end
      end
      walks.push_back(sep_write_walk(c, $urandom % 2, bad_blocks, bad_kinds, d, m));
      want_data.push_back(d);
      want_md.push_back(m);
    end
    run_sep_writes(name, walks, want_data, want_md, parked);
  endtask
