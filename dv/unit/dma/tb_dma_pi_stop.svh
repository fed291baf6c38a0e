  // Protected Reads that fail a block in the middle of a host burst, included in tb_dma_e2e

  // 16 extended blocks of 512 + 8 bytes with PI type 1, PRP1 at offset 45Ch
  // of its page, so the first host burst runs 47 beats and the failing block
  // lies inside it or after it. The host model fails every beat without a
  // strobe and every burst whose first byte is not its AW address.
  task automatic test_pi_read_stop(input string name);
    int unsigned e0;
    int unsigned bad;
    int unsigned late;
    int unsigned written;
    int unsigned aws_before;
    int bad_blocks[$];
    Walk walks[$];
    pi_read_t reads[$];
    int walk_of[logic [63:0]];
    int unsigned offset_of[logic [63:0]];
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    interleave = 1'b0;
    min_delay = 1;
    max_delay = 20;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    aws_before = u_host.aw_count;
    bad_blocks = '{1, 3, 6, 0, 15};
    foreach (bad_blocks[k]) begin
      pi_case_t c;
      pi_read_t r;
      Walk w;
      int unsigned pos;
      c.pi_type = 1;
      c.ms = 8;
      c.pi_first = 1'b0;
      c.big = 1'b0;
      c.extended = 1'b1;
      c.pract = 1'b0;
      c.blocks = 16;
      c.prchk = 3'b111;
      c.bad_block = bad_blocks[k];
      c.bad_kind = 0;
      w = pi_read_walk(c, 1'b1, r, DirB2H, 'h45C);
      check(r.fail_block == bad_blocks[k], $sformatf("%s: block %0d fails in the model, not %0d",
                                                     name, r.fail_block, bad_blocks[k]));
      check(w.expect_status.sct == SctMediaIntegrity && w.expect_status.sc == ScGuardCheck,
            $sformatf("%s: the model's status is not Guard Check Error", name));
      pos = 0;
      foreach (w.segs[i]) begin
        for (int unsigned b = 0; b < w.segs[i].len; b++) begin
          walk_of[w.segs[i].addr+64'(b)] = k;
          offset_of[w.segs[i].addr+64'(b)] = pos + b;
        end
        pos += w.segs[i].len;
      end
      walks.push_back(w);
      reads.push_back(r);
      b2h_walks.push_back(w);
    end
    wait_quiet(name);

    // Written bytes are the stream's, none past the failing block
    bad = 0;
    late = 0;
    written = 0;
    foreach (u_host.wmem[a]) begin
      if (!walk_of.exists(a)) begin
        bad++;
      end else begin
        int k;
        k = walk_of[a];
        if (u_host.wmem[a] != reads[k].stream[offset_of[a]]) bad++;
        if (offset_of[a] / reads[k].host_block > reads[k].fail_block) late++;
        else written++;
      end
    end
    foreach (walks[k]) u_buffer.close_bytes(walks[k].xfer.buf_addr, reads[k].stream.size() + 64);
    expect_host.delete();
    $display("tb_dma: %s, %0d host bytes written in %0d bursts, %0d beats without a strobe", name,
             written, u_host.aw_count - aws_before, u_host.empty_beats);
    check(bad == 0, $sformatf("%s: %0d host bytes wrong", name, bad));
    check(late == 0, $sformatf("%s: %0d host bytes written after a failing block", name, late));
    check(u_host.empty_beats == 0, $sformatf("%s: %0d host beats without a strobe", name,
                                             u_host.empty_beats));
    finish_test(name, e0);
  endtask
