// Compute stage of the context pipeline: one operation on one SQ and one CQ word
module tnv_qctx_exec
  import tnv_pkg::*;
  import tnv_qctx_pkg::*;
(
    input tnv_qop_t op,
    input logic [QidW-1:0] cq_num,
    input logic [FetchW-1:0] limit_cap,
    input tnv_sq_ctx_t sq,
    input tnv_cq_ctx_t cq,
    output tnv_sq_ctx_t sq_next,
    output tnv_cq_ctx_t cq_next,
    output logic sq_write,
    output logic cq_write,
    output tnv_qctx_res_t res
);

  // The limit arrives already reduced, and the tag bypasses this stage
  logic unused_op;
  assign unused_op = ^{op.limit, op.tag};

  // Operation classes
  logic sq_addressed;
  logic cq_from_sq;
  logic cq_from_op;

  assign cq_from_sq = (op.op == QopSqDoorbell) || (op.op == QopFetch) || (op.op == QopConsume) ||
      (op.op == QopRewind) || (op.op == QopPost) || (op.op == QopReserve) ||
      (op.op == QopUnreserve) || (op.op == QopDeleteSq);
  assign cq_from_op = !cq_from_sq;
  assign sq_addressed = cq_from_sq || (op.op == QopCreateSq) || (op.op == QopClear);

  // SQ tail doorbell. The new tail may not move back towards the consumed head,
  // which is a comparison of positions seen from that head, and the new count is
  // one sum. Both keep ring distances out of series with the checks.
  logic sdb_visible;
  logic sdb_in_range;
  logic [QptrW-1:0] sdb_avail;
  logic sdb_ok;

  assign sdb_visible = sq.valid && !sq.deleting && (sq.fn == op.fn);
  assign sdb_in_range = (op.value <= sq.size_m1);
  assign sdb_avail = ring_count_add(sq.avail, op.value, sq.tail, sq.size_m1);
  assign sdb_ok = sdb_in_range && ring_at_or_past(op.value, sq.tail, sq.cons_head);

  // CQ head doorbell: the new head may not pass the tail
  logic cdb_visible;
  logic cdb_in_range;
  logic [QptrW-1:0] cdb_credit;
  logic cdb_ok;

  assign cdb_visible = cq.valid && (cq.fn == op.fn);
  assign cdb_in_range = (op.value <= cq.size_m1);
  assign cdb_credit = ring_count_add(cq.credit, op.value, cq.head, cq.size_m1);
  assign cdb_ok = cdb_in_range && ring_at_or_past(cq.tail, op.value, cq.head);

  // Fetch sizing: room in the head's block or before the wrap, then the three-way minimum
  logic [FetchW-1:0] fetch_need;
  logic fetch_last_block;
  logic [FetchW-1:0] fetch_room;
  logic [FetchW-1:0] fetch_avail;
  logic [FetchW-1:0] fetch_credit;
  logic [FetchW-1:0] fetch_take;
  logic [FetchW-1:0] fetch_count;
  logic fetch_short;
  logic fetch_full;
  logic fetch_split;

  assign fetch_need = op.pair ? FetchW'(2) : FetchW'(1);
  assign fetch_last_block = (sq.fetch_head[QptrW-1:BlockW] == sq.size_m1[QptrW-1:BlockW]);
  assign fetch_room = fetch_last_block ?
      FetchW'(sq.size_m1[BlockW-1:0]) - FetchW'(sq.fetch_head[BlockW-1:0]) + 1'b1 :
      FetchMax - FetchW'(sq.fetch_head[BlockW-1:0]);
  assign fetch_avail = fetch_cap(QcntW'(sq.avail));
  assign fetch_credit = fetch_cap(QcntW'(cq.credit));
  assign fetch_take = fetch_min(
      fetch_min(fetch_avail, fetch_credit), fetch_min(limit_cap, fetch_room)
  );
  assign fetch_count = (fetch_take < fetch_need) ? fetch_need : fetch_take;
  assign fetch_short = (fetch_avail < fetch_need);
  assign fetch_full = (fetch_credit < fetch_need);
  assign fetch_split = op.pair && fetch_last_block && (fetch_room == FetchW'(1));

  // Rewind of a dropped fused first
  logic rewind_hit;

  assign rewind_hit = (op.value <= sq.size_m1) && (sq.fetch_head == ring_add(
      op.value, QptrW'(1), sq.size_m1
  ));

  // New contexts
  tnv_sq_ctx_t sq_created;
  tnv_cq_ctx_t cq_created;

  always_comb begin
    sq_created = '0;
    sq_created.valid = 1'b1;
    sq_created.fn = op.fn;
    sq_created.base = op.base[HaddrW-1:PageW];
    sq_created.size_m1 = op.qsize_m1;
    sq_created.cq = op.cq;
    sq_created.prio = op.prio;

    cq_created = '0;
    cq_created.valid = 1'b1;
    cq_created.fn = op.fn;
    cq_created.base = op.base[HaddrW-1:PageW];
    cq_created.size_m1 = op.qsize_m1;
    cq_created.phase = 1'b1;
    cq_created.credit = op.qsize_m1;
    cq_created.vec = op.vec;
    cq_created.ien = op.ien;
  end

  // Per operation update
  tnv_qerr_e err;
  logic [QcntW-1:0] count;
  logic [QptrW-1:0] slot;
  logic addr_en;
  logic addr_sqe;
  logic wrap_split;
  logic [QptrW-1:0] sqhd;
  logic post_fields;

  always_comb begin
    sq_next = sq;
    cq_next = cq;
    sq_write = 1'b0;
    cq_write = 1'b0;
    err = QerrNone;
    count = '0;
    slot = '0;
    addr_en = 1'b0;
    addr_sqe = 1'b0;
    wrap_split = 1'b0;
    sqhd = '0;
    post_fields = 1'b0;

    unique case (op.op)
      QopSqDoorbell: begin
        if (!sdb_visible) begin
          err = QerrInvalidDoorbell;
        end else if (!sdb_ok) begin
          err = QerrInvalidValue;
        end else begin
          sq_next.tail = op.value;
          sq_next.avail = sdb_avail;
          sq_write = 1'b1;
        end
      end

      QopCqDoorbell: begin
        if (!cdb_visible) begin
          err = QerrInvalidDoorbell;
        end else if (!cdb_ok) begin
          err = QerrInvalidValue;
        end else begin
          cq_next.head = op.value;
          cq_next.credit = cdb_credit;
          cq_write = 1'b1;
        end
      end

      QopFetch: begin
        if (!sq.valid || !cq.valid) begin
          err = QerrNoQueue;
        end else if (sq.deleting || fetch_short) begin
          err = QerrNoEffect;
        end else if (fetch_full) begin
          err = QerrCqFull;
        end else begin
          count = QcntW'(fetch_count);
          slot = sq.fetch_head;
          addr_en = 1'b1;
          addr_sqe = 1'b1;
          wrap_split = fetch_split;
          sq_next.fetch_head = ring_add_small(sq.fetch_head, fetch_count, sq.size_m1);
          sq_next.avail = sub_small(sq.avail, fetch_count);
          sq_next.inflight = flight_add(sq.inflight, fetch_count);
          cq_next.credit = sub_small(cq.credit, fetch_count);
          sq_write = 1'b1;
          cq_write = 1'b1;
        end
      end

      QopConsume: begin
        if (!sq.valid) begin
          err = QerrNoQueue;
        end else begin
          sq_next.cons_head = ring_add(sq.cons_head, op.value, sq.size_m1);
          sq_next.inflight = sq.inflight - FlightW'(op.value);
          sqhd = sq_next.cons_head;
          sq_write = 1'b1;
        end
      end

      QopRewind: begin
        if (!sq.valid || !cq.valid) begin
          err = QerrNoQueue;
        end else if (!rewind_hit) begin
          err = QerrNoEffect;
        end else begin
          sq_next.fetch_head = op.value;
          sq_next.avail = sq.avail + 1'b1;
          sq_next.inflight = sq.inflight - FlightW'(2);
          cq_next.credit = cq.credit + 1'b1;
          sq_write = 1'b1;
          cq_write = 1'b1;
        end
      end

      QopPost: begin
        if (!sq.valid || !cq.valid) begin
          err = QerrNoQueue;
        end else begin
          slot = cq.tail;
          addr_en = 1'b1;
          sqhd = sq.cons_head;
          post_fields = 1'b1;
          sq_next.inflight = sq.inflight - 1'b1;
          cq_next.tail = ring_add_small(cq.tail, FetchW'(1), cq.size_m1);
          if (cq.tail == cq.size_m1) cq_next.phase = !cq.phase;
          sq_write = 1'b1;
          cq_write = 1'b1;
        end
      end

      QopReserve: begin
        if (!sq.valid || !cq.valid) begin
          err = QerrNoQueue;
        end else if (cq.credit == '0) begin
          err = QerrCqFull;
        end else begin
          cq_next.credit = cq.credit - 1'b1;
          cq_write = 1'b1;
        end
      end

      // An AER gives back the reservation its fetch took
      QopUnreserve: begin
        if (!sq.valid || !cq.valid) begin
          err = QerrNoQueue;
        end else begin
          cq_next.credit = cq.credit + 1'b1;
          cq_write = 1'b1;
        end
      end

      QopCreateSq: begin
        if (sq.valid) begin
          err = QerrInUse;
        end else if (!cq.valid) begin
          err = QerrNoQueue;
        end else begin
          sq_next = sq_created;
          cq_next.attached = cq.attached + 1'b1;
          sq_write = 1'b1;
          cq_write = 1'b1;
        end
      end

      QopCreateCq: begin
        if (cq.valid) begin
          err = QerrInUse;
        end else begin
          cq_next  = cq_created;
          cq_write = 1'b1;
        end
      end

      QopDeleteSq: begin
        if (!sq.valid) begin
          err = QerrNoQueue;
        end else if (sq.inflight != '0) begin
          err = QerrInUse;
          count = QcntW'(sq.inflight);
          sq_next.deleting = 1'b1;
          sq_write = 1'b1;
        end else begin
          sq_next.valid = 1'b0;
          sq_next.deleting = 1'b0;
          sq_write = 1'b1;
          if (cq.valid) begin
            cq_next.attached = cq.attached - 1'b1;
            cq_write = 1'b1;
          end
        end
      end

      QopDeleteCq: begin
        if (!cq.valid) begin
          err = QerrNoQueue;
        end else if (cq.attached != '0) begin
          err = QerrInUse;
        end else begin
          cq_next.valid = 1'b0;
          cq_write = 1'b1;
        end
      end

      // A live SQ was read with its own CQ, which it leaves
      QopClear: begin
        sq_next.valid = 1'b0;
        sq_next.deleting = 1'b0;
        sq_write = 1'b1;
        if (!sq.valid || (cq_num == op.cq)) begin
          cq_next.valid = 1'b0;
          cq_write = 1'b1;
        end else if (cq.valid) begin
          cq_next.attached = cq.attached - 1'b1;
          cq_write = 1'b1;
        end
      end

      default: begin
        err = QerrNoEffect;
      end
    endcase

    // Results that lower the in-flight count report it. The write enable
    // marks success here, and is far earlier than the error code.
    if (op.op inside {QopConsume, QopRewind, QopPost} && sq_write) begin
      count = QcntW'(sq_next.inflight);
    end
  end

  // State fields of the result, shown only for contexts the requester may see
  logic sq_seen;
  logic sq_shown;
  logic cq_shown;
  logic cq_named;

  assign sq_seen  = (op.op == QopSqDoorbell) ? sdb_visible : sq.valid;
  assign cq_named = cq_from_sq ? sq_seen : cq_from_op;
  assign sq_shown = sq_addressed && sq_next.valid && ((op.op != QopSqDoorbell) || sdb_visible);
  assign cq_shown = cq_named && cq_next.valid && ((op.op != QopCqDoorbell) || cdb_visible);

  always_comb begin
    res = '0;
    res.err = err;
    res.sq = sq_addressed ? op.sq : '0;
    res.cq = cq_named ? cq_num : '0;
    res.count = count;
    res.slot = slot;
    res.addr_en = addr_en;
    res.addr_sqe = addr_sqe;
    res.addr_base = addr_sqe ? sq.base : cq.base;
    res.wrap_split = wrap_split;
    res.sqhd = sqhd;
    res.sq_avail = sq_shown ? sq_next.avail : '0;
    res.prio = sq_shown ? sq_next.prio : '0;
    res.cq_credit = cq_shown ? cq_next.credit : '0;
    if ((op.op == QopFetch) && sq.valid) res.fn = sq.fn;
    if (op.op == QopCreateSq) res.fn = op.fn;
    if (post_fields) begin
      res.fn = sq.fn;
      res.phase = cq.phase;
      res.vec = cq.vec;
      res.ien = cq.ien;
    end
  end

endmodule
