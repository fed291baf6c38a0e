// Data buffer on m_axi_buf: in-order reads after a fixed latency, writes with responses
module tb_buf_mem
  import tnv_pkg::*;
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_buf_req_t req,
    output tnv_buf_rsp_t rsp
);

  class buf_burst;
    int id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned done;
    longint unsigned at;
    logic [1:0] resp;
    int unsigned empty;
  endclass

  buf_burst reads[$];
  buf_burst writes[$];
  tnv_axi_w_t w_early[$];
  buf_burst b_queue[$];
  int b_tag;

  // Tag of the back-end model's buffer region that holds the address
  function automatic int tag_of(longint unsigned addr);
    if (addr < 40'h10_0000_0000) return -1;
    return int'((addr - 40'h10_0000_0000) / 'h40000);
  endfunction

  function automatic buf_burst burst(tnv_buf_ax_t ax, bit write);
    buf_burst b = new();
    b.id = ax.id;
    b.addr = ax.addr;
    b.beats = ax.len + 1;
    b.at = now() + knobs.buf_latency;
    check(ax.burst == AxiBurstIncr && ax.size == 3'd6 && ax.addr[5:0] == 0,
          $sformatf("buffer %s addr %h burst %0d size %0d", write ? "AW" : "AR", ax.addr, ax.burst, ax.size));
    check(ax.id == 0 && (ax.addr >> 12) == ((ax.addr + 64 * b.beats - 1) >> 12),
          $sformatf("buffer %s addr %h id %0d len %0d", write ? "AW" : "AR", ax.addr, ax.id, ax.len));
    check(be.granted(ax.addr, 64 * b.beats),
          $sformatf("buffer %s addr %h len %0d outside every granted transfer", write ? "AW" : "AR", ax.addr, ax.len));
    b.resp = take_error(write, 1, ax.addr, ax.addr + 64 * b.beats);
    if (write && b.resp == AxiRespOkay && knobs.buf_write_err_pct != 0) random_write_error(b);
    return b;
  endfunction

  // A share of the Write bursts answered SLVERR, each charged to the command whose region it hits
  function automatic void random_write_error(buf_burst b);
    int tag = tag_of(b.addr);
    tb_be_tag t;
    bit in_meta;
    if (!be.tags.exists(tag)) return;
    t = be.tags[tag];
    if (t.admin || t.msg.sqe.opc != OpcWrite) return;
    if (knobs.buf_write_err_fn >= 0 && int'(t.msg.fn) != knobs.buf_write_err_fn) return;
    if ($urandom_range(0, 99) >= knobs.buf_write_err_pct) return;
    b.resp = AxiRespSlverr;
    in_meta = t.meta_len != 0 && b.addr >= tb_backend::meta_base(t);
    if (trace) note($sformatf("buffer AW addr %h len %0d of tag %0d %s answered SLVERR", b.addr, b.beats - 1, tag,
                              in_meta ? "metadata" : "data"));
    check(note_buffer_write_error(tag, in_meta),
          $sformatf("buffer AW addr %h of tag %0d: no outstanding command holds the tag's SQE", b.addr, tag));
  endfunction

  function automatic void take_w(tnv_axi_w_t wb);
    buf_burst b = writes[0];
    longint unsigned line = b.addr + 64 * b.done;
    buf_w_beats++;
    check(wb.last == (b.done + 1 == b.beats), $sformatf("buffer W last %0d on beat %0d of %0d", wb.last,
                                                        b.done, b.beats));
    if (b.resp == AxiRespOkay) buf_mem.write_line(line, wb.data, wb.strb);
    if (knobs.buf_write_exact && wb.strb == 0) b.empty++;
    b.done++;
    if (knobs.buf_write_exact && b.done == b.beats)
      check(b.empty == 0, $sformatf("buffer write burst at %h len %0d (tag %0d): %0d of its %0d beats have no strobe%s",
                                    b.addr, b.beats - 1, tag_of(b.addr), b.empty, b.beats,
                                    wb.strb == 0 ? ", the last among them" : ""));
    if (b.done == b.beats) begin
      b.at = now() + 2;
      b_queue.push_back(b);
      void'(writes.pop_front());
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp <= '0;
      reads.delete();
      writes.delete();
      w_early.delete();
      b_queue.delete();
      buf_open.delete();
    end else begin
      if (req.ar_valid && rsp.ar_ready) begin
        if (trace) note($sformatf("buffer AR addr %h len %0d", req.ar.addr, req.ar.len));
        reads.push_back(burst(req.ar, 0));
        buf_open[tag_of(req.ar.addr)]++;
        buf_ax_last[tag_of(req.ar.addr)] = now();
      end
      rsp.ar_ready <= $urandom_range(0, 99) < knobs.buf_ready_pct;

      if (rsp.r_valid && req.r_ready) begin
        buf_r_beats++;
        reads[0].done++;
        if (reads[0].done == reads[0].beats) begin
          buf_open[tag_of(reads[0].addr)]--;
          void'(reads.pop_front());
        end
        rsp.r_valid <= 1'b0;
      end
      if (!(rsp.r_valid && !req.r_ready) && reads.size() != 0 && reads[0].at <= now()) begin
        automatic buf_burst b = reads[0];
        rsp.r_valid <= 1'b1;
        rsp.r.id <= b.id;
        rsp.r.data <= buf_mem.read_line(b.addr + 64 * b.done);
        rsp.r.resp <= b.resp;
        rsp.r.last <= b.done + 1 == b.beats;
      end

      if (req.aw_valid && rsp.aw_ready) begin
        if (trace) note($sformatf("buffer AW addr %h len %0d", req.aw.addr, req.aw.len));
        writes.push_back(burst(req.aw, 1));
        buf_open[tag_of(req.aw.addr)]++;
        buf_ax_last[tag_of(req.aw.addr)] = now();
      end
      if (req.w_valid && rsp.w_ready) w_early.push_back(req.w);
      while (w_early.size() != 0 && writes.size() != 0) take_w(w_early.pop_front());
      rsp.aw_ready <= $urandom_range(0, 99) < knobs.buf_ready_pct;
      rsp.w_ready <= $urandom_range(0, 99) < knobs.buf_ready_pct;

      if (rsp.b_valid && req.b_ready) begin
        rsp.b_valid <= 1'b0;
        buf_open[b_tag]--;
      end
      if (!(rsp.b_valid && !req.b_ready) && b_queue.size() != 0 && b_queue[0].at <= now()) begin
        rsp.b_valid <= 1'b1;
        rsp.b.id <= b_queue[0].id;
        rsp.b.resp <= b_queue[0].resp;
        b_tag = tag_of(b_queue[0].addr);
        void'(b_queue.pop_front());
      end
    end
  end

endmodule
