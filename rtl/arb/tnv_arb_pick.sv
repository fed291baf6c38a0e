// Pick tree of the SQ arbiter. Level one registers the best eligible SQ of each
// group of 32 by its key (function round robin, rank, round robin in the class).
// Level two checks that each group winner is still eligible and takes the best of
// them, carrying what the issue needs of the winner's function so that little
// logic follows the tree.
module tnv_arb_pick
  import tnv_pkg::*;
  import tnv_arb_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumGroups = (Cfg.num_q + GroupSize - 1) / GroupSize,
    localparam int unsigned QPad = NumGroups * GroupSize,
    localparam int unsigned FnIndexW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1,
    localparam int unsigned FnSlots = 1 << FnIndexW
) (
    input logic clk,
    input logic rst_n,
    input logic [QPad-1:0] sq_valid,
    input logic [QPad-1:0] sq_work,
    input logic [QPad-1:0] sq_parked,
    input logic [QPad-1:0] sq_busy,
    input logic [QPad-1:0] sq_held,
    input logic [QPad-1:0] sq_fn_ok,
    input logic [QPad-1:0] sq_marked,
    input logic [QPad-1:0] sq_wrr,
    input logic [QPad-1:0] sq_credited,
    input logic [QPad-1:0] sq_fn_done,
    input logic [QPad-1:0] sq_rr_done,
    input logic [FnW-1:0] sq_fn[QPad],
    input logic [1:0] sq_prio[QPad],
    input logic admin_tags_one,
    input logic io_tags_one,
    input logic io_tags_two,
    input logic [FnSlots-1:0] fn_allowed_at,
    input tnv_arb_weights_t weights_at[FnSlots],
    input logic sync_valid,
    input logic [FnW-1:0] sync_fn,
    output logic [ClassW-1:0] sq_class[QPad],
    output logic pick_found,
    output logic [KeyW-1:0] pick_key,
    output tnv_arb_pick_t pick
);

  localparam int unsigned NumQ = Cfg.num_q;
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned LeafW = FnW + 1 + ClassW;
  localparam int unsigned TopW = LocalW + LeafW + 2 + BurstW;

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and reads no bit
  function automatic logic [FnIndexW-1:0] fn_index(input logic [FnW-1:0] fn);
    return (NumFn > 1) ? fn[FnIndexW-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Eligibility and keys
  logic [QPad-1:0] sq_admin;
  logic [QPad-1:0] ready;
  logic [QPad-1:0] elig;
  logic [KeyW-1:0] sq_key[QPad];

  always_comb begin
    for (int unsigned i = 0; i < QPad; i++) begin
      logic tags_ok;
      logic [RankW-1:0] rank;
      sq_admin[i] = (i < NumFn);
      if (sq_admin[i]) tags_ok = admin_tags_one;
      else if (sq_marked[i]) tags_ok = io_tags_two;
      else tags_ok = io_tags_one;
      ready[i] = (i < NumQ) && sq_valid[i] && sq_work[i] && !sq_parked[i] && !sq_busy[i] &&
          !sq_held[i] && sq_fn_ok[i];
      elig[i] = ready[i] && tags_ok;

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

  // A spent class waits while a class with credit left still has work, even if that
  // SQ's own FETCH is in flight, so a round keeps its weights
  logic [QPad-1:0] credit_work;
  logic [FnSlots-1:0] fn_credit_work;

  assign credit_work = sq_credited & sq_valid & sq_work & sq_fn_ok & ~sq_parked & ~sq_held;

  always_comb begin
    for (int unsigned f = 0; f < FnSlots; f++) begin
      logic [QPad-1:0] member;
      for (int unsigned i = 0; i < QPad; i++) member[i] = (fn_index(sq_fn[i]) == FnIndexW'(f));
      fn_credit_work[f] = (f < NumFn) && |(member & credit_work);
    end
  end

  // Burst cap of each function, at most one fetch
  logic [BurstW-1:0] fn_burst[FnSlots];

  always_comb begin
    for (int unsigned f = 0; f < FnSlots; f++) begin
      logic [7:0] burst;
      burst = 8'd1 << weights_at[f].ab;
      fn_burst[f] = (burst > 8'(Cfg.fetch_max)) ? BurstW'(Cfg.fetch_max) : BurstW'(burst);
    end
  end

  // Level one: best SQ of each group of 32
  logic [NumGroups-1:0] l1_found;
  logic [KeyW-1:0] l1_key[NumGroups];
  logic [LocalW-1:0] l1_local[NumGroups];
  logic [3:0] l1_upper[NumGroups];
  logic [7:0] l1_lower[NumGroups];
  logic [FnW-1:0] l1_fn[NumGroups];
  logic [NumGroups-1:0] l1_marked;
  logic [ClassW-1:0] l1_class[NumGroups];

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [GroupSize-1:0] group_valid;
    logic [GroupSize-1:0][KeyW-1:0] group_key;
    logic [GroupSize-1:0][LeafW-1:0] group_data;
    logic found;
    logic [KeyW-1:0] min_key;
    logic [LeafW-1:0] min_data;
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
        .DataW(LeafW)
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
        l1_upper[g] <= '0;
        l1_lower[g] <= '0;
        l1_fn[g] <= '0;
        l1_marked[g] <= 1'b0;
        l1_class[g] <= '0;
      end else begin
        l1_found[g] <= found;
        l1_key[g] <= min_key;
        l1_local[g] <= min_index;
        l1_upper[g] <= 4'd1 << min_index[4:3];
        l1_lower[g] <= 8'd1 << min_index[2:0];
        {l1_fn[g], l1_marked[g], l1_class[g]} <= min_data;
      end
    end
  end

  // Level two: best group winner that is still eligible
  logic [NumGroups-1:0] top_valid;
  logic [NumGroups-1:0][KeyW-1:0] top_key;
  logic [NumGroups-1:0][TopW-1:0] top_data;
  logic [TopW-1:0] pick_data;
  logic [GroupW-1:0] pick_group;

  for (genvar g = 0; g < NumGroups; g++) begin : g_top
    logic [GroupSize-1:0] group_ready;
    logic [GroupSize-1:0] group_marked;
    logic tags_ok;
    logic allowed;
    logic refill;
    logic wait_round;

    assign group_ready = ready[g*GroupSize+:GroupSize];
    assign group_marked = sq_marked[g*GroupSize+:GroupSize];

    // The winner's tag need follows from its class and pair bit, so only its
    // ready bit is looked up, by its index decoded in two parts at level one.
    // A REWIND result since level one changes the pair bit, so that winner
    // waits a cycle.
    logic [GroupSize-1:0] winner;

    for (genvar k = 0; k < GroupSize; k++) begin : g_winner
      assign winner[k] = l1_upper[g][k/8] && l1_lower[g][k%8];
    end

    always_comb begin
      if (l1_class[g] == ClassAdmin) tags_ok = admin_tags_one;
      else if (l1_marked[g]) tags_ok = io_tags_two;
      else tags_ok = io_tags_one;
    end

    assign top_valid[g] = l1_found[g] && (|(winner & group_ready)) && tags_ok &&
        ((|(winner & group_marked)) == l1_marked[g]);

    assign allowed = fn_allowed_at[fn_index(l1_fn[g])] && !(sync_valid && (sync_fn == l1_fn[g]));
    assign refill = (l1_key[g][KeyW-2-:RankW] >= RankSpent + RankW'(1));
    assign wait_round = refill && fn_credit_work[fn_index(l1_fn[g])];

    assign top_key[g] = l1_key[g];
    assign top_data[g] = {
      l1_local[g], l1_fn[g], l1_marked[g], l1_class[g], allowed, wait_round,
      fn_burst[fn_index(l1_fn[g])]
    };
  end

  tnv_arb_min #(
      .N(NumGroups),
      .KeyW(KeyW),
      .DataW(TopW)
  ) u_top (
      .valid(top_valid),
      .key(top_key),
      .data(top_data),
      .found(pick_found),
      .min_key(pick_key),
      .min_data(pick_data),
      .min_index(pick_group)
  );

  always_comb begin
    pick = '0;
    pick.group = GroupIdxW'(pick_group);
    {pick.local_index, pick.fn, pick.marked, pick.class_id, pick.allowed, pick.wait_round,
     pick.burst} = pick_data;
  end

`ifndef SYNTHESIS
  logic [QidW-1:0] pick_sq;

  assign pick_sq = {pick.group, pick.local_index};

  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_found |-> 32'(pick_sq) < QPad && elig[pick_sq[$clog2(QPad)-1:0]]);
  for (genvar g = 0; g < NumGroups; g++) begin : g_onehot_check
    a_winner_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        l1_found[g] |-> g_top[g].winner == (GroupSize'(1) << l1_local[g]));
  end
  a_burst_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_found |-> pick.burst >= BurstW'(1) && 32'(pick.burst) <= Cfg.fetch_max);
`endif

endmodule
