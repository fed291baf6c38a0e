// Port checker of tnv_qctx for simulation: the formal properties as concurrent assertions
module tnv_qctx_checker
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned NumSrc = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [NumSrc-1:0] qop_valid,
    input logic [NumSrc-1:0] qop_ready,
    input tnv_qop_t qop[NumSrc],
    input logic qres_valid,
    input tnv_qres_t qres
);

  localparam int unsigned Depth = 4;

  // Accepted operations, four cycles to their result
  logic accept;
  logic [2:0] accept_src;
  tnv_qop_t accept_op;
  logic pend_valid[Depth];
  logic [2:0] pend_src[Depth];
  tnv_qop_t pend_op[Depth];

  always_comb begin
    accept = 1'b0;
    accept_src = '0;
    accept_op = qop[0];
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (qop_valid[i] && qop_ready[i]) begin
        accept = 1'b1;
        accept_src = 3'(i);
        accept_op = qop[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < Depth; d++) pend_valid[d] <= 1'b0;
    end else begin
      pend_valid[0] <= accept;
      for (int unsigned d = 1; d < Depth; d++) pend_valid[d] <= pend_valid[d-1];
    end
  end

  always_ff @(posedge clk) begin
    pend_src[0] <= accept_src;
    pend_op[0]  <= accept_op;
    for (int unsigned d = 1; d < Depth; d++) begin
      pend_src[d] <= pend_src[d-1];
      pend_op[d]  <= pend_op[d-1];
    end
  end

  // Reference model in result order
  logic expect_ok;
  tnv_qerr_e expect_err;
  logic err_open;
  logic [QcntW-1:0] expect_count;
  logic [QptrW-1:0] expect_slot;
  logic [HaddrW-1:0] expect_addr;
  logic expect_wrap_split;
  logic expect_phase;
  logic [QptrW-1:0] expect_sqhd;
  logic check_count;
  logic check_slot;
  logic check_phase;
  logic check_sqhd;
  logic check_avail;
  logic [QcntW-1:0] expect_avail;
  logic check_credit;
  logic [QcntW-1:0] expect_credit;
  logic post_room;
  tnv_qop_t rop;

  assign rop = pend_op[Depth-1];

  tnv_qctx_ref #(
      .NumQ(Cfg.num_q)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(pend_valid[Depth-1]),
      .op(rop),
      .seen_err(qres.err),
      .expect_ok(expect_ok),
      .expect_err(expect_err),
      .err_open(err_open),
      .expect_count(expect_count),
      .expect_slot(expect_slot),
      .expect_addr(expect_addr),
      .expect_wrap_split(expect_wrap_split),
      .expect_phase(expect_phase),
      .expect_sqhd(expect_sqhd),
      .check_count(check_count),
      .check_slot(check_slot),
      .check_phase(check_phase),
      .check_sqhd(check_sqhd),
      .check_avail(check_avail),
      .expect_avail(expect_avail),
      .check_credit(check_credit),
      .expect_credit(expect_credit),
      .post_room(post_room)
  );

  // One result per accepted operation, in order
  a_result_per_accept :
  assert property (@(posedge clk) disable iff (!rst_n) qres_valid == pend_valid[Depth-1]);
  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(qop_ready));
  a_result_echo :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid |-> qres.src == tnv_qsrc_e'(pend_src[Depth-1]) && qres.op == rop.op &&
      qres.tag == rop.tag);

  // Results as the model says
  a_result_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) qres_valid |-> expect_ok);
  a_result_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && !err_open |-> qres.err == expect_err);
  a_result_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_count |-> qres.count == expect_count);
  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_slot |-> qres.slot == expect_slot && qres.addr == expect_addr);
  a_result_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_slot && rop.op == QopFetch |-> qres.wrap_split == expect_wrap_split);
  a_result_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_phase |-> qres.phase == expect_phase);
  a_post_room :
  assert property (@(posedge clk) disable iff (!rst_n) qres_valid && check_phase |-> post_room);
  a_result_sqhd :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_sqhd |-> qres.sqhd == expect_sqhd);

  // Counts after the operation as the pointers say, so a rejected doorbell shows the old state
  a_result_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_avail |-> qres.sq_avail == expect_avail);
  a_result_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      qres_valid && check_credit |-> qres.cq_credit == expect_credit);

endmodule
