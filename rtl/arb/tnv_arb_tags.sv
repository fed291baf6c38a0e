// Tags of each function for the SQ arbiter: counts from the FETCH to the return
// of each credit, with the admin SQ's share apart, and from them the flags and
// fetch caps that the pick reads. Picks, results and returns are counted a cycle
// late from flops, and the flags of the next pick still see the last pick.
module tnv_arb_tags
  import tnv_pkg::*;
  import tnv_arb_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned FnIndexW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1,
    localparam int unsigned FnSlots = 1 << FnIndexW
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // queue and vector ranges belong to other units
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    input tnv_arb_weights_t weights_at[FnSlots],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CreditW-1:0] tag_free,
    input logic pick_en,
    input logic [FnIndexW-1:0] pick_fn_index,
    input logic pick_admin,
    input logic [LimitW-1:0] pick_limit,
    input logic res_fetch,
    input logic [FnIndexW-1:0] res_fn_index,
    input logic res_admin,
    input logic [LimitW-1:0] res_unused,
    input logic [1:0] tag_return,
    input logic [FnW-1:0] tag_return_fn[2],
    input logic [1:0] tag_return_admin,
    output logic map_changed,
    output logic io_tags_one,
    output logic io_tags_two,
    output logic [LimitW-1:0] io_tags_cap,
    output logic [FnSlots-1:0] fn_admin_ok,
    output logic [FnSlots-1:0] fn_io_one,
    output logic [FnSlots-1:0] fn_io_two,
    output logic [BurstW-1:0] fn_admin_cap[FnSlots],
    output logic [BurstW-1:0] fn_io_cap[FnSlots]
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned FetchMax = Cfg.fetch_max;

  /* verilator lint_off UNUSEDSIGNAL */  // the client build has one function and reads no bit
  function automatic logic [FnIndexW-1:0] fn_index(input logic [FnW-1:0] fn);
    return (NumFn > 1) ? fn[FnIndexW-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The counts work from a copy of each function's quota and valid bit. The
  // arbiter picks nothing in the cycle in which the copy changes, because the
  // flags of that cycle were still worked out from the old copy.
  logic [NumFn-1:0] map_valid_q;
  logic [TagW:0] map_quota_q[NumFn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= '0;
      map_changed <= 1'b0;
      for (int unsigned f = 0; f < NumFn; f++) map_quota_q[f] <= '0;
    end else begin
      map_changed <= 1'b0;
      for (int unsigned f = 0; f < NumFn; f++) begin
        if ((fn_map[f].valid != map_valid_q[f]) || (fn_map[f].tag_quota != map_quota_q[f])) begin
          map_changed <= 1'b1;
        end
        map_valid_q[f] <= fn_map[f].valid;
        map_quota_q[f] <= fn_map[f].tag_quota;
      end
    end
  end

  // Only picks make a count grow, and the base values below already hold the
  // last pick, so the flags worked out from them are exact for the next one
  localparam int unsigned ReserveW = $clog2(NumFn + 1);
  localparam int unsigned RoomW = CreditW + 1;

  // Function numbers are kept decoded, one bit per function
  logic [NumFn-1:0] issued_at;
  logic issued_admin;
  logic [LimitW-1:0] issued_limit;
  logic unused_valid;
  logic [NumFn-1:0] unused_at;
  logic unused_admin;
  logic [LimitW-1:0] unused_count;
  logic [NumFn-1:0] returned_first_at;
  logic [NumFn-1:0] returned_second_at;
  logic [1:0] returned_admin;
  logic [CreditW-1:0] fn_held[NumFn];
  logic [CreditW-1:0] fn_admin_held[NumFn];
  logic [CreditW-1:0] fn_held_base[NumFn];
  logic [CreditW-1:0] fn_admin_held_base[NumFn];
  logic [FnIndexW-1:0] return_index[2];

  assign return_index[0] = fn_index(tag_return_fn[0]);
  assign return_index[1] = fn_index(tag_return_fn[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_at <= '0;
      issued_admin <= 1'b0;
      issued_limit <= '0;
      unused_valid <= 1'b0;
      unused_at <= '0;
      unused_admin <= 1'b0;
      unused_count <= '0;
      returned_first_at <= '0;
      returned_second_at <= '0;
      returned_admin <= '0;
    end else begin
      issued_admin <= pick_admin;
      issued_limit <= pick_limit;
      unused_valid <= res_fetch;
      unused_admin <= res_admin;
      unused_count <= res_unused;
      returned_admin <= tag_return_admin;
      for (int unsigned f = 0; f < NumFn; f++) begin
        issued_at[f] <= pick_en && (pick_fn_index == FnIndexW'(f));
        unused_at[f] <= res_fetch && (res_fn_index == FnIndexW'(f));
        returned_first_at[f] <= (tag_return != 2'd0) && (return_index[0] == FnIndexW'(f));
        returned_second_at[f] <= (tag_return == 2'd2) && (return_index[1] == FnIndexW'(f));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      logic [CreditW-1:0] add;
      logic [CreditW-1:0] add_admin;
      logic [CreditW-1:0] sub;
      logic [CreditW-1:0] sub_admin;
      logic ret_first;
      logic ret_second;
      add = issued_at[f] ? CreditW'(issued_limit) : '0;
      add_admin = issued_admin ? add : '0;
      sub = unused_at[f] ? CreditW'(unused_count) : '0;
      sub_admin = unused_admin ? sub : '0;
      ret_first = returned_first_at[f];
      ret_second = returned_second_at[f];
      fn_held_base[f] = fn_held[f] + add - sub - CreditW'(ret_first) - CreditW'(ret_second);
      fn_admin_held_base[f] = fn_admin_held[f] + add_admin - sub_admin -
          CreditW'(ret_first && returned_admin[0]) - CreditW'(ret_second && returned_admin[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_held[f] <= '0;
        fn_admin_held[f] <= '0;
      end
    end else begin
      fn_held <= fn_held_base;
      fn_admin_held <= fn_admin_held_base;
    end
  end

  // Each valid function whose admin SQ holds no tag keeps one back. I/O fetches
  // of every function leave all of these, and an admin fetch may take its own.
  // The reserve bits are flops that lag tag_free by a cycle. Counting a
  // function's reserve as kept while an admin credit of it is on its way to the
  // counters covers that cycle, and only ever keeps more tags back.
  logic [NumFn-1:0] fn_reserve_q;
  logic [NumFn-1:0] fn_admin_moving;
  logic [NumFn-1:0] fn_reserve;
  logic [ReserveW+1:0] reserve_total;
  logic signed [RoomW-1:0] pool_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_reserve_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        fn_reserve_q[f] <= fn_map[f].valid && (fn_admin_held_base[f] == '0);
      end
    end
  end

  always_comb begin
    reserve_total = (ReserveW + 2)'(unused_valid && unused_admin && (unused_count != '0)) +
        (ReserveW + 2)'((|returned_first_at) && returned_admin[0]) +
        (ReserveW + 2)'((|returned_second_at) && returned_admin[1]);
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_admin_moving[f] = (unused_at[f] && unused_admin && (unused_count != '0)) ||
          (returned_first_at[f] && returned_admin[0]) ||
          (returned_second_at[f] && returned_admin[1]);
      fn_reserve[f] = fn_reserve_q[f] || (map_valid_q[f] && fn_admin_moving[f]);
      reserve_total = reserve_total + (ReserveW + 2)'(fn_reserve_q[f]);
    end
  end

  assign pool_room = $signed({1'b0, tag_free}) - $signed(RoomW'(reserve_total));

  function automatic logic [LimitW-1:0] room_cap(input logic signed [RoomW-1:0] room);
    if (room >= $signed(RoomW'(FetchMax))) return LimitW'(FetchMax);
    else if (room > $signed(RoomW'(0))) return LimitW'(room);
    else return '0;
  endfunction

  function automatic logic [BurstW-1:0] min_cap(input logic [LimitW-1:0] a,
                                                input logic [LimitW-1:0] b);
    return (a < b) ? BurstW'(a) : BurstW'(b);
  endfunction

  // Flags of the next pick, from the counts that include the last one
  logic [LimitW-1:0] pool_cap;
  logic [LimitW-1:0] pool_cap_own;
  logic [LimitW-1:0] fn_burst[NumFn];

  assign pool_cap = room_cap(pool_room);
  assign pool_cap_own = room_cap(pool_room + $signed(RoomW'(1)));

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      logic [LimitW-1:0] burst;
      burst = LimitW'(1) << weights_at[f].ab;
      fn_burst[f] = (burst > LimitW'(FetchMax)) ? LimitW'(FetchMax) : burst;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_tags_one <= 1'b0;
      io_tags_two <= 1'b0;
      io_tags_cap <= '0;
      fn_admin_ok <= '0;
      fn_io_one <= '0;
      fn_io_two <= '0;
      for (int unsigned f = 0; f < FnSlots; f++) begin
        fn_admin_cap[f] <= '0;
        fn_io_cap[f] <= '0;
      end
    end else begin
      io_tags_one <= (pool_room >= $signed(RoomW'(1)));
      io_tags_two <= (pool_room >= $signed(RoomW'(2)));
      io_tags_cap <= pool_cap;
      for (int unsigned f = 0; f < NumFn; f++) begin
        logic signed [RoomW-1:0] room;
        logic signed [RoomW-1:0] io_room;
        logic [LimitW-1:0] admin_pool;
        room = map_valid_q[f] ? $signed({2'b0, map_quota_q[f]}) - $signed({1'b0, fn_held_base[f]}) :
            '0;
        io_room = room - $signed(RoomW'(fn_reserve[f]));
        admin_pool = fn_reserve[f] ? pool_cap_own : pool_cap;
        fn_admin_ok[f] <= (room >= $signed(RoomW'(1))) && (admin_pool != '0);
        fn_io_one[f] <= (io_room >= $signed(RoomW'(1))) && (pool_room >= $signed(RoomW'(1)));
        fn_io_two[f] <= (io_room >= $signed(RoomW'(2))) && (pool_room >= $signed(RoomW'(2)));
        fn_admin_cap[f] <= min_cap(LimitW'(min_cap(fn_burst[f], room_cap(room))), admin_pool);
        fn_io_cap[f] <= min_cap(fn_burst[f], room_cap(io_room));
      end
    end
  end

`ifndef SYNTHESIS
  logic quota_kept;

  always_comb begin
    quota_kept = 1'b1;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (issued_at[f] && (fn_held_base[f] > CreditW'(map_quota_q[f]))) begin
        quota_kept = 1'b0;
      end
    end
  end

  // The counts hold every tag that is not free, each under its own function
  int unsigned held_sum;
  logic admin_within;

  always_comb begin
    held_sum = 0;
    admin_within = 1'b1;
    for (int unsigned f = 0; f < NumFn; f++) begin
      held_sum += 32'(fn_held_base[f]);
      if (fn_admin_held_base[f] > fn_held_base[f]) admin_within = 1'b0;
    end
  end

  a_counts_match_pool :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + 32'(tag_free) == Cfg.num_tags);
  a_admin_within :
  assert property (@(posedge clk) disable iff (!rst_n) admin_within);
  a_quota_kept :
  assert property (@(posedge clk) disable iff (!rst_n) quota_kept);
  a_issued_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issued_at));
`endif

endmodule
