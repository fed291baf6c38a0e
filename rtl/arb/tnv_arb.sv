// SQ arbiter. Flop bitmaps over every SQ follow the queue context results, and a
// two-cycle tree (groups of 32, then the group winners) picks one SQ at most every
// other cycle: functions round robin, then admin, urgent and the WRR classes, then
// round robin inside the class. The pick becomes a FETCH on tnv_qctx, and each
// Fetch result becomes one or two SQE reads to tnv_dma, with tag and read credits
// kept here.
module tnv_arb
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input tnv_arb_weights_t arb_weights[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic [Cfg.num_fn-1:0] fn_quiesce,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // phase, sqhd, vec and ien belong to other units
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic fetch_valid,
    input logic fetch_ready,
    output tnv_fetch_req_t fetch_req,
    input logic fetch_done,
    input logic fetch_entry_free,
    input logic [1:0] tag_return,
    input logic refetch_valid,
    output logic refetch_ready,
    input tnv_fetch_req_t refetch_req
);

  localparam int unsigned NumQ = Cfg.num_q;
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned FetchReads = Cfg.fetch_reads;
  localparam int unsigned FetchMax = Cfg.fetch_max;
  localparam int unsigned MaxBurst = Cfg.max_burst;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned LocalW = 5;
  localparam int unsigned NumGroups = (NumQ + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned QPad = NumGroups * GroupSize;
  localparam int unsigned SqIndexW = $clog2(QPad);
  localparam int unsigned FnIndexW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned CreditW = TagW + 2;
  localparam int unsigned ReadsW = 7;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned InflightW = 4;
  localparam int unsigned LimitW = 8;
  localparam int unsigned PairBit = 8;
  localparam int unsigned WeightW = 9;
  localparam int unsigned RankW = 3;
  localparam int unsigned KeyW = RankW + 2;
  localparam int unsigned ClassW = 3;
  localparam int unsigned PickDataW = LocalW + FnW + 1 + ClassW;
  localparam logic [2:0] AmsWrr = 3'b001;

  // Class of an SQ for the round robin inside a function
  localparam logic [ClassW-1:0] ClassAdmin = 3'd4;
  localparam logic [ClassW-1:0] ClassPlain = 3'd0;

  // Rank inside a function, lower goes first
  localparam logic [RankW-1:0] RankAdmin = 3'd0;
  localparam logic [RankW-1:0] RankUrgent = 3'd1;
  localparam logic [RankW-1:0] RankPlain = 3'd2;
  localparam logic [RankW-1:0] RankCredited = 3'd1;
  localparam logic [RankW-1:0] RankSpent = 3'd4;

  localparam logic [1:0] PrioUrgent = 2'd0;

  typedef struct packed {
    logic [LocalW-1:0] local_index;
    logic [FnW-1:0] fn;
    logic marked;
    logic [ClassW-1:0] class_id;
  } pick_data_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and reads no bit
  function automatic logic [FnIndexW-1:0] fn_index(input logic [FnW-1:0] fn);
    return (NumFn > 1) ? fn[FnIndexW-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Per-SQ state
  // ---------------------------------------------------------------------------

  logic [QPad-1:0] sq_valid;
  logic [QPad-1:0] sq_work;
  logic [QPad-1:0] sq_parked;
  logic [QPad-1:0] sq_busy;
  logic [QPad-1:0] sq_marked;
  logic [QPad-1:0] sq_holder;
  logic [QPad-1:0] sq_held;
  logic [QPad-1:0] sq_fn_ok;
  logic [QPad-1:0] sq_wrr;
  logic [QPad-1:0] sq_credited;
  logic [QPad-1:0] sq_fn_done;
  logic [QPad-1:0] sq_rr_done;
  logic [QidW-1:0] sq_cq[QPad];
  logic [FnW-1:0] sq_fn[QPad];
  logic [1:0] sq_prio[QPad];

  logic [QPad-1:0] sq_valid_next;
  logic [QPad-1:0] sq_work_next;
  logic [QPad-1:0] sq_parked_next;
  logic [QPad-1:0] sq_busy_next;
  logic [QPad-1:0] sq_marked_next;
  logic [QPad-1:0] sq_holder_next;
  logic [QPad-1:0] sq_held_next;
  logic [QPad-1:0] sq_fn_ok_next;
  logic [QPad-1:0] sq_wrr_next;
  logic [QPad-1:0] sq_credited_next;
  logic [QPad-1:0] sq_fn_done_next;
  logic [QPad-1:0] sq_rr_done_next;
  logic [QidW-1:0] sq_cq_next[QPad];
  logic [FnW-1:0] sq_fn_next[QPad];
  logic [1:0] sq_prio_next[QPad];

  logic [QPad-1:0] sq_admin;
  logic [QPad-1:0] elig;
  logic [ClassW-1:0] sq_class[QPad];
  logic [KeyW-1:0] sq_key[QPad];

  // ---------------------------------------------------------------------------
  // Function state
  // ---------------------------------------------------------------------------

  logic [NumFn-1:0] fn_allowed;
  logic [NumFn-1:0] fn_wrr;
  logic [NumFn-1:0] fn_stopped;
  logic [NumFn-1:0] fn_rdy_q;
  logic [NumFn-1:0] fn_drop_now;
  logic [NumFn-1:0] fn_drop_req;
  logic [NumFn-1:0] fn_synced_allowed;
  logic [NumFn-1:0] fn_synced_wrr;
  logic [NumFn-1:0] fn_sync_req;
  logic [WeightW-1:0] wrr_credit[NumFn][4];

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_allowed[f] = fn_ctl[f].en && fn_ctl[f].rdy && (fn_ctl[f].shn == 2'b00) &&
          !fn_stopped[f] && !ctrl_reset[f] && !fn_quiesce[f];
      fn_wrr[f] = (fn_ctl[f].ams == AmsWrr);
      fn_drop_now[f] = ctrl_reset[f] || (fn_rdy_q[f] && !fn_ctl[f].rdy);
      fn_sync_req[f] = fn_drop_req[f] || fn_drop_now[f] ||
          (fn_allowed[f] != fn_synced_allowed[f]) || (fn_wrr[f] != fn_synced_wrr[f]);
    end
  end

  // A function stays stopped from its controller reset until CSTS.RDY has fallen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_stopped <= '0;
      fn_rdy_q   <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_rdy_q[f] <= fn_ctl[f].rdy;
        if (ctrl_reset[f]) fn_stopped[f] <= 1'b1;
        else if (!fn_ctl[f].rdy) fn_stopped[f] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Function sync: one function a cycle copies its fetch permission and
  // arbitration mode into its SQs, and drops their state after a reset
  // ---------------------------------------------------------------------------

  logic sync_valid;
  logic [FnW-1:0] sync_fn;
  logic sync_drop;
  logic [NumFn-1:0] sync_onehot;

  always_comb begin
    sync_valid = 1'b0;
    sync_fn = '0;
    for (int f = int'(NumFn) - 1; f >= 0; f--) begin
      if (fn_sync_req[f]) begin
        sync_valid = 1'b1;
        sync_fn = FnW'(f);
      end
    end
    sync_onehot = '0;
    if (sync_valid) sync_onehot[fn_index(sync_fn)] = 1'b1;
    sync_drop = sync_valid && (fn_drop_req[fn_index(sync_fn)] || fn_drop_now[fn_index(sync_fn)]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_drop_req <= '0;
      fn_synced_allowed <= '0;
      fn_synced_wrr <= '0;
    end else begin
      fn_drop_req <= (fn_drop_req | fn_drop_now) & ~sync_onehot;
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (sync_onehot[f]) begin
          fn_synced_allowed[f] <= fn_allowed[f];
          fn_synced_wrr[f] <= fn_wrr[f];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Eligibility and keys
  // ---------------------------------------------------------------------------

  logic [CreditW-1:0] tag_free;
  logic [CreditW-1:0] tag_pending;
  logic io_tags_one;
  logic io_tags_two;
  logic admin_tags_one;

  assign admin_tags_one = (tag_free >= CreditW'(1));
  assign io_tags_one = (tag_free >= CreditW'(NumFn + 1));
  assign io_tags_two = (tag_free >= CreditW'(NumFn + 2));

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      logic tags_ok;
      logic [RankW-1:0] rank;
      sq_admin[i] = (i < NumFn);
      if (sq_admin[i]) tags_ok = admin_tags_one;
      else if (sq_marked[i]) tags_ok = io_tags_two;
      else tags_ok = io_tags_one;
      elig[i] = (i < NumQ) && sq_valid[i] && sq_work[i] && !sq_parked[i] && !sq_busy[i] &&
          !sq_held[i] && sq_fn_ok[i] && tags_ok;

      if (sq_admin[i]) begin
        sq_class[i] = ClassAdmin;
        rank = RankAdmin;
      end else if (!sq_wrr[i]) begin
        sq_class[i] = ClassPlain;
        rank = RankPlain;
      end else begin
        sq_class[i] = {1'b0, sq_prio[i]};
        if (sq_prio[i] == PrioUrgent) rank = RankUrgent;
        else if (sq_credited[i]) rank = RankCredited + RankW'(sq_prio[i]);
        else rank = RankSpent + RankW'(sq_prio[i]);
      end
      sq_key[i] = {sq_fn_done[i], rank, sq_rr_done[i]};
    end
  end

  // ---------------------------------------------------------------------------
  // Level one: best SQ of each group of 32
  // ---------------------------------------------------------------------------

  logic [NumGroups-1:0] l1_found;
  logic [KeyW-1:0] l1_key[NumGroups];
  logic [LocalW-1:0] l1_local[NumGroups];
  logic [FnW-1:0] l1_fn[NumGroups];
  logic [NumGroups-1:0] l1_marked;
  logic [ClassW-1:0] l1_class[NumGroups];

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [GroupSize-1:0] group_valid;
    logic [GroupSize-1:0][KeyW-1:0] group_key;
    logic [GroupSize-1:0][FnW+1+ClassW-1:0] group_data;
    logic found;
    logic [KeyW-1:0] min_key;
    logic [FnW+1+ClassW-1:0] min_data;
    logic [LocalW-1:0] min_index;

    for (genvar k = 0; k < GroupSize; k++) begin : g_leaf
      assign group_valid[k] = elig[g*GroupSize+k];
      assign group_key[k] = sq_key[g*GroupSize+k];
      assign group_data[k] = {
        sq_fn[g*GroupSize+k], sq_marked[g*GroupSize+k], sq_class[g*GroupSize+k]
      };
    end

    tnv_arb_min #(
        .N(GroupSize),
        .KeyW(KeyW),
        .DataW(FnW + 1 + ClassW)
    ) u_min (
        .valid(group_valid),
        .key(group_key),
        .data(group_data),
        .found(found),
        .min_key(min_key),
        .min_data(min_data),
        .min_index(min_index)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l1_found[g] <= 1'b0;
        l1_key[g] <= '0;
        l1_local[g] <= '0;
        l1_fn[g] <= '0;
        l1_marked[g] <= 1'b0;
        l1_class[g] <= '0;
      end else begin
        l1_found[g] <= found;
        l1_key[g] <= min_key;
        l1_local[g] <= min_index;
        {l1_fn[g], l1_marked[g], l1_class[g]} <= min_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Level two: best group winner that is still eligible
  // ---------------------------------------------------------------------------

  logic [NumGroups-1:0] top_valid;
  logic [NumGroups-1:0][KeyW-1:0] top_key;
  logic [NumGroups-1:0][PickDataW-1:0] top_data;
  logic top_found;
  logic [KeyW-1:0] pick_key;
  pick_data_t pick_data;
  logic [GroupW-1:0] pick_group;

  for (genvar g = 0; g < NumGroups; g++) begin : g_top
    logic [GroupSize-1:0] group_elig;
    logic [GroupSize-1:0] group_marked;
    assign group_elig = elig[g*GroupSize+:GroupSize];
    assign group_marked = sq_marked[g*GroupSize+:GroupSize];
    // A REWIND result since level one changes the pair bit, so that winner waits a cycle
    assign top_valid[g] = l1_found[g] && group_elig[l1_local[g]] &&
        (group_marked[l1_local[g]] == l1_marked[g]);
    assign top_key[g] = l1_key[g];
    assign top_data[g] = {l1_local[g], l1_fn[g], l1_marked[g], l1_class[g]};
  end

  tnv_arb_min #(
      .N(NumGroups),
      .KeyW(KeyW),
      .DataW(PickDataW)
  ) u_top (
      .valid(top_valid),
      .key(top_key),
      .data(top_data),
      .found(top_found),
      .min_key(pick_key),
      .min_data(pick_data),
      .min_index(pick_group)
  );

  // ---------------------------------------------------------------------------
  // Fetch sizing and issue
  // ---------------------------------------------------------------------------

  logic pick_last;
  logic pick_go;
  logic pick_wait;
  logic pick_en;
  logic [QPad-1:0] pick_fn_match;
  logic [QidW-1:0] pick_sq;
  logic [FnIndexW-1:0] pick_fn_index;
  logic pick_admin;
  logic [RankW-1:0] pick_rank;
  logic [LimitW-1:0] pick_burst;
  logic [CreditW-1:0] pick_tags;
  logic [LimitW-1:0] pick_limit;
  logic [1:0] pick_reads;
  logic pick_refill;
  logic [ReadsW-1:0] reads_used;

  // tnv_cmd keeps one table entry per FETCH that returned SQEs until it has
  // consumed them, which can be long after the reads drained, so entries are
  // counted apart from reads
  logic [ReadsW-1:0] entries_used;
  logic entries_ok;
  logic [InflightW-1:0] fetch_inflight;
  logic refetch_take;
  logic [FifoCountW-1:0] fifo_count;
  logic reads_ok;
  logic fifo_ok;
  logic qop_free;

  assign pick_sq = QidW'({pick_group, pick_data.local_index});
  assign pick_fn_index = fn_index(pick_data.fn);
  assign pick_admin = (pick_data.class_id == ClassAdmin);
  assign pick_rank = pick_key[KeyW-2-:RankW];
  assign pick_refill = (pick_rank >= RankSpent + RankW'(1));
  assign pick_reads = pick_data.marked ? 2'd2 : 2'd1;

  always_comb begin
    logic [LimitW-1:0] limit;
    pick_burst = LimitW'(1) << arb_weights[pick_fn_index].ab;
    if (pick_burst > LimitW'(MaxBurst)) pick_burst = LimitW'(MaxBurst);
    pick_tags = pick_admin ? tag_free : tag_free - CreditW'(NumFn);
    limit = (pick_burst < LimitW'(FetchMax)) ? pick_burst : LimitW'(FetchMax);
    if (pick_tags < CreditW'(limit)) limit = LimitW'(pick_tags);
    // A pair takes both entries even with a burst of one
    if (pick_data.marked && limit < LimitW'(2)) limit = LimitW'(2);
    pick_limit = limit;
  end

  assign qop_free = !qop_valid || qop_ready;
  assign reads_ok = (ReadsW'(reads_used) + ReadsW'(refetch_take) + ReadsW'(pick_reads)) <=
      ReadsW'(FetchReads);
  assign fifo_ok = (InflightW'(fifo_count) + fetch_inflight) < InflightW'(FifoDepth);
  assign entries_ok = entries_used < ReadsW'(FetchReads);
  assign pick_go = top_found && !pick_last && qop_free && fn_allowed[pick_fn_index] &&
      reads_ok && entries_ok && fifo_ok && !(sync_valid && (sync_fn == pick_data.fn));

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) pick_fn_match[i] = (sq_fn[i] == pick_data.fn);
  end

  // A spent class waits while a class with credit left still has work, even if that
  // SQ's own FETCH is in flight, so a round keeps its weights. The function is passed
  // over for this round meanwhile.
  assign pick_wait = pick_refill &&
      |(pick_fn_match & sq_credited & sq_valid & sq_work & sq_fn_ok & ~sq_parked & ~sq_held);
  assign pick_en = pick_go && !pick_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last <= 1'b0;
      qop_valid <= 1'b0;
      qop <= '0;
    end else begin
      pick_last <= pick_go;
      if (pick_en) begin
        qop_valid <= 1'b1;
        qop <= '0;
        qop.op <= QopFetch;
        qop.sq <= pick_sq;
        qop.fn <= pick_data.fn;
        qop.limit <= QcntW'(pick_limit);
        qop.pair <= pick_data.marked;
        qop.tag <= {1'b0, pick_data.marked, pick_limit};
      end else if (qop_ready) begin
        qop_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result decode
  // ---------------------------------------------------------------------------

  logic res_fetch;
  logic res_create;
  logic res_remove;
  logic res_sq_doorbell;
  logic res_cq_doorbell;
  logic res_rewind;
  logic res_unreserve;
  logic res_full;
  logic res_got;
  logic res_pair_miss;
  logic res_pair;
  logic [LimitW-1:0] res_limit;
  logic [1:0] res_reads_reserved;
  logic [1:0] res_reads;
  logic [QidW-1:0] res_cq;
  logic [QPad-1:0] res_sq_hit;
  logic [QPad-1:0] res_cq_match;
  logic [QPad-1:0] res_class_match;
  logic res_cq_held;
  logic res_holder;
  logic res_marked;
  logic res_claim;
  logic res_release;
  logic res_wake;
  logic res_credit_two;
  logic res_wrr_charge;
  logic res_spent;
  logic [WeightW-1:0] res_credit_before;
  logic [FnW-1:0] res_fn;
  logic res_sq_valid;
  logic [QidW-1:0] res_sq_cq;

  assign res_fetch = qres_valid && (qres.src == QsrcArb) && (qres.op == QopFetch);
  assign res_create = qres_valid && (qres.op == QopCreateSq) && (qres.err == QerrNone);
  assign res_remove = qres_valid && (((qres.op == QopDeleteSq) &&
      ((qres.err == QerrNone) || (qres.err == QerrInUse))) || (qres.op == QopClear));
  assign res_sq_doorbell = qres_valid && (qres.op == QopSqDoorbell) && (qres.err == QerrNone);
  assign res_cq_doorbell = qres_valid && (qres.op == QopCqDoorbell) && (qres.err == QerrNone);
  assign res_rewind = qres_valid && (qres.op == QopRewind) && (qres.err == QerrNone);
  assign res_unreserve = qres_valid && (qres.op == QopUnreserve) && (qres.err == QerrNone);
  assign res_full = res_fetch && (qres.err == QerrCqFull);
  assign res_got = res_fetch && (qres.count != '0);
  assign res_pair = qres.tag[PairBit];
  assign res_limit = qres.tag[LimitW-1:0];
  assign res_pair_miss = res_fetch && res_pair && (qres.count == '0) && (qres.err != QerrCqFull);
  assign res_reads_reserved = res_pair ? 2'd2 : 2'd1;
  assign res_reads = !res_got ? 2'd0 : (qres.wrap_split ? 2'd2 : 2'd1);
  assign res_credit_two = (qres.cq_credit >= QcntW'(2));
  assign res_wake = (res_cq_doorbell || res_rewind || res_unreserve) && (qres.cq_credit != '0);

  // Rewind and removal results name only the SQ, so its CQ comes from the flop copy
  // Reads of the result's own SQ use the decoded hit, since sq may lie past the array
  logic [QidW-1:0][QPad-1:0] sq_cq_bits;

  always_comb begin
    for (int unsigned b = 0; b < QidW; b++) begin
      for (int unsigned i = 0; i < QPad; i++) sq_cq_bits[b][i] = sq_cq[i][b];
    end
  end

  for (genvar b = 0; b < QidW; b++) begin : g_res_cq
    assign res_sq_cq[b] = |(sq_cq_bits[b] & res_sq_hit);
  end

  assign res_cq = (res_rewind || res_unreserve || res_remove) ? res_sq_cq : qres.cq;
  assign res_holder = |(sq_holder & res_sq_hit);
  assign res_marked = |(sq_marked & res_sq_hit);
  assign res_sq_valid = |(sq_valid & res_sq_hit);

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      res_sq_hit[i] = qres_valid && (qres.sq == QidW'(i)) && (i < NumQ);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      res_cq_match[i] = (sq_cq[i] == res_cq) && sq_valid[i];
      res_class_match[i] = (sq_fn[i] == qres.fn) && (sq_prio[i] == qres.prio) && !sq_admin[i];
    end
  end

  assign res_cq_held = |(sq_holder & res_cq_match);

  // A marked SQ takes the CQ when its REWIND lands or its pair fetch finds the CQ
  // short, unless another marked SQ already holds it
  assign res_claim = !res_cq_held && res_sq_valid && (res_rewind || (res_full && res_marked));
  assign res_release = res_holder && (res_remove || res_got || res_pair_miss);

  // Admin SQs belong to the function of the same number
  assign res_fn = (qres.sq < QidW'(NumFn)) ? FnW'(qres.sq) : qres.fn;

  // WRR credit charge of a fetch
  assign res_credit_before = wrr_credit[fn_index(qres.fn)][qres.prio];
  assign res_wrr_charge = res_got && fn_wrr[fn_index(
      qres.fn
  )] && !(qres.sq < QidW'(NumFn)) && (qres.prio != PrioUrgent);
  assign res_spent = res_wrr_charge && (res_credit_before <= WeightW'(qres.count));

  // ---------------------------------------------------------------------------
  // Per-SQ next state
  // ---------------------------------------------------------------------------

  logic [QPad-1:0] pick_hit;
  logic [QPad-1:0] sync_match;

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      pick_hit[i]   = pick_en && (pick_sq == QidW'(i));
      sync_match[i] = sync_valid && (sq_fn[i] == sync_fn);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      sq_valid_next[i] = sq_valid[i];
      sq_work_next[i] = sq_work[i];
      sq_parked_next[i] = sq_parked[i];
      sq_busy_next[i] = sq_busy[i];
      sq_marked_next[i] = sq_marked[i];
      sq_holder_next[i] = sq_holder[i];
      sq_held_next[i] = sq_held[i];
      sq_fn_ok_next[i] = sq_fn_ok[i];
      sq_wrr_next[i] = sq_wrr[i];
      sq_credited_next[i] = sq_credited[i];
      sq_fn_done_next[i] = sq_fn_done[i];
      sq_rr_done_next[i] = sq_rr_done[i];
      sq_cq_next[i] = sq_cq[i];
      sq_fn_next[i] = sq_fn[i];
      sq_prio_next[i] = sq_prio[i];

      // Results for this SQ
      if (res_sq_hit[i]) begin
        if (res_create) begin
          sq_valid_next[i] = 1'b1;
          sq_work_next[i] = 1'b0;
          sq_parked_next[i] = 1'b0;
          sq_marked_next[i] = 1'b0;
          sq_holder_next[i] = 1'b0;
          sq_held_next[i] = 1'b0;
          sq_cq_next[i] = qres.cq;
          sq_fn_next[i] = res_fn;
          sq_prio_next[i] = qres.prio;
          sq_fn_ok_next[i] = fn_allowed[fn_index(res_fn)];
          sq_wrr_next[i] = fn_wrr[fn_index(res_fn)];
          sq_credited_next[i] = (wrr_credit[fn_index(res_fn)][qres.prio] != '0);
          sq_fn_done_next[i] = 1'b0;
          sq_rr_done_next[i] = 1'b0;
        end
        if (res_remove) begin
          sq_valid_next[i]  = 1'b0;
          sq_work_next[i]   = 1'b0;
          sq_parked_next[i] = 1'b0;
          sq_marked_next[i] = 1'b0;
          sq_holder_next[i] = 1'b0;
          sq_held_next[i]   = 1'b0;
        end
        if (res_sq_doorbell) begin
          sq_work_next[i] = (qres.sq_avail != '0);
          sq_cq_next[i]   = qres.cq;
          sq_prio_next[i] = qres.prio;
        end
        if (res_fetch) begin
          sq_busy_next[i] = 1'b0;
          sq_work_next[i] = (qres.sq_avail != '0);
          if (res_full) sq_parked_next[i] = 1'b1;
          if (res_got || res_pair_miss) sq_marked_next[i] = 1'b0;
        end
        if (res_rewind) sq_marked_next[i] = 1'b1;
        if (res_claim) sq_holder_next[i] = 1'b1;
        if (res_release) sq_holder_next[i] = 1'b0;
      end

      // Other SQs on the same CQ
      if (res_cq_match[i]) begin
        if (res_claim && !res_sq_hit[i]) sq_held_next[i] = 1'b1;
        if (res_release) sq_held_next[i] = 1'b0;
        if (res_wake && (res_credit_two || !sq_marked_next[i])) sq_parked_next[i] = 1'b0;
      end

      // WRR class spent by this fetch
      if (res_spent && res_class_match[i]) sq_credited_next[i] = 1'b0;

      // Pick
      if (pick_hit[i]) sq_busy_next[i] = 1'b1;
      if (pick_go) begin
        if (pick_key[KeyW-1]) sq_fn_done_next[i] = 1'b0;
        if (pick_fn_match[i]) sq_fn_done_next[i] = 1'b1;
      end
      if (pick_en) begin
        if (pick_fn_match[i]) begin
          if (pick_key[0] && (sq_class[i] == pick_data.class_id)) sq_rr_done_next[i] = 1'b0;
          if (pick_refill && !sq_admin[i]) sq_credited_next[i] = 1'b1;
        end
        if (pick_hit[i]) sq_rr_done_next[i] = 1'b1;
      end

      // Function sync and drop
      if (sync_match[i]) begin
        sq_fn_ok_next[i] = fn_allowed[fn_index(sync_fn)];
        sq_wrr_next[i]   = fn_wrr[fn_index(sync_fn)];
        if (sync_drop) begin
          sq_valid_next[i] = 1'b0;
          sq_work_next[i] = 1'b0;
          sq_parked_next[i] = 1'b0;
          sq_marked_next[i] = 1'b0;
          sq_holder_next[i] = 1'b0;
          sq_held_next[i] = 1'b0;
          sq_credited_next[i] = 1'b0;
          sq_fn_done_next[i] = 1'b0;
          sq_rr_done_next[i] = 1'b0;
        end
      end

      if (i >= NumQ) begin
        sq_valid_next[i] = 1'b0;
        sq_busy_next[i]  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= '0;
      sq_work <= '0;
      sq_parked <= '0;
      sq_busy <= '0;
      sq_marked <= '0;
      sq_holder <= '0;
      sq_held <= '0;
      sq_fn_ok <= '0;
      sq_wrr <= '0;
      sq_credited <= '0;
      sq_fn_done <= '0;
      sq_rr_done <= '0;
      for (int unsigned i = 0; i < QPad; i++) begin
        sq_cq[i]   <= '0;
        sq_fn[i]   <= '0;
        sq_prio[i] <= '0;
      end
    end else begin
      sq_valid <= sq_valid_next;
      sq_work <= sq_work_next;
      sq_parked <= sq_parked_next;
      sq_busy <= sq_busy_next;
      sq_marked <= sq_marked_next;
      sq_holder <= sq_holder_next;
      sq_held <= sq_held_next;
      sq_fn_ok <= sq_fn_ok_next;
      sq_wrr <= sq_wrr_next;
      sq_credited <= sq_credited_next;
      sq_fn_done <= sq_fn_done_next;
      sq_rr_done <= sq_rr_done_next;
      sq_cq <= sq_cq_next;
      sq_fn <= sq_fn_next;
      sq_prio <= sq_prio_next;
    end
  end

  // ---------------------------------------------------------------------------
  // WRR credits per function, indexed by priority (high, medium, low)
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        for (int unsigned c = 0; c < 4; c++) wrr_credit[f][c] <= '0;
      end
    end else begin
      if (res_wrr_charge) begin
        if (res_spent) wrr_credit[fn_index(qres.fn)][qres.prio] <= '0;
        else wrr_credit[fn_index(qres.fn)][qres.prio] <= res_credit_before - WeightW'(qres.count);
      end
      if (pick_en && pick_refill) begin
        wrr_credit[pick_fn_index][1] <= WeightW'(arb_weights[pick_fn_index].hpw) + WeightW'(1);
        wrr_credit[pick_fn_index][2] <= WeightW'(arb_weights[pick_fn_index].mpw) + WeightW'(1);
        wrr_credit[pick_fn_index][3] <= WeightW'(arb_weights[pick_fn_index].lpw) + WeightW'(1);
      end
      if (sync_drop) begin
        for (int unsigned c = 1; c < 4; c++) wrr_credit[fn_index(sync_fn)][c] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tag credits, read slots and fetches in flight
  // ---------------------------------------------------------------------------

  // tag_free excludes the limits of FETCHes still in the context pipeline, and
  // tag_free + tag_pending is the credit count that tnv_cmd sees
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free <= CreditW'(NumTags);
      tag_pending <= '0;
      reads_used <= '0;
      entries_used <= '0;
      fetch_inflight <= '0;
    end else begin
      entries_used <= entries_used + ReadsW'(pick_en) -
          ReadsW'(res_fetch && qres.count == '0) - ReadsW'(fetch_entry_free);
      tag_free <= tag_free - (pick_en ? CreditW'(pick_limit) : '0) +
          (res_fetch ? CreditW'(res_limit) - CreditW'(qres.count) : '0) + CreditW'(tag_return);
      tag_pending <= tag_pending + (pick_en ? CreditW'(pick_limit) : '0) -
          (res_fetch ? CreditW'(res_limit) : '0);
      reads_used <= reads_used + (pick_en ? ReadsW'(pick_reads) : '0) + ReadsW'(refetch_take) -
          (res_fetch ? ReadsW'(res_reads_reserved) - ReadsW'(res_reads) : '0) -
          ReadsW'(fetch_done);
      fetch_inflight <= fetch_inflight + InflightW'(pick_en) - InflightW'(res_fetch);
    end
  end

  // ---------------------------------------------------------------------------
  // SQE reads to tnv_dma
  // ---------------------------------------------------------------------------

  tnv_fetch_req_t res_read;

  assign res_read = '{
          addr: qres.addr,
          count: 4'(qres.count),
          sq: qres.sq,
          slot: qres.slot,
          fn: qres.fn
      };

  tnv_arb_reads #(
      .FifoDepth(FifoDepth)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .result_valid(res_got),
      .result_read(res_read),
      .result_split(qres.wrap_split),
      .room(reads_used < ReadsW'(FetchReads)),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_req(fetch_req),
      .queued(fifo_count)
  );

  assign refetch_take = refetch_valid && refetch_ready;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tag_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free <= CreditW'(NumTags));
  a_tag_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) tag_free + tag_pending <= CreditW'(NumTags));
  a_reads_range :
  assert property (@(posedge clk) disable iff (!rst_n) reads_used <= ReadsW'(FetchReads));
  a_entries_range :
  assert property (@(posedge clk) disable iff (!rst_n) entries_used <= ReadsW'(FetchReads));
  a_entry_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_entry_free |-> entries_used != '0);
  a_fetch_fn_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_en |-> fn_ctl[pick_fn_index].rdy && fn_ctl[pick_fn_index].en && !fn_stopped[pick_fn_index]);
  a_fetch_not_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) pick_en |-> !fn_quiesce[pick_fn_index]);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_hit));
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) pick_en |-> elig[pick_sq[SqIndexW-1:0]]);
  a_sync_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sync_onehot));
  a_fetch_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_fetch |-> fetch_inflight != '0 && |(sq_busy & res_sq_hit));
  a_fetch_result_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_fetch |-> qres.count <= QcntW'(res_limit) && qres.count <= QcntW'(FetchMax));
  a_qop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_fetch_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> fetch_req.count >= 4'd1 && fetch_req.count <= 4'(FetchMax));
  a_one_holder :
  assert property (@(posedge clk) disable iff (!rst_n) res_claim |-> !res_cq_held);
`endif

endmodule
