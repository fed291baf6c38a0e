// SGL layouts in host memory and the reference walk that predicts their outcome

localparam bit [3:0] SglDataBlock = 4'h0;
localparam bit [3:0] SglBitBucket = 4'h1;
localparam bit [3:0] SglSegment = 4'h2;
localparam bit [3:0] SglLastSegment = 4'h3;
localparam bit [3:0] SglSubAddress = 4'h0;
localparam bit [3:0] SglSubOffset = 4'h1;
localparam int unsigned SglMaxSegments = 64;
localparam int unsigned SglMaxDescriptors = 256;
localparam int unsigned SglDescBytes = 16;
// SGL Data Block Granularity Invalid: data blocks must be dword aligned and sized
localparam bit [7:0] ScSglGranularity = 8'h1E;

typedef struct {
  longint unsigned addr;
  longint unsigned len;
  bit [7:0] id;
} tb_sgl_desc_t;

// Outcome of one walk: status, the spans in transfer order and the segments read
class tb_sgl_walk;
  bit [2:0] sct;
  bit [7:0] sc;
  longint unsigned total;
  int unsigned segments;
  int unsigned descriptors;
  longint unsigned span_addr[$];
  longint unsigned span_len[$];
  bit span_bucket[$];
  longint unsigned seg_addr[$];
  longint unsigned seg_len[$];
  // kinds of the descriptors read, in the SQE [0] and in segments [1]
  bit [1:0][3:0] kinds;

  function bit ok();
    return sct == 0 && sc == 0;
  endfunction

  function void error(bit [7:0] code);
    sct = tnv_pkg::SctGeneric;
    sc = code;
  endfunction
endclass

class tb_sgl;
  // walk of the last command attached, whose counts a metadata walk continues
  static tb_sgl_walk last_walk;

  // Descriptor access

  static function tb_sgl_desc_t desc(longint unsigned addr, longint unsigned len, bit [3:0] kind,
                                     bit [3:0] sub = SglSubAddress);
    tb_sgl_desc_t d;
    d.addr = addr;
    d.len = len;
    d.id = {kind, sub};
    return d;
  endfunction

  static function tb_sgl_desc_t read_desc(tb_sparse_mem mem, longint unsigned addr);
    tb_sgl_desc_t d;
    bit [63:0] upper = mem.read_qword(addr + 8);
    d.addr = mem.read_qword(addr);
    d.len = upper[31:0];
    d.id = upper[63:56];
    return d;
  endfunction

  static function void write_desc(tb_sparse_mem mem, longint unsigned addr, tb_sgl_desc_t d);
    mem.write_qword(addr, d.addr);
    mem.write_qword(addr + 8, {d.id, 24'h0, d.len[31:0]});
  endfunction

  static function tb_sgl_desc_t sqe_desc(tnv_pkg::tnv_sqe_t s);
    tb_sgl_desc_t d;
    d.addr = s.dptr1;
    d.len = s.dptr2[31:0];
    d.id = s.dptr2[63:56];
    return d;
  endfunction

  static function void set_sqe_desc(ref tnv_pkg::tnv_sqe_t s, input tb_sgl_desc_t d);
    s.dptr1 = d.addr;
    s.dptr2 = {d.id, 24'h0, d.len[31:0]};
  endfunction

  // Reference walk of the specification's rules. SGL1 counts as a descriptor
  // and as a segment of one, but only segments fetched from host memory
  // count towards the segment limit. A metadata walk continues the counts
  // of its data walk.
  static function tb_sgl_walk walk(tb_sparse_mem mem, tb_sgl_desc_t first, longint unsigned need, bit to_host,
                                   bit meta = 0, tb_sgl_walk counts = null);
    tb_sgl_walk w = new();
    tb_sgl_desc_t d = first;
    bit [7:0] length_code = meta ? tnv_pkg::ScInvalidSglMetaLen : tnv_pkg::ScInvalidSglDataLen;
    longint unsigned next = 0;
    longint unsigned left = 0;
    bit in_last = 0;
    bit from_host = 0;
    if (counts != null) begin
      w.descriptors = counts.descriptors;
      w.segments = counts.segments;
    end
    forever begin
      bit [3:0] kind = d.id[7:4];
      bit [3:0] sub = d.id[3:0];
      bit last_in_segment = left == 0;
      bit final_desc = last_in_segment && (!from_host || in_last);
      w.descriptors++;
      if (w.descriptors > SglMaxDescriptors) w.error(tnv_pkg::ScInvalidSglCount);
      else if (sub == SglSubOffset) w.error(tnv_pkg::ScSglOffsetInvalid);
      if (!w.ok()) return w;
      if (kind <= SglLastSegment) w.kinds[from_host][kind] = 1;
      case (kind)
        SglDataBlock, SglBitBucket: begin
          if (sub != SglSubAddress || (kind == SglBitBucket && (!to_host || meta))) w.error(tnv_pkg::ScInvalidSglType);
          else if (from_host && last_in_segment && !in_last) w.error(tnv_pkg::ScInvalidSglLastSeg);
          else if (kind == SglDataBlock && (d.addr % 4 != 0 || d.len % 4 != 0)) w.error(ScSglGranularity);
          else if (w.total + d.len > need || (w.total + d.len == need && !final_desc) ||
                   (final_desc && w.total + d.len < need))
            w.error(length_code);
          if (!w.ok()) return w;
          if (d.len != 0) begin
            w.span_addr.push_back(d.addr);
            w.span_len.push_back(d.len);
            w.span_bucket.push_back(kind == SglBitBucket);
          end
          w.total += d.len;
          if (final_desc) return w;
        end
        SglSegment, SglLastSegment: begin
          if (sub != SglSubAddress) w.error(tnv_pkg::ScInvalidSglType);
          else if (!last_in_segment || in_last || d.len == 0 || d.len % SglDescBytes != 0 ||
                   d.addr % SglDescBytes != 0)
            w.error(tnv_pkg::ScInvalidSglLastSeg);
          else if (w.segments == SglMaxSegments) w.error(tnv_pkg::ScInvalidSglCount);
          if (!w.ok()) return w;
          w.segments++;
          w.seg_addr.push_back(d.addr);
          w.seg_len.push_back(d.len);
          next = d.addr;
          left = d.len / SglDescBytes;
          in_last = kind == SglLastSegment;
          from_host = 1;
        end
        default: begin
          w.error(tnv_pkg::ScInvalidSglType);
          return w;
        end
      endcase
      d = read_desc(mem, next);
      next += SglDescBytes;
      left--;
    end
  endfunction

  // Building layouts

  // A data block of len bytes at a random dword offset in fresh pages
  static function tb_sgl_desc_t data_block(longint unsigned len);
    longint unsigned offset = 4 * $urandom_range(0, 1023);
    longint unsigned base = host.alloc_pages((offset + len + 4095) / 4096 + 1);
    return desc(base + offset, len, SglDataBlock);
  endfunction

  // Addresses of bit buckets and zero-length blocks lie in no region, so any access to them fails
  static function tb_sgl_desc_t bucket(longint unsigned len);
    return desc(64'hB000_0000_0000_0000 | (longint'($urandom()) << 12) | $urandom_range(0, 4095), len,
                SglBitBucket);
  endfunction

  static function tb_sgl_desc_t empty_block();
    return desc(host.alloc_pages(1) + 4 * $urandom_range(0, 1023), 0, SglDataBlock);
  endfunction

  // Room for n descriptors, 16-byte aligned anywhere in a page, so segments may cross into the next
  static function longint unsigned segment_room(int unsigned n);
    longint unsigned bytes = longint'(n) * SglDescBytes;
    longint unsigned offset = SglDescBytes * $urandom_range(0, 255);
    return host.alloc_pages((offset + bytes + 4095) / 4096 + 1) + offset;
  endfunction

  // Lays out the descriptors with per_seg[i] of them in segment i and a
  // segment or last segment descriptor closing every segment but the last.
  // With no segments the single descriptor goes into the SQE.
  static function tb_sgl_desc_t lay_out(tb_sgl_desc_t items[$], int unsigned per_seg[$]);
    tb_sgl_desc_t first;
    longint unsigned base[$];
    int unsigned k = 0;
    if (per_seg.size() == 0) return items[0];
    foreach (per_seg[i]) base.push_back(segment_room(per_seg[i] + (i + 1 < per_seg.size() ? 1 : 0)));
    foreach (per_seg[i]) begin
      longint unsigned a = base[i];
      for (int unsigned j = 0; j < per_seg[i]; j++) begin
        write_desc(host.mem, a, items[k++]);
        a += SglDescBytes;
      end
      if (i + 1 < per_seg.size()) begin
        int unsigned n = per_seg[i+1] + (i + 2 < per_seg.size() ? 1 : 0);
        write_desc(host.mem, a, desc(base[i+1], n * SglDescBytes, i + 2 < per_seg.size() ? SglSegment : SglLastSegment));
      end
    end
    first = desc(base[0], (per_seg[0] + (per_seg.size() > 1 ? 1 : 0)) * SglDescBytes,
                 per_seg.size() > 1 ? SglSegment : SglLastSegment);
    return first;
  endfunction

  // Random pieces of nbytes: dword blocks, bit buckets on reads and zero-length blocks, never last
  static function void random_items(longint unsigned nbytes, bit to_host, int unsigned max_items,
                                    ref tb_sgl_desc_t items[$]);
    longint unsigned left = nbytes;
    items.delete();
    while (left != 0) begin
      longint unsigned len;
      int unsigned pick = $urandom_range(0, 99);
      if (items.size() + 1 >= max_items) len = left;
      else if (pick < 30) len = 4 * $urandom_range(1, 16);
      else if (pick < 60) len = 4 * $urandom_range(1, 1024);
      else len = 4 * $urandom_range(1, 4096);
      if (len > left) len = left;
      if ($urandom_range(0, 9) == 0 && items.size() + 2 < max_items) items.push_back(empty_block());
      if (to_host && $urandom_range(0, 7) == 0) items.push_back(bucket(len));
      else items.push_back(data_block(len));
      left -= len;
    end
  endfunction

  // Random segment shape for n items, with at most max_segs segments
  static function void random_shape(int unsigned n, int unsigned max_segs, ref int unsigned per_seg[$]);
    int unsigned left = n;
    per_seg.delete();
    if (n == 1 && $urandom_range(0, 2) == 0) return;
    while (left != 0) begin
      int unsigned take = per_seg.size() + 1 >= max_segs ? left : $urandom_range(1, left);
      if ($urandom_range(0, 1)) take = (take + 3) / 4;
      if (take > 255) take = 255;
      per_seg.push_back(take);
      left -= take;
    end
  endfunction

  // Host buffers of a command from the walk, and its expected status
  static function void attach(tb_cmd c, tb_sgl_desc_t first, bit to_host);
    tb_sgl_walk w;
    tb_region_kind_e kind = to_host ? RegionDataIn : RegionDataOut;
    longint unsigned pos = 0;
    c.sqe.psdt = 2'b01;
    set_sqe_desc(c.sqe, first);
    c.data_to_host = to_host;
    model.predict_io(c);
    c.nbytes = model.host_bytes(c);
    if (c.exp_sct != 0 || c.exp_sc != 0 || c.nbytes == 0) return;
    w = walk(host.mem, first, c.nbytes, to_host);
    last_walk = w;
    c.sgl_kinds |= w.kinds;
    if (!w.ok()) c.expect_status(w.sct, w.sc);
    foreach (w.seg_addr[i]) c.region_ids.push_back(host.regions.add(RegionPrpList, w.seg_addr[i], w.seg_len[i], c.serial));
    foreach (w.span_addr[i]) begin
      c.seg_addr.push_back(w.span_bucket[i] ? 0 : w.span_addr[i]);
      c.seg_len.push_back(w.span_len[i]);
      c.seg_bucket.push_back(w.span_bucket[i]);
      if (!w.span_bucket[i]) c.region_ids.push_back(host.regions.add(kind, w.span_addr[i], w.span_len[i], c.serial));
    end
    if (!to_host) begin
      if (c.wdata.size() != c.nbytes) begin
        c.wdata = new[c.nbytes];
        foreach (c.wdata[i]) c.wdata[i] = $urandom();
      end
      foreach (c.seg_addr[s]) begin
        if (!c.seg_bucket[s]) host.mem.write_bytes(c.seg_addr[s], c.wdata, pos, c.seg_len[s]);
        pos += c.seg_len[s];
      end
    end
  endfunction

  // Separate metadata through MPTR: meta_len contiguous bytes for PSDT 00b
  // and 01b, one descriptor at MPTR for 10b. Call after the data is attached.
  static function void attach_meta(tb_cmd c, longint unsigned mptr);
    tb_ns_data ns = model.ns[c.sqe.nsid];
    bit to_host = c.sqe.opc == tnv_pkg::OpcRead;
    tb_region_kind_e kind = to_host ? RegionDataIn : RegionDataOut;
    longint unsigned pos = 0;
    c.sqe.mptr = mptr;
    c.meta_len = longint'(c.nlb()) * ns.ms;
    if (c.meta_len == 0 || c.exp_sct != 0 || c.exp_sc != 0) return;
    if (c.sqe.psdt == 2'b10) begin
      tb_sgl_walk w;
      if (mptr % SglDescBytes != 0) begin
        c.expect_status(tnv_pkg::SctGeneric, tnv_pkg::ScInvalidSglLastSeg);
        return;
      end
      c.region_ids.push_back(host.regions.add(RegionPrpList, mptr, SglDescBytes, c.serial));
      w = walk(host.mem, read_desc(host.mem, mptr), c.meta_len, to_host, 1, last_walk);
      c.sgl_kinds |= w.kinds;
      if (!w.ok()) c.expect_status(w.sct, w.sc);
      foreach (w.seg_addr[i]) c.region_ids.push_back(host.regions.add(RegionPrpList, w.seg_addr[i], w.seg_len[i], c.serial));
      foreach (w.span_addr[i]) begin
        c.meta_addr.push_back(w.span_addr[i]);
        c.meta_seg_len.push_back(w.span_len[i]);
      end
    end else begin
      c.meta_addr.push_back(mptr);
      c.meta_seg_len.push_back(c.meta_len);
    end
    foreach (c.meta_addr[i]) c.region_ids.push_back(host.regions.add(kind, c.meta_addr[i], c.meta_seg_len[i], c.serial));
    if (!to_host) begin
      c.meta_wdata = new[c.meta_len];
      foreach (c.meta_wdata[i]) c.meta_wdata[i] = $urandom();
      foreach (c.meta_addr[i]) begin
        host.mem.write_bytes(c.meta_addr[i], c.meta_wdata, pos, c.meta_seg_len[i]);
        pos += c.meta_seg_len[i];
      end
    end
  endfunction

  // A contiguous metadata buffer at a dword offset
  static function longint unsigned meta_buffer(longint unsigned len);
    longint unsigned offset = 4 * $urandom_range(0, 1023);
    return host.alloc_pages((offset + len + 4095) / 4096 + 1) + offset;
  endfunction

  // The descriptor at MPTR for a metadata SGL over the given layout
  static function longint unsigned meta_sgl(tb_sgl_desc_t items[$], int unsigned per_seg[$]);
    longint unsigned mptr = segment_room(1);
    write_desc(host.mem, mptr, lay_out(items, per_seg));
    return mptr;
  endfunction

  static function tb_cmd command(string name, bit [7:0] opc, int nsid, longint unsigned slba, int unsigned nlb);
    tb_cmd c = new(name);
    c.sqe.opc = opc;
    c.sqe.nsid = nsid;
    c.sqe.cdw10 = slba[31:0];
    c.sqe.cdw11 = slba[63:32];
    c.sqe.cdw12 = nlb - 1;
    c.sqe.psdt = 2'b01;
    return c;
  endfunction

  // A Read, Write or Compare over a given layout
  static function tb_cmd rw_layout(bit [7:0] opc, int nsid, longint unsigned slba, int unsigned nlb,
                                   tb_sgl_desc_t items[$], int unsigned per_seg[$]);
    tb_cmd c = command(opc == tnv_pkg::OpcRead ? "sgl_read" : (opc == tnv_pkg::OpcWrite ? "sgl_write" : "sgl_compare"),
                       opc, nsid, slba, nlb);
    attach(c, lay_out(items, per_seg), opc == tnv_pkg::OpcRead);
    if (c.exp_sct == 0 && c.exp_sc == 0) begin
      // the walk of a good layout finds exactly the pieces it was built from
      int unsigned k = 0;
      bit same = 1;
      foreach (items[i]) begin
        if (items[i].len == 0) continue;
        if (k >= c.seg_len.size() || c.seg_len[k] != items[i].len ||
            c.seg_bucket[k] != (items[i].id[7:4] == SglBitBucket) ||
            (!c.seg_bucket[k] && c.seg_addr[k] != items[i].addr))
          same = 0;
        k++;
      end
      check(same && k == c.seg_len.size(), $sformatf("model: walk of %s differs from its layout", c.describe()));
    end
    return c;
  endfunction

  // A Read, Write or Compare over a random layout
  static function tb_cmd rw(bit [7:0] opc, int nsid, longint unsigned slba, int unsigned nlb,
                            int unsigned max_items = 24, int unsigned max_segs = 6);
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    longint unsigned nbytes = longint'(nlb) * model.ns[nsid].block;
    // past MDTS the command fails at decode and its layout is never read
    if (nbytes > MdtsBytes) nbytes = 4096;
    random_items(nbytes, opc == tnv_pkg::OpcRead, max_items, items);
    random_shape(items.size(), max_segs, per_seg);
    return rw_layout(opc, nsid, slba, nlb, items, per_seg);
  endfunction

  // Compare against the model's media, or against altered data when miscompare is set
  static function tb_cmd compare(int nsid, longint unsigned slba, int unsigned nlb, bit miscompare = 0);
    tb_sgl_desc_t items[$];
    int unsigned per_seg[$];
    tb_cmd c = command("sgl_compare", tnv_pkg::OpcCompare, nsid, slba, nlb);
    longint unsigned nbytes = longint'(nlb) * model.ns[nsid].block;
    model.ns_read(nsid, slba * model.ns[nsid].block, nbytes, c.wdata);
    if (miscompare) begin
      longint unsigned at = $urandom_range(0, nbytes - 1);
      c.wdata[at] ^= 8'h5A;
    end
    random_items(nbytes, 0, 16, items);
    random_shape(items.size(), 4, per_seg);
    attach(c, lay_out(items, per_seg), 0);
    if (miscompare && c.exp_sct == 0 && c.exp_sc == 0)
      c.expect_status(tnv_pkg::SctMediaIntegrity, tnv_pkg::ScCompareFailure);
    return c;
  endfunction
endclass
