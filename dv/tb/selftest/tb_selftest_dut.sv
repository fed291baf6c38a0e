// Behavioral stand-in for the block, one command at a time, used only to check the testbench itself
module tb_selftest_dut
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_axil_req_t s_axil_req,
    output tnv_axil_rsp_t s_axil_rsp,
    output tnv_host_req_t m_axi_host_req,
    input tnv_host_rsp_t m_axi_host_rsp,
    output tnv_buf_req_t m_axi_buf_req,
    input tnv_buf_rsp_t m_axi_buf_rsp,
    output logic be_req_valid,
    input logic be_req_ready,
    output tnv_be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input tnv_be_rsp_t be_rsp
);

  localparam int NQ = 65;

  tnv_host_req_t host_req_r;
  tnv_buf_req_t buf_req_r;

  always_comb begin
    m_axi_host_req = host_req_r;
    m_axi_host_req.r_ready = rst_n;
    m_axi_host_req.b_ready = rst_n;
    m_axi_buf_req = buf_req_r;
    m_axi_buf_req.r_ready = rst_n;
    m_axi_buf_req.b_ready = rst_n;
  end

  // registers
  logic [31:0] cc, csts, aqa;
  logic [63:0] asq, acq;
  logic [31:0] msix[NQ][4];
  bit msix_enable;

  // queues
  bit sq_valid[NQ], cq_valid[NQ];
  longint unsigned sq_base[NQ], cq_base[NQ];
  int unsigned sq_size[NQ], cq_size[NQ], sq_tail[NQ], sq_head[NQ], sq_cq[NQ];
  int unsigned cq_tail[NQ], cq_head[NQ], cq_vec[NQ];
  bit cq_phase[NQ], cq_ien[NQ];
  int unsigned cq_nsq[NQ];
  bit io_created;

  // namespaces
  bit ns_valid[32];
  longint unsigned ns_size[32];
  int unsigned ns_block[32];

  // events and features
  bit [15:0] aer_cid[$];
  bit [31:0] pending_event[$];
  bit event_masked;
  bit [31:0] feat_arb = 7, feat_coal = 0, feat_aec = 0;

  tnv_be_rsp_t be_in[$];

  function automatic void raise_event(bit [7:0] info);
    if (event_masked || !csts[0]) return;
    foreach (pending_event[i]) return;
    pending_event.push_back({8'h0, 8'h01, info, 8'h0});
  endfunction

  // register port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rsp <= '0;
      cc = 0;
      csts = 0;
      aqa = 0;
      asq = 0;
      acq = 0;
      foreach (msix[v]) msix[v] = '{0, 0, 0, 1};
      foreach (sq_valid[q]) begin
        sq_valid[q] = 0;
        cq_valid[q] = 0;
      end
    end else begin
      s_axil_rsp.aw_ready <= 1'b0;
      s_axil_rsp.w_ready <= 1'b0;
      s_axil_rsp.ar_ready <= 1'b0;
      if (s_axil_rsp.b_valid && s_axil_req.b_ready) s_axil_rsp.b_valid <= 1'b0;
      if (s_axil_rsp.r_valid && s_axil_req.r_ready) s_axil_rsp.r_valid <= 1'b0;
      if (s_axil_req.aw_valid && s_axil_req.w_valid && s_axil_rsp.aw_ready) begin
        reg_write(s_axil_req.aw.addr & 16'hFFFC, merge(reg_read(s_axil_req.aw.addr & 16'hFFFC), s_axil_req.w_data,
                                                        s_axil_req.w_strb), s_axil_req.aw.user);
        s_axil_rsp.b_valid <= 1'b1;
        s_axil_rsp.b_resp <= s_axil_req.aw.user != 0 ? AxiRespSlverr : AxiRespOkay;
      end else if (s_axil_req.ar_valid && s_axil_rsp.ar_ready) begin
        s_axil_rsp.r_valid <= 1'b1;
        s_axil_rsp.r_data <= s_axil_req.ar.user != 0 ? 0 : reg_read(s_axil_req.ar.addr & 16'hFFFC);
        s_axil_rsp.r_resp <= s_axil_req.ar.user != 0 ? AxiRespSlverr : AxiRespOkay;
      end else if (!s_axil_rsp.b_valid && !s_axil_rsp.r_valid && !s_axil_rsp.aw_ready && !s_axil_rsp.ar_ready) begin
        if (s_axil_req.aw_valid && s_axil_req.w_valid) begin
          s_axil_rsp.aw_ready <= 1'b1;
          s_axil_rsp.w_ready <= 1'b1;
        end else if (s_axil_req.ar_valid) s_axil_rsp.ar_ready <= 1'b1;
      end
    end
  end

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] d, bit [3:0] strb);
    for (int i = 0; i < 4; i++) if (strb[i]) old[8*i+:8] = d[8*i+:8];
    return old;
  endfunction

  function automatic bit [31:0] reg_read(int unsigned a);
    case (a)
      'h00: return 32'h1403_FFFF;
      'h04: return 32'h0000_0020;
      'h08: return 32'h0002_0000;
      'h14: return cc;
      'h1C: return csts;
      'h24: return aqa;
      'h28: return {asq[31:12], 12'h0};
      'h2C: return asq[63:32];
      'h30: return {acq[31:12], 12'h0};
      'h34: return acq[63:32];
      default: begin
        if (a >= 'h4000 && a < 'h4000 + 16 * NQ) return msix[(a-'h4000)/16][(a/4)%4];
        return 0;
      end
    endcase
  endfunction

  function automatic void reg_write(int unsigned a, bit [31:0] d, int fn);
    if (fn != 0) return;
    case (a)
      'h14: begin
        if (!cc[0] && d[0]) begin
          if (d[10:7] != 0 || d[6:4] != 0 || d[13:11] > 1 || aqa[11:0] == 0 || aqa[27:16] == 0) csts[1] = 1;
          else begin
            sq_valid[0] = 1;
            sq_base[0] = {asq[63:12], 12'h0};
            sq_size[0] = aqa[11:0] + 1;
            sq_tail[0] = 0;
            sq_head[0] = 0;
            sq_cq[0] = 0;
            cq_valid[0] = 1;
            cq_base[0] = {acq[63:12], 12'h0};
            cq_size[0] = aqa[27:16] + 1;
            cq_tail[0] = 0;
            cq_head[0] = 0;
            cq_phase[0] = 1;
            cq_vec[0] = 0;
            cq_ien[0] = 1;
            csts[0] = 1;
            io_created = 0;
            event_masked = 0;
            aer_cid.delete();
            pending_event.delete();
          end
        end else if (cc[0] && !d[0]) begin
          for (int q = 0; q < NQ; q++) begin
            sq_valid[q] = 0;
            cq_valid[q] = 0;
          end
          csts = 0;
        end else if (!cc[0] && !d[0]) csts[1] = 0;
        cc = d & 32'h00FF_FFF1;
      end
      'h24: aqa = d & 32'h0FFF_0FFF;
      'h28: asq[31:0] = d & 32'hFFFF_F000;
      'h2C: asq[63:32] = d;
      'h30: acq[31:0] = d & 32'hFFFF_F000;
      'h34: acq[63:32] = d;
      default: begin
        if (a >= 'h1000 && a < 'h1000 + 8 * NQ && csts[0]) doorbell((a - 'h1000) / 8, a[2], d[15:0]);
        if (a >= 'h4000 && a < 'h4000 + 16 * NQ) begin
          int v = (a - 'h4000) / 16;
          case ((a / 4) % 4)
            0: msix[v][0] = d & 32'hFFFF_FFFC;
            1: msix[v][1] = d;
            2: msix[v][2] = d;
            3: msix[v][3] = d & 1;
          endcase
        end
      end
    endcase
  endfunction

  function automatic void doorbell(int q, bit is_cq, int unsigned v);
    if (!is_cq) begin
      if (!sq_valid[q]) raise_event(0);
      else if (v >= sq_size[q] || (v - sq_head[q] + sq_size[q]) % sq_size[q] < (sq_tail[q] - sq_head[q] + sq_size[q]) % sq_size[q])
        raise_event(1);
      else sq_tail[q] = v;
    end else begin
      if (!cq_valid[q]) raise_event(0);
      else if (v >= cq_size[q] || (v - cq_head[q] + cq_size[q]) % cq_size[q] > (cq_tail[q] - cq_head[q] + cq_size[q]) % cq_size[q])
        raise_event(1);
      else cq_head[q] = v;
    end
  endfunction

  // back-end responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_rsp_ready <= 1'b0;
      be_in.delete();
    end else begin
      be_rsp_ready <= 1'b1;
      if (be_rsp_valid && be_rsp_ready) begin
        case (be_rsp.kind)
          BeNsConfig: begin
            ns_valid[be_rsp.payload.ns.ns_index] = be_rsp.payload.ns.valid;
            ns_size[be_rsp.payload.ns.ns_index] = be_rsp.payload.ns.nsze;
            ns_block[be_rsp.payload.ns.ns_index] = 1 << be_rsp.payload.ns.lbaf.lbads;
          end
          BeMsixControl: msix_enable = be_rsp.payload.msix.msix_enable;
          BeEventUnmask: event_masked = 0;
          default: be_in.push_back(be_rsp);
        endcase
      end
    end
  end

  // host port
  task automatic host_read(longint unsigned addr, int unsigned n, ref byte unsigned out[], output bit err);
    out = new[n];
    err = 0;
    for (int unsigned done = 0; done < n;) begin
      longint unsigned a = addr + done;
      int unsigned piece = 512 - a % 512;
      int unsigned beats;
      int unsigned k = 0;
      if (piece > n - done) piece = n - done;
      beats = (a % 64 + piece + 63) / 64;
      host_req_r.ar.id <= 5;
      host_req_r.ar.addr <= a;
      host_req_r.ar.len <= beats - 1;
      host_req_r.ar.size <= 6;
      host_req_r.ar.burst <= AxiBurstIncr;
      host_req_r.ar.cache <= 4'b0011;
      host_req_r.ar.prot <= 3'b010;
      host_req_r.ar_valid <= 1'b1;
      do @(posedge clk); while (!m_axi_host_rsp.ar_ready);
      host_req_r.ar_valid <= 1'b0;
      for (int b = 0; b < beats; b++) begin
        do @(posedge clk); while (!m_axi_host_rsp.r_valid);
        if (m_axi_host_rsp.r.resp[1]) err = 1;
        for (int i = 0; i < 64; i++) begin
          longint unsigned ha = (a & ~64'h3F) + 64 * b + i;
          if (ha >= a && ha < a + piece) out[done + ha - a] = m_axi_host_rsp.r.data[8*i+:8];
        end
      end
      done += piece;
    end
  endtask

  task automatic host_write(longint unsigned addr, const ref byte unsigned data[], output bit err);
    int unsigned n = data.size();
    err = 0;
    for (int unsigned done = 0; done < n;) begin
      longint unsigned a = addr + done;
      int unsigned piece = 4096 - a % 4096;
      int unsigned beats;
      if (piece > n - done) piece = n - done;
      beats = (a % 64 + piece + 63) / 64;
      host_req_r.aw.id <= 0;
      host_req_r.aw.addr <= a;
      host_req_r.aw.len <= beats - 1;
      host_req_r.aw.size <= 6;
      host_req_r.aw.burst <= AxiBurstIncr;
      host_req_r.aw.cache <= 4'b0011;
      host_req_r.aw.prot <= 3'b010;
      host_req_r.aw_valid <= 1'b1;
      do @(posedge clk); while (!m_axi_host_rsp.aw_ready);
      host_req_r.aw_valid <= 1'b0;
      for (int b = 0; b < beats; b++) begin
        tnv_axi_w_t w = '0;
        for (int i = 0; i < 64; i++) begin
          longint unsigned ha = (a & ~64'h3F) + 64 * b + i;
          if (ha >= a && ha < a + piece) begin
            w.data[8*i+:8] = data[done + ha - a];
            w.strb[i] = 1'b1;
          end
        end
        w.last = b == beats - 1;
        host_req_r.w <= w;
        host_req_r.w_valid <= 1'b1;
        do @(posedge clk); while (!m_axi_host_rsp.w_ready);
        host_req_r.w_valid <= 1'b0;
      end
      do @(posedge clk); while (!m_axi_host_rsp.b_valid);
      if (m_axi_host_rsp.b.resp[1]) err = 1;
      done += piece;
    end
  endtask

  // buffer port
  task automatic buf_read(longint unsigned addr, int unsigned n, ref byte unsigned out[], output bit err);
    out = new[n];
    err = 0;
    for (int unsigned done = 0; done < n; done += 4096) begin
      int unsigned piece = n - done < 4096 ? n - done : 4096;
      int unsigned beats = (piece + 63) / 64;
      buf_req_r.ar <= '{id: 0, addr: addr + done, len: beats - 1, size: 6, burst: AxiBurstIncr};
      buf_req_r.ar_valid <= 1'b1;
      do @(posedge clk); while (!m_axi_buf_rsp.ar_ready);
      buf_req_r.ar_valid <= 1'b0;
      for (int b = 0; b < beats; b++) begin
        do @(posedge clk); while (!m_axi_buf_rsp.r_valid);
        if (m_axi_buf_rsp.r.resp[1]) err = 1;
        for (int i = 0; i < 64 && 64 * b + i < piece; i++) out[done + 64 * b + i] = m_axi_buf_rsp.r.data[8*i+:8];
      end
    end
  endtask

  task automatic buf_write(longint unsigned addr, const ref byte unsigned data[], output bit err);
    int unsigned n = data.size();
    err = 0;
    for (int unsigned done = 0; done < n; done += 4096) begin
      int unsigned piece = n - done < 4096 ? n - done : 4096;
      int unsigned beats = (piece + 63) / 64;
      buf_req_r.aw <= '{id: 0, addr: addr + done, len: beats - 1, size: 6, burst: AxiBurstIncr};
      buf_req_r.aw_valid <= 1'b1;
      do @(posedge clk); while (!m_axi_buf_rsp.aw_ready);
      buf_req_r.aw_valid <= 1'b0;
      for (int b = 0; b < beats; b++) begin
        tnv_axi_w_t w = '0;
        for (int i = 0; i < 64 && 64 * b + i < piece; i++) begin
          w.data[8*i+:8] = data[done + 64 * b + i];
          w.strb[i] = 1'b1;
        end
        w.last = b == beats - 1;
        buf_req_r.w <= w;
        buf_req_r.w_valid <= 1'b1;
        do @(posedge clk); while (!m_axi_buf_rsp.w_ready);
        buf_req_r.w_valid <= 1'b0;
      end
      do @(posedge clk); while (!m_axi_buf_rsp.b_valid);
      if (m_axi_buf_rsp.b.resp[1]) err = 1;
    end
  endtask

  task automatic be_send(tnv_be_req_t m);
    be_req <= m;
    be_req_valid <= 1'b1;
    do @(posedge clk); while (!be_req_ready);
    be_req_valid <= 1'b0;
  endtask

  task automatic be_wait(int tag, output tnv_be_rsp_t r);
    forever begin
      foreach (be_in[i]) begin
        if (be_in[i].tag == tag) begin
          r = be_in[i];
          be_in.delete(i);
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  // PRP walk: host addresses of a transfer
  task automatic prp_walk(tnv_sqe_t s, int unsigned n, ref longint unsigned seg_a[$], ref int unsigned seg_n[$],
                          output bit err);
    int unsigned first = 4096 - s.dptr1[11:0];
    int unsigned rem;
    int unsigned pages;
    longint unsigned list;
    seg_a.delete();
    seg_n.delete();
    err = 0;
    if (first > n) first = n;
    seg_a.push_back(s.dptr1);
    seg_n.push_back(first);
    rem = n - first;
    pages = (rem + 4095) / 4096;
    if (pages == 1) begin
      seg_a.push_back(s.dptr2);
      seg_n.push_back(rem);
    end else if (pages > 1) begin
      list = s.dptr2;
      for (int unsigned i = 0; i < pages; i++) begin
        byte unsigned q[];
        bit [63:0] e;
        bit e1;
        if (list % 4096 == 4088 && pages - i > 1) begin
          host_read(list, 8, q, e1);
          if (e1) err = 1;
          for (int b = 0; b < 8; b++) e[8*b+:8] = q[b];
          list = e;
        end
        host_read(list, 8, q, e1);
        if (e1) err = 1;
        for (int b = 0; b < 8; b++) e[8*b+:8] = q[b];
        seg_a.push_back(e);
        seg_n.push_back(rem - 4096 * i < 4096 ? rem - 4096 * i : 4096);
        list += 8;
      end
    end
  endtask

  // Engine: one SQE at a time
  function automatic tnv_status_t st(bit [2:0] sct, bit [7:0] sc, bit dnr = 1);
    tnv_status_t s = '0;
    s.sct = sct;
    s.sc = sc;
    s.dnr = (sct == 0 && sc inside {0, 4, 6, 7, 8, 9}) ? 0 : dnr;
    return s;
  endfunction

  task automatic post(int sq, bit [15:0] cid, tnv_status_t status, bit [31:0] dw0);
    int cq = sq_cq[sq];
    byte unsigned e[] = new[16];
    bit [127:0] v;
    bit err;
    int unsigned slot;
    while ((cq_tail[cq] + 1) % cq_size[cq] == cq_head[cq]) @(posedge clk);
    v = {status, cq_phase[cq], cid, 16'(sq), 16'(sq_head[sq]), 32'h0, dw0};
    for (int i = 0; i < 16; i++) e[i] = v[8*i+:8];
    slot = cq_tail[cq];
    cq_tail[cq] = (cq_tail[cq] + 1) % cq_size[cq];
    if (cq_tail[cq] == 0) cq_phase[cq] = !cq_phase[cq];
    host_write(cq_base[cq] + 16 * slot, e, err);
    if (err) csts[1] = 1;
    if (cq_ien[cq] && msix_enable && !msix[cq_vec[cq]][3][0]) begin
      byte unsigned m[] = new[4];
      for (int i = 0; i < 4; i++) m[i] = msix[cq_vec[cq]][2][8*i+:8];
      host_write({msix[cq_vec[cq]][1], msix[cq_vec[cq]][0]}, m, err);
    end
  endtask

  int next_tag;

  bit last_granted;

  task automatic transfer(tnv_sqe_t s, int tag, bit to_host, output tnv_status_t xs, input bit compare = 0);
    tnv_be_rsp_t g;
    longint unsigned seg_a[$];
    int unsigned seg_n[$];
    byte unsigned data[];
    bit err, e1;
    be_wait(tag, g);
    xs = '0;
    last_granted = g.kind == BeGrant;
    if (g.kind == BeDone) begin
      be_in.push_front(g);
      return;
    end
    prp_walk(s, g.payload.grant.xfer_len, seg_a, seg_n, err);
    if (err) xs = st(0, ScDataXferError);
    else if (to_host || compare) begin
      byte unsigned h[];
      int unsigned pos = 0;
      buf_read(g.payload.grant.buf_addr, g.payload.grant.xfer_len, data, e1);
      if (e1) xs = st(0, ScInternalError);
      foreach (seg_a[i]) begin
        byte unsigned piece[] = new[seg_n[i]];
        if (compare) begin
          host_read(seg_a[i], seg_n[i], piece, err);
          if (err) xs = st(0, ScDataXferError);
          foreach (piece[k]) if (xs == 0 && piece[k] != data[pos + k]) xs = st(2, ScCompareFailure);
        end else if (xs == 0) begin
          foreach (piece[k]) piece[k] = data[pos + k];
          host_write(seg_a[i], piece, err);
          if (err) xs = st(0, ScDataXferError);
        end
        pos += seg_n[i];
      end
    end else begin
      int unsigned pos = 0;
      data = new[g.payload.grant.xfer_len];
      foreach (seg_a[i]) begin
        byte unsigned piece[];
        host_read(seg_a[i], seg_n[i], piece, err);
        if (err) xs = st(0, ScDataXferError);
        foreach (piece[k]) data[pos + k] = piece[k];
        pos += seg_n[i];
      end
      if (xs == 0) begin
        buf_write(g.payload.grant.buf_addr, data, e1);
        if (e1) xs = st(0, ScInternalError);
      end
    end
  endtask

  task automatic finish_tag(int tag, tnv_status_t xs, bit granted, output tnv_status_t status, output bit [31:0] dw0);
    tnv_be_rsp_t d;
    tnv_be_req_t m = '0;
    if (granted) begin
      m.kind = BeTransferDone;
      m.tag = tag;
      m.status = xs;
      be_send(m);
    end
    be_wait(tag, d);
    status = xs != 0 ? xs : d.payload.done.status;
    dw0 = d.payload.done.dw0;
  endtask

  function automatic tnv_status_t io_check(tnv_sqe_t s);
    longint unsigned bytes = 0;
    int ni = s.nsid - 1;
    if (!(s.opc inside {0, 1, 2, 5, 8, 9})) return st(0, ScInvalidOpcode);
    if (s.fuse == 3 || (s.fuse == 1 && s.opc != 5) || (s.fuse == 2 && s.opc != 1)) return st(0, ScInvalidField);
    if (!(s.opc == 0 && s.nsid == 32'hFFFF_FFFF) && (s.nsid == 0 || s.nsid > 8 || !ns_valid[ni])) return st(0, ScInvalidNamespace);
    if (s.opc inside {1, 2, 5}) bytes = longint'(s.cdw12[15:0] + 1) * ns_block[ni];
    if (s.opc == 9) bytes = (s.cdw10[7:0] + 1) * 16;
    if (s.psdt == 3 || bytes > 262144) return st(0, ScInvalidField);
    if (bytes != 0) begin
      int unsigned pages = (s.dptr1[11:0] + bytes + 4095) / 4096;
      if (s.dptr1[1:0] != 0 || (pages == 2 && s.dptr2[11:0] != 0) || (pages > 2 && s.dptr2[2:0] != 0))
        return st(0, ScInvalidPrpOffset);
    end
    if (s.opc inside {1, 2, 5, 8} && ({s.cdw11, s.cdw10} + s.cdw12[15:0] + 1 > ns_size[ni] ||
                                       {s.cdw11, s.cdw10} + s.cdw12[15:0] + 1 < {s.cdw11, s.cdw10}))
      return st(0, ScLbaOutOfRange);
    return '0;
  endfunction

  task automatic run_io(int sq, tnv_sqe_t s, int tag, bit linked, int link);
    tnv_be_req_t m = '0;
    tnv_status_t xs, status;
    bit [31:0] dw0;
    bit moves = s.opc inside {1, 2, 5, 9};
    m.kind = BeCommand;
    m.tag = tag;
    m.sqe = s;
    m.linked = linked;
    m.link_tag = link;
    if (s.opc inside {1, 2, 5}) m.xfer_len = (s.cdw12[15:0] + 1) * ns_block[s.nsid-1];
    if (s.opc == 9) m.xfer_len = (s.cdw10[7:0] + 1) * 16;
    be_send(m);
    xs = '0;
    last_granted = 0;
    if (moves) transfer(s, tag, s.opc == 2, xs, s.opc == 5);
    finish_tag(tag, xs, moves && last_granted, status, dw0);
    post(sq, s.cid, status, dw0);
  endtask

  task automatic run_fused(int sq, tnv_sqe_t c, tnv_sqe_t w);
    tnv_be_req_t m = '0;
    tnv_status_t cs, ws, s1, s2;
    bit [31:0] d1, d2;
    m.kind = BeCommand;
    m.linked = 1;
    m.tag = 1;
    m.link_tag = 2;
    m.sqe = c;
    m.xfer_len = (c.cdw12[15:0] + 1) * ns_block[c.nsid-1];
    be_send(m);
    m.tag = 2;
    m.link_tag = 1;
    m.sqe = w;
    m.xfer_len = (w.cdw12[15:0] + 1) * ns_block[w.nsid-1];
    be_send(m);
    transfer(c, 1, 0, cs, 1);
    transfer(w, 2, 0, ws, 0);
    if (cs != 0 && ws == 0) ws = st(0, ScAbortFailedFused);
    finish_tag(1, cs, 1, s1, d1);
    finish_tag(2, ws, 1, s2, d2);
    post(sq, c.cid, s1, d1);
    post(sq, w.cid, s2, d2);
  endtask

  task automatic run_admin(tnv_sqe_t s);
    int qid = s.cdw10[15:0];
    tnv_status_t status = '0;
    bit [31:0] dw0 = 0;
    if (s.fuse != 0) status = st(0, ScInvalidField);
    else case (s.opc)
      OpcCreateIoCq: begin
        if (qid == 0 || qid > 64 || cq_valid[qid]) status = st(1, ScInvalidQueueId);
        else if (s.cdw10[31:16] == 0) status = st(1, ScInvalidQueueSize);
        else if (!s.cdw11[0] || cc[23:20] != 4) status = st(0, ScInvalidField);
        else if (s.cdw11[1] && s.cdw11[31:16] > 64) status = st(1, ScInvalidInterruptVector);
        else if (s.dptr1[11:0] != 0) status = st(0, ScInvalidPrpOffset);
        else begin
          cq_valid[qid] = 1;
          cq_base[qid] = s.dptr1;
          cq_size[qid] = s.cdw10[31:16] + 1;
          cq_tail[qid] = 0;
          cq_head[qid] = 0;
          cq_phase[qid] = 1;
          cq_ien[qid] = s.cdw11[1];
          cq_vec[qid] = s.cdw11[31:16];
          cq_nsq[qid] = 0;
          io_created = 1;
        end
      end
      OpcCreateIoSq: begin
        int cq = s.cdw11[31:16];
        if (qid == 0 || qid > 64 || sq_valid[qid]) status = st(1, ScInvalidQueueId);
        else if (s.cdw10[31:16] == 0) status = st(1, ScInvalidQueueSize);
        else if (!s.cdw11[0] || cc[19:16] != 6) status = st(0, ScInvalidField);
        else if (cq == 0 || cq > 64 || !cq_valid[cq]) status = st(1, ScCompletionQueueInvalid);
        else if (s.dptr1[11:0] != 0) status = st(0, ScInvalidPrpOffset);
        else begin
          sq_valid[qid] = 1;
          sq_base[qid] = s.dptr1;
          sq_size[qid] = s.cdw10[31:16] + 1;
          sq_tail[qid] = 0;
          sq_head[qid] = 0;
          sq_cq[qid] = cq;
          cq_nsq[cq]++;
          io_created = 1;
        end
      end
      OpcDeleteIoSq: begin
        if (qid == 0 || qid > 64 || !sq_valid[qid]) status = st(1, ScInvalidQueueId);
        else begin
          sq_valid[qid] = 0;
          cq_nsq[sq_cq[qid]]--;
        end
      end
      OpcDeleteIoCq: begin
        if (qid == 0 || qid > 64 || !cq_valid[qid]) status = st(1, ScInvalidQueueId);
        else if (cq_nsq[qid] != 0) status = st(1, ScInvalidQueueDeletion);
        else cq_valid[qid] = 0;
      end
      OpcAbort: dw0 = 1;
      OpcAsyncEventReq: begin
        if (aer_cid.size() == 4) status = st(1, ScAerLimitExceeded);
        else begin
          aer_cid.push_back(s.cid);
          return;
        end
      end
      OpcSetFeatures, OpcGetFeatures: begin
        bit [7:0] fid = s.cdw10[7:0];
        bit set = s.opc == OpcSetFeatures;
        if (!(fid inside {1, 7, 8, 9, 11})) begin
          run_forward(s);
          return;
        end
        if (set && s.cdw10[31]) status = st(1, ScFeatureNotSaveable);
        else if (!set && s.cdw10[10:8] > 3) status = st(0, ScInvalidField);
        else if (!set && s.cdw10[10:8] == 3) dw0 = 4;
        else if (fid == 7) begin
          if (set && (s.cdw11[15:0] == 16'hFFFF || s.cdw11[31:16] == 16'hFFFF)) status = st(0, ScInvalidField);
          else if (set && io_created) status = st(0, ScCmdSeqError);
          else dw0 = 32'h003F_003F;
        end else if (set) begin
          if (fid == 1) feat_arb = s.cdw11;
          if (fid == 8) feat_coal = s.cdw11 & 16'hFFFF;
          if (fid == 11) feat_aec = s.cdw11;
        end else begin
          dw0 = fid == 1 ? feat_arb : (fid == 8 ? feat_coal : (fid == 11 ? feat_aec : 0));
          if (s.cdw10[10:8] != 0) dw0 = fid == 1 ? 7 : 0;
        end
      end
      default: begin
        run_forward(s);
        return;
      end
    endcase
    post(0, s.cid, status, dw0);
  endtask

  task automatic run_forward(tnv_sqe_t s);
    tnv_be_req_t m = '0;
    tnv_status_t xs, status;
    bit [31:0] dw0;
    tnv_be_rsp_t g;
    bit granted = 0;
    m.kind = BeAdmin;
    m.tag = 3;
    m.sqe = s;
    be_send(m);
    xs = '0;
    if (s.opc[1:0] != 0) begin
      be_wait(3, g);
      be_in.push_front(g);
      if (g.kind == BeGrant) begin
        granted = 1;
        transfer(s, 3, s.opc[1:0] == 2'b10, xs);
      end
    end
    finish_tag(3, xs, granted, status, dw0);
    post(0, s.cid, status, dw0);
  endtask

  task automatic fetch(int sq, int slot, output tnv_sqe_t s, output bit err);
    byte unsigned b[];
    for (int attempt = 0; attempt < 3; attempt++) begin
      host_read(sq_base[sq] + 64 * slot, 64, b, err);
      if (!err) break;
    end
    foreach (b[i]) s[8*i+:8] = b[i];
  endtask

  task automatic serve_events();
    while (aer_cid.size() != 0 && pending_event.size() != 0) begin
      tnv_be_req_t m = '0;
      bit [15:0] cid = aer_cid.pop_front();
      bit [31:0] dw0 = pending_event.pop_front();
      event_masked = 1;
      post(0, cid, '0, dw0);
      m.kind = BeEventAck;
      m.xfer_len = dw0;
      be_send(m);
    end
  endtask

  always @(negedge rst_n) begin
    disable engine;
    host_req_r <= '0;
    buf_req_r <= '0;
    be_req_valid <= 0;
  end

  initial begin
    host_req_r = '0;
    buf_req_r = '0;
    be_req_valid = 0;
    be_req = '0;
  end

  always begin : engine
    @(posedge clk);
    if (rst_n && csts[0]) begin
      serve_events();
      for (int q = 0; q < NQ; q++) begin
        int cq;
        tnv_sqe_t s;
        tnv_sqe_t w;
        bit err;
        int slot;
        if (!sq_valid[q] || sq_head[q] == sq_tail[q]) continue;
        cq = sq_cq[q];
        if ((cq_tail[cq] + 1) % cq_size[cq] == cq_head[cq]) continue;
        slot = sq_head[q];
        fetch(q, slot, s, err);
        sq_head[q] = (sq_head[q] + 1) % sq_size[q];
        if (err) begin
          post(q, 16'hFFFF, st(0, ScDataXferError), 0);
          continue;
        end
        if (q == 0) run_admin(s);
        else begin
          automatic tnv_status_t cs = io_check(s);
          if (cs == 0 && s.fuse == 1) begin
            if (sq_head[q] == sq_tail[q] || cq_size[cq] == 2) cs = st(0, ScAbortMissingFused);
            else begin
              fetch(q, sq_head[q], w, err);
              if (w.fuse != 2) cs = st(0, ScAbortMissingFused);
              else begin
                sq_head[q] = (sq_head[q] + 1) % sq_size[q];
                if (io_check(w) != 0) begin
                  post(q, s.cid, st(0, ScAbortFailedFused), 0);
                  post(q, w.cid, io_check(w), 0);
                end else run_fused(q, s, w);
                continue;
              end
            end
          end
          if (cs == 0 && s.fuse == 2) cs = st(0, ScAbortMissingFused);
          if (cs != 0) post(q, s.cid, cs, 0);
          else run_io(q, s, 0, 0, 0);
        end
      end
    end
  end

endmodule
