// Reference model of the queue contexts: one operation at a time, in result order.
// It keeps the pointers and counts that the unit interface names and derives SQ
// available entries and CQ credit from them, so every count the block keeps
// incrementally can be checked against its pointers. Where the interface leaves
// an outcome open, the model takes the block's own answer from the result.
module tnv_qctx_ref
  import tnv_pkg::*;
  import tnv_qctx_ref_pkg::*;
#(
    parameter int unsigned NumQ = 3
) (
    input logic clk,
    input logic rst_n,

    // Operation being reported, with the result the block gave
    input logic op_valid,
    input tnv_qop_t op,
    input tnv_qerr_e seen_err,

    // Expected result
    output logic expect_ok,
    output tnv_qerr_e expect_err,
    output logic err_open,
    output logic [QcntW-1:0] expect_count,
    output logic [QptrW-1:0] expect_slot,
    output logic [HaddrW-1:0] expect_addr,
    output logic expect_wrap_split,
    output logic expect_phase,
    output logic [QptrW-1:0] expect_sqhd,
    output logic check_count,
    output logic check_slot,
    output logic check_phase,
    output logic check_sqhd,
    output logic check_avail,
    output logic [QcntW-1:0] expect_avail,
    output logic check_credit,
    output logic [QcntW-1:0] expect_credit,

    // A POST finds its CQ below full and holding a reservation
    output logic post_room
);

  tnv_ref_sq_t sq_state[NumQ];
  tnv_ref_cq_t cq_state[NumQ];
  tnv_ref_sq_t sq_after[NumQ];
  tnv_ref_cq_t cq_after[NumQ];
  tnv_ref_sq_t [NumQ-1:0] sq_before_bits;
  tnv_ref_cq_t [NumQ-1:0] cq_before_bits;
  tnv_ref_sq_t [NumQ-1:0] sq_after_bits;
  tnv_ref_cq_t [NumQ-1:0] cq_after_bits;
  logic [QidW-1:0] cq_index;

  for (genvar q = 0; q < NumQ; q++) begin : g_state
    assign sq_before_bits[q] = sq_state[q];
    assign cq_before_bits[q] = cq_state[q];
    assign sq_after[q] = sq_after_bits[q];
    assign cq_after[q] = cq_after_bits[q];
  end

  tnv_qctx_ref_step #(
      .NumQ(NumQ)
  ) u_step (
      .sq_state(sq_before_bits),
      .cq_state(cq_before_bits),
      .op_valid(op_valid),
      .op(op),
      .seen_err(seen_err),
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
      .post_room(post_room),
      .sq_after(sq_after_bits),
      .cq_after(cq_after_bits),
      .cq_index(cq_index)
  );

  // Applied in result order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        sq_state[q] <= '0;
        cq_state[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        sq_state[q] <= sq_after[q];
        cq_state[q] <= cq_after[q];
      end
    end
  end

endmodule
