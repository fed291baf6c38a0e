// Queue state of the reference model and its ring arithmetic
package tnv_qctx_ref_pkg;
  import tnv_pkg::*;

  localparam int unsigned ResW = QcntW;
  localparam int unsigned FlightBits = TagW + 1;
  localparam int unsigned AttachBits = QidW + 1;

  typedef struct packed {
    logic valid;
    logic deleting;
    logic [FnW-1:0] fn;
    logic [HaddrW-1:0] base;
    logic [QptrW-1:0] size_m1;
    logic [QptrW-1:0] tail;
    logic [QptrW-1:0] fetch_head;
    logic [QptrW-1:0] cons_head;
    logic [QidW-1:0] cq;
    logic [1:0] prio;
    logic [FlightBits-1:0] inflight;
  } tnv_ref_sq_t;

  typedef struct packed {
    logic valid;
    logic [FnW-1:0] fn;
    logic [HaddrW-1:0] base;
    logic [QptrW-1:0] size_m1;
    logic [QptrW-1:0] tail;
    logic [QptrW-1:0] head;
    logic phase;
    logic [ResW-1:0] reserved;
    logic [VecW-1:0] vec;
    logic ien;
    logic [AttachBits-1:0] attached;
  } tnv_ref_cq_t;

  // Ring helpers, counts in entries
  function automatic logic [QcntW-1:0] used(input logic [QptrW-1:0] to, input logic [QptrW-1:0] from,
                                            input logic [QptrW-1:0] size_m1);
    logic [QcntW-1:0] size;
    size = QcntW'(size_m1) + 1'b1;
    if (to >= from) return QcntW'(to) - QcntW'(from);
    return QcntW'(to) + size - QcntW'(from);
  endfunction

  // The block's count in flight: commands whose entries are not yet written,
  // which the model keeps, plus slots fetched and not yet consumed
  function automatic logic [QcntW-1:0] flight(input tnv_ref_sq_t q);
    return QcntW'(q.inflight) + used(q.fetch_head, q.cons_head, q.size_m1);
  endfunction

  function automatic logic [QptrW-1:0] advance(input logic [QptrW-1:0] ptr, input logic [QcntW-1:0] n,
                                               input logic [QptrW-1:0] size_m1);
    logic [QcntW:0] sum;
    logic [QcntW:0] size;
    size = (QcntW + 1)'(size_m1) + 1'b1;
    sum = (QcntW + 1)'(ptr) + (QcntW + 1)'(n);
    if (sum >= size) sum = sum - size;
    return QptrW'(sum);
  endfunction

  function automatic logic [QcntW-1:0] credit_of(input tnv_ref_cq_t c);
    return QcntW'(c.size_m1) - used(c.tail, c.head, c.size_m1) - c.reserved;
  endfunction

  function automatic logic [QcntW-1:0] min2(input logic [QcntW-1:0] a, input logic [QcntW-1:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
