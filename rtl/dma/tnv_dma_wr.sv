// Host write engine on the single write ID.
// Mover bursts wait in the burst buffer until their last beat is in, so a
// burst fed slowly by the data buffer never holds completion entries and MSI-X
// messages behind its AW. Picks go out in order, with every AW sent before its
// W beats. Two order queues follow the AWs: one steers W beats, the other
// matches B responses back to their sources. Transfer end tokens from the
// mover ride the B queue so that a transfer is reported only after every
// earlier write has its response.
module tnv_dma_wr
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type host_req_t = tnv_host_req_t,
    parameter type host_rsp_t = tnv_host_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output host_req_t host_req,
    /* verilator lint_off UNUSEDSIGNAL */  // read channels belong to the read engine
    input host_rsp_t host_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.num_fn-1:0] fn_gate,
    input logic mv_aw_valid,
    output logic mv_aw_ready,
    input dma_hwr_burst_t mv_aw,
    input logic mv_w_valid,
    output logic mv_w_ready,
    input dma_wbeat_t mv_w,
    output logic mv_done_valid,
    input logic mv_done_ready,
    output tnv_xdone_t mv_done,
    input logic hwr_valid,
    output logic hwr_ready,
    input tnv_hwr_req_t hwr_req,
    output logic hwr_rsp_valid,
    output tnv_hwr_rsp_t hwr_rsp,
    output logic idle,
    output logic [Cfg.num_fn-1:0] fn_busy
);

  // Picks stay in the B order queue until their response retires, and
  // bursts are picked only once their data is in, so 16 places there would
  // stall the W channel behind the responses of 4 KiB Reads. The W order
  // queue frees its place at the last beat and keeps 16.
  localparam int unsigned OrderDepth = 32;
  localparam int unsigned WOrderDepth = 16;
  localparam int unsigned NumFn = Cfg.num_fn;
  // A burst counts for its function from the burst buffer's intake, which
  // holds up to 16 items, to its retire
  localparam int unsigned CountW = $clog2(OrderDepth + 16 + 1);

  typedef enum logic [1:0] {
    KindBurst = 2'd0,
    KindEntry = 2'd1,
    KindToken = 2'd2
  } kind_e;

  typedef struct packed {
    logic from_mover;
    logic [BurstLenW-1:0] last_beat;
    logic drop;
  } worder_t;

  typedef struct packed {
    kind_e kind;
    logic [WalkW-1:0] walk;
    logic local_err;
    logic msi;
    logic [FnW-1:0] fn;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } border_t;

  // Entry and message data in their byte lanes
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } entry_w_t;

  logic [31:0] gate_pad;
  logic pick_mover;
  logic pick_entry;
  logic pick;
  logic pick_gated;
  logic aw_slot_free;
  logic aw_valid_q;
  tnv_host_ax_t aw_q;
  logic worder_ready;
  logic border_ready;
  logic entry_w_ready;
  logic last_pick_entry;
  logic [FnW-1:0] pick_fn;

  assign gate_pad = 32'(fn_gate);
  assign aw_slot_free = !aw_valid_q || host_rsp.aw_ready;

  // Burst buffer
  logic mv_head_valid;
  logic mv_head_ready;
  dma_hwr_burst_t mv_head;
  logic mv_head_drop;
  logic mv_head_discard;
  logic mv_beat_valid;
  logic mv_beat_ready;
  dma_wbeat_t mv_beat;
  logic buf_idle;
  logic mv_take;

  assign mv_take = mv_aw_valid && mv_aw_ready && !mv_aw.token;

  tnv_dma_wr_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_aw_valid(mv_aw_valid),
      .in_aw_ready(mv_aw_ready),
      .in_aw(mv_aw),
      .in_drop(gate_pad[mv_aw.fn] && !mv_aw.token),
      .in_w_valid(mv_w_valid),
      .in_w_ready(mv_w_ready),
      .in_w(mv_w),
      .out_aw_valid(mv_head_valid),
      .out_aw_ready(mv_head_ready),
      .out_aw(mv_head),
      .out_drop(mv_head_drop),
      .out_discard(mv_head_discard),
      .out_w_valid(mv_beat_valid),
      .out_w_ready(mv_beat_ready),
      .out_w(mv_beat),
      .idle(buf_idle)
  );

  // Pick, alternating when both wait. The choice and the gate of each side
  // are settled before the room is known, to keep the AW ready input off the
  // gate lookup.
  logic order_room;
  logic prefer_entry;
  logic entry_gated;
  logic mover_gated;
  logic bus_cand;

  assign order_room = aw_slot_free && worder_ready && border_ready && entry_w_ready;
  assign prefer_entry = hwr_valid && (!mv_head_valid || !last_pick_entry);
  assign pick_entry = order_room && prefer_entry;
  assign pick_mover = order_room && mv_head_valid && !prefer_entry;
  assign pick = pick_entry || pick_mover;
  assign pick_fn = prefer_entry ? hwr_req.fn : mv_head.fn;

  // A burst taken while its gate was high stays dropped, even if the gate
  // has fallen by the time its last beat is in
  assign entry_gated = gate_pad[hwr_req.fn];
  assign mover_gated = gate_pad[mv_head.fn] && !mv_head.token || mv_head_drop;
  assign pick_gated = prefer_entry ? entry_gated : mover_gated;
  assign bus_cand = prefer_entry ? !entry_gated : mv_head_valid && !mv_head.token && !mover_gated;
  assign hwr_ready = pick_entry;
  assign mv_head_ready = pick_mover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_entry <= 1'b0;
    end else if (pick) begin
      last_pick_entry <= pick_entry;
    end
  end

  // AW register. Its fields load whenever it is free, since they are read
  // only while it is valid.
  logic pick_bus;
  assign pick_bus = order_room && bus_cand;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_slot_free) begin
      aw_valid_q <= pick_bus;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_slot_free) begin
      aw_q.id <= '0;
      aw_q.addr <= prefer_entry ? hwr_req.addr : mv_head.addr;
      aw_q.len <= prefer_entry ? 8'd0 : 8'(mv_head.last_beat);
      aw_q.size <= 3'd6;
      aw_q.burst <= AxiBurstIncr;
      aw_q.cache <= 4'b0011;
      aw_q.prot <= 3'b010;
    end
  end

  // AWs sent ahead of their W beats
  logic [$clog2(WOrderDepth+1)-1:0] aw_credit;
  logic w_start;
  logic aw_sent;
  logic aw_local;
  assign aw_sent  = aw_valid_q && host_rsp.aw_ready;
  assign aw_local = pick && pick_gated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_credit <= '0;
    end else begin
      aw_credit <= aw_credit + $bits(aw_credit)'(aw_sent) + $bits(aw_credit)'(aw_local) -
          $bits(aw_credit)'(w_start);
    end
  end

  // W order
  worder_t worder_in;
  worder_t worder_head;
  logic worder_push;
  logic worder_valid;
  logic worder_pop;
  logic [$clog2(WOrderDepth+1)-1:0] worder_count;

  assign worder_push = pick && !(pick_mover && mv_head.token);
  assign worder_in = '{
          from_mover: pick_mover,
          last_beat: pick_mover ? mv_head.last_beat : '0,
          drop: pick_gated
      };

  tnv_fifo #(
      .data_t(worder_t),
      .Depth (WOrderDepth)
  ) u_worder (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(worder_push),
      .in_ready(worder_ready),
      .in_data(worder_in),
      .out_valid(worder_valid),
      .out_ready(worder_pop),
      .out_data(worder_head),
      .count(worder_count)
  );

  // Entry data
  entry_w_t entry_w_in;
  entry_w_t entry_w_head;
  logic entry_w_valid;
  logic entry_w_pop;
  logic [2:0] entry_w_count;

  always_comb begin
    entry_w_in.data = '0;
    entry_w_in.strb = '0;
    if (hwr_req.msi) begin
      entry_w_in.data[32*hwr_req.addr[5:2]+:32] = hwr_req.data[31:0];
      entry_w_in.strb[4*hwr_req.addr[5:2]+:4]   = '1;
    end else begin
      entry_w_in.data[128*hwr_req.addr[5:4]+:128] = hwr_req.data;
      entry_w_in.strb[16*hwr_req.addr[5:4]+:16]   = '1;
    end
  end

  tnv_fifo #(
      .data_t(entry_w_t),
      .Depth (4)
  ) u_entry_w (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pick_entry),
      .in_ready(entry_w_ready),
      .in_data(entry_w_in),
      .out_valid(entry_w_valid),
      .out_ready(entry_w_pop),
      .out_data(entry_w_head),
      .count(entry_w_count)
  );

  // W beats
  logic w_active;
  logic [BurstLenW-1:0] w_beat;
  logic w_src_valid;
  logic w_take;
  logic w_valid_q;
  tnv_axi_w_t w_q;
  logic w_slot_free;
  logic w_last;
  logic [$clog2(OrderDepth+1)-1:0] dropped_bursts;
  logic drop_done;
  logic drop_used;

  assign w_start = worder_valid && !w_active && (aw_credit != '0);
  assign w_slot_free = !w_valid_q || host_rsp.w_ready;
  assign w_src_valid = worder_head.from_mover ? mv_beat_valid : entry_w_valid;
  assign w_last = (w_beat == worder_head.last_beat);
  assign w_take = (w_active || w_start) && w_src_valid && (worder_head.drop || w_slot_free);
  assign mv_beat_ready = w_take && worder_head.from_mover;
  assign entry_w_pop = w_take && !worder_head.from_mover;
  assign worder_pop = w_take && w_last;
  assign drop_done = worder_pop && worder_head.drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active <= 1'b0;
      w_beat <= '0;
      w_valid_q <= 1'b0;
      dropped_bursts <= '0;
    end else begin
      if (w_take) begin
        w_active <= !w_last;
        w_beat   <= w_last ? '0 : w_beat + 1'b1;
      end else if (w_start) begin
        w_active <= 1'b1;
      end
      if (w_slot_free) w_valid_q <= w_take && !worder_head.drop;
      dropped_bursts <= dropped_bursts + drop_done - drop_used;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && !worder_head.drop && w_slot_free) begin
      w_q.data <= worder_head.from_mover ? mv_beat.data : entry_w_head.data;
      w_q.strb <= worder_head.from_mover ? mv_beat.strb : entry_w_head.strb;
      w_q.last <= w_last;
    end
  end

  // B order
  border_t border_in;
  border_t border_head;
  logic border_valid;
  logic border_pop;
  logic [$clog2(OrderDepth+1)-1:0] border_count;

  assign border_in = '{
          kind: pick_entry ? KindEntry : (mv_head.token ? KindToken : KindBurst),
          walk: mv_head.walk,
          local_err: pick_gated,
          msi: hwr_req.msi,
          fn: pick_fn,
          tag: mv_head.tag,
          status: mv_head.status
      };

  tnv_fifo #(
      .data_t(border_t),
      .Depth (OrderDepth)
  ) u_border (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pick),
      .in_ready(border_ready),
      .in_data(border_in),
      .out_valid(border_valid),
      .out_ready(border_pop),
      .out_data(border_head),
      .count(border_count)
  );

  // B responses wait while tokens and local entries ahead retire. Every
  // response answers a pick still in the B order queue, so a queue as deep
  // as that one always has room.
  logic b_ready_q;
  logic bq_valid;
  logic bq_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone tells an error response
  logic [1:0] bq_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OrderDepth+1)-1:0] bq_count;
  logic bq_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_ready_q <= 1'b0;
    else b_ready_q <= 1'b1;
  end

  tnv_fifo #(
      .data_t(logic [1:0]),
      .Depth (OrderDepth)
  ) u_bq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(host_rsp.b_valid && b_ready_q),
      .in_ready(bq_in_ready),
      .in_data(host_rsp.b.resp),
      .out_valid(bq_valid),
      .out_ready(bq_pop),
      .out_data(bq_resp),
      .count(bq_count)
  );

  // Retire in order
  logic retire;
  logic retire_err;
  logic [(1<<WalkW)-1:0] mover_err;

  always_comb begin
    retire = 1'b0;
    bq_pop = 1'b0;
    drop_used = 1'b0;
    if (border_valid) begin
      if (border_head.kind == KindToken) begin
        retire = mv_done_ready;
      end else if (border_head.local_err) begin
        retire = (dropped_bursts != '0);
        drop_used = retire;
      end else begin
        retire = bq_valid;
        bq_pop = bq_valid;
      end
    end
  end
  assign border_pop = retire;
  assign retire_err = border_head.local_err || (bq_pop && bq_resp[1]);

  // Bursts of different walks interleave, so errors are kept per walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mover_err <= '0;
    end else if (retire && border_head.kind == KindToken) begin
      mover_err[border_head.walk] <= 1'b0;
    end else if (retire && border_head.kind == KindBurst && retire_err) begin
      mover_err[border_head.walk] <= 1'b1;
    end
  end

  // Writes of each function from their intake until their response retires,
  // or until the burst buffer discards a burst that kept no beat
  logic [CountW-1:0] fn_writes_q[NumFn];

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and ignores fn
  function automatic logic fn_match(input logic [FnW-1:0] fn, input int unsigned f);
    return (NumFn == 1) || (32'(fn) == f);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) fn_writes_q[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_writes_q[f] <= fn_writes_q[f] + CountW'(pick_entry && fn_match(hwr_req.fn, f)) +
            CountW'(mv_take && fn_match(mv_aw.fn, f)) -
            CountW'(retire && border_head.kind != KindToken && fn_match(border_head.fn, f)) -
            CountW'(mv_head_discard && fn_match(mv_head.fn, f));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) fn_busy[f] = (fn_writes_q[f] != '0);
  end

  assign hwr_rsp_valid = retire && (border_head.kind == KindEntry);
  assign hwr_rsp = '{msi: border_head.msi, fn: border_head.fn, err: retire_err};

  // The mover's own error wins over a later write response error
  assign mv_done_valid = border_valid && (border_head.kind == KindToken);
  always_comb begin
    mv_done.tag = border_head.tag;
    mv_done.status = border_head.status;
    if (status_ok(border_head.status) && mover_err[border_head.walk]) begin
      mv_done.status = dma_status(SctGeneric, ScDataXferError);
    end
  end

  assign idle = buf_idle && (bq_count == '0) && !border_valid && !aw_valid_q && !w_valid_q &&
      !w_active;

  always_comb begin
    host_req = '0;
    host_req.aw_valid = aw_valid_q;
    host_req.aw = aw_q;
    host_req.w_valid = w_valid_q;
    host_req.w = w_q;
    host_req.b_ready = b_ready_q;
  end

`ifndef SYNTHESIS
  // A new AW of a function goes out at most one cycle after its gate rises
  logic [FnW-1:0] aw_fn_q;
  logic aw_held_q;
  logic [31:0] gate_pad_q;
  logic aw_fn_busy;

  always_ff @(posedge clk) begin
    if (pick_bus) aw_fn_q <= pick_fn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q  <= 1'b0;
      gate_pad_q <= '0;
    end else begin
      aw_held_q  <= host_req.aw_valid && !host_rsp.aw_ready;
      gate_pad_q <= gate_pad;
    end
  end

  always_comb begin
    aw_fn_busy = 1'b0;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (fn_match(aw_fn_q, f) && fn_busy[f]) aw_fn_busy = 1'b1;
    end
  end

  a_gate_stops_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.aw_valid && !aw_held_q |-> !gate_pad_q[aw_fn_q]);
  a_busy_while_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n) host_req.aw_valid |-> aw_fn_busy);

  // W beats counted against the AW lengths on the bus
  logic [15:0] bus_w_owed;
  logic [15:0] bus_w_owed_next;
  always_comb begin
    bus_w_owed_next = bus_w_owed;
    if (host_req.aw_valid && host_rsp.aw_ready) begin
      bus_w_owed_next = bus_w_owed_next + 16'(host_req.aw.len) + 1'b1;
    end
    if (host_req.w_valid && host_rsp.w_ready) bus_w_owed_next = bus_w_owed_next - 1'b1;
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_w_owed <= '0;
    else bus_w_owed <= bus_w_owed_next;
  end

  tnv_wlast_check u_wlast_check (
      .clk(clk),
      .rst_n(rst_n),
      .aw_take(host_req.aw_valid && host_rsp.aw_ready),
      .aw_len(host_req.aw.len),
      .w_valid(host_req.w_valid),
      .w_take(host_req.w_valid && host_rsp.w_ready),
      .w_last(host_req.w.last)
  );

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.w_valid && host_rsp.w_ready |-> bus_w_owed != '0);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.aw_valid && !host_rsp.aw_ready |=> host_req.aw_valid && $stable(
      host_req.aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.w_valid && !host_rsp.w_ready |=> host_req.w_valid && $stable(
      host_req.w
  ));
  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> host_req.b_ready);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.b_valid |-> bq_in_ready);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp.b_valid |-> border_valid || bq_valid);
  a_entry_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_valid |-> (hwr_req.msi ? hwr_req.addr[1:0] == '0 : hwr_req.addr[3:0] == '0));
  a_w_has_byte :
  assert property (@(posedge clk) disable iff (!rst_n) host_req.w_valid |-> host_req.w.strb != '0);
  a_mover_burst_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_aw_valid && !mv_aw.token |-> 32'(mv_aw.addr[11:6]) + 32'(mv_aw.last_beat) < 64);
  a_order_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(worder_count) <= 32'(border_count) && entry_w_count <= 3'd4);
  a_mv_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_done_valid && !mv_done_ready |=> mv_done_valid && $stable(
      mv_done
  ));
`endif

endmodule
