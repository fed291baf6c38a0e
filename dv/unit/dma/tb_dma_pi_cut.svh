  // Protected Writes whose walk ends with an error segment part way, included in tb_dma_e2e

  // The walk of a protected Write, cut after its first keep PRP pages. The
  // first page holds first_len bytes and the walk ends with an error
  // segment, so the transfer must end with the walk's status whatever its
  // blocks hold.
  function automatic Walk pi_cut_walk(input pi_case_t c, input int unsigned first_len,
                                      input int unsigned keep);
    Walk w;
    logic [7:0] want_data[$];
    logic [7:0] want_md[$];
    logic [7:0] stream[$];
    logic [63:0] page;
    int unsigned bs;
    int unsigned host_ms;
    int unsigned pos;
    tseg_t s;

    bs = c.big ? 4096 : 512;
    host_ms = (c.pract && c.ms == 8) ? 0 : c.ms;
    w = pi_write_walk(c, 1'b1, want_data, want_md);
    for (int unsigned k = 0; k < c.blocks; k++) begin
      for (int unsigned b = 0; b < bs; b++) stream.push_back(want_data[k*bs+b]);
      if (c.extended) for (int unsigned b = 0; b < host_ms; b++) stream.push_back(want_md[k*c.ms+b]);
    end

    // Whole pages after the first, then the error
    w.segs.delete();
    page = HostBase + 64'(w.xfer.tag) * 64'h100_0000 + 64'h80_0000;
    pos = 0;
    // The walk never reaches the transfer's end
    if (first_len >= stream.size()) first_len = stream.size() - 4;
    for (int unsigned i = 0; i < keep; i++) begin
      s.addr = (i == 0) ? page + 64'(4096 - first_len) : page;
      s.len = (i == 0) ? first_len : 4096;
      if (pos + s.len >= stream.size()) break;
      s.bucket = 1'b0;
      s.meta = 1'b0;
      s.err = 1'b0;
      for (int unsigned b = 0; b < s.len; b++) host_placed[s.addr+64'(b)] = stream[pos+b];
      w.segs.push_back(s);
      pos += s.len;
      page += 64'h3000;
    end
    s.addr = '0;
    s.len = 0;
    s.bucket = 1'b0;
    s.meta = 1'b0;
    s.err = 1'b1;
    w.segs.push_back(s);
    w.used = pos;
    w.expect_status = dma_status_tb(SctGeneric, ScInvalidSglType);
    w.expect_status.dnr = 1'b1;
    return w;
  endfunction

  // Directed cuts first: the 512 + 8 and 512 + 16 extended formats with PI
  // first and last, and PRACT with MS 8, with PRP1 2,048 and 4,092 bytes
  // into its page. Then random formats, cuts and walks interleaved with whole
  // protected Writes, which are checked in the buffer as well.
  task automatic test_pi_write_cut(input string name, input int unsigned count);
    int unsigned e0;
    int unsigned bad;
    Walk whole[$];
    Walk cut[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
    pi_case_t c;
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    min_delay = 1;
    max_delay = 20;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;

    // Directed, one walk at a time
    interleave = 1'b0;
    c.prchk = 3'b111;
    c.pi_type = 2;
    c.big = 1'b0;
    c.extended = 1'b1;
    c.pract = 1'b0;
    c.blocks = 14;
    c.bad_block = -1;
    c.bad_kind = 0;
    for (int f = 0; f < 5; f++) begin
      c.ms = (f == 1 || f == 3) ? 16 : 8;
      c.pi_first = (f >= 2 && f < 4);
      c.pract = (f == 4);
      for (int at = 0; at < 2; at++) begin
        cut.push_back(pi_cut_walk(c, (at == 0) ? 2048 : 4, 1 + f % 2));
        h2b_walks.push_back(cut[$]);
      end
    end
    wait_quiet({name, ", directed"});

    // Random, interleaved with whole Writes
    interleave = 1'b1;
    max_delay = 60;
    for (int k = 0; k < count; k++) begin
      c = random_pi_case(1'b1);
      if ($urandom % 2 == 0) begin
        logic [7:0] d[$];
        logic [7:0] m[$];
        Walk w;
        w = pi_write_walk(c, $urandom % 2, d, m);
        w.gap = $urandom % 40;
        whole.push_back(w);
        want_data.push_back(d);
        want_md.push_back(m);
        h2b_walks.push_back(w);
      end else begin
        if (c.blocks < 3) c.blocks = 3 + $urandom % 10;
        cut.push_back(pi_cut_walk(c, 4 * (1 + $urandom % 1024), 1 + $urandom % 2));
        cut[$].gap = $urandom % 40;
        h2b_walks.push_back(cut[$]);
      end
    end
    wait_quiet(name);

    bad = 0;
    foreach (whole[k]) begin
      logic [39:0] md_base;
      md_base = whole[k].xfer.buf_addr + 40'(want_data[k].size());
      if (status_ok_tb(whole[k].expect_status)) begin
        foreach (want_data[k][b]) if (u_buffer.peek(whole[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
        foreach (want_md[k][b]) if (u_buffer.peek(md_base + 40'(b)) != want_md[k][b]) bad++;
      end
    end
    foreach (whole[k]) u_buffer.close_bytes(whole[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    foreach (cut[k]) u_buffer.close_bytes(cut[k].xfer.buf_addr, 2 * cut[k].xfer.len);
    host_placed.delete();
    interleave = 1'b0;
    $display("tb_dma: %s, %0d cut and %0d whole Writes", name, cut.size(), whole.size());
    check(bad == 0, $sformatf("%s: %0d buffer bytes wrong", name, bad));
    // A metadata write after its transfer's end lands outside every open region
    check(u_buffer.stray_writes == 0, $sformatf("%s: %0d buffer bytes written outside open transfers",
                                                name, u_buffer.stray_writes));
    finish_test(name, e0);
  endtask
