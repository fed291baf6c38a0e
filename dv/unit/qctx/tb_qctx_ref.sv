// Reference model of the queue contexts, one operation at a time in acceptance order
package tb_qctx_ref_pkg;
  import tnv_pkg::*;

  typedef struct {
    bit valid;
    bit deleting;
    int fn;
    longint unsigned base;
    int size;
    int tail;
    int fetch_head;
    int cons_head;
    int cq;
    int prio;
    int inflight;
  } ref_sq_t;

  typedef struct {
    bit valid;
    int fn;
    longint unsigned base;
    int size;
    int tail;
    int head;
    bit phase;
    int credit;
    int vec;
    bit ien;
    int attached;
  } ref_cq_t;

  class tb_qctx_ref;
    ref_sq_t sqs[];
    ref_cq_t cqs[];

    function new(int num_q);
      sqs = new[num_q];
      cqs = new[num_q];
      clear_all();
    endfunction

    function void clear_all();
      foreach (sqs[i]) sqs[i] = '{default: 0};
      foreach (cqs[i]) cqs[i] = '{default: 0};
    endfunction

    function tb_qctx_ref copy();
      tb_qctx_ref other = new(sqs.size());
      other.sqs = sqs;
      other.cqs = cqs;
      return other;
    endfunction

    // Ring helpers
    static function int fwd(int from, int to, int size);
      return (to - from + size) % size;
    endfunction

    // Entries available to fetch
    function int avail(int q);
      return fwd(sqs[q].fetch_head, sqs[q].tail, sqs[q].size);
    endfunction

    function int posted(int c);
      return fwd(cqs[c].head, cqs[c].tail, cqs[c].size);
    endfunction

    function int reserved(int c);
      return cqs[c].size - 1 - cqs[c].credit - posted(c);
    endfunction

    function int unconsumed(int q);
      return fwd(sqs[q].cons_head, sqs[q].fetch_head, sqs[q].size);
    endfunction

    // The count in flight: commands whose entries are not yet written plus
    // slots fetched and not yet consumed
    function int flight(int q);
      return sqs[q].inflight + unconsumed(q);
    endfunction

    function bit sq_addressed(tnv_qop_e op);
      return !(op inside {QopCqDoorbell, QopCreateCq, QopDeleteCq});
    endfunction

    function bit cq_of_sq(tnv_qop_e op);
      return op inside {QopSqDoorbell, QopFetch, QopConsume, QopRewind, QopPost, QopReserve,
                        QopUnreserve, QopDeleteSq};
    endfunction

    // Apply one operation and return its result
    function tnv_qres_t apply(tnv_qop_t op, tnv_qsrc_e src);
      tnv_qres_t res;
      int q;
      int c;
      bit sq_seen;
      bit cq_named;
      bit cq_seen;

      res = '0;
      res.src = src;
      res.op = op.op;
      res.tag = op.tag;
      res.err = QerrNone;
      q = int'(op.sq);
      c = cq_of_sq(op.op) ? sqs[q].cq : int'(op.cq);
      if (op.op == QopClear && sqs[q].valid) c = sqs[q].cq;

      sq_seen = sqs[q].valid;
      if (op.op == QopSqDoorbell)
        sq_seen = sqs[q].valid && !sqs[q].deleting && sqs[q].fn == int'(op.fn);
      cq_seen = !(op.op == QopCqDoorbell) || (cqs[c].valid && cqs[c].fn == int'(op.fn));

      case (op.op)
        QopSqDoorbell: begin
          if (!sq_seen) res.err = QerrInvalidDoorbell;
          else if (int'(op.value) >= sqs[q].size) res.err = QerrInvalidValue;
          else if (fwd(
                  sqs[q].cons_head, int'(op.value), sqs[q].size
              ) < fwd(
                  sqs[q].cons_head, sqs[q].tail, sqs[q].size
              ))
            res.err = QerrInvalidValue;
          else sqs[q].tail = int'(op.value);
        end

        QopCqDoorbell: begin
          if (!cq_seen) res.err = QerrInvalidDoorbell;
          else if (int'(op.value) >= cqs[c].size) res.err = QerrInvalidValue;
          else if (fwd(cqs[c].head, int'(op.value), cqs[c].size) > posted(c))
            res.err = QerrInvalidValue;
          else begin
            cqs[c].credit += fwd(cqs[c].head, int'(op.value), cqs[c].size);
            cqs[c].head = int'(op.value);
          end
        end

        QopFetch: begin
          int need;
          int n;
          int block_room;
          int wrap_room;
          need = op.pair ? 2 : 1;
          if (!sqs[q].valid || !cqs[c].valid) res.err = QerrNoQueue;
          else if (sqs[q].deleting || avail(q) < need) res.err = QerrNoEffect;
          else if (cqs[c].credit < need) res.err = QerrCqFull;
          else begin
            block_room = 8 - (sqs[q].fetch_head % 8);
            wrap_room = sqs[q].size - sqs[q].fetch_head;
            n = avail(q);
            if (cqs[c].credit < n) n = cqs[c].credit;
            if (int'(op.limit) < n) n = int'(op.limit);
            if (block_room < n) n = block_room;
            if (wrap_room < n) n = wrap_room;
            if (n < need) n = need;
            res.count = QcntW'(n);
            res.slot = QptrW'(sqs[q].fetch_head);
            res.addr = sqs[q].base + 64 * longint'(sqs[q].fetch_head);
            res.wrap_split = (n > wrap_room);
            sqs[q].fetch_head = (sqs[q].fetch_head + n) % sqs[q].size;
            sqs[q].inflight += n;
            cqs[c].credit -= n;
          end
          if (sqs[q].valid) res.fn = FnW'(sqs[q].fn);
        end

        QopConsume: begin
          if (!sqs[q].valid) res.err = QerrNoQueue;
          else begin
            sqs[q].cons_head = (sqs[q].cons_head + int'(op.value)) % sqs[q].size;
            res.sqhd = QptrW'(sqs[q].cons_head);
            res.count = QcntW'(flight(q));
          end
        end

        QopRewind: begin
          if (!sqs[q].valid || !cqs[c].valid) res.err = QerrNoQueue;
          else if (int'(op.value) >= sqs[q].size ||
                   sqs[q].fetch_head != (int'(op.value) + 1) % sqs[q].size)
            res.err = QerrNoEffect;
          else begin
            sqs[q].fetch_head = int'(op.value);
            sqs[q].inflight -= 1;
            cqs[c].credit += 1;
            res.count = QcntW'(flight(q));
          end
        end

        QopPost: begin
          if (!sqs[q].valid || !cqs[c].valid) res.err = QerrNoQueue;
          else begin
            res.slot = QptrW'(cqs[c].tail);
            res.addr = cqs[c].base + 16 * longint'(cqs[c].tail);
            res.phase = cqs[c].phase;
            res.sqhd = QptrW'(sqs[q].cons_head);
            res.vec = VecW'(cqs[c].vec);
            res.ien = cqs[c].ien;
            res.fn = FnW'(sqs[q].fn);
            sqs[q].inflight -= 1;
            res.count = QcntW'(flight(q));
            cqs[c].tail += 1;
            if (cqs[c].tail == cqs[c].size) begin
              cqs[c].tail  = 0;
              cqs[c].phase = !cqs[c].phase;
            end
          end
        end

        QopReserve: begin
          if (!sqs[q].valid || !cqs[c].valid) res.err = QerrNoQueue;
          else if (cqs[c].credit == 0) res.err = QerrCqFull;
          else cqs[c].credit -= 1;
        end

        QopUnreserve: begin
          if (!sqs[q].valid || !cqs[c].valid) res.err = QerrNoQueue;
          else cqs[c].credit += 1;
        end

        QopCreateSq: begin
          res.fn = op.fn;
          if (sqs[q].valid) res.err = QerrInUse;
          else if (!cqs[c].valid) res.err = QerrNoQueue;
          else begin
            sqs[q] = '{
                valid: 1,
                deleting: 0,
                fn: int'(op.fn),
                base: op.base,
                size: int'(op.qsize_m1) + 1,
                tail: 0,
                fetch_head: 0,
                cons_head: 0,
                cq: c,
                prio: int'(op.prio),
                inflight: 0
            };
            cqs[c].attached += 1;
          end
        end

        QopCreateCq: begin
          if (cqs[c].valid) res.err = QerrInUse;
          else
            cqs[c] = '{
                valid: 1,
                fn: int'(op.fn),
                base: op.base,
                size: int'(op.qsize_m1) + 1,
                tail: 0,
                head: 0,
                phase: 1,
                credit: int'(op.qsize_m1),
                vec: int'(op.vec),
                ien: op.ien,
                attached: 0
            };
        end

        QopDeleteSq: begin
          if (!sqs[q].valid) res.err = QerrNoQueue;
          else if (flight(q) != 0) begin
            res.err = QerrInUse;
            res.count = QcntW'(flight(q));
            sqs[q].deleting = 1;
          end else begin
            sqs[q].valid = 0;
            if (cqs[c].valid) cqs[c].attached -= 1;
          end
        end

        QopDeleteCq: begin
          if (!cqs[c].valid) res.err = QerrNoQueue;
          else if (cqs[c].attached != 0) res.err = QerrInUse;
          else cqs[c].valid = 0;
        end

        // A live SQ leaves its own CQ, and the CQ named goes only if it is that one
        QopClear: begin
          if (sqs[q].valid && c != int'(op.cq)) begin
            if (cqs[c].valid) cqs[c].attached -= 1;
          end else begin
            cqs[c].valid = 0;
          end
          sqs[q].valid = 0;
          sqs[q].deleting = 0;
        end

        default: res.err = QerrNoEffect;
      endcase

      // State after the operation, for contexts the requester may see
      cq_named = cq_of_sq(op.op) ? sq_seen : 1'b1;
      if (sq_addressed(op.op)) res.sq = op.sq;
      if (cq_named) res.cq = QidW'(c);
      if (sq_addressed(op.op) && sqs[q].valid && sq_seen) begin
        res.sq_avail = QcntW'(avail(q));
        res.prio = 2'(sqs[q].prio);
      end
      if (op.op == QopCreateSq && sqs[q].valid) begin
        res.sq_avail = QcntW'(avail(q));
        res.prio = 2'(sqs[q].prio);
      end
      if (cq_named && cqs[c].valid && cq_seen) res.cq_credit = QcntW'(cqs[c].credit);
      return res;
    endfunction
  endclass

endpackage
