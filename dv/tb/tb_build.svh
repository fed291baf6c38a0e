// Building commands, their PRPs and host buffers

class tb_build;

  // Data pages and PRP entries for nbytes; list_slots > 0 places the PRP list
  // so that its first page has exactly that many entry slots.
  static function void prp_setup(tb_cmd c, longint unsigned nbytes, bit to_host,
                                 int unsigned offset = 0, tb_prp_mode_e mode = PrpAuto,
                                 int unsigned list_slots = 0);
    longint unsigned page0 = host.alloc_pages(1);
    longint unsigned first = (nbytes < 4096 - offset) ? nbytes : 4096 - offset;
    longint unsigned rem = nbytes - first;
    int unsigned npages = (rem + 4095) / 4096;
    longint unsigned pages[$];
    tb_region_kind_e kind = to_host ? RegionDataIn : RegionDataOut;

    c.nbytes = nbytes;
    c.data_to_host = to_host;
    c.sqe.dptr1 = page0 + offset;
    c.sqe.dptr2 = 0;
    c.seg_addr.push_back(page0 + offset);
    c.seg_len.push_back(first);
    c.region_ids.push_back(host.regions.add(kind, page0 + offset, first, c.serial));
    for (int unsigned i = 0; i < npages; i++) begin
      longint unsigned p = host.alloc_pages(1);
      longint unsigned len = (rem - 4096 * i < 4096) ? rem - 4096 * i : 4096;
      pages.push_back(p);
      c.seg_addr.push_back(p);
      c.seg_len.push_back(len);
      c.region_ids.push_back(host.regions.add(kind, p, len, c.serial));
    end

    // exactly two pages always use PRP2 as a page pointer
    if (npages == 1) c.sqe.dptr2 = pages[0];
    else if (npages >= 1) begin
      longint unsigned list = host.alloc_pages(1);
      int unsigned slot;
      int unsigned in_page = 0;
      longint unsigned start;
      if (list_slots == 0) list_slots = $urandom_range(1, 512);
      slot = 512 - list_slots;
      start = list + 8 * slot;
      c.sqe.dptr2 = start;
      c.list_pages.push_back(list);
      for (int unsigned i = 0; i < npages; i++) begin
        // the last slot of a list page chains on when more than one entry remains
        if (slot == 511 && npages - i > 1) begin
          longint unsigned next = host.alloc_pages(1);
          host.mem.write_qword(list + 8 * slot, next);
          c.region_ids.push_back(host.regions.add(RegionPrpList, start, 8 * (in_page + 1), c.serial));
          list = next;
          c.list_pages.push_back(list);
          slot = 0;
          in_page = 0;
          start = list;
        end
        host.mem.write_qword(list + 8 * slot, pages[i]);
        slot++;
        in_page++;
      end
      c.region_ids.push_back(host.regions.add(RegionPrpList, start, 8 * in_page, c.serial));
    end

    if (!to_host) begin
      longint unsigned pos = 0;
      c.wdata = new[nbytes];
      foreach (c.wdata[i]) c.wdata[i] = $urandom();
      foreach (c.seg_addr[s]) begin
        host.mem.write_bytes(c.seg_addr[s], c.wdata, pos, c.seg_len[s]);
        pos += c.seg_len[s];
      end
    end
  endfunction

  static function tb_cmd io(bit [7:0] opc, int nsid, longint unsigned slba, int unsigned nlb,
                            int unsigned offset = 0, tb_prp_mode_e mode = PrpAuto,
                            int unsigned list_slots = 0);
    tb_cmd c = new("io");
    longint unsigned bytes;
    c.sqe.opc = opc;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = slba[31:0];
    c.sqe.cdw11 = slba[63:32];
    c.sqe.cdw12 = nlb - 1;
    bytes = model.host_bytes(c);
    if (bytes != 0) prp_setup(c, bytes, opc == tnv_pkg::OpcRead, offset, mode, list_slots);
    model.predict_io(c);
    return c;
  endfunction

  static function tb_cmd read(int nsid, longint unsigned slba, int unsigned nlb, int unsigned offset = 0,
                              tb_prp_mode_e mode = PrpAuto, int unsigned list_slots = 0);
    tb_cmd c = new("read");
    c.sqe.opc = tnv_pkg::OpcRead;
    fill_rw(c, nsid, slba, nlb, 1, offset, mode, list_slots);
    return c;
  endfunction

  static function tb_cmd write(int nsid, longint unsigned slba, int unsigned nlb, int unsigned offset = 0,
                               tb_prp_mode_e mode = PrpAuto, int unsigned list_slots = 0);
    tb_cmd c = new("write");
    c.sqe.opc = tnv_pkg::OpcWrite;
    fill_rw(c, nsid, slba, nlb, 0, offset, mode, list_slots);
    return c;
  endfunction

  // Compare against the model's media, or against altered data when miscompare is set
  static function tb_cmd compare(int nsid, longint unsigned slba, int unsigned nlb, bit miscompare = 0);
    tb_cmd c = new("compare");
    byte unsigned exp[];
    longint unsigned pos = 0;
    c.sqe.opc = tnv_pkg::OpcCompare;
    fill_rw(c, nsid, slba, nlb, 0, 0, PrpAuto, 0);
    if (c.nbytes != 0) begin
      model.ns_read(nsid, slba * model.ns[nsid].block, c.nbytes, exp);
      if (miscompare) begin
        longint unsigned at = $urandom_range(0, c.nbytes - 1);
        exp[at] ^= 8'h5A;
      end
      c.wdata = exp;
      foreach (c.seg_addr[s]) begin
        host.mem.write_bytes(c.seg_addr[s], c.wdata, pos, c.seg_len[s]);
        pos += c.seg_len[s];
      end
      if (miscompare && c.exp_sc == tnv_pkg::ScSuccess && c.exp_sct == 0)
        c.expect_status(tnv_pkg::SctMediaIntegrity, tnv_pkg::ScCompareFailure);
    end
    return c;
  endfunction

  static function void fill_rw(tb_cmd c, int nsid, longint unsigned slba, int unsigned nlb, bit to_host,
                               int unsigned offset, tb_prp_mode_e mode, int unsigned list_slots);
    longint unsigned bytes;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = slba[31:0];
    c.sqe.cdw11 = slba[63:32];
    c.sqe.cdw12 = nlb - 1;
    model.predict_io(c);
    bytes = model.host_bytes(c);
    if (bytes != 0 && bytes <= MdtsBytes) prp_setup(c, bytes, to_host, offset, mode, list_slots);
    model.predict_io(c);
  endfunction

  static function tb_cmd flush(int nsid);
    tb_cmd c = new("flush");
    c.sqe.opc = tnv_pkg::OpcFlush;
    c.sqe.nsid = nsid;
    model.predict_io(c);
    return c;
  endfunction

  static function tb_cmd write_zeroes(int nsid, longint unsigned slba, int unsigned nlb);
    tb_cmd c = new("write_zeroes");
    c.sqe.opc = tnv_pkg::OpcWriteZeroes;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = slba[31:0];
    c.sqe.cdw11 = slba[63:32];
    c.sqe.cdw12 = nlb - 1;
    model.predict_io(c);
    return c;
  endfunction

  static function tb_cmd dsm(int nsid, int unsigned ranges);
    tb_cmd c = new("dsm");
    c.sqe.opc = tnv_pkg::OpcDsm;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = ranges - 1;
    c.sqe.cdw11 = 32'h4;
    prp_setup(c, ranges * 16, 0);
    model.predict_io(c);
    return c;
  endfunction

  // Admin commands

  static function tb_cmd admin(bit [7:0] opc);
    tb_cmd c = new("admin");
    c.admin = 1;
    c.sqe.opc = opc;
    return c;
  endfunction

  static function tb_cmd create_cq(int qid, int unsigned entries, int vec, bit ien, bit pc = 1,
                                   longint unsigned base = 0);
    tb_cmd c = admin(tnv_pkg::OpcCreateIoCq);
    c.name = "create_cq";
    if (base == 0) base = host.alloc_pages((entries * 16 + 4095) / 4096);
    c.sqe.dptr1 = base;
    c.sqe.cdw10 = {16'(entries - 1), 16'(qid)};
    c.sqe.cdw11 = {16'(vec), 14'h0, ien, pc};
    model.predict_admin(c);
    return c;
  endfunction

  static function tb_cmd create_sq(int qid, int unsigned entries, int cqid, bit [1:0] prio = 0, bit pc = 1,
                                   longint unsigned base = 0);
    tb_cmd c = admin(tnv_pkg::OpcCreateIoSq);
    c.name = "create_sq";
    if (base == 0) base = host.alloc_pages((entries * 64 + 4095) / 4096);
    c.sqe.dptr1 = base;
    c.sqe.cdw10 = {16'(entries - 1), 16'(qid)};
    c.sqe.cdw11 = {16'(cqid), 13'h0, prio, pc};
    model.predict_admin(c);
    return c;
  endfunction

  static function tb_cmd delete_q(bit sq, int qid);
    tb_cmd c = admin(sq ? tnv_pkg::OpcDeleteIoSq : tnv_pkg::OpcDeleteIoCq);
    c.name = sq ? "delete_sq" : "delete_cq";
    c.sqe.cdw10 = qid;
    model.predict_admin(c);
    return c;
  endfunction

  static function tb_cmd features(bit set, bit [7:0] fid, bit [31:0] cdw11 = 0);
    tb_cmd c = admin(set ? tnv_pkg::OpcSetFeatures : tnv_pkg::OpcGetFeatures);
    c.name = set ? "set_features" : "get_features";
    c.sqe.cdw10 = fid;
    c.sqe.cdw11 = cdw11;
    model.predict_admin(c);
    return c;
  endfunction

  static function tb_cmd aer();
    tb_cmd c = admin(tnv_pkg::OpcAsyncEventReq);
    c.name = "aer";
    model.predict_admin(c);
    return c;
  endfunction

  // Mailbox commands served by the firmware model
  static function tb_cmd firmware(bit [7:0] opc, bit [31:0] cdw10);
    tb_cmd c = admin(opc);
    longint unsigned n;
    c.name = "firmware";
    c.sqe.cdw10 = cdw10;
    n = tb_model::firmware_bytes(c.sqe);
    if (n != 0) prp_setup(c, n, tb_model::firmware_to_host(opc));
    model.predict_admin(c);
    return c;
  endfunction
endclass
