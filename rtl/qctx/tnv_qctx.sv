// SQ and CQ context RAMs behind one read-modify-write pipeline. An operation is
// picked round robin and reads the SQ RAM, then reads the CQ RAM at the SQ's CQ (or
// its own CQ), is computed, writes both words and reports. Every operation written
// after an operation's own RAM read is forwarded to it from the write stage or from
// the last-written registers. After reset both RAMs are swept to invalid words.
module tnv_qctx
  import tnv_pkg::*;
  import tnv_qctx_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned NumSrc = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [NumSrc-1:0] qop_valid,
    output logic [NumSrc-1:0] qop_ready,
    input tnv_qop_t qop[NumSrc],
    output logic qres_valid,
    output tnv_qres_t qres,
    output logic [Cfg.num_fn-1:0] qctx_fn_busy
);

  localparam int unsigned NumQ = Cfg.num_q;
  localparam int unsigned AddrW = (NumQ > 1) ? $clog2(NumQ) : 1;
  localparam int unsigned SrcW = (NumSrc > 1) ? $clog2(NumSrc) : 1;

  // Reset sweep
  logic sweep_busy;
  logic [AddrW-1:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
    end else if (sweep_busy) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == AddrW'(NumQ - 1)) sweep_busy <= 1'b0;
    end
  end

  // Stage 0: pick one request and read its SQ
  logic [NumSrc-1:0] grant;
  logic [SrcW-1:0] grant_idx;
  logic grant_valid;
  logic accept;
  tnv_qop_t pick;

  tnv_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(qop_valid & {NumSrc{!sweep_busy}}),
      .advance(1'b1),
      .grant(grant),
      .grant_idx(grant_idx),
      .grant_valid(grant_valid)
  );

  assign qop_ready = grant;
  assign accept = grant_valid;

  always_comb begin
    pick = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (grant[i]) pick = pick | qop[i];
    end
  end

  // Pipeline registers
  logic s1_valid;
  logic [SrcW-1:0] s1_src;
  tnv_qop_t s1_op;

  logic s2_valid;
  logic [SrcW-1:0] s2_src;
  tnv_qop_t s2_op;
  tnv_sq_ctx_t s2_sq;
  logic [QidW-1:0] s2_cq_num;
  logic [FetchW-1:0] s2_limit_cap;

  logic s3_valid;
  logic [SrcW-1:0] s3_src;
  tnv_qop_e s3_kind;
  logic [QidW-1:0] s3_sq_num;
  logic [QidW-1:0] s3_cq_num;
  logic s3_sq_write;
  logic s3_cq_write;
  tnv_sq_ctx_t s3_sq;
  tnv_cq_ctx_t s3_cq;
  tnv_qctx_res_t s3_res;
  logic [TagW-1:0] s3_tag;

  // Last words written
  logic lw_sq_valid;
  logic [QidW-1:0] lw_sq_num;
  tnv_sq_ctx_t lw_sq;
  logic lw_cq_valid;
  logic [QidW-1:0] lw_cq_num;
  tnv_cq_ctx_t lw_cq;

  // Context RAMs
  logic sq_re;
  logic [SqCtxW-1:0] sq_rdata;
  logic sq_we;
  logic [AddrW-1:0] sq_waddr;
  logic [SqCtxW-1:0] sq_wdata;
  logic cq_re;
  logic [QidW-1:0] cq_raddr;
  logic [CqCtxW-1:0] cq_rdata;
  logic cq_we;
  logic [AddrW-1:0] cq_waddr;
  logic [CqCtxW-1:0] cq_wdata;

  assign sq_re = accept;
  assign sq_we = sweep_busy || (s3_valid && s3_sq_write);
  assign sq_waddr = sweep_busy ? sweep_addr : s3_sq_num[AddrW-1:0];
  assign sq_wdata = sweep_busy ? '0 : s3_sq;
  assign cq_we = sweep_busy || (s3_valid && s3_cq_write);
  assign cq_waddr = sweep_busy ? sweep_addr : s3_cq_num[AddrW-1:0];
  assign cq_wdata = sweep_busy ? '0 : s3_cq;

  tnv_ram_1r1w #(
      .Depth(NumQ),
      .Width(SqCtxW)
  ) u_sq_ram (
      .clk(clk),
      .re(sq_re),
      .raddr(pick.sq[AddrW-1:0]),
      .rdata(sq_rdata),
      .we(sq_we),
      .waddr(sq_waddr),
      .wdata(sq_wdata)
  );

  tnv_ram_1r1w #(
      .Depth(NumQ),
      .Width(CqCtxW)
  ) u_cq_ram (
      .clk(clk),
      .re(cq_re),
      .raddr(cq_raddr[AddrW-1:0]),
      .rdata(cq_rdata),
      .we(cq_we),
      .waddr(cq_waddr),
      .wdata(cq_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_src <= grant_idx;
      s1_op  <= pick;
    end
  end

  // Stage 1: SQ word with the writes its read missed, then the CQ read
  tnv_sq_ctx_t s1_sq;
  logic s1_cq_from_sq;
  logic s2_creates_sq;

  always_comb begin
    s1_sq = tnv_sq_ctx_t'(sq_rdata);
    if (s3_valid && s3_sq_write && (s3_sq_num == s1_op.sq)) s1_sq = s3_sq;
    else if (lw_sq_valid && (lw_sq_num == s1_op.sq)) s1_sq = lw_sq;
  end

  assign s1_cq_from_sq = (s1_op.op == QopSqDoorbell) || (s1_op.op == QopFetch) ||
      (s1_op.op == QopConsume) || (s1_op.op == QopRewind) || (s1_op.op == QopPost) ||
      (s1_op.op == QopReserve) || (s1_op.op == QopUnreserve) || (s1_op.op == QopDeleteSq);

  // Only a CreateSq can change an SQ's CQ number, and the one now in stage 2 has not
  // been written yet, so its CQ number is taken straight from its request.
  tnv_sq_ctx_t s2_sq_fwd;
  tnv_cq_ctx_t s2_cq_fwd;
  logic s2_same_sq;
  logic s2_removes_sq;
  logic s1_sq_live;

  assign s2_same_sq = s2_valid && (s2_op.sq == s1_op.sq);
  assign s2_creates_sq = s2_same_sq && (s2_op.op == QopCreateSq) && !s2_sq_fwd.valid &&
      s2_cq_fwd.valid;

  // A CLEAR reads the CQ of a live SQ, so it must know whether stage 2 kills the SQ
  assign s2_removes_sq = s2_same_sq && ((s2_op.op == QopClear) ||
      ((s2_op.op == QopDeleteSq) && s2_sq_fwd.valid && (s2_sq_fwd.inflight == '0)));
  assign s1_sq_live = s2_creates_sq || (s1_sq.valid && !s2_removes_sq);

  always_comb begin
    if (s1_op.op == QopClear && s1_sq_live) cq_raddr = s2_creates_sq ? s2_op.cq : s1_sq.cq;
    else if (!s1_cq_from_sq) cq_raddr = s1_op.cq;
    else if (s2_creates_sq) cq_raddr = s2_op.cq;
    else cq_raddr = s1_sq.cq;
  end

  assign cq_re = s1_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // Queue numbers of the forwards in stage 2, compared here to keep them off the
  // compute stage. The operation now in stage 2 is the write stage then, and the
  // last CQ word then is the one the write stage holds now, if it writes one. The
  // write stage's word is forwarded even when it is not written, since it is then
  // the word that stage read, which nothing has changed since.
  logic s1_sq_after_s2;
  logic s1_cq_after_s2;
  logic s1_cq_after_last;
  logic s2_sq_from_s3;
  logic s2_cq_from_s3;
  logic s2_cq_from_last;

  // Each select drives a whole context word, so it is kept in several copies
  // that synthesis must not join, each driving a slice of the word
  localparam int unsigned SelCopies = 8;
  localparam int unsigned SelW = $clog2(SelCopies);
  (* keep *) logic [SelCopies-1:0] s2_sq_sel_s3;
  (* keep *) logic [SelCopies-1:0] s2_cq_sel_s3;
  (* keep *) logic [SelCopies-1:0] s2_cq_sel_last;

  assign s1_sq_after_s2 = s2_valid && (s2_op.sq == s1_op.sq);
  assign s1_cq_after_s2 = s2_valid && (s2_cq_num == cq_raddr);
  assign s1_cq_after_last = (s3_valid && s3_cq_write) ? (s3_cq_num == cq_raddr) :
      (lw_cq_valid && (lw_cq_num == cq_raddr));

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_src <= s1_src;
      s2_op <= s1_op;
      s2_sq <= s1_sq;
      s2_cq_num <= cq_raddr;
      s2_limit_cap <= fetch_cap(s1_op.limit);
      s2_sq_from_s3 <= s1_sq_after_s2;
      s2_cq_from_s3 <= s1_cq_after_s2;
      s2_cq_from_last <= s1_cq_after_last;
      s2_sq_sel_s3 <= {SelCopies{s1_sq_after_s2}};
      s2_cq_sel_s3 <= {SelCopies{s1_cq_after_s2}};
      s2_cq_sel_last <= {SelCopies{s1_cq_after_last}};
    end
  end

  // Stage 2: forward from the write stage, and for the CQ also from the last word.
  // The SQ word needs no last-word forward here because stage 1 already merged the
  // writes of the two cycles after its read.
  logic [SqCtxW-1:0] s2_sq_bits;
  logic [CqCtxW-1:0] s2_cq_bits;

  always_comb begin
    for (int unsigned b = 0; b < SqCtxW; b++) begin
      logic [SelW-1:0] copy;
      copy = SelW'(b * SelCopies / SqCtxW);
      s2_sq_bits[b] = s2_sq_sel_s3[copy] ? s3_sq[b] : s2_sq[b];
    end
    for (int unsigned b = 0; b < CqCtxW; b++) begin
      logic [SelW-1:0] copy;
      copy = SelW'(b * SelCopies / CqCtxW);
      if (s2_cq_sel_s3[copy]) s2_cq_bits[b] = s3_cq[b];
      else if (s2_cq_sel_last[copy]) s2_cq_bits[b] = lw_cq[b];
      else s2_cq_bits[b] = cq_rdata[b];
    end
  end

  assign s2_sq_fwd = tnv_sq_ctx_t'(s2_sq_bits);
  assign s2_cq_fwd = tnv_cq_ctx_t'(s2_cq_bits);

  tnv_sq_ctx_t s2_sq_next;
  tnv_cq_ctx_t s2_cq_next;
  logic s2_sq_write;
  logic s2_cq_write;
  tnv_qctx_res_t s2_res;

  tnv_qctx_exec u_exec (
      .op(s2_op),
      .cq_num(s2_cq_num),
      .limit_cap(s2_limit_cap),
      .sq(s2_sq_fwd),
      .cq(s2_cq_fwd),
      .sq_next(s2_sq_next),
      .cq_next(s2_cq_next),
      .sq_write(s2_sq_write),
      .cq_write(s2_cq_write),
      .res(s2_res)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_sq_write <= 1'b0;
      s3_cq_write <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_sq_write <= s2_valid && s2_sq_write;
      s3_cq_write <= s2_valid && s2_cq_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_src <= s2_src;
      s3_kind <= s2_op.op;
      s3_sq_num <= s2_op.sq;
      s3_cq_num <= s2_cq_num;
      s3_sq <= s2_sq_next;
      s3_cq <= s2_cq_next;
      s3_res <= s2_res;
      s3_tag <= s2_op.tag;
    end
  end

  // Stage 3: write both RAMs, keep the last words, form the entry address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_sq_valid <= 1'b0;
      lw_cq_valid <= 1'b0;
    end else begin
      if (s3_valid && s3_sq_write) lw_sq_valid <= 1'b1;
      if (s3_valid && s3_cq_write) lw_cq_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && s3_sq_write) begin
      lw_sq_num <= s3_sq_num;
      lw_sq <= s3_sq;
    end
    if (s3_valid && s3_cq_write) begin
      lw_cq_num <= s3_cq_num;
      lw_cq <= s3_cq;
    end
  end

  logic [HaddrW-1:0] s3_addr;
  tnv_qres_t s3_qres;

  always_comb begin
    s3_addr = '0;
    if (s3_res.addr_en) begin
      s3_addr = {s3_res.addr_base, PageW'(0)};
      if (s3_res.addr_sqe) s3_addr = s3_addr + (HaddrW'(s3_res.slot) << SqeShift);
      else s3_addr = s3_addr + (HaddrW'(s3_res.slot) << CqeShift);
    end
  end

  always_comb begin
    s3_qres = '0;
    s3_qres.src = tnv_qsrc_e'($bits(tnv_qsrc_e)'(s3_src));
    s3_qres.op = s3_kind;
    s3_qres.err = s3_res.err;
    s3_qres.sq = s3_res.sq;
    s3_qres.cq = s3_res.cq;
    s3_qres.fn = s3_res.fn;
    s3_qres.count = s3_res.count;
    s3_qres.slot = s3_res.slot;
    s3_qres.addr = s3_addr;
    s3_qres.wrap_split = s3_res.wrap_split;
    s3_qres.phase = s3_res.phase;
    s3_qres.sqhd = s3_res.sqhd;
    s3_qres.vec = s3_res.vec;
    s3_qres.ien = s3_res.ien;
    s3_qres.prio = s3_res.prio;
    s3_qres.sq_avail = QcntW'(s3_res.sq_avail);
    s3_qres.cq_credit = QcntW'(s3_res.cq_credit);
    s3_qres.tag = s3_tag;
  end

  // Stage 4: report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qres_valid <= 1'b0;
    end else begin
      qres_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) qres <= s3_qres;
  end

  // Busy level of each function: an operation from the cycle after it is
  // taken until its result is shown. The result names the queue's function,
  // so the operation's own is carried alongside.
  localparam int unsigned Stages = 4;
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;

  logic [FnW-1:0] stage_fn[Stages];
  logic [Stages-1:0] stage_valid;

  assign stage_valid = {qres_valid, s3_valid, s2_valid, s1_valid};

  always_ff @(posedge clk) begin
    if (accept) stage_fn[0] <= pick.fn;
    for (int unsigned k = 1; k < Stages; k++) stage_fn[k] <= stage_fn[k-1];
  end

  always_comb begin
    qctx_fn_busy = '0;
    for (int unsigned k = 0; k < Stages; k++) begin
      if (stage_valid[k] && 32'(stage_fn[k]) < Cfg.num_fn) begin
        qctx_fn_busy[FnIdxW'(stage_fn[k])] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Handshake
  // A request waiting for ready must hold; the copy is explicit because a wide
  // $stable was seen to misfire in one simulator.
  for (genvar i = 0; i < NumSrc; i++) begin : g_src_check
    tnv_qop_t request;
    tnv_qop_t held_request;
    logic held;

    assign request = qop[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) held <= 1'b0;
      else held <= qop_valid[i] && !qop_ready[i];
    end

    always_ff @(posedge clk) begin
      held_request <= request;
    end

    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held |-> qop_valid[i] && request == held_request);
  end

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(qop_ready));
  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (qop_ready & ~qop_valid) == '0);
  a_result_per_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##4 qres_valid);
  a_result_needs_accept :
  assert property (@(posedge clk) disable iff (!rst_n) qres_valid |-> $past(accept, 4));
  a_no_accept_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !accept);

  // Request ranges
  a_queue_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (pick.op == QopCqDoorbell || pick.op == QopCreateCq ||
                  pick.op == QopDeleteCq || 32'(pick.sq) < NumQ));
  a_own_cq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (pick.op == QopCqDoorbell || pick.op == QopCreateCq ||
                 pick.op == QopDeleteCq || pick.op == QopCreateSq ||
                 pick.op == QopClear) |-> 32'(pick.cq) < NumQ);
  a_queue_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (pick.op == QopCreateSq || pick.op == QopCreateCq) |-> pick.qsize_m1 != '0);
  a_page_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && (pick.op == QopCreateSq || pick.op == QopCreateCq) |->
      pick.base[PageW-1:0] == '0);
  a_fetch_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && pick.op == QopFetch |-> pick.limit != '0);

  // Context invariants at the write
  a_credit_in_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_cq_write && s3_cq.valid |->
      s3_cq.credit + ring_diff(
      s3_cq.tail, s3_cq.head, s3_cq.size_m1
  ) <= s3_cq.size_m1);
  a_avail_in_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |-> s3_sq.avail <= s3_sq.size_m1);
  a_avail_matches_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |->
      s3_sq.avail == ring_diff(
      s3_sq.tail, s3_sq.fetch_head, s3_sq.size_m1
  ));
  // The count in flight is the slots fetched and not consumed plus the
  // commands whose entries are not yet written
  a_inflight_covers_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |->
      32'(s3_sq.inflight) >= 32'(ring_diff(
      s3_sq.fetch_head, s3_sq.cons_head, s3_sq.size_m1
  )));
  a_inflight_within_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |->
      32'(s3_sq.inflight) - 32'(ring_diff(
      s3_sq.fetch_head, s3_sq.cons_head, s3_sq.size_m1
  )) <= Cfg.num_tags);
  a_fetched_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |->
      32'(ring_diff(
      s3_sq.tail, s3_sq.cons_head, s3_sq.size_m1
  )) == 32'(ring_diff(
      s3_sq.tail, s3_sq.fetch_head, s3_sq.size_m1
  )) + 32'(ring_diff(
      s3_sq.fetch_head, s3_sq.cons_head, s3_sq.size_m1
  )));
  a_fetch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_kind == QopFetch |-> s3_res.count <= QcntW'(FetchMax));

  // Operations that a correct requester never sends
  a_post_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopPost && s2_sq_fwd.valid && s2_cq_fwd.valid |->
      s2_sq_fwd.inflight != '0 &&
      32'(s2_cq_fwd.credit) + 32'(ring_diff(
      s2_cq_fwd.tail, s2_cq_fwd.head, s2_cq_fwd.size_m1
  )) < 32'(s2_cq_fwd.size_m1));
  a_inflight_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopFetch && s2_res.err == QerrNone |->
      32'(s2_sq_fwd.inflight) + 2 * 32'(s2_res.count) < 2 ** FlightW);
  a_inflight_consume_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopConsume && s2_sq_fwd.valid |->
      32'(s2_op.value) <= 32'(s2_sq_fwd.inflight));
  a_inflight_rewind_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopRewind && s2_res.err == QerrNone |->
      32'(s2_sq_fwd.inflight) >= 2);
  a_post_before_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopPost && s2_sq_fwd.valid && s2_cq_fwd.valid |->
      32'(s2_sq_fwd.inflight) > 32'(ring_diff(
      s2_sq_fwd.fetch_head, s2_sq_fwd.cons_head, s2_sq_fwd.size_m1
  )));
  a_delete_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopDeleteSq && s2_res.err == QerrNone |->
      s2_sq_fwd.inflight == '0);
  a_consume_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopConsume && s2_sq_fwd.valid |->
      s2_op.value <= ring_diff(
      s2_sq_fwd.fetch_head, s2_sq_fwd.cons_head, s2_sq_fwd.size_m1
  ));
  a_rewind_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopRewind && s2_sq_fwd.valid && s2_cq_fwd.valid &&
      s2_res.err == QerrNone |->
      s2_sq_fwd.fetch_head != s2_sq_fwd.cons_head && s2_sq_fwd.inflight != '0 &&
      s2_cq_fwd.credit < s2_cq_fwd.size_m1);
  a_sq_forward_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_sq_from_s3 == (s3_valid && s3_sq_num == s2_op.sq));
  a_cq_forward_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_cq_from_s3 == (s3_valid && s3_cq_num == s2_cq_num));
  a_last_forward_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_cq_from_last == (lw_cq_valid && lw_cq_num == s2_cq_num));
  a_unwritten_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_cq_from_s3 && !s3_cq_write && s3_cq.valid |->
      s3_cq == (s2_cq_from_last ? lw_cq : tnv_cq_ctx_t'(cq_rdata)));
  a_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_sq_sel_s3 == {SelCopies{s2_sq_from_s3}} &&
      s2_cq_sel_s3 == {SelCopies{s2_cq_from_s3}} && s2_cq_sel_last == {SelCopies{s2_cq_from_last}});
  a_detach_attached :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.op == QopDeleteSq && s2_cq_write |-> s2_cq_fwd.attached != '0);
`endif

endmodule
