// Host read engine and reorder buffer.
// Requests from four sources are cut at 512-byte boundaries into pieces of at
// most eight beats. Each piece takes a free read ID together with that ID's own
// eight-beat slot in the reorder buffer, and the slots drain one beat per cycle
// in the order the pieces were issued. A piece starts in the bank after the
// last beat issued before it, so the drain reads the four banks in turn, and R
// is held only for a cycle or two while a bank's write queue is full.
module tnv_dma_rd
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type host_req_t = tnv_host_req_t,
    parameter type host_rsp_t = tnv_host_rsp_t,
    localparam int unsigned NumSrc = 4,
    localparam int unsigned SrcW = 2
) (
    input logic clk,
    input logic rst_n,
    output host_req_t host_req,
    /* verilator lint_off UNUSEDSIGNAL */  // write channels belong to the write engine
    input host_rsp_t host_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.num_fn-1:0] fn_gate,
    input logic [NumSrc-1:0] req_valid,
    output logic [NumSrc-1:0] req_ready,
    input tnv_hrd_req_t req[NumSrc],
    output logic beat_valid,
    output logic [SrcW-1:0] beat_src,
    input logic [NumSrc-1:0] beat_ready,
    output tnv_hrd_beat_t beat,
    output logic [NumSrc-1:0] idle,
    output logic [Cfg.num_fn-1:0] fn_busy
);

  localparam int unsigned NumId = Cfg.num_rid;
  localparam int unsigned IdW = $clog2(NumId);
  localparam int unsigned SlotBeats = Cfg.rob_beats / Cfg.num_rid;
  localparam int unsigned BeatW = $clog2(SlotBeats);
  localparam int unsigned PieceBytes = SlotBeats * 64;
  localparam int unsigned OffW = $clog2(PieceBytes);
  localparam int unsigned CountW = OffW + 1;
  localparam int unsigned UseW = IdW + 1;
  localparam int unsigned DescReserve = 8;
  localparam int unsigned FetchMax = Cfg.fetch_reads;
  localparam int unsigned PayloadMax = NumId - FetchMax - DescReserve;
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned BankW = 2;

  localparam logic [SrcW-1:0] SrcFetch = 2'd0;
  localparam logic [SrcW-1:0] SrcDesc = 2'd1;

  // Piece record kept per ID until its last beat drains
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [SrcW-1:0] src;
    logic [OffW-1:0] off;
    logic [5:0] last_lane;
    logic req_first;
    logic req_last;
  } info_t;

  // Issue order entry
  typedef struct packed {
    logic [IdW-1:0] id;
    logic [BankW-1:0] bank;
    logic [BeatW-1:0] last_beat;
    logic [SrcW-1:0] src;
    logic [FnW-1:0] fn;
    logic gated;
  } order_t;

  localparam int unsigned InfoW = $bits(info_t);

  if (Cfg.rob_beats != Cfg.num_rid * SlotBeats) begin : g_rob_check
    $error("tnv_dma_rd needs rob_beats to be a whole number of slots per read ID");
  end

  // Splitters, one per source
  logic [NumSrc-1:0] split_active;
  logic [HaddrW-1:0] split_addr[NumSrc];
  logic [LenW-1:0] split_rem[NumSrc];
  logic [FnW-1:0] split_fn[NumSrc];
  logic [CtxW-1:0] split_ctx[NumSrc];
  logic [NumSrc-1:0] split_first;

  logic [CountW-1:0] piece_bytes[NumSrc];
  logic [NumSrc-1:0] piece_last;
  logic [BeatW-1:0] piece_last_beat[NumSrc];
  logic [5:0] piece_last_lane[NumSrc];

  logic [NumSrc-1:0] eligible;
  logic [NumSrc-1:0] grant;
  logic [SrcW-1:0] grant_idx;
  logic grant_valid;
  logic alloc;

  logic [NumId-1:0] id_free;
  logic [IdW-1:0] free_id;
  logic any_free;
  logic [UseW-1:0] fetch_used;
  logic [UseW-1:0] payload_used;

  order_t order_in;
  order_t order_head;
  order_t order_out;
  logic order_in_ready;
  logic order_push;
  logic order_out_valid;
  logic order_out_take;
  logic order_head_valid;
  logic order_pop;
  logic [IdW:0] order_count;
  info_t info_in;

  logic ar_valid_q;
  tnv_host_ax_t ar_q;
  logic ar_slot_free;
  logic alloc_gated;
  logic [31:0] gate_pad;

  assign gate_pad = 32'(fn_gate);

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and ignores fn
  function automatic logic fn_match(input logic [FnW-1:0] fn, input int unsigned f);
    return (NumFn == 1) || (32'(fn) == f);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NumSrc; s++) begin : g_split
    logic [OffW-1:0] off;
    logic [CountW-1:0] room;
    logic [OffW-1:0] end_off;
    logic taken;

    assign off = split_addr[s][OffW-1:0];
    assign room = CountW'(PieceBytes) - CountW'(off);
    assign piece_last[s] = (split_rem[s] <= LenW'(room));
    assign piece_bytes[s] = piece_last[s] ? split_rem[s][CountW-1:0] : room;
    assign end_off = OffW'(CountW'(off) + piece_bytes[s] - 1'b1);
    assign piece_last_beat[s] = end_off[OffW-1:6] - off[OffW-1:6];
    assign piece_last_lane[s] = end_off[5:0];
    assign taken = alloc && grant[s];
    assign req_ready[s] = !split_active[s];
    assign idle[s] = !split_active[s];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        split_active[s] <= 1'b0;
        split_first[s]  <= 1'b0;
      end else if (req_valid[s] && req_ready[s]) begin
        split_active[s] <= 1'b1;
        split_first[s]  <= 1'b1;
      end else if (taken) begin
        split_active[s] <= !piece_last[s];
        split_first[s]  <= 1'b0;
      end
    end

    // Fetch contexts count slots, so each piece starts at its own slot
    always_ff @(posedge clk) begin
      if (req_valid[s] && req_ready[s]) begin
        split_addr[s] <= req[s].addr;
        split_rem[s]  <= req[s].len;
        split_fn[s]   <= req[s].fn;
        split_ctx[s]  <= req[s].ctx;
      end else if (taken) begin
        // Only a piece that is not the last moves on, and it ends on a piece
        // boundary, so neither update waits for the last-piece compare
        split_addr[s] <= {split_addr[s][HaddrW-1:OffW] + 1'b1, OffW'(0)};
        split_rem[s]  <= split_rem[s] - LenW'(room);
        if (SrcW'(s) == SrcFetch) begin
          split_ctx[s][QptrW-1:0] <= split_ctx[s][QptrW-1:0] + QptrW'(piece_last_beat[s]) + 1'b1;
        end
      end
    end
  end

  // ID budget per source class
  always_comb begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      eligible[s] = split_active[s] && any_free;
      if (SrcW'(s) == SrcFetch) eligible[s] &= (fetch_used < UseW'(FetchMax));
      else if (SrcW'(s) != SrcDesc) eligible[s] &= (payload_used < UseW'(PayloadMax));
    end
  end

  tnv_rr_arb #(
      .N(NumSrc)
  ) u_src_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .advance(alloc),
      .grant(grant),
      .grant_idx(grant_idx),
      .grant_valid(grant_valid)
  );

  // Next free ID, picked a cycle ahead
  // The candidate for the next cycle is found among the IDs free now, leaving
  // out the one that may be taken this cycle, so the search stays off the
  // allocation path. An ID freed this cycle is seen one cycle later.
  logic [NumId-1:0] free_but_taken;
  logic [IdW-1:0] first_free;
  logic [IdW-1:0] other_free;
  logic first_found;
  logic other_found;

  assign free_but_taken = id_free & ~(NumId'(1) << free_id);

  always_comb begin
    first_free = '0;
    other_free = '0;
    for (int i = NumId - 1; i >= 0; i--) begin
      if (id_free[i]) first_free = IdW'(i);
      if (free_but_taken[i]) other_free = IdW'(i);
    end
  end
  assign first_found = (id_free != '0);
  assign other_found = (free_but_taken != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_id  <= '0;
      any_free <= 1'b0;
    end else if (alloc) begin
      free_id  <= other_free;
      any_free <= other_found;
    end else begin
      free_id  <= first_free;
      any_free <= first_found;
    end
  end

  assign ar_slot_free = !ar_valid_q || host_rsp.ar_ready;
  assign alloc = grant_valid && ar_slot_free && order_in_ready;
  assign alloc_gated = gate_pad[split_fn[grant_idx]];

  // Granted source's piece, selected by the one-hot grant
  logic [HaddrW-1:0] grant_addr;
  logic [FnW-1:0] grant_fn;
  logic [CtxW-1:0] grant_ctx;
  logic [BeatW-1:0] grant_last_beat;
  logic [5:0] grant_last_lane;
  logic grant_first;
  logic grant_last;

  always_comb begin
    grant_addr = '0;
    grant_fn = '0;
    grant_ctx = '0;
    grant_last_beat = '0;
    grant_last_lane = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      grant_addr = grant_addr | (split_addr[s] & {HaddrW{grant[s]}});
      grant_fn = grant_fn | (split_fn[s] & {FnW{grant[s]}});
      grant_ctx = grant_ctx | (split_ctx[s] & {CtxW{grant[s]}});
      grant_last_beat = grant_last_beat | (piece_last_beat[s] & {BeatW{grant[s]}});
      grant_last_lane = grant_last_lane | (piece_last_lane[s] & {6{grant[s]}});
    end
    grant_first = |(split_first & grant);
    grant_last  = |(piece_last & grant);
  end

  // Bank of the next piece's first beat, from the beats issued before it
  logic [BankW-1:0] issue_bank;
  logic [BankW-1:0] start_bank [NumId];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_bank <= '0;
    end else if (alloc) begin
      issue_bank <= issue_bank + BankW'(grant_last_beat) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) start_bank[free_id] <= issue_bank;
  end

  // Issue order and piece records
  assign order_in = '{
          id: free_id,
          bank: issue_bank,
          last_beat: grant_last_beat,
          src: grant_idx,
          fn: grant_fn,
          gated: alloc_gated
      };

  assign info_in = '{
          ctx: grant_ctx,
          src: grant_idx,
          off: grant_addr[OffW-1:0],
          last_lane: grant_last_lane,
          req_first: grant_first,
          req_last: grant_last
      };

  // The order head sits in a register of its own, so that the drain decision
  // starts from flops rather than from the read of a 128-entry FIFO. A piece
  // goes straight to an empty head when the FIFO is empty too.
  assign order_push = alloc && (order_head_valid || order_out_valid);
  assign order_out_take = order_out_valid && (!order_head_valid || order_pop);

  tnv_fifo #(
      .data_t(order_t),
      .Depth (NumId)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(order_push),
      .in_ready(order_in_ready),
      .in_data(order_in),
      .out_valid(order_out_valid),
      .out_ready(order_out_take),
      .out_data(order_out),
      .count(order_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_valid <= 1'b0;
    end else if (!order_head_valid || order_pop) begin
      order_head_valid <= order_out_valid || (alloc && !order_head_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (order_out_take) begin
      order_head <= order_out;
    end else if (alloc && !order_head_valid) begin
      order_head <= order_in;
    end
  end

  // AR register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_slot_free) begin
      ar_valid_q <= alloc && !alloc_gated;
    end
  end

  // A gated piece loads the fields too, behind a low valid
  always_ff @(posedge clk) begin
    if (alloc) begin
      ar_q.id <= HostIdW'(free_id);
      ar_q.addr <= grant_addr;
      ar_q.len <= 8'(grant_last_beat);
      ar_q.size <= 3'd6;
      ar_q.burst <= AxiBurstIncr;
      ar_q.cache <= 4'b0011;
      ar_q.prot <= 3'b010;
    end
  end

  // R capture
  logic r_ready_q;
  logic r_valid_q;
  logic [IdW-1:0] r_id_q;
  logic r_err_q;
  logic [DataW-1:0] r_data_q;
  logic [BeatW:0] received[NumId];
  logic [IdW-1:0] r_id_in;
  logic [BeatW-1:0] r_beat_in;
  logic [BeatW-1:0] r_beat_q;
  logic [BankW-1:0] r_bank_q;
  logic r_take;
  logic rob_room;

  assign r_take = host_rsp.r_valid && r_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= rob_room;
      r_valid_q <= r_take;
    end
  end

  // The beat's place in its slot is looked up as it is captured, counting
  // the beat of the same ID still in the capture register, so that the
  // buffer's write address comes straight from flops
  assign r_id_in   = IdW'(host_rsp.r.id);
  assign r_beat_in = received[r_id_in][BeatW-1:0] + BeatW'(r_valid_q && r_id_q == r_id_in);

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_q   <= r_id_in;
      r_err_q  <= host_rsp.r.resp[1];
      r_data_q <= host_rsp.r.data;
      r_beat_q <= r_beat_in;
      r_bank_q <= start_bank[r_id_in] + BankW'(r_beat_in);
    end
  end

  always_comb begin
    host_req = '0;
    host_req.ar_valid = ar_valid_q;
    host_req.ar = ar_q;
    host_req.r_ready = r_ready_q;
  end

  // Drain
  logic [BeatW-1:0] drain_beat;
  logic [BankW-1:0] drain_bank;
  logic head_written;
  logic head_arrived;
  logic drain_issue;
  logic spare_valid;
  logic rd_valid;
  logic out_take;

  // A gated piece has no beats to wait for, and a beat in a bank queue is not
  // there yet
  assign drain_bank = order_head.bank + BankW'(drain_beat);
  assign head_arrived = order_head.gated || head_written;
  assign drain_issue = order_head_valid && head_arrived && !spare_valid;
  assign order_pop = drain_issue && (drain_beat == order_head.last_beat);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beat <= '0;
    end else if (drain_issue) begin
      drain_beat <= order_pop ? '0 : drain_beat + 1'b1;
    end
  end

  // ID state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free <= '1;
      fetch_used <= '0;
      payload_used <= '0;
      for (int i = 0; i < NumId; i++) received[i] <= '0;
    end else begin
      if (r_valid_q) received[r_id_q] <= received[r_id_q] + 1'b1;
      if (alloc) id_free[free_id] <= 1'b0;
      if (order_pop) begin
        id_free[order_head.id]  <= 1'b1;
        received[order_head.id] <= '0;
      end
      fetch_used <= fetch_used + UseW'(alloc && grant_idx == SrcFetch)
          - UseW'(order_pop && order_head.src == SrcFetch);
      payload_used <= payload_used + UseW'(alloc && grant_idx != SrcFetch && grant_idx != SrcDesc)
          - UseW'(order_pop && order_head.src != SrcFetch && order_head.src != SrcDesc);
    end
  end

  // Reads of each function from the request until the piece's last beat
  // drains, gated pieces included
  logic [IdW:0] fn_pieces_q[NumFn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) fn_pieces_q[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_pieces_q[f] <= fn_pieces_q[f] + (IdW + 1)'(alloc && fn_match(grant_fn, f)) -
            (IdW + 1)'(order_pop && fn_match(order_head.fn, f));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_busy[f] = (fn_pieces_q[f] != '0);
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (split_active[s] && fn_match(split_fn[s], f)) fn_busy[f] = 1'b1;
      end
    end
  end

  // Reorder buffer, piece records and error bits
  logic [DataW-1:0] rob_rdata;
  logic err_rdata;
  logic [InfoW-1:0] info_rdata;
  info_t info_q;

  tnv_dma_rob #(
      .NumId(NumId),
      .SlotBeats(SlotBeats)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r_valid_q),
      .in_id(r_id_q),
      .in_beat(r_beat_q),
      .in_bank(r_bank_q),
      .in_err(r_err_q),
      .in_data(r_data_q),
      .taken(r_take),
      .room(rob_room),
      .rd_id(order_head.id),
      .rd_beat(drain_beat),
      .rd_bank(drain_bank),
      .rd_written(head_written),
      .rd_en(drain_issue),
      .rd_data(rob_rdata),
      .rd_err(err_rdata),
      .free(order_pop),
      .free_id(order_head.id)
  );

  tnv_ram_1r1w #(
      .Depth(NumId),
      .Width(InfoW)
  ) u_info (
      .clk(clk),
      .re(drain_issue),
      .raddr(order_head.id),
      .rdata(info_rdata),
      .we(alloc),
      .waddr(free_id),
      .wdata(info_in)
  );

  assign info_q = info_t'(info_rdata);

  // Beat fields from the piece record
  logic [BeatW-1:0] rd_beat_q;
  logic rd_first_q;
  logic rd_last_q;
  logic rd_gated_q;
  logic [6:0] lane_end;
  tnv_hrd_beat_t rd_out;
  tnv_hrd_beat_t spare_out;
  logic [SrcW-1:0] spare_src;

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      rd_beat_q  <= drain_beat;
      rd_first_q <= (drain_beat == '0);
      rd_last_q  <= (drain_beat == order_head.last_beat);
      rd_gated_q <= order_head.gated;
    end
  end

  always_comb begin
    lane_end = rd_last_q ? 7'(info_q.last_lane) + 1'b1 : 7'd64;
    rd_out.ctx = info_q.ctx;
    rd_out.data = rob_rdata;
    rd_out.first_byte = rd_first_q ? info_q.off[5:0] : 6'd0;
    rd_out.byte_count = lane_end - 7'(rd_out.first_byte);
    rd_out.first = info_q.req_first && rd_first_q;
    rd_out.last = info_q.req_last && rd_last_q;
    rd_out.err = rd_gated_q || err_rdata;
    if (info_q.src == SrcFetch) begin
      rd_out.ctx[QptrW-1:0] = info_q.ctx[QptrW-1:0] + QptrW'(rd_beat_q);
    end
  end

  // Output holds in the RAM register, with one spare behind it
  assign beat_valid = spare_valid || rd_valid;
  assign beat = spare_valid ? spare_out : rd_out;
  assign beat_src = spare_valid ? spare_src : info_q.src;
  assign out_take = beat_valid && beat_ready[beat_src];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
      rd_valid <= 1'b0;
    end else begin
      if (spare_valid) begin
        if (out_take) spare_valid <= 1'b0;
      end else if (rd_valid && !out_take && drain_issue) begin
        spare_valid <= 1'b1;
      end
      if (drain_issue) rd_valid <= 1'b1;
      else if (!spare_valid && out_take) rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!spare_valid && rd_valid && !out_take && drain_issue) begin
      spare_out <= rd_out;
      spare_src <= info_q.src;
    end
  end

`ifndef SYNTHESIS
  // A new AR of a function goes out at most one cycle after its gate rises
  logic [FnW-1:0] ar_fn_q;
  logic ar_held_q;
  logic [31:0] gate_pad_q;

  always_ff @(posedge clk) begin
    if (alloc && !alloc_gated) ar_fn_q <= grant_fn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q  <= 1'b0;
      gate_pad_q <= '0;
    end else begin
      ar_held_q  <= host_req.ar_valid && !host_rsp.ar_ready;
      gate_pad_q <= gate_pad;
    end
  end

  a_gate_stops_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.ar_valid && !ar_held_q |-> !gate_pad_q[ar_fn_q]);
  logic ar_fn_busy;
  always_comb begin
    ar_fn_busy = 1'b0;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (fn_match(ar_fn_q, f) && fn_busy[f]) ar_fn_busy = 1'b1;
    end
  end

  a_busy_while_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n) host_req.ar_valid |-> ar_fn_busy);

  logic [NumId-1:0] in_flight;
  logic [  BeatW:0] expected  [NumId];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      if (host_req.ar_valid && host_rsp.ar_ready) in_flight[host_req.ar.id[IdW-1:0]] <= 1'b1;
      if (host_rsp.r_valid && host_req.r_ready && host_rsp.r.last) begin
        in_flight[host_rsp.r.id[IdW-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) expected[free_id] <= (BeatW + 1)'(grant_last_beat) + 1'b1;
  end

  // R is held for at most two cycles in a row, counted from its first rise
  logic [1:0] r_held_q;
  logic r_was_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_held_q <= '0;
      r_was_ready_q <= 1'b0;
    end else begin
      if (host_req.r_ready) begin
        r_held_q <= '0;
        r_was_ready_q <= 1'b1;
      end else if (r_was_ready_q && r_held_q != 2'd3) begin
        r_held_q <= r_held_q + 1'b1;
      end
    end
  end

  a_rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_held_q <= 2'd2);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> id_free[free_id]);
  a_ar_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.ar_valid |-> !in_flight[host_req.ar.id[IdW-1:0]]);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.ar_valid && !host_rsp.ar_ready |=> host_req.ar_valid && $stable(
      host_req.ar
  ));
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp.r_valid |-> in_flight[host_rsp.r.id[IdW-1:0]] && !id_free[host_rsp.r.id[IdW-1:0]]);
  a_r_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q |-> received[r_id_q] < expected[r_id_q]);
  a_r_beat_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q |-> r_beat_q == received[r_id_q][BeatW-1:0]);
  a_r_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_q |-> (received[r_id_q] + 1'b1 == expected[r_id_q]) == $past(
      host_rsp.r.last
  ));
  a_drain_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) drain_issue |-> !id_free[order_head.id]);
  a_spare_behind_rd :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> rd_valid);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready[beat_src] |=> beat_valid && $stable(
      beat
  ) && $stable(
      beat_src
  ));
  a_fetch_budget :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_used <= UseW'(FetchMax));
  a_order_matches_ids :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(order_count) + 32'(order_head_valid) +
      32'($countones(
      id_free
  )) == NumId);

  // The registered head against a plain FIFO of the same pieces. The head
  // may lag the FIFO by a cycle, never lead it or differ from it.
  order_t ref_head;
  logic ref_valid;
  logic ref_in_ready;
  logic [IdW:0] ref_count_unused;

  tnv_fifo #(
      .data_t(order_t),
      .Depth (NumId)
  ) u_order_ref (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(alloc),
      .in_ready(ref_in_ready),
      .in_data(order_in),
      .out_valid(ref_valid),
      .out_ready(order_pop),
      .out_data(ref_head),
      .count(ref_count_unused)
  );

  a_order_ref_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> ref_in_ready);
  a_order_head_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_head_valid |-> ref_valid && order_head == ref_head);
  a_order_head_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid && !order_head_valid |-> order_out_valid);
  a_payload_budget :
  assert property (@(posedge clk) disable iff (!rst_n) payload_used <= UseW'(PayloadMax));
  for (genvar s = 0; s < NumSrc; s++) begin : g_req_assert
    a_req_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[s] |-> req[s].len != '0);
  end
`endif

endmodule
