// Function map entries and the queue and vector numbering that every unit shares
package tnv_fn_pkg;
  import tnv_pkg::*;

  // Owner of a global MSI-X vector, and whether it is the owner's vector 0
  typedef struct packed {
    logic valid;
    logic first;
    logic [FnW-1:0] fn;
  } tnv_vec_owner_t;

  localparam int unsigned FnDefaultIoQueues = 64;
  localparam int unsigned FnDefaultVectors = 65;

  // Cycles from the unit state a busy level describes to the level tnv_rst
  // waits on: one register in the unit or at the top of tnv_rst, and one more
  // in tnv_rst
  localparam int unsigned FnLevelDelay = 2;

  /* verilator lint_off UNUSEDSIGNAL */  // each function reads a few fields of its arguments
  function automatic int unsigned min_count(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  // Reset entry: function 0 holds the first queues and vectors and every tag.
  // In the client build this is the whole controller.
  function automatic tnv_be_fn_t fn_reset_entry(input tnv_cfg_t cfg, input int unsigned f);
    tnv_be_fn_t entry;
    entry = '0;
    if (f == 0) begin
      entry.io_q_count = QidW'(min_count(FnDefaultIoQueues, cfg.num_q - cfg.num_fn));
      entry.vec_count = VecW'(min_count(FnDefaultVectors, cfg.num_vec));
      entry.tag_quota = (TagW + 1)'(cfg.num_tags);
      entry.valid = 1'b1;
    end
    return entry;
  endfunction

  function automatic tnv_vec_owner_t vec_reset_owner(input tnv_cfg_t cfg, input int unsigned v);
    tnv_vec_owner_t owner;
    owner = '0;
    owner.valid = (v < min_count(FnDefaultVectors, cfg.num_vec));
    owner.first = (v == 0);
    return owner;
  endfunction

  // Queue id y of function f: the admin queue is global f, and I/O queue y
  // is num_fn + io_q_base + y - 1
  function automatic logic [QidW-1:0] fn_global_q(input int unsigned num_fn,
                                                  input tnv_be_fn_t entry, input logic [FnW-1:0] f,
                                                  input logic [15:0] qid);
    if (qid == '0) return QidW'(f);
    return QidW'(num_fn) + entry.io_q_base + QidW'(qid) - QidW'(1);
  endfunction

  function automatic logic fn_io_q_owned(input tnv_be_fn_t entry, input logic [15:0] qid);
    return entry.valid && (qid != '0) && (qid <= 16'(entry.io_q_count));
  endfunction

  // Queue id seen by the host for a global queue of the function
  function automatic logic [15:0] fn_local_q(input int unsigned num_fn, input tnv_be_fn_t entry,
                                             input logic [QidW-1:0] q);
    if (32'(q) < num_fn) return 16'h0;
    return 16'(q) - 16'(num_fn) - 16'(entry.io_q_base) + 16'h1;
  endfunction

  function automatic logic [VecW-1:0] fn_global_vec(input tnv_be_fn_t entry,
                                                    input logic [15:0] vec);
    return entry.vec_base + VecW'(vec);
  endfunction

  function automatic logic fn_vec_owned(input tnv_be_fn_t entry, input logic [15:0] vec);
    return entry.valid && (vec < 16'(entry.vec_count));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
