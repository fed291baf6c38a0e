  // Protection information at the top level (enterprise build)

  task run_pi(string name, output bit found);
    found = 1;
    case (name)
      "pi_ref_last_128k", "pi_tag_misses", "pi_formats", "pi_type2_type3", "pi_compare_ref", "pi_fused", "pi_full_beats",
      "random_mix_pi", "corrupt_pi_ci", "corrupt_pi", "corrupt_pi_list_error": begin
        if (!TbEnterprise) begin
          fail($sformatf("%s needs protection information, which only the enterprise build has", name));
          return;
        end
        case (name)
          "pi_ref_last_128k": t_pi_ref_last_128k();
          "pi_tag_misses": t_pi_tag_misses();
          "pi_formats": t_pi_formats();
          "pi_type2_type3": t_pi_type2_type3();
          "pi_compare_ref": t_pi_compare_ref();
          "pi_fused": t_pi_fused();
          "pi_full_beats": t_pi_full_beats();
          "random_mix_pi": t_random_mix_pi();
          "corrupt_pi_ci": t_corrupt_pi(2000);
          "corrupt_pi_list_error": t_corrupt_pi_list_error();
          default: t_corrupt_pi(20000);
        endcase
      end
      default: found = 0;
    endcase
  endtask

  // Namespaces

  typedef struct {
    int nsid;
    int unsigned block;
    int unsigned ms;
    bit extended;
    int unsigned pi_type;
    bit pi_first;
  } pi_format_t;

  // Every format the tests use, on NSIDs 10 to 20, clear of the NSIDs that other tests use as invalid
  function void pi_format_list(ref pi_format_t f[$]);
    int only;
    f.delete();
    f.push_back('{10, 4096, 8, 1, 1, 0});
    f.push_back('{11, 4096, 8, 0, 1, 0});
    f.push_back('{12, 512, 8, 1, 2, 0});
    f.push_back('{13, 512, 16, 0, 3, 1});
    f.push_back('{14, 4096, 16, 1, 1, 0});
    f.push_back('{15, 512, 16, 1, 2, 1});
    f.push_back('{16, 4096, 8, 0, 3, 0});
    f.push_back('{17, 512, 8, 0, 0, 0});
    f.push_back('{18, 4096, 16, 0, 2, 0});
    f.push_back('{19, 512, 8, 1, 1, 0});
    f.push_back('{20, 512, 16, 1, 3, 0});
    // +pi_ns=N keeps one format, to look into a failure
    if ($value$plusargs("pi_ns=%d", only)) begin
      for (int i = f.size() - 1; i >= 0; i--) if (f[i].nsid != only) f.delete(i);
    end
  endfunction

  task pi_namespace(pi_format_t f, longint unsigned nsze = 64'h10_0000);
    tnv_pkg::tnv_be_rsp_t r = '0;
    be_store[f.nsid] = new(f.nsid, nsze, f.block);
    be_store[f.nsid].ms = f.ms;
    be_store[f.nsid].extended = f.extended;
    be_store[f.nsid].pi_type = f.pi_type;
    be_store[f.nsid].pi_first = f.pi_first;
    model.add_namespace(f.nsid, nsze, f.block);
    model.ns[f.nsid].ms = f.ms;
    model.ns[f.nsid].extended = f.extended;
    model.ns[f.nsid].pi_type = f.pi_type;
    model.ns[f.nsid].pi_first = f.pi_first;
    r.kind = tnv_pkg::BeNsConfig;
    r.payload.ns.ns_index = f.nsid - 1;
    r.payload.ns.valid = 1;
    r.payload.ns.nsze = nsze;
    r.payload.ns.lbaf.lbads = f.block == 4096 ? 12 : 9;
    r.payload.ns.lbaf.ms = f.ms;
    r.payload.ns.lbaf.extended = f.extended;
    r.payload.ns.lbaf.pi_type = f.pi_type;
    r.payload.ns.lbaf.pi_first = f.pi_first;
    r.payload.ns.attach = 32'h3;
    be.outq.push_back(r);
  endtask

  task pi_namespaces();
    pi_format_t f[$];
    pi_format_list(f);
    foreach (f[i]) pi_namespace(f[i]);
    wait_cycles(100);
  endtask

  // Commands

  // Bit buckets on Read SGLs; a block that falls wholly in buckets is not checked, so tests
  // that expect a given block to fail turn them off
  bit pi_buckets = 1;

  // n bytes of data from from on at addr, a line at a time
  function void pi_put(longint unsigned addr, const ref byte unsigned data[], input longint unsigned from,
                       input longint unsigned n);
    longint unsigned i = 0;
    while (i < n) begin
      longint unsigned a = addr + i;
      bit [511:0] line = '0;
      bit [63:0] strb = '0;
      for (int b = a[5:0]; b < 64 && i < n; b++) begin
        line[8*b+:8] = data[from+i];
        strb[b] = 1'b1;
        i++;
      end
      host.mem.write_line(a, line, strb);
    end
  endfunction

  // Host bytes of a command's buffers from its host streams, bit buckets skipped
  function void pi_write_host(tb_cmd c);
    longint unsigned pos = 0;
    foreach (c.seg_addr[s]) begin
      if (!(s < c.seg_bucket.size() && c.seg_bucket[s])) pi_put(c.seg_addr[s], c.wdata, pos, c.seg_len[s]);
      pos += c.seg_len[s];
    end
    pos = 0;
    foreach (c.meta_addr[s]) begin
      pi_put(c.meta_addr[s], c.meta_wdata, pos, c.meta_seg_len[s]);
      pos += c.meta_seg_len[s];
    end
  endfunction

  // Status from the checks and the PI model again, after a test changed the command or the media
  function void pi_predict(tb_cmd c);
    c.pi = tb_pi::info(c);
    c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScSuccess);
    c.alt_status.delete();
    model.predict_io(c);
    if (c.sqe.opc != tnv_pkg::OpcRead) pi_write_host(c);
    tb_pi::predict(c);
    if (c.sqe.opc == tnv_pkg::OpcRead) tb_pi::snapshot(c, host.mem);
  endfunction

  // A Read, Write or Compare with PI fields that pass on valid media. psdt 0 uses PRPs and MPTR,
  // 1 an SGL and MPTR, 2 SGLs for both. A Compare carries what a Read would deliver.
  function tb_cmd pi_cmd(bit [7:0] opc, int nsid, longint unsigned lba, int unsigned nlb, bit pract,
                         bit [2:0] prchk, int unsigned psdt = 0, int unsigned offset = 0, int unsigned max_items = 8);
    tb_cmd c = new(opc == tnv_pkg::OpcRead ? "pi_read" : (opc == tnv_pkg::OpcWrite ? "pi_write" : "pi_compare"));
    bit to_host = opc == tnv_pkg::OpcRead;
    byte unsigned hs[], hm[];
    tb_pi_info p;
    c.sqe.opc = opc;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = lba[31:0];
    c.sqe.cdw11 = lba[63:32];
    c.sqe.cdw12 = nlb - 1;
    tb_pi::good_fields(c, pract, prchk);
    c.pi = tb_pi::info(c);
    p = c.pi;
    if (opc != tnv_pkg::OpcWrite) tb_pi::seed(nsid, lba, nlb);
    if (opc == tnv_pkg::OpcWrite) tb_pi::make_write_stream(c, hs, hm);
    else if (opc == tnv_pkg::OpcCompare) begin
      byte unsigned data[], meta[];
      tb_pi::media(c, data, meta);
      tb_pi::host_view(p, data, meta, hs, hm);
    end
    c.wdata = hs;
    model.predict_io(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) begin
      if (psdt == 0) begin
        tb_build::prp_setup(c, p.host_len(), to_host, offset);
        c.wdata = hs;
        model.predict_io(c);
      end else begin
        tb_sgl_desc_t items[$];
        int unsigned per_seg[$];
        tb_sgl::random_items(p.host_len(), to_host && pi_buckets, max_items, items);
        tb_sgl::random_shape(items.size(), 3, per_seg);
        tb_sgl::attach(c, tb_sgl::lay_out(items, per_seg), to_host);
        c.wdata = hs;
      end
    end
    if (p.sep_meta_len() != 0 && c.exp_sct == 0 && c.exp_sc == 0) begin
      if (psdt == 2) begin
        tb_sgl_desc_t items[$];
        int unsigned per_seg[$];
        c.sqe.psdt = 2'b10;
        tb_sgl::random_items(p.sep_meta_len(), 0, 4, items);
        tb_sgl::random_shape(items.size(), 2, per_seg);
        tb_sgl::attach_meta(c, tb_sgl::meta_sgl(items, per_seg));
      end else tb_sgl::attach_meta(c, tb_sgl::meta_buffer(p.sep_meta_len()));
      c.meta_wdata = hm;
    end
    if (opc != tnv_pkg::OpcRead) pi_write_host(c);
    if (c.exp_sct == 0 && c.exp_sc == 0) tb_pi::predict(c);
    if (opc == tnv_pkg::OpcRead) tb_pi::snapshot(c, host.mem);
    return c;
  endfunction

  // Offset of the PI of block i in a Write's host stream, or in its separate metadata
  function longint unsigned pi_host_at(tb_cmd c, int unsigned i, output bit in_meta);
    tb_pi_info p = c.pi;
    in_meta = !p.extended;
    if (p.extended) return longint'(i) * (p.block + p.ms) + p.block + p.pi_at();
    return longint'(i) * p.ms + p.pi_at();
  endfunction

  // Damages one field of block i of a Write's host PI: 0 guard, 1 application tag, 2 reference tag, 3 a data byte
  function void pi_damage_write(tb_cmd c, int unsigned i, int unsigned field);
    bit in_meta;
    longint unsigned at = pi_host_at(c, i, in_meta);
    tb_pi_info p = c.pi;
    if (field == 3) begin
      longint unsigned d = longint'(i) * (p.block + (p.extended && p.host_meta() ? p.ms : 0)) +
          $urandom_range(0, p.block - 1);
      c.wdata[d] ^= 8'h01;
    end else begin
      longint unsigned k = at + (field == 0 ? $urandom_range(0, 1) : (field == 1 ? 2 + $urandom_range(0, 1) :
                                                                      4 + $urandom_range(0, 3)));
      if (in_meta) c.meta_wdata[k] ^= 8'h10 << $urandom_range(0, 3);
      else c.wdata[k] ^= 8'h10 << $urandom_range(0, 3);
    end
    pi_predict(c);
  endfunction

  // Damages the media of one block in the back end and the model: 0 guard, 1 application tag,
  // 2 reference tag, 3 a data byte
  function void pi_damage_media(int nsid, longint unsigned lba, int unsigned field);
    tb_ns_data ns = model.ns[nsid];
    longint unsigned key = lba * ns.ms + (ns.pi_first ? 0 : ns.ms - PiBytes);
    tb_pi::seed(nsid, lba, 1);
    if (field == 3) begin
      longint unsigned off = lba * ns.block + 64 * $urandom_range(0, ns.block / 64 - 1);
      bit [511:0] v = ns.get_line(off);
      int unsigned bit_at = $urandom_range(0, 511);
      v[bit_at] ^= 1'b1;
      ns.put_line(off, v);
      be_store[nsid].put_line(off, v);
    end else begin
      longint unsigned k = key + (field == 0 ? $urandom_range(0, 1) : (field == 1 ? 2 + $urandom_range(0, 1) :
                                                                      4 + $urandom_range(0, 3)));
      byte unsigned b = ns.get_meta(k) ^ (8'h01 << $urandom_range(0, 7));
      ns.meta[k] = b;
      be_store[nsid].meta[k] = b;
    end
  endfunction

  // Valid PI on the given blocks again, after a test damaged them
  function void pi_repair(int nsid, longint unsigned lba, int unsigned nlb);
    if (tb_pi::seeded.exists(nsid)) for (int unsigned i = 0; i < nlb; i++) tb_pi::seeded[nsid].delete(lba + i);
    tb_pi::seed(nsid, lba, nlb);
  endfunction

  task pi_run(tb_cmd c, int q, string what = "");
    host.submit(c, q);
    host.wait_cmd(c);
    if (what != "")
      check(c.exp_sct != 0 || c.exp_sc != 0 || c.succeeded() || what == "any",
            $sformatf("%s: %s expected to pass", what, c.describe()));
  endtask

  function bit expect_sc(tb_cmd c, bit [2:0] sct, bit [7:0] sc, string what);
    check(c.exp_sct == sct && c.exp_sc == sc,
          $sformatf("model: %s predicts %0h/%02h, the case needs %0h/%02h", what, c.exp_sct, c.exp_sc, sct, sc));
    return c.exp_sct == sct && c.exp_sc == sc;
  endfunction

  // Tests

  // A reference tag miss on the last block of 128 KiB, Read and Write, 4096 and 512-byte blocks,
  // extended and separate
  task t_pi_ref_last_128k();
    pi_format_t f[$];
    tb_cmd c;
    tb_pi::cross_every = 32;
    pi_buckets = 0;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int nsid = f[n].nsid;
      int unsigned nlb = 131072 / f[n].block;
      longint unsigned lba = 1000 + 1000 * n;
      // the 4096-byte formats of types 1 and 2 and one of 512 bytes
      if (!(nsid inside {10, 11, 12, 18})) continue;
      for (int psdt = 0; psdt < 2; psdt++) begin
        // Read with the media's reference tag wrong on the last block
        pi_damage_media(nsid, lba + nlb - 1, 2);
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, psdt);
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScRefTagCheck, "last block reference tag"));
        check(c.pi.fail_block == int'(nlb) - 1, $sformatf("model: failing block %0d of %0d", c.pi.fail_block, nlb));
        pi_run(c, 1);
        // without the reference tag check it passes
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b110, psdt);
        pi_run(c, 2, "no reference check");
        pi_repair(nsid, lba + nlb - 1, 1);
        // Write whose last block carries a wrong reference tag, then a good one, then the read back
        c = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, 0, 3'b111, psdt);
        pi_damage_write(c, nlb - 1, 2);
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScRefTagCheck, "written last block reference tag"));
        pi_run(c, 1);
        c = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, 0, 3'b111, psdt);
        pi_run(c, 2, "good write");
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, 1 - psdt);
        pi_run(c, 1, "read back");
      end
    end
    finish_checks();
  endtask

  // Guard and application tag misses on the first, a middle and the last block
  task t_pi_tag_misses();
    pi_format_t f[$];
    tb_cmd c;
    pi_buckets = 0;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int nsid = f[n].nsid;
      int unsigned nlb = f[n].block == 4096 ? 4 : 12;
      if (f[n].pi_type == 0) continue;
      for (int where = 0; where < 3; where++) begin
        int unsigned blk = where == 0 ? 0 : (where == 1 ? nlb / 2 : nlb - 1);
        for (int field = 0; field < 4; field++) begin
          longint unsigned lba = 5000 + 100 * (n * 12 + where * 4 + field);
          bit [7:0] sc = field == 1 ? tnv_pkg::ScAppTagCheck : tnv_pkg::ScGuardCheck;
          if (field == 2) continue;
          if (!knobs.kept(n + where + field)) continue;
          // Read of damaged media
          pi_damage_media(nsid, lba + blk, field);
          c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, (where + field) % 3, 4 * $urandom_range(0, 15));
          if (field == 1) c.sqe.cdw15[31:16] = 16'hFFFF;
          pi_predict(c);
          void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, sc, $sformatf("read block %0d field %0d", blk, field)));
          pi_run(c, 1);
          // the guard check off lets a damaged guard through, and APPMASK hides the bits it clears
          c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, field == 1 ? 3'b101 : 3'b011, where % 2);
          pi_run(c, 2, "check off");
          pi_repair(nsid, lba + blk, 1);
          // Write with the same damage in its host PI
          c = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, 0, 3'b111, (where + field + 1) % 3);
          if (field == 1) c.sqe.cdw15[31:16] = 16'hFFFF;
          pi_damage_write(c, blk, field);
          void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, sc, $sformatf("write block %0d field %0d", blk, field)));
          pi_run(c, 2);
          // a Compare that carries what a Read delivers fails on the same media check
          pi_damage_media(nsid, lba + blk, field);
          c = pi_cmd(tnv_pkg::OpcCompare, nsid, lba, nlb, 0, 3'b111, where % 2);
          if (field == 1) c.sqe.cdw15[31:16] = 16'hFFFF;
          pi_predict(c);
          void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, sc, $sformatf("compare block %0d field %0d", blk, field)));
          pi_run(c, 1);
          pi_repair(nsid, lba + blk, 1);
        end
      end
    end
    finish_checks();
  endtask

  // Every format: Write, Read back and Compare, with and without PRACT, on PRPs and SGLs
  task t_pi_formats();
    pi_format_t f[$];
    tb_cmd c;
    tb_pi::cross_every = 32;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int nsid = f[n].nsid;
      for (int k = 0; k < 8; k++) begin
        bit pract_w = k[0];
        bit pract_r = k[1];
        int unsigned psdt = k % 3;
        int unsigned nlb = f[n].block == 4096 ? $urandom_range(1, 6) : $urandom_range(1, 24);
        longint unsigned lba = 20000 + 64 * (n * 12 + k);
        int unsigned offset = 4 * $urandom_range(0, 1023);
        // a shortened run takes other cases of k on each format
        if (!knobs.kept(n + k)) continue;
        c = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, pract_w, 3'b111, psdt, offset);
        pi_run(c, 1, "write");
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, pract_r, 3'b111, (psdt + 1) % 3, offset);
        pi_run(c, 2, "read");
        c = pi_cmd(tnv_pkg::OpcCompare, nsid, lba, nlb, pract_r, 3'b111, (psdt + 2) % 3);
        pi_run(c, 1, "compare");
        // a Compare whose host bytes differ from what a Read delivers
        c = pi_cmd(tnv_pkg::OpcCompare, nsid, lba, nlb, pract_w, 3'b111, psdt);
        if (c.wdata.size() != 0) begin
          int unsigned byte_at = $urandom_range(0, c.wdata.size() - 1);
          c.wdata[byte_at] ^= 8'h5A;
        end
        pi_predict(c);
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScCompareFailure, "compare of altered data"));
        pi_run(c, 2);
      end
      // PRCHK 0 reads damaged media without a check, and PRACT with MS 16 still checks
      begin
        longint unsigned lba = 20000 + 64 * (n * 12 + 10);
        pi_damage_media(nsid, lba, 0);
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, 2, 0, 3'b000, 0);
        pi_run(c, 1, "no checks");
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, 2, 1, 3'b100, 1);
        pi_run(c, 2);
        pi_repair(nsid, lba, 1);
      end
    end
    finish_checks();
  endtask

  // Type 2 reference tags from ILBRT, PRACT made tags, and the escapes of each type
  // Compares with ILBRT one off on every protected format, which only type 2 checks
  task t_pi_compare_ref();
    tb_cmd c;
    pi_format_t f[$];
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int unsigned nlb = f[n].block == 4096 ? 4 : 16;
      if (f[n].pi_type == 0) continue;
      c = pi_cmd(tnv_pkg::OpcCompare, f[n].nsid, 41000 + 100 * n, nlb, 0, 3'b111, n % 3);
      c.sqe.cdw14 += 1;
      pi_predict(c);
      if (f[n].pi_type == 2)
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScRefTagCheck, "type 2 Compare with ILBRT off by one"));
      else void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "Compare with ILBRT off by one, no type 2 check"));
      pi_run(c, 1 + n % 2);
    end
    finish_checks();
  endtask

  task t_pi_type2_type3();
    tb_cmd c;
    pi_format_t f[$];
    pi_buckets = 0;
    start();
    io_queues(2, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int nsid = f[n].nsid;
      int unsigned nlb = f[n].block == 4096 ? 4 : 16;
      longint unsigned lba = 40000 + 100 * n;
      bit [31:0] ilbrt = 32'h7000_0000 + 32'(n << 8);
      bit [15:0] lbat = 16'hBEE0 | 16'(n);
      if (f[n].pi_type == 0) continue;

      // ILBRT: type 2 checks against it, type 1 takes SLBA, type 3 checks no reference tag
      c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, n % 3);
      c.sqe.cdw14 += 1;
      pi_predict(c);
      if (f[n].pi_type == 2)
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScRefTagCheck, "type 2 ILBRT off by one"));
      else void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, "ILBRT off by one, no type 2 check"));
      pi_run(c, 1);

      // PRACT with MS 8 makes the tags from LBAT and ILBRT, and a Read expecting others fails on them
      if (f[n].ms == 8) begin
        c = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, 1, 3'b111, n % 3);
        c.sqe.cdw14 = ilbrt;
        c.sqe.cdw15 = {16'hFFFF, lbat};
        pi_predict(c);
        pi_run(c, 2, "PRACT write");
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, (n + 1) % 3);
        c.sqe.cdw14 = ilbrt;
        c.sqe.cdw15 = {16'hFF00, lbat};
        pi_predict(c);
        pi_run(c, 1, "read of PRACT tags");
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 1, 3'b010, n % 3);
        c.sqe.cdw15[31:16] = 16'hFFFF;
        pi_predict(c);
        void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScAppTagCheck, "application tag of a PRACT write"));
        pi_run(c, 2);
        c = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b001, (n + 2) % 3);
        c.sqe.cdw14 = ilbrt + 1;
        pi_predict(c);
        if (f[n].pi_type == 2)
          void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScRefTagCheck, "PRACT reference tag of type 2"));
        pi_run(c, 1);
      end

      // escapes with a damaged guard: application tag FFFFh alone, with reference tag FFFFFFFFh, and the reference tag alone
      for (int e = 0; e < 3; e++) begin
        tb_ns_data ns = model.ns[nsid];
        longint unsigned b = lba + 20 + e;
        longint unsigned key = b * ns.ms + (ns.pi_first ? 0 : ns.ms - PiBytes);
        bit app_ff = e != 2;
        bit ref_ff = e != 0;
        bit escaped = app_ff && (f[n].pi_type != 3 || ref_ff);
        pi_repair(nsid, b, 1);
        for (int k = 0; k < 8; k++) begin
          byte unsigned v = ns.get_meta(key + k);
          if (k < 2) v ^= 8'h80;
          else if (k < 4 && app_ff) v = 8'hFF;
          else if (k >= 4 && ref_ff) v = 8'hFF;
          ns.meta[key+k] = v;
          be_store[nsid].meta[key+k] = v;
        end
        c = pi_cmd(tnv_pkg::OpcRead, nsid, b, 1, 0, 3'b111, e % 3);
        if (escaped) void'(expect_sc(c, tnv_pkg::SctGeneric, tnv_pkg::ScSuccess, $sformatf("escape case %0d", e)));
        else void'(expect_sc(c, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScGuardCheck, $sformatf("escape case %0d", e)));
        pi_run(c, 1);
        c = pi_cmd(tnv_pkg::OpcCompare, nsid, b, 1, 0, 3'b111, (e + 1) % 3);
        pi_run(c, 2);
        pi_repair(nsid, b, 1);
      end
    end
    finish_checks();
  endtask

  // Fused Compare and Write with PI: a match commits the Write's PI, a PI miss in the Compare
  // aborts the Write, and a PI miss in the Write fails the Write alone
  task t_pi_fused();
    pi_format_t f[$];
    tb_cmd cmp, wr, r;
    start();
    io_queues(1, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    foreach (f[n]) begin
      int nsid = f[n].nsid;
      int unsigned nlb = f[n].block == 4096 ? 2 : 8;
      longint unsigned lba = 60000 + 100 * n;
      for (int k = 0; k < 3; k++) begin
        if (!knobs.kept(n + k)) continue;
        cmp = pi_cmd(tnv_pkg::OpcCompare, nsid, lba, nlb, k == 2, 3'b111, k % 3);
        cmp.sqe.fuse = 2'b01;
        wr = pi_cmd(tnv_pkg::OpcWrite, nsid, lba, nlb, k == 1, 3'b111, (k + 1) % 3);
        wr.sqe.fuse = 2'b10;
        if (k == 1 && f[n].pi_type != 0) begin
          pi_damage_media(nsid, lba + nlb - 1, 0);
          pi_predict(cmp);
          void'(expect_sc(cmp, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScGuardCheck, "fused compare guard"));
          wr.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScAbortFailedFused);
        end else if (k == 2 && f[n].pi_type != 0) begin
          wr.sqe.cdw15[31:16] = 16'hFFFF;
          pi_damage_write(wr, 0, 1);
          void'(expect_sc(wr, tnv_pkg::SctMediaIntegrity, tnv_pkg::ScAppTagCheck, "fused write application tag"));
        end
        submit_pair(cmp, wr, 1);
        host.wait_cmd(cmp);
        host.wait_cmd(wr);
        if (k == 1 && f[n].pi_type != 0) pi_repair(nsid, lba + nlb - 1, 1);
        r = pi_cmd(tnv_pkg::OpcRead, nsid, lba, nlb, 0, 3'b111, k % 3);
        pi_run(r, 1, "read after the pair");
      end
    end
    finish_checks();
  endtask

  // A 4096 + 8 extended stream of 32 blocks, 64-byte aligned on one SGL data block: every host
  // beat carries 64 bytes of the stream, so there are exactly 2,052 of them each way
  task t_pi_full_beats();
    pi_format_t f[$];
    tb_cmd c;
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    longint unsigned stream = 32 * (4096 + 8);
    start();
    io_queues(1, 16, 16);
    pi_namespaces();
    pi_format_list(f);
    for (int dir = 0; dir < 2; dir++) begin
      bit read = dir == 1;
      c = pi_cmd(read ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite, 10, 3000, 32, 0, 3'b111, 0);
      // one data block descriptor in the SQE, so no descriptor is read
      host.release_cmd(c);
      c.seg_addr.delete();
      c.seg_len.delete();
      c.seg_bucket.delete();
      items.delete();
      items.push_back(tb_sgl::desc(host.alloc_pages(33), stream, SglDataBlock));
      per_seg.delete();
      c.sqe.psdt = 2'b01;
      tb_sgl::attach(c, items[0], read);
      pi_predict(c);
      check(c.nbytes == stream && c.seg_len.size() == 1, $sformatf("model: stream of %0d bytes in %0d pieces",
                                                                    c.nbytes, c.seg_len.size()));
      pi_run(c, 1, read ? "read" : "write");
      begin
        int unsigned w_all = host_w_by_cmd.exists(c.serial) ? host_w_by_cmd[c.serial] : 0;
        int unsigned w_full = host_w_full_by_cmd.exists(c.serial) ? host_w_full_by_cmd[c.serial] : 0;
        int unsigned r_all = host_r_by_cmd.exists(c.serial) ? host_r_by_cmd[c.serial] : 0;
        if (read) begin
          check(w_all == stream / 64 && w_full == stream / 64,
                $sformatf("%s: %0d host write beats, %0d of them full, expected %0d full", c.describe(), w_all,
                          w_full, stream / 64));
          $display("MEASURE pi_extended_read_full_beats %0d %0d", w_full, stream / 64);
        end else begin
          check(r_all == stream / 64,
                $sformatf("%s: %0d host read beats, expected %0d", c.describe(), r_all, stream / 64));
          $display("MEASURE pi_extended_write_read_beats %0d %0d", r_all, stream / 64);
        end
      end
    end
    finish_checks();
  endtask

  // Random traffic

  // A random command of a random PI format, valid on the media the model holds
  function tb_cmd pi_random_cmd(longint unsigned lba, int unsigned max_bytes, bit allow_compare = 1);
    pi_format_t f[$];
    pi_format_t g;
    tb_cmd c;
    int unsigned nlb;
    int unsigned pick = $urandom_range(0, 99);
    bit [7:0] opc = pick < 45 ? tnv_pkg::OpcRead : (pick < 90 || !allow_compare ? tnv_pkg::OpcWrite : tnv_pkg::OpcCompare);
    pi_format_list(f);
    g = f[$urandom_range(0, f.size() - 1)];
    nlb = $urandom_range(1, max_bytes / g.block > 16 ? 16 : max_bytes / g.block);
    c = pi_cmd(opc, g.nsid, lba, nlb, $urandom_range(0, 1), $urandom_range(0, 7), $urandom_range(0, 2),
               $urandom_range(0, 3) == 0 ? 0 : 4 * $urandom_range(0, 1023), 8);
    pi_label(c, "valid");
    return c;
  endfunction

  // random_mix with PI commands on every format beside the plain ones
  task t_random_mix_pi();
    knobs.host_jitter = 300;
    tb_pi::cross_every = 32;
    start();
    io_queues(8, 32, 32, 2);
    pi_namespaces();
    for (int i = 0; i < knobs.scaled(300); i++) begin
      int q = $urandom_range(1, 8);
      int k;
      tb_cmd c;
      lba_slot(q, k);
      if ($urandom_range(0, 1)) c = pi_random_cmd(500000 + 128 * longint'(k), 65536);
      else c = random_rw(1 + q % 2, 500000 + 128 * longint'(k), 128, 65536);
      lba_holder[k] = c;
      host.submit(c, q, $urandom_range(0, 2) != 0);
    end
    for (int s = 1; s <= 8; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end
    finish_checks();
  endtask

  // Format and fields of a PI command in its name, so a miss or failure shows them
  function void pi_label(tb_cmd c, string fault);
    tb_ns_data ns = model.ns[c.sqe.nsid];
    c.name = $sformatf("%s/%s/%s%0d+%0d/t%0d/pract%0d/prchk%03b/psdt%0d", c.name, fault,
                       ns.extended ? "ext" : "sep", ns.block, ns.ms, ns.pi_type, c.sqe.cdw12[29],
                       c.sqe.cdw12[28:26], c.sqe.psdt);
  endfunction

  // One PI fault with the model's status: damaged host PI or data on a Write, tags the media
  // does not hold on a Read, or damaged media under a Read or Compare. One in four takes a
  // random PRCHK, so the damaged field may go unchecked and the command pass. Returns the
  // blocks to repair, if any.
  function tb_cmd corrupt_pi_cmd(longint unsigned lba, output int repair_nsid, output longint unsigned repair_lba);
    pi_format_t f[$];
    pi_format_t g;
    tb_cmd c;
    int unsigned nlb;
    int unsigned blk;
    int unsigned kind = $urandom_range(0, 4);
    int unsigned psdt = $urandom_range(0, 2);
    bit [2:0] prchk = $urandom_range(0, 3) == 0 ? 3'($urandom_range(0, 7)) : 3'b111;
    bit pract = $urandom_range(0, 1);
    int unsigned field;
    string fault;
    pi_format_list(f);
    do g = f[$urandom_range(0, f.size() - 1)]; while (g.pi_type == 0);
    nlb = $urandom_range(1, 16384 / g.block > 16 ? 16 : 16384 / g.block);
    blk = $urandom_range(0, nlb - 1);
    repair_nsid = 0;
    case (kind)
      0: begin
        // with PRACT and MS 8 the block makes the PI itself, so there is none to damage
        if (g.ms == PiBytes) pract = 0;
        c = pi_cmd(tnv_pkg::OpcWrite, g.nsid, lba, nlb, pract, prchk, psdt);
        c.sqe.cdw15[31:16] = 16'hFFFF;
        field = g.pi_type == 3 ? ($urandom_range(0, 2) == 2 ? 3 : $urandom_range(0, 1)) : $urandom_range(0, 3);
        fault = field == 0 ? "host_guard" : (field == 1 ? "host_app" : (field == 2 ? "host_ref" : "host_data"));
        pi_damage_write(c, blk, field);
        // a field that PRCHK leaves unchecked reaches the media
        repair_nsid = g.nsid;
        repair_lba = lba + blk;
      end
      1: begin
        c = pi_cmd(tnv_pkg::OpcRead, g.nsid, lba, nlb, pract, prchk, psdt);
        c.sqe.cdw15[15:0] ^= 16'h0100;
        c.sqe.cdw15[31:16] |= 16'h0100;
        fault = "lbat";
        pi_predict(c);
      end
      2: begin
        c = pi_cmd(tnv_pkg::OpcRead, g.nsid, lba, nlb, pract, prchk, psdt);
        // type 2 misses its reference tag, the others an application tag bit under the mask
        if (g.pi_type == 2) begin
          c.sqe.cdw14 += 32'h10;
          fault = "ilbrt";
        end else begin
          c.sqe.cdw15[15:0] ^= 16'h0001;
          c.sqe.cdw15[31:16] |= 16'h0001;
          fault = "lbat";
        end
        pi_predict(c);
      end
      3: begin
        field = $urandom_range(0, 1) ? 3 : 0;
        fault = field == 3 ? "media_data" : "media_guard";
        pi_damage_media(g.nsid, lba + blk, field);
        c = pi_cmd($urandom_range(0, 3) == 0 ? tnv_pkg::OpcCompare : tnv_pkg::OpcRead, g.nsid, lba, nlb,
                   pract, prchk, psdt);
        repair_nsid = g.nsid;
        repair_lba = lba + blk;
      end
      default: begin
        // type 3 has no reference tag check
        field = g.pi_type == 3 ? 1 : $urandom_range(1, 2);
        fault = field == 1 ? "media_app" : "media_ref";
        pi_damage_media(g.nsid, lba + blk, field);
        c = pi_cmd($urandom_range(0, 3) == 0 ? tnv_pkg::OpcCompare : tnv_pkg::OpcRead, g.nsid, lba, nlb,
                   pract, prchk, psdt);
        repair_nsid = g.nsid;
        repair_lba = lba + blk;
      end
    endcase
    pi_label(c, kind inside {1, 2} ? fault : $sformatf("%s@%0d", fault, blk));
    c.corrupt = 1;
    return c;
  endfunction

  // Fails a stall and prints the commands outstanding, oldest first. The AER kept outstanding
  // does not count. Returns 0 when nothing but the AER is outstanding.
  function bit corrupt_show_stall();
    tb_cmd open_cmds[$];
    foreach (host.outstanding[key]) begin
      tb_cmd c = host.outstanding[key];
      if (!(c.admin && c.sqe.opc == tnv_pkg::OpcAsyncEventReq)) open_cmds.push_back(c);
    end
    if (open_cmds.size() == 0) return 0;
    open_cmds.sort(c) with (c.t_submit);
    // a note as well, because fail() stops printing after its first 40 errors
    note($sformatf("STALL: %0d commands outstanding after %0d completions, the last %0d cycles ago, oldest %s submitted at cycle %0d",
                   open_cmds.size(), host.completions, now() - host.last_progress, open_cmds[0].describe(),
                   open_cmds[0].t_submit));
    fail("stall, see the STALL line");
    if (corrupt_stall_cmd != null)
      note($sformatf("  waited longest: %s submitted at cycle %0d", corrupt_stall_cmd.describe(),
                     corrupt_stall_cmd.t_submit));
    note($sformatf("  oldest: PSDT %0d, PRP1 or SGL1 %h, PRP2 %h, MPTR %h, %0s host error", open_cmds[0].sqe.psdt,
                   open_cmds[0].sqe.dptr1, open_cmds[0].sqe.dptr2, open_cmds[0].sqe.mptr,
                   host_read_error_hit.exists(open_cmds[0].serial) ? "met a" : "no"));
    foreach (open_cmds[0].seg_addr[i])
      note($sformatf("  oldest: segment %0d at %h, %0d bytes", i, open_cmds[0].seg_addr[i], open_cmds[0].seg_len[i]));
    foreach (open_cmds[i]) begin
      if (i == 40) begin
        note($sformatf("  and %0d more", open_cmds.size() - 40));
        break;
      end
      note($sformatf("  outstanding %s, submitted at cycle %0d", open_cmds[i].describe(), open_cmds[i].t_submit));
    end
    return 1;
  endfunction

  // Last completion of each SQ, taken from the host's finished list
  int unsigned corrupt_seen;
  longint unsigned corrupt_sq_done[int];
  tb_cmd corrupt_stall_cmd;

  // An SQ whose oldest command has waited stall_limit cycles, with no completion of that SQ
  // meanwhile, has stalled even while other SQs complete. Returns the SQ, or -1 for none.
  function int corrupt_stalled_sq(longint unsigned stall_limit);
    while (corrupt_seen < host.finished.size()) begin
      corrupt_sq_done[host.finished[corrupt_seen].sqid] = host.finished[corrupt_seen].t_done;
      corrupt_seen++;
    end
    foreach (host.outstanding[key]) begin
      tb_cmd c = host.outstanding[key];
      longint unsigned since = c.t_submit;
      if (c.admin && c.sqe.opc == tnv_pkg::OpcAsyncEventReq) continue;
      if (corrupt_sq_done.exists(c.sqid) && corrupt_sq_done[c.sqid] > since) since = corrupt_sq_done[c.sqid];
      if (now() - since > stall_limit) begin
        corrupt_stall_cmd = c;
        return c.sqid;
      end
    end
    return -1;
  endfunction

  // PRP, SGL and PI in one mix, one command in five corrupted, bad doorbells and a host
  // read error every thousand beats
  task t_corrupt_pi(int unsigned commands);
    int nq = 8;
    int unsigned bad_doorbells = 0;
    int unsigned corrupted = 0;
    int unsigned pi_corrupted = 0;
    int unsigned pi_valid = 0;
    bit [1:0] last_fuse[int];
    bit need_plain[int];
    int repair_nsid[int];
    longint unsigned repair_lba[int];
    real pct;
    longint unsigned stall_limit;
    void'($value$plusargs("commands=%d", commands));
    commands = knobs.scaled(commands);
    knobs.host_err_per_100k_beats = 100;
    knobs.host_write_err_per_100k_beats = 100;
    knobs.max_cycles = 64'd40_000_000;
    stall_limit = knobs.stall_cycles * 9 / 10;
    tb_pi::cross_every = 32;
    start();
    io_queues(nq, 32, 64, 2);
    pi_namespaces();
    fork
      aer_loop();
      // a stall fails here, with the oldest command first, before the queue and slot waits give up
      forever begin
        wait_cycles(100);
        if (corrupt_stalled_sq(stall_limit) >= 0 && corrupt_show_stall()) begin
          stop_now = 1;
          wait (0);
        end
      end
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
      int unsigned pick = $urandom_range(0, 14);
      bit bad = !need_plain[q] && pick < 3;
      lba_slot(q, k);
      lba = 200000 + 16 * longint'(k);
      if (repair_nsid.exists(k)) begin
        pi_repair(repair_nsid[k], repair_lba[k], 1);
        repair_nsid.delete(k);
      end
      if (bad && pick == 0) begin
        int kind = $urandom_range(0, 12);
        while (kind inside {10, 11} && last_fuse[q] == 2'b01) kind = $urandom_range(0, 9);
        c = corrupt_cmd(kind, lba);
      end else if (bad && pick == 1) begin
        c = corrupt_sgl_cmd(lba);
        lba_holder[k] = c;
      end else if (bad) begin
        int rn;
        longint unsigned rl;
        c = corrupt_pi_cmd(lba, rn, rl);
        if (rn != 0) begin
          repair_nsid[k] = rn;
          repair_lba[k] = rl;
        end
        lba_holder[k] = c;
        pi_corrupted++;
      end else begin
        int unsigned sel = $urandom_range(0, 2);
        if (sel == 0) c = valid_cmd(nsid, lba);
        else if (sel == 1) begin
          int unsigned block = model.ns[nsid].block;
          int unsigned nlb = $urandom_range(1, 16384 / block > 16 ? 16 : 16384 / block);
          c = tb_sgl::rw($urandom_range(0, 1) ? tnv_pkg::OpcRead : tnv_pkg::OpcWrite, nsid, lba, nlb, 16, 4);
        end else begin
          c = pi_random_cmd(lba, 16384);
          pi_valid++;
        end
        lba_holder[k] = c;
      end
      if (bad) corrupted++;
      host_write_err_ok[c.serial] = 1;
      host.submit(c, q, $urandom_range(0, 2) != 0);
      last_fuse[q] = c.sqe.fuse;
      need_plain[q] = c.sqe.fuse == 2'b01;
      if ($urandom_range(0, 149) == 0) begin
        bad_doorbell(nq);
        bad_doorbells++;
      end
      if (i % 1000 == 999)
        note($sformatf("%0d commands submitted, %0d completed, %0d corrupted completed with %0d misses", i + 1,
                       host.completions, host.corrupt_total, host.corrupt_miss));
    end
    for (int s = 1; s <= nq; s++) begin
      longint unsigned t;
      host.ring(s, t);
    end
    host.last_progress = now();
    while (host.outstanding.size() > (aer_loop_idle ? 1 : 0) || !aer_loop_idle) begin
      @(posedge vif.clk);
      if (corrupt_stalled_sq(stall_limit) >= 0 && corrupt_show_stall()) begin
        stop_now = 1;
        wait (0);
      end
    end
    wait_cycles(3000);
    aer_loop_stop = 1;
    wait_cycles(10);
    finish_checks();
    note($sformatf("%0d commands, %0d corrupted (%0d with PI faults), %0d valid with PI, %0d completed as corrupted, %0d misses, %0d bad doorbells, %0d AER events, %0d commands met a host error",
                   commands, corrupted, pi_corrupted, pi_valid, host.corrupt_total, host.corrupt_miss, bad_doorbells,
                   aer_events, host_read_error_hit.size()));
    note($sformatf("%0d host error beats in %0d read and %0d write beats", host_err_beats, host_r_beats, host_w_beats));
    check(host_err_beats != 0, "no host error beat was given");
    check(host.corrupt_total == corrupted, $sformatf("%0d corrupted commands submitted, %0d completed", corrupted,
                                                     host.corrupt_total));
    if (bad_doorbells != 0) check(aer_events != 0, "bad doorbells raised no Error event");
    if (host.corrupt_total != 0) begin
      pct = 100.0 * real'(host.corrupt_total - host.corrupt_miss) / real'(host.corrupt_total);
      $display("MEASURE corrupt_pi_status_match_pct%s %0.2f 99.5", build_suffix, pct);
      check(pct >= 99.5, $sformatf("corrupted commands with PI: status matches the model on %0.2f%%, below 99.5%%",
                                   pct));
    end else begin
      $display("MEASURE corrupt_pi_status_match_pct%s none 99.5", build_suffix);
      fail("no corrupted command completed");
    end
  endtask


  // One command at a time whose PRP list read returns an error, each of which must end with
  // Data Transfer Error: a plain Write, protected Writes of 4096-byte extended and separate
  // formats, a protected Read, then a protected Write of 512 + 8 byte extended blocks. A plain
  // Write without error comes last. PRP1 starts 2048 bytes into its page. Taken from the
  // corrupt_pi stall on seed 3, where a Write of the 512 + 16 PI-first format met a PRP list error.
  task t_corrupt_pi_list_error();
    int nsid[$] = '{1, 10, 11, 14, 15, 12, 2};
    bit write[$] = '{1, 1, 1, 1, 0, 1, 1};
    int stalled = 0;
    int only = -1;
    int unsigned offset = 2048;
    // +list_case=N runs case N alone, +offset=N moves PRP1
    void'($value$plusargs("list_case=%d", only));
    void'($value$plusargs("offset=%d", offset));
    start();
    io_queues(nsid.size(), 16, 16);
    pi_namespaces();
    foreach (nsid[i]) begin
      longint unsigned lba = 40000 + 64 * i;
      // three pages or more, so PRP2 points at a list
      int unsigned nlb = model.ns[nsid[i]].block == 4096 ? 3 : 14;
      tb_cmd c;
      if (only >= 0 && i != only) continue;
      if (model.ns[nsid[i]].ms == 0) begin
        c = write[i] ? tb_build::write(nsid[i], lba, nlb, offset) : tb_build::read(nsid[i], lba, nlb, offset);
      end else begin
        c = pi_cmd(write[i] ? tnv_pkg::OpcWrite : tnv_pkg::OpcRead, nsid[i], lba, nlb, 0, 3'b111, 0, offset);
        pi_label(c, "list_error");
      end
      if (i + 1 < nsid.size()) begin
        add_error(0, 0, c.sqe.dptr2, c.sqe.dptr2 + 8, 1, tnv_pkg::AxiRespSlverr);
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScDataXferError);
        c.alt_status.delete();
      end
      host.submit(c, i + 1);
      host.wait_cmd(c, 10000);
      if (!c.done) stalled++;
      err_rules.delete();
    end
    if (stalled != 0) begin
      void'(corrupt_show_stall());
      stop_now = 1;
      wait (0);
    end
    finish_checks();
  endtask
