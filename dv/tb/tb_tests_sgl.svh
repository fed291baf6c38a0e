  // SGL data pointers, separate metadata and data-path measurements

  task run_sgl(string name, output bit found);
    found = 1;
    case (name)
      "sgl_rw": t_sgl_rw();
      "sgl_limits": t_sgl_limits();
      "sgl_self_segment": t_sgl_self_segment();
      "sgl_invalid": t_sgl_invalid();
      "sgl_compare": t_sgl_compare();
      "sgl_fused": t_sgl_fused();
      "random_mix_sgl": t_random_mix_sgl();
      "corrupt_sgl_ci": t_corrupt_sgl(3000);
      "sgl_mover_park": t_sgl_mover_park();
      "sgl_chase_order": t_sgl_chase_order();
      "perf_write_128k": t_perf_write_128k();
      "sgl_meta": t_sgl_meta();
      "sgl_loop_walks": t_sgl_loop_walks();
      "sgl_admin_beside": t_sgl_admin_beside();
      "admin_beside_io_list": t_admin_beside_io_list();
      default: found = 0;
    endcase
  endtask

  // Helpers

  function tb_cmd sgl_items(bit [7:0] opc, int nsid, longint unsigned lba, int unsigned nlb, tb_sgl_desc_t items[$],
                            int unsigned per_seg[$]);
    return tb_sgl::rw_layout(opc, nsid, lba, nlb, items, per_seg);
  endfunction

  // n data blocks of len bytes each, one per segment
  function void one_block_segments(int unsigned n, longint unsigned len, ref tb_sgl_desc_t items[$],
                                   ref int unsigned per_seg[$]);
    items.delete();
    per_seg.delete();
    for (int unsigned i = 0; i < n; i++) begin
      items.push_back(tb_sgl::data_block(len));
      per_seg.push_back(1);
    end
  endfunction

  // n data blocks of len bytes each in the given segment shape
  function void even_blocks(int unsigned n, longint unsigned len, ref tb_sgl_desc_t items[$]);
    items.delete();
    for (int unsigned i = 0; i < n; i++) items.push_back(tb_sgl::data_block(len));
  endfunction

  // Drops the buffers of a command whose descriptors a test is about to change
  function void reattach(tb_cmd c);
    host.release_cmd(c);
    c.seg_addr.delete();
    c.seg_len.delete();
    c.seg_bucket.delete();
  endfunction

  task submit_wait(tb_cmd c, int q);
    host.submit(c, q);
    host.wait_cmd(c);
  endtask

  // Reads and writes of random lengths and layouts

  task t_sgl_rw();
    start();
    io_queues(4, 64, 64);
    for (int i = 0; i < knobs.scaled(48); i++) begin
      int nsid = 1 + i % 2;
      int unsigned block = model.ns[nsid].block;
      int unsigned max_nlb = (i % 8 == 7 ? 262144 : 65536) / block;
      int unsigned nlb = $urandom_range(1, max_nlb);
      longint unsigned lba = 70000 + longint'(i) * 512;
      tb_cmd w = tb_sgl::rw(tnv_pkg::OpcWrite, nsid, lba, nlb, 40, 8);
      tb_cmd r;
      submit_wait(w, 1 + i % 4);
      r = tb_sgl::rw(tnv_pkg::OpcRead, nsid, lba, nlb, 40, 8);
      host.submit(r, 1 + (i + 1) % 4);
      // a PRP read of the same blocks now and then
      if (i % 4 == 0) host.submit(tb_build::read(nsid, lba, nlb, 4 * $urandom_range(0, 1023)), 1 + (i + 2) % 4);
    end
    host.wait_idle();

    // one data block in the SQE, dword blocks, and many in flight at once
    begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      items.push_back(tb_sgl::data_block(8192));
      submit_wait(sgl_items(tnv_pkg::OpcWrite, 1, 900, 2, items, per_seg), 1);
      items.delete();
      items.push_back(tb_sgl::data_block(8192));
      submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 900, 2, items, per_seg), 2);
      even_blocks(100, 4, items);
      items.push_back(tb_sgl::data_block(112));
      per_seg.push_back(60);
      per_seg.push_back(41);
      submit_wait(sgl_items(tnv_pkg::OpcWrite, 2, 4000, 1, items, per_seg), 3);
      submit_wait(tb_sgl::rw(tnv_pkg::OpcRead, 2, 4000, 1, 64, 3), 4);

      // the specification's example: 1 KiB, a 1 KiB bit bucket and 2 KiB in one last segment
      items.delete();
      items.push_back(tb_sgl::data_block(1024));
      items.push_back(tb_sgl::bucket(1024));
      items.push_back(tb_sgl::data_block(2048));
      per_seg = '{3};
      submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 901, 1, items, per_seg), 1);

      // Dataset Management ranges through an SGL of two blocks
      begin
        tb_cmd c = tb_sgl::command("sgl_dsm", tnv_pkg::OpcDsm, 1, 0, 1);
        c.sqe.cdw10 = 3;
        c.sqe.cdw11 = 32'h4;
        items.delete();
        items.push_back(tb_sgl::data_block(16));
        items.push_back(tb_sgl::data_block(48));
        per_seg = '{2};
        tb_sgl::attach(c, tb_sgl::lay_out(items, per_seg), 0);
        submit_wait(c, 2);
      end
    end
    for (int i = 0; i < 64; i++) begin
      int nsid = 1 + i % 2;
      host.submit(tb_sgl::rw(tnv_pkg::OpcRead, nsid, 70000 + longint'(i % 48) * 512, $urandom_range(1, 8)), 1 + i % 4);
    end
    finish_checks();
  endtask

  // Exactly at and one past the segment and descriptor limits
  task t_sgl_limits();
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    start();
    io_queues(2, 32, 32);

    // 64 segments of one 64-byte block: written, then read back through the same shape
    one_block_segments(64, 64, items, per_seg);
    submit_wait(sgl_items(tnv_pkg::OpcWrite, 1, 1200, 1, items, per_seg), 1);
    one_block_segments(64, 64, items, per_seg);
    submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 1200, 1, items, per_seg), 2);

    // a 65th segment holding only a zero-length block, and 65 segments of data
    one_block_segments(64, 64, items, per_seg);
    items.push_back(tb_sgl::empty_block());
    per_seg.push_back(1);
    submit_wait(sgl_items(tnv_pkg::OpcWrite, 1, 1201, 1, items, per_seg), 1);
    one_block_segments(63, 64, items, per_seg);
    items.push_back(tb_sgl::data_block(32));
    items.push_back(tb_sgl::data_block(32));
    per_seg.push_back(1);
    per_seg.push_back(1);
    submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 1201, 1, items, per_seg), 2);

    // 256 descriptors counting SGL1, in one segment and in two
    even_blocks(254, 16, items);
    items.push_back(tb_sgl::data_block(32));
    per_seg = '{255};
    submit_wait(sgl_items(tnv_pkg::OpcWrite, 1, 1202, 1, items, per_seg), 1);
    even_blocks(252, 16, items);
    items.push_back(tb_sgl::data_block(32));
    items.push_back(tb_sgl::data_block(32));
    per_seg = '{253, 1};
    submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 1202, 1, items, per_seg), 2);

    // the 257th descriptor: a data block, the block after a last segment descriptor, or behind a zero-length block
    even_blocks(256, 16, items);
    per_seg = '{256};
    submit_wait(sgl_items(tnv_pkg::OpcWrite, 1, 1203, 1, items, per_seg), 1);
    even_blocks(256, 16, items);
    per_seg = '{254, 2};
    submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 1203, 1, items, per_seg), 2);
    even_blocks(255, 16, items);
    items[254].len = 32;
    items.push_front(tb_sgl::empty_block());
    per_seg = '{256};
    submit_wait(sgl_items(tnv_pkg::OpcRead, 1, 1203, 1, items, per_seg), 2);

    // the media still holds the first two writes only
    submit_wait(tb_build::read(1, 1200, 4), 1);
    finish_checks();
  endtask

  // A segment whose last descriptor points back to itself
  task t_sgl_self_segment();
    start();
    io_queues(2, 32, 32);
    for (int k = 0; k < 6; k++) begin
      // k 0 and 1: the pointer alone; 2 and 3: behind a zero-length block; 4 and 5: behind a 64-byte block
      bit read = k % 2;
      int unsigned n = k < 2 ? 1 : 2;
      longint unsigned seg = tb_sgl::segment_room(n);
      tb_cmd c = tb_sgl::command(read ? "sgl_read" : "sgl_write", read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite, 1,
                                 1300 + k, 2);
      if (k >= 2) tb_sgl::write_desc(host.mem, seg, k < 4 ? tb_sgl::empty_block() : tb_sgl::data_block(64));
      tb_sgl::write_desc(host.mem, seg + SglDescBytes * (n - 1), tb_sgl::desc(seg, SglDescBytes * n, SglSegment));
      tb_sgl::attach(c, tb_sgl::desc(seg, SglDescBytes * n, SglSegment), read);
      check(c.exp_sc == tnv_pkg::ScInvalidSglCount, $sformatf("model: self-pointing segment %0d predicts %02h", k, c.exp_sc));
      submit_wait(c, 1 + k % 2);
      // a good command behind it
      submit_wait(tb_sgl::rw(tnv_pkg::OpcRead, 1, 1300 + k, 2), 1 + k % 2);
    end
    finish_checks();
  endtask

  // Every invalid descriptor case, each followed by a good command

  task t_sgl_invalid();
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    tb_cmd c;
    bit [7:0] expect_sc[$];
    tb_cmd cases[$];
    bit [3:0] bad_types[$] = '{4'h4, 4'h5, 4'h6, 4'hE, 4'hF};
    longint unsigned bad_lengths[$] = '{0, 8, 24, 4100};
    start();
    io_queues(2, 64, 64);

    // the Offset subtype on a Keyed Data Block goes ahead of its type
    c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 1400, 1);
    tb_sgl::attach(c, tb_sgl::desc(host.alloc_pages(1), 4096, 4'h4, SglSubOffset), 1);
    cases.push_back(c);
    expect_sc.push_back(tnv_pkg::ScSglOffsetInvalid);

    // reserved types and the Keyed, Transport and vendor types in the SQE
    foreach (bad_types[i]) begin
      bit [3:0] kind = bad_types[i];
      c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 1400, 1);
      tb_sgl::attach(c, tb_sgl::desc(host.alloc_pages(1), 4096, kind), 1);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglType);
    end

    // subtypes: Offset gives SGL Offset Invalid, any other one SGL Descriptor Type Invalid
    c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 1400, 1);
    tb_sgl::attach(c, tb_sgl::desc(host.alloc_pages(1), 4096, SglDataBlock, SglSubOffset), 1);
    cases.push_back(c);
    expect_sc.push_back(tnv_pkg::ScSglOffsetInvalid);
    c = tb_sgl::command("sgl_write", tnv_pkg::OpcWrite, 1, 1400, 1);
    tb_sgl::attach(c, tb_sgl::desc(host.alloc_pages(1), 4096, SglDataBlock, 4'hA), 0);
    cases.push_back(c);
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);
    even_blocks(3, 1024, items);
    items.push_back(tb_sgl::desc(64'hB0, 1024, SglBitBucket, SglSubOffset));
    per_seg = '{4};
    cases.push_back(sgl_items(tnv_pkg::OpcRead, 1, 1401, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScSglOffsetInvalid);
    even_blocks(3, 1024, items);
    items.push_back(tb_sgl::data_block(1024));
    per_seg = '{2, 2};
    c = sgl_items(tnv_pkg::OpcRead, 1, 1401, 1, items, per_seg);
    // the segment descriptor closing the first segment gets the Offset subtype
    begin
      tb_sgl_desc_t first = tb_sgl::sqe_desc(c.sqe);
      tb_sgl_desc_t link = tb_sgl::read_desc(host.mem, first.addr + 2 * SglDescBytes);
      link.id[3:0] = SglSubOffset;
      tb_sgl::write_desc(host.mem, first.addr + 2 * SglDescBytes, link);
      reattach(c);
      tb_sgl::attach(c, first, 1);
    end
    cases.push_back(c);
    expect_sc.push_back(tnv_pkg::ScSglOffsetInvalid);

    // an unknown type in the middle of a segment, after data has moved
    even_blocks(4, 1024, items);
    items[2] = tb_sgl::desc(items[2].addr, 1024, 4'h7);
    per_seg = '{4};
    cases.push_back(sgl_items(tnv_pkg::OpcRead, 1, 1402, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);

    // bit buckets in commands that move data from the host
    items.delete();
    items.push_back(tb_sgl::data_block(2048));
    items.push_back(tb_sgl::bucket(2048));
    per_seg = '{2};
    cases.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 1403, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);
    items.delete();
    items.push_back(tb_sgl::bucket(4096));
    cases.push_back(sgl_items(tnv_pkg::OpcCompare, 1, 1403, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);
    c = tb_sgl::command("sgl_dsm", tnv_pkg::OpcDsm, 1, 0, 1);
    c.sqe.cdw10 = 1;
    c.sqe.cdw11 = 32'h4;
    tb_sgl::attach(c, tb_sgl::bucket(32), 0);
    cases.push_back(c);
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);

    // segment lengths of 0 and not a multiple of 16
    foreach (bad_lengths[i]) begin
      longint unsigned len = bad_lengths[i];
      even_blocks(1, 4096, items);
      per_seg = '{1};
      c = sgl_items(tnv_pkg::OpcRead, 1, 1404, 1, items, per_seg);
      c.sqe.dptr2[31:0] = len;
      reattach(c);
      tb_sgl::attach(c, tb_sgl::sqe_desc(c.sqe), 1);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglLastSeg);
    end

    // a segment descriptor that is not last in its segment
    begin
      longint unsigned seg = tb_sgl::segment_room(3);
      longint unsigned next = tb_sgl::segment_room(1);
      tb_sgl::write_desc(host.mem, seg, tb_sgl::data_block(2048));
      tb_sgl::write_desc(host.mem, seg + 16, tb_sgl::desc(next, 16, SglLastSegment));
      tb_sgl::write_desc(host.mem, seg + 32, tb_sgl::data_block(1024));
      tb_sgl::write_desc(host.mem, next, tb_sgl::data_block(1024));
      c = tb_sgl::command("sgl_write", tnv_pkg::OpcWrite, 1, 1405, 1);
      tb_sgl::attach(c, tb_sgl::desc(seg, 48, SglSegment), 0);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglLastSeg);
    end

    // a last segment that holds a segment or a last segment descriptor
    for (int k = 0; k < 2; k++) begin
      longint unsigned seg = tb_sgl::segment_room(2);
      longint unsigned next = tb_sgl::segment_room(1);
      tb_sgl::write_desc(host.mem, seg, tb_sgl::data_block(2048));
      tb_sgl::write_desc(host.mem, seg + 16, tb_sgl::desc(next, 16, k == 0 ? SglSegment : SglLastSegment));
      tb_sgl::write_desc(host.mem, next, tb_sgl::data_block(2048));
      c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 1406, 1);
      tb_sgl::attach(c, tb_sgl::desc(seg, 32, SglLastSegment), 1);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglLastSeg);
    end

    // lengths a dword short and a dword long, in the SQE and across segments
    for (int k = 0; k < 8; k++) begin
      bit read = k % 2;
      longint unsigned len = k < 4 ? 4092 : 4100;
      bit [7:0] opc = read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite;
      items.delete();
      per_seg.delete();
      if (k % 4 < 2) items.push_back(tb_sgl::data_block(len));
      else begin
        even_blocks(3, 1000, items);
        items.push_back(tb_sgl::data_block(len - 3000));
        per_seg = '{2, 2};
      end
      cases.push_back(sgl_items(opc, 1, 1407, 1, items, per_seg));
      expect_sc.push_back(tnv_pkg::ScInvalidSglDataLen);
    end
    // a bit bucket one byte short, and a zero-length block after the data is complete
    items.delete();
    items.push_back(tb_sgl::data_block(2048));
    items.push_back(tb_sgl::bucket(2047));
    per_seg = '{2};
    cases.push_back(sgl_items(tnv_pkg::OpcRead, 1, 1409, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglDataLen);
    items.delete();
    items.push_back(tb_sgl::data_block(4096));
    items.push_back(tb_sgl::empty_block());
    per_seg = '{2};
    cases.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 1409, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglDataLen);

    // data blocks off a dword in address or length
    items.delete();
    items.push_back(tb_sgl::data_block(1024));
    items.push_back(tb_sgl::data_block(3072));
    items[1].addr += 1 + $urandom_range(0, 2);
    per_seg = '{2};
    cases.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 1410, 1, items, per_seg));
    expect_sc.push_back(ScSglGranularity);
    items.delete();
    items.push_back(tb_sgl::data_block(1023));
    items.push_back(tb_sgl::data_block(3073));
    per_seg = '{1, 1};
    cases.push_back(sgl_items(tnv_pkg::OpcRead, 1, 1410, 1, items, per_seg));
    expect_sc.push_back(ScSglGranularity);

    // a segment address off 16 bytes, and a segment named by a Segment descriptor that ends in data
    begin
      longint unsigned seg = tb_sgl::segment_room(2) + 8;
      longint unsigned plain = tb_sgl::segment_room(2);
      tb_sgl::write_desc(host.mem, seg, tb_sgl::data_block(4096));
      c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 1411, 1);
      tb_sgl::attach(c, tb_sgl::desc(seg, 16, SglLastSegment), 1);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglLastSeg);
      tb_sgl::write_desc(host.mem, plain, tb_sgl::data_block(2048));
      tb_sgl::write_desc(host.mem, plain + 16, tb_sgl::data_block(2048));
      c = tb_sgl::command("sgl_write", tnv_pkg::OpcWrite, 1, 1411, 1);
      tb_sgl::attach(c, tb_sgl::desc(plain, 32, SglSegment), 0);
      cases.push_back(c);
      expect_sc.push_back(tnv_pkg::ScInvalidSglLastSeg);
    end

    // the specification's example on a Write: the bit bucket fails after the first 1 KiB
    items.delete();
    items.push_back(tb_sgl::data_block(1024));
    items.push_back(tb_sgl::bucket(1024));
    items.push_back(tb_sgl::data_block(2048));
    per_seg = '{3};
    cases.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 1412, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglType);

    // a zero-length data block for a whole transfer, and an extra block in a later segment
    items.delete();
    per_seg.delete();
    items.push_back(tb_sgl::empty_block());
    cases.push_back(sgl_items(tnv_pkg::OpcRead, 1, 1408, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglDataLen);
    even_blocks(4, 1024, items);
    items.push_back(tb_sgl::data_block(4));
    per_seg = '{3, 2};
    cases.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 1408, 1, items, per_seg));
    expect_sc.push_back(tnv_pkg::ScInvalidSglDataLen);

    foreach (cases[i]) begin
      check(cases[i].exp_sct == tnv_pkg::SctGeneric && cases[i].exp_sc == expect_sc[i],
            $sformatf("model: invalid SGL case %0d predicts %0h/%02h, the rule gives %02h", i, cases[i].exp_sct,
                      cases[i].exp_sc, expect_sc[i]));
      submit_wait(cases[i], 1 + i % 2);
      submit_wait(tb_sgl::rw(tnv_pkg::OpcRead, 1, 1400 + i % 13, 1), 1 + i % 2);
    end
    // none of the failed writes reached the media
    submit_wait(tb_build::read(1, 1400, 13), 1);
    finish_checks();
  endtask

  // Compare and fused Compare and Write with SGLs

  task t_sgl_compare();
    start();
    io_queues(2, 32, 32);
    for (int i = 0; i < 16; i++) begin
      int nsid = 1 + i % 2;
      host.submit(tb_sgl::compare(nsid, 2000 + 64 * i, $urandom_range(1, 16), i % 4 == 3), 1 + i % 2);
    end
    host.wait_idle();
    // after an SGL write, against the new data
    submit_wait(tb_sgl::rw(tnv_pkg::OpcWrite, 1, 2500, 8), 1);
    submit_wait(tb_sgl::compare(1, 2500, 8), 2);
    submit_wait(tb_sgl::compare(1, 2500, 8, 1), 2);
    finish_checks();
  endtask

  function void sgl_fused_pair(int nsid, longint unsigned lba, int unsigned nlb, bit match, output tb_cmd cmp,
                               output tb_cmd wr);
    cmp = tb_sgl::compare(nsid, lba, nlb, !match);
    cmp.sqe.fuse = 2'b01;
    wr = tb_sgl::rw(tnv_pkg::OpcWrite, nsid, lba, nlb);
    wr.sqe.fuse = 2'b10;
    if (!match) wr.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortFailedFused);
  endfunction

  task t_sgl_fused();
    tb_cmd cmp, wr;
    start();
    io_queues(2, 16, 16);
    for (int i = 0; i < 8; i++) begin
      sgl_fused_pair(1 + i % 2, 3000 + 32 * i, $urandom_range(1, 8), i % 3 != 2, cmp, wr);
      submit_pair(cmp, wr, 1 + i % 2);
      host.wait_idle();
      host.submit(tb_sgl::rw(tnv_pkg::OpcRead, 1 + i % 2, 3000 + 32 * i, 8), 1);
    end
    // a Compare whose SGL is one byte short fails the pair
    begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      items.push_back(tb_sgl::data_block(4095));
      cmp = sgl_items(tnv_pkg::OpcCompare, 1, 3300, 1, items, per_seg);
      cmp.sqe.fuse = 2'b01;
      wr = tb_sgl::rw(tnv_pkg::OpcWrite, 1, 3300, 1);
      wr.sqe.fuse = 2'b10;
      wr.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortFailedFused);
      submit_pair(cmp, wr, 1);
      host.wait_idle();
      // a PRP Compare with an SGL Write
      cmp = tb_build::compare(1, 3400, 2);
      cmp.sqe.fuse = 2'b01;
      wr = tb_sgl::rw(tnv_pkg::OpcWrite, 1, 3400, 2);
      wr.sqe.fuse = 2'b10;
      submit_pair(cmp, wr, 2);
    end
    host.wait_idle();
    host.submit(tb_build::read(1, 3300, 101), 1);
    finish_checks();
  endtask

  // Random traffic and the corrupted random run with SGLs

  function tb_cmd sgl_or_prp(int nsid, longint unsigned base_lba, int unsigned span, int unsigned max_bytes);
    int unsigned block = model.ns[nsid].block;
    int unsigned max_nlb = max_bytes / block;
    int unsigned nlb = $urandom_range(1, max_nlb < span ? max_nlb : span);
    longint unsigned lba = base_lba + $urandom_range(0, span - nlb);
    bit read = $urandom_range(0, 99) < knobs.read_pct;
    if ($urandom_range(0, 1)) return random_rw(nsid, base_lba, span, max_bytes);
    return tb_sgl::rw(read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite, nsid, lba, nlb);
  endfunction

  task t_random_mix_sgl();
    knobs.host_jitter = 300;
    start();
    io_queues(8, 32, 32, 2);
    for (int i = 0; i < knobs.scaled(500); i++) begin
      int q = $urandom_range(1, 8);
      int k;
      tb_cmd c;
      lba_slot(q, k);
      c = sgl_or_prp(1 + q % 2, 600000 + 128 * longint'(k), 128, 65536);
      lba_holder[k] = c;
      case ($urandom_range(0, 9))
        0: c.sqe.opc = $urandom_range(0, 1) ? 8'h7E : 8'h0D;
        1: c.sqe.nsid = $urandom_range(0, 1) ? 0 : 5;
        2: c.sqe.cdw11 = 32'h1000_0000;
        default: ;
      endcase
      model.predict_io(c);
      // a decode failure touches no buffer
      if (tb_model::decode_status(c.exp_sct, c.exp_sc)) host.release_cmd(c);
      host.submit(c, q, $urandom_range(0, 2) != 0);
    end
    for (int s = 1; s <= 8; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end
    finish_checks();
  endtask

  // One SGL fault, with the walk's status; +sgl_fault=N picks one kind
  int sgl_fault = -1;

  function tb_cmd corrupt_sgl_cmd(longint unsigned lba);
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    bit read = $urandom_range(0, 1);
    bit [7:0] opc = read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite;
    int unsigned nlb = $urandom_range(1, 4);
    tb_cmd c;
    int unsigned kind = $urandom_range(0, 5);
    if (sgl_fault >= 0) kind = sgl_fault;
    tb_sgl::random_items(4096 * nlb, read, 12, items);
    case (kind)
      0: items[$urandom_range(0, items.size() - 1)].id[7:4] = $urandom_range(4, 15);
      1: items[$urandom_range(0, items.size() - 1)].id[3:0] = $urandom_range(1, 15);
      2: items[$].len += 4 * $urandom_range(1, 25);
      3: begin
        if (items[$].len > 4) items[$].len -= 4 * $urandom_range(1, items[$].len / 4 - 1);
        else items.push_back(tb_sgl::data_block(4));
      end
      4: begin
        int unsigned i = $urandom_range(0, items.size() - 1);
        if (items[i].id[7:4] == SglDataBlock && $urandom_range(0, 1)) items[i].addr += $urandom_range(1, 3);
        else items.push_back(tb_sgl::data_block(4 * $urandom_range(1, 16)));
      end
      default: begin
        if (read) items[$urandom_range(0, items.size() - 1)].id[7:4] = SglSegment;
        else items[$urandom_range(0, items.size() - 1)] = tb_sgl::bucket(64);
      end
    endcase
    tb_sgl::random_shape(items.size(), 4, per_seg);
    c = tb_sgl::rw_layout(opc, 1, lba, nlb, items, per_seg);
    c.corrupt = 1;
    c.check_data = 0;
    // a host read error can come before the walk reaches the fault
    c.allow_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
    return c;
  endfunction

  task t_corrupt_sgl(int unsigned commands);
    int nq = 8;
    int unsigned corrupted = 0;
    bit [1:0] last_fuse[int];
    bit need_plain[int];
    real pct;
    void'($value$plusargs("commands=%d", commands));
    commands = knobs.scaled(commands);
    void'($value$plusargs("sgl_fault=%d", sgl_fault));
    knobs.host_err_per_100k_beats = 100;
    start();
    io_queues(nq, 32, 64, 2);
    fork
      aer_loop();
    join_none
    for (int q = 1; q <= nq; q++) begin
      last_fuse[q] = 0;
      need_plain[q] = 0;
    end
    for (int unsigned i = 0; i < commands; i++) begin
      int q = $urandom_range(1, nq);
      int k;
      int nsid = $urandom_range(1, 2);
      longint unsigned lba;
      tb_cmd c;
      int unsigned pick = $urandom_range(0, 9);
      bit bad = !need_plain[q] && pick < 3;
      lba_slot(q, k);
      lba = 200000 + 16 * longint'(k);
      if (bad && pick == 0) begin
        int kind = $urandom_range(0, 12);
        while (kind inside {10, 11} && last_fuse[q] == 2'b01) kind = $urandom_range(0, 9);
        c = corrupt_cmd(kind, lba);
        corrupted++;
      end else if (bad) begin
        // an SGL fault reaches the back end and may move data, so it holds its LBAs
        c = corrupt_sgl_cmd(lba);
        lba_holder[k] = c;
        corrupted++;
      end else begin
        if ($urandom_range(0, 1)) c = valid_cmd(nsid, lba);
        else begin
          int unsigned block = model.ns[nsid].block;
          int unsigned nlb = $urandom_range(1, 16384 / block > 16 ? 16 : 16384 / block);
          int unsigned sel = $urandom_range(0, 9);
          if (sel < 4) c = tb_sgl::rw(tnv_pkg::OpcRead, nsid, lba, nlb, 16, 4);
          else if (sel < 8) c = tb_sgl::rw(tnv_pkg::OpcWrite, nsid, lba, nlb, 16, 4);
          else c = tb_sgl::compare(nsid, lba, nlb);
        end
        lba_holder[k] = c;
      end
      host.submit(c, q, $urandom_range(0, 2) != 0);
      last_fuse[q] = c.sqe.fuse;
      need_plain[q] = c.sqe.fuse == 2'b01;
      if ($urandom_range(0, 149) == 0) bad_doorbell(nq);
      if (i % 1000 == 999) note($sformatf("%0d commands submitted, %0d completed", i + 1, host.completions));
    end
    for (int s = 1; s <= nq; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end
    host.last_progress = now();
    while (host.outstanding.size() > (aer_loop_idle ? 1 : 0) || !aer_loop_idle) begin
      @(posedge vif.clk);
      if (now() - host.last_progress > knobs.stall_cycles) begin
        fail($sformatf("%0d commands outstanding, no completion for %0d cycles", host.outstanding.size(),
                       knobs.stall_cycles));
        foreach (host.outstanding[key]) note($sformatf("  outstanding %s", host.outstanding[key].describe()));
        stop_now = 1;
        wait (0);
      end
    end
    wait_cycles(3000);
    aer_loop_stop = 1;
    wait_cycles(10);
    finish_checks();
    check(host.corrupt_total == corrupted, $sformatf("%0d corrupted commands submitted, %0d completed", corrupted,
                                                     host.corrupt_total));
    if (host.corrupt_total != 0) begin
      pct = 100.0 * real'(host.corrupt_total - host.corrupt_miss) / real'(host.corrupt_total);
      $display("MEASURE corrupt_sgl_status_match_pct %0.2f 99.5", pct);
      check(pct >= 99.5, $sformatf("corrupted commands with SGLs: status matches the model on %0.2f%%, below 99.5%%",
                                   pct));
    end else fail("no corrupted command completed");
  endtask

  bit admin_stop;

  // Admin data commands beside SGL and PRP I/O: each must complete within the
  // testbench's stall limit, and the worst wait is printed

  task t_sgl_admin_beside();
    int unsigned admins = 0;
    longint unsigned worst = 0;
    start();
    io_queues(8, 32, 64, 2);
    admin_stop = 0;
    fork
      while (!admin_stop) begin
        tb_cmd c = tb_build::firmware(tb_model::OpcGetLogPage, {4'h0, 12'(15), 8'h0, 8'h1});
        host.submit(c, 0);
        host.wait_cmd(c);
        if (!c.done) begin
          stop_now = 1;
          wait (0);
        end
        if (c.t_done - c.t_submit > worst) worst = c.t_done - c.t_submit;
        admins++;
        wait_cycles(500);
      end
    join_none
    for (int i = 0; i < knobs.scaled(1500); i++) begin
      int q = $urandom_range(1, 8);
      int k;
      tb_cmd c;
      lba_slot(q, k);
      c = sgl_or_prp(1 + q % 2, 300000 + 16 * longint'(k), 16, 16384);
      lba_holder[k] = c;
      host.submit(c, q, $urandom_range(0, 2) != 0);
    end
    for (int s = 1; s <= 8; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end
    host.wait_idle();
    admin_stop = 1;
    wait_cycles(knobs.stall_cycles);
    $display("MEASURE admin_beside_sgl_io_worst_cycles %0d -", worst);
    note($sformatf("%0d Get Log Page commands beside the I/O, the slowest took %0d cycles", admins, worst));
    check(admins > 1, "fewer than two Get Log Page commands ran beside the I/O");
    finish_checks();
  endtask

  // Get Log Page commands beside an SGL flood on slow host memory, whose granted transfers queue
  // at the function's walk cap. The admin transfers must pass that queue, so each Get Log Page
  // takes less than a quarter of the mean I/O latency.
  task t_admin_beside_io_list();
    int unsigned admins = 0;
    longint unsigned worst = 0;
    longint unsigned io_total = 0;
    int unsigned io_count = 0;
    real io_mean;
    knobs.quiet();
    knobs.host_latency = 400;
    knobs.stall_cycles = 400_000;
    start();
    io_queues(8, 32, 64, 2);
    admin_stop = 0;
    fork
      begin
        wait_cycles(20_000);
        while (!admin_stop) begin
          tb_cmd c = tb_build::firmware(tb_model::OpcGetLogPage, {4'h0, 12'(15), 8'h0, 8'h1});
          host.submit(c, 0);
          host.wait_cmd(c);
          if (!c.done) begin
            stop_now = 1;
            wait (0);
          end
          if (c.t_done - c.t_submit > worst) worst = c.t_done - c.t_submit;
          admins++;
          wait_cycles(1000);
        end
      end
    join_none
    for (int i = 0; i < 600; i++) begin
      int q = $urandom_range(1, 8);
      int k;
      tb_cmd c;
      lba_slot(q, k);
      c = tb_sgl::rw(tnv_pkg::OpcRead, 1, 300000 + 16 * longint'(k), 4, 16, 4);
      lba_holder[k] = c;
      host.submit(c, q);
    end
    host.wait_idle();
    admin_stop = 1;
    wait_cycles(10_000);
    foreach (host.finished[i]) begin
      if (!host.finished[i].admin) begin
        io_total += host.finished[i].t_done - host.finished[i].t_submit;
        io_count++;
      end
    end
    io_mean = io_count != 0 ? real'(io_total) / real'(io_count) : 0.0;
    note($sformatf("%0d Get Log Page commands beside %0d Reads, the slowest took %0d cycles, the Reads %0.0f on average",
                   admins, io_count, worst, io_mean));
    check(admins > 1, "fewer than two Get Log Page commands ran beside the I/O");
    check(real'(worst) * 4.0 < io_mean, $sformatf("a Get Log Page took %0d cycles, not under a quarter of the Reads' %0.0f",
                                                  worst, io_mean));
    finish_checks();
  endtask

  // Sixteen looping SGLs: never more than four read segments at once, and PRP reads still finish

  localparam int unsigned ChaseWalks = 4;

  bit walk_watching;

  task t_sgl_loop_walks();
    tb_cmd loops[$];
    tb_cmd reads[$];
    int unsigned most = 0;
    longint unsigned t0;
    knobs.quiet();
    knobs.host_latency = 400;
    start();
    io_queues(2, 64, 64);
    walk_watching = 1;
    fork
      while (walk_watching) begin
        int unsigned n = 0;
        @(posedge vif.clk);
        foreach (loops[i]) if (open_xfers.exists(loops[i].serial) && open_xfers[loops[i].serial] != 0) n++;
        if (n > most) most = n;
      end
    join_none
    for (int i = 0; i < 16; i++) begin
      longint unsigned seg = tb_sgl::segment_room(1);
      tb_cmd c = tb_sgl::command("sgl_read", tnv_pkg::OpcRead, 1, 5000 + i, 1);
      tb_sgl::write_desc(host.mem, seg, tb_sgl::desc(seg, SglDescBytes, SglSegment));
      tb_sgl::attach(c, tb_sgl::desc(seg, SglDescBytes, SglSegment), 1);
      loops.push_back(c);
      host.submit(c, 1, i == 15);
    end
    wait_cycles(2000);
    t0 = now();
    for (int i = 0; i < 64; i++) begin
      tb_cmd c = tb_build::read(1, 6000 + i, 1);
      reads.push_back(c);
      host.submit(c, 2, i % 8 == 7);
    end
    host.wait_idle();
    walk_watching = 0;
    $display("MEASURE loop_prp_4k_read_cycles_per_command %0.1f -", cycles_per_command(reads, t0));
    note($sformatf("16 looping SGLs: at most %0d read segments at once", most));
    check(most <= ChaseWalks, $sformatf("%0d looping SGLs read segments at once, at most %0d may chase", most,
                                        ChaseWalks));
    check(most != 0, "no looping SGL read a segment");
    finish_checks();
  endtask

  // Mover parking: PRP writes keep completing beside SGL writes that chase 64 segments

  localparam longint unsigned ParkGapCycles = 8000;

  task prp_writes(int q, int n, longint unsigned lba, ref tb_cmd cmds[$]);
    for (int i = 0; i < n; i++) begin
      tb_cmd c = tb_build::write(1, lba + i, 1);
      cmds.push_back(c);
      host.submit(c, q, i % 8 == 7 || i == n - 1);
    end
  endtask

  function real cycles_per_command(tb_cmd cmds[$], longint unsigned t0);
    longint unsigned last = t0;
    foreach (cmds[i]) if (cmds[i].done && cmds[i].t_done > last) last = cmds[i].t_done;
    return real'(last - t0) / real'(cmds.size());
  endfunction

  // Longest stretch from t0 in which none of the commands completed
  function longint unsigned longest_gap(tb_cmd cmds[$], longint unsigned t0);
    longint unsigned times[$];
    longint unsigned gap = 0;
    longint unsigned prev = t0;
    foreach (cmds[i]) if (cmds[i].done) times.push_back(cmds[i].t_done);
    times.sort();
    foreach (times[i]) begin
      if (times[i] - prev > gap) gap = times[i] - prev;
      prev = times[i];
    end
    return gap;
  endfunction

  task t_sgl_mover_park();
    tb_cmd alone[$];
    tb_cmd beside[$];
    tb_cmd chasers[$];
    longint unsigned t0;
    real alone_rate;
    real beside_rate;
    longint unsigned gap;
    int unsigned chasing_at_end = 0;
    int unsigned beside_done = 0;
    knobs.quiet();
    knobs.host_latency = 400;
    knobs.be_latency = 200;
    // 12 chasing walks share the 4 tokens evenly and end together, about 80,000 cycles after they start
    knobs.stall_cycles = 120000;
    start();
    io_queues(2, 128, 128);

    t0 = now();
    prp_writes(2, 96, 20000, alone);
    host.wait_idle();
    alone_rate = cycles_per_command(alone, t0);

    for (int i = 0; i < 24; i++) begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      tb_cmd c;
      one_block_segments(64, 64, items, per_seg);
      c = sgl_items(tnv_pkg::OpcWrite, 1, 21000 + i, 1, items, per_seg);
      chasers.push_back(c);
      host.submit(c, 1, i % 8 == 7);
    end
    // let the chasing walks take hold of the movers first
    wait_cycles(3000);
    t0 = now();
    prp_writes(2, 96, 20200, beside);
    while (1) begin
      bit all_done = 1;
      foreach (beside[i]) if (!beside[i].done) all_done = 0;
      if (all_done || now() - t0 > 40 * ParkGapCycles) break;
      @(posedge vif.clk);
    end
    foreach (chasers[i]) if (!chasers[i].done) chasing_at_end++;
    beside_rate = cycles_per_command(beside, t0);
    gap = longest_gap(beside, t0);
    $display("MEASURE park_prp_4k_write_cycles_per_command_alone %0.1f -", alone_rate);
    foreach (beside[i]) if (beside[i].done) beside_done++;
    if (beside_done != beside.size())
      $display("MEASURE park_prp_4k_write_cycles_per_command_beside_sgl none -");
    else $display("MEASURE park_prp_4k_write_cycles_per_command_beside_sgl %0.1f -", beside_rate);
    note($sformatf("PRP writes beside 64-segment SGL writes: longest gap %0d cycles (bound %0d), %0d SGL writes still running",
                   gap, ParkGapCycles, chasing_at_end));
    foreach (beside[i]) check(beside[i].done, $sformatf("%s: not completed beside the SGL writes", beside[i].describe()));
    check(gap <= ParkGapCycles, $sformatf("PRP writes beside SGL writes: %0d cycles with no completion, bound %0d", gap,
                                          ParkGapCycles));
    check(chasing_at_end != 0, "the SGL writes all ended before the PRP writes, so nothing was parked");
    finish_checks();
  endtask

  // Chase tokens go round the waiting walks. 24 chasing SGL Writes of 64 segments go to one queue,
  // 12 take walks and 12 wait in the deferred store. The first 12 have the same work and share the
  // tokens in turn, a round being about 1,250 cycles, so they must end within ChaseSpreadCycles of
  // each other and before any of the last 12. A walk that the token pick keeps passing over ends
  // tens of thousands of cycles after the others.
  localparam longint unsigned ChaseSpreadCycles = 8000;

  task t_sgl_chase_order();
    tb_cmd chasers[$];
    longint unsigned first_twelve_start = 0;
    longint unsigned first_twelve_end = 0;
    longint unsigned last_twelve_first = 0;
    knobs.quiet();
    knobs.host_latency = 400;
    knobs.be_latency = 200;
    knobs.stall_cycles = 120000;
    start();
    io_queues(1, 128, 128);
    for (int i = 0; i < 24; i++) begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      tb_cmd c;
      one_block_segments(64, 64, items, per_seg);
      c = sgl_items(tnv_pkg::OpcWrite, 1, 22000 + i, 1, items, per_seg);
      chasers.push_back(c);
      host.submit(c, 1, i % 8 == 7);
    end
    host.wait_idle();
    foreach (chasers[i]) check(chasers[i].done, $sformatf("%s: not completed", chasers[i].describe()));

    first_twelve_start = chasers[0].t_done;
    for (int i = 0; i < 12; i++) begin
      if (chasers[i].t_done < first_twelve_start) first_twelve_start = chasers[i].t_done;
      if (chasers[i].t_done > first_twelve_end) first_twelve_end = chasers[i].t_done;
    end
    last_twelve_first = chasers[12].t_done;
    for (int i = 12; i < 24; i++) if (chasers[i].t_done < last_twelve_first) last_twelve_first = chasers[i].t_done;
    note($sformatf("chasing SGL Writes: first 12 done from cycle %0d to %0d, first of the last 12 at cycle %0d",
                   first_twelve_start, first_twelve_end, last_twelve_first));
    check(first_twelve_end - first_twelve_start <= ChaseSpreadCycles, $sformatf(
          "the first 12 chasing SGL Writes completed %0d cycles apart, bound %0d",
          first_twelve_end - first_twelve_start, ChaseSpreadCycles));
    check(first_twelve_end < last_twelve_first, $sformatf(
          "a chasing SGL Write of the first 12 completed at cycle %0d, after one of the last 12 at cycle %0d",
          first_twelve_end, last_twelve_first));
    finish_checks();
  endtask

  bit payload_counting;

  // Host read-data beat slots carrying payload, for 128 KiB writes

  task payload_share(tb_cmd cmds[$], int nq, output real share);
    int unsigned beats = 0;
    int unsigned seen = host_r_payload_beats;
    longint unsigned first = 0;
    longint unsigned last = 0;
    payload_counting = 1;
    fork
      while (payload_counting) begin
        @(posedge vif.clk);
        if (host_r_payload_beats != seen) begin
          beats += host_r_payload_beats - seen;
          seen = host_r_payload_beats;
          if (first == 0) first = now();
          last = now();
        end
      end
    join_none
    foreach (cmds[i]) host.submit(cmds[i], 1 + i % nq);
    host.wait_idle();
    payload_counting = 0;
    wait_cycles(2);
    share = last > first ? 100.0 * real'(beats) / real'(last - first + 1) : 0.0;
  endtask

  task t_perf_write_128k();
    tb_cmd sgl[$];
    tb_cmd prp[$];
    real sgl_share;
    real prp_share;
    knobs.quiet();
    knobs.host_latency = 400;
    knobs.be_latency = 200;
    start();
    io_queues(4, 64, 64);
    for (int i = 0; i < 48; i++) begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      for (int b = 0; b < 32; b++) items.push_back(tb_sgl::desc(host.alloc_pages(1), 4096, SglDataBlock));
      per_seg = '{32};
      sgl.push_back(sgl_items(tnv_pkg::OpcWrite, 1, 30000 + 32 * i, 32, items, per_seg));
    end
    payload_share(sgl, 4, sgl_share);
    for (int i = 0; i < 48; i++) prp.push_back(tb_build::write(1, 32000 + 32 * i, 32, 0, PrpList));
    payload_share(prp, 4, prp_share);
    $display("MEASURE write_128k_sgl_payload_beat_pct %0.1f 85", sgl_share);
    $display("MEASURE write_128k_prp_payload_beat_pct %0.1f 85", prp_share);
    check(sgl_share >= 85.0, $sformatf("128 KiB SGL writes: %0.1f%% of host read beat slots carry payload, below 85%%",
                                       sgl_share));
    check(prp_share >= 85.0, $sformatf("128 KiB PRP writes: %0.1f%% of host read beat slots carry payload, below 85%%",
                                       prp_share));
    finish_checks();
  endtask

  // Separate metadata through MPTR

  task ns_config(int nsid, longint unsigned nsze, int unsigned block, int unsigned ms);
    tnv_pkg::tnv_be_rsp_t r = '0;
    be_store[nsid] = new(nsid, nsze, block);
    be_store[nsid].ms = ms;
    model.add_namespace(nsid, nsze, block);
    model.ns[nsid].ms = ms;
    r.kind = tnv_pkg::BeNsConfig;
    r.payload.ns.ns_index = nsid - 1;
    r.payload.ns.valid = 1;
    r.payload.ns.nsze = nsze;
    r.payload.ns.lbaf.lbads = block == 4096 ? 12 : 9;
    r.payload.ns.lbaf.ms = ms;
    r.payload.ns.attach = 32'h1;
    be.outq.push_back(r);
    wait_cycles(50);
  endtask

  // A Read or Write with metadata: PRPs and PSDT 00b, an SGL and 01b, or SGLs for both (10b)
  function tb_cmd meta_cmd(bit read, int nsid, longint unsigned lba, int unsigned nlb, int unsigned psdt);
    tb_cmd c;
    longint unsigned meta_len = longint'(nlb) * model.ns[nsid].ms;
    bit [7:0] opc = read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite;
    if (psdt == 0) c = read ? tb_build::read(nsid, lba, nlb, 4 * $urandom_range(0, 1023)) :
                              tb_build::write(nsid, lba, nlb, 4 * $urandom_range(0, 1023));
    else c = tb_sgl::rw(opc, nsid, lba, nlb, 12, 3);
    if (psdt != 2) begin
      tb_sgl::attach_meta(c, tb_sgl::meta_buffer(meta_len));
    end else begin
      tb_sgl_desc_t items[$];
      int unsigned per_seg[$];
      c.sqe.psdt = 2'b10;
      tb_sgl::random_items(meta_len, 0, 6, items);
      tb_sgl::random_shape(items.size(), 3, per_seg);
      tb_sgl::attach_meta(c, tb_sgl::meta_sgl(items, per_seg));
    end
    return c;
  endfunction

  task t_sgl_meta();
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    tb_cmd c;
    start();
    io_queues(2, 32, 32);
    ns_config(4, 64'h1_0000, 512, 8);
    ns_config(5, 64'h1_0000, 4096, 16);

    // every pointer kind for the write and for the read back
    for (int i = 0; i < 18; i++) begin
      int nsid = 4 + i % 2;
      int unsigned nlb = $urandom_range(1, 16);
      longint unsigned lba = 100 + 32 * i;
      submit_wait(meta_cmd(0, nsid, lba, nlb, i % 3), 1);
      submit_wait(meta_cmd(1, nsid, lba, nlb, (i / 3) % 3), 2);
    end

    // metadata SGL short and long, a bit bucket in it, and MPTR off 16 bytes
    for (int k = 0; k < 5; k++) begin
      bit read = k != 1;
      c = tb_sgl::rw(read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite, 4, 800, 4, 8, 2);
      c.sqe.psdt = 2'b10;
      items.delete();
      per_seg.delete();
      case (k)
        0: items.push_back(tb_sgl::data_block(28));
        1: items.push_back(tb_sgl::data_block(36));
        2: begin
          items.push_back(tb_sgl::data_block(16));
          items.push_back(tb_sgl::bucket(16));
          per_seg = '{2};
        end
        default: items.push_back(tb_sgl::data_block(32));
      endcase
      tb_sgl::attach_meta(c, tb_sgl::meta_sgl(items, per_seg) + (k == 3 ? 8 : 0));
      check(c.exp_sc == (k < 2 ? tnv_pkg::ScInvalidSglMetaLen : (k == 2 ? tnv_pkg::ScInvalidSglType :
                         (k == 3 ? tnv_pkg::ScInvalidSglLastSeg : tnv_pkg::ScSuccess))),
            $sformatf("model: metadata case %0d predicts %02h", k, c.exp_sc));
      submit_wait(c, 1);
    end

    // data and metadata share the descriptor limit: 255 for the data and 2 for the metadata
    even_blocks(252, 16, items);
    items.push_back(tb_sgl::data_block(32));
    items.push_back(tb_sgl::data_block(32));
    per_seg = '{254};
    c = sgl_items(tnv_pkg::OpcRead, 4, 900, 8, items, per_seg);
    c.sqe.psdt = 2'b10;
    items.delete();
    items.push_back(tb_sgl::data_block(64));
    per_seg = '{1};
    tb_sgl::attach_meta(c, tb_sgl::meta_sgl(items, per_seg));
    check(c.exp_sc == tnv_pkg::ScInvalidSglCount, $sformatf("model: shared descriptor limit predicts %02h", c.exp_sc));
    submit_wait(c, 2);
    submit_wait(meta_cmd(1, 4, 800, 4, 0), 1);
    finish_checks();
  endtask
