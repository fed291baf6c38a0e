// Deferred walks. Transfers that cannot take a walk context yet wait here.
// Each function holds at most Share entries, and the oldest entry that can
// start does, so a function at its walk cap never holds up the others. A
// segment walk also waits for the segment walk cap, which a plain walk of
// its function may pass. The transfer records sit in a RAM and the order,
// functions and counts in flops.
module tnv_dptr_defer
  import tnv_pkg::*;
  import tnv_dptr_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned Depth = 16,
    parameter int unsigned InFlight = XferInFlight,
    localparam int unsigned NumFn = Cfg.num_fn,
    localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1,
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic any_free,
    input logic seg_room,
    input logic [NumFn-1:0] fn_room,
    input logic push,
    input logic push_seg,
    input tnv_xfer_t push_xfer,
    output logic room,
    output logic [NumFn-1:0] fn_share_room,
    output logic [NumFn-1:0] fn_take_room,
    output logic [NumFn-1:0] fn_waiting,
    output logic start,
    output logic [FnIdxW-1:0] start_fn,
    output logic start_seg,
    output tnv_xfer_t start_xfer,
    output start_fields_t start_fields_q
);

  // Half the entries per function once there are several
  localparam int unsigned Share = (NumFn > 1) ? Depth / 2 : Depth;
  localparam int unsigned ShareW = $clog2(Share + 1);

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and ignores fn
  function automatic logic [FnIdxW-1:0] fn_index(input logic [FnW-1:0] fn);
    return (NumFn > 1) ? FnIdxW'(fn) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry state. older_q[e][k] is set while entry k was pushed before entry e.
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] seg_q;
  logic [FnIdxW-1:0] fn_q[Depth];
  logic [Depth-1:0] older_q[Depth];
  logic [ShareW-1:0] fn_count_q[NumFn];

  // Free entry, lowest first
  logic [Depth-1:0] free_first;
  logic [IdxW-1:0] free_idx;
  logic [FnIdxW-1:0] push_fn;

  assign free_first = ~valid_q & ~(~valid_q - 1'b1);
  assign room = (valid_q != '1);
  assign push_fn = fn_index(push_xfer.fn);

  always_comb begin
    free_idx = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (free_first[e]) free_idx = IdxW'(e);
    end
  end

  // Oldest entry whose function may take a walk
  logic [Depth-1:0] startable;
  logic [Depth-1:0] pick;
  logic [IdxW-1:0] pick_idx;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      startable[e] = valid_q[e] && fn_room[fn_q[e]] && (seg_room || !seg_q[e]);
    end
    for (int unsigned e = 0; e < Depth; e++) begin
      pick[e] = startable[e] && ((older_q[e] & startable) == '0);
    end
  end

  always_comb begin
    pick_idx = '0;
    start_fn = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      pick_idx = pick_idx | (IdxW'(e) & {IdxW{pick[e]}});
      start_fn = start_fn | (fn_q[e] & {FnIdxW{pick[e]}});
    end
  end

  assign start = enable && any_free && (startable != '0);
  assign start_seg = ((seg_q & pick) != '0);

  // Per-function flags for the transfer channel. fn_take_room keeps room for
  // every transfer tnv_cmd may have sent on it.
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_share_room[f] = (fn_count_q[f] < ShareW'(Share));
      fn_take_room[f] = (32'(fn_count_q[f]) + InFlight <= Share);
      fn_waiting[f] = (fn_count_q[f] != '0);
    end
  end

  // Entry update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      seg_q   <= '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        fn_q[e] <= '0;
        older_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (start && pick[e]) valid_q[e] <= 1'b0;
        if (push && free_first[e]) begin
          valid_q[e] <= 1'b1;
          seg_q[e] <= push_seg;
          fn_q[e] <= push_fn;
          older_q[e] <= valid_q & ~(start ? pick : '0);
        end else begin
          older_q[e] <= older_q[e] & ~(push ? free_first : '0) & ~(start ? pick : '0);
        end
      end
    end
  end

  // Entries per function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) fn_count_q[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        logic up;
        logic down;
        up   = push && push_fn == FnIdxW'(f);
        down = start && start_fn == FnIdxW'(f);
        if (up && !down) fn_count_q[f] <= fn_count_q[f] + 1'b1;
        else if (down && !up) fn_count_q[f] <= fn_count_q[f] - 1'b1;
      end
    end
  end

  // The fields that the walk start decodes are kept in flops as well and
  // registered at the start. Taking them from the RAM put the wrapper's
  // output select in front of the start's page arithmetic.
  start_fields_t fields_q[Depth];
  start_fields_t pick_fields;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < Depth; e++) begin
      if (push && free_first[e]) fields_q[e] <= start_fields(push_xfer);
    end
  end

  always_comb begin
    pick_fields = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      pick_fields =
          start_fields_t'(pick_fields | (fields_q[e] & {$bits(start_fields_t) {pick[e]}}));
    end
  end

  always_ff @(posedge clk) begin
    if (start) start_fields_q <= pick_fields;
  end

  // Transfer records, read in the start cycle and used in the next
  tnv_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(tnv_xfer_t))
  ) u_records (
      .clk(clk),
      .re(start),
      .raddr(pick_idx),
      .rdata(start_xfer),
      .we(push),
      .waddr(free_idx),
      .wdata(push_xfer)
  );

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> room && fn_share_room[push_fn]);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  a_start_picks :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pick != '0);
  a_order_acyclic :
  assert property (@(posedge clk) disable iff (!rst_n) startable != '0 |-> pick != '0);

  // One bit a function, checked by a single assertion
  logic [NumFn-1:0] share_over;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) share_over[f] = fn_count_q[f] > ShareW'(Share);
  end

  a_share :
  assert property (@(posedge clk) disable iff (!rst_n) share_over == '0);

  // Within a function, no entry starts ahead of an older one, except a plain
  // walk ahead of segment walks held by their cap
  logic [Depth-1:0] order_break;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      order_break[e] = 1'b0;
      for (int unsigned k = 0; k < Depth; k++) begin
        if (pick[e] && older_q[e][k] && valid_q[k] && fn_q[k] == fn_q[e] &&
            (seg_room || !seg_q[k])) begin
          order_break[e] = 1'b1;
        end
      end
    end
  end

  a_fn_order :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> order_break == '0);

  logic start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= 1'b0;
    else start_q <= start;
  end

  a_fields_match :
  assert property (@(posedge clk) disable iff (!rst_n) start_q |-> start_fields_q == start_fields(
      start_xfer
  ));

  // One bit an entry, checked by a single assertion
  logic [Depth-1:0] older_bad;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      older_bad[e] = valid_q[e] && !((older_q[e] & ~valid_q) == '0 && !older_q[e][e]);
    end
  end

  a_older_valid :
  assert property (@(posedge clk) disable iff (!rst_n) older_bad == '0);
`endif

endmodule
