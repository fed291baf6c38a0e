// Movers end to end: segment sources, host memory, data buffer and completion writes
module tb_dma_e2e
  import tnv_pkg::*;
  import tb_dma_pkg::*;
(
    input logic clk,
    input logic go,
    output logic finished,
    output int unsigned passed,
    output int unsigned failed
);

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam logic [63:0] HostBase = 64'h0000_0050_0000_0000;
  localparam logic [63:0] EntryBase = 64'h0000_0060_0000_0000;
  localparam logic [FnW-1:0] GatedFn = 5'd7;
  localparam int unsigned Watchdog = 20000;

  typedef struct {
    logic [63:0] addr;
    int unsigned len;
    bit bucket;
    bit err;
    bit meta;
  } tseg_t;

  class Walk;
    tnv_xfer_t xfer;
    tseg_t segs[$];
    tnv_status_t expect_status;
    int unsigned used;
    int unsigned gap;
    longint unsigned next_ok;
    longint unsigned done_cycle;
  endclass

  logic rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned errors;
  int unsigned compare_failures;

  // Unit under test
  tnv_host_req_t host_req;
  tnv_host_rsp_t host_rsp;
  tnv_buf_req_t buf_req;
  tnv_buf_rsp_t buf_rsp;
  logic [Cfg.num_fn-1:0] fn_gate;
  logic [Cfg.num_fn-1:0] dma_fn_busy;
  logic h2b_seg_valid;
  logic h2b_seg_ready;
  tnv_seg_t h2b_seg;
  tnv_xfer_t h2b_xfer;
  logic b2h_seg_valid;
  logic b2h_seg_ready;
  tnv_seg_t b2h_seg;
  tnv_xfer_t b2h_xfer;
  logic hwr_valid;
  logic hwr_ready;
  tnv_hwr_req_t hwr_req;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;
  logic xdone_valid;
  logic xdone_ready;
  tnv_xdone_t xdone;
  logic fetch_valid;
  tnv_fetch_req_t fetch_req;
  logic sqe_ready;
  logic drd_req_valid;
  tnv_hrd_req_t drd_req;
  logic drd_beat_ready;
  logic fetch_ready;
  logic fetch_done;
  logic sqe_valid;
  tnv_hrd_beat_t sqe_beat;
  logic drd_req_ready;
  logic drd_beat_valid;
  tnv_hrd_beat_t drd_beat;
  int unsigned min_delay;
  int unsigned max_delay;
  logic backpressure;
  int unsigned buffer_latency;

  tnv_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_host_req(host_req),
      .m_axi_host_rsp(host_rsp),
      .m_axi_buf_req(buf_req),
      .m_axi_buf_rsp(buf_rsp),
      .fn_gate(fn_gate),
      .dma_fn_busy(dma_fn_busy),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_req(fetch_req),
      .fetch_done(fetch_done),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe_beat(sqe_beat),
      .drd_req_valid(drd_req_valid),
      .drd_req_ready(drd_req_ready),
      .drd_req(drd_req),
      .drd_beat_valid(drd_beat_valid),
      .drd_beat_ready(drd_beat_ready),
      .drd_beat(drd_beat),
      .h2b_seg_valid(h2b_seg_valid),
      .h2b_seg_ready(h2b_seg_ready),
      .h2b_seg(h2b_seg),
      .h2b_xfer(h2b_xfer),
      .b2h_seg_valid(b2h_seg_valid),
      .b2h_seg_ready(b2h_seg_ready),
      .b2h_seg(b2h_seg),
      .b2h_xfer(b2h_xfer),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .xdone_valid(xdone_valid),
      .xdone_ready(xdone_ready),
      .xdone(xdone)
  );

  tb_dma_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .req(host_req),
      .rsp(host_rsp),
      .min_delay(min_delay),
      .max_delay(max_delay),
      .backpressure(backpressure),
      .steer(1'b0),
      .steer_bank(2'd0),
      .hold_r(1'b0),
      .in_order(1'b0)
  );

  tb_dma_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .req(buf_req),
      .rsp(buf_rsp),
      .read_latency(buffer_latency),
      .backpressure(backpressure)
  );

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_dma_e2e: %s", what);
    end
  endfunction

  // Walks waiting on each channel, and the expected transfer ends by tag
  Walk h2b_walks[$];
  Walk b2h_walks[$];
  Walk open_walks[int unsigned];
  logic [7:0] expect_host[logic [63:0]];
  int unsigned entries_sent;
  int unsigned entries_answered;
  int unsigned entry_errors_expected;
  int unsigned entry_errors_seen;
  int unsigned xdone_count;
  int unsigned h2b_ends;
  int unsigned b2h_ends;
  bit send_entries;
  bit sqe_after_entries;
  int unsigned sqe_entries_needed;
  tnv_hwr_req_t entry_q[$];
  bit entry_err_q[$];

  // SQE fetches and descriptor reads running beside the movers
  localparam logic [63:0] FetchBase = 64'h0000_0070_0000_0000;
  localparam logic [63:0] DescBase = 64'h0000_0078_0000_0000;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [DataW-1:0] data;
    logic [5:0] first_byte;
    logic [6:0] byte_count;
    logic first;
    logic last;
    logic err;
  } side_beat_t;

  tnv_fetch_req_t fetch_q[$];
  tnv_hrd_req_t desc_q[$];
  side_beat_t sqe_expect[$];
  side_beat_t drd_expect[$];
  int unsigned fetches_done;
  int unsigned fetches_issued;
  int unsigned side_beats;

  function automatic void expect_beats(input bit is_fetch, input logic [63:0] addr,
                                       input int unsigned len, input logic [CtxW-1:0] ctx,
                                       input bit gated);
    logic [63:0] first_line;
    logic [63:0] last_line;
    first_line = addr >> 6;
    last_line  = (addr + 64'(len) - 1) >> 6;
    for (logic [63:0] line = first_line; line <= last_line; line++) begin
      side_beat_t e;
      logic [63:0] start;
      logic [63:0] stop;
      start = (line == first_line) ? addr : (line << 6);
      stop  = (line == last_line) ? addr + 64'(len) : ((line + 1) << 6);
      e.ctx = ctx;
      if (is_fetch) e.ctx[QptrW-1:0] = ctx[QptrW-1:0] + QptrW'(line - first_line);
      e.data = host_line(line << 6);
      e.first_byte = start[5:0];
      e.byte_count = 7'(stop - start);
      e.first = (line == first_line);
      e.last = (line == last_line);
      e.err = gated || (read_resp(line << 6) != AxiRespOkay);
      if (is_fetch) sqe_expect.push_back(e);
      else drd_expect.push_back(e);
    end
  endfunction

  function automatic void add_side_traffic(input logic [FnW-1:0] fn);
    tnv_fetch_req_t f;
    tnv_hrd_req_t d;
    tnv_fetch_ctx_t c;
    int unsigned slot;
    int unsigned count;
    int unsigned len;
    slot = ($urandom % 4096) & ~32'd7;
    count = 1 + $urandom % 8;
    f.count = count[3:0];
    f.addr = FetchBase + 64'(64 * slot);
    f.sq = QidW'($urandom);
    f.slot = QptrW'(slot);
    f.fn = fn;
    fetch_q.push_back(f);
    c = '{fn: f.fn, rsvd: 1'b0, sq: f.sq, slot: f.slot};
    expect_beats(1'b1, f.addr, 64 * int'(f.count), CtxW'(c), fn_gate[fn]);
    d.addr = DescBase + 64'({$urandom % 65536, 4'b0});
    len = 16 << ($urandom % 5);
    d.len = LenW'(len);
    d.fn = fn;
    d.ctx = CtxW'($urandom);
    desc_q.push_back(d);
    expect_beats(1'b0, d.addr, int'(d.len), d.ctx, fn_gate[fn]);
  endfunction

  function automatic void check_side(input string what, input side_beat_t e,
                                     input tnv_hrd_beat_t b);
    check(
        b.ctx == e.ctx && b.first_byte == e.first_byte && b.byte_count == e.byte_count &&
          b.first == e.first && b.last == e.last && b.err == e.err && (e.err || b.data == e.data),
        $sformatf("%s beat differs from the model", what));
    side_beats++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      drd_req_valid <= 1'b0;
      sqe_ready <= 1'b0;
      drd_beat_ready <= 1'b0;
    end else begin
      if (!fetch_valid || fetch_ready) begin
        fetch_valid <= 1'b0;
        if (fetch_q.size() != 0 && $urandom % 8 == 0) begin
          fetch_valid <= 1'b1;
          fetch_req   <= fetch_q.pop_front();
          fetches_issued++;
        end
      end
      if (!drd_req_valid || drd_req_ready) begin
        drd_req_valid <= 1'b0;
        if (desc_q.size() != 0 && $urandom % 8 == 0) begin
          drd_req_valid <= 1'b1;
          drd_req <= desc_q.pop_front();
        end
      end
      // Like the command unit with its completion queue full: SQE beats wait
      // until the entries queued so far are written
      if (sqe_after_entries) begin
        sqe_ready <= entries_sent >= sqe_entries_needed && entry_q.size() == 0 && !hwr_valid &&
            entries_answered == 2 * entries_sent;
      end else begin
        sqe_ready <= !backpressure || ($urandom % 5 != 0);
      end
      drd_beat_ready <= !backpressure || ($urandom % 5 != 0);
      if (sqe_valid && sqe_ready) begin
        if (sqe_expect.size() == 0) check(0, "SQE beat without a fetch");
        else check_side("SQE", sqe_expect.pop_front(), sqe_beat);
      end
      if (drd_beat_valid && drd_beat_ready) begin
        if (drd_expect.size() == 0) check(0, "descriptor beat without a read");
        else check_side("descriptor", drd_expect.pop_front(), drd_beat);
      end
      if (fetch_done) fetches_done++;
    end
  end

  // Segment source, one per mover
  int unsigned walk_id;
  int unsigned only_dir;
  int unsigned mix_walks;

  function automatic tnv_seg_t seg_of(input Walk w, input int unsigned i);
    tnv_seg_t s;
    s = '0;
    s.walk = WalkW'(w.xfer.tag);
    s.tag = w.xfer.tag;
    s.addr = w.segs[i].addr;
    s.len = LenW'(w.segs[i].len);
    s.first = (i == 0);
    s.last = (i == w.segs.size() - 1);
    s.bucket = w.segs[i].bucket;
    s.meta = w.segs[i].meta;
    s.err = w.segs[i].err;
    if (w.segs[i].err) begin
      s.status.sct = SctGeneric;
      s.status.sc  = ScInvalidSglType;
      s.status.dnr = 1'b1;
    end
    return s;
  endfunction

  // With interleave set, up to four walks of a channel are open at once and
  // each segment comes from one of them at random, as parked walks do. Two
  // open walks never share a walk number.
  Walk h2b_open[$];
  int unsigned h2b_pos[$];
  int unsigned h2b_cur;
  Walk b2h_open[$];
  int unsigned b2h_pos[$];
  int unsigned b2h_cur;
  bit interleave;

  function automatic bit walk_free(ref Walk open[$], input Walk w);
    foreach (open[i]) begin
      if (open[i].xfer.tag[WalkW-1:0] == w.xfer.tag[WalkW-1:0]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Opens the next queued walk when allowed, then picks the walk to show. A
  // walk with a gap shows its segments that many cycles apart, like a walk
  // that waits on each segment read.
  function automatic bit next_segment(ref Walk queue[$], ref Walk open[$],
                                      ref int unsigned pos[$], output int unsigned cur);
    int unsigned ready[$];
    if (queue.size() != 0 && open.size() < (interleave ? 4 : 1) && walk_free(open, queue[0]) &&
        (open.size() == 0 || $urandom % 2 == 0)) begin
      open.push_back(queue.pop_front());
      pos.push_back(0);
    end
    foreach (open[i]) if (open[i].next_ok <= cycle) ready.push_back(i);
    if (ready.size() == 0) return 1'b0;
    cur = interleave ? ready[$urandom % ready.size()] : ready[0];
    open[cur].next_ok = cycle + open[cur].gap;
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2b_seg_valid <= 1'b0;
      b2h_seg_valid <= 1'b0;
      h2b_open.delete();
      h2b_pos.delete();
      b2h_open.delete();
      b2h_pos.delete();
    end else begin
      if (h2b_seg_valid && h2b_seg_ready) begin
        h2b_pos[h2b_cur]++;
        if (h2b_pos[h2b_cur] == h2b_open[h2b_cur].segs.size()) begin
          h2b_open.delete(h2b_cur);
          h2b_pos.delete(h2b_cur);
        end
      end
      if (!h2b_seg_valid || h2b_seg_ready) begin
        h2b_seg_valid <= 1'b0;
        if ((!backpressure || $urandom % 4 != 0) &&
            next_segment(h2b_walks, h2b_open, h2b_pos, h2b_cur)) begin
          h2b_seg_valid <= 1'b1;
          h2b_seg <= seg_of(h2b_open[h2b_cur], h2b_pos[h2b_cur]);
          h2b_xfer <= h2b_open[h2b_cur].xfer;
        end
      end
      if (b2h_seg_valid && b2h_seg_ready) begin
        b2h_pos[b2h_cur]++;
        if (b2h_pos[b2h_cur] == b2h_open[b2h_cur].segs.size()) begin
          b2h_open.delete(b2h_cur);
          b2h_pos.delete(b2h_cur);
        end
      end
      if (!b2h_seg_valid || b2h_seg_ready) begin
        b2h_seg_valid <= 1'b0;
        if ((!backpressure || $urandom % 4 != 0) &&
            next_segment(b2h_walks, b2h_open, b2h_pos, b2h_cur)) begin
          b2h_seg_valid <= 1'b1;
          b2h_seg <= seg_of(b2h_open[b2h_cur], b2h_pos[b2h_cur]);
          b2h_xfer <= b2h_open[b2h_cur].xfer;
        end
      end
    end
  end

  // A completion entry and its message, like the completion unit's
  function automatic void queue_entry(input logic [TagW-1:0] tag, input logic [FnW-1:0] fn);
    tnv_hwr_req_t e;
    e.addr = EntryBase + 64'(16 * entries_sent);
    e.data = {32'(tag), 32'hc0de0000 | 32'(entries_sent), 64'(cycle)};
    e.msi  = 1'b0;
    e.fn   = fn;
    entry_q.push_back(e);
    entry_err_q.push_back(fn_gate[fn] || write_resp(e.addr) != AxiRespOkay);
    e.addr = EntryBase + 64'h10_0000 + 64'(4 * entries_sent);
    e.data = 128'(32'h4d000000 | 32'(entries_sent));
    e.msi  = 1'b1;
    entry_q.push_back(e);
    entry_err_q.push_back(fn_gate[fn] || write_resp(e.addr) != AxiRespOkay);
    entries_sent++;
  endfunction

  // Transfer ends, each followed by a completion entry and a message like the completion unit's
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xdone_ready <= 1'b0;
      hwr_valid   <= 1'b0;
    end else begin
      xdone_ready <= !backpressure || ($urandom % 3 != 0);
      if (xdone_valid && xdone_ready) begin
        last_progress <= cycle;
        xdone_count++;
        if (!open_walks.exists(int'(xdone.tag))) begin
          check(0, $sformatf("transfer end for tag %0d that is not open", xdone.tag));
        end else begin
          Walk w;
          w = open_walks[int'(xdone.tag)];
          check(xdone.status == w.expect_status, $sformatf(
                "tag %0d status %0h/%02h DNR %0d expected %0h/%02h DNR %0d",
                xdone.tag,
                xdone.status.sct,
                xdone.status.sc,
                xdone.status.dnr,
                w.expect_status.sct,
                w.expect_status.sc,
                w.expect_status.dnr
                ));
          if (xdone.status.sct == SctMediaIntegrity && xdone.status.sc == ScCompareFailure) begin
            compare_failures++;
          end
          check(!u_buffer.pending_in(w.xfer.buf_addr, w.xfer.buf_addr + 40'(w.xfer.len)), $sformatf(
                "tag %0d ended with buffer transactions outstanding", xdone.tag));
          foreach (w.segs[i]) begin
            if (!w.segs[i].err && !w.segs[i].bucket) begin
              check(!u_host.pending_in(w.segs[i].addr, w.segs[i].addr + 64'(w.segs[i].len)),
                    $sformatf("tag %0d ended with host transactions outstanding", xdone.tag));
            end
          end
          u_buffer.close_bytes(w.xfer.buf_addr, w.xfer.len);
          if (w.xfer.meta_len != 0) u_buffer.close_bytes(meta_base(w), w.xfer.meta_len);
          w.done_cycle = cycle;
          if (w.xfer.dir == DirH2B) h2b_ends++;
          else b2h_ends++;
          open_walks.delete(int'(xdone.tag));
          if (send_entries) queue_entry(xdone.tag, w.xfer.fn);
        end
      end
      if (!hwr_valid || hwr_ready) begin
        hwr_valid <= 1'b0;
        if (entry_q.size() != 0) begin
          tnv_hwr_req_t e;
          e = entry_q.pop_front();
          hwr_valid <= 1'b1;
          hwr_req   <= e;
          if (!fn_gate[e.fn]) begin
            if (e.msi) begin
              for (int i = 0; i < 4; i++) expect_host[e.addr+64'(i)] = e.data[8*i+:8];
            end else begin
              for (int i = 0; i < 16; i++) expect_host[e.addr+64'(i)] = e.data[8*i+:8];
            end
          end
          if (entry_err_q.pop_front()) entry_errors_expected++;
        end
      end
      if (hwr_rsp_valid) begin
        entries_answered++;
        if (hwr_rsp.err) entry_errors_seen++;
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Region of each read ID, to tell descriptor beats from payload
  logic [3:0] rd_region[128];
  always @(posedge clk) begin
    if (host_req.ar_valid && host_rsp.ar_ready) rd_region[host_req.ar.id[6:0]] = host_req.ar.addr[39:36];
  end

  // Build a walk and its expected outcome
  function automatic Walk make_walk(input tnv_dir_e dir, input bit prp, input int unsigned len,
                                    input bit walk_error, input bit mismatch,
                                    input logic [FnW-1:0] fn, input bit page_aligned = 1'b0,
                                    input int first_offset = -1);
    Walk w;
    logic [63:0] cursor;
    int unsigned left;
    int unsigned stop;
    int unsigned offset;
    bit stream_err;
    bit tail_err;
    w = new();
    w.xfer = '0;
    w.xfer.tag = TagW'(walk_id);
    w.xfer.fn = fn;
    w.xfer.dir = dir;
    w.xfer.len = LenW'(len);
    w.xfer.buf_addr = BaddrW'(64'h40_0000 * (walk_id % 1024 + 1)) + BaddrW'(64 * ($urandom % 256));
    cursor = HostBase + 64'(walk_id) * 64'h100_0000;
    walk_id++;
    left = len;
    stop = !walk_error ? len : (($urandom % 4 == 0) ? 0 : len * ($urandom % 100) / 100);
    while (left != 0) begin
      tseg_t s;
      int unsigned done_bytes;
      done_bytes = len - left;
      if (walk_error && done_bytes >= stop && (w.segs.size() != 0 || stop == 0)) break;
      s.err = 1'b0;
      s.bucket = 1'b0;
      s.meta = 1'b0;
      if (prp) begin
        if (w.segs.size() != 0 || page_aligned) s.addr = cursor;
        else if (first_offset >= 0) s.addr = cursor + 64'(first_offset);
        else s.addr = cursor + 64'(4 * ($urandom % 1024));
        s.len = 4096 - int'(s.addr[11:0]);
        cursor = {s.addr[63:12] + 52'(1 + $urandom % 3), 12'b0};
      end else begin
        s.addr = cursor + 64'($urandom % 200);
        s.len = ($urandom % 20 == 0) ? 0 : 1 + $urandom % 2500;
        s.bucket = (dir != DirH2B) && ($urandom % 5 == 0);
        cursor = s.addr + 64'(s.len) + 64'($urandom % 300);
      end
      if (s.len > left) s.len = left;
      w.segs.push_back(s);
      left -= s.len;
    end
    w.used = len - left;
    if (left != 0) begin
      tseg_t s;
      s.addr = '0;
      s.len = 0;
      s.bucket = 1'b0;
      s.meta = 1'b0;
      s.err = 1'b1;
      w.segs.push_back(s);
    end

    // Expected bytes and the first error in stream order
    stream_err = 1'b0;
    tail_err = 1'b0;
    offset = 0;
    w.expect_status = '0;
    foreach (w.segs[i]) begin
      for (int unsigned b = 0; b < w.segs[i].len; b++) begin
        logic [63:0] haddr;
        logic [39:0] baddr;
        haddr = w.segs[i].addr + 64'(b);
        baddr = w.xfer.buf_addr + 40'(offset + b);
        if (dir == DirH2B) begin
          if (!w.segs[i].bucket && (read_resp(
                  {haddr[63:6], 6'b0}
              ) != AxiRespOkay || fn_gate[fn])) begin
            stream_err = 1'b1;
          end
          if (buffer_write_resp({baddr[39:6], 6'b0}) != AxiRespOkay) tail_err = 1'b1;
        end else begin
          // A bit bucket reads nothing from the buffer
          if (!w.segs[i].bucket && buffer_read_resp({baddr[39:6], 6'b0}) != AxiRespOkay) begin
            stream_err = 1'b1;
          end
          if (dir == DirB2H && !w.segs[i].bucket) begin
            if (!fn_gate[fn]) expect_host[haddr] = u_buffer.peek(baddr);
            if (write_resp({haddr[63:6], 6'b0}) != AxiRespOkay || fn_gate[fn]) tail_err = 1'b1;
          end
          if (dir == DirCompare && !w.segs[i].bucket) u_buffer.poke(baddr, host_byte(haddr));
        end
      end
      offset += w.segs[i].len;
    end
    if (dir == DirCompare) begin
      int flip;
      flip = (mismatch && w.used != 0) ? int'($urandom % w.used) : -1;
      if (flip >= 0) begin
        u_buffer.poke(w.xfer.buf_addr + 40'(flip), u_buffer.peek(w.xfer.buf_addr + 40'(flip)
                      ) ^ 8'h01);
      end
      w.expect_status = compare_status(w, flip);
      stream_err = 1'b0;
    end
    if (stream_err) begin
      w.expect_status =
          dma_status_tb(SctGeneric, (dir == DirH2B) ? ScDataXferError : ScInternalError);
    end else if (!status_ok_tb(w.expect_status)) begin
      // compare failure already set
    end else if (w.used != len) begin
      w.expect_status = dma_status_tb(SctGeneric, ScInvalidSglType);
      w.expect_status.dnr = 1'b1;
    end else if (tail_err) begin
      w.expect_status =
          dma_status_tb(SctGeneric, (dir == DirH2B) ? ScInternalError : ScDataXferError);
    end
    u_buffer.open_bytes(w.xfer.buf_addr, len);
    open_walks[int'(w.xfer.tag)] = w;
    return w;
  endfunction

  // First error of a Compare in the order its host beats are checked
  function automatic tnv_status_t compare_status(input Walk w, input int flip);
    int unsigned offset;
    offset = 0;
    foreach (w.segs[i]) begin
      int unsigned pos;
      int unsigned lane;
      if (w.segs[i].err) break;
      pos  = 0;
      lane = w.segs[i].bucket ? 0 : int'(w.segs[i].addr[5:0]);
      while (pos < w.segs[i].len) begin
        int unsigned count;
        int unsigned t0;
        int unsigned t1;
        count = 64 - lane;
        if (count > w.segs[i].len - pos) count = w.segs[i].len - pos;
        t0 = offset + pos;
        t1 = t0 + count;
        for (int unsigned line = t0 / 64; line <= (t1 - 1) / 64 && !w.segs[i].bucket; line++) begin
          if (buffer_read_resp(w.xfer.buf_addr + 40'(64 * line)) != AxiRespOkay) begin
            return dma_status_tb(SctGeneric, ScInternalError);
          end
        end
        if (!w.segs[i].bucket) begin
          logic [63:0] haddr;
          haddr = w.segs[i].addr + 64'(pos);
          if (read_resp({haddr[63:6], 6'b0}) != AxiRespOkay || fn_gate[w.xfer.fn]) begin
            return dma_status_tb(SctGeneric, ScDataXferError);
          end
          if (flip >= int'(t0) && flip < int'(t1))
            return dma_status_tb(SctMediaIntegrity, ScCompareFailure);
        end
        pos += count;
        lane = 0;
      end
      offset += w.segs[i].len;
    end
    if (w.used != w.xfer.len) begin
      tnv_status_t s;
      s = dma_status_tb(SctGeneric, ScInvalidSglType);
      s.dnr = 1'b1;
      return s;
    end
    return dma_status_tb(SctGeneric, ScSuccess);
  endfunction

  // DNR from the interface specification's status table
  function automatic tnv_status_t dma_status_tb(input logic [2:0] sct, input logic [7:0] sc);
    tnv_status_t s;
    s = '0;
    s.sct = sct;
    s.sc = sc;
    s.dnr = !(sct == SctGeneric && sc inside {ScSuccess, ScDataXferError, ScInternalError});
    return s;
  endfunction

  function automatic bit status_ok_tb(input tnv_status_t s);
    return s.sct == SctGeneric && s.sc == ScSuccess;
  endfunction

  // Written-to-buffer bytes of finished host-to-buffer walks
  Walk h2b_done_walks[$];

  function automatic void check_buffer(input Walk w);
    int unsigned offset;
    int unsigned bad;
    offset = 0;
    bad = 0;
    if (!status_ok_tb(w.expect_status)) return;
    foreach (w.segs[i]) begin
      for (int unsigned b = 0; b < w.segs[i].len; b++) begin
        logic [39:0] baddr;
        baddr = w.xfer.buf_addr + 40'(offset + b);
        if (u_buffer.peek(baddr) != host_byte(w.segs[i].addr + 64'(b))) bad++;
      end
      offset += w.segs[i].len;
    end
    check(bad == 0, $sformatf("tag %0d: %0d buffer bytes wrong", w.xfer.tag, bad));
  endfunction

  task automatic wait_quiet(input string name);
    last_progress = cycle;
    while (open_walks.size() != 0 || entry_q.size() != 0 || hwr_valid ||
           entries_answered != 2 * entries_sent || sqe_expect.size() != 0 ||
           drd_expect.size() != 0) begin
      @(posedge clk);
      if (cycle - last_progress > Watchdog) begin
        check(0, $sformatf("%s: watchdog, %0d transfers open", name, open_walks.size()));
        open_walks.delete();
        h2b_walks.delete();
        b2h_walks.delete();
        sqe_expect.delete();
        drd_expect.delete();
        break;
      end
    end
    repeat (50) @(posedge clk);
    check(u_dma.unit_idle, $sformatf("%s: unit not idle at the end", name));
    check(dma_fn_busy == '0, $sformatf("%s: a function busy at the end", name));
  endtask

  task automatic check_host(input string name);
    int unsigned bad;
    bad = 0;
    foreach (expect_host[a]) begin
      bit found;
      logic [7:0] v;
      v = u_host.read_written(a, found);
      if (!found || v != expect_host[a]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d host bytes wrong", name, bad));
    check(u_host.wmem.size() == expect_host.size(), $sformatf(
          "%s: %0d host bytes written, %0d expected", name, u_host.wmem.size(), expect_host.size()
          ));
    check(u_buffer.stray_writes == 0, $sformatf(
          "%s: %0d buffer bytes written outside open transfers", name, u_buffer.stray_writes));
    if (side_beats != 0) begin
      $display("tb_dma: %s, %0d SQE and descriptor beats checked beside the movers", name,
               side_beats);
    end
    check(fetches_done == fetches_issued, $sformatf(
          "%s: %0d fetches done, %0d issued", name, fetches_done, fetches_issued));
    check(entry_errors_seen == entry_errors_expected, $sformatf(
          "%s: %0d entry errors, %0d expected", name, entry_errors_seen, entry_errors_expected));
  endtask

  task automatic reset_env();
    rst_n = 1'b0;
    expect_host.delete();
    u_host.clear_written();
    u_buffer.stray_writes = 0;
    u_buffer.write_ends.delete();
    entry_q.delete();
    entry_err_q.delete();
    h2b_done_walks.delete();
    u_buffer.open_region.delete();
    fetch_q.delete();
    desc_q.delete();
    sqe_expect.delete();
    drd_expect.delete();
    fetches_done = 0;
    fetches_issued = 0;
    side_beats = 0;
    h2b_walks.delete();
    b2h_walks.delete();
    open_walks.delete();
    entries_sent = 0;
    entries_answered = 0;
    entry_errors_expected = 0;
    entry_errors_seen = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    errors += u_host.protocol_errors + u_buffer.protocol_errors;
    u_host.protocol_errors   = 0;
    u_buffer.protocol_errors = 0;
    if (errors == errors_before) begin
      passed++;
      $display("tb_dma: %s passed", name);
    end else begin
      failed++;
      $display("tb_dma: %s FAILED", name);
    end
  endtask

  // Random mixes of both movers with PRP-like and byte-aligned segments
  task automatic test_mix(input string name, input bit errors_on, input int unsigned walks);
    int unsigned e0;
    e0 = errors;
    reset_env();
    read_errors_on = errors_on;
    write_errors_on = errors_on;
    buffer_read_errors_on = errors_on;
    buffer_write_errors_on = errors_on;
    min_delay = 1;
    max_delay = 200;
    buffer_latency = 1 + $urandom % 40;
    backpressure = 1;
    send_entries = 1;
    for (int i = 0; i < walks; i++) begin
      tnv_dir_e dir;
      Walk w;
      int unsigned len;
      bit prp;
      int unsigned pick;
      logic [FnW-1:0] fn;
      pick = $urandom % 10;
      dir  = (pick < 4) ? DirH2B : ((pick < 8) ? DirB2H : DirCompare);
      if (only_dir != 0) dir = tnv_dir_e'(only_dir);
      prp = $urandom % 2;
      len = (prp && ($urandom % 2)) ? 512 * (1 + $urandom % 64) : 1 + $urandom % 20000;
      fn  = ($urandom % 8 == 0 && errors_on) ? GatedFn : FnW'($urandom % 4);
      w   = make_walk(dir, prp, len, ($urandom % 8 == 0), ($urandom % 2 == 0), fn);
      if (i % 2 == 0) add_side_traffic(fn);
      if (dir == DirH2B) begin
        h2b_walks.push_back(w);
        h2b_done_walks.push_back(w);
      end else begin
        b2h_walks.push_back(w);
      end
    end
    wait_quiet(name);
    while (h2b_done_walks.size() != 0) check_buffer(h2b_done_walks.pop_front());
    check_host(name);
    read_errors_on = 0;
    write_errors_on = 0;
    buffer_read_errors_on = 0;
    buffer_write_errors_on = 0;
    finish_test(name, e0);
  endtask

  // Compares that miss by one byte, each reported with its own status and DNR
  task automatic test_compare_status();
    int unsigned e0;
    int unsigned walks;
    e0 = errors;
    reset_env();
    min_delay = 1;
    max_delay = 40;
    buffer_latency = 10;
    backpressure = 1;
    send_entries = 0;
    walks = 24;
    compare_failures = 0;
    for (int i = 0; i < walks; i++) begin
      Walk w;
      w = make_walk(DirCompare, 1'b1, 512 * (1 + $urandom % 64), 1'b0, 1'b1, FnW'(i % 4));
      b2h_walks.push_back(w);
    end
    wait_quiet("compare failure status");
    check(compare_failures == walks, $sformatf(
          "%0d of %0d compares reported Compare Failure", compare_failures, walks));
    check_host("compare failure status");
    finish_test("compare failure status", e0);
  endtask

  // Host-to-buffer walk of fixed segments, clean responses
  function automatic Walk fixed_walk(input int unsigned lens[$]);
    Walk w;
    logic [63:0] cursor;
    int unsigned total;
    total = 0;
    foreach (lens[i]) total += lens[i];
    w = new();
    w.xfer = '0;
    w.xfer.tag = TagW'(walk_id);
    w.xfer.fn = '0;
    w.xfer.dir = DirH2B;
    w.xfer.len = LenW'(total);
    w.xfer.buf_addr = BaddrW'(64'h40_0000 * (walk_id % 1024 + 1)) + BaddrW'(64 * ($urandom % 256));
    cursor = HostBase + 64'(walk_id) * 64'h100_0000 + 64'($urandom % 64);
    walk_id++;
    foreach (lens[i]) begin
      tseg_t s;
      s.addr = cursor;
      s.len = lens[i];
      s.bucket = 1'b0;
      s.meta = 1'b0;
      s.err = 1'b0;
      w.segs.push_back(s);
      cursor += 64'(lens[i]) + 64'($urandom % 300);
    end
    w.used = total;
    w.expect_status = '0;
    u_buffer.open_bytes(w.xfer.buf_addr, total);
    open_walks[int'(w.xfer.tag)] = w;
    return w;
  endfunction

  // A walk of the given data blocks, then separate metadata blocks, each at a
  // dword-aligned host address; clean responses
  function automatic Walk meta_walk(input tnv_dir_e dir, input int unsigned lens[$],
                                    input int unsigned meta_lens[$]);
    Walk w;
    logic [63:0] cursor;
    int unsigned total;
    int unsigned meta_total;
    total = 0;
    meta_total = 0;
    foreach (lens[i]) total += lens[i];
    foreach (meta_lens[i]) meta_total += meta_lens[i];
    w = new();
    w.xfer = '0;
    w.xfer.tag = TagW'(walk_id);
    w.xfer.dir = dir;
    w.xfer.len = LenW'(total);
    w.xfer.meta_len = LenW'(meta_total);
    w.xfer.buf_addr = BaddrW'(64'h40_0000 * (walk_id % 1024 + 1)) + BaddrW'(64 * ($urandom % 256));
    cursor = HostBase + 64'(walk_id) * 64'h100_0000 + 64'(4 * ($urandom % 16));
    walk_id++;
    foreach (lens[i]) begin
      tseg_t s;
      s = '{cursor, lens[i], 1'b0, 1'b0, 1'b0};
      w.segs.push_back(s);
      cursor += 64'(lens[i]) + 64'(4 * ($urandom % 80));
    end
    foreach (meta_lens[i]) begin
      tseg_t s;
      s = '{cursor, meta_lens[i], 1'b0, 1'b0, 1'b1};
      w.segs.push_back(s);
      cursor += 64'(meta_lens[i]) + 64'(4 * ($urandom % 80));
    end
    w.used = total;
    w.expect_status = '0;
    u_buffer.open_bytes(w.xfer.buf_addr, total);
    u_buffer.open_bytes(meta_base(w), meta_total);
    open_walks[int'(w.xfer.tag)] = w;
    return w;
  endfunction

  function automatic logic [39:0] meta_base(input Walk w);
    return w.xfer.buf_addr + 40'((w.xfer.len + 63) / 64 * 64);
  endfunction

  // Buffer address of byte b of segment i: data from the region's start,
  // metadata from the next beat after the data
  function automatic logic [39:0] buffer_byte(input Walk w, input int unsigned i,
                                              input int unsigned b);
    int unsigned offset;
    offset = 0;
    for (int unsigned k = 0; k < i; k++) begin
      if (w.segs[k].meta == w.segs[i].meta) offset += w.segs[k].len;
    end
    return (w.segs[i].meta ? meta_base(w) : w.xfer.buf_addr) + 40'(offset + b);
  endfunction

  // Separate metadata on both movers: lengths that end the data on every
  // lane and metadata in one or more blocks. Bytes between the data and the
  // metadata region are never written, which the buffer model checks.
  task automatic test_meta();
    int unsigned e0;
    int unsigned bad;
    Walk h2b[$];
    Walk b2h[$];
    e0 = errors;
    reset_env();
    min_delay = 1;
    max_delay = 60;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    for (int k = 0; k < 48; k++) begin
      int unsigned lens[$];
      int unsigned meta_lens[$];
      int unsigned n;
      n = 1 + $urandom % 4;
      for (int i = 0; i < n; i++) lens.push_back(4 * (1 + $urandom % 700));
      if (k < 16) lens[0] += 4 * k;
      n = 1 + $urandom % 3;
      for (int i = 0; i < n; i++) meta_lens.push_back(4 * (1 + $urandom % 40));
      h2b.push_back(meta_walk(DirH2B, lens, meta_lens));
      h2b_walks.push_back(h2b[$]);
      b2h.push_back(meta_walk(DirB2H, lens, meta_lens));
      b2h_walks.push_back(b2h[$]);
      foreach (b2h[$].segs[i]) begin
        for (int unsigned b = 0; b < b2h[$].segs[i].len; b++) begin
          expect_host[b2h[$].segs[i].addr + 64'(b)] = u_buffer.peek(buffer_byte(b2h[$], i, b));
        end
      end
    end
    wait_quiet("separate metadata");
    bad = 0;
    foreach (h2b[k]) begin
      foreach (h2b[k].segs[i]) begin
        for (int unsigned b = 0; b < h2b[k].segs[i].len; b++) begin
          if (u_buffer.peek(buffer_byte(h2b[k], i, b)) != host_byte(h2b[k].segs[i].addr + 64'(b)))
            bad++;
        end
      end
    end
    check(bad == 0, $sformatf("separate metadata: %0d buffer bytes wrong", bad));
    check_host("separate metadata");
    finish_test("separate metadata", e0);
  endtask

  // Parking: on each channel a walk of 64 one-block segments of 64 bytes,
  // each shown 300 cycles after the one before as its segment reads return,
  // beside 4 KiB PRP walks. The PRP walks keep completing while the chain is
  // open.
  task automatic test_parked();
    int unsigned e0;
    int unsigned bad;
    int unsigned late;
    Walk chain[2];
    Walk prp[$];
    e0 = errors;
    reset_env();
    interleave = 1'b1;
    min_delay = 100;
    max_delay = 200;
    buffer_latency = 20;
    backpressure = 0;
    send_entries = 0;
    for (int d = 0; d < 2; d++) begin
      int unsigned lens[$];
      int unsigned none[$];
      for (int k = 0; k < 64; k++) lens.push_back(64);
      chain[d] = meta_walk(d == 0 ? DirH2B : DirB2H, lens, none);
      chain[d].gap = 300;
      if (d == 0) h2b_walks.push_back(chain[d]);
      else b2h_walks.push_back(chain[d]);
    end
    foreach (chain[1].segs[i]) begin
      for (int unsigned b = 0; b < 64; b++) begin
        expect_host[chain[1].segs[i].addr + 64'(b)] = u_buffer.peek(buffer_byte(chain[1], i, b));
      end
    end
    for (int k = 0; k < 24; k++) begin
      Walk w;
      // The walk numbers of the chains stay theirs, as in the walk unit
      while (walk_id % 16 == chain[0].xfer.tag % 16 || walk_id % 16 == chain[1].xfer.tag % 16) begin
        walk_id++;
      end
      w = make_walk((k % 2 == 0) ? DirH2B : DirB2H, 1'b1, 4096, 1'b0, 1'b0, 0, 1'b1);
      prp.push_back(w);
      if (k % 2 == 0) h2b_walks.push_back(w);
      else b2h_walks.push_back(w);
    end
    wait_quiet("parked walks");
    late = 0;
    foreach (prp[k]) begin
      if (prp[k].done_cycle >= chain[k%2].done_cycle) late++;
    end
    check(late == 0, $sformatf("%0d PRP walks ended after the chain beside them", late));
    bad = 0;
    foreach (chain[0].segs[i]) begin
      for (int unsigned b = 0; b < 64; b++) begin
        if (u_buffer.peek(buffer_byte(chain[0], i, b)) != host_byte(chain[0].segs[i].addr + 64'(b)))
          bad++;
      end
    end
    check(bad == 0, $sformatf("parked walks: %0d buffer bytes of the chain wrong", bad));
    foreach (prp[k]) if (prp[k].xfer.dir == DirH2B) check_buffer(prp[k]);
    check_host("parked walks");
    $display("tb_dma: parked walks, chains ended at cycles %0d and %0d, last PRP walk at %0d",
             chain[0].done_cycle, chain[1].done_cycle, prp[$].done_cycle);
    interleave = 1'b0;
    finish_test("parked walks beside PRP walks", e0);
  endtask

  // DR-10 with SGL data blocks: 4 KiB blocks at dword-aligned host addresses
  // and a 512-byte descriptor read ahead of each 128 KiB write, as a walk
  // reads its segment. Only payload beats count.
  task automatic test_write_rate_sgl();
    int unsigned e0;
    longint unsigned first_r;
    longint unsigned last_r;
    int unsigned beats;
    int unsigned desc_beats;
    real share;
    e0 = errors;
    reset_env();
    min_delay = 400;
    max_delay = 400;
    buffer_latency = 40;
    backpressure = 0;
    send_entries = 0;
    for (int i = 0; i < 8; i++) begin
      Walk w;
      int unsigned lens[$];
      tnv_hrd_req_t d;
      for (int k = 0; k < 32; k++) lens.push_back(4096);
      w = fixed_walk(lens);
      foreach (w.segs[k]) w.segs[k].addr = w.segs[k].addr + 64'(4 * ($urandom % 1024));
      d.addr = DescBase + 64'(512 * i);
      d.len = LenW'(512);
      d.fn = '0;
      d.ctx = CtxW'($urandom);
      desc_q.push_back(d);
      expect_beats(1'b0, d.addr, 512, d.ctx, 1'b0);
      h2b_walks.push_back(w);
      h2b_done_walks.push_back(w);
    end
    first_r = 0;
    last_r  = 0;
    beats   = 0;
    desc_beats = 0;
    fork
      begin
        while (open_walks.size() != 0) begin
          @(posedge clk);
          if (host_rsp.r_valid && host_req.r_ready) begin
            if (first_r == 0) first_r = cycle;
            last_r = cycle;
            if (rd_region[host_rsp.r.id] == DescBase[39:36]) desc_beats++;
            else beats++;
          end
        end
      end
    join_none
    wait_quiet("SGL write rate");
    while (h2b_done_walks.size() != 0) check_buffer(h2b_done_walks.pop_front());
    share = 100.0 * real'(beats) / real'(last_r - first_r + 1);
    $display("tb_dma: 128 KiB writes with 4 KiB SGL blocks, %0.1f%% of host read beat slots carry payload (target 85%%), %0d descriptor beats",
             share, desc_beats);
    check(share >= 85.0 && desc_beats == 64, $sformatf(
          "128 KiB SGL write payload share %0.1f%%, %0d descriptor beats", share, desc_beats));
    finish_test("128 KiB SGL write rate", e0);
  endtask

  // A long segment, then seven short walks, so that the order queue stands
  // empty. After a pause, a walk of two segments must still land whole in the
  // buffer.
  task automatic test_walk_after_pause();
    int unsigned e0;
    Walk w;
    e0 = errors;
    reset_env();
    min_delay = 1;
    max_delay = 40;
    buffer_latency = 5;
    backpressure = 0;
    send_entries = 0;
    for (int round = 0; round < 4; round++) begin
      w = fixed_walk('{2000});
      h2b_walks.push_back(w);
      h2b_done_walks.push_back(w);
      for (int i = 0; i < 7; i++) begin
        w = fixed_walk('{100 + 13 * i});
        h2b_walks.push_back(w);
        h2b_done_walks.push_back(w);
      end
      wait_quiet("walk after a pause");
      repeat (20 + 7 * round) @(posedge clk);
      w = fixed_walk('{300, 500});
      h2b_walks.push_back(w);
      h2b_done_walks.push_back(w);
      wait_quiet("walk after a pause");
    end
    while (h2b_done_walks.size() != 0) check_buffer(h2b_done_walks.pop_front());
    finish_test("walk after a pause", e0);
  endtask

  // Reset in the middle of traffic on both movers, then a clean run from the first cycle
  task automatic test_reset();
    int unsigned e0;
    e0 = errors;
    reset_env();
    min_delay = 1;
    max_delay = 200;
    buffer_latency = 20;
    backpressure = 1;
    send_entries = 1;
    for (int i = 0; i < 40; i++) begin
      Walk w;
      w = make_walk(tnv_dir_e'(1 + i % 3), i % 2, 1 + $urandom % 20000, 1'b0, 1'b0, 0);
      if (w.xfer.dir == DirH2B) h2b_walks.push_back(w);
      else b2h_walks.push_back(w);
    end
    repeat (1000 + $urandom % 3000) @(posedge clk);
    check(open_walks.size() != 0, "reset test: traffic ended before the reset");
    test_mix("mid-traffic reset, then traffic", 1'b0, 40);
    if (errors != e0) failed++;
  endtask

  // A Compare whose host beats queue behind an SQE fetch, then a Read. The SQE
  // beats are taken only once a completion entry queued after the Read's first
  // segment is written, so the entry must not wait behind the Read's bursts,
  // whose data follows the Compare's.
  task automatic test_compare_behind_fetch();
    int unsigned e0;
    tnv_fetch_req_t f;
    tnv_fetch_ctx_t c;
    Walk cmp;
    Walk rd;
    e0 = errors;
    reset_env();
    min_delay = 1;
    max_delay = 40;
    buffer_latency = 10;
    backpressure = 0;
    send_entries = 0;
    for (int round = 0; round < 4; round++) begin
      sqe_after_entries = 1'b1;
      sqe_entries_needed = entries_sent + 1;
      f.count = 4'd4;
      f.addr = FetchBase + 64'(64 * 8 * round);
      f.sq = QidW'(round + 1);
      f.slot = QptrW'(8 * round);
      f.fn = '0;
      fetch_q.push_back(f);
      c = '{fn: f.fn, rsvd: 1'b0, sq: f.sq, slot: f.slot};
      expect_beats(1'b1, f.addr, 64 * int'(f.count), CtxW'(c), 1'b0);
      wait (sqe_valid);
      @(posedge clk);
      cmp = make_walk(DirCompare, 1'b1, 8192, 1'b0, 1'b0, '0, round[0]);
      rd  = make_walk(DirB2H, 1'b1, 4096 * (1 + round), 1'b0, 1'b0, '0, round[1]);
      b2h_walks.push_back(cmp);
      b2h_walks.push_back(rd);
      do @(posedge clk); while (!(b2h_seg_valid && b2h_seg_ready && b2h_seg.tag == rd.xfer.tag));
      repeat (4 + round) @(posedge clk);
      queue_entry(rd.xfer.tag, '0);
      wait_quiet("Compare behind an SQE fetch");
      sqe_after_entries = 1'b0;
      if (errors != e0) break;
    end
    check_host("Compare behind an SQE fetch");
    finish_test("Compare behind an SQE fetch", e0);
  endtask

  // Every valid and ready output toward the AXI ports is low in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      check(
          !host_req.ar_valid && !host_req.aw_valid && !host_req.w_valid && !host_req.r_ready &&
            !host_req.b_ready && !buf_req.ar_valid && !buf_req.aw_valid && !buf_req.w_valid &&
            !buf_req.r_ready && !buf_req.b_ready && !xdone_valid && !hwr_rsp_valid,
          "output high in reset");
    end
  end

  // Back-to-back 4 KiB reads: host write channel cycles per command
  task automatic test_read_rate();
    int unsigned e0;
    longint unsigned first_w;
    longint unsigned last_w;
    int unsigned commands;
    real per_command;
    e0 = errors;
    reset_env();
    min_delay = 400;
    max_delay = 400;
    buffer_latency = 40;
    backpressure = 0;
    send_entries = 1;
    commands = 128;
    for (int i = 0; i < commands; i++) begin
      Walk w;
      w = make_walk(DirB2H, 1'b1, 4096, 1'b0, 1'b0, 0, 1'b1);
      expect_host.delete();
      b2h_walks.push_back(w);
    end
    first_w = 0;
    last_w  = 0;
    fork
      begin
        while (open_walks.size() != 0 || entries_answered != 2 * entries_sent) begin
          @(posedge clk);
          if (host_req.w_valid && host_rsp.w_ready) begin
            if (first_w == 0) first_w = cycle;
            last_w = cycle;
          end
        end
      end
    join_none
    wait_quiet("read rate");
    expect_host.delete();
    u_host.clear_written();
    per_command = real'(last_w - first_w + 1) / real'(commands);
    $display("tb_dma: 4 KiB reads, %0.1f host write cycles per command (target 72)", per_command);
    check(per_command <= 72.0, $sformatf("4 KiB read rate %0.1f cycles per command", per_command));
    finish_test("4 KiB read rate", e0);
  endtask

  // Both directions at once: 128 KiB writes beside back-to-back 4 KiB reads
  task automatic test_both_ways();
    int unsigned e0;
    int unsigned writes;
    int unsigned reads;
    longint unsigned start;
    longint unsigned stop;
    int unsigned r_beats;
    int unsigned reads_done;
    real share;
    real per_command;
    e0 = errors;
    reset_env();
    min_delay = 400;
    max_delay = 400;
    buffer_latency = 40;
    backpressure = 0;
    send_entries = 1;
    writes = 6;
    reads = 200;
    h2b_ends = 0;
    b2h_ends = 0;
    for (int i = 0; i < writes; i++) begin
      Walk w;
      w = make_walk(DirH2B, 1'b1, 131072, 1'b0, 1'b0, 0);
      h2b_walks.push_back(w);
      h2b_done_walks.push_back(w);
    end
    for (int i = 0; i < reads; i++) begin
      Walk w;
      w = make_walk(DirB2H, 1'b1, 4096, 1'b0, 1'b0, 0, 1'b1);
      b2h_walks.push_back(w);
    end
    start = 0;
    stop = 0;
    r_beats = 0;
    reads_done = 0;
    // The window closes when either direction has finished all of its transfers
    fork
      begin
        while (h2b_ends < writes && b2h_ends < reads) begin
          @(posedge clk);
          if (start == 0 && (host_rsp.r_valid || host_req.w_valid)) start = cycle;
          if (host_rsp.r_valid && host_req.r_ready) r_beats++;
        end
        stop = cycle;
        reads_done = b2h_ends;
      end
    join_none
    wait_quiet("both directions");
    while (h2b_done_walks.size() != 0) check_buffer(h2b_done_walks.pop_front());
    check_host("both directions");
    share = 100.0 * real'(r_beats) / real'(stop - start + 1);
    per_command = real'(stop - start + 1) / real'(reads_done);
    $display("tb_dma: both directions, %0.1f%% payload read beats, %0.1f cycles per 4 KiB read",
             share, per_command);
    check(share >= 85.0, $sformatf("payload share %0.1f%% with reads running", share));
    check(per_command <= 72.0, $sformatf("%0.1f cycles per read with writes running", per_command));
    finish_test("both directions at once", e0);
  endtask

  // 128 KiB writes from 4 KiB pages: payload share of host read beats
  task automatic test_write_rate();
    int unsigned e0;
    longint unsigned first_r;
    longint unsigned last_r;
    int unsigned beats;
    real share;
    e0 = errors;
    reset_env();
    min_delay = 400;
    max_delay = 400;
    buffer_latency = 40;
    backpressure = 0;
    send_entries = 0;
    for (int i = 0; i < 8; i++) begin
      Walk w;
      w = make_walk(DirH2B, 1'b1, 131072, 1'b0, 1'b0, 0);
      h2b_walks.push_back(w);
      h2b_done_walks.push_back(w);
    end
    first_r = 0;
    last_r  = 0;
    beats   = 0;
    fork
      begin
        while (open_walks.size() != 0) begin
          @(posedge clk);
          if (host_rsp.r_valid && host_req.r_ready) begin
            if (first_r == 0) first_r = cycle;
            last_r = cycle;
            beats++;
          end
        end
      end
    join_none
    wait_quiet("write rate");
    while (h2b_done_walks.size() != 0) check_buffer(h2b_done_walks.pop_front());
    share = 100.0 * real'(beats) / real'(last_r - first_r + 1);
    $display("tb_dma: 128 KiB writes, %0.1f%% of host read beat slots carry payload (target 85%%)",
             share);
    check(share >= 85.0, $sformatf("128 KiB write payload share %0.1f%%", share));
    finish_test("128 KiB write rate", e0);
  endtask

  // Protection information, modelled here from the NVM Command Set rules:
  // CRC-16 T10-DIF computed bit by bit, PI fields big-endian
  function automatic logic [15:0] crc_t10dif(input logic [7:0] bytes[$]);
    logic [15:0] crc;
    crc = '0;
    foreach (bytes[i]) begin
      crc = crc ^ {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
    end
    return crc;
  endfunction

  typedef struct {
    int unsigned pi_type;
    int unsigned ms;
    bit pi_first;
    bit big;
    bit extended;
    bit pract;
    int unsigned blocks;
    logic [2:0] prchk;
    int bad_block;
    int unsigned bad_kind;
  } pi_case_t;

  function automatic pi_case_t random_pi_case(input bit with_errors);
    pi_case_t c;
    c.pi_type = 1 + $urandom % 3;
    c.ms = ($urandom % 2) ? 16 : 8;
    c.pi_first = $urandom % 2;
    c.big = ($urandom % 3 == 0);
    c.pract = ($urandom % 3 == 0);
    // Separate metadata takes the checks only under PRACT with MS 8
    c.extended = (c.pract && c.ms == 8) ? $urandom % 2 : 1'b1;
    c.blocks = c.big ? 1 + $urandom % 3 : 1 + $urandom % 12;
    c.prchk = ($urandom % 4 == 0) ? 3'($urandom) : 3'b111;
    c.bad_block = -1;
    c.bad_kind = 0;
    if (with_errors && !(c.pract && c.ms == 8) && $urandom % 2 == 0) begin
      int unsigned where;
      where = $urandom % 3;
      c.bad_block = (where == 0) ? 0 : (where == 1) ? int'(c.blocks / 2) : int'(c.blocks - 1);
      c.bad_kind = $urandom % 3;
    end
    return c;
  endfunction

  // Builds the host stream of a PI Write, places it in host memory and
  // returns the walk with the status and buffer bytes the rules give
  function automatic Walk pi_write_walk(input pi_case_t c, input bit prp,
                                        output logic [7:0] want_data[$],
                                        output logic [7:0] want_md[$]);
    Walk w;
    int unsigned bs;
    int unsigned host_ms;
    int unsigned host_len;
    logic [31:0] slba;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    logic [7:0] stream[$];
    int unsigned pos;
    bit failed_yet;
    bit hidden;
    tnv_status_t st;
    bs = c.big ? 4096 : 512;
    hidden = c.pract && c.ms == 8;
    host_ms = hidden ? 0 : c.ms;
    host_len = c.blocks * (bs + (c.extended ? host_ms : 0));
    slba = $urandom;
    ilbrt = $urandom;
    lbat = $urandom;
    lbatm = ($urandom % 2) ? 16'hFFFF : 16'($urandom);
    w = make_walk(DirH2B, prp, host_len, 1'b0, 1'b0, 0);
    w.xfer.meta_len = c.extended ? LenW'(c.blocks * host_ms) : '0;
    w.xfer.pi.lbaf.lbads = c.big ? 4'd12 : 4'd9;
    w.xfer.pi.lbaf.ms = 5'(c.ms);
    w.xfer.pi.lbaf.extended = c.extended;
    w.xfer.pi.lbaf.pi_type = 3'(c.pi_type);
    w.xfer.pi.lbaf.pi_first = c.pi_first;
    w.xfer.pi.pract = c.pract;
    w.xfer.pi.prchk = c.prchk;
    w.xfer.pi.ref_tag = ilbrt;
    w.xfer.pi.app_tag = lbat;
    w.xfer.pi.app_mask = lbatm;
    w.xfer.pi.lba = slba;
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
      app = hidden ? lbat : ((16'($urandom) & ~lbatm) | (lbat & lbatm));
      if (app == 16'hFFFF) app = 16'hFFFE;
      ref_tag = want_ref;
      if (c.pi_type == 3 && !hidden) ref_tag = $urandom;
      escaped = !hidden && ($urandom % 8 == 0);
      if (escaped) begin
        // Escape tags turn the checks off for the block, so a bad guard passes
        app = 16'hFFFF;
        if (c.pi_type == 3) ref_tag = 32'hFFFF_FFFF;
        guard ^= 16'h0001;
      end
      if (int'(k) == c.bad_block && !escaped) begin
        if (c.bad_kind == 0) guard ^= 16'h0100;
        else if (c.bad_kind == 1) app ^= (lbatm == 16'h0000) ? 16'h0000 : (lbatm & -lbatm);
        else if (c.pi_type != 3) ref_tag ^= 32'h10;
      end
      md[pi_at] = guard[15:8];
      md[pi_at+1] = guard[7:0];
      md[pi_at+2] = app[15:8];
      md[pi_at+3] = app[7:0];
      for (int b = 0; b < 4; b++) md[pi_at+4+b] = ref_tag[31-8*b-:8];
      // Checks in the order guard, application tag, reference tag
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
      if (c.extended && !hidden) foreach (md[b]) stream.push_back(md[b]);
    end
    st.dnr = !status_ok_tb(st);
    w.expect_status = st;
    // Lay the stream over the walk's segments
    pos = 0;
    foreach (w.segs[i]) begin
      for (int unsigned b = 0; b < w.segs[i].len; b++) host_placed[w.segs[i].addr + 64'(b)] = stream[pos+b];
      pos += w.segs[i].len;
    end
    u_buffer.open_bytes(w.xfer.buf_addr, (c.blocks * bs) + c.blocks * c.ms);
    return w;
  endfunction

  task automatic test_pi_write(input string name, input int unsigned count, input bit errors_on,
                               input bit parked);
    int unsigned e0;
    int unsigned bad;
    int unsigned fails;
    Walk walks[$];
    pi_case_t cases[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
    e0 = errors;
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
    for (int k = 0; k < count; k++) begin
      logic [7:0] d[$];
      logic [7:0] m[$];
      pi_case_t c;
      Walk w;
      c = random_pi_case(errors_on);
      w = pi_write_walk(c, $urandom % 2, d, m);
      if (parked) w.gap = 20 + $urandom % 60;
      walks.push_back(w);
      cases.push_back(c);
      want_data.push_back(d);
      want_md.push_back(m);
      h2b_walks.push_back(w);
    end
    wait_quiet(name);
    bad = 0;
    fails = 0;
    foreach (walks[k]) begin
      logic [39:0] md_base;
      md_base = walks[k].xfer.buf_addr + 40'(want_data[k].size());
      if (!status_ok_tb(walks[k].expect_status)) begin
        fails++;
      end else begin
        foreach (want_data[k][b]) if (u_buffer.peek(walks[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
        foreach (want_md[k][b]) if (u_buffer.peek(md_base + 40'(b)) != want_md[k][b]) bad++;
      end
      u_buffer.close_bytes(walks[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    end
    host_placed.delete();
    $display("tb_dma: %s, %0d Writes of which %0d fail their checks", name, walks.size(), fails);
    check(bad == 0, $sformatf("%s: %0d buffer bytes wrong", name, bad));
    finish_test(name, e0);
  endtask

  // Parked protected Writes of many lines. A stay parked mid-burst must send
  // its burst cut to the lines it wrote, so some bursts end inside a data
  // region away from a 4 KiB boundary, and no beat goes without a strobe
  // (the buffer model fails any that does).
  task automatic test_pi_write_park(input string name, input int unsigned count);
    int unsigned e0;
    int unsigned bad;
    int unsigned cut;
    Walk walks[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    interleave = 1'b1;
    min_delay = 1;
    max_delay = 80;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    for (int k = 0; k < count; k++) begin
      logic [7:0] d[$];
      logic [7:0] m[$];
      pi_case_t c;
      Walk w;
      c = random_pi_case(1'b0);
      c.big = 1'b0;
      c.blocks = 8 + $urandom % 17;
      w = pi_write_walk(c, 1'b1, d, m);
      w.gap = 20 + $urandom % 60;
      walks.push_back(w);
      want_data.push_back(d);
      want_md.push_back(m);
      h2b_walks.push_back(w);
    end
    wait_quiet(name);
    bad = 0;
    foreach (walks[k]) begin
      logic [39:0] md_base;
      md_base = walks[k].xfer.buf_addr + 40'(want_data[k].size());
      check(status_ok_tb(walks[k].expect_status), $sformatf("%s: Write %0d fails", name, k));
      foreach (want_data[k][b]) if (u_buffer.peek(walks[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
      foreach (want_md[k][b]) if (u_buffer.peek(md_base + 40'(b)) != want_md[k][b]) bad++;
      u_buffer.close_bytes(walks[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    end
    cut = 0;
    foreach (u_buffer.write_ends[i]) begin
      foreach (walks[k]) begin
        if (u_buffer.write_ends[i] > walks[k].xfer.buf_addr &&
            u_buffer.write_ends[i] < walks[k].xfer.buf_addr + 40'(want_data[k].size()) &&
            u_buffer.write_ends[i][11:0] != '0)
          cut++;
      end
    end
    host_placed.delete();
    interleave = 1'b0;
    $display("tb_dma: %s, %0d Writes, %0d bursts cut inside a data region", name, walks.size(), cut);
    check(bad == 0, $sformatf("%s: %0d buffer bytes wrong", name, bad));
    check(cut >= count / 4, $sformatf("%s: only %0d bursts cut by a park", name, cut));
    finish_test(name, e0);
  endtask

  // A protected Read: the buffer's data and metadata regions hold blocks
  // with PI, and the host stream is what the rules give for the format
  typedef struct {
    logic [7:0] stream[$];
    int unsigned host_block;
    int fail_block;
  } pi_read_t;

  // A first_offset places PRP1 at that offset in its page and leaves no
  // block unchecked
  function automatic Walk pi_read_walk(input pi_case_t c, input bit prp, output pi_read_t r,
                                       input tnv_dir_e dir = DirB2H, input int first_offset = -1);
    Walk w;
    int unsigned bs;
    bit hidden;
    int unsigned host_len;
    logic [31:0] slba;
    logic [31:0] ilbrt;
    logic [15:0] lbat;
    logic [15:0] lbatm;
    logic [39:0] md_base;
    bit checked[$];
    tnv_status_t block_status[$];
    int unsigned pos;
    bs = c.big ? 4096 : 512;
    hidden = c.pract && c.ms == 8;
    r.host_block = bs + (hidden ? 0 : c.ms);
    host_len = c.blocks * r.host_block;
    slba = $urandom;
    ilbrt = $urandom;
    lbat = $urandom;
    lbatm = ($urandom % 2) ? 16'hFFFF : 16'($urandom);
    w = make_walk(dir, prp, host_len, 1'b0, 1'b0, 0, 1'b0, first_offset);
    w.xfer.meta_len = hidden ? '0 : LenW'(c.blocks * c.ms);
    w.xfer.pi.lbaf.lbads = c.big ? 4'd12 : 4'd9;
    w.xfer.pi.lbaf.ms = 5'(c.ms);
    w.xfer.pi.lbaf.extended = c.extended;
    w.xfer.pi.lbaf.pi_type = 3'(c.pi_type);
    w.xfer.pi.lbaf.pi_first = c.pi_first;
    w.xfer.pi.pract = c.pract;
    w.xfer.pi.prchk = c.prchk;
    w.xfer.pi.ref_tag = ilbrt;
    w.xfer.pi.app_tag = lbat;
    w.xfer.pi.app_mask = lbatm;
    w.xfer.pi.lba = slba;
    md_base = w.xfer.buf_addr + 40'(c.blocks * bs);
    r.stream.delete();
    for (int unsigned k = 0; k < c.blocks; k++) begin
      logic [7:0] data[$];
      logic [7:0] md[$];
      logic [7:0] covered[$];
      logic [15:0] guard;
      logic [15:0] good_guard;
      logic [15:0] app;
      logic [31:0] ref_tag;
      logic [31:0] want_ref;
      int unsigned pi_at;
      bit escaped;
      tnv_status_t st;
      for (int unsigned b = 0; b < bs; b++) data.push_back(8'($urandom));
      for (int unsigned b = 0; b < c.ms; b++) md.push_back(8'($urandom));
      pi_at = c.pi_first ? 0 : c.ms - 8;
      covered = data;
      if (c.ms == 16 && !c.pi_first) for (int b = 0; b < 8; b++) covered.push_back(md[b]);
      want_ref = (c.pi_type == 1) ? slba + k : ilbrt + k;
      good_guard = crc_t10dif(covered);
      guard = good_guard;
      app = (16'($urandom) & ~lbatm) | (lbat & lbatm);
      if (app == 16'hFFFF) app = 16'hFFFE;
      ref_tag = (c.pi_type == 3) ? 32'($urandom) : want_ref;
      escaped = (first_offset < 0) && ($urandom % 8 == 0);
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
      md[pi_at] = guard[15:8];
      md[pi_at+1] = guard[7:0];
      md[pi_at+2] = app[15:8];
      md[pi_at+3] = app[7:0];
      for (int b = 0; b < 4; b++) md[pi_at+4+b] = ref_tag[31-8*b-:8];
      st = dma_status_tb(SctGeneric, ScSuccess);
      if (!escaped) begin
        if (c.prchk[2] && guard != good_guard) st = dma_status_tb(SctMediaIntegrity, ScGuardCheck);
        else if (c.prchk[1] && ((app ^ lbat) & lbatm) != 16'h0000)
          st = dma_status_tb(SctMediaIntegrity, ScAppTagCheck);
        else if (c.prchk[0] && c.pi_type != 3 && ref_tag != want_ref)
          st = dma_status_tb(SctMediaIntegrity, ScRefTagCheck);
      end
      block_status.push_back(st);
      checked.push_back(1'b0);
      foreach (data[b]) u_buffer.poke(w.xfer.buf_addr + 40'(k * bs + b), data[b]);
      foreach (md[b]) u_buffer.poke(md_base + 40'(k * c.ms + b), md[b]);
      foreach (data[b]) r.stream.push_back(data[b]);
      if (!hidden) foreach (md[b]) r.stream.push_back(md[b]);
    end
    // Host bytes come from the stream, a block is checked when any of its
    // bytes goes to the host
    pos = 0;
    foreach (w.segs[i]) begin
      for (int unsigned b = 0; b < w.segs[i].len; b++) begin
        if (!w.segs[i].bucket) begin
          if (dir == DirCompare) host_placed[w.segs[i].addr + 64'(b)] = r.stream[pos+b];
          else expect_host[w.segs[i].addr + 64'(b)] = r.stream[pos+b];
          checked[(pos+b)/r.host_block] = 1'b1;
        end
      end
      pos += w.segs[i].len;
    end
    r.fail_block = -1;
    w.expect_status = dma_status_tb(SctGeneric, ScSuccess);
    foreach (block_status[k]) begin
      if (r.fail_block < 0 && checked[k] && !status_ok_tb(block_status[k])) begin
        r.fail_block = k;
        w.expect_status = block_status[k];
        w.expect_status.dnr = 1'b1;
      end
    end
    u_buffer.open_bytes(w.xfer.buf_addr, c.blocks * (bs + c.ms));
    return w;
  endfunction

  `include "tb_dma_sep.svh"

  task automatic test_pi_read(input string name, input int unsigned count, input bit errors_on,
                              input bit parked);
    int unsigned e0;
    int unsigned bad;
    int unsigned late;
    int unsigned missing;
    int unsigned fails;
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
    interleave = parked;
    min_delay = 1;
    max_delay = parked ? 80 : 20;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    for (int k = 0; k < count; k++) begin
      pi_read_t r;
      pi_case_t c;
      Walk w;
      int unsigned pos;
      c = random_pi_case(errors_on);
      w = pi_read_walk(c, $urandom % 2, r);
      if (parked) w.gap = 20 + $urandom % 60;
      pos = 0;
      foreach (w.segs[i]) begin
        if (!w.segs[i].bucket) begin
          for (int unsigned b = 0; b < w.segs[i].len; b++) begin
            walk_of[w.segs[i].addr + 64'(b)] = k;
            offset_of[w.segs[i].addr + 64'(b)] = pos + b;
          end
        end
        pos += w.segs[i].len;
      end
      walks.push_back(w);
      reads.push_back(r);
      b2h_walks.push_back(w);
    end
    wait_quiet(name);
    // Every written byte is a byte of the stream, and none of a block after
    // a failing one; a Read that passes writes all of its bytes
    bad = 0;
    late = 0;
    missing = 0;
    fails = 0;
    foreach (u_host.wmem[a]) begin
      if (!walk_of.exists(a)) begin
        bad++;
      end else begin
        int k;
        k = walk_of[a];
        if (u_host.wmem[a] != reads[k].stream[offset_of[a]]) bad++;
        if (reads[k].fail_block >= 0 && offset_of[a] / reads[k].host_block > reads[k].fail_block) late++;
      end
    end
    foreach (walk_of[a]) begin
      if (reads[walk_of[a]].fail_block < 0 && !u_host.wmem.exists(a)) missing++;
    end
    foreach (reads[k]) if (reads[k].fail_block >= 0) fails++;
    foreach (walks[k]) u_buffer.close_bytes(walks[k].xfer.buf_addr, reads[k].stream.size() + 64);
    expect_host.delete();
    $display("tb_dma: %s, %0d Reads of which %0d fail their checks", name, walks.size(), fails);
    check(bad == 0, $sformatf("%s: %0d host bytes wrong", name, bad));
    check(late == 0, $sformatf("%s: %0d host bytes written after a failing block", name, late));
    check(missing == 0, $sformatf("%s: %0d host bytes not written", name, missing));
    finish_test(name, e0);
  endtask

  // Compare on protected blocks: a failed check outranks a miscompare
  task automatic test_pi_compare(input string name, input int unsigned count);
    int unsigned e0;
    int unsigned fails;
    int unsigned differ;
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    interleave = 1'b1;
    min_delay = 1;
    max_delay = 40;
    buffer_latency = 5;
    backpressure = 1;
    send_entries = 0;
    fails = 0;
    differ = 0;
    for (int k = 0; k < count; k++) begin
      pi_read_t r;
      pi_case_t c;
      Walk w;
      c = random_pi_case(1'b1);
      w = pi_read_walk(c, 1'b1, r, DirCompare);
      if ($urandom % 3 == 0) begin
        logic [63:0] a;
        a = w.segs[$urandom % w.segs.size()].addr;
        host_placed[a] = host_placed[a] ^ 8'h40;
        differ++;
        if (status_ok_tb(w.expect_status)) w.expect_status = dma_status_tb(SctMediaIntegrity, ScCompareFailure);
      end
      if (!status_ok_tb(w.expect_status)) fails++;
      w.gap = $urandom % 40;
      b2h_walks.push_back(w);
    end
    wait_quiet(name);
    host_placed.delete();
    $display("tb_dma: %s, %0d Compares, %0d with differing data, %0d failing", name, count, differ,
             fails);
    finish_test(name, e0);
  endtask

  // Protected and plain Reads one after the other. A plain buffer beat can
  // reach the protection stage while the unit still drains the Read before it.
  task automatic test_pi_plain_read(input string name, input int unsigned count,
                                    input bit interleaved);
    int unsigned e0;
    Walk pi_walks[$];
    pi_read_t reads[$];
    e0 = errors;
    reset_env();
    read_errors_on = 1'b0;
    write_errors_on = 1'b0;
    buffer_read_errors_on = 1'b0;
    buffer_write_errors_on = 1'b0;
    interleave = interleaved;
    min_delay = 1;
    max_delay = 20;
    buffer_latency = 1 + $urandom % 6;
    backpressure = 0;
    send_entries = 0;
    for (int k = 0; k < count; k++) begin
      pi_read_t r;
      Walk w;
      w = pi_read_walk(random_pi_case(1'b0), $urandom % 2, r);
      pi_walks.push_back(w);
      reads.push_back(r);
      b2h_walks.push_back(w);
      b2h_walks.push_back(make_walk(DirB2H, $urandom % 2, 1 + $urandom % 3000, 1'b0, 1'b0,
                                    FnW'($urandom % 4)));
    end
    wait_quiet(name);
    check_host(name);
    foreach (pi_walks[k]) begin
      u_buffer.close_bytes(pi_walks[k].xfer.buf_addr, reads[k].stream.size() + 64);
    end
    expect_host.delete();
    interleave = 1'b0;
    finish_test(name, e0);
  endtask

  // Protected Reads of extended blocks over 4 KiB PRP pages: the host write
  // beats over the cycles of the run, for 512 + 8 and 4096 + 8 byte blocks
  task automatic test_pi_read_rate();
    int unsigned e0;
    e0 = errors;
    for (int big = 0; big < 2; big++) begin
      longint unsigned first_w;
      longint unsigned last_w;
      int unsigned beats;
      real share;
      reset_env();
      interleave = 1'b0;
      min_delay = 40;
      max_delay = 40;
      buffer_latency = 40;
      backpressure = 0;
      send_entries = 0;
      for (int i = 0; i < 8; i++) begin
        pi_read_t r;
        pi_case_t c;
        c = '{pi_type: 1, ms: 8, pi_first: 1'b0, big: big, extended: 1'b1, pract: 1'b0,
              blocks: big ? 32 : 256, prchk: 3'b111, bad_block: -1, bad_kind: 0};
        b2h_walks.push_back(pi_read_walk(c, 1'b1, r));
      end
      first_w = 0;
      last_w  = 0;
      beats   = 0;
      fork
        begin
          while (open_walks.size() != 0) begin
            @(posedge clk);
            if (host_req.w_valid && host_rsp.w_ready) begin
              if (first_w == 0) first_w = cycle;
              last_w = cycle;
              beats++;
            end
          end
        end
      join_none
      wait_quiet("PI read rate");
      check_host("PI read rate");
      share = 100.0 * real'(beats) / real'(last_w - first_w + 1);
      $display("tb_dma: extended %0d + 8 PI Reads, %0.1f%% of cycles carry a host write beat (target 85%%)",
               big ? 4096 : 512, share);
      check(share >= 85.0, $sformatf("PI read share %0.1f%%", share));
    end
    finish_test("extended PI read rate", e0);
  endtask

  // Extended 4096 + 8 byte blocks with PI, eight Writes of 32 blocks: the
  // host read beats that carry payload, over the cycles of the run
  task automatic test_pi_write_rate();
    int unsigned e0;
    int unsigned bad;
    longint unsigned first_r;
    longint unsigned last_r;
    int unsigned beats;
    real share;
    Walk walks[$];
    logic [7:0] want_data[$][$];
    logic [7:0] want_md[$][$];
    e0 = errors;
    reset_env();
    interleave = 1'b0;
    min_delay = 400;
    max_delay = 400;
    buffer_latency = 40;
    backpressure = 0;
    send_entries = 0;
    for (int i = 0; i < 8; i++) begin
      pi_case_t c;
      logic [7:0] d[$];
      logic [7:0] m[$];
      c = '{pi_type: 1, ms: 8, pi_first: 1'b0, big: 1'b1, extended: 1'b1, pract: 1'b0,
            blocks: 32, prchk: 3'b111, bad_block: -1, bad_kind: 0};
      walks.push_back(pi_write_walk(c, 1'b1, d, m));
      want_data.push_back(d);
      want_md.push_back(m);
      h2b_walks.push_back(walks[$]);
    end
    first_r = 0;
    last_r  = 0;
    beats   = 0;
    fork
      begin
        while (open_walks.size() != 0) begin
          @(posedge clk);
          if (host_rsp.r_valid && host_req.r_ready) begin
            if (first_r == 0) first_r = cycle;
            last_r = cycle;
            beats++;
          end
        end
      end
    join_none
    wait_quiet("PI write rate");
    bad = 0;
    foreach (walks[k]) begin
      foreach (want_data[k][b]) if (u_buffer.peek(walks[k].xfer.buf_addr + 40'(b)) != want_data[k][b]) bad++;
      u_buffer.close_bytes(walks[k].xfer.buf_addr, want_data[k].size() + want_md[k].size());
    end
    host_placed.delete();
    check(bad == 0, $sformatf("PI write rate: %0d buffer bytes wrong", bad));
    share = 100.0 * real'(beats) / real'(last_r - first_r + 1);
    $display("tb_dma: extended 4096 + 8 PI Writes, %0.1f%% of host read beat slots carry payload (target 85%%)",
             share);
    check(share >= 85.0, $sformatf("PI write payload share %0.1f%%", share));
    finish_test("extended PI write rate", e0);
  endtask

`include "tb_dma_pi_sep.svh"
`include "tb_dma_pi_cut.svh"
`include "tb_dma_buf_err.svh"
`include "tb_dma_pi_stop.svh"

  initial begin
    finished = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    walk_id = 0;
    rst_n = 1'b0;
    fn_gate = '0;
    interleave = 1'b0;
    min_delay = 1;
    max_delay = 1;
    backpressure = 0;
    buffer_latency = 1;
    send_entries = 0;
    sqe_after_entries = 0;
    if (!$value$plusargs("dma_dir=%d", only_dir)) only_dir = 0;
    if (!$value$plusargs("dma_walks=%d", mix_walks)) mix_walks = 120;
    wait (go);
`ifdef TB_DMA_PI_READ_RATE
    test_pi_read_rate();
    finished = 1'b1;
    wait (0);
`endif
    if ($test$plusargs("pi_only")) begin
      test_pi_write("protection information on Writes", 60, 1'b0, 1'b0);
      test_pi_write("protection information errors on Writes", 60, 1'b1, 1'b0);
      test_pi_write("protection information on parked Writes", 60, 1'b1, 1'b1);
      test_pi_write_park("parked Writes cut mid-burst", 40);
      test_pi_write_sep("protection information of separate metadata on Writes", 40, 1'b0);
      test_pi_write_sep("protection information of separate metadata on parked Writes", 40, 1'b1);
      test_pi_write_cut("protected Writes whose walk ends part way", 40);
      run_meta_buf_errors();
      test_pi_read("protection information on Reads", 60, 1'b0, 1'b0);
      test_pi_read("protection information errors on Reads", 60, 1'b1, 1'b0);
      test_pi_read("protection information on parked Reads", 60, 1'b1, 1'b1);
      test_pi_read_stop("protected Reads that fail a block mid-burst");
      test_pi_compare("protection information on Compares", 60);
      test_pi_plain_read("protected and plain Reads in turn", 60, 1'b0);
      test_pi_plain_read("protected and plain Reads at segments", 60, 1'b1);
      test_pi_sep_misses();
      test_pi_sep_read("separate PI on Reads", 60, 1'b1, 1'b0);
      test_pi_sep_read("separate PI on parked Reads", 60, 1'b1, 1'b1);
      test_pi_sep_compare("separate PI on Compares", 60);
      finished = 1'b1;
      wait (0);
    end
    test_mix("movers end to end", 1'b0, mix_walks);
    fn_gate[GatedFn] = 1'b1;
    test_mix("movers with error responses and gating", 1'b1, mix_walks);
    fn_gate = '0;
    interleave = 1'b1;
    test_mix("movers with walks interleaved at segments", 1'b0, mix_walks);
    fn_gate[GatedFn] = 1'b1;
    test_mix("interleaved walks with error responses and gating", 1'b1, mix_walks);
    fn_gate = '0;
    test_meta();
    interleave = 1'b0;
    test_parked();
    test_compare_status();
    test_walk_after_pause();
    test_reset();
    test_read_rate();
    test_write_rate();
    test_write_rate_sgl();
    test_meta();
    test_both_ways();
    test_compare_behind_fetch();
    test_pi_write("protection information on Writes", 60, 1'b0, 1'b0);
    test_pi_write("protection information errors on Writes", 60, 1'b1, 1'b0);
    test_pi_write("protection information on parked Writes", 60, 1'b1, 1'b1);
    test_pi_write_park("parked Writes cut mid-burst", 40);
    test_pi_write_sep("protection information of separate metadata on Writes", 40, 1'b0);
    test_pi_write_sep("protection information of separate metadata on parked Writes", 40, 1'b1);
    test_pi_write_cut("protected Writes whose walk ends part way", 40);
    run_meta_buf_errors();
    test_pi_read("protection information on Reads", 60, 1'b0, 1'b0);
    test_pi_read("protection information errors on Reads", 60, 1'b1, 1'b0);
    test_pi_read("protection information on parked Reads", 60, 1'b1, 1'b1);
    test_pi_read_stop("protected Reads that fail a block mid-burst");
    test_pi_compare("protection information on Compares", 60);
    test_pi_plain_read("protected and plain Reads in turn", 60, 1'b0);
    test_pi_plain_read("protected and plain Reads at segments", 60, 1'b1);
    test_pi_sep_misses();
    test_pi_sep_read("separate PI on Reads", 60, 1'b1, 1'b0);
    test_pi_sep_read("separate PI on parked Reads", 60, 1'b1, 1'b1);
    test_pi_sep_compare("separate PI on Compares", 60);
    test_pi_write_rate();
    finished = 1'b1;
  end

endmodule
