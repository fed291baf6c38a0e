// Types shared by the submodules of tnv_cmd
package tnv_cmd_pkg;

  import tnv_pkg::*;

  // Both builds keep 32 fetch reads in flight of up to 8 SQEs
  localparam int unsigned EntW = 5;
  localparam int unsigned SlotOffW = 3;

  // The last stage finds its SQ's deleting flag in groups of 32 SQs
  localparam int unsigned SqGroupW = 5;
  localparam int unsigned SqGroupSize = 1 << SqGroupW;

  typedef enum logic [2:0] {
    KindIo,
    KindAdminHw,
    KindAdminFw,
    KindAer,
    KindRetry,
    KindFetchError
  } tnv_cmd_kind_e;

  // One SQE leaving the check pipeline
  typedef struct packed {
    tnv_sqe_t sqe;
    logic [FnW-1:0] fn;
    logic [QidW-1:0] sq;
    logic [EntW-1:0] entry;
    logic [SlotOffW-1:0] off;
    logic normal;
    logic first;
    logic last;
    logic at_tail;
    logic small_cq;
    tnv_cmd_kind_e kind;
    logic fuse_first;
    logic fuse_second;
    logic early_fail;
    logic fail;
    tnv_status_t status;
    tnv_dir_e dir;
    logic [LenW-1:0] len;
  } tnv_cmd_dec_t;

  // Command table word
  typedef struct packed {
    logic early_fail;
    logic fail;
    tnv_status_t status;
    logic [FnW-1:0] fn;
    logic admin;
    tnv_dir_e dir;
    logic [LenW-1:0] len;
    tnv_sqe_t sqe;
  } tnv_cmd_entry_t;

  // Admin command handed to the executor
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic [7:0] opc;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [63:0] dptr1;
  } tnv_cmd_admin_t;

  // Queue and vector range of one function, as the admin executor checks it.
  // The global number of the function's I/O queue q is io_base + q.
  typedef struct packed {
    logic [QidW-1:0] io_base;
    logic [QidW-1:0] io_count;
    logic [VecW-1:0] vec_base;
    logic [VecW-1:0] vec_count;
  } tnv_cmd_range_t;

  // Status made by the block; transfer errors and aborts can be retried
  function automatic tnv_status_t status_of(input logic [2:0] sct, input logic [7:0] sc);
    tnv_status_t status;
    status = '0;
    status.sct = sct;
    status.sc = sc;
    status.dnr = !(sct == SctGeneric && sc inside {ScSuccess, ScDataXferError, ScInternalError,
        ScAbortRequested, ScAbortSqDeleted, ScAbortFailedFused});
    return status;
  endfunction

endpackage
