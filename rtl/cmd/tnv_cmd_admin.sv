// Admin executor of tnv_cmd. It runs the admin commands that hardware owns one
// at a time: Create and Delete I/O SQ and CQ through queue context operations,
// Get and Set Features for the features kept here, and Abort, whose target is
// searched for by tnv_rst. A Delete I/O SQ marks the SQ deleting, has its live
// commands killed, and is parked in its SQ's own place until the SQ's count in
// flight reaches zero, so a long drain never blocks the admin commands behind it.
module tnv_cmd_admin
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,

    // Function ranges
    /* verilator lint_off UNUSEDSIGNAL */  // tag quota and reserved bits belong elsewhere
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */

    // Commands from the decode stage
    input logic cmd_valid,
    output logic cmd_ready,
    input tnv_cmd_admin_t cmd,

    // Queue context operations
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the source, operation, error and count
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completions
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,

    // Settings kept here
    output tnv_arb_weights_t arb_weights[Cfg.num_fn],
    output logic [Cfg.num_q-1:0] cq_small,
    output logic [Cfg.num_q-1:0] sq_deleting,
    output logic [Cfg.num_fn-1:0] delete_unchecked,

    // Abort and deletion search
    output logic kill_req_valid,
    input logic kill_req_ready,
    output tnv_kill_req_t kill_req,
    input logic kill_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // one search at a time, so the kind is known
    input tnv_kill_rsp_t kill_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // Functions with an admin command here
    output logic [Cfg.num_fn-1:0] fn_busy,

    // Coalescing settings
    output logic [15:0] coalesce_out[Cfg.num_fn],
    output logic [Cfg.num_vec-1:0] vec_cd_out
);

  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned VecIdxW = $clog2(Cfg.num_vec);
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);

  localparam tnv_arb_weights_t ArbDefault = '{hpw: '0, mpw: '0, lpw: '0, ab: 3'b111};

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StQop,
    StWait,
    StKill,
    StKillWait,
    StCpl,
    StPark
  } state_e;

  state_e state;
  tnv_cmd_admin_t cur;
  logic cur_retry;

  // Command queue
  logic fifo_valid;
  tnv_cmd_admin_t fifo_cmd;
  logic fifo_pop;
  logic [$clog2(4+1)-1:0] fifo_count_unused;

  tnv_fifo #(
      .data_t(tnv_cmd_admin_t),
      .Depth (4)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(cmd_valid),
      .in_ready(cmd_ready),
      .in_data(cmd),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_cmd),
      .count(fifo_count_unused)
  );

  // Parked deletions
  logic park_any_ready;
  logic [TagW-1:0] park_tag;
  logic [FnW-1:0] park_fn;
  logic [QidW-1:0] park_qid;
  logic park_reset;
  logic [Cfg.num_fn-1:0] park_fn_busy;
  logic park_enter;
  logic park_leave;
  logic park_zero_seen;
  logic mark;
  logic unmark;

  // Function ranges, from copies of the function map. A command waits in
  // StCheck while a change of the map is on its way to the copies.
  localparam tnv_cmd_range_t NoRange = '{io_base: QidW'(Cfg.num_fn) - 1'b1, default: '0};

  logic [Cfg.num_fn-1:0] io_created;
  tnv_cmd_range_t fn_range[Cfg.num_fn];
  logic range_busy;
  tnv_cmd_range_t cur_range;
  logic [QidW-1:0] cur_io_count;
  logic [VecW-1:0] cur_vec_count;
  logic check;

  tnv_cmd_admin_range #(
      .Cfg(Cfg)
  ) u_range (
      .clk(clk),
      .rst_n(rst_n),
      .fn_map(fn_map),
      .range(fn_range),
      .busy(range_busy)
  );

  assign cur_range = (32'(cur.fn) < Cfg.num_fn) ? fn_range[FnIdxW'(cur.fn)] : NoRange;
  assign cur_io_count = cur_range.io_count;
  assign cur_vec_count = cur_range.vec_count;
  assign check = state == StCheck && !range_busy;

  // Queues created here, so the Create and Delete checks keep their order
  logic [Cfg.num_q-1:0] sq_exists;
  logic [Cfg.num_q-1:0] cq_exists;

  // Fields of the current command
  logic [FnIdxW-1:0] fn_idx;
  logic [15:0] qid;
  logic [15:0] qsize;
  logic pc;
  logic ien;
  logic [15:0] iv;
  logic [15:0] cqid;
  logic [1:0] qprio;
  logic qid_bad;
  logic cqid_bad;
  logic [QidW-1:0] io_base;
  logic [QidW-1:0] q_global;
  logic [QidW-1:0] cq_global;
  logic iv_owned;
  logic [7:0] fid;
  logic [2:0] sel;
  logic save;
  logic is_set;

  assign fn_idx = FnIdxW'(cur.fn);
  assign qid = cur.cdw10[15:0];
  assign qsize = cur.cdw10[31:16];
  assign pc = cur.cdw11[0];
  assign ien = cur.cdw11[1];
  assign iv = cur.cdw11[31:16];
  assign cqid = cur.cdw11[31:16];
  assign qprio = cur.cdw11[2:1];
  assign qid_bad = qid == '0 || qid > 16'(cur_io_count);
  assign cqid_bad = cqid == '0 || cqid > 16'(cur_io_count);
  assign io_base = cur_range.io_base;
  assign q_global = io_base + QidW'(qid);
  assign cq_global = io_base + QidW'(cqid);
  assign iv_owned = 32'(iv) < 32'(cur_vec_count);
  assign fid = cur.cdw10[7:0];
  assign sel = cur.cdw10[10:8];
  assign save = cur.cdw10[31];
  assign is_set = cur.opc == OpcSetFeatures;

  // Abort target: SQID 0 is the function's admin SQ, whose global number is
  // the function's own
  logic [15:0] abort_sqid;
  logic abort_sq_ok;
  logic [QidW-1:0] abort_sq;

  assign abort_sqid = cur.cdw10[15:0];
  assign abort_sq_ok = abort_sqid == '0 || abort_sqid <= 16'(cur_io_count);
  assign abort_sq = (abort_sqid == '0) ? QidW'(cur.fn) : io_base + QidW'(abort_sqid);

  // Feature state
  tnv_arb_weights_t arb_q[Cfg.num_fn];
  logic [15:0] coalesce[Cfg.num_fn];
  logic [31:0] aec[Cfg.num_fn];
  logic aec_write_q;
  logic [FnIdxW-1:0] aec_fn_q;
  logic [31:0] aec_value_q;
  logic [Cfg.num_vec-1:0] vec_cd;
  logic [FnIdxW-1:0] vec_owner[Cfg.num_vec];
  logic [15:0] ivc_iv;
  logic [VecIdxW-1:0] ivc_vec;

  assign arb_weights = arb_q;
  assign coalesce_out = coalesce;
  assign vec_cd_out = vec_cd;
  assign ivc_iv = cur.cdw11[15:0];
  assign ivc_vec = VecIdxW'(cur_range.vec_base + VecW'(ivc_iv));

  // Reads of per-function and per-queue state, guarded against indices past
  // the end of the arrays
  /* verilator lint_off UNUSEDSIGNAL */  // only the entry sizes are checked here
  tnv_fn_ctl_t cur_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  tnv_arb_weights_t cur_arb;
  logic [15:0] cur_coalesce;
  logic [31:0] cur_aec;
  logic cur_io_created;
  logic q_cq_exists;
  logic q_sq_exists;
  logic q_sq_deleting;
  logic cq_exists_named;
  logic cur_vec_cd;

  assign cur_ctl = (32'(cur.fn) < Cfg.num_fn) ? fn_ctl[FnIdxW'(cur.fn)] : '0;
  assign cur_arb = (32'(cur.fn) < Cfg.num_fn) ? arb_q[FnIdxW'(cur.fn)] : ArbDefault;
  assign cur_coalesce = (32'(cur.fn) < Cfg.num_fn) ? coalesce[FnIdxW'(cur.fn)] : '0;
  assign cur_aec = (32'(cur.fn) >= Cfg.num_fn) ? '0 :
      (aec_write_q && aec_fn_q == FnIdxW'(cur.fn)) ? aec_value_q : aec[FnIdxW'(cur.fn)];
  assign cur_io_created = (32'(cur.fn) < Cfg.num_fn) && io_created[FnIdxW'(cur.fn)];
  assign q_cq_exists = (32'(q_global) < Cfg.num_q) && cq_exists[QIdxW'(q_global)];
  assign q_sq_exists = (32'(q_global) < Cfg.num_q) && sq_exists[QIdxW'(q_global)];
  assign q_sq_deleting = (32'(q_global) < Cfg.num_q) && sq_deleting[QIdxW'(q_global)];
  assign cq_exists_named = (32'(cq_global) < Cfg.num_q) && cq_exists[QIdxW'(cq_global)];
  assign cur_vec_cd = (32'(ivc_vec) < Cfg.num_vec) && vec_cd[ivc_vec];

  // Decision in StCheck
  logic need_qop;
  tnv_qop_t chk_qop;
  tnv_status_t chk_status;
  logic [31:0] chk_dw0;
  logic chk_kill;
  logic set_arb;
  logic set_coalesce;
  logic set_aec;
  logic set_ivc;

  always_comb begin
    need_qop = 1'b0;
    chk_qop = '0;
    chk_qop.fn = cur.fn;
    chk_qop.tag = cur.tag;
    chk_status = '0;
    chk_dw0 = '0;
    chk_kill = 1'b0;
    set_arb = 1'b0;
    set_coalesce = 1'b0;
    set_aec = 1'b0;
    set_ivc = 1'b0;
    unique case (cur.opc)
      OpcCreateIoCq: begin
        if (qid_bad || q_cq_exists) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidQueueId);
        end else if (qsize == '0) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidQueueSize);
        end else if (!pc || cur_ctl.iocqes != 4'd4) begin
          chk_status = status_of(SctGeneric, ScInvalidField);
        end else if (ien && !iv_owned) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidInterruptVector);
        end else if (cur.dptr1[11:0] != '0) begin
          chk_status = status_of(SctGeneric, ScInvalidPrpOffset);
        end else begin
          need_qop = 1'b1;
        end
        chk_qop.op = QopCreateCq;
        chk_qop.cq = q_global;
        chk_qop.base = cur.dptr1;
        chk_qop.qsize_m1 = qsize;
        chk_qop.vec = cur_range.vec_base + VecW'(iv);
        chk_qop.ien = ien;
      end
      OpcCreateIoSq: begin
        if (qid_bad || q_sq_exists) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidQueueId);
        end else if (qsize == '0) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidQueueSize);
        end else if (!pc || cur_ctl.iosqes != 4'd6) begin
          chk_status = status_of(SctGeneric, ScInvalidField);
        end else if (cqid_bad || !cq_exists_named) begin
          chk_status = status_of(SctCmdSpecific, ScCompletionQueueInvalid);
        end else if (cur.dptr1[11:0] != '0) begin
          chk_status = status_of(SctGeneric, ScInvalidPrpOffset);
        end else begin
          need_qop = 1'b1;
        end
        chk_qop.op = QopCreateSq;
        chk_qop.sq = q_global;
        chk_qop.cq = cq_global;
        chk_qop.base = cur.dptr1;
        chk_qop.qsize_m1 = qsize;
        chk_qop.prio = qprio;
      end
      OpcDeleteIoSq: begin
        if ((qid_bad || !q_sq_exists || q_sq_deleting) && !cur_retry) begin
          chk_status = status_of(SctCmdSpecific, ScInvalidQueueId);
        end else begin
          need_qop = 1'b1;
        end
        chk_qop.op = QopDeleteSq;
        chk_qop.sq = q_global;
      end
      OpcDeleteIoCq: begin
        if (qid_bad || !q_cq_exists) chk_status = status_of(SctCmdSpecific, ScInvalidQueueId);
        else need_qop = 1'b1;
        chk_qop.op = QopDeleteCq;
        chk_qop.cq = q_global;
      end
      OpcAbort: begin
        chk_dw0  = 32'h1;
        chk_kill = abort_sq_ok;
      end
      default: begin
        // Get and Set Features
        if (is_set && save) begin
          chk_status = status_of(SctCmdSpecific, ScFeatureNotSaveable);
        end else if (!is_set && sel > 3'd3) begin
          chk_status = status_of(SctGeneric, ScInvalidField);
        end else if (!is_set && sel == 3'd3) begin
          chk_dw0 = 32'h4;
        end else begin
          unique case (fid)
            FidArbitration: begin
              set_arb = is_set;
              if (is_set) chk_dw0 = '0;
              else if (sel != '0) chk_dw0 = {24'h0, 5'h00, ArbDefault.ab};
              else chk_dw0 = {cur_arb.hpw, cur_arb.mpw, cur_arb.lpw, 5'h00, cur_arb.ab};
            end
            FidNumQueues: begin
              if (is_set && (cur.cdw11[15:0] == 16'hFFFF || cur.cdw11[31:16] == 16'hFFFF)) begin
                chk_status = status_of(SctGeneric, ScInvalidField);
              end else if (is_set && cur_io_created) begin
                chk_status = status_of(SctGeneric, ScCmdSeqError);
              end
              chk_dw0 = {16'(cur_io_count - 1'b1), 16'(cur_io_count - 1'b1)};
            end
            FidIntCoalescing: begin
              set_coalesce = is_set;
              chk_dw0 = (is_set || sel != '0) ? '0 : {16'h0000, cur_coalesce};
            end
            FidIntVectorConfig: begin
              if (32'(ivc_iv) >= 32'(cur_vec_count)) begin
                chk_status = status_of(SctGeneric, ScInvalidField);
              end else begin
                set_ivc = is_set;
                chk_dw0 = is_set ? '0 : {15'h0000, (sel == '0) && cur_vec_cd, ivc_iv};
              end
            end
            default: begin
              set_aec = is_set;
              chk_dw0 = (is_set || sel != '0) ? '0 : cur_aec;
            end
          endcase
        end
      end
    endcase
  end

  // Result of the operation
  logic result;
  tnv_status_t res_status;
  logic res_park;

  assign result = state == StWait && qres_valid && qres.src == QsrcCmd && qres.op == qop.op;

  always_comb begin
    res_status = '0;
    res_park   = 1'b0;
    unique case (qop.op)
      QopCreateCq: begin
        if (qres.err != QerrNone) res_status = status_of(SctCmdSpecific, ScInvalidQueueId);
      end
      QopCreateSq: begin
        if (qres.err == QerrNoQueue)
          res_status = status_of(SctCmdSpecific, ScCompletionQueueInvalid);
        else if (qres.err != QerrNone) res_status = status_of(SctCmdSpecific, ScInvalidQueueId);
      end
      QopDeleteSq: begin
        if (qres.err == QerrInUse) res_park = 1'b1;
        else if (qres.err != QerrNone && !cur_retry) begin
          res_status = status_of(SctCmdSpecific, ScInvalidQueueId);
        end
      end
      default: begin
        if (qres.err == QerrInUse) res_status = status_of(SctCmdSpecific, ScInvalidQueueDeletion);
        else if (qres.err != QerrNone) res_status = status_of(SctCmdSpecific, ScInvalidQueueId);
      end
    endcase
  end

  // Sequencer
  logic kill_park;
  logic cur_marked;

  assign fifo_pop = state == StIdle && !park_any_ready && fifo_valid;
  assign qop_valid = state == StQop;
  assign kill_req_valid = state == StKill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      cur <= '0;
      cur_retry <= 1'b0;
      qop <= '0;
      kill_req <= '0;
      kill_park <= 1'b0;
      cur_marked <= 1'b0;
      cpl_valid <= 1'b0;
      cpl_req <= '0;
    end else begin
      if (mark) cur_marked <= 1'b1;
      unique case (state)
        StIdle: begin
          if (park_any_ready) begin
            state <= StPark;
          end else if (fifo_valid) begin
            cur <= fifo_cmd;
            cur_retry <= 1'b0;
            cur_marked <= 1'b0;
            state <= StCheck;
          end
        end
        StCheck: begin
          if (check) begin
            cpl_req <= '0;
            cpl_req.has_tag <= 1'b1;
            cpl_req.tag <= cur.tag;
            cpl_req.fn <= cur.fn;
            if (cur_retry && park_reset) begin
              cpl_req.status <= status_of(SctGeneric, ScAbortRequested);
              cpl_valid <= 1'b1;
              state <= StCpl;
            end else if (chk_kill) begin
              kill_req <= '{kind: KillAbort, fn: cur.fn, sq: abort_sq, cid: cur.cdw10[31:16]};
              kill_park <= 1'b0;
              state <= StKill;
            end else if (need_qop && chk_status == '0) begin
              qop   <= chk_qop;
              state <= StQop;
            end else begin
              cpl_req.status <= chk_status;
              cpl_req.dw0 <= chk_dw0;
              cpl_valid <= 1'b1;
              state <= StCpl;
            end
          end
        end
        StQop: begin
          if (qop_ready) state <= StWait;
        end
        StWait: begin
          if (result) begin
            if (res_park && !cur_retry) begin
              kill_req <= '{kind: KillSqDelete, fn: cur.fn, sq: qop.sq, cid: '0};
              kill_park <= 1'b1;
              state <= StKill;
            end else if (res_park) begin
              state <= StIdle;
            end else begin
              cpl_req.status <= res_status;
              cpl_valid <= 1'b1;
              state <= StCpl;
            end
          end
        end
        StKill: begin
          if (kill_req_ready) state <= StKillWait;
        end
        StKillWait: begin
          if (kill_rsp_valid && kill_park) begin
            state <= StIdle;
          end else if (kill_rsp_valid) begin
            cpl_req.dw0 <= {31'h0, !kill_rsp.hit};
            cpl_valid <= 1'b1;
            state <= StCpl;
          end
        end
        StPark: begin
          cur <= '{
              tag: park_tag,
              fn: park_fn,
              opc: OpcDeleteIoSq,
              cdw10: 32'(park_qid),
              cdw11: '0,
              dptr1: '0
          };
          cur_retry <= 1'b1;
          cur_marked <= 1'b1;
          state <= StCheck;
        end
        default: begin
          if (cpl_ready) begin
            cpl_valid <= 1'b0;
            state <= StIdle;
          end
        end
      endcase
    end
  end

  // The SQ's count can reach zero while its kill search runs, before the
  // Delete is parked
  logic flight_zero;

  assign flight_zero = qres_valid && qres.op inside {QopPost, QopConsume, QopRewind}
      && qres.err == QerrNone && qres.sq == qop.sq && qres.count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_zero_seen <= 1'b0;
    end else if (state == StWait) begin
      park_zero_seen <= 1'b0;
    end else if ((state == StKill || state == StKillWait) && flight_zero) begin
      park_zero_seen <= 1'b1;
    end
  end

  // Functions reset and not yet ready again. A Delete of such a function
  // parks with its reset seen, since the reset sweep may have passed its SQ
  // and the SQ's commands are dropped without a POST.
  logic [Cfg.num_fn-1:0] fn_resetting;
  logic [Cfg.num_fn-1:0] fn_rdy_q;
  logic cur_fn_resetting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_resetting <= '0;
      fn_rdy_q <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        fn_rdy_q[f] <= fn_ctl[f].rdy;
        if (ctrl_reset[f]) fn_resetting[f] <= 1'b1;
        else if (fn_ctl[f].rdy && !fn_rdy_q[f]) fn_resetting[f] <= 1'b0;
      end
    end
  end

  assign cur_fn_resetting = (32'(cur.fn) < Cfg.num_fn)
      && (fn_resetting[FnIdxW'(cur.fn)] || ctrl_reset[FnIdxW'(cur.fn)]);

  // Parked Deletes
  assign park_enter = state == StKillWait && kill_rsp_valid && kill_park;
  assign park_leave = cur_retry && state == StCpl && cpl_ready;

  tnv_cmd_admin_park #(
      .Cfg(Cfg)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_reset(ctrl_reset),
      .fn_map(fn_map),
      .qres_valid(qres_valid),
      .qres(qres),
      .enter(park_enter),
      .enter_sq(qop.sq),
      .enter_tag(cur.tag),
      .enter_fn(cur.fn),
      .enter_qid(QidW'(cur.cdw10[15:0])),
      .enter_ready(park_zero_seen || flight_zero),
      .enter_reset(cur_fn_resetting),
      .any_ready(park_any_ready),
      .take(state == StIdle && park_any_ready),
      .taken_tag(park_tag),
      .taken_fn(park_fn),
      .taken_qid(park_qid),
      .taken_reset(park_reset),
      .leave(park_leave),
      .leave_fn(cur.fn),
      .fn_busy(park_fn_busy)
  );

  // Deleting SQs, marked once a Delete passes its checks and unmarked when
  // that Delete completes
  assign mark = check && cur.opc == OpcDeleteIoSq && !cur_retry && need_qop && chk_status == '0;
  assign unmark = state == StCpl && cpl_ready && cur_marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_deleting <= '0;
    end else begin
      if (mark && 32'(q_global) < Cfg.num_q) sq_deleting[QIdxW'(q_global)] <= 1'b1;
      if (unmark && 32'(q_global) < Cfg.num_q) sq_deleting[QIdxW'(q_global)] <= 1'b0;
      if (qres_valid && qres.op == QopClear && 32'(qres.sq) < Cfg.num_q) begin
        sq_deleting[QIdxW'(qres.sq)] <= 1'b0;
      end
    end
  end

  // Deletes taken from the last stage and not yet checked, by function. The
  // last stage holds that function's I/O commands meanwhile, because the SQ's
  // mark does not exist yet and a command decoded after the Delete must not
  // reach the back end. The count drops in the cycle the mark is set.
  localparam int unsigned UncheckedW = $clog2(4 + 2);

  logic [UncheckedW-1:0] unchecked[Cfg.num_fn];
  logic [UncheckedW-1:0] unchecked_next[Cfg.num_fn];
  logic delete_taken;
  logic delete_checked;

  assign delete_taken = cmd_valid && cmd_ready && cmd.opc == OpcDeleteIoSq;
  assign delete_checked = check && cur.opc == OpcDeleteIoSq && !cur_retry;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      unchecked_next[f] = unchecked[f] + UncheckedW'(delete_taken && 32'(cmd.fn) == f)
          - UncheckedW'(delete_checked && 32'(cur.fn) == f);
    end
  end

  // The flags leave from flops, since the last stage's step decision is long
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) unchecked[f] <= '0;
      delete_unchecked <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        unchecked[f] <= unchecked_next[f];
        delete_unchecked[f] <= unchecked_next[f] != '0;
      end
    end
  end

  always_comb begin
    fn_busy = park_fn_busy;
    if (state != StIdle && 32'(cur.fn) < Cfg.num_fn) fn_busy[FnIdxW'(cur.fn)] = 1'b1;
    if (fifo_valid) fn_busy = '1;
  end

  // Feature and queue state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        arb_q[f] <= ArbDefault;
        coalesce[f] <= '0;
        aec[f] <= '0;
      end
      vec_cd <= '0;
      cq_small <= '0;
      sq_exists <= '0;
      cq_exists <= '0;
      io_created <= '0;
      for (int unsigned v = 0; v < Cfg.num_vec; v++) vec_owner[v] <= '0;
    end else begin
      if (check && !need_qop && chk_status == '0 && !cur_retry) begin
        if (set_arb) begin
          arb_q[fn_idx] <= '{
              hpw: cur.cdw11[31:24],
              mpw: cur.cdw11[23:16],
              lpw: cur.cdw11[15:8],
              ab: cur.cdw11[2:0]
          };
        end
        if (set_coalesce) coalesce[fn_idx] <= cur.cdw11[15:0];
        if (set_ivc) vec_cd[ivc_vec] <= cur.cdw11[16];
      end
      if (check && set_ivc && chk_status == '0 && !cur_retry) begin
        vec_owner[ivc_vec] <= fn_idx;
      end
      if (result && qres.err == QerrNone && (qop.op == QopCreateCq || qop.op == QopCreateSq)) begin
        io_created[fn_idx] <= 1'b1;
      end
      if (result && qop.op == QopCreateCq && qres.err == QerrNone) begin
        cq_small[QIdxW'(qop.cq)]  <= qop.qsize_m1 == 16'd1;
        cq_exists[QIdxW'(qop.cq)] <= 1'b1;
      end
      if (result && qop.op == QopCreateSq && qres.err == QerrNone) begin
        sq_exists[QIdxW'(qop.sq)] <= 1'b1;
      end
      if (result && qop.op == QopDeleteCq && qres.err == QerrNone) begin
        cq_small[QIdxW'(qop.cq)]  <= 1'b0;
        cq_exists[QIdxW'(qop.cq)] <= 1'b0;
      end
      if (result && qop.op == QopDeleteSq && qres.err == QerrNone) begin
        sq_exists[QIdxW'(qop.sq)] <= 1'b0;
      end
      if (qres_valid && qres.op == QopClear) begin
        if (32'(qres.sq) < Cfg.num_q) sq_exists[QIdxW'(qres.sq)] <= 1'b0;
        if (32'(qres.cq) < Cfg.num_q) begin
          cq_exists[QIdxW'(qres.cq)] <= 1'b0;
          cq_small[QIdxW'(qres.cq)]  <= 1'b0;
        end
      end
      if (aec_write_q) aec[aec_fn_q] <= aec_value_q;
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (ctrl_reset[f]) begin
          arb_q[f] <= ArbDefault;
          coalesce[f] <= '0;
          aec[f] <= '0;
          io_created[f] <= 1'b0;
        end
      end
      for (int unsigned v = 0; v < Cfg.num_vec; v++) begin
        if (32'(vec_owner[v]) < Cfg.num_fn && ctrl_reset[vec_owner[v]]) vec_cd[v] <= 1'b0;
      end
    end
  end

  // The event configuration is written a cycle after its check, since the
  // check's verdict came too late for the write of every function's word.
  // Reads in that cycle take the new value from the register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aec_write_q <= 1'b0;
      aec_fn_q <= '0;
      aec_value_q <= '0;
    end else begin
      aec_write_q <= check && !need_qop && chk_status == '0 && !cur_retry && set_aec
          && !ctrl_reset[fn_idx];
      aec_fn_q <= fn_idx;
      aec_value_q <= cur.cdw11;
    end
  end

`ifndef SYNTHESIS
  // The late write against a copy written at the check
  logic [31:0] aec_ref[Cfg.num_fn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) aec_ref[f] <= '0;
    end else begin
      if (check && !need_qop && chk_status == '0 && !cur_retry && set_aec) begin
        aec_ref[fn_idx] <= cur.cdw11;
      end
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (ctrl_reset[f]) aec_ref[f] <= '0;
      end
    end
  end

  a_aec_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(cur.fn) < Cfg.num_fn |-> cur_aec == aec_ref[FnIdxW'(cur.fn)]);

  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_req
  ));
  a_cpl_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_req.has_tag);
  // Every Delete from the queue is checked once, and at most five are between
  // the last stage and the check
  logic [7:0] unchecked_total;

  always_comb begin
    unchecked_total = '0;
    for (int unsigned f = 0; f < Cfg.num_fn; f++) unchecked_total += 8'(unchecked[f]);
  end

  a_unchecked_bound :
  assert property (@(posedge clk) disable iff (!rst_n) unchecked_total <= 8'd5);
  a_unchecked_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      delete_checked |-> 32'(cur.fn) < Cfg.num_fn && unchecked[FnIdxW'(cur.fn)] != '0);
  logic [Cfg.num_fn-1:0] unchecked_ref;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) unchecked_ref[f] = unchecked[f] != '0;
  end

  a_unchecked_flags :
  assert property (@(posedge clk) disable iff (!rst_n) delete_unchecked == unchecked_ref);
  a_mark_unchecked :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> delete_checked);
  a_mark_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark && unmark));
  a_kill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_req_valid && !kill_req_ready |=> kill_req_valid && $stable(
      kill_req
  ));

  // A Delete I/O SQ succeeds only after a DELETE SQ without error, which the
  // queue context gives only at an in-flight count of zero
  logic delete_done_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delete_done_ref <= 1'b0;
    end else if (state == StIdle) begin
      delete_done_ref <= 1'b0;
    end else if (result && qop.op == QopDeleteSq && qres.err == QerrNone) begin
      delete_done_ref <= 1'b1;
    end
  end

  a_delete_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cur.opc == OpcDeleteIoSq && cpl_req.status == '0 |-> delete_done_ref);
`endif

endmodule
