// Unit testbench of tnv_qctx
`timescale 1ns / 1ps

module tb_qctx;
  import tnv_pkg::*;
  import tb_qctx_ref_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_CLIENT;
  localparam int NumSrc = 5;
  localparam int NumQ = Cfg.num_q;
  localparam int Watchdog = 400000;
  localparam int LatencyBudget = 5;

  // Queues the random phase works on, so that operations meet often
  localparam int RandQ = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumSrc-1:0] qop_valid;
  logic [NumSrc-1:0] qop_ready;
  tnv_qop_t qop[NumSrc];
  logic qres_valid;
  tnv_qres_t qres;

  always #1 clk = !clk;

  tnv_qctx #(
      .Cfg(Cfg),
      .NumSrc(NumSrc)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres)
  );

  // Pending requests per source, each presented from a given cycle on
  typedef struct {
    tnv_qop_t op;
    longint   not_before;
  } pend_t;

  typedef struct {
    tnv_qres_t res;
    longint accepted;
  } expect_t;

  tb_qctx_ref model;
  pend_t pend[NumSrc][$];
  expect_t expected[$];
  longint cycle;
  int passed;
  int failed;
  bit in_reset;

  // Coverage of the cases the test must reach
  int op_seen[16];
  int err_seen[8];
  int wrap_split_seen;
  int clear_detach_seen;
  int phase_flip_seen;
  int fetch_wrap_seen;
  int tail_wrap_seen;
  int head_wrap_seen;
  int block_cross_seen;
  int pair_dist_seen[16][16][5];
  int sq_last_kind[NumQ];
  longint sq_last_cycle[NumQ];
  int cq_last_kind[NumQ];
  longint cq_last_cycle[NumQ];
  int lat_sqdb_min;
  int lat_sqdb_max;
  int lat_fetch_min;
  int lat_fetch_max;

  function automatic string res_str(tnv_qres_t r);
    return $sformatf(
        "src=%0d op=%s err=%s sq=%0d cq=%0d fn=%0d count=%0d slot=%0d addr=%h split=%0d phase=%0d sqhd=%0d vec=%0d ien=%0d prio=%0d avail=%0d credit=%0d tag=%0d",
        r.src,
        r.op.name(),
        r.err.name(),
        r.sq,
        r.cq,
        r.fn,
        r.count,
        r.slot,
        r.addr,
        r.wrap_split,
        r.phase,
        r.sqhd,
        r.vec,
        r.ien,
        r.prio,
        r.sq_avail,
        r.cq_credit,
        r.tag
    );
  endfunction

  function automatic void fail(string msg);
    failed++;
    $display("tb_qctx: FAIL at cycle %0d: %s", cycle, msg);
  endfunction

  // Track distances between operations on one queue
  function automatic void note_distance(tnv_qop_t op);
    int q;
    int c;
    q = int'(op.sq);
    c = int'(op.cq);
    if (model.sq_addressed(op.op) && q < NumQ) begin
      if (cycle - sq_last_cycle[q] <= 4 && cycle - sq_last_cycle[q] >= 1)
        pair_dist_seen[sq_last_kind[q]][int'(op.op)][cycle-sq_last_cycle[q]]++;
      sq_last_kind[q]  = int'(op.op);
      sq_last_cycle[q] = cycle;
    end
    if (model.cq_of_sq(op.op) && q < NumQ) c = model.sqs[q].cq;
    if (c < NumQ && !(op.op inside {QopSqDoorbell, QopConsume})) begin
      if (cycle - cq_last_cycle[c] <= 4 && cycle - cq_last_cycle[c] >= 1)
        pair_dist_seen[cq_last_kind[c]][int'(op.op)][cycle-cq_last_cycle[c]]++;
      cq_last_kind[c]  = int'(op.op);
      cq_last_cycle[c] = cycle;
    end
  endfunction

  function automatic void note_wraps(tnv_qop_t op, tnv_qres_t res);
    int q;
    int c;
    q = int'(op.sq);
    c = model.cq_of_sq(op.op) ? model.sqs[q].cq : int'(op.cq);
    if (res.err != QerrNone) return;
    case (op.op)
      QopSqDoorbell: if (int'(op.value) < model.sqs[q].tail) tail_wrap_seen++;
      QopCqDoorbell: if (int'(op.value) < model.cqs[c].head) head_wrap_seen++;
      QopPost: if (model.cqs[c].tail == model.cqs[c].size - 1) phase_flip_seen++;
      QopFetch: begin
        if (int'(op.pair) == 1 && model.sqs[q].fetch_head % 8 == 7 &&
            model.sqs[q].fetch_head != model.sqs[q].size - 1)
          block_cross_seen++;
        if (int'(res.slot) + int'(res.count) >= model.sqs[q].size) fetch_wrap_seen++;
      end
      default: ;
    endcase
  endfunction

  // Accept and check on the rising edge, drive after the falling edge
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (qop_valid[s] && qop_ready[s]) begin
          expect_t e;
          tnv_qres_t probe;
          tb_qctx_ref snapshot;
          snapshot = model.copy();
          probe = snapshot.apply(pend[s][0].op, tnv_qsrc_e'(s));
          note_wraps(pend[s][0].op, probe);
          note_distance(pend[s][0].op);
          e.res = model.apply(pend[s][0].op, tnv_qsrc_e'(s));
          e.accepted = cycle;
          expected.push_back(e);
          op_seen[int'(pend[s][0].op.op)]++;
          err_seen[int'(e.res.err)]++;
          if (e.res.wrap_split) wrap_split_seen++;
          void'(pend[s].pop_front());
        end
      end
      if (qres_valid) begin
        if (expected.size() == 0) begin
          fail("result with no accepted operation");
        end else begin
          expect_t e;
          int latency;
          e = expected.pop_front();
          latency = int'(cycle - e.accepted);
          if (qres !== e.res) begin
            fail($sformatf("result differs\n  got  %s\n  want %s", res_str(qres), res_str(e.res)));
          end else begin
            passed++;
          end
          if (e.res.op == QopSqDoorbell) begin
            if (latency < lat_sqdb_min) lat_sqdb_min = latency;
            if (latency > lat_sqdb_max) lat_sqdb_max = latency;
          end
          if (e.res.op == QopFetch) begin
            if (latency < lat_fetch_min) lat_fetch_min = latency;
            if (latency > lat_fetch_max) lat_fetch_max = latency;
          end
        end
      end
      if (expected.size() != 0 && cycle - expected[0].accepted > 8)
        fail("no result within 8 cycles of acceptance");
    end
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("tb_qctx: FAIL watchdog at cycle %0d", cycle);
      $display("tb_qctx: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_qctx: watchdog");
    end
  end

  // Wait after each reset, with a request held from the first cycle on. The
  // interface keeps qop_ready low for exactly num_q cycles while the RAMs are swept.
  int sweep_wait;
  bit sweep_open;
  int sweeps_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_wait = 0;
      sweep_open = 1'b1;
    end else if (sweep_open) begin
      if (qop_ready != '0) begin
        if (sweep_wait != NumQ)
          fail($sformatf("qop_ready rose %0d cycles after reset, want %0d", sweep_wait, NumQ));
        sweeps_checked++;
        sweep_open = 1'b0;
      end else if (qop_valid == '0) begin
        sweep_open = 1'b0;
      end
      sweep_wait++;
    end
  end

  always @(negedge clk) begin
    for (int s = 0; s < NumSrc; s++) begin
      if (pend[s].size() != 0 && pend[s][0].not_before <= cycle && !in_reset) begin
        qop_valid[s] <= 1'b1;
        qop[s] <= pend[s][0].op;
      end else begin
        qop_valid[s] <= 1'b0;
        qop[s] <= '0;
      end
    end
  end

  // Request builders
  function automatic tnv_qop_t op_base(tnv_qop_e kind);
    tnv_qop_t o;
    o = '0;
    o.op = kind;
    o.tag = TagW'($urandom);
    o.limit = 8;
    return o;
  endfunction

  function automatic tnv_qop_t mk_create_cq(int c, int size, int fn);
    tnv_qop_t o;
    o = op_base(QopCreateCq);
    o.cq = QidW'(c);
    o.fn = FnW'(fn);
    o.base = {$urandom, $urandom} & ~64'hfff;
    o.qsize_m1 = QptrW'(size - 1);
    o.vec = VecW'($urandom);
    o.ien = 1'($urandom);
    return o;
  endfunction

  function automatic tnv_qop_t mk_create_sq(int q, int c, int size, int fn);
    tnv_qop_t o;
    o = op_base(QopCreateSq);
    o.sq = QidW'(q);
    o.cq = QidW'(c);
    o.fn = FnW'(fn);
    o.base = {$urandom, $urandom} & ~64'hfff;
    o.qsize_m1 = QptrW'(size - 1);
    o.prio = 2'($urandom);
    return o;
  endfunction

  function automatic tnv_qop_t mk_sq(tnv_qop_e kind, int q, int value);
    tnv_qop_t o;
    o = op_base(kind);
    o.sq = QidW'(q);
    o.value = QptrW'(value);
    if (q < NumQ) o.fn = FnW'(model.sqs[q].fn);
    return o;
  endfunction

  function automatic tnv_qop_t mk_fetch(int q, int limit, bit pair);
    tnv_qop_t o;
    o = op_base(QopFetch);
    o.sq = QidW'(q);
    o.limit = QcntW'(limit);
    o.pair = pair;
    return o;
  endfunction

  function automatic tnv_qop_t mk_cq(tnv_qop_e kind, int c, int value);
    tnv_qop_t o;
    o = op_base(kind);
    o.cq = QidW'(c);
    o.value = QptrW'(value);
    o.fn = FnW'(model.cqs[c].fn);
    return o;
  endfunction

  function automatic tnv_qop_t mk_clear(int q, int c);
    tnv_qop_t o;
    o = op_base(QopClear);
    o.sq = QidW'(q);
    o.cq = QidW'(c);
    return o;
  endfunction

  task automatic push(int src, tnv_qop_t op, longint at = 0);
    pend_t p;
    p.op = op;
    p.not_before = at;
    pend[src].push_back(p);
  endtask

  function automatic bit idle();
    for (int s = 0; s < NumSrc; s++) if (pend[s].size() != 0) return 0;
    return expected.size() == 0;
  endfunction

  task automatic drain();
    while (!idle()) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Issue one request and wait for its result
  task automatic run_one(int src, tnv_qop_t op);
    push(src, op);
    drain();
  endtask

  // Sources as the other units use them
  localparam int SrcRegs = int'(QsrcRegs);
  localparam int SrcArb = int'(QsrcArb);
  localparam int SrcCmd = int'(QsrcCmd);
  localparam int SrcCpl = int'(QsrcCpl);
  localparam int SrcRst = int'(QsrcRst);

  function automatic int src_of(tnv_qop_e kind);
    case (kind)
      QopSqDoorbell, QopCqDoorbell: return SrcRegs;
      QopFetch, QopRewind: return SrcArb;
      QopPost, QopReserve: return SrcCpl;
      QopClear: return SrcRst;
      default: return SrcCmd;
    endcase
  endfunction

  // Set up one queue pair with fetched, consumed and reserved entries
  // The second CLEAR takes the CQ when the first only took a live SQ off another CQ
  task automatic setup_pair(int q, int c, int sq_size, int cq_size);
    run_one(SrcRst, mk_clear(q, c));
    run_one(SrcRst, mk_clear(q, c));
    run_one(SrcCmd, mk_create_cq(c, cq_size, 1));
    run_one(SrcCmd, mk_create_sq(q, c, sq_size, 1));
  endtask

  // A legal request of the given kind on queue q as the state stands after ahead
  function automatic tnv_qop_t legal_op(tnv_qop_e kind, int q, tb_qctx_ref ahead);
    int c;
    int size;
    tnv_qop_t o;
    c = ahead.sqs[q].cq;
    size = ahead.sqs[q].size;
    case (kind)
      QopSqDoorbell: begin
        int room;
        room = size - 1 - ahead.fwd(ahead.sqs[q].cons_head, ahead.sqs[q].tail, size);
        o = mk_sq(QopSqDoorbell, q, (ahead.sqs[q].tail + (room > 2 ? 2 : room)) % size);
      end
      QopCqDoorbell:
      o = mk_cq(QopCqDoorbell, c,
                (ahead.cqs[c].head + (ahead.posted(c) > 0 ? 1 : 0)) % ahead.cqs[c].size);
      QopFetch: o = mk_fetch(q, 2, 1'b0);
      QopConsume: o = mk_sq(QopConsume, q, ahead.unconsumed(q) > 0 ? 1 : 0);
      QopRewind: o = mk_sq(QopRewind, q, (ahead.sqs[q].fetch_head + size - 1) % size);
      QopPost: o = mk_sq(QopPost, q, 0);
      QopReserve: o = mk_sq(QopReserve, q, 0);
      default: o = mk_sq(kind, q, 0);
    endcase
    return o;
  endfunction

  function automatic bit allowed(tnv_qop_e kind, int q, tb_qctx_ref ahead);
    int c;
    c = ahead.sqs[q].cq;
    case (kind)
      QopPost: return ahead.sqs[q].inflight > 0 && ahead.reserved(c) > 0;
      QopRewind:
      return ahead.unconsumed(q) > 0 && ahead.sqs[q].inflight > 0 && ahead.reserved(c) > 0;
      QopConsume: return ahead.unconsumed(q) > 0;
      default: return 1'b1;
    endcase
  endfunction

  // Two operations on one queue at an exact distance, and a third one after them
  task automatic pair_at(tnv_qop_e first, tnv_qop_e second, int distance, bit shared_cq);
    tb_qctx_ref ahead;
    tnv_qop_t a;
    tnv_qop_t b;
    int q2;
    longint start;
    run_one(SrcRst, mk_clear(3, 3));
    setup_pair(1, 1, 8, 8);
    setup_pair(2, 2, 8, 8);
    run_one(SrcCmd, mk_create_sq(3, 1, 8, 1));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 1, 6));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 3, 5));
    run_one(SrcArb, mk_fetch(1, 3, 1'b0));
    run_one(SrcArb, mk_fetch(3, 2, 1'b0));
    run_one(SrcCmd, mk_sq(QopConsume, 1, 1));
    run_one(SrcCpl, mk_sq(QopPost, 1, 0));
    run_one(SrcCpl, mk_sq(QopPost, 3, 0));

    q2 = shared_cq ? 3 : 1;
    if (!allowed(first, 1, model)) return;
    ahead = model.copy();
    a = legal_op(first, 1, ahead);
    void'(ahead.apply(a, tnv_qsrc_e'(src_of(first))));
    if (!allowed(second, q2, ahead)) return;
    b = legal_op(second, q2, ahead);
    start = cycle + 2;
    push(src_of(first), a, start);
    push(src_of(second), b, start + distance);
    drain();
  endtask

  // Queue creation followed by its first use, where the CQ read depends on the new SQ
  task automatic create_then_use(int distance, tnv_qop_e second);
    longint start;
    setup_pair(4, 4, 4, 4);
    setup_pair(6, 5, 4, 8);
    run_one(SrcCmd, mk_sq(QopDeleteSq, 6, 0));
    run_one(SrcCmd, mk_sq(QopDeleteSq, 4, 0));
    start = cycle + 2;
    push(SrcCmd, mk_create_sq(4, 5, 4, 1), start);
    case (second)
      QopSqDoorbell: begin
        tnv_qop_t o;
        o = op_base(QopSqDoorbell);
        o.sq = 4;
        o.fn = 1;
        o.value = 2;
        push(SrcRegs, o, start + distance);
      end
      QopFetch: push(SrcArb, mk_fetch(4, 8, 1'b0), start + distance);
      default:  push(SrcCpl, mk_sq(QopReserve, 4, 0), start + distance);
    endcase
    if (distance >= 2) push(SrcCpl, mk_sq(QopReserve, 4, 0), start + distance + 1);
    drain();
  endtask

  // Random traffic from every source with the rules the requesters follow
  int pending_post[NumQ];
  int pending_rewind[NumQ];
  int pending_consume[NumQ];
  int pending_admin;
  int pending_special;
  bit random_on;

  function automatic int cq_pending(int c);
    int n;
    n = 0;
    for (int q = 0; q < RandQ; q++)
    if (model.sqs[q].valid && model.sqs[q].cq == c) n += pending_post[q] + pending_rewind[q];
    return n;
  endfunction

  task automatic random_phase(int ops, int size_pick);
    int issued;
    int sizes  [10] = '{2, 3, 4, 5, 8, 9, 16, 17, 64, 65536};
    issued = 0;
    random_on = 1'b0;
    // Fresh queues
    for (int round = 0; round < 2; round++) begin
      for (int q = 0; q < RandQ; q++) run_one(SrcRst, mk_clear(q, q));
    end
    for (int c = 0; c < RandQ; c++) begin
      int size;
      size = (size_pick >= 0) ? sizes[size_pick] : sizes[$urandom_range(0, 7)];
      run_one(SrcCmd, mk_create_cq(c, size, c % 2));
    end
    for (int q = 0; q < RandQ; q++) begin
      int size;
      size = (size_pick >= 0) ? sizes[size_pick] : sizes[$urandom_range(0, 7)];
      run_one(SrcCmd, mk_create_sq(q, $urandom_range(0, RandQ - 2), size, q % 2));
    end

    foreach (pending_post[i]) pending_post[i] = 0;
    foreach (pending_rewind[i]) pending_rewind[i] = 0;
    foreach (pending_consume[i]) pending_consume[i] = 0;
    pending_admin = 0;
    pending_special = 0;
    random_on = 1'b1;
    while (issued < ops) begin
      @(negedge clk);
      for (int s = 0; s < NumSrc; s++) begin
        tnv_qop_t o;
        int q;
        int c;
        bit ok;
        if (pend[s].size() != 0 || $urandom_range(0, 3) == 0) continue;
        q  = $urandom_range(0, RandQ - 1);
        c  = model.sqs[q].cq;
        ok = 1'b1;
        case (s)
          SrcRegs: begin
            if ($urandom_range(0, 1) == 0) begin
              int size;
              int room;
              size = model.sqs[q].size > 0 ? model.sqs[q].size : 4;
              room = size - 1 - model.fwd(model.sqs[q].cons_head, model.sqs[q].tail, size);
              o = mk_sq(QopSqDoorbell, q, (model.sqs[q].tail + $urandom_range(0, room)) % size);
              case ($urandom_range(
                  0, 9
              ))
                0: o.value = QptrW'($urandom_range(0, size + 1));
                1: o.fn = FnW'(o.fn + 1);
                2: o.value = QptrW'((model.sqs[q].tail + size - 1) % size);
                default: ;
              endcase
            end else begin
              int size;
              q = $urandom_range(0, RandQ - 1);
              size = model.cqs[q].size > 0 ? model.cqs[q].size : 4;
              o = mk_cq(QopCqDoorbell, q,
                        (model.cqs[q].head + $urandom_range(0, model.posted(q))) % size);
              case ($urandom_range(
                  0, 9
              ))
                0: o.value = QptrW'($urandom_range(0, size + 1));
                1: o.fn = FnW'(o.fn + 1);
                default: ;
              endcase
            end
          end

          SrcArb: begin
            if ($urandom_range(0, 5) == 0 && pending_admin == 0) begin
              int size;
              size = model.sqs[q].size;
              if (model.sqs[q].valid && model.unconsumed(
                      q
                  ) > pending_consume[q] && model.sqs[q].inflight > pending_post[q] &&
                      model.reserved(
                      c
                  ) > cq_pending(
                      c
                  )) begin
                o = mk_sq(
                    QopRewind,
                    q,
                    $urandom_range(
                        0, 3
                    ) == 0 ? $urandom_range(
                        0, size - 1) : (model.sqs[q].fetch_head + size - 1) % size
                );
                pending_rewind[q]++;
                pending_special++;
              end else ok = 1'b0;
            end else begin
              int limit;
              limit = $urandom_range(1, 10);
              if ($urandom_range(0, 7) == 0) limit = 128;
              o = mk_fetch(q, limit, $urandom_range(0, 4) == 0);
            end
          end

          SrcCmd: begin
            int pick;
            pick = $urandom_range(0, 19);
            if (pick < 14) begin
              if (pending_admin == 0 && model.sqs[q].valid && model.unconsumed(
                      q
                  ) > pending_consume[q] + pending_rewind[q]) begin
                o = mk_sq(
                    QopConsume,
                    q,
                    $urandom_range(
                        1, model.unconsumed(q) - pending_consume[q] - pending_rewind[q])
                );
                pending_consume[q] += int'(o.value);
                pending_special++;
              end else ok = 1'b0;
            end else if (pending_special == 0 && pending_admin == 0) begin
              case (pick)
                14, 15: o = mk_sq(QopDeleteSq, q, 0);
                16: o = mk_cq(QopDeleteCq, $urandom_range(0, RandQ - 1), 0);
                17:
                o = mk_create_sq(q, $urandom_range(0, RandQ - 1), sizes[$urandom_range(0, 7)],
                                 q % 2);
                default:
                o = mk_create_cq($urandom_range(0, RandQ - 1), sizes[$urandom_range(0, 7)], 0);
              endcase
              pending_admin++;
            end else ok = 1'b0;
          end

          SrcCpl: begin
            if ($urandom_range(0, 3) != 0) begin
              if (pending_admin == 0 && model.sqs[q].valid && model.cqs[c].valid &&
                  model.sqs[q].inflight > pending_post[q] + pending_rewind[q] &&
                  model.reserved(
                      c
                  ) > cq_pending(
                      c
                  )) begin
                o = mk_sq(QopPost, q, 0);
                pending_post[q]++;
                pending_special++;
              end else ok = 1'b0;
            end else o = mk_sq(QopReserve, q, 0);
          end

          default: begin
            // Clear a live SQ off another CQ, or a queue pair that no other SQ uses
            bit alone;
            bit detach;
            alone = 1'b1;
            for (int other = 0; other < RandQ; other++)
            if (other != q && model.sqs[other].valid && model.sqs[other].cq == q) alone = 1'b0;
            detach = model.sqs[q].valid && model.sqs[q].cq != q;
            if ($urandom_range(
                    0, 30
                ) == 0 && (alone || detach) && pending_special == 0 && pending_admin == 0) begin
              if (detach) clear_detach_seen++;
              o = mk_clear(q, q);
              pending_admin++;
            end else ok = 1'b0;
          end
        endcase
        if (ok) begin
          push(s, o);
          issued++;
        end
      end
    end
    drain();
    random_on = 1'b0;
  endtask

  // Pending counts fall when the operation is accepted
  always @(posedge clk) begin
    if (rst_n && !in_reset && random_on) begin
      for (int s = 0; s < NumSrc; s++) begin
        if (qop_valid[s] && qop_ready[s]) begin
          int q;
          q = int'(qop[s].sq);
          case (qop[s].op)
            QopPost: begin
              pending_post[q]--;
              pending_special--;
            end
            QopRewind: begin
              pending_rewind[q]--;
              pending_special--;
            end
            QopConsume: begin
              pending_consume[q] -= int'(qop[s].value);
              pending_special--;
            end
            QopCreateSq, QopCreateCq, QopDeleteSq, QopDeleteCq, QopClear: begin
              if (pending_admin > 0) pending_admin--;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // One queue pair of the given size taken round its ring a few times
  task automatic full_ring(int size, int rounds);
    int q;
    int c;
    q = 7;
    c = 7;
    setup_pair(q, c, size, size);
    for (int done = 0; done < size * rounds;) begin
      int n;
      int free;
      free = size - 1 - model.fwd(model.sqs[q].cons_head, model.sqs[q].tail, size);
      run_one(SrcRegs, mk_sq(QopSqDoorbell, q, (model.sqs[q].tail + free) % size));
      n = 0;
      while (model.avail(
          q
      ) > 0 && model.cqs[c].credit > 0) begin
        int old_head;
        old_head = model.sqs[q].fetch_head;
        run_one(SrcArb, mk_fetch(q, $urandom_range(1, 8), $urandom_range(0, 3) == 0));
        if (model.fwd(old_head, model.sqs[q].fetch_head, size) == 0) break;
        n += model.fwd(old_head, model.sqs[q].fetch_head, size);
      end
      if (n > 0) push(SrcCmd, mk_sq(QopConsume, q, n));
      for (int i = 0; i < n; i++) push(SrcCpl, mk_sq(QopPost, q, 0));
      drain();
      run_one(SrcRegs, mk_cq(QopCqDoorbell, c, model.cqs[c].tail));
      done += (n > 0) ? n : 1;
    end
  endtask

  // A ring of 65,536 entries, filled once and then taken across its wrap
  task automatic big_ring();
    int q;
    int c;
    int size;
    q = 7;
    c = 7;
    size = 65536;
    setup_pair(q, c, size, size);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, q, size - 1));
    // Commands in flight stay within the tags, as the arbiter keeps them
    while (model.avail(
        q
    ) > 0) begin
      int n;
      n = model.avail(q) > Cfg.num_tags ? Cfg.num_tags : model.avail(q);
      for (int i = 0; i < (n + 7) / 8; i++) push(SrcArb, mk_fetch(q, 8, 1'b0));
      drain();
      n = model.unconsumed(q);
      push(SrcCmd, mk_sq(QopConsume, q, n));
      for (int i = 0; i < n; i++) push(SrcCpl, mk_sq(QopPost, q, 0));
      drain();
      run_one(SrcRegs, mk_cq(QopCqDoorbell, c, model.cqs[c].tail));
    end
    run_one(SrcRegs, mk_sq(QopSqDoorbell, q, 3));
    run_one(SrcArb, mk_fetch(q, 8, 1'b1));
    run_one(SrcArb, mk_fetch(q, 8, 1'b0));
    push(SrcCmd, mk_sq(QopConsume, q, 4));
    for (int i = 0; i < 4; i++) push(SrcCpl, mk_sq(QopPost, q, 0));
    drain();
    run_one(SrcRegs, mk_cq(QopCqDoorbell, c, 3));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, q, size - 2));
  endtask

  // Doorbells that must be refused without a change
  task automatic bad_doorbells();
    tnv_qop_t o;
    setup_pair(8, 8, 4, 4);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 8, 3));
    run_one(SrcArb, mk_fetch(8, 8, 1'b0));
    run_one(SrcCmd, mk_sq(QopConsume, 8, 1));
    // Past the size, backwards over unfetched entries, into fetched entries, wrong function
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 8, 4));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 8, 2));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 8, 1));
    o = mk_sq(QopSqDoorbell, 8, 3);
    o.fn = 2;
    run_one(SrcRegs, o);
    // Queue that does not exist
    run_one(SrcRst, mk_clear(9, 9));
    o = mk_sq(QopSqDoorbell, 9, 1);
    run_one(SrcRegs, o);
    o = mk_cq(QopCqDoorbell, 9, 1);
    run_one(SrcRegs, o);
    // Every other operation on a queue that does not exist
    run_one(SrcArb, mk_fetch(9, 8, 1'b0));
    run_one(SrcArb, mk_sq(QopRewind, 9, 0));
    run_one(SrcCmd, mk_sq(QopConsume, 9, 1));
    run_one(SrcCpl, mk_sq(QopPost, 9, 0));
    run_one(SrcCpl, mk_sq(QopReserve, 9, 0));
    run_one(SrcCmd, mk_sq(QopDeleteSq, 9, 0));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 9, 0));
    run_one(SrcCmd, mk_create_sq(9, 9, 4, 1));
    // CQ head past the tail, past the size, wrong function
    run_one(SrcCpl, mk_sq(QopPost, 8, 0));
    run_one(SrcRegs, mk_cq(QopCqDoorbell, 8, 2));
    run_one(SrcRegs, mk_cq(QopCqDoorbell, 8, 5));
    o = mk_cq(QopCqDoorbell, 8, 1);
    o.fn = 3;
    run_one(SrcRegs, o);
    run_one(SrcRegs, mk_cq(QopCqDoorbell, 8, 1));
    // Deleting SQ refuses doorbells and fetches, then goes once its command completes
    run_one(SrcCmd, mk_sq(QopDeleteSq, 8, 0));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 8, 0));
    run_one(SrcArb, mk_fetch(8, 8, 1'b0));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 8, 0));
    run_one(SrcCmd, mk_sq(QopConsume, 8, 1));
    run_one(SrcCpl, mk_sq(QopPost, 8, 0));
    run_one(SrcCmd, mk_sq(QopDeleteSq, 8, 0));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 8, 0));
    run_one(SrcCmd, mk_create_sq(8, 8, 4, 1));
  endtask

  // Pair fetches at a block end, at the wrap, and on a 2-entry CQ
  task automatic pair_fetches();
    setup_pair(10, 10, 12, 16);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 10, 11));
    run_one(SrcArb, mk_fetch(10, 7, 1'b0));
    run_one(SrcArb, mk_fetch(10, 1, 1'b1));
    run_one(SrcArb, mk_fetch(10, 8, 1'b0));
    run_one(SrcCmd, mk_sq(QopConsume, 10, 11));
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 10, 2));
    run_one(SrcArb, mk_fetch(10, 8, 1'b1));
    run_one(SrcArb, mk_fetch(10, 8, 1'b1));
    // Rewind of the dropped first half, then the pair again
    run_one(SrcArb, mk_sq(QopRewind, 10, 0));
    run_one(SrcArb, mk_sq(QopRewind, 10, 0));
    run_one(SrcArb, mk_fetch(10, 1, 1'b1));
    setup_pair(11, 11, 4, 2);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 11, 3));
    run_one(SrcArb, mk_fetch(11, 8, 1'b1));
    run_one(SrcArb, mk_fetch(11, 8, 1'b0));
    run_one(SrcArb, mk_fetch(11, 8, 1'b0));
    // Reservations for an event completion on a full CQ, and one given back
    run_one(SrcCpl, mk_sq(QopReserve, 11, 0));
    run_one(SrcCmd, mk_sq(QopUnreserve, 11, 0));
    run_one(SrcCpl, mk_sq(QopReserve, 11, 0));
    run_one(SrcCmd, mk_sq(QopUnreserve, 9, 0));
  endtask

  // CLEAR of a live SQ on another CQ takes it off that CQ, also right behind an
  // operation that creates or removes the SQ
  task automatic clear_detach();
    setup_pair(14, 15, 4, 4);
    setup_pair(16, 14, 4, 4);
    run_one(SrcRst, mk_clear(14, 14));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 15, 0));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 14, 0));
    run_one(SrcRst, mk_clear(14, 14));
    run_one(SrcRst, mk_clear(16, 16));
    for (int d = 1; d <= 3; d++) begin
      longint start;
      setup_pair(14, 15, 4, 4);
      start = cycle + 2;
      push(SrcCmd, mk_sq(QopDeleteSq, 14, 0), start);
      push(SrcRst, mk_clear(14, 14), start + d);
      drain();
      setup_pair(14, 15, 4, 4);
      start = cycle + 2;
      push(SrcRst, mk_clear(14, 14), start);
      push(SrcRst, mk_clear(14, 14), start + d);
      drain();
      setup_pair(14, 15, 4, 4);
      run_one(SrcCmd, mk_sq(QopDeleteSq, 14, 0));
      start = cycle + 2;
      push(SrcCmd, mk_create_sq(14, 15, 4, 1), start);
      push(SrcRst, mk_clear(14, 14), start + d);
      drain();
      run_one(SrcCmd, mk_cq(QopDeleteCq, 15, 0));
    end
  endtask

  // Counterexamples of the pipeline model, replayed
  task automatic model_cases();
    // A cleared SQ is gone with its own CQ, and both can be created again
    setup_pair(12, 12, 4, 4);
    run_one(SrcRst, mk_clear(12, 12));
    run_one(SrcCmd, mk_create_cq(12, 2, 1));
    run_one(SrcCmd, mk_create_sq(12, 12, 2, 1));
    run_one(SrcCmd, mk_sq(QopDeleteSq, 12, 0));
    run_one(SrcCmd, mk_cq(QopDeleteCq, 12, 0));
    // Rewind of the last fetched entry after an earlier one completed
    setup_pair(13, 13, 4, 4);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 13, 2));
    run_one(SrcArb, mk_fetch(13, 8, 1'b0));
    run_one(SrcCmd, mk_sq(QopConsume, 13, 1));
    push(SrcCpl, mk_sq(QopPost, 13, 0), cycle + 2);
    push(SrcArb, mk_sq(QopRewind, 13, 1), cycle + 3);
    drain();
  endtask

  // Reset in the middle of traffic, with a request waiting in the first cycle after it
  task automatic reset_in_traffic();
    setup_pair(0, 0, 8, 8);
    run_one(SrcRegs, mk_sq(QopSqDoorbell, 0, 5));
    push(SrcArb, mk_fetch(0, 8, 1'b0));
    push(SrcRegs, mk_sq(QopSqDoorbell, 0, 6));
    push(SrcCpl, mk_sq(QopReserve, 0, 0));
    repeat (2) @(posedge clk);
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int s = 0; s < NumSrc; s++) pend[s].delete();
    expected.delete();
    model.clear_all();
    push(SrcRegs, mk_sq(QopSqDoorbell, 0, 1));
    push(SrcCmd, mk_create_cq(0, 4, 1));
    rst_n = 1'b1;
    in_reset = 1'b0;
    drain();
  endtask

  initial begin
    static
    tnv_qop_e
    kinds[8] = '{
        QopSqDoorbell,
        QopCqDoorbell,
        QopFetch,
        QopConsume,
        QopRewind,
        QopPost,
        QopReserve,
        QopDeleteSq
    };
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model = new(NumQ);
    cycle = 0;
    passed = 0;
    failed = 0;
    in_reset = 1'b0;
    lat_sqdb_min = 1000;
    lat_sqdb_max = 0;
    lat_fetch_min = 1000;
    lat_fetch_max = 0;
    foreach (sq_last_cycle[i]) sq_last_cycle[i] = -100;
    foreach (cq_last_cycle[i]) cq_last_cycle[i] = -100;
    qop_valid = '0;
    for (int s = 0; s < NumSrc; s++) qop[s] = '0;

    // Reset, and a request waiting from the first cycle after it
    repeat (3) @(negedge clk);
    push(SrcCmd, mk_create_cq(0, 2, 0));
    rst_n = 1'b1;
    drain();

    // Every pair of kinds on one queue at distances 1 to 4
    foreach (kinds[i]) begin
      foreach (kinds[j]) begin
        for (int d = 1; d <= 4; d++) begin
          pair_at(kinds[i], kinds[j], d, 1'b0);
          if (kinds[i] inside {QopFetch, QopPost, QopReserve, QopRewind} &&
              kinds[j] inside {QopFetch, QopPost, QopReserve, QopRewind})
            pair_at(kinds[i], kinds[j], d, 1'b1);
        end
      end
    end
    for (int d = 1; d <= 4; d++) begin
      create_then_use(d, QopSqDoorbell);
      create_then_use(d, QopFetch);
      create_then_use(d, QopReserve);
    end

    bad_doorbells();
    pair_fetches();
    model_cases();
    clear_detach();
    full_ring(2, 6);
    full_ring(5, 4);
    big_ring();

    random_phase(6000, -1);
    random_phase(1500, 0);
    random_phase(1500, 2);
    reset_in_traffic();
    random_phase(1500, -1);

    // Coverage the test must have reached
    for (int k = 0; k <= int'(QopClear); k++)
    if (op_seen[k] == 0) fail($sformatf("operation %s never issued", tnv_qop_e'(k)));
    for (int e = 0; e <= int'(QerrNoEffect); e++)
    if (err_seen[e] == 0) fail($sformatf("status %s never seen", tnv_qerr_e'(e)));
    if (wrap_split_seen == 0) fail("no pair fetch split at the wrap");
    if (clear_detach_seen == 0) fail("no random CLEAR of an SQ on another CQ");
    if (phase_flip_seen == 0) fail("no CQ phase flip");
    if (fetch_wrap_seen == 0) fail("no fetch up to the wrap");
    if (tail_wrap_seen == 0) fail("no SQ tail wrap");
    if (head_wrap_seen == 0) fail("no CQ head wrap");
    if (block_cross_seen == 0) fail("no pair fetch across a block end");
    if (sweeps_checked != 2) fail($sformatf("reset sweep timed %0d times, want 2", sweeps_checked));
    for (int d = 1; d <= 4; d++) begin
      if (pair_dist_seen[QopSqDoorbell][QopFetch][d] == 0) fail($sformatf("doorbell/fetch %0d", d));
      if (pair_dist_seen[QopFetch][QopSqDoorbell][d] == 0) fail($sformatf("fetch/doorbell %0d", d));
      if (pair_dist_seen[QopFetch][QopConsume][d] == 0) fail($sformatf("fetch/consume %0d", d));
      if (pair_dist_seen[QopPost][QopCqDoorbell][d] == 0)
        fail($sformatf("post/cq doorbell %0d", d));
      if (pair_dist_seen[QopRewind][QopFetch][d] == 0) fail($sformatf("rewind/fetch %0d", d));
      if (pair_dist_seen[QopCreateSq][QopFetch][d] == 0) fail($sformatf("create/fetch %0d", d));
    end
    if (lat_sqdb_max > LatencyBudget) fail($sformatf("doorbell latency %0d", lat_sqdb_max));
    if (lat_fetch_max > LatencyBudget) fail($sformatf("fetch latency %0d", lat_fetch_max));

    $display("MEASURE qctx SQ_DOORBELL acceptance to result: %0d to %0d cycles (budget %0d)",
             lat_sqdb_min, lat_sqdb_max, LatencyBudget);
    $display("MEASURE qctx FETCH acceptance to result: %0d to %0d cycles (budget %0d)",
             lat_fetch_min, lat_fetch_max, LatencyBudget);
    $display("tb_qctx: %0d operations, %0d cycles", passed + failed, cycle);
    $display("tb_qctx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_qctx: %0d failures", failed);
    $finish;
  end

endmodule
