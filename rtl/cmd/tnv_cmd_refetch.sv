// Refetches of SQE slots whose read failed, one SQE a read. Requests go out
// lowest fetch table entry and slot first, and the refetches in flight are
// kept in issue order, since their beats come back in that order. The same
// channel carries the notice of a REWIND (count 0), which tnv_arb takes once
// no FETCH of the SQ is out and then holds the SQ's fetch until the result.
module tnv_cmd_refetch
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumEnt = Cfg.fetch_reads,
    localparam int unsigned EntW = $clog2(NumEnt),
    localparam int unsigned OffW = $clog2(Cfg.fetch_max),
    localparam int unsigned SlotsW = Cfg.fetch_max
) (
    input logic clk,
    input logic rst_n,

    // Fetch table entries
    input logic [NumEnt-1:0] ent_valid,
    input logic [SlotsW-1:0] ent_need[NumEnt],
    input logic [NumEnt-1:0] ent_wrap,
    input logic [QptrW-1:0] ent_slot[NumEnt],
    input logic [HaddrW-7:0] ent_base[NumEnt],
    input logic [QidW-1:0] ent_sq[NumEnt],
    input logic [FnW-1:0] ent_fn[NumEnt],

    // REWIND notice of a fetch table entry, and its send
    input logic notice_valid,
    input logic [EntW-1:0] notice_entry,
    output logic notice_load,
    output logic notice_sent,
    output logic [EntW-1:0] notice_sent_entry,

    // Slot taken for a refetch
    output logic pick_load,
    output logic [EntW-1:0] pick_entry,
    output logic [OffW-1:0] pick_off,

    // Oldest refetch in flight
    output logic pend_valid,
    input logic pend_pop,
    output logic [EntW-1:0] pend_entry,
    output logic [OffW-1:0] pend_off,

    // Requests to tnv_arb
    output logic refetch_valid,
    input logic refetch_ready,
    output tnv_fetch_req_t refetch_req
);

  localparam int unsigned PendDepth = 8;

  typedef struct packed {
    logic [EntW-1:0] entry;
    logic [OffW-1:0] off;
  } pend_t;

  // Request with the entry of a notice, so that the notice counts as sent
  // only when tnv_arb takes it
  typedef struct packed {
    tnv_fetch_req_t req;
    logic notice;
    logic [EntW-1:0] entry;
  } out_t;

  logic pend_in_ready;

  // Lowest entry and slot first. The pick is registered with its entry's base
  // before the address is added, so neither the search nor the table read
  // meets an adder.
  logic refetch_pick;
  logic pick_valid;
  logic [EntW-1:0] pick_entry_q;
  logic [OffW-1:0] pick_off_q;
  logic [QptrW-1:0] pick_slot_q;
  logic [HaddrW-7:0] pick_base_q;
  logic refetch_load;
  logic refetch_sent;

  always_comb begin
    refetch_pick = 1'b0;
    pick_entry   = '0;
    for (int j = NumEnt - 1; j >= 0; j--) begin
      if (ent_valid[j] && ent_need[j] != '0) begin
        refetch_pick = 1'b1;
        pick_entry   = EntW'(j);
      end
    end
    pick_off = '0;
    for (int s = SlotsW - 1; s >= 0; s--) begin
      if (ent_need[pick_entry][s]) pick_off = OffW'(s);
    end
  end

  // The address is added a cycle after the pick, so a pick waits a cycle
  // before it can leave. That matches tnv_arb, which takes a refetch every
  // other cycle at most.
  logic pick_fresh_q;
  logic [HaddrW-1:0] pick_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pick_fresh_q <= 1'b0;
    else pick_fresh_q <= pick_load;
  end

  always_ff @(posedge clk) begin
    pick_addr_q <= {pick_base_q, 6'b0} + HaddrW'({pick_slot_q, 6'b0});
  end

  // A notice goes first, since its REWIND holds up the SQ. Requests wait in
  // a skid buffer whose room comes from flops, which keeps refetch_ready off
  // the pick and the fetch table.
  logic out_room;
  out_t out_load;
  out_t out_head;

  assign refetch_sent = refetch_valid && refetch_ready;
  assign notice_load = out_room && notice_valid;
  assign refetch_load = out_room && pick_valid && !pick_fresh_q && pend_in_ready && !notice_valid;
  assign notice_sent = refetch_sent && out_head.notice;
  assign notice_sent_entry = out_head.entry;
  assign pick_load = (!pick_valid || refetch_load) && refetch_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_entry_q <= '0;
      pick_off_q <= '0;
      pick_slot_q <= '0;
      pick_base_q <= '0;
    end else if (pick_load) begin
      pick_valid <= 1'b1;
      pick_entry_q <= pick_entry;
      pick_off_q <= pick_off;
      pick_slot_q <= (ent_wrap[pick_entry] && pick_off != '0) ? '0
          : ent_slot[pick_entry] + QptrW'(pick_off);
      pick_base_q <= ent_base[pick_entry];
    end else if (refetch_load) begin
      pick_valid <= 1'b0;
    end
  end

  always_comb begin
    out_load = '0;
    if (notice_valid) begin
      out_load.req.count = 4'd0;
      out_load.req.sq = ent_sq[notice_entry];
      out_load.req.fn = ent_fn[notice_entry];
      out_load.notice = 1'b1;
      out_load.entry = notice_entry;
    end else begin
      out_load.req.addr = pick_addr_q;
      out_load.req.count = 4'd1;
      out_load.req.sq = ent_sq[pick_entry_q];
      out_load.req.slot = pick_slot_q;
      out_load.req.fn = ent_fn[pick_entry_q];
      out_load.entry = pick_entry_q;
    end
  end

  tnv_skid #(
      .data_t(out_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(notice_load || refetch_load),
      .in_ready(out_room),
      .in_data(out_load),
      .out_valid(refetch_valid),
      .out_ready(refetch_ready),
      .out_data(out_head)
  );

  assign refetch_req = out_head.req;

  // Refetches in flight, answered in issue order. Each is queued as it is
  // loaded into the skid buffer, where the room was checked, so a load
  // and the send of the one before cannot both take the last place.
  logic pend_push;
  pend_t pend_push_data;
  pend_t pend_head;
  logic [$clog2(PendDepth+1)-1:0] pend_count_unused;

  assign pend_push = refetch_load;
  assign pend_push_data = '{entry: pick_entry_q, off: pick_off_q};
  assign pend_entry = pend_head.entry;
  assign pend_off = pend_head.off;

  tnv_fifo #(
      .data_t(pend_t),
      .Depth (PendDepth)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pend_push),
      .in_ready(pend_in_ready),
      .in_data(pend_push_data),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data(pend_head),
      .count(pend_count_unused)
  );

`ifndef SYNTHESIS
  a_refetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      refetch_valid && !refetch_ready |=> refetch_valid && $stable(
      refetch_req
  ));
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push |-> pend_in_ready);
  a_notice_open :
  assert property (@(posedge clk) disable iff (!rst_n) notice_load |-> ent_valid[notice_entry]);
  a_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n) pick_load |-> ent_valid[pick_entry]);
  a_pick_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      refetch_load |-> pick_addr_q == {pick_base_q, 6'b0} + HaddrW'({pick_slot_q, 6'b0}));
  a_pick_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      refetch_load |-> pick_base_q == ent_base[pick_entry_q]);
`endif

endmodule
