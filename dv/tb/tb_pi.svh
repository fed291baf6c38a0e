// Protection information model: guard, tags, host layout and expected outcome

localparam int unsigned PiBytes = 8;
localparam bit [2:0] PrchkGuard = 3'b100;
localparam bit [2:0] PrchkApp = 3'b010;
localparam bit [2:0] PrchkRef = 3'b001;
// reference tags of type 2 media are ILBRT = LBA + this offset in every test
localparam bit [31:0] PiType2Offset = 32'h0100_0000;

class tb_pi_info;
  // namespace format when the command was built
  int unsigned block;
  int unsigned ms;
  bit extended;
  int unsigned pi_type;
  bit pi_first;

  // command fields
  bit pract;
  bit [2:0] prchk;
  bit [31:0] ilbrt;
  bit [15:0] lbat;
  bit [15:0] lbatm;
  bit [31:0] lba;
  int unsigned nlb;

  // buffer regions a Write leaves, and host bytes before a Read
  byte unsigned buf_data[];
  byte unsigned buf_meta[];
  byte unsigned old_host[];
  byte unsigned old_meta[];

  // first failing block, -1 when every block passes
  int fail_block = -1;
  bit [7:0] fail_sc;

  function bit host_meta();
    return ms != 0 && !(pract && ms == PiBytes && pi_type != 0);
  endfunction

  function longint unsigned host_len();
    return longint'(nlb) * (block + (extended && host_meta() ? ms : 0));
  endfunction

  function longint unsigned sep_meta_len();
    return (!extended && host_meta()) ? longint'(nlb) * ms : 0;
  endfunction

  function int unsigned pi_at();
    return pi_first ? 0 : ms - PiBytes;
  endfunction

  function bit [31:0] exp_ref(int unsigned i);
    if (pi_type == 2) return ilbrt + i;
    return lba + i;
  endfunction
endclass

class tb_pi;
  // The byte table is only a speed-up built from the bitwise routine, and every
  // cross_every-th guard is computed both ways
  static int unsigned cross_every = 4;
  static bit [15:0] table_crc[256];
  static bit table_ready;
  static int unsigned cross_checks;
  // blocks whose media PI has been made valid or written, per namespace
  static bit seeded[int][longint unsigned];

  // CRC-16 T10-DIF: polynomial 8BB7h, initial 0, no reflection, most significant bit first
  static function bit [15:0] crc_byte(bit [15:0] crc, byte unsigned value);
    crc ^= {value, 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
    return crc;
  endfunction

  static function void make_table();
    byte unsigned digits[] = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    bit [15:0] residue = 16'h0;
    for (int v = 0; v < 256; v++) table_crc[v] = crc_byte(16'h0, v[7:0]);
    table_ready = 1;
    // the check value of CRC-16 T10-DIF over the ASCII digits 1 to 9 is D0DBh
    foreach (digits[i]) residue = crc_byte(residue, digits[i]);
    check(residue == 16'hD0DB, $sformatf("model: CRC-16 T10-DIF of 123456789 is %04h, expected D0DBh", residue));
  endfunction

  static function bit [15:0] crc_bits(bit [15:0] crc, const ref byte unsigned data[], input longint unsigned from,
                                      input longint unsigned n);
    for (longint unsigned i = 0; i < n; i++) crc = crc_byte(crc, data[from+i]);
    return crc;
  endfunction

  static function bit [15:0] crc_fast(bit [15:0] crc, const ref byte unsigned data[], input longint unsigned from,
                                      input longint unsigned n);
    if (!table_ready) make_table();
    for (longint unsigned i = 0; i < n; i++) crc = {crc[7:0], 8'h00} ^ table_crc[crc[15:8] ^ data[from+i]];
    return crc;
  endfunction

  static function bit [15:0] crc(bit [15:0] crc_in, const ref byte unsigned data[], input longint unsigned from,
                                 input longint unsigned n);
    bit [15:0] fast = crc_fast(crc_in, data, from, n);
    if (!table_ready) make_table();
    if ((cross_checks++ % cross_every) == 0) begin
      bit [15:0] slow = crc_bits(crc_in, data, from, n);
      if (slow != fast) fail($sformatf("model: table CRC %04h differs from the bitwise CRC %04h", fast, slow));
      return slow;
    end
    return fast;
  endfunction

  // Guard of block i: its data, then the metadata bytes ahead of the PI
  static function bit [15:0] guard(tb_pi_info p, const ref byte unsigned data[], input longint unsigned doff,
                                   const ref byte unsigned meta[], input longint unsigned moff);
    bit [15:0] g = crc(16'h0, data, doff, p.block);
    return crc(g, meta, moff, p.pi_at());
  endfunction

  // PI fields are big-endian
  static function void put_pi(ref byte unsigned meta[], input longint unsigned at, input bit [15:0] g,
                              input bit [15:0] app, input bit [31:0] ref_tag);
    bit [63:0] v = {g, app, ref_tag};
    for (int k = 0; k < 8; k++) meta[at+k] = v[63-8*k-:8];
  endfunction

  static function void get_pi(const ref byte unsigned meta[], input longint unsigned at, output bit [15:0] g,
                              output bit [15:0] app, output bit [31:0] ref_tag);
    bit [63:0] v;
    for (int k = 0; k < 8; k++) v[63-8*k-:8] = meta[at+k];
    {g, app, ref_tag} = v;
  endfunction

  // Checks of one block in the specification's order, 0 when it passes or is escaped
  static function bit [7:0] check_block(tb_pi_info p, const ref byte unsigned data[], input longint unsigned doff,
                                        const ref byte unsigned meta[], input longint unsigned moff,
                                        input int unsigned i);
    bit [15:0] g, app;
    bit [31:0] ref_tag;
    if (p.pi_type == 0 || p.ms < PiBytes) return 0;
    get_pi(meta, moff + p.pi_at(), g, app, ref_tag);
    if (app == 16'hFFFF && (p.pi_type != 3 || ref_tag == 32'hFFFF_FFFF)) return 0;
    if ((p.prchk & PrchkGuard) != 0 && g != guard(p, data, doff, meta, moff)) return tnv_pkg::ScGuardCheck;
    if ((p.prchk & PrchkApp) != 0 && ((app ^ p.lbat) & p.lbatm) != 0) return tnv_pkg::ScAppTagCheck;
    if ((p.prchk & PrchkRef) != 0 && p.pi_type != 3 && ref_tag != p.exp_ref(i)) return tnv_pkg::ScRefTagCheck;
    return 0;
  endfunction

  static function tb_pi_info info(tb_cmd c);
    tb_pi_info p = new();
    tb_ns_data ns = model.ns[c.sqe.nsid];
    p.block = ns.block;
    p.ms = ns.ms;
    p.extended = ns.extended;
    p.pi_type = ns.pi_type;
    p.pi_first = ns.pi_first;
    p.pract = c.sqe.cdw12[29];
    p.prchk = c.sqe.cdw12[28:26];
    p.ilbrt = c.sqe.cdw14;
    p.lbat = c.sqe.cdw15[15:0];
    p.lbatm = c.sqe.cdw15[31:16];
    p.lba = c.sqe.cdw10;
    p.nlb = c.nlb();
    return p;
  endfunction

  // Conventions of the media PI that valid commands keep
  static function bit [15:0] ns_app(int nsid);
    return 16'h5A00 | 16'(nsid);
  endfunction

  static function bit [31:0] ns_ref(tb_ns_data ns, longint unsigned lba);
    if (ns.pi_type == 2) return lba[31:0] + PiType2Offset;
    if (ns.pi_type == 3) return 32'h3300_0000 ^ lba[31:0];
    return lba[31:0];
  endfunction

  // Media PI of blocks no test has written yet is made valid in the back end and the model alike
  static function void seed(int nsid, longint unsigned lba, int unsigned nlb);
    tb_ns_data ns = model.ns[nsid];
    tb_pi_info p;
    if (ns.pi_type == 0 || ns.ms < PiBytes) return;
    p = new();
    p.block = ns.block;
    p.ms = ns.ms;
    p.pi_first = ns.pi_first;
    p.pi_type = ns.pi_type;
    for (int unsigned i = 0; i < nlb; i++) begin
      byte unsigned data[];
      byte unsigned meta[];
      longint unsigned key = (lba + i) * ns.ms;
      if (seeded.exists(nsid) && seeded[nsid].exists(lba + i)) continue;
      seeded[nsid][lba+i] = 1;
      model.ns_read(nsid, (lba + i) * ns.block, ns.block, data);
      meta = new[ns.ms];
      foreach (meta[k]) meta[k] = ns.get_meta(key + k);
      put_pi(meta, p.pi_at(), guard(p, data, 0, meta, 0), ns_app(nsid), ns_ref(ns, lba + i));
      foreach (meta[k]) begin
        ns.meta[key+k] = meta[k];
        if (be_store.exists(nsid)) be_store[nsid].meta[key+k] = meta[k];
      end
    end
  endfunction

  // Fields of a command that passes every check on seeded or validly written media
  static function void good_fields(tb_cmd c, bit pract, bit [2:0] prchk);
    tb_ns_data ns = model.ns[c.sqe.nsid];
    c.sqe.cdw12[29] = pract;
    c.sqe.cdw12[28:26] = prchk;
    c.sqe.cdw14 = ns.pi_type == 3 ? 32'h3300_0000 ^ c.sqe.cdw10 : ns_ref(ns, c.slba());
    c.sqe.cdw15 = {16'($urandom), ns_app(c.sqe.nsid)};
  endfunction

  // Host stream of a Write: valid data and metadata for the namespace's conventions
  static function void make_write_stream(tb_cmd c, output byte unsigned hs[], output byte unsigned hm[]);
    tb_pi_info p = info(c);
    tb_ns_data ns = model.ns[c.sqe.nsid];
    longint unsigned pos = 0;
    byte unsigned data[];
    byte unsigned meta[];
    data = new[p.block];
    meta = new[p.ms];
    hs = new[p.host_len()];
    hm = new[p.sep_meta_len()];
    for (int unsigned i = 0; i < p.nlb; i++) begin
      foreach (data[k]) data[k] = $urandom();
      foreach (meta[k]) meta[k] = $urandom();
      if (p.pi_type != 0 && p.ms >= PiBytes)
        put_pi(meta, p.pi_at(), guard(p, data, 0, meta, 0), ns_app(c.sqe.nsid),
               p.pi_type == 3 ? p.ilbrt : p.exp_ref(i));
      foreach (data[k]) hs[pos++] = data[k];
      if (p.host_meta()) begin
        if (p.extended) foreach (meta[k]) hs[pos++] = meta[k];
        else foreach (meta[k]) hm[i*p.ms+k] = meta[k];
      end
    end
  endfunction

  // Buffer regions and status of a Write from its host stream
  static function void predict_write(tb_cmd c);
    tb_pi_info p = c.pi;
    longint unsigned pos = 0;
    p.buf_data = new[longint'(p.nlb) * p.block];
    p.buf_meta = new[longint'(p.nlb) * p.ms];
    for (int unsigned i = 0; i < p.nlb; i++) begin
      for (int unsigned k = 0; k < p.block; k++) p.buf_data[i*p.block+k] = c.wdata[pos++];
      if (p.host_meta()) begin
        for (int unsigned k = 0; k < p.ms; k++) begin
          if (p.extended) p.buf_meta[i*p.ms+k] = c.wdata[pos++];
          else p.buf_meta[i*p.ms+k] = c.meta_wdata[i*p.ms+k];
        end
      end
    end
    for (int unsigned i = 0; i < p.nlb; i++) begin
      if (!p.host_meta()) begin
        // PRACT with MS 8: the block makes the PI, the type 3 reference tag being ILBRT for every block
        put_pi(p.buf_meta, i * p.ms, guard(p, p.buf_data, i * p.block, p.buf_meta, i * p.ms), p.lbat,
               p.pi_type == 3 ? p.ilbrt : p.exp_ref(i));
      end else if (p.fail_block < 0) begin
        bit [7:0] sc = check_block(p, p.buf_data, i * p.block, p.buf_meta, i * p.ms, i);
        if (sc != 0) begin
          p.fail_block = i;
          p.fail_sc = sc;
        end
      end
    end
  endfunction

  // Media of a Read or Compare as the model holds it, in buffer layout
  static function void media(tb_cmd c, output byte unsigned data[], output byte unsigned meta[]);
    tb_pi_info p = c.pi;
    tb_ns_data ns = model.ns[c.sqe.nsid];
    longint unsigned key = c.slba() * p.ms;
    model.ns_read(c.sqe.nsid, c.slba() * p.block, longint'(p.nlb) * p.block, data);
    meta = new[longint'(p.nlb) * p.ms];
    foreach (meta[k]) meta[k] = ns.get_meta(key + k);
  endfunction

  // What a successful Read delivers: the host stream and the separate metadata
  static function void host_view(tb_pi_info p, const ref byte unsigned data[], const ref byte unsigned meta[],
                                 output byte unsigned hs[], output byte unsigned hm[]);
    longint unsigned pos = 0;
    hs = new[p.host_len()];
    hm = new[p.sep_meta_len()];
    for (int unsigned i = 0; i < p.nlb; i++) begin
      for (int unsigned k = 0; k < p.block; k++) hs[pos++] = data[i*p.block+k];
      if (p.host_meta() && p.extended) for (int unsigned k = 0; k < p.ms; k++) hs[pos++] = meta[i*p.ms+k];
    end
    if (hm.size() != 0) foreach (hm[k]) hm[k] = meta[k];
  endfunction

  // A Read's block whose host bytes all fall in SGL bit buckets is not checked
  static function bit bucketed(tb_cmd c, int unsigned i);
    tb_pi_info p = c.pi;
    longint unsigned stride = p.block + (p.extended && p.host_meta() ? p.ms : 0);
    longint unsigned lo = longint'(i) * stride;
    longint unsigned pos = 0;
    if (c.sqe.opc != tnv_pkg::OpcRead || p.sep_meta_len() != 0) return 0;
    foreach (c.seg_len[s]) begin
      if (pos + c.seg_len[s] > lo && pos < lo + stride && !(s < c.seg_bucket.size() && c.seg_bucket[s])) return 0;
      pos += c.seg_len[s];
    end
    return 1;
  endfunction

  static function void predict_read(tb_cmd c);
    tb_pi_info p = c.pi;
    byte unsigned data[];
    byte unsigned meta[];
    media(c, data, meta);
    for (int unsigned i = 0; i < p.nlb && p.fail_block < 0; i++) begin
      bit [7:0] sc;
      if (bucketed(c, i)) continue;
      sc = check_block(p, data, i * p.block, meta, i * p.ms, i);
      if (sc != 0) begin
        p.fail_block = i;
        p.fail_sc = sc;
      end
    end
  endfunction

  // Status from the model; a Compare that passes its checks compares what a Read would deliver
  static function void predict(tb_cmd c);
    tb_pi_info p = c.pi;
    p.fail_block = -1;
    if (c.sqe.opc == tnv_pkg::OpcWrite) predict_write(c);
    else predict_read(c);
    if (c.exp_sct != 0 || c.exp_sc != 0) return;
    if (p.fail_block >= 0) begin
      c.expect_status(tnv_pkg::SctMediaIntegrity, p.fail_sc);
      return;
    end
    if (c.sqe.opc == tnv_pkg::OpcCompare) begin
      byte unsigned data[], meta[], hs[], hm[];
      bit same;
      media(c, data, meta);
      host_view(p, data, meta, hs, hm);
      same = hs.size() == c.wdata.size() && hm.size() == c.meta_wdata.size();
      if (same) foreach (hs[k]) if (hs[k] != c.wdata[k]) same = 0;
      if (same) foreach (hm[k]) if (hm[k] != c.meta_wdata[k]) same = 0;
      if (!same) c.expect_status(tnv_pkg::SctMediaIntegrity, tnv_pkg::ScCompareFailure);
    end
  endfunction

  // Host bytes in transfer order, bit bucket spans skipped
  static function void gather(tb_sparse_mem mem, longint unsigned addr[$], longint unsigned len[$], bit bucket[$],
                              ref byte unsigned out[], ref bit skip[]);
    longint unsigned pos = 0;
    foreach (addr[s]) begin
      bit [511:0] line;
      longint unsigned held = '1;
      for (longint unsigned i = 0; i < len[s]; i++) begin
        longint unsigned a = addr[s] + i;
        skip[pos] = s < bucket.size() && bucket[s];
        if (!skip[pos]) begin
          // one line read serves its 64 bytes
          if ((a >> 6) != held) begin
            line = mem.read_line(a);
            held = a >> 6;
          end
          out[pos] = line[8*a[5:0]+:8];
        end
        pos++;
      end
    end
  endfunction

  // Host bytes of the command's buffers, read before a Read runs
  static function void snapshot(tb_cmd c, tb_sparse_mem mem);
    tb_pi_info p = c.pi;
    bit skip[];
    longint unsigned seg_len[$];
    longint unsigned meta_len[$];
    bit none[$];
    foreach (c.seg_len[s]) seg_len.push_back(c.seg_len[s]);
    p.old_host = new[c.nbytes];
    skip = new[c.nbytes];
    gather(mem, c.seg_addr, seg_len, c.seg_bucket, p.old_host, skip);
    p.old_meta = new[c.meta_len];
    skip = new[c.meta_len];
    gather(mem, c.meta_addr, c.meta_seg_len, none, p.old_meta, skip);
  endfunction

  // Host and media against the model at completion
  static function void verify(tb_cmd c, tb_sparse_mem mem);
    tb_pi_info p = c.pi;
    tb_ns_data ns = model.ns[c.sqe.nsid];
    longint unsigned key = c.slba() * p.ms;
    longint unsigned off = c.slba() * p.block;
    int unsigned bad = 0;
    int unsigned written = 0;
    bit ok = c.succeeded();
    if (c.sqe.opc == tnv_pkg::OpcRead) begin
      byte unsigned data[], meta[], hs[], hm[], got[], got_meta[];
      bit skip[], skip_meta[];
      longint unsigned seg_len[$];
      bit none[$];
      longint unsigned past = '1;
      longint unsigned past_meta = '1;
      int unsigned late = 0;
      media(c, data, meta);
      host_view(p, data, meta, hs, hm);
      foreach (c.seg_len[s]) seg_len.push_back(c.seg_len[s]);
      got = new[c.nbytes];
      skip = new[c.nbytes];
      got_meta = new[c.meta_len];
      skip_meta = new[c.meta_len];
      check(hs.size() == c.nbytes && hm.size() == c.meta_len,
            $sformatf("%s: model host stream %0d and metadata %0d bytes, command built with %0d and %0d", c.describe(),
                      hs.size(), hm.size(), c.nbytes, c.meta_len));
      if (hs.size() != c.nbytes || hm.size() != c.meta_len) return;
      gather(mem, c.seg_addr, seg_len, c.seg_bucket, got, skip);
      gather(mem, c.meta_addr, c.meta_seg_len, none, got_meta, skip_meta);
      // a failing Read leaves each host byte as it was or as a good Read would have written it,
      // and after a PI failure every byte of the blocks past the failing one as it was
      if (c.status.sct == tnv_pkg::SctMediaIntegrity && c.status_ok() && p.fail_block >= 0) begin
        longint unsigned stride = p.block + (p.extended && p.host_meta() ? p.ms : 0);
        past = longint'(p.fail_block + 1) * stride;
        past_meta = longint'(p.fail_block + 1) * p.ms;
      end
      foreach (got[k]) begin
        if (skip[k]) continue;
        if (k >= past && got[k] != p.old_host[k]) late++;
        else if (got[k] != hs[k] && (ok || got[k] != p.old_host[k])) bad++;
        else if (!ok && got[k] != p.old_host[k]) written++;
      end
      foreach (got_meta[k]) begin
        if (k >= past_meta && got_meta[k] != p.old_meta[k]) late++;
        else if (got_meta[k] != hm[k] && (ok || got_meta[k] != p.old_meta[k])) bad++;
        else if (!ok && got_meta[k] != p.old_meta[k]) written++;
      end
      check(late == 0, $sformatf("%s: %0d host bytes written past failing block %0d", c.describe(), late,
                                 p.fail_block));
      check(bad == 0, $sformatf("%s: %0d of %0d host data and metadata bytes wrong (status %0h/%02h)", c.describe(),
                                bad, c.nbytes + c.meta_len, c.status.sct, c.status.sc));
      if (!ok && trace) note($sformatf("%s: failing Read wrote %0d host bytes", c.describe(), written));
    end else if (c.sqe.opc == tnv_pkg::OpcWrite && ok && c.status_ok()) begin
      // a Write the model expected to fail stays out of the model, so the media check shows it
      model.ns_write(c.sqe.nsid, off, p.buf_data);
      foreach (p.buf_meta[k]) ns.meta[key+k] = p.buf_meta[k];
      for (int unsigned i = 0; i < p.nlb; i++) seeded[c.sqe.nsid][c.slba()+i] = 1;
    end
    // the media, which the back end took from the buffer regions, matches the model whatever the outcome;
    // a fused Compare's Write may have reached the media before the Compare's entry is seen, so the
    // Write's own check covers those blocks
    if (be_store.exists(c.sqe.nsid) && !(c.sqe.opc == tnv_pkg::OpcCompare && c.sqe.fuse == 2'b01)) begin
      tb_ns_data st = be_store[c.sqe.nsid];
      bad = 0;
      for (longint unsigned i = 0; i < longint'(p.nlb) * p.block; i += 64)
        if (st.get_line(off + i) != ns.get_line(off + i)) bad++;
      for (longint unsigned k = 0; k < longint'(p.nlb) * p.ms; k++)
        if (st.get_meta(key + k) != ns.get_meta(key + k)) bad++;
      check(bad == 0, $sformatf("%s: %0d media lines and metadata bytes differ from the model (status %0h/%02h)",
                                c.describe(), bad, c.status.sct, c.status.sc));
    end
    p.buf_data.delete();
    p.buf_meta.delete();
    p.old_host.delete();
    p.old_meta.delete();
  endfunction
endclass
