// One operation of the reference model on a given queue state, in result order.
// Where the interface leaves an outcome open, it takes the block's own answer.
module tnv_qctx_ref_step
  import tnv_pkg::*;
  import tnv_qctx_ref_pkg::*;
#(
    parameter int unsigned NumQ = 3
) (
    // State before the operation
    input tnv_ref_sq_t [NumQ-1:0] sq_state,
    input tnv_ref_cq_t [NumQ-1:0] cq_state,

    // Operation, with the result the block gave
    input logic op_valid,
    input tnv_qop_t op,
    input tnv_qerr_e seen_err,

    // Expected result
    output logic expect_ok,
    output tnv_qerr_e expect_err,
    output logic err_open,
    output logic [QcntW-1:0] expect_count,
    output logic [QptrW-1:0] expect_slot,
    output logic [HaddrW-1:0] expect_addr,
    output logic expect_wrap_split,
    output logic expect_phase,
    output logic [QptrW-1:0] expect_sqhd,
    output logic check_count,
    output logic check_slot,
    output logic check_phase,
    output logic check_sqhd,
    output logic check_avail,
    output logic [QcntW-1:0] expect_avail,
    output logic check_credit,
    output logic [QcntW-1:0] expect_credit,
    output logic post_room,

    // State after it, and the CQ it used
    output tnv_ref_sq_t [NumQ-1:0] sq_after,
    output tnv_ref_cq_t [NumQ-1:0] cq_after,
    output logic [QidW-1:0] cq_index
);

  // Operation classes
  logic sq_op;

  assign sq_op = (op.op == QopSqDoorbell) || (op.op == QopFetch) || (op.op == QopConsume) ||
      (op.op == QopRewind) || (op.op == QopPost) || (op.op == QopReserve) ||
      (op.op == QopUnreserve) || (op.op == QopDeleteSq);

  tnv_ref_sq_t sq_now;
  tnv_ref_cq_t cq_now;

  always_comb begin
    sq_now = sq_state[0];
    for (int unsigned q = 0; q < NumQ; q++) if (32'(op.sq) == q) sq_now = sq_state[q];
    cq_index = sq_op ? sq_now.cq : op.cq;
    if (op.op == QopCreateSq) cq_index = op.cq;
    if (op.op == QopClear && sq_now.valid) cq_index = sq_now.cq;
    cq_now = cq_state[0];
    for (int unsigned q = 0; q < NumQ; q++) if (32'(cq_index) == q) cq_now = cq_state[q];
  end

  // One operation
  tnv_ref_sq_t sq_new;
  tnv_ref_cq_t cq_new;
  logic [QcntW-1:0] fetch_room;
  logic [QcntW-1:0] fetch_n;
  logic [QcntW-1:0] fetch_need;
  logic [QcntW-1:0] sq_avail_now;
  logic [QcntW-1:0] cq_credit_now;
  logic [QcntW-1:0] block_left;
  logic [QcntW-1:0] wrap_left;
  logic sq_shown;
  logic cq_shown;

  always_comb begin
    sq_new = sq_now;
    cq_new = cq_now;
    expect_ok = 1'b1;
    expect_err = QerrNone;
    err_open = 1'b0;
    expect_count = '0;
    expect_slot = '0;
    expect_addr = '0;
    expect_wrap_split = 1'b0;
    expect_phase = 1'b0;
    expect_sqhd = '0;
    check_count = 1'b1;
    check_slot = 1'b0;
    check_phase = 1'b0;
    check_sqhd = 1'b0;
    sq_shown = 1'b0;
    cq_shown = 1'b0;
    post_room = 1'b1;

    sq_avail_now = used(sq_now.tail, sq_now.fetch_head, sq_now.size_m1);
    cq_credit_now = credit_of(cq_now);
    block_left = QcntW'(8) - QcntW'(sq_now.fetch_head[2:0]);
    wrap_left = QcntW'(sq_now.size_m1) + 1'b1 - QcntW'(sq_now.fetch_head);
    fetch_room = min2(block_left, wrap_left);
    fetch_need = op.pair ? QcntW'(2) : QcntW'(1);
    fetch_n = min2(min2(sq_avail_now, cq_credit_now), min2(op.limit, fetch_room));
    if (fetch_n < fetch_need) fetch_n = fetch_need;

    unique case (op.op)
      QopSqDoorbell: begin
        if (!sq_now.valid || sq_now.deleting || sq_now.fn != op.fn) begin
          expect_err = QerrInvalidDoorbell;
        end else if (op.value > sq_now.size_m1 ||
                     used(op.value, sq_now.fetch_head, sq_now.size_m1) < sq_avail_now) begin
          expect_err = QerrInvalidValue;
          sq_shown = 1'b1;
        end else if (sq_now.cons_head != sq_now.fetch_head &&
                     used(op.value, sq_now.cons_head, sq_now.size_m1) <
                     used(sq_now.tail, sq_now.cons_head, sq_now.size_m1)) begin
          // A tail between the consumed and fetch heads can go either way
          err_open = 1'b1;
          expect_err = seen_err;
          sq_shown = 1'b1;
          if (seen_err == QerrNone) sq_new.tail = op.value;
          else expect_ok = (seen_err == QerrInvalidValue);
        end else begin
          sq_new.tail = op.value;
          sq_shown = 1'b1;
        end
      end

      QopCqDoorbell: begin
        if (!cq_now.valid || cq_now.fn != op.fn) begin
          expect_err = QerrInvalidDoorbell;
        end else if (op.value > cq_now.size_m1 ||
                     used(op.value, cq_now.head, cq_now.size_m1) >
                     used(cq_now.tail, cq_now.head, cq_now.size_m1)) begin
          expect_err = QerrInvalidValue;
          cq_shown = 1'b1;
        end else begin
          cq_new.head = op.value;
          cq_shown = 1'b1;
        end
      end

      QopFetch: begin
        if (!sq_now.valid || !cq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone);
        end else if (sq_now.deleting || sq_avail_now < fetch_need) begin
          expect_err = QerrNoEffect;
          // An empty SQ whose CQ is also out of credit may report either
          if (cq_credit_now < fetch_need) begin
            err_open = 1'b1;
            expect_err = seen_err;
            expect_ok = (seen_err == QerrNoEffect) || (seen_err == QerrCqFull);
          end
        end else if (cq_credit_now < fetch_need) begin
          expect_err = QerrCqFull;
        end else begin
          expect_count = fetch_n;
          check_slot = 1'b1;
          expect_slot = sq_now.fetch_head;
          expect_addr = sq_now.base + (HaddrW'(sq_now.fetch_head) << 6);
          expect_wrap_split = op.pair && (wrap_left == QcntW'(1));
          sq_new.fetch_head = advance(sq_now.fetch_head, fetch_n, sq_now.size_m1);
          sq_new.inflight = sq_now.inflight + FlightBits'(fetch_n);
          cq_new.reserved = cq_now.reserved + fetch_n;
        end
        sq_shown = sq_now.valid;
        cq_shown = sq_now.valid && cq_now.valid;
      end

      QopConsume: begin
        if (!sq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone);
        end else begin
          sq_new.cons_head = advance(sq_now.cons_head, QcntW'(op.value), sq_now.size_m1);
          expect_count = flight(sq_new);
          check_sqhd = 1'b1;
          expect_sqhd = sq_new.cons_head;
          sq_shown = 1'b1;
          cq_shown = cq_now.valid;
        end
      end

      QopRewind: begin
        if (!sq_now.valid || !cq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone);
        end else if (op.value > sq_now.size_m1 ||
                     sq_now.fetch_head != advance(op.value, QcntW'(1), sq_now.size_m1)) begin
          expect_err = QerrNoEffect;
        end else begin
          sq_new.fetch_head = op.value;
          sq_new.inflight = sq_now.inflight - 1'b1;
          expect_count = flight(sq_new);
          cq_new.reserved = cq_now.reserved - 1'b1;
        end
        sq_shown = sq_now.valid;
        cq_shown = sq_now.valid && cq_now.valid;
      end

      QopPost: begin
        if (!sq_now.valid || !cq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone);
        end else begin
          check_slot = 1'b1;
          expect_slot = cq_now.tail;
          expect_addr = cq_now.base + (HaddrW'(cq_now.tail) << 4);
          check_phase = 1'b1;
          expect_phase = cq_now.phase;
          post_room = (used(cq_now.tail, cq_now.head, cq_now.size_m1) < QcntW'(cq_now.size_m1)) &&
              (cq_now.reserved != '0);
          check_sqhd = 1'b1;
          expect_sqhd = sq_now.cons_head;
          sq_new.inflight = sq_now.inflight - 1'b1;
          expect_count = flight(sq_new);
          cq_new.tail = advance(cq_now.tail, QcntW'(1), cq_now.size_m1);
          cq_new.reserved = cq_now.reserved - 1'b1;
          if (cq_now.tail == cq_now.size_m1) cq_new.phase = !cq_now.phase;
        end
        sq_shown = sq_now.valid;
        cq_shown = sq_now.valid && cq_now.valid;
      end

      QopReserve: begin
        if (!sq_now.valid || !cq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone) && (seen_err != QerrCqFull);
        end else if (cq_credit_now == '0) begin
          expect_err = QerrCqFull;
        end else begin
          cq_new.reserved = cq_now.reserved + 1'b1;
        end
        sq_shown = sq_now.valid;
        cq_shown = sq_now.valid && cq_now.valid;
      end

      QopUnreserve: begin
        if (!sq_now.valid || !cq_now.valid) begin
          err_open = 1'b1;
          expect_err = seen_err;
          expect_ok = (seen_err != QerrNone);
        end else begin
          cq_new.reserved = cq_now.reserved - 1'b1;
        end
        sq_shown = sq_now.valid;
        cq_shown = sq_now.valid && cq_now.valid;
      end

      QopCreateSq: begin
        if (sq_now.valid) begin
          expect_err = QerrInUse;
        end else if (!cq_now.valid) begin
          expect_err = QerrNoQueue;
        end else begin
          sq_new = '0;
          sq_new.valid = 1'b1;
          sq_new.fn = op.fn;
          sq_new.base = op.base;
          sq_new.size_m1 = op.qsize_m1;
          sq_new.cq = op.cq;
          sq_new.prio = op.prio;
          cq_new.attached = cq_now.attached + 1'b1;
          sq_shown = 1'b1;
          cq_shown = 1'b1;
        end
      end

      QopCreateCq: begin
        if (cq_now.valid) begin
          expect_err = QerrInUse;
        end else begin
          cq_new = '0;
          cq_new.valid = 1'b1;
          cq_new.fn = op.fn;
          cq_new.base = op.base;
          cq_new.size_m1 = op.qsize_m1;
          cq_new.phase = 1'b1;
          cq_new.vec = op.vec;
          cq_new.ien = op.ien;
          cq_shown = 1'b1;
        end
      end

      QopDeleteSq: begin
        if (!sq_now.valid) begin
          expect_err = QerrNoQueue;
        end else if (flight(sq_now) != '0) begin
          expect_err = QerrInUse;
          expect_count = flight(sq_now);
          sq_new.deleting = 1'b1;
          sq_shown = 1'b1;
          cq_shown = cq_now.valid;
        end else begin
          sq_new.valid = 1'b0;
          sq_new.deleting = 1'b0;
          if (cq_now.valid) cq_new.attached = cq_now.attached - 1'b1;
          cq_shown = cq_now.valid;
        end
      end

      QopDeleteCq: begin
        if (!cq_now.valid) begin
          expect_err = QerrNoQueue;
        end else if (cq_now.attached != '0) begin
          expect_err = QerrInUse;
          cq_shown = 1'b1;
        end else begin
          cq_new.valid = 1'b0;
        end
      end

      QopClear: begin
        sq_new.valid = 1'b0;
        sq_new.deleting = 1'b0;
        if (sq_now.valid && cq_index != op.cq) begin
          if (cq_now.valid) cq_new.attached = cq_now.attached - 1'b1;
        end else begin
          cq_new.valid = 1'b0;
        end
      end

      default: begin
        err_open = 1'b1;
        expect_err = seen_err;
      end
    endcase

    // State after the operation, for the queues the result may show
    check_avail = sq_shown && sq_new.valid;
    expect_avail = used(sq_new.tail, sq_new.fetch_head, sq_new.size_m1);
    check_credit = cq_shown && cq_new.valid;
    expect_credit = credit_of(cq_new);
  end

  // State after the operation
  logic sq_touched;

  assign sq_touched = sq_op || (op.op == QopCreateSq) || (op.op == QopClear);

  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      sq_after[q] = sq_state[q];
      cq_after[q] = cq_state[q];
      if (op_valid && sq_touched && 32'(op.sq) == q) sq_after[q] = sq_new;
      if (op_valid && 32'(cq_index) == q) cq_after[q] = cq_new;
    end
  end

endmodule
