// Parked Delete I/O SQ commands of the admin executor, one place per I/O SQ,
// so a Delete never waits for room and a function's parked Deletes hold back
// no other function. A parked Delete becomes ready when a POST, CONSUME or
// REWIND result brings its SQ's count in flight to zero, or when its function
// is reset. A reset sweeps the function's own range of SQs one per cycle,
// which keeps the reset pulse off a compare per SQ.
module tnv_cmd_admin_park
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumIo = Cfg.num_q - Cfg.num_fn,
    localparam int unsigned IoIdxW = $clog2(NumIo)
) (
    input logic clk,
    input logic rst_n,
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    /* verilator lint_off UNUSEDSIGNAL */  // only the I/O queue range is read
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the results that lower a count are watched
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parking
    input logic enter,
    input logic [QidW-1:0] enter_sq,
    input logic [TagW-1:0] enter_tag,
    input logic [FnW-1:0] enter_fn,
    input logic [QidW-1:0] enter_qid,
    input logic enter_ready,
    input logic enter_reset,

    // Picking, and the Delete read back a cycle after take
    output logic any_ready,
    input logic take,
    output logic [TagW-1:0] taken_tag,
    output logic [FnW-1:0] taken_fn,
    output logic [QidW-1:0] taken_qid,
    output logic taken_reset,

    // Completion of a picked Delete
    input logic leave,
    input logic [FnW-1:0] leave_fn,

    output logic [Cfg.num_fn-1:0] fn_busy
);

  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned CountW = IoIdxW + 1;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0]  fn;
    logic [QidW-1:0] qid;
  } park_word_t;

  logic [NumIo-1:0] park_valid;
  logic [NumIo-1:0] park_ready;
  logic [NumIo-1:0] park_reset;
  logic [CountW-1:0] fn_count[Cfg.num_fn];

  // I/O SQ index of the global queue numbers
  logic [IoIdxW-1:0] enter_idx;
  logic [IoIdxW-1:0] flight_idx;
  logic flight_io;
  logic flight_zero;

  assign enter_idx = IoIdxW'(enter_sq - QidW'(Cfg.num_fn));
  assign flight_idx = IoIdxW'(qres.sq - QidW'(Cfg.num_fn));
  assign flight_io = (32'(qres.sq) >= Cfg.num_fn) && (32'(qres.sq) < Cfg.num_q);
  assign flight_zero = qres_valid && qres.op inside {QopPost, QopConsume, QopRewind}
      && qres.err == QerrNone && qres.count == '0 && flight_io;

  // Commands of the parked Deletes
  park_word_t enter_word;
  park_word_t taken_word;
  logic [IoIdxW-1:0] pick_idx;
  logic [IoIdxW-1:0] taken_idx;

  assign enter_word = '{tag: enter_tag, fn: enter_fn, qid: enter_qid};

  tnv_ram_1r1w #(
      .Depth(NumIo),
      .Width($bits(park_word_t))
  ) u_words (
      .clk(clk),
      .re(take),
      .raddr(pick_idx),
      .rdata(taken_word),
      .we(enter),
      .waddr(enter_idx),
      .wdata(enter_word)
  );

  assign taken_tag = taken_word.tag;
  assign taken_fn  = taken_word.fn;
  assign taken_qid = taken_word.qid;

  // Reset sweep over the I/O SQs of one function at a time
  logic [Cfg.num_fn-1:0] sweep_wait;
  logic sweep_busy;
  logic [IoIdxW-1:0] sweep_idx;
  logic [CountW-1:0] sweep_left;
  logic sweep_start;
  logic [FnIdxW-1:0] sweep_pick;
  logic [CountW-1:0] sweep_count;
  logic [Cfg.num_fn-1:0] sweep_taken;
  /* verilator lint_off UNUSEDSIGNAL */  // only the I/O queue range is read
  tnv_be_fn_t sweep_map;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    sweep_pick = '0;
    for (int f = Cfg.num_fn - 1; f >= 0; f--) begin
      if (sweep_wait[f]) sweep_pick = FnIdxW'(f);
    end
    sweep_taken = '0;
    if (sweep_start) sweep_taken[sweep_pick] = 1'b1;
  end

  assign sweep_start = !sweep_busy && (sweep_wait != '0);
  assign sweep_map = (32'(sweep_pick) < Cfg.num_fn) ? fn_map[sweep_pick] : '0;
  assign sweep_count = (32'(sweep_map.io_q_count) > NumIo) ? CountW'(NumIo)
      : CountW'(sweep_map.io_q_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wait <= '0;
      sweep_busy <= 1'b0;
      sweep_idx  <= '0;
      sweep_left <= '0;
    end else begin
      if (sweep_start) begin
        sweep_busy <= sweep_count != '0;
        sweep_idx  <= IoIdxW'(sweep_map.io_q_base);
        sweep_left <= sweep_count;
      end else if (sweep_busy) begin
        sweep_idx  <= sweep_idx + 1'b1;
        sweep_left <= sweep_left - 1'b1;
        if (sweep_left == CountW'(1)) sweep_busy <= 1'b0;
      end
      sweep_wait <= (sweep_wait & ~sweep_taken) | ctrl_reset;
    end
  end

  // Place of each I/O SQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= '0;
      park_ready <= '0;
      park_reset <= '0;
    end else begin
      if (flight_zero && park_valid[flight_idx]) park_ready[flight_idx] <= 1'b1;
      if (sweep_busy && 32'(sweep_idx) < NumIo && park_valid[sweep_idx]) begin
        park_ready[sweep_idx] <= 1'b1;
        park_reset[sweep_idx] <= 1'b1;
      end
      if (take) park_ready[pick_idx] <= 1'b0;
      if (enter) begin
        park_valid[enter_idx] <= 1'b1;
        park_ready[enter_idx] <= enter_ready || enter_reset;
        park_reset[enter_idx] <= enter_reset;
      end
      if (leave) begin
        park_valid[taken_idx] <= 1'b0;
        park_ready[taken_idx] <= 1'b0;
      end
    end
  end

  // Ready Delete with the lowest SQ, found by a tree of pairs so that the
  // search is IoIdxW levels deep
  localparam int unsigned Leaves = 2 ** IoIdxW;

  logic [Leaves-1:0] ready_vec;

  always_comb begin
    ready_vec = '0;
    ready_vec[NumIo-1:0] = park_valid & park_ready;
  end

  for (genvar level = 0; level <= IoIdxW; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;
    localparam int unsigned IdxW = (level > 0) ? level : 1;

    logic [Nodes-1:0] hit;

    if (level == 0) begin : g_pair
      assign hit = ready_vec;
    end else begin : g_pair
      logic [IdxW-1:0] idx[Nodes];

      for (genvar n = 0; n < Nodes; n++) begin : g_node
        logic low_hit;
        logic [IdxW-1:0] low_idx;
        logic [IdxW-1:0] high_idx;

        assign low_hit = g_level[level-1].hit[2*n];
        if (level == 1) begin : g_first
          assign low_idx  = 1'b0;
          assign high_idx = 1'b1;
        end else begin : g_upper
          assign low_idx  = {1'b0, g_level[level-1].g_pair.idx[2*n]};
          assign high_idx = {1'b1, g_level[level-1].g_pair.idx[2*n+1]};
        end
        assign hit[n] = low_hit || g_level[level-1].hit[2*n+1];
        assign idx[n] = low_hit ? low_idx : high_idx;
      end
    end
  end

  assign any_ready = g_level[IoIdxW].hit[0];
  assign pick_idx  = g_level[IoIdxW].g_pair.idx[0];

  // The Delete taken, until it leaves

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_idx <= '0;
    else if (take) taken_idx <= pick_idx;
  end

  assign taken_reset = park_reset[taken_idx];

  // Parked Deletes of each function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) fn_count[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (enter && enter_fn == FnW'(f) && !(leave && leave_fn == FnW'(f))) begin
          fn_count[f] <= fn_count[f] + 1'b1;
        end else if (leave && leave_fn == FnW'(f) && !(enter && enter_fn == FnW'(f))) begin
          fn_count[f] <= fn_count[f] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) fn_busy[f] = fn_count[f] != '0;
  end

`ifndef SYNTHESIS
  a_enter_free :
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> !park_valid[enter_idx]);
  a_enter_io :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter |-> 32'(enter_sq) >= Cfg.num_fn && 32'(enter_sq) < Cfg.num_q);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> park_valid[pick_idx] && park_ready[pick_idx]);
  a_leave_taken :
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> park_valid[taken_idx]);
  a_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_ready |-> ready_vec[pick_idx] && (ready_vec & ((Leaves'(1) << pick_idx) - 1'b1)) == '0);
  a_none_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !any_ready |-> ready_vec == '0);
  a_no_enter_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(enter && take));
`endif

endmodule
