// Enable sequence of one function at a time. We create the admin CQ, then
// the admin SQ, and report ready once both results are back. An FN_CONFIG
// taken up to the cycle CSTS.RDY is set can still move the function's
// vectors, so we compare vector 0 with the admin CQ's once the map has
// settled, and clear and create the pair again if it moved.
module tnv_regs_seq
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the numbering comes from the function map
    parameter tnv_cfg_t Cfg = TNV_CLIENT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    input logic start_en,
    input logic [FnW-1:0] start_fn,
    input logic [63:12] start_asq,
    input logic [63:12] start_acq,
    input logic [11:0] start_asqs,
    input logic [11:0] start_acqs,
    /* verilator lint_off UNUSEDSIGNAL */  // only the vector base is used here
    input tnv_be_fn_t start_map,
    input tnv_be_fn_t map,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic busy,
    output logic ready_done,
    output logic qop_want,
    input logic qop_take,
    output tnv_qop_t qop,
    input logic res_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // results carry fields for every unit
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ready_set,
    output logic cfs_set,
    output logic [FnW-1:0] fn
);

  localparam logic [1:0] PrioUrgent = 2'b00;

  // An FN_CONFIG taken in the cycle ready is set reaches fn_map three cycles
  // later and our copy of vector 0 one cycle after that
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqCreateCq,
    SeqWaitCq,
    SeqCreateSq,
    SeqWaitSq,
    SeqSettle,
    SeqClear,
    SeqWaitClear
  } seq_state_e;

  seq_state_e state;
  logic [FnW-1:0] fn_q;
  logic [63:12] asq_q;
  logic [63:12] acq_q;
  logic [11:0] asqs_q;
  logic [11:0] acqs_q;
  logic [VecW-1:0] vec_q;
  logic [VecW-1:0] cq_vec_q;
  logic [SettleW-1:0] settle_q;
  logic ready_q;
  logic settled;
  logic vec_moved;

  assign busy = (state != SeqIdle);
  assign ready_done = ready_q;
  assign qop_want = state inside {SeqCreateCq, SeqCreateSq, SeqClear};
  assign fn = fn_q;
  assign settled = (state == SeqSettle) && (settle_q == SettleW'(SettleCycles - 1));
  assign vec_moved = (vec_q != cq_vec_q);

  always_comb begin
    qop = '0;
    qop.fn = fn_q;
    qop.tag = TagW'(fn_q);
    unique case (state)
      SeqCreateCq: begin
        qop.op = QopCreateCq;
        qop.cq = QidW'(fn_q);
        qop.base = {acq_q, 12'h000};
        qop.qsize_m1 = QptrW'(acqs_q);
        qop.vec = vec_q;
        qop.ien = 1'b1;
      end
      SeqClear: begin
        qop.op = QopClear;
        qop.sq = QidW'(fn_q);
        qop.cq = QidW'(fn_q);
      end
      default: begin
        qop.op = QopCreateSq;
        qop.sq = QidW'(fn_q);
        qop.cq = QidW'(fn_q);
        qop.base = {asq_q, 12'h000};
        qop.qsize_m1 = QptrW'(asqs_q);
        qop.prio = PrioUrgent;
      end
    endcase
  end

  // Ready is reported once per enable, also when the pair is created again
  assign ready_set = (state == SeqWaitSq) && res_valid && (qres.op == QopCreateSq)
                     && (qres.err == QerrNone) && !ready_q;
  assign cfs_set = res_valid && (qres.err != QerrNone)
                   && ((state == SeqWaitCq && qres.op == QopCreateCq)
                       || (state == SeqWaitSq && qres.op == QopCreateSq));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SeqIdle;
      fn_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
      asqs_q <= '0;
      acqs_q <= '0;
      vec_q <= '0;
      cq_vec_q <= '0;
      settle_q <= '0;
      ready_q <= 1'b0;
    end else begin
      // Vector 0 of the function, from the access at the start and from the
      // live map after it
      vec_q <= (state == SeqIdle) ? fn_global_vec(start_map, 16'h0) : fn_global_vec(map, 16'h0);

      if (state == SeqCreateCq && qop_take) cq_vec_q <= vec_q;

      if (state == SeqSettle) settle_q <= settle_q + 1'b1;
      else settle_q <= '0;

      if (ready_set) ready_q <= 1'b1;
      else if (state == SeqIdle) ready_q <= 1'b0;

      unique case (state)
        SeqIdle: begin
          fn_q <= start_fn;
          asq_q <= start_asq;
          acq_q <= start_acq;
          asqs_q <= start_asqs;
          acqs_q <= start_acqs;
          if (start_en) state <= SeqCreateCq;
        end
        SeqCreateCq: if (qop_take) state <= SeqWaitCq;
        SeqWaitCq: begin
          if (res_valid && qres.op == QopCreateCq) begin
            state <= (qres.err == QerrNone) ? SeqCreateSq : SeqIdle;
          end
        end
        SeqCreateSq: if (qop_take) state <= SeqWaitSq;
        SeqWaitSq: begin
          if (res_valid && qres.op == QopCreateSq) begin
            state <= (qres.err == QerrNone) ? SeqSettle : SeqIdle;
          end
        end
        SeqSettle: if (settled) state <= vec_moved ? SeqClear : SeqIdle;
        SeqClear: if (qop_take) state <= SeqWaitClear;
        SeqWaitClear: if (res_valid && qres.op == QopClear) state <= SeqCreateCq;
        default: state <= SeqIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_take_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) qop_take |-> qop_want);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_en |-> !busy);
  a_clear_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n) state == SeqClear |-> ready_q);
`endif

endmodule
