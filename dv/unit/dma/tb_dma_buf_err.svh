  // Buffer write errors on metadata, included in tb_dma_e2e

  // Marks one line of the walk's data or metadata region to answer SLVERR.
  // The walk then expects Internal Error, and every other walk its own status.
  function automatic bit mark_buffer_error(input Walk w, input int unsigned data_bytes,
                                           input int unsigned meta_bytes, input bit on_meta);
    logic [39:0] base;
    int unsigned lines;
    logic [39:0] line;
    base  = on_meta ? w.xfer.buf_addr + 40'(data_bytes) : w.xfer.buf_addr;
    lines = ((on_meta ? meta_bytes : data_bytes) + 63) / 64;
    if (lines == 0) return 1'b0;
    line = base + 40'(64 * ($urandom % lines));
    buffer_write_bad[line] = 1'b1;
    w.expect_status = dma_status_tb(SctGeneric, ScInternalError);
    return 1'b1;
  endfunction

  // Protected Writes of extended blocks (512 or 4096 bytes with 8 or 16 of
  // metadata) or of separate metadata, with host reads 50 to 300 cycles late.
  // A third of the Writes get one SLVERR line in their metadata region and a
  // sixth one in their data region. With fn_one_only the Writes alternate
  // between functions 0 and 1 and only function 1's Writes get errors.
  task automatic test_meta_buf_errors(input string name, input int unsigned count,
                                      input bit sep, input bit parked, input bit fn_one_only);
    int unsigned e0;
    int unsigned bad;
    int unsigned meta_marked;
    int unsigned data_marked;
    Walk walks[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    buffer_write_bad.delete();
    interleave = parked;
    min_delay = 50;
    max_delay = 300;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    meta_marked = 0;
    data_marked = 0;
    for (int unsigned k = 0; k < count; k++) begin
      pi_case_t c;
      logic [7:0] d[$];
      logic [7:0] m[$];
      Walk w;
      int unsigned pick;
      if (sep) begin
        int bad_blocks[$];
        int unsigned bad_kinds[$];
        c = random_sep_case();
        w = sep_write_walk(c, $urandom % 2, bad_blocks, bad_kinds, d, m);
      end else begin
        c = random_pi_case(1'b0);
        c.pract = 1'b0;
        c.extended = 1'b1;
        c.big = ($urandom % 4 == 0);
        c.blocks = c.big ? 1 + $urandom % 3 : 1 + $urandom % 16;
        w = pi_write_walk(c, $urandom % 2, d, m);
      end
      w.xfer.fn = fn_one_only ? FnW'(k % 2) : '0;
      if (parked) w.gap = 20 + $urandom % 60;
      pick = $urandom % 6;
      if ((!fn_one_only || w.xfer.fn == FnW'(1)) && status_ok_tb(w.expect_status)) begin
        if (pick < 2 && mark_buffer_error(w, d.size(), m.size(), 1'b1)) meta_marked++;
        else if (pick == 2 && mark_buffer_error(w, d.size(), m.size(), 1'b0)) data_marked++;
      end
      walks.push_back(w);
      want_data.push_back(d);
      want_md.push_back(m);
      h2b_walks.push_back(w);
    end
    wait_quiet(name);

    // A Write moves all its data whatever its responses
    bad = 0;
    foreach (walks[k]) begin
      logic [39:0] md_base;
      md_base = walks[k].xfer.buf_addr + 40'(want_data[k].size());
      foreach (want_data[k][b]) if (u_buffer.peek(walks[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
      foreach (want_md[k][b]) if (u_buffer.peek(md_base + 40'(b)) != want_md[k][b]) bad++;
      u_buffer.close_bytes(walks[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    end
    host_placed.delete();
    buffer_write_bad.delete();
    $display("tb_dma: %s, %0d Writes with %0d metadata and %0d data lines answering SLVERR", name,
             walks.size(), meta_marked, data_marked);
    check(meta_marked != 0, $sformatf("%s: no metadata line answered SLVERR", name));
    check(bad == 0, $sformatf("%s: %0d buffer bytes wrong", name, bad));
    finish_test(name, e0);
  endtask

  task automatic run_meta_buf_errors();
    test_meta_buf_errors("buffer write errors on extended metadata", 60, 1'b0, 1'b0, 1'b0);
    test_meta_buf_errors("buffer write errors on parked extended metadata", 70, 1'b0, 1'b1, 1'b0);
    test_meta_buf_errors("buffer write errors of one function on parked extended metadata", 60,
                         1'b0, 1'b1, 1'b1);
    test_meta_buf_errors("buffer write errors on parked separate metadata", 40, 1'b1, 1'b1, 1'b0);
  endtask
