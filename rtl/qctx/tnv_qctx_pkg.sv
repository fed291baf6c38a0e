// Queue context words and ring arithmetic of tnv_qctx
package tnv_qctx_pkg;
  import tnv_pkg::*;

  // Queues are page aligned, so we keep only the page number of the base
  localparam int unsigned PageW = 12;
  localparam int unsigned QbaseW = HaddrW - PageW;
  // Each fetched SQE counts twice in flight, once until its entry is written and
  // once until its CONSUME is taken, so a Delete passes neither
  localparam int unsigned FlightW = TagW + 2;
  localparam int unsigned AttachW = QidW + 1;
  localparam int unsigned FetchW = 4;
  localparam int unsigned BlockW = 3;
  localparam int unsigned SqeShift = 6;
  localparam int unsigned CqeShift = 4;

  localparam logic [FetchW-1:0] FetchMax = FetchW'(8);

  typedef struct packed {
    logic valid;
    logic deleting;
    logic [FnW-1:0] fn;
    logic [QbaseW-1:0] base;
    logic [QptrW-1:0] size_m1;
    logic [QptrW-1:0] tail;
    logic [QptrW-1:0] fetch_head;
    logic [QptrW-1:0] cons_head;
    logic [QptrW-1:0] avail;
    logic [QidW-1:0] cq;
    logic [1:0] prio;
    logic [FlightW-1:0] inflight;
  } tnv_sq_ctx_t;

  typedef struct packed {
    logic valid;
    logic [FnW-1:0] fn;
    logic [QbaseW-1:0] base;
    logic [QptrW-1:0] size_m1;
    logic [QptrW-1:0] tail;
    logic [QptrW-1:0] head;
    logic phase;
    logic [QptrW-1:0] credit;
    logic [VecW-1:0] vec;
    logic ien;
    logic [AttachW-1:0] attached;
  } tnv_cq_ctx_t;

  // Result of the compute stage; the entry address is added one stage later
  typedef struct packed {
    tnv_qerr_e err;
    logic [QidW-1:0] sq;
    logic [QidW-1:0] cq;
    logic [FnW-1:0] fn;
    logic [QcntW-1:0] count;
    logic [QptrW-1:0] slot;
    logic addr_en;
    logic addr_sqe;
    logic [QbaseW-1:0] addr_base;
    logic wrap_split;
    logic phase;
    logic [QptrW-1:0] sqhd;
    logic [VecW-1:0] vec;
    logic ien;
    logic [1:0] prio;
    logic [QptrW-1:0] sq_avail;
    logic [QptrW-1:0] cq_credit;
  } tnv_qctx_res_t;

  localparam int unsigned SqCtxW = $bits(tnv_sq_ctx_t);
  localparam int unsigned CqCtxW = $bits(tnv_cq_ctx_t);

  // Distance from b forward to a on a ring of size_m1 + 1 entries. Both sums are
  // formed side by side and the borrow picks one.
  function automatic logic [QptrW-1:0] ring_diff(
      input logic [QptrW-1:0] a, input logic [QptrW-1:0] b, input logic [QptrW-1:0] size_m1);
    logic [QptrW:0] plain;
    logic [QptrW-1:0] wrapped;
    plain = {1'b0, a} - {1'b0, b};
    wrapped = a - b + size_m1 + QptrW'(1);
    return plain[QptrW] ? wrapped : plain[QptrW-1:0];
  endfunction

  // Pointer a moved forward by n entries on the same ring, at most once round it
  function automatic logic [QptrW-1:0] ring_add(
      input logic [QptrW-1:0] a, input logic [QptrW-1:0] n, input logic [QptrW-1:0] size_m1);
    logic [QptrW-1:0] sum;
    logic [QptrW+1:0] over;
    sum = a + n;
    over = {2'b00, a} + {2'b00, n} - {2'b00, size_m1} - 1'b1;
    return over[QptrW+1] ? sum : over[QptrW-1:0];
  endfunction

  // Whether x lies at or past y going forward from base, for x and y on the ring
  function automatic logic ring_at_or_past(
      input logic [QptrW-1:0] x, input logic [QptrW-1:0] y, input logic [QptrW-1:0] base);
    logic x_wrapped;
    logic y_wrapped;
    x_wrapped = (x < base);
    y_wrapped = (y < base);
    if (x_wrapped == y_wrapped) return x >= y;
    return x_wrapped;
  endfunction

  // Counter c plus the distance from b forward to a, as one sum each way round
  function automatic logic [QptrW-1:0] ring_count_add(
      input logic [QptrW-1:0] c, input logic [QptrW-1:0] a, input logic [QptrW-1:0] b,
      input logic [QptrW-1:0] size_m1);
    logic [QptrW-1:0] plain;
    logic [QptrW-1:0] wrapped;
    plain = c + a - b;
    wrapped = c + a - b + size_m1 + QptrW'(1);
    return (a < b) ? wrapped : plain;
  endfunction

  // Counts above one fetch are all the same to the fetch minimum
  function automatic logic [FetchW-1:0] fetch_cap(input logic [QcntW-1:0] n);
    logic above;
    above = (|n[QcntW-1:FetchW]) || (n[FetchW-1] && (|n[FetchW-2:0]));
    return above ? FetchMax : n[FetchW-1:0];
  endfunction

  // Sums with a fetch count, which arrives late: the upper bits are stepped
  // beside the count and a carry from the low bits picks them
  function automatic logic [QptrW-1:0] add_small(input logic [QptrW-1:0] x,
                                                 input logic [FetchW-1:0] n);
    logic [FetchW:0] low;
    logic [QptrW-FetchW-1:0] high;
    low = {1'b0, x[FetchW-1:0]} + {1'b0, n};
    high = x[QptrW-1:FetchW] + 1'b1;
    return low[FetchW] ? {high, low[FetchW-1:0]} : {x[QptrW-1:FetchW], low[FetchW-1:0]};
  endfunction

  // An in-flight count raised by twice a fetch count: the fetch count is
  // added one bit up, in the same way
  function automatic logic [FlightW-1:0] flight_add(input logic [FlightW-1:0] x,
                                                    input logic [FetchW-1:0] n);
    logic [FlightW-2:0] half;
    half = (FlightW - 1)'(add_small(QptrW'(x[FlightW-1:1]), n));
    return {half, x[0]};
  endfunction

  function automatic logic [QptrW-1:0] sub_small(input logic [QptrW-1:0] x,
                                                 input logic [FetchW-1:0] n);
    logic [FetchW:0] low;
    logic [QptrW-FetchW-1:0] high;
    low = {1'b0, x[FetchW-1:0]} - {1'b0, n};
    high = x[QptrW-1:FetchW] - 1'b1;
    return low[FetchW] ? {high, low[FetchW-1:0]} : {x[QptrW-1:FetchW], low[FetchW-1:0]};
  endfunction

  // Pointer a moved forward by a fetch count, with the room before the wrap
  // worked out beside the count
  function automatic logic [QptrW-1:0] ring_add_small(
      input logic [QptrW-1:0] a, input logic [FetchW-1:0] n, input logic [QptrW-1:0] size_m1);
    logic [QptrW-1:0] to_end;
    logic [FetchW-1:0] past_end;
    logic wrap;
    to_end = size_m1 - a;
    past_end = n - to_end[FetchW-1:0] - FetchW'(1);
    wrap = (to_end[QptrW-1:FetchW] == '0) && (to_end[FetchW-1:0] < n);
    return wrap ? QptrW'(past_end) : add_small(a, n);
  endfunction

  function automatic logic [FetchW-1:0] fetch_min(input logic [FetchW-1:0] a,
                                                  input logic [FetchW-1:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
