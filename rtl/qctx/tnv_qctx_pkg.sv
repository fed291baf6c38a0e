// Queue context words and ring arithmetic of tnv_qctx
package tnv_qctx_pkg;
  import tnv_pkg::*;

  // Queues are page aligned, so we keep only the page number of the base
  localparam int unsigned PageW = 12;
  localparam int unsigned QbaseW = HaddrW - PageW;
  localparam int unsigned FlightW = TagW + 1;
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

  // Distance from b forward to a on a ring of size_m1 + 1 entries
  function automatic logic [QptrW-1:0] ring_diff(
      input logic [QptrW-1:0] a, input logic [QptrW-1:0] b, input logic [QptrW-1:0] size_m1);
    logic [QptrW:0] size;
    logic [QptrW:0] diff;
    size = {1'b0, size_m1} + 1'b1;
    diff = {1'b0, a} - {1'b0, b};
    if (a < b) diff = diff + size;
    return diff[QptrW-1:0];
  endfunction

  // Pointer a moved forward by n entries on the same ring
  function automatic logic [QptrW-1:0] ring_add(
      input logic [QptrW-1:0] a, input logic [QptrW-1:0] n, input logic [QptrW-1:0] size_m1);
    logic [QptrW:0] sum;
    sum = {1'b0, a} + {1'b0, n};
    if (sum > {1'b0, size_m1}) sum = sum - {1'b0, size_m1} - 1'b1;
    return sum[QptrW-1:0];
  endfunction

  // Counts above one fetch are all the same to the fetch minimum
  function automatic logic [FetchW-1:0] fetch_cap(input logic [QcntW-1:0] n);
    return (n > QcntW'(FetchMax)) ? FetchMax : n[FetchW-1:0];
  endfunction

  function automatic logic [FetchW-1:0] fetch_min(input logic [FetchW-1:0] a,
                                                  input logic [FetchW-1:0] b);
    return (a < b) ? a : b;
  endfunction

endpackage
