// Pipeline checker of tnv_qctx for simulation: the induction strengthening that
// needs no model, as concurrent assertions on the unit's stage registers
module tnv_qctx_pipe_checker
  import tnv_pkg::*;
  import tnv_qctx_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned NumQ = Cfg.num_q,
    localparam int unsigned AddrW = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_busy,
    input logic sq_we,
    input logic [AddrW-1:0] sq_waddr,
    input logic [SqCtxW-1:0] sq_wdata,
    input logic [SqCtxW-1:0] sq_rdata,
    input logic cq_we,
    input logic [AddrW-1:0] cq_waddr,
    input logic [CqCtxW-1:0] cq_wdata,
    input logic [CqCtxW-1:0] cq_rdata,
    input logic s1_valid,
    input tnv_qop_t s1_op,
    input tnv_sq_ctx_t s1_sq,
    input logic s2_valid,
    input tnv_qop_t s2_op,
    input tnv_sq_ctx_t s2_sq_fwd,
    input tnv_cq_ctx_t s2_cq_fwd,
    input logic [QidW-1:0] s2_cq_num,
    input logic [FetchW-1:0] s2_limit_cap,
    input logic s2_cq_from_s3,
    input logic s2_cq_from_last,
    input logic s3_valid,
    input logic s3_sq_write,
    input logic s3_cq_write,
    input logic [QidW-1:0] s3_sq_num,
    input logic [QidW-1:0] s3_cq_num,
    input tnv_sq_ctx_t s3_sq,
    input tnv_cq_ctx_t s3_cq,
    input logic lw_sq_valid,
    input logic [QidW-1:0] lw_sq_num,
    input logic lw_cq_valid,
    input logic [QidW-1:0] lw_cq_num
);

  // Copies of the context RAMs, written as the unit writes them
  tnv_sq_ctx_t ram_sq[NumQ];
  tnv_cq_ctx_t ram_cq[NumQ];

  always_ff @(posedge clk) begin
    if (sq_we) ram_sq[sq_waddr] <= tnv_sq_ctx_t'(sq_wdata);
    if (cq_we) ram_cq[cq_waddr] <= tnv_cq_ctx_t'(cq_wdata);
  end

  // Words once the write stage has written. They are formed outside the
  // properties, so that the assertions sample them with everything else.
  tnv_sq_ctx_t s1_ram_sq;
  tnv_sq_ctx_t s1_next_sq;
  tnv_sq_ctx_t s2_next_sq;
  tnv_cq_ctx_t s2_ram_cq;
  tnv_cq_ctx_t s2_next_cq;

  assign s1_ram_sq = ram_sq[s1_op.sq[AddrW-1:0]];
  assign s1_next_sq = (s3_valid && s3_sq_write && s3_sq_num == s1_op.sq) ? s3_sq : s1_ram_sq;
  assign s2_next_sq = (s3_valid && s3_sq_write && s3_sq_num == s2_op.sq) ? s3_sq :
      ram_sq[s2_op.sq[AddrW-1:0]];
  assign s2_ram_cq = ram_cq[s2_cq_num[AddrW-1:0]];
  assign s2_next_cq = (s3_valid && s3_cq_write && s3_cq_num == s2_cq_num) ? s3_cq : s2_ram_cq;

  function automatic logic [QcntW-1:0] used(input logic [QptrW-1:0] to, input logic [QptrW-1:0] from,
                                            input logic [QptrW-1:0] size_m1);
    if (to >= from) return QcntW'(to) - QcntW'(from);
    return QcntW'(to) + QcntW'(size_m1) + 1'b1 - QcntW'(from);
  endfunction

  logic s1_sq_in_range;
  logic s2_sq_in_range;

  assign s1_sq_in_range = 32'(s1_op.sq) < NumQ;
  assign s2_sq_in_range = 32'(s2_op.sq) < NumQ;

  // RAM reads and forwards
  a_sq_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_sq_in_range && !(lw_sq_valid && lw_sq_num == s1_op.sq) |->
      tnv_sq_ctx_t'(sq_rdata) == s1_ram_sq);
  a_stage1_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_sq_in_range |-> s1_sq == s1_next_sq);
  a_stage2_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_sq_in_range |-> s2_sq_fwd == s2_next_sq);
  a_cq_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && !s2_cq_from_s3 && !s2_cq_from_last |->
      tnv_cq_ctx_t'(cq_rdata) == s2_ram_cq);
  a_stage2_cq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_cq_fwd == s2_next_cq);
  a_stage2_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> s2_limit_cap == fetch_cap(s2_op.limit));

  // Queue numbers in range, and no last word across the reset sweep
  a_cq_num_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s2_valid |-> 32'(s2_cq_num) < NumQ) and
      (s3_valid |-> 32'(s3_cq_num) < NumQ && 32'(s3_sq.cq) < NumQ));
  a_sweep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_busy |-> !lw_sq_valid && !lw_cq_valid);

  // Pointers of the words written
  a_written_sq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_sq_write && s3_sq.valid |->
      s3_sq.tail <= s3_sq.size_m1 && s3_sq.fetch_head <= s3_sq.size_m1 &&
      s3_sq.cons_head <= s3_sq.size_m1 &&
      used(s3_sq.tail, s3_sq.cons_head, s3_sq.size_m1) ==
      used(s3_sq.tail, s3_sq.fetch_head, s3_sq.size_m1) +
      used(s3_sq.fetch_head, s3_sq.cons_head, s3_sq.size_m1));
  a_written_cq :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_valid && s3_cq_write && s3_cq.valid |->
      s3_cq.tail <= s3_cq.size_m1 && s3_cq.head <= s3_cq.size_m1);

endmodule
