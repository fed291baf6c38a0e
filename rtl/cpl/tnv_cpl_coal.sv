// Interrupt coalescing in front of the MSI-X message path. A vector with
// coalescing on counts its entries in a state RAM and lets a request through
// when the count reaches THR + 1, and a scan that visits one vector a cycle
// lets it through once TIME ticks of 100 us have passed since its first entry.
// Every other request goes straight on in the same cycle. Each vector keeps
// its owner's coalescing enable in a flop, which a fill rewrites over the
// function's vector range when the function's setting changes or it goes live.
// After reset a sweep zeroes the state RAM, and requests and the scan wait
// for it.
module tnv_cpl_coal
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned TickCycles = 33300,
    localparam int unsigned VecIdxW = $clog2(Cfg.num_vec)
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] coalesce[Cfg.num_fn],
    input logic [Cfg.num_vec-1:0] vec_cd,
    input logic [Cfg.num_fn-1:0] fn_live,
    input logic in_valid,
    output logic in_ready,
    input logic [VecIdxW-1:0] in_vec,
    input logic [FnW-1:0] in_fn,
    output logic out_valid,
    input logic out_ready,
    output logic [VecIdxW-1:0] out_vec,
    output logic [FnW-1:0] out_fn,
    /* verilator lint_off UNUSEDSIGNAL */  // only the vector ranges are read
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the owner's number comes with each request
    input tnv_vec_owner_t vec_owner[Cfg.num_vec]
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned NumVec = Cfg.num_vec;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned FnPad = 2 ** FnIdxW;
  localparam int unsigned VecPad = 2 ** VecIdxW;
  localparam int unsigned TickW = $clog2(TickCycles);
  localparam int unsigned FireDepth = 4;
  localparam int unsigned FireCntW = $clog2(FireDepth + 1);
  localparam int unsigned LocalVecW = 9;

  // Set Features Interrupt Coalescing, CDW11 bits 15:0
  typedef struct packed {
    logic [7:0] time_ticks;
    logic [7:0] thr;
  } setting_t;

  // The function is kept with the count, for the scan to find its setting
  typedef struct packed {
    logic [FnIdxW-1:0] fn;
    logic [7:0] count;
    logic [7:0] start;
  } state_t;

  typedef struct packed {
    logic [FnIdxW-1:0] fn;
    logic [VecIdxW-1:0] vec;
  } fire_t;

  localparam int unsigned StateW = $bits(state_t);

  // Settings
  setting_t fn_set[FnPad];
  logic [NumFn-1:0] fn_coal;
  logic [NumFn-1:0] fn_coal_q;
  logic [NumFn-1:0] clean;
  logic [NumFn-1:0] sweep;
  logic [FnPad-1:0] clean_pad;
  logic [FnPad-1:0] sweep_pad;
  logic [FnPad-1:0] fn_coal_pad;
  logic [NumVec-1:0] coal_on;
  logic [VecPad-1:0] coal_on_pad;

  // Enable table and its fill
  logic [NumVec-1:0] vec_coal;
  logic [NumFn-1:0] fn_coal_tab;
  logic [NumFn-1:0] live_q;
  logic [NumFn-1:0] fill_due;
  logic [NumFn-1:0] fill_need;
  logic [NumFn-1:0] stale;
  logic [FnPad-1:0] stale_pad;
  logic [FnIdxW-1:0] fill_pick;
  logic [NumFn-1:0] fill_grant_unused;
  logic fill_any;
  logic fill_start;
  logic fill_active;
  logic [FnIdxW-1:0] fill_fn;
  logic [VecIdxW-1:0] fill_idx;
  logic [LocalVecW-1:0] fill_left;
  logic fill_value;
  /* verilator lint_off UNUSEDSIGNAL */  // only the vector range and valid are read
  tnv_be_fn_t fill_map;
  /* verilator lint_on UNUSEDSIGNAL */

  // Time base
  logic [TickW-1:0] presc;
  logic [7:0] now;

  // Routing
  logic [FnIdxW-1:0] in_fn_idx;
  logic in_hold;
  logic in_coal;
  logic hold_pass;
  logic show_fire;
  logic take_ok;
  logic take;
  logic fire_valid;
  logic fire_ready;
  fire_t fire_head;
  logic [FireCntW-1:0] fire_count;
  logic fire_push;
  logic fire_room;
  fire_t fire_in;

  // Raise stage
  logic r1_valid;
  logic [VecIdxW-1:0] r1_vec;
  logic [FnIdxW-1:0] r1_fn;
  state_t r1_ram;
  state_t r1_cur;
  logic [7:0] r1_thr;
  logic r1_fire;
  state_t r1_next;

  // Scan stage
  logic [VecIdxW-1:0] scan_idx;
  logic scan_prio;
  logic s1_valid;
  logic [VecIdxW-1:0] s1_vec;
  logic [FnIdxW-1:0] s1_fn;
  logic s1_on;
  state_t s1_ram;
  state_t s1_cur;
  logic [7:0] s1_time;
  logic [7:0] s1_age;
  logic s1_due;
  logic s1_clear;
  logic s1_write;
  logic s1_fail;
  logic s1_done;
  logic wrap;

  // Reset sweep
  logic init_active;
  logic [VecIdxW-1:0] init_idx;

  // State write, kept one cycle for the reads that passed it
  logic wr_en;
  logic [VecIdxW-1:0] wr_vec;
  state_t wr_data;
  logic wr_valid_q;
  logic [VecIdxW-1:0] wr_vec_q;
  state_t wr_data_q;

  for (genvar f = 0; f < FnPad; f++) begin : g_fn_set
    if (f < NumFn) begin : g_used
      assign fn_set[f] = coalesce[f];
    end else begin : g_unused
      assign fn_set[f] = '0;
    end
  end

  // A threshold or time of 0 asks for a message per entry
  for (genvar f = 0; f < NumFn; f++) begin : g_fn_coal
    assign fn_coal[f] = (fn_set[f].thr != '0) && (fn_set[f].time_ticks != '0);
  end

  // Padding functions past num_fn count as swept
  assign clean_pad = FnPad'(clean);
  assign sweep_pad = FnPad'(sweep) | ~FnPad'({NumFn{1'b1}});
  assign fn_coal_pad = FnPad'(fn_coal_q);

  // A function's vectors are filled again when its setting no longer matches
  // the one in the table, and when it goes live, since FN_CONFIG moves vectors
  // only between functions that are not ready. One function is filled at a
  // time, one vector a cycle, and functions take turns. The setting is taken
  // a cycle late to keep the inputs off the request path.
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      fill_need[f] = fill_due[f] || (fn_coal_q[f] != fn_coal_tab[f]);
      stale[f] = fill_need[f] || (fill_active && fill_fn == FnIdxW'(f));
    end
  end

  if (NumFn > 1) begin : g_fill_pick
    tnv_rr_arb #(
        .N(NumFn)
    ) u_fill_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(fill_need),
        .advance(fill_start),
        .grant(fill_grant_unused),
        .grant_idx(fill_pick),
        .grant_valid(fill_any)
    );
  end else begin : g_fill_single
    assign fill_grant_unused = fill_need;
    assign fill_pick = '0;
    assign fill_any = fill_need[0];
  end

  assign stale_pad  = FnPad'(stale);
  assign fill_start = !fill_active && fill_any;
  assign fill_map   = fn_map[fill_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      fn_coal_q <= '0;
      fill_due <= '0;
      fn_coal_tab <= '0;
      fill_active <= 1'b0;
      fill_fn <= '0;
      fill_idx <= '0;
      fill_left <= '0;
      fill_value <= 1'b0;
    end else begin
      live_q <= fn_live;
      fn_coal_q <= fn_coal;
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (fn_live[f] && !live_q[f]) fill_due[f] <= 1'b1;
        else if (fill_start && fill_pick == FnIdxW'(f)) fill_due[f] <= 1'b0;
      end

      // A function without vectors only takes its setting
      if (fill_start) begin
        fn_coal_tab[fill_pick] <= fn_coal_q[fill_pick];
        fill_active <= fill_map.valid && (fill_map.vec_count != '0);
        fill_fn <= fill_pick;
        fill_idx <= VecIdxW'(fill_map.vec_base);
        fill_left <= LocalVecW'(fill_map.vec_count - 1'b1);
        fill_value <= fn_coal_q[fill_pick];
      end else if (fill_active) begin
        fill_idx <= fill_idx + 1'b1;
        fill_left <= fill_left - 1'b1;
        if (fill_left == '0) fill_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_coal <= '0;
    end else if (fill_active) begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        if (fill_idx == VecIdxW'(v)) vec_coal[v] <= fill_value;
      end
    end
  end

  // Admin vectors, vectors without owner and vectors with CD set are never
  // coalesced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coal_on <= '0;
    end else begin
      for (int unsigned v = 0; v < NumVec; v++) begin
        coal_on[v] <= vec_coal[v] && !vec_cd[v] && vec_owner[v].valid && !vec_owner[v].first;
      end
    end
  end

  assign coal_on_pad = VecPad'(coal_on);

  // 100 us ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presc <= '0;
      now   <= '0;
    end else if (presc == TickW'(TickCycles - 1)) begin
      presc <= '0;
      now   <= now + 1'b1;
    end else begin
      presc <= presc + 1'b1;
    end
  end

  // Routing. A request shown to the message path stays until it is taken.
  // The function's own setting turns coalescing off at once, while turning
  // it on waits for the fill, and so do the function's requests meanwhile.
  assign in_fn_idx = FnIdxW'(in_fn);
  assign in_hold = in_valid && clean_pad[in_fn_idx] && fn_coal_pad[in_fn_idx]
                   && stale_pad[in_fn_idx] && !hold_pass;
  assign in_coal = coal_on_pad[in_vec] && clean_pad[in_fn_idx] && fn_coal_pad[in_fn_idx]
                   && !hold_pass;
  assign show_fire = fire_valid && !hold_pass;
  assign take_ok = !init_active && !scan_prio && (fire_count <= FireCntW'(FireDepth - 2));
  assign take = in_valid && in_coal && take_ok && !in_hold;
  assign in_ready = !in_hold && (in_coal ? take_ok : (!show_fire && out_ready));
  assign out_valid = show_fire || (in_valid && !in_coal && !in_hold);
  assign out_vec = show_fire ? fire_head.vec : in_vec;
  assign out_fn = show_fire ? FnW'(fire_head.fn) : in_fn;
  assign fire_ready = show_fire && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_pass <= 1'b0;
    else hold_pass <= out_valid && !out_ready && !show_fire;
  end

  // Messages due, from both stages
  tnv_fifo #(
      .data_t(fire_t),
      .Depth (FireDepth)
  ) u_fire_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(fire_push),
      .in_ready(fire_room),
      .in_data(fire_in),
      .out_valid(fire_valid),
      .out_ready(fire_ready),
      .out_data(fire_head),
      .count(fire_count)
  );

  // State RAM copies, one read port for requests and one for the scan
  state_t ram_a_rdata;
  state_t ram_b_rdata;

  tnv_ram_1r1w #(
      .Depth(NumVec),
      .Width(StateW)
  ) u_state_raise (
      .clk(clk),
      .re(take),
      .raddr(in_vec),
      .rdata(ram_a_rdata),
      .we(wr_en),
      .waddr(wr_vec),
      .wdata(wr_data)
  );

  tnv_ram_1r1w #(
      .Depth(NumVec),
      .Width(StateW)
  ) u_state_scan (
      .clk(clk),
      .re(1'b1),
      .raddr(scan_idx),
      .rdata(ram_b_rdata),
      .we(wr_en),
      .waddr(wr_vec),
      .wdata(wr_data)
  );

  // The state RAM is zeroed after reset, one vector a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_idx <= '0;
    end else if (init_active) begin
      init_idx <= init_idx + 1'b1;
      if (init_idx == VecIdxW'(NumVec - 1)) init_active <= 1'b0;
    end
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_vec <= '0;
      r1_fn <= '0;
      s1_valid <= 1'b0;
      s1_vec <= '0;
      s1_on <= 1'b0;
      scan_idx <= '0;
      scan_prio <= 1'b0;
    end else begin
      r1_valid <= take;
      if (take) begin
        r1_vec <= in_vec;
        r1_fn  <= in_fn_idx;
      end

      // A visit that could not write is read again, and the one behind it
      // is dropped
      scan_prio <= s1_fail;
      if (init_active) begin
        s1_valid <= 1'b0;
      end else if (s1_fail) begin
        s1_valid <= 1'b0;
        scan_idx <= s1_vec;
      end else begin
        s1_valid <= 1'b1;
        s1_vec <= scan_idx;
        s1_on <= coal_on_pad[scan_idx];
        scan_idx <= (scan_idx == VecIdxW'(NumVec - 1)) ? '0 : scan_idx + 1'b1;
      end
    end
  end

  // Forward the write of the cycle before, which the RAM read missed
  assign r1_ram  = ram_a_rdata;
  assign s1_ram  = ram_b_rdata;
  assign r1_cur  = (wr_valid_q && wr_vec_q == r1_vec) ? wr_data_q : r1_ram;
  assign s1_cur  = (wr_valid_q && wr_vec_q == s1_vec) ? wr_data_q : s1_ram;
  assign s1_fn   = s1_cur.fn;
  assign r1_thr  = fn_set[r1_fn].thr;
  assign s1_time = fn_set[s1_fn].time_ticks;

  // Request stage. A function that went down since the request was routed
  // gets its message at once.
  always_comb begin
    r1_fire = 1'b1;
    r1_next = '0;
    if (clean_pad[r1_fn] && r1_cur.count < r1_thr) begin
      r1_fire = 1'b0;
      r1_next.fn = r1_fn;
      r1_next.count = r1_cur.count + 1'b1;
      r1_next.start = (r1_cur.count == '0) ? now : r1_cur.start;
    end
  end

  // Scan stage. Vectors of a function being swept are zeroed without a
  // message, others send what they gathered once their time is up or their
  // coalescing was turned off. A vector with a count holds the function that
  // raised it, and one without is left alone whatever its function.
  assign s1_age = now - s1_cur.start;
  assign s1_clear = sweep_pad[s1_fn] && !clean_pad[s1_fn];
  assign s1_due = clean_pad[s1_fn] && (s1_cur.count != '0)
                  && (!s1_on || !fn_coal_pad[s1_fn] || s1_age >= s1_time);
  assign s1_write = s1_valid && (s1_clear || s1_due);
  assign s1_fail = s1_write && (r1_valid || (s1_due && !fire_room));
  assign s1_done = s1_valid && !s1_fail;
  assign wrap = s1_done && (s1_vec == VecIdxW'(NumVec - 1));

  // One write a cycle: the reset sweep, then the request stage
  always_comb begin
    wr_en = init_active || r1_valid || (s1_write && !s1_fail);
    wr_vec = init_active ? init_idx : r1_valid ? r1_vec : s1_vec;
    wr_data = r1_valid ? r1_next : '0;
    fire_push = (r1_valid && r1_fire) || (s1_due && s1_write && !s1_fail);
    fire_in = r1_valid ? '{fn: r1_fn, vec: r1_vec} : '{fn: s1_fn, vec: s1_vec};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_vec_q   <= '0;
      wr_data_q  <= '0;
    end else begin
      wr_valid_q <= wr_en;
      wr_vec_q   <= wr_vec;
      wr_data_q  <= wr_data;
    end
  end

  // A function is clean once a whole scan pass has zeroed its vectors with
  // the function down or not yet clean. Every function starts with a sweep,
  // which the first pass after the reset sweep completes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean <= '0;
      sweep <= '1;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (wrap) begin
          clean[f] <= fn_live[f] && (clean[f] || sweep[f]);
          sweep[f] <= !(fn_live[f] && (clean[f] || sweep[f]));
        end else if (!fn_live[f]) begin
          clean[f] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Shadow of the state RAM, to check the reads and their forwarding
  state_t shadow[NumVec];
  logic [NumVec-1:0] shadow_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_known <= '0;
    else if (wr_en) shadow_known[wr_vec] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (wr_en) shadow[wr_vec] <= wr_data;
  end

  a_raise_reads_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid && shadow_known[r1_vec] |-> r1_cur == shadow[r1_vec]);
  a_scan_reads_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && shadow_known[s1_vec] |-> s1_cur == shadow[s1_vec]);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_vec
  ));
  a_fire_room :
  assert property (@(posedge clk) disable iff (!rst_n) fire_push |-> fire_room);
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(r1_valid && s1_write && !s1_fail));
  a_retry_wins :
  assert property (@(posedge clk) disable iff (!rst_n) s1_fail |=> ##1 !r1_valid);
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active |-> !take && !r1_valid && !s1_valid && !fire_push);
  a_init_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active && init_idx == VecIdxW'(NumVec - 1) |=> !init_active);
  a_sweep_not_clean :
  assert property (@(posedge clk) disable iff (!rst_n) (sweep & clean) == '0);
  a_fill_one_fn :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_active |-> vec_owner[fill_idx].valid && vec_owner[fill_idx].fn == FnW'(fill_fn));
  a_out_fn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> $stable(
      out_fn
  ));

  // The table holds the owner's setting for every live function that is not
  // waiting for a fill. One bit a vector, checked by a single assertion.
  logic [NumVec-1:0] table_bad;

  for (genvar v = 0; v < NumVec; v++) begin : g_table_check
    logic [FnIdxW-1:0] owner;
    assign owner = FnIdxW'(vec_owner[v].fn);
    assign table_bad[v] = vec_owner[v].valid && fn_live[owner] && live_q[owner] && !stale[owner]
                          && vec_coal[v] != fn_coal_q[owner];
  end

  a_table_current :
  assert property (@(posedge clk) disable iff (!rst_n) table_bad == '0)
  else $error("vectors without their owner's setting: %h", $sampled(table_bad));
  a_in_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_vec
  ));
`endif

endmodule
