// Table of the SQE fetches in flight. An entry is opened by every FETCH result
// that returned SQEs, receives that fetch's beats in order, tracks slots whose
// read failed until a refetch brings them back, and holds the fused Compare of
// a REWIND until its result. Entries of one SQ are chained in fetch order, and
// CONSUME moves an SQ's consumed head over the oldest entry of that SQ only,
// stopping at a slot that is being read again. Other SQs are not held up.
module tnv_cmd_fetch
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumEnt = Cfg.fetch_reads,
    localparam int unsigned EntW = $clog2(NumEnt),
    localparam int unsigned OffW = $clog2(Cfg.fetch_max)
) (
    input logic clk,
    input logic rst_n,

    // Queue context results
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the FETCH and REWIND fields are used
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [Cfg.num_q-1:0] cq_small,
    input logic [Cfg.num_fn-1:0] fn_stop,
    output logic [Cfg.num_fn-1:0] fn_busy,

    // SQE beat being accepted
    input logic beat_take,
    /* verilator lint_off UNUSEDSIGNAL */  // the slot is checked against the entry
    input tnv_fetch_ctx_t beat_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic beat_err,

    // Classification of the beat being accepted
    output logic beat_normal,
    output logic [EntW-1:0] beat_entry,
    output logic [OffW-1:0] beat_off,
    output logic beat_first,
    output logic beat_last,
    output logic beat_retry,
    output logic beat_at_tail,
    output logic beat_small_cq,

    // Decode stage reports and queries
    input logic settle_valid,
    input logic [EntW-1:0] settle_entry,
    input logic start_valid,
    input logic [EntW-1:0] start_entry,
    input logic fix_valid,
    input logic [EntW-1:0] fix_entry,
    input logic [OffW-1:0] fix_off,
    input logic rewind_start,
    input logic [EntW-1:0] rewind_entry,
    input logic [TagW-1:0] rewind_tag,
    input logic link_set,
    input logic [EntW-1:0] link_set_entry,
    input logic [TagW-1:0] link_set_tag,
    input logic link_take,
    input logic [EntW-1:0] link_take_entry,
    input logic [QidW-1:0] query_sq,
    input logic [QidW-1:0] busy_sq,
    input logic busy_advance,
    input logic [EntW-1:0] query_entry,
    input logic [OffW-1:0] query_off,
    output logic query_later,
    output logic [EntW-1:0] query_later_entry,
    output logic query_rewind_busy,
    output logic query_link_valid,
    output logic [TagW-1:0] query_link_tag,
    output logic query_next_bad,
    output logic query_next_done,
    output logic [EntW-1:0] query_next_entry,
    output logic [OffW-1:0] query_next_off,
    output logic query_prev_bad,
    output logic [EntW-1:0] query_prev_entry,
    output logic [OffW-1:0] query_prev_off,
    output logic query_consumed,
    output logic query_front,
    output logic query_bounce_ok,

    // SQE of a deleting SQ sent back from the last stage to be read again
    input logic bounce_valid,
    input logic [EntW-1:0] bounce_entry,
    input logic [OffW-1:0] bounce_off,

    // Fused Compare dropped after a REWIND, or left without any partner
    output logic drop_valid,
    input logic drop_ready,
    output logic [TagW-1:0] drop_tag,
    output logic orphan_valid,
    input logic orphan_ready,
    output logic [TagW-1:0] orphan_tag,
    output logic [FnW-1:0] orphan_fn,
    output logic [QidW-1:0] orphan_sq,
    output logic [EntW-1:0] orphan_entry,
    output logic [OffW-1:0] orphan_off,

    // Table entry released
    output logic entry_free,

    // Queue context operations
    output logic consume_valid,
    input logic consume_ready,
    output tnv_qop_t consume_qop,
    output logic consume_load,
    output logic [EntW-1:0] consume_load_entry,
    output logic [OffW:0] consume_load_upto,
    output logic consume_issue,
    output logic rewind_valid,
    input logic rewind_ready,
    output tnv_qop_t rewind_qop,

    // Refetch of failed SQEs
    output logic refetch_valid,
    input logic refetch_ready,
    output tnv_fetch_req_t refetch_req
);

  localparam int unsigned SlotsW = Cfg.fetch_max;
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);
  localparam int unsigned CntW = OffW + 1;
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;

  typedef enum logic [1:0] {
    RwIdle,
    RwPending,
    RwDrop,
    RwOrphan
  } rw_state_e;

  // Entry storage
  logic [NumEnt-1:0] ent_valid;
  logic [QidW-1:0] ent_sq[NumEnt];
  logic [FnW-1:0] ent_fn[NumEnt];
  logic [QptrW-1:0] ent_slot[NumEnt];
  logic [CntW-1:0] ent_count[NumEnt];
  logic [NumEnt-1:0] ent_wrap;
  logic [HaddrW-7:0] ent_base[NumEnt];
  logic [NumEnt-1:0] ent_at_tail;
  logic [NumEnt-1:0] ent_small_cq;
  logic [NumEnt-1:0] ent_received;
  logic [NumEnt-1:0] ent_settled;
  logic [SlotsW-1:0] ent_bad[NumEnt];
  logic [CntW-1:0] ent_consumed[NumEnt];
  logic [SlotsW-1:0] ent_need[NumEnt];
  logic [SlotsW-1:0] ent_tried[NumEnt];
  rw_state_e ent_rw[NumEnt];
  logic [NumEnt-1:0] ent_rewound;
  logic [TagW-1:0] ent_rw_tag[NumEnt];
  logic [NumEnt-1:0] ent_link;
  logic [TagW-1:0] ent_link_tag[NumEnt];

  logic [NumEnt-1:0] ent_first;
  logic [NumEnt-1:0] ent_has_next;
  logic [EntW-1:0] ent_next[NumEnt];
  logic [EntW-1:0] ent_prev[NumEnt];
  logic [NumEnt-1:0] ent_started;

  logic [EntW-1:0] rx_ptr;
  logic rx_valid;
  logic [OffW-1:0] rx_off;

  // Open
  logic open;

  assign open = qres_valid && qres.op == QopFetch && qres.count != '0;

  // Lowest free entry
  logic [NumEnt-1:0] free_onehot;
  logic [EntW-1:0] free_entry;

  assign free_onehot = ~ent_valid & (ent_valid + 1'b1);
  always_comb begin
    free_entry = '0;
    for (int unsigned j = 0; j < NumEnt; j++) begin
      if (free_onehot[j]) free_entry |= EntW'(j);
    end
  end

  // The SQ base is worked out from the fetch address a cycle after the open.
  // The slot is taken from the low address bits at the open, and the borrow
  // from the upper bits at the write. Only a refetch reads the base, and that
  // needs a failed beat of the entry first.
  localparam int unsigned BaseW = HaddrW - 6;
  localparam int unsigned UpperW = BaseW - QptrW;

  logic base_valid_q;
  logic [EntW-1:0] base_entry_q;
  logic [QptrW:0] base_low_q;
  logic [UpperW-1:0] base_upper_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_valid_q <= 1'b0;
      base_entry_q <= '0;
      base_low_q   <= '0;
      base_upper_q <= '0;
    end else begin
      base_valid_q <= open;
      if (open) begin
        base_entry_q <= free_entry;
        base_low_q   <= {1'b0, qres.addr[6+:QptrW]} - {1'b0, qres.slot};
        base_upper_q <= qres.addr[HaddrW-1:6+QptrW];
      end
    end
  end

  // The youngest entry of the same SQ gets the new one as its successor. An
  // entry that closes in the same cycle is left out, so the new one is first.
  logic [NumEnt-1:0] open_link;
  logic [NumEnt-1:0] cons_onehot;
  logic close;

  always_comb begin
    for (int unsigned j = 0; j < NumEnt; j++) begin
      open_link[j] = ent_valid[j] && !ent_has_next[j] && ent_sq[j] == qres.sq
          && !(close && cons_onehot[j]);
    end
  end

  // Entries in fetch order, for the beats
  logic rx_push_ready;
  logic [$clog2(NumEnt+1)-1:0] rx_count_unused;
  logic rx_pop;

  tnv_fifo #(
      .data_t(logic [EntW-1:0]),
      .Depth (NumEnt)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(open),
      .in_ready(rx_push_ready),
      .in_data(free_entry),
      .out_valid(rx_valid),
      .out_ready(rx_pop),
      .out_data(rx_ptr),
      .count(rx_count_unused)
  );

  // Classify the beat
  logic [QptrW-1:0] rx_expect_slot;
  logic rx_match;
  logic pend_valid;
  logic [EntW-1:0] pend_entry;
  logic [OffW-1:0] pend_off;
  logic pend_pop;

  assign rx_expect_slot = (ent_wrap[rx_ptr] && rx_off != '0) ? '0
      : ent_slot[rx_ptr] + QptrW'(rx_off);
  assign rx_match = rx_valid && ent_valid[rx_ptr] && !ent_received[rx_ptr]
      && beat_ctx.sq == ent_sq[rx_ptr] && beat_ctx.slot == rx_expect_slot;

  assign beat_normal = rx_match;
  assign beat_entry = rx_match ? rx_ptr : pend_entry;
  assign beat_off = rx_match ? rx_off : pend_off;
  assign beat_first = rx_match && rx_off == '0;
  assign beat_last = rx_match && CntW'(rx_off) == ent_count[rx_ptr] - 1'b1;
  // A stopped function's reads are gated, so its failed beats are final
  logic beat_stopped;

  assign beat_stopped = 32'(beat_ctx.fn) < Cfg.num_fn && fn_stop[FnIdxW'(beat_ctx.fn)];
  assign beat_retry = beat_err && !beat_stopped
      && (rx_match || !ent_tried[pend_entry][pend_off]);
  assign beat_at_tail = ent_at_tail[beat_entry];
  assign beat_small_cq = ent_small_cq[beat_entry];

  assign pend_pop = beat_take && !rx_match;
  assign rx_pop = beat_take && rx_match && beat_last;

  // Queries from the decode stage
  assign query_later = ent_has_next[query_entry];
  assign query_later_entry = ent_next[query_entry];

  // Neighbour slots of the decoded SQE, for fused partners around a refetch.
  // The next slot is done when its SQE has been decoded already.
  logic query_is_last;

  assign query_is_last = CntW'(query_off) == ent_count[query_entry] - 1'b1;
  always_comb begin
    if (!query_is_last) begin
      query_next_entry = query_entry;
      query_next_off = query_off + 1'b1;
      query_next_done = 1'b1;
      query_next_bad = ent_bad[query_entry][query_off+1'b1];
    end else begin
      query_next_entry = ent_next[query_entry];
      query_next_off = '0;
      query_next_done = ent_has_next[query_entry] && ent_started[ent_next[query_entry]];
      query_next_bad = ent_has_next[query_entry] && ent_bad[ent_next[query_entry]][0];
    end
    if (query_off != '0) begin
      query_prev_entry = query_entry;
      query_prev_off = query_off - 1'b1;
      query_prev_bad = ent_bad[query_entry][query_off-1'b1];
    end else begin
      query_prev_entry = ent_prev[query_entry];
      query_prev_off = OffW'(ent_count[ent_prev[query_entry]] - 1'b1);
      query_prev_bad = !ent_first[query_entry]
          && ent_bad[ent_prev[query_entry]][OffW'(ent_count[ent_prev[query_entry]] - 1'b1)];
    end
  end

  assign query_consumed = !ent_valid[query_entry] || ent_sq[query_entry] != query_sq
      || CntW'(query_off) < ent_consumed[query_entry];

  // The slot that holds up its SQ's consumed head. Once its SQE has been
  // decoded, the CONSUME over it needs nothing more from the pipeline.
  assign query_front = ent_valid[query_entry] && ent_sq[query_entry] == query_sq
      && ent_first[query_entry] && ent_received[query_entry] && ent_settled[query_entry]
      && ent_rw[query_entry] == RwIdle && !ent_link[query_entry]
      && CntW'(query_off) == ent_consumed[query_entry];

  // Any REWIND of the SQ still without its result, searched a cycle ahead
  // for both SQEs that the last stage can hold next, the one there now and
  // the one behind it. A result is seen a cycle late, which only delays that
  // SQ.
  logic rewind_busy_stay;
  logic rewind_busy_move;
  logic rewind_busy_next;
  logic rewind_busy_q;

  always_comb begin
    rewind_busy_stay = 1'b0;
    rewind_busy_move = rewind_start && query_sq == busy_sq;
    for (int unsigned j = 0; j < NumEnt; j++) begin
      if (ent_valid[j] && ent_rw[j] == RwPending) begin
        if (ent_sq[j] == query_sq) rewind_busy_stay = 1'b1;
        if (ent_sq[j] == busy_sq) rewind_busy_move = 1'b1;
      end
    end
  end

  assign rewind_busy_next = busy_advance ? rewind_busy_move : rewind_busy_stay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rewind_busy_q <= 1'b0;
    else rewind_busy_q <= rewind_busy_next;
  end

  assign query_rewind_busy = rewind_busy_q;

  assign query_link_valid = ent_link[query_entry];
  assign query_link_tag   = ent_link_tag[query_entry];

  // REWIND results
  logic rw_result;
  logic [EntW-1:0] rw_entry;
  logic rw_later;
  logic [EntW-1:0] rw_later_entry;

  assign rw_result = qres_valid && qres.src == QsrcCmd && qres.op == QopRewind;
  assign rw_entry = qres.tag[EntW-1:0];
  assign rw_later = ent_has_next[rw_entry];
  assign rw_later_entry = ent_next[rw_entry];

  // Drop and orphan actions, lowest entry first
  logic [EntW-1:0] drop_entry;
  logic drop_take;
  logic orphan_take;

  always_comb begin
    drop_valid   = 1'b0;
    drop_entry   = '0;
    orphan_valid = 1'b0;
    orphan_entry = '0;
    for (int j = NumEnt - 1; j >= 0; j--) begin
      if (ent_valid[j] && ent_rw[j] == RwDrop) begin
        drop_valid = 1'b1;
        drop_entry = EntW'(j);
      end
      if (ent_valid[j] && ent_rw[j] == RwOrphan) begin
        orphan_valid = 1'b1;
        orphan_entry = EntW'(j);
      end
    end
  end

  assign drop_tag = ent_rw_tag[drop_entry];
  assign orphan_tag = ent_rw_tag[orphan_entry];
  assign orphan_fn = ent_fn[orphan_entry];
  assign orphan_sq = ent_sq[orphan_entry];
  assign orphan_off = OffW'(ent_count[orphan_entry] - 1'b1);
  assign drop_take = drop_valid && drop_ready;
  assign orphan_take = orphan_valid && orphan_ready;

  // REWIND requests, lowest entry first. Each waits until tnv_arb has taken
  // its notice, so that no FETCH of the SQ picked before the REWIND can reach
  // the queue context after it and take the Compare alone.
  logic rw_issue_valid;
  logic [EntW-1:0] rw_issue_entry;
  logic [NumEnt-1:0] rw_issued;
  logic [NumEnt-1:0] rw_asked;
  logic [NumEnt-1:0] rw_noticed;
  logic rw_issue;
  logic notice_valid;
  logic [EntW-1:0] notice_entry;
  logic notice_load;
  logic notice_sent;
  logic [EntW-1:0] notice_sent_entry;

  always_comb begin
    rw_issue_valid = 1'b0;
    rw_issue_entry = '0;
    notice_valid = 1'b0;
    notice_entry = '0;
    for (int j = NumEnt - 1; j >= 0; j--) begin
      if (ent_valid[j] && ent_rw[j] == RwPending && rw_noticed[j] && !rw_issued[j]) begin
        rw_issue_valid = 1'b1;
        rw_issue_entry = EntW'(j);
      end
      if (ent_valid[j] && ent_rw[j] == RwPending && !rw_asked[j]) begin
        notice_valid = 1'b1;
        notice_entry = EntW'(j);
      end
    end
  end

  logic [QptrW-1:0] rw_issue_slot;
  assign rw_issue_slot = (ent_wrap[rw_issue_entry] && ent_count[rw_issue_entry] == CntW'(2)) ? '0
      : ent_slot[rw_issue_entry] + QptrW'(ent_count[rw_issue_entry] - 1'b1);

  assign rewind_valid = rw_issue_valid;
  assign rw_issue = rewind_valid && rewind_ready;
  always_comb begin
    rewind_qop = '0;
    rewind_qop.op = QopRewind;
    rewind_qop.sq = ent_sq[rw_issue_entry];
    rewind_qop.fn = ent_fn[rw_issue_entry];
    rewind_qop.value = rw_issue_slot;
    rewind_qop.tag = TagW'(rw_issue_entry);
  end

  // Refetch requests and the refetches in flight
  logic pick_load;
  logic [EntW-1:0] pick_entry;
  logic [OffW-1:0] pick_off;

  tnv_cmd_refetch #(
      .Cfg(Cfg)
  ) u_refetch (
      .clk(clk),
      .rst_n(rst_n),
      .ent_valid(ent_valid),
      .ent_need(ent_need),
      .ent_wrap(ent_wrap),
      .ent_slot(ent_slot),
      .ent_base(ent_base),
      .ent_sq(ent_sq),
      .ent_fn(ent_fn),
      .notice_valid(notice_valid),
      .notice_entry(notice_entry),
      .notice_load(notice_load),
      .notice_sent(notice_sent),
      .notice_sent_entry(notice_sent_entry),
      .pick_load(pick_load),
      .pick_entry(pick_entry),
      .pick_off(pick_off),
      .pend_valid(pend_valid),
      .pend_pop(pend_pop),
      .pend_entry(pend_entry),
      .pend_off(pend_off),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req)
  );

  // CONSUME candidates: the oldest entry of its SQ, received and decided,
  // with slots to consume before its first slot still being read
  logic [NumEnt-1:0] cons_can;
  logic [NumEnt-1:0] cons_above;
  logic [NumEnt-1:0] cons_pick_hi;
  logic [NumEnt-1:0] cons_pick;
  logic [NumEnt-1:0] rr_mask;
  logic cons_any;
  logic [EntW-1:0] cons_entry;

  logic [NumEnt-1:0] ent_clean;

  always_comb begin
    for (int unsigned j = 0; j < NumEnt; j++) begin
      ent_clean[j] = ent_bad[j] == '0;
      cons_can[j] = ent_valid[j] && ent_first[j] && ent_received[j] && ent_settled[j]
          && ent_rw[j] == RwIdle && !ent_link[j]
          && (ent_clean[j] || !ent_bad[j][OffW'(ent_consumed[j])]);
    end
  end

  // A bounce must not meet a CONSUME of its own entry
  assign query_bounce_ok = !cons_can[query_entry];

  // Round robin from the entry after the last one taken
  assign cons_above = cons_can & rr_mask;
  assign cons_pick_hi = cons_above & (~cons_above + 1'b1);
  assign cons_pick = (cons_above != '0) ? cons_pick_hi : cons_can & (~cons_can + 1'b1);
  assign cons_any = cons_can != '0 && (!consume_valid || consume_ready);
  assign cons_onehot = cons_any ? cons_pick : '0;

  always_comb begin
    cons_entry = '0;
    for (int unsigned j = 0; j < NumEnt; j++) begin
      if (cons_pick[j]) cons_entry |= EntW'(j);
    end
  end

  logic [CntW-1:0] first_bad;
  logic part;
  logic [CntW-1:0] close_count;
  logic [CntW-1:0] part_count;

  always_comb begin
    first_bad = ent_count[cons_entry];
    for (int k = SlotsW - 1; k >= 0; k--) begin
      if (ent_bad[cons_entry][k]) first_bad = CntW'(k);
    end
  end

  assign close_count = ent_count[cons_entry] - CntW'(ent_rewound[cons_entry])
      - ent_consumed[cons_entry];
  assign part_count = first_bad - ent_consumed[cons_entry];
  assign close = cons_any && (cons_pick & ent_clean) != '0;
  assign entry_free = close;
  assign part = cons_any && (cons_pick & ent_clean) == '0;
  assign consume_load = close || part;
  assign consume_issue = (close && close_count != '0) || part;
  assign consume_load_entry = cons_entry;
  assign consume_load_upto = close ? CntW'(SlotsW) : first_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consume_valid <= 1'b0;
      consume_qop <= '0;
      rr_mask <= '0;
    end else begin
      if (consume_issue) begin
        consume_valid <= 1'b1;
        consume_qop <= '0;
        consume_qop.op <= QopConsume;
        consume_qop.sq <= ent_sq[cons_entry];
        consume_qop.fn <= ent_fn[cons_entry];
        consume_qop.value <= QptrW'(close ? close_count : part_count);
      end else if (consume_ready) begin
        consume_valid <= 1'b0;
      end
      if (cons_any) rr_mask <= ~((cons_pick << 1) - 1'b1);
    end
  end

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_off <= '0;
      ent_first <= '0;
      ent_has_next <= '0;
      ent_started <= '0;
      ent_valid <= '0;
      ent_received <= '0;
      ent_settled <= '0;
      ent_rewound <= '0;
      ent_link <= '0;
      ent_wrap <= '0;
      ent_at_tail <= '0;
      ent_small_cq <= '0;
      rw_issued <= '0;
      rw_asked <= '0;
      rw_noticed <= '0;
      for (int unsigned j = 0; j < NumEnt; j++) begin
        ent_sq[j] <= '0;
        ent_fn[j] <= '0;
        ent_slot[j] <= '0;
        ent_count[j] <= '0;
        ent_base[j] <= '0;
        ent_bad[j] <= '0;
        ent_consumed[j] <= '0;
        ent_need[j] <= '0;
        ent_tried[j] <= '0;
        ent_rw[j] <= RwIdle;
        ent_rw_tag[j] <= '0;
        ent_link_tag[j] <= '0;
        ent_next[j] <= '0;
        ent_prev[j] <= '0;
      end
    end else begin
      // Open at the lowest free entry, chained behind the SQ's youngest
      if (open) begin
        ent_valid[free_entry] <= 1'b1;
        ent_sq[free_entry] <= qres.sq;
        ent_fn[free_entry] <= qres.fn;
        ent_slot[free_entry] <= qres.slot;
        ent_count[free_entry] <= CntW'(qres.count);
        ent_wrap[free_entry] <= qres.wrap_split;
        ent_at_tail[free_entry] <= qres.sq_avail == '0;
        ent_small_cq[free_entry] <= 32'(qres.cq) < Cfg.num_q && cq_small[QIdxW'(qres.cq)];
        ent_received[free_entry] <= 1'b0;
        ent_settled[free_entry] <= 1'b0;
        ent_bad[free_entry] <= '0;
        ent_consumed[free_entry] <= '0;
        ent_need[free_entry] <= '0;
        ent_tried[free_entry] <= '0;
        ent_rw[free_entry] <= RwIdle;
        ent_rewound[free_entry] <= 1'b0;
        ent_link[free_entry] <= 1'b0;
        rw_issued[free_entry] <= 1'b0;
        rw_asked[free_entry] <= 1'b0;
        rw_noticed[free_entry] <= 1'b0;
        ent_has_next[free_entry] <= 1'b0;
        ent_first[free_entry] <= open_link == '0;
        ent_started[free_entry] <= 1'b0;
        ent_prev[free_entry] <= '0;
        for (int unsigned j = 0; j < NumEnt; j++) begin
          if (open_link[j]) begin
            ent_has_next[j] <= 1'b1;
            ent_next[j] <= free_entry;
            ent_prev[free_entry] <= EntW'(j);
          end
        end
      end

      if (base_valid_q) begin
        ent_base[base_entry_q] <= {
          base_upper_q - UpperW'(base_low_q[QptrW]), base_low_q[QptrW-1:0]
        };
      end

      // Beats in fetch order
      if (beat_take && rx_match) begin
        if (beat_last) begin
          ent_received[rx_ptr] <= 1'b1;
          rx_off <= '0;
        end else begin
          rx_off <= rx_off + 1'b1;
        end
        if (beat_err) ent_bad[rx_ptr][rx_off] <= 1'b1;
        if (beat_retry) ent_need[rx_ptr][rx_off] <= 1'b1;
      end

      // Refetched beats. The slot stays bad until its SQE has been decoded, so
      // that the entry cannot close under a fused Compare still being decided.
      if (beat_take && !rx_match && beat_retry) begin
        ent_need[pend_entry][pend_off]  <= 1'b1;
        ent_tried[pend_entry][pend_off] <= 1'b1;
      end
      if (fix_valid) ent_bad[fix_entry][fix_off] <= 1'b0;

      if (pick_load) ent_need[pick_entry][pick_off] <= 1'b0;

      // A bounced SQE is read again like a failed one, without using a try
      if (bounce_valid) begin
        ent_bad[bounce_entry][bounce_off]  <= 1'b1;
        ent_need[bounce_entry][bounce_off] <= 1'b1;
      end

      // Decode stage reports
      if (settle_valid) ent_settled[settle_entry] <= 1'b1;
      if (start_valid) ent_started[start_entry] <= 1'b1;
      if (rewind_start) begin
        ent_rw[rewind_entry] <= RwPending;
        ent_rw_tag[rewind_entry] <= rewind_tag;
        rw_issued[rewind_entry] <= 1'b0;
        rw_asked[rewind_entry] <= 1'b0;
        rw_noticed[rewind_entry] <= 1'b0;
      end
      if (link_take) ent_link[link_take_entry] <= 1'b0;
      if (link_set) begin
        ent_link[link_set_entry] <= 1'b1;
        ent_link_tag[link_set_entry] <= link_set_tag;
      end

      if (rw_issue) rw_issued[rw_issue_entry] <= 1'b1;
      if (notice_load) rw_asked[notice_entry] <= 1'b1;
      if (notice_sent) rw_noticed[notice_sent_entry] <= 1'b1;

      // REWIND result: dropped, passed by a later fetch, or left alone
      if (rw_result) begin
        if (qres.err == QerrNone) begin
          ent_rw[rw_entry] <= RwDrop;
          ent_rewound[rw_entry] <= 1'b1;
        end else if (rw_later) begin
          ent_rw[rw_entry] <= RwIdle;
          ent_link[rw_later_entry] <= 1'b1;
          ent_link_tag[rw_later_entry] <= ent_rw_tag[rw_entry];
        end else begin
          ent_rw[rw_entry] <= RwOrphan;
        end
      end
      if (drop_take) ent_rw[drop_entry] <= RwIdle;
      if (orphan_take) ent_rw[orphan_entry] <= RwIdle;

      // Close, and the SQ's next entry becomes its oldest
      if (part) ent_consumed[cons_entry] <= first_bad;
      if (close) begin
        ent_valid[cons_entry] <= 1'b0;
        if (ent_has_next[cons_entry]) ent_first[ent_next[cons_entry]] <= 1'b1;
      end
    end
  end

  // Functions with an entry open
  always_comb begin
    fn_busy = '0;
    for (int unsigned j = 0; j < NumEnt; j++) begin
      if (ent_valid[j] && 32'(ent_fn[j]) < Cfg.num_fn) fn_busy[FnIdxW'(ent_fn[j])] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> ent_valid != '1 && rx_push_ready);
  a_open_link_single :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> $onehot0(open_link));
  a_consume_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> ent_first[cons_entry]);
  a_bounce_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      bounce_valid |-> ent_valid[bounce_entry] && !cons_can[bounce_entry]
      && !ent_need[bounce_entry][bounce_off]);
  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> rx_match || pend_valid);
  a_base_before_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_load |-> !(base_valid_q && base_entry_q == pick_entry));

  // The base in two parts against the plain difference
  logic [BaseW-1:0] base_ref_q;

  always_ff @(posedge clk) begin
    if (open) base_ref_q <= qres.addr[HaddrW-1:6] - BaseW'(qres.slot);
  end

  a_base_parts :
  assert property (@(posedge clk) disable iff (!rst_n) base_valid_q |=> ent_base[$past(
      base_entry_q
  )] == $past(
      base_ref_q
  ));
  a_refetch_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take && !rx_match |-> ent_valid[pend_entry]
      && beat_ctx.sq == ent_sq[pend_entry]);
  a_rewind_result_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_result |-> ent_rw[rw_entry] == RwPending && rw_issued[rw_entry]);
  a_link_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_set |-> !ent_link[link_set_entry] || link_take && link_take_entry == link_set_entry);
  a_consume_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume_valid && !consume_ready |=> consume_valid && $stable(
      consume_qop
  ));
  a_rewind_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind_valid && !rewind_ready |=> rewind_valid && $stable(
      rewind_qop
  ));
`endif

endmodule
