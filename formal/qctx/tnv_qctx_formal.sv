// Formal harness of tnv_qctx: a few small queues, five free requesters
module tnv_qctx_formal
  import tnv_pkg::*;
  import tnv_qctx_pkg::*;
  import tnv_qctx_ref_pkg::*;
#(
    parameter int unsigned NumQ = 3,
    parameter int unsigned SizeMin = 4,
    parameter int unsigned SizeMax = 4,
    parameter int unsigned NumSrc = 5,
    // Queue base bits that may be set; fewer keep the address adders small
    parameter int unsigned BaseW = HaddrW
) (
    input logic clk,
    input logic rst_n,
    input logic [NumSrc-1:0] req_valid,
    input tnv_qop_t [NumSrc-1:0] req
);

  localparam int unsigned Depth = 4;
  localparam int unsigned AddrW = $clog2(NumQ);
  // Copies of each forward select in tnv_qctx
  localparam int unsigned SelCopies = 8;
  localparam logic [QptrW-1:0] SizeM1Min = QptrW'(SizeMin - 1);
  localparam logic [QptrW-1:0] SizeM1Max = QptrW'(SizeMax - 1);

  localparam tnv_cfg_t Cfg = '{
      num_fn: 1,
      num_q: NumQ,
      num_tags: 256,
      num_vec: 65,
      num_ns: 8,
      num_walks: 16,
      fn_walks: 16,
      chase_walks: 4,
      num_rid: 128,
      rob_beats: 1024,
      fetch_max: 8,
      fetch_reads: 32,
      max_segs: 64,
      max_burst: 128,
      mdts_bytes: 262144,
      has_pi: 1'b0,
      has_fn: 1'b0
  };

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Block under proof
  logic [NumSrc-1:0] qop_ready;
  tnv_qop_t qop[NumSrc];
  logic qres_valid;
  tnv_qres_t qres;

  for (genvar i = 0; i < NumSrc; i++) begin : g_req
    assign qop[i] = req[i];
  end

  tnv_qctx #(
      .Cfg(Cfg),
      .NumSrc(NumSrc)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .qop_valid(req_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres)
  );

  // Accepted operations in acceptance order, four cycles to their result
  logic accept;
  logic [2:0] accept_src;
  tnv_qop_t accept_op;
  logic pend_valid[Depth];
  logic [2:0] pend_src[Depth];
  tnv_qop_t pend_op[Depth];

  always_comb begin
    accept = 1'b0;
    accept_src = '0;
    accept_op = req[0];
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (req_valid[i] && qop_ready[i]) begin
        accept = 1'b1;
        accept_src = 3'(i);
        accept_op = req[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < Depth; d++) pend_valid[d] <= 1'b0;
    end else begin
      pend_valid[0] <= accept;
      for (int unsigned d = 1; d < Depth; d++) pend_valid[d] <= pend_valid[d-1];
    end
  end

  always_ff @(posedge clk) begin
    pend_src[0] <= accept_src;
    pend_op[0]  <= accept_op;
    for (int unsigned d = 1; d < Depth; d++) begin
      pend_src[d] <= pend_src[d-1];
      pend_op[d]  <= pend_op[d-1];
    end
  end

  // Reference model. It takes the operation in the write stage, with the error
  // that stage holds, and its expectations are registered to meet the result a
  // cycle later. The model's state is then the state the RAMs hold, and one
  // model step serves both the result check and the induction.
  typedef struct packed {
    logic ok;
    tnv_qerr_e err;
    logic err_open;
    logic check_count;
    logic [QcntW-1:0] count;
    logic check_slot;
    logic [QptrW-1:0] slot;
    logic [HaddrW-1:0] addr;
    logic wrap_split;
    logic check_phase;
    logic phase;
    logic post_room;
    logic check_sqhd;
    logic [QptrW-1:0] sqhd;
    logic check_avail;
    logic [QcntW-1:0] avail;
    logic check_credit;
    logic [QcntW-1:0] credit;
  } expect_t;

  expect_t expect_now;
  expect_t expect_due;

  tnv_qctx_ref #(
      .NumQ(NumQ)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(pend_valid[2]),
      .op(pend_op[2]),
      .seen_err(dut.s3_res.err),
      .expect_ok(expect_now.ok),
      .expect_err(expect_now.err),
      .err_open(expect_now.err_open),
      .expect_count(expect_now.count),
      .expect_slot(expect_now.slot),
      .expect_addr(expect_now.addr),
      .expect_wrap_split(expect_now.wrap_split),
      .expect_phase(expect_now.phase),
      .expect_sqhd(expect_now.sqhd),
      .check_count(expect_now.check_count),
      .check_slot(expect_now.check_slot),
      .check_phase(expect_now.check_phase),
      .check_sqhd(expect_now.check_sqhd),
      .check_avail(expect_now.check_avail),
      .expect_avail(expect_now.avail),
      .check_credit(expect_now.check_credit),
      .expect_credit(expect_now.credit),
      .post_room(expect_now.post_room)
  );

  always_ff @(posedge clk) expect_due <= expect_now;

  function automatic logic [QcntW-1:0] used(input logic [QptrW-1:0] to, input logic [QptrW-1:0] from,
                                            input logic [QptrW-1:0] size_m1);
    if (to >= from) return QcntW'(to) - QcntW'(from);
    return QcntW'(to) + QcntW'(size_m1) + 1'b1 - QcntW'(from);
  endfunction

  // Requester rules of the unit interface. POST, REWIND and CONSUME go to a live
  // SQ and spend what earlier results gave, counting those still in the pipeline.
  // Operations that create, delete or clear a queue go one at a time, as the admin
  // executor and the reset sequences issue them, and share the pipeline with no
  // POST, REWIND or CONSUME. An SQ is cleared together with its own CQ or after it.
  logic [QcntW-1:0] pend_consumed[NumQ];
  logic [QcntW-1:0] pend_rewinds[NumQ];
  logic [QcntW-1:0] pend_posts[NumQ];
  logic [QcntW-1:0] pend_cq_uses[NumQ];
  logic [QcntW-1:0] pend_unreserves[NumQ];
  logic pend_struct;
  logic pend_use;

  function automatic logic is_struct(input tnv_qop_e kind);
    return kind == QopCreateSq || kind == QopCreateCq || kind == QopDeleteSq ||
        kind == QopDeleteCq || kind == QopClear;
  endfunction

  function automatic logic is_use(input tnv_qop_e kind);
    return kind == QopPost || kind == QopRewind || kind == QopConsume || kind == QopUnreserve;
  endfunction

  always_comb begin
    pend_struct = 1'b0;
    pend_use = 1'b0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      pend_consumed[q] = '0;
      pend_rewinds[q] = '0;
      pend_posts[q] = '0;
      pend_cq_uses[q] = '0;
      pend_unreserves[q] = '0;
    end
    for (int unsigned d = 0; d < Depth; d++) begin
      if (pend_valid[d]) begin
        if (is_struct(pend_op[d].op)) pend_struct = 1'b1;
        if (is_use(pend_op[d].op)) pend_use = 1'b1;
      end
    end
    for (int unsigned d = 0; d < Depth - 1; d++) begin
      if (pend_valid[d]) begin
        for (int unsigned q = 0; q < NumQ; q++) begin
          if (32'(pend_op[d].sq) == q) begin
            if (pend_op[d].op == QopConsume) pend_consumed[q] += QcntW'(pend_op[d].value);
            if (pend_op[d].op == QopRewind) pend_rewinds[q] += 1'b1;
            if (pend_op[d].op == QopPost) pend_posts[q] += 1'b1;
          end
          if ((pend_op[d].op == QopPost || pend_op[d].op == QopRewind ||
               pend_op[d].op == QopUnreserve) &&
              32'(u_ref.sq_state[pend_op[d].sq].cq) == q) begin
            pend_cq_uses[q] += 1'b1;
          end
          if (pend_op[d].op == QopUnreserve && 32'(u_ref.sq_state[pend_op[d].sq].cq) == q) begin
            pend_unreserves[q] += 1'b1;
          end
        end
      end
    end
  end

  // A CQ is created again only once no SQ points at it
  logic [NumQ-1:0] cq_referenced;
  logic [QcntW-1:0] cq_inflight[NumQ];
  logic [AttachW-1:0] cq_users[NumQ];

  always_comb begin
    for (int unsigned c = 0; c < NumQ; c++) begin
      cq_referenced[c] = 1'b0;
      cq_inflight[c] = '0;
      cq_users[c] = '0;
      for (int unsigned q = 0; q < NumQ; q++) begin
        if (u_ref.sq_state[q].valid && 32'(u_ref.sq_state[q].cq) == c) begin
          cq_referenced[c] = 1'b1;
          cq_inflight[c] += QcntW'(u_ref.sq_state[q].inflight);
          cq_users[c] += 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NumSrc; i++) begin : g_rules
    tnv_qop_t r;
    logic [QidW-1:0] r_cq;
    logic [QcntW-1:0] fetched;
    logic [QcntW-1:0] inflight;
    logic [QcntW-1:0] reserved;
    logic fetched_left;
    logic inflight_left;
    logic reserved_left;
    logic cq_spare_left;

    assign r = req[i];
    assign r_cq = u_ref.sq_state[r.sq].cq;
    assign fetched = used(u_ref.sq_state[r.sq].fetch_head, u_ref.sq_state[r.sq].cons_head,
                          u_ref.sq_state[r.sq].size_m1);
    assign inflight = QcntW'(u_ref.sq_state[r.sq].inflight);
    assign reserved = u_ref.cq_state[r_cq].reserved;
    assign fetched_left = fetched > pend_consumed[r.sq] + pend_rewinds[r.sq];
    assign inflight_left = inflight > pend_posts[r.sq] + pend_rewinds[r.sq];
    assign reserved_left = reserved > pend_cq_uses[r_cq];
    // UNRESERVE gives back only a reservation that no command in flight holds
    assign cq_spare_left = reserved > pend_cq_uses[r_cq] + cq_inflight[r_cq];

    always_comb begin
      if (req_valid[i]) begin
        assume (32'(r.sq) < NumQ && 32'(r.cq) < NumQ);
        assume (32'(r.fn) < 2);
        assume (r.op <= QopUnreserve);
        if (r.op == QopCreateSq || r.op == QopCreateCq) begin
          assume (r.qsize_m1 >= SizeM1Min && r.qsize_m1 <= SizeM1Max);
          assume (r.base[PageW-1:0] == '0);
          if (BaseW < HaddrW) assume ((r.base >> BaseW) == '0);
        end
        if (r.op == QopFetch) assume (r.limit != '0);
        if (r.op == QopCreateCq) assume (!cq_referenced[r.cq]);
        if (is_struct(r.op)) assume (!pend_use && !pend_struct);
        if (is_use(r.op)) assume (!pend_struct && u_ref.sq_state[r.sq].valid);
        if (r.op == QopConsume) begin
          assume (QcntW'(r.value) + pend_consumed[r.sq] + pend_rewinds[r.sq] <= fetched);
        end
        if (r.op == QopRewind) begin
          assume (r.value <= u_ref.sq_state[r.sq].size_m1);
          assume (fetched_left && inflight_left && reserved_left);
        end
        if (r.op == QopPost) assume (inflight_left && reserved_left);
        if (r.op == QopUnreserve) assume (reserved_left && cq_spare_left);
      end
    end
  end

  // Results: one per accepted operation, in order, as the model says
  tnv_qop_t rop;

  assign rop = pend_op[Depth-1];

  always_comb begin
    if (rst_n) begin
      a_result_per_accept : assert (qres_valid == pend_valid[Depth-1]);
      a_one_accept : assert ((qop_ready & (qop_ready - 1'b1)) == '0);
      a_ready_has_valid : assert ((qop_ready & ~req_valid) == '0);
      if (qres_valid) begin
        a_result_src : assert (qres.src == tnv_qsrc_e'(pend_src[Depth-1]));
        a_result_op : assert (qres.op == rop.op);
        a_result_tag : assert (qres.tag == rop.tag);
        a_result_allowed : assert (expect_due.ok);
        a_result_err : assert (qres.err == expect_due.err);
        if (expect_due.check_count) a_result_count : assert (qres.count == expect_due.count);
        if (expect_due.check_slot) begin
          a_result_slot : assert (qres.slot == expect_due.slot);
          a_result_addr : assert (qres.addr == expect_due.addr);
        end
        if (expect_due.check_slot && rop.op == QopFetch) begin
          a_result_split : assert (qres.wrap_split == expect_due.wrap_split);
        end
        if (expect_due.check_phase) begin
          a_result_phase : assert (qres.phase == expect_due.phase);
          a_post_room : assert (expect_due.post_room);
        end
        if (expect_due.check_sqhd) a_result_sqhd : assert (qres.sqhd == expect_due.sqhd);
        if (expect_due.check_avail) a_result_avail : assert (qres.sq_avail == expect_due.avail);
        if (expect_due.check_credit) begin
          a_result_credit : assert (qres.cq_credit == expect_due.credit);
        end
      end
    end
  end

  // The result the write stage will report
  always_comb begin
    if (rst_n && dut.s3_valid) begin
      s_s3_allowed : assert (expect_now.ok);
      s_s3_err : assert (dut.s3_qres.err == expect_now.err);
      if (expect_now.check_count) s_s3_count : assert (dut.s3_qres.count == expect_now.count);
      if (expect_now.check_slot) begin
        s_s3_slot : assert (dut.s3_qres.slot == expect_now.slot &&
                            dut.s3_qres.addr == expect_now.addr);
      end
      if (expect_now.check_slot && pend_op[2].op == QopFetch) begin
        s_s3_split : assert (dut.s3_qres.wrap_split == expect_now.wrap_split);
      end
      if (expect_now.check_phase) begin
        s_s3_phase : assert (dut.s3_qres.phase == expect_now.phase && expect_now.post_room);
      end
      if (expect_now.check_sqhd) s_s3_sqhd : assert (dut.s3_qres.sqhd == expect_now.sqhd);
      if (expect_now.check_avail) s_s3_avail : assert (dut.s3_qres.sq_avail == expect_now.avail);
      if (expect_now.check_credit) begin
        s_s3_credit : assert (dut.s3_qres.cq_credit == expect_now.credit);
      end
    end
  end

  // Rejected doorbells write nothing
  always_comb begin
    if (rst_n && dut.s3_valid &&
        (dut.s3_kind == QopSqDoorbell || dut.s3_kind == QopCqDoorbell) &&
        dut.s3_res.err != QerrNone) begin
      a_rejected_doorbell : assert (!dut.s3_sq_write && !dut.s3_cq_write);
    end
  end

  // Context words: pointers below the size, counts as the pointers say
  tnv_sq_ctx_t ram_sq[NumQ];
  tnv_cq_ctx_t ram_cq[NumQ];

  for (genvar q = 0; q < NumQ; q++) begin : g_ctx
    assign ram_sq[q] = tnv_sq_ctx_t'(dut.u_sq_ram.mem[q]);
    assign ram_cq[q] = tnv_cq_ctx_t'(dut.u_cq_ram.mem[q]);

    always_comb begin
      if (rst_n && !dut.sweep_busy) begin
        if (ram_sq[q].valid) begin
          a_sq_tail_range : assert (ram_sq[q].tail <= ram_sq[q].size_m1);
          a_sq_fetch_range : assert (ram_sq[q].fetch_head <= ram_sq[q].size_m1);
          a_sq_cons_range : assert (ram_sq[q].cons_head <= ram_sq[q].size_m1);
          a_sq_avail_range : assert (ram_sq[q].avail <= ram_sq[q].size_m1);
          a_sq_avail_ring : assert (QcntW'(ram_sq[q].avail) ==
                                    used(ram_sq[q].tail, ram_sq[q].fetch_head, ram_sq[q].size_m1));
          a_sq_heads_order : assert (used(ram_sq[q].tail, ram_sq[q].cons_head, ram_sq[q].size_m1) ==
                                     used(ram_sq[q].tail, ram_sq[q].fetch_head, ram_sq[q].size_m1) +
                                     used(ram_sq[q].fetch_head, ram_sq[q].cons_head,
                                          ram_sq[q].size_m1));
        end
        if (ram_cq[q].valid) begin
          a_cq_tail_range : assert (ram_cq[q].tail <= ram_cq[q].size_m1);
          a_cq_head_range : assert (ram_cq[q].head <= ram_cq[q].size_m1);
          a_cq_credit_range : assert (QcntW'(ram_cq[q].credit) +
                                      used(ram_cq[q].tail, ram_cq[q].head, ram_cq[q].size_m1) <=
                                      QcntW'(ram_cq[q].size_m1));
          a_cq_credit_ring : assert (QcntW'(ram_cq[q].credit) ==
                                     QcntW'(ram_cq[q].size_m1) -
                                     used(ram_cq[q].tail, ram_cq[q].head, ram_cq[q].size_m1) -
                                     u_ref.cq_state[q].reserved);
        end
      end
    end
  end

  // Induction strengthening: the words in RAM are the model's state, and the
  // pipeline holds the accepted operations
  for (genvar q = 0; q < NumQ; q++) begin : g_match
    always_comb begin
      if (rst_n && !dut.sweep_busy) begin
        s_sq_valid : assert (ram_sq[q].valid == u_ref.sq_state[q].valid);
        if (ram_sq[q].valid) begin
          s_sq_deleting : assert (ram_sq[q].deleting == u_ref.sq_state[q].deleting);
          s_sq_fn : assert (ram_sq[q].fn == u_ref.sq_state[q].fn);
          s_sq_base : assert (ram_sq[q].base == u_ref.sq_state[q].base[HaddrW-1:PageW]);
          s_sq_size : assert (ram_sq[q].size_m1 == u_ref.sq_state[q].size_m1);
          s_sq_tail : assert (ram_sq[q].tail == u_ref.sq_state[q].tail);
          s_sq_fetch : assert (ram_sq[q].fetch_head == u_ref.sq_state[q].fetch_head);
          s_sq_cons : assert (ram_sq[q].cons_head == u_ref.sq_state[q].cons_head);
          s_sq_cq : assert (ram_sq[q].cq == u_ref.sq_state[q].cq);
          s_sq_prio : assert (ram_sq[q].prio == u_ref.sq_state[q].prio);
          s_sq_inflight : assert (QcntW'(ram_sq[q].inflight) == flight(u_ref.sq_state[q]));
          s_sq_model_size : assert (u_ref.sq_state[q].size_m1 >= SizeM1Min &&
                                    u_ref.sq_state[q].size_m1 <= SizeM1Max);
          s_sq_model_cq : assert (32'(u_ref.sq_state[q].cq) < NumQ);
          s_sq_model_base : assert (u_ref.sq_state[q].base[PageW-1:0] == '0 &&
                                    (BaseW >= HaddrW || (u_ref.sq_state[q].base >> BaseW) == '0));
        end
        s_cq_valid : assert (ram_cq[q].valid == u_ref.cq_state[q].valid);
        if (ram_cq[q].valid) begin
          s_cq_fn : assert (ram_cq[q].fn == u_ref.cq_state[q].fn);
          s_cq_base : assert (ram_cq[q].base == u_ref.cq_state[q].base[HaddrW-1:PageW]);
          s_cq_size : assert (ram_cq[q].size_m1 == u_ref.cq_state[q].size_m1);
          s_cq_tail : assert (ram_cq[q].tail == u_ref.cq_state[q].tail);
          s_cq_head : assert (ram_cq[q].head == u_ref.cq_state[q].head);
          s_cq_phase : assert (ram_cq[q].phase == u_ref.cq_state[q].phase);
          s_cq_vec : assert (ram_cq[q].vec == u_ref.cq_state[q].vec);
          s_cq_ien : assert (ram_cq[q].ien == u_ref.cq_state[q].ien);
          s_cq_attached : assert (ram_cq[q].attached == u_ref.cq_state[q].attached);
          s_cq_model_size : assert (u_ref.cq_state[q].size_m1 >= SizeM1Min &&
                                    u_ref.cq_state[q].size_m1 <= SizeM1Max);
          s_cq_model_base : assert (u_ref.cq_state[q].base[PageW-1:0] == '0 &&
                                    (BaseW >= HaddrW || (u_ref.cq_state[q].base >> BaseW) == '0));
        end
      end
      if (rst_n && dut.sweep_busy) begin
        s_sweep_sq : assert (!u_ref.sq_state[q].valid);
        s_sweep_cq : assert (!u_ref.cq_state[q].valid);
        if (32'(q) < 32'(dut.sweep_addr)) begin
          s_sweep_sq_done : assert (!ram_sq[q].valid);
          s_sweep_cq_done : assert (!ram_cq[q].valid);
        end
      end
    end
  end

  // The requester rules hold for the operations already in the pipeline
  for (genvar q = 0; q < NumQ; q++) begin : g_budget
    always_comb begin
      if (rst_n && !u_ref.sq_state[q].valid) begin
        s_budget_idle : assert (pend_consumed[q] == '0 && pend_rewinds[q] == '0 &&
                                pend_posts[q] == '0);
      end
      if (rst_n && u_ref.sq_state[q].valid) begin
        s_budget_fetched : assert (pend_consumed[q] + pend_rewinds[q] <=
                                   used(u_ref.sq_state[q].fetch_head, u_ref.sq_state[q].cons_head,
                                        u_ref.sq_state[q].size_m1));
        s_budget_inflight : assert (pend_posts[q] + pend_rewinds[q] <=
                                    QcntW'(u_ref.sq_state[q].inflight));
      end
      if (rst_n) begin
        s_budget_reserved : assert (pend_cq_uses[q] <= u_ref.cq_state[q].reserved);
        if (u_ref.cq_state[q].valid) begin
          s_inflight_reserved : assert (cq_inflight[q] + pend_unreserves[q] <=
                                        u_ref.cq_state[q].reserved);
          s_attached_users : assert (u_ref.cq_state[q].attached == cq_users[q]);
        end
      end
    end
  end

  // Operations already in the pipeline keep the requester rules they were
  // accepted under, so that a short induction need not replay their acceptance
  function automatic logic op_in_range(input tnv_qop_t r);
    logic ok;
    ok = 32'(r.sq) < NumQ && 32'(r.cq) < NumQ && 32'(r.fn) < 2 && r.op <= QopUnreserve;
    if (r.op == QopCreateSq || r.op == QopCreateCq) begin
      ok = ok && r.qsize_m1 >= SizeM1Min && r.qsize_m1 <= SizeM1Max &&
          r.base[PageW-1:0] == '0 && (BaseW >= HaddrW || (r.base >> BaseW) == '0);
    end
    if (r.op == QopFetch) ok = ok && r.limit != '0;
    if (r.op == QopConsume) ok = ok && r.value <= SizeM1Max;
    return ok;
  endfunction

  logic [2:0] pend_structs;

  always_comb begin
    pend_structs = '0;
    for (int unsigned d = 0; d < Depth; d++) begin
      if (pend_valid[d] && is_struct(pend_op[d].op)) pend_structs += 1'b1;
    end
  end

  for (genvar d = 0; d < Depth; d++) begin : g_pend_rules
    tnv_qop_t p;

    assign p = pend_op[d];

    always_comb begin
      if (rst_n && pend_valid[d]) s_pend_range : assert (op_in_range(p));
      if (rst_n && pend_valid[d] && d < Depth - 1) begin
        if (is_use(p.op)) s_pend_use_live : assert (u_ref.sq_state[p.sq].valid);
        if (p.op == QopRewind) begin
          s_pend_rewind_range : assert (p.value <= u_ref.sq_state[p.sq].size_m1);
        end
        if (p.op == QopCreateCq) s_pend_cq_free : assert (!cq_referenced[p.cq]);
      end
    end
  end

  always_comb begin
    if (rst_n) s_pend_one_struct : assert (pend_structs <= 3'd1);
  end

  // Induction strengthening one operation ahead. The words in the pipeline are
  // checked against the model's state after the operation in the write stage,
  // so that the induction need not go back to the RAM read of every operation
  // in flight.
  function automatic logic sq_matches(input tnv_sq_ctx_t w, input tnv_ref_sq_t m);
    if (w.valid != m.valid) return 1'b0;
    if (!w.valid) return 1'b1;
    return w.deleting == m.deleting && w.fn == m.fn && w.base == m.base[HaddrW-1:PageW] &&
        w.size_m1 == m.size_m1 && w.tail == m.tail && w.fetch_head == m.fetch_head &&
        w.cons_head == m.cons_head && w.cq == m.cq && w.prio == m.prio &&
        QcntW'(w.inflight) == flight(m) && QcntW'(w.avail) == used(m.tail, m.fetch_head, m.size_m1);
  endfunction

  function automatic logic cq_matches(input tnv_cq_ctx_t w, input tnv_ref_cq_t m);
    if (w.valid != m.valid) return 1'b0;
    if (!w.valid) return 1'b1;
    return w.fn == m.fn && w.base == m.base[HaddrW-1:PageW] && w.size_m1 == m.size_m1 &&
        w.tail == m.tail && w.head == m.head && w.phase == m.phase && w.vec == m.vec &&
        w.ien == m.ien && w.attached == m.attached &&
        QcntW'(w.credit) == QcntW'(m.size_m1) - used(m.tail, m.head, m.size_m1) - m.reserved;
  endfunction

  function automatic logic sq_word_ok(input tnv_sq_ctx_t w);
    if (!w.valid) return 1'b1;
    return w.tail <= w.size_m1 && w.fetch_head <= w.size_m1 && w.cons_head <= w.size_m1 &&
        w.avail <= w.size_m1 &&
        used(w.tail, w.cons_head, w.size_m1) ==
        used(w.tail, w.fetch_head, w.size_m1) + used(w.fetch_head, w.cons_head, w.size_m1);
  endfunction

  function automatic logic cq_word_ok(input tnv_cq_ctx_t w);
    if (!w.valid) return 1'b1;
    return w.tail <= w.size_m1 && w.head <= w.size_m1 &&
        QcntW'(w.credit) + used(w.tail, w.head, w.size_m1) <= QcntW'(w.size_m1);
  endfunction

  // Words once the write stage has written
  tnv_sq_ctx_t next_sq[NumQ];
  tnv_cq_ctx_t next_cq[NumQ];

  for (genvar q = 0; q < NumQ; q++) begin : g_next
    assign next_sq[q] = (dut.s3_valid && dut.s3_sq_write && 32'(dut.s3_sq_num) == q) ?
        dut.s3_sq : ram_sq[q];
    assign next_cq[q] = (dut.s3_valid && dut.s3_cq_write && 32'(dut.s3_cq_num) == q) ?
        dut.s3_cq : ram_cq[q];

    always_comb begin
      if (rst_n && !dut.sweep_busy) begin
        s_next_sq : assert (sq_matches(next_sq[q], u_ref.sq_after[q]) && sq_word_ok(next_sq[q]));
        s_next_cq : assert (cq_matches(next_cq[q], u_ref.cq_after[q]) && cq_word_ok(next_cq[q]));
      end
    end
  end

  // What the compute stage sees: the RAM words as the write stage leaves
  // them, and the CQ the model picks for its operation
  tnv_ref_sq_t s2_model_sq;
  logic s2_sq_based;
  logic [QidW-1:0] s2_model_cq;

  always_comb begin
    s2_model_sq = u_ref.sq_after[0];
    for (int unsigned q = 0; q < NumQ; q++) begin
      if (32'(dut.s2_op.sq) == q) s2_model_sq = u_ref.sq_after[q];
    end
    s2_sq_based = dut.s2_op.op == QopSqDoorbell || dut.s2_op.op == QopFetch ||
        dut.s2_op.op == QopConsume || dut.s2_op.op == QopRewind || dut.s2_op.op == QopPost ||
        dut.s2_op.op == QopReserve || dut.s2_op.op == QopUnreserve ||
        dut.s2_op.op == QopDeleteSq;
    s2_model_cq = s2_sq_based ? s2_model_sq.cq : dut.s2_op.cq;
    if (dut.s2_op.op == QopCreateSq) s2_model_cq = dut.s2_op.cq;
    if (dut.s2_op.op == QopClear && s2_model_sq.valid) s2_model_cq = s2_model_sq.cq;
  end

  always_comb begin
    if (rst_n) begin
      if (dut.s1_valid && !(dut.lw_sq_valid && dut.lw_sq_num == dut.s1_op.sq)) begin
        s_s1_sq_read : assert (tnv_sq_ctx_t'(dut.sq_rdata) == ram_sq[dut.s1_op.sq[AddrW-1:0]]);
      end
      if (dut.s1_valid) begin
        s_s1_sq : assert (dut.s1_sq == next_sq[dut.s1_op.sq[AddrW-1:0]]);
      end
      if (dut.s2_valid) begin
        s_s2_limit : assert (dut.s2_limit_cap == fetch_cap(dut.s2_op.limit));
        s_s2_sq : assert (dut.s2_sq_fwd == next_sq[dut.s2_op.sq[AddrW-1:0]]);
        if (!s2_sq_based || s2_model_sq.valid) begin
          s_s2_cq_num : assert (dut.s2_cq_num == s2_model_cq);
        end
      end
      if (dut.s2_valid && 32'(dut.s2_cq_num) < NumQ) begin
        if (!dut.s2_cq_from_s3 && !dut.s2_cq_from_last) begin
          s_s2_cq_read : assert (tnv_cq_ctx_t'(dut.cq_rdata) == ram_cq[dut.s2_cq_num[AddrW-1:0]]);
        end
        s_s2_cq : assert (dut.s2_cq_fwd == next_cq[dut.s2_cq_num[AddrW-1:0]]);
      end
    end
  end

  // The model's own state stays within the rules, before and after the
  // operation in the write stage
  function automatic logic model_sq_ok(input tnv_ref_sq_t m);
    if (!m.valid) return 1'b1;
    return m.size_m1 >= SizeM1Min && m.size_m1 <= SizeM1Max && m.tail <= m.size_m1 &&
        m.fetch_head <= m.size_m1 && m.cons_head <= m.size_m1 && 32'(m.cq) < NumQ &&
        used(m.tail, m.cons_head, m.size_m1) ==
        used(m.tail, m.fetch_head, m.size_m1) + used(m.fetch_head, m.cons_head, m.size_m1) &&
        32'(m.fn) < 2 && 32'(m.inflight) <= SizeMax && m.base[PageW-1:0] == '0 &&
        (BaseW >= HaddrW || (m.base >> BaseW) == '0);
  endfunction

  function automatic logic model_cq_ok(input tnv_ref_cq_t m);
    if (!m.valid) return 1'b1;
    return m.size_m1 >= SizeM1Min && m.size_m1 <= SizeM1Max && m.tail <= m.size_m1 &&
        m.head <= m.size_m1 && m.reserved <= QcntW'(m.size_m1) &&
        used(m.tail, m.head, m.size_m1) + m.reserved <= QcntW'(m.size_m1) &&
        32'(m.fn) < 2 && 32'(m.attached) <= NumQ && m.base[PageW-1:0] == '0 &&
        (BaseW >= HaddrW || (m.base >> BaseW) == '0);
  endfunction

  for (genvar q = 0; q < NumQ; q++) begin : g_model_ok
    always_comb begin
      if (rst_n) begin
        s_model_sq : assert (model_sq_ok(u_ref.sq_state[q]) && model_sq_ok(u_ref.sq_after[q]));
        s_model_cq : assert (model_cq_ok(u_ref.cq_state[q]) && model_cq_ok(u_ref.cq_after[q]));
        if (!dut.sweep_busy || 32'(q) < 32'(dut.sweep_addr)) begin
          s_sq_cq_range : assert (32'(ram_sq[q].cq) < NumQ);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (dut.s2_valid) s_s2_cq_range : assert (32'(dut.s2_cq_num) < NumQ);
      if (dut.s3_valid) begin
        s_s3_cq_range : assert (32'(dut.s3_cq_num) < NumQ && 32'(dut.s3_sq.cq) < NumQ);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      s_s1 : assert (dut.s1_valid == pend_valid[0]);
      s_pend_exclusive : assert (!(pend_struct && pend_use));
      s_s2 : assert (dut.s2_valid == pend_valid[1]);
      s_s3 : assert (dut.s3_valid == pend_valid[2]);
      s_sweep_empty : assert (!dut.sweep_busy || (!pend_valid[0] && !pend_valid[1] &&
                                                 !pend_valid[2] && !pend_valid[3]));
      s_sweep_addr : assert (!dut.sweep_busy || 32'(dut.sweep_addr) < NumQ);
      s_sweep_last : assert (!dut.sweep_busy || (!dut.lw_sq_valid && !dut.lw_cq_valid));
      if (pend_valid[0]) s_s1_op : assert (dut.s1_op == pend_op[0] && dut.s1_src == pend_src[0]);
      if (pend_valid[1]) s_s2_op : assert (dut.s2_op == pend_op[1] && dut.s2_src == pend_src[1]);
      if (pend_valid[2]) begin
        s_s3_op : assert (dut.s3_kind == pend_op[2].op && dut.s3_sq_num == pend_op[2].sq &&
                          dut.s3_tag == pend_op[2].tag && dut.s3_src == pend_src[2]);
      end
      if (dut.lw_sq_valid) begin
        s_lw_sq : assert (32'(dut.lw_sq_num) < NumQ &&
                          dut.lw_sq == ram_sq[dut.lw_sq_num[AddrW-1:0]]);
      end
      if (dut.lw_cq_valid) begin
        s_lw_cq : assert (32'(dut.lw_cq_num) < NumQ &&
                          dut.lw_cq == ram_cq[dut.lw_cq_num[AddrW-1:0]]);
      end
      // Forward selects compared a stage early, and a word the write stage
      // leaves unwritten is the word in RAM
      if (dut.s2_valid) begin
        s_s2_sq_from_s3 : assert (dut.s2_sq_from_s3 ==
                                  (dut.s3_valid && dut.s3_sq_num == dut.s2_op.sq));
        s_s2_cq_from_s3 : assert (dut.s2_cq_from_s3 ==
                                  (dut.s3_valid && dut.s3_cq_num == dut.s2_cq_num));
        s_s2_cq_from_last : assert (dut.s2_cq_from_last ==
                                    (dut.lw_cq_valid && dut.lw_cq_num == dut.s2_cq_num));
        s_s2_copies : assert (dut.s2_sq_sel_s3 == {SelCopies{dut.s2_sq_from_s3}} &&
                              dut.s2_cq_sel_s3 == {SelCopies{dut.s2_cq_from_s3}} &&
                              dut.s2_cq_sel_last == {SelCopies{dut.s2_cq_from_last}});
      end
      if (dut.s3_valid && !dut.s3_sq_write && 32'(dut.s3_sq_num) < NumQ) begin
        s_s3_sq_unwritten : assert (dut.s3_sq == ram_sq[dut.s3_sq_num[AddrW-1:0]]);
      end
      if (dut.s3_valid && !dut.s3_cq_write && 32'(dut.s3_cq_num) < NumQ) begin
        s_s3_cq_unwritten : assert (dut.s3_cq == ram_cq[dut.s3_cq_num[AddrW-1:0]]);
      end
    end
  end

endmodule
