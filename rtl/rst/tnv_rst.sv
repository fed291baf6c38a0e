// Controller reset, shutdown and FLR of each function, and the Abort and SQ
// deletion search. Every function runs its own small state machine, which
// stops the function's traffic, waits for the units' busy levels to drop,
// exchanges FLUSH or SHUTDOWN with the back end and clears its queues. The
// queue clears, the back-end messages and the done reports are shared and
// taken by one function at a time.
module tnv_rst
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only CC.EN is watched
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic seq_req_valid,
    output logic seq_req_ready,
    input tnv_seq_t seq_req,
    output logic seq_done_valid,
    output tnv_seq_t seq_done,
    output logic [Cfg.num_fn-1:0] fn_flr,
    output logic [Cfg.num_fn-1:0] ctrl_reset,
    output logic [Cfg.num_fn-1:0] fn_stop,
    output logic [Cfg.num_fn-1:0] fn_quiesce,
    output logic [Cfg.num_fn-1:0] fn_gate,
    input logic [Cfg.num_fn-1:0] cmd_fn_busy,
    input logic [Cfg.num_fn-1:0] be_fn_xfer,
    input logic [Cfg.num_fn-1:0] be_fn_tags,
    input logic [Cfg.num_fn-1:0] cpl_fn_busy,
    input logic [Cfg.num_fn-1:0] dma_fn_busy,
    input logic [Cfg.num_fn-1:0] arb_fn_busy,
    input logic [Cfg.num_fn-1:0] regs_fn_busy,
    input logic [Cfg.num_fn-1:0] qctx_fn_busy,
    output logic seq_msg_valid,
    input logic seq_msg_ready,
    output tnv_seq_msg_t seq_msg,
    input logic seq_evt_valid,
    input tnv_seq_evt_t seq_evt,
    input logic flr_done_valid,
    input logic [FnW-1:0] flr_done_fn,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // results carry fields for every unit
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tagtab_valid,
    input tnv_tagtab_t tagtab,
    input logic tag_free_valid,
    input logic [TagW-1:0] tag_free,
    input logic kill_req_valid,
    output logic kill_req_ready,
    input tnv_kill_req_t kill_req,
    output logic kill_rsp_valid,
    output tnv_kill_rsp_t kill_rsp,
    output logic kill_tag_valid,
    input logic kill_tag_ready,
    output tnv_kill_tag_t kill_tag,
    input logic kill_tag_rsp_valid,
    input tnv_kill_tag_rsp_t kill_tag_rsp
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned IdxW = 11;
  localparam int unsigned InflightW = 8;
  localparam int unsigned ArbN = (NumFn > 1) ? NumFn : 2;

  // A wait ends at the first low level that describes the units at least
  // StopDelay cycles after the wait began. By then fn_stop and fn_quiesce
  // have reached every unit, also through a register at its input, so no
  // new item of the function can appear after that sample.
  localparam int unsigned StopDelay = 2;
  localparam int unsigned SettleCycles = FnLevelDelay + StopDelay;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef enum logic [3:0] {
    FsIdle,
    FsShnDrain,
    FsShnMsg,
    FsShnWait,
    FsShnDone,
    FsStop,
    FsFlush,
    FsFlushWait,
    FsDrain,
    FsClearWait,
    FsClearRun,
    FsDone,
    FsFlrRegs,
    FsFlrMsg,
    FsFlrSent
  } fn_state_e;

  // Per-function state
  fn_state_e st[NumFn];
  fn_state_e st_next[NumFn];
  logic [NumFn-1:0] in_reset;
  logic [NumFn-1:0] in_shn;
  logic [NumFn-1:0] is_flr;
  logic [NumFn-1:0] flr_q;
  logic [NumFn-1:0] shn_sent;
  logic [NumFn-1:0] shn_hold;
  logic [NumFn-1:0] shn_released;
  logic [NumFn-1:0] en_rise;
  logic [NumFn-1:0] ctrl_reset_q;
  logic [NumFn-1:0] en_q;
  logic [SettleW-1:0] settle[NumFn];
  logic [NumFn-1:0] wait_busy;
  logic [NumFn-1:0] wait_done;

  // Busy levels, all delayed by FnLevelDelay from the state they describe.
  // tnv_cmd and tnv_be register their transfer levels themselves, the other
  // levels are not registered at their source.
  logic [NumFn-1:0] cmd_busy_q;
  logic [NumFn-1:0] xfer_busy_q;
  logic [NumFn-1:0] tags_busy_p;
  logic [NumFn-1:0] tags_busy_q;
  logic [NumFn-1:0] cpl_busy_p;
  logic [NumFn-1:0] cpl_busy_q;
  logic [NumFn-1:0] dma_busy_p;
  logic [NumFn-1:0] dma_busy_q;
  logic [NumFn-1:0] arb_busy_p;
  logic [NumFn-1:0] arb_busy_q;
  logic [NumFn-1:0] regs_busy_p;
  logic [NumFn-1:0] regs_busy_q;
  logic [NumFn-1:0] qctx_busy_p;
  logic [NumFn-1:0] qctx_busy_q;
  logic [NumFn-1:0] any_busy;

  // Starts and back-end events
  logic [NumFn-1:0] req_dis;
  logic [NumFn-1:0] req_shn;
  logic [NumFn-1:0] evt_flr;
  logic [NumFn-1:0] evt_flush_done;
  logic [NumFn-1:0] evt_shn_done;
  logic [NumFn-1:0] reset_start;
  logic [NumFn-1:0] restart;

  // Back-end messages
  logic [NumFn-1:0] msg_want;
  logic [NumFn-1:0] msg_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // the arbiters are two wide for one function
  logic [ArbN-1:0] msg_grant_pad;
  logic [ArbN-1:0] done_grant_pad;
  logic [ArbN-1:0] clr_grant_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FnIdxW-1:0] msg_idx;
  logic msg_any;
  logic msg_free;
  logic msg_load;
  logic msg_valid_q;
  tnv_seq_msg_t msg_q;
  tnv_be_req_kind_e msg_kind;

  // Done reports
  logic [NumFn-1:0] done_want;
  logic [NumFn-1:0] done_grant;
  logic [FnIdxW-1:0] done_idx;
  logic done_any;
  logic done_valid_q;
  tnv_seq_t done_q;
  tnv_seq_e done_kind;

  // Queue clears
  logic [NumFn-1:0] clr_want;
  logic [NumFn-1:0] clr_grant;
  logic [FnIdxW-1:0] clr_pick;
  logic clr_any;
  logic clr_start;
  logic clr_busy;
  logic [FnW-1:0] clr_fn;
  logic [IdxW-1:0] clr_idx;
  logic [IdxW-1:0] clr_last;
  tnv_be_fn_t clr_map;
  tnv_be_fn_t pick_map;
  logic clr_round;
  logic clr_issued;
  logic clr_issue;
  logic clr_res;
  logic clr_finish;
  logic [InflightW-1:0] clr_inflight;
  logic qop_free;
  logic qop_valid_q;
  tnv_qop_t qop_q;

  // Busy inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q  <= '0;
      xfer_busy_q <= '0;
      tags_busy_p <= '0;
      tags_busy_q <= '0;
      cpl_busy_p  <= '0;
      cpl_busy_q  <= '0;
      dma_busy_p  <= '0;
      dma_busy_q  <= '0;
      arb_busy_p  <= '0;
      arb_busy_q  <= '0;
      regs_busy_p <= '0;
      regs_busy_q <= '0;
      qctx_busy_p <= '0;
      qctx_busy_q <= '0;
    end else begin
      cmd_busy_q  <= cmd_fn_busy;
      xfer_busy_q <= be_fn_xfer;
      tags_busy_p <= be_fn_tags;
      tags_busy_q <= tags_busy_p;
      cpl_busy_p  <= cpl_fn_busy;
      cpl_busy_q  <= cpl_busy_p;
      dma_busy_p  <= dma_fn_busy;
      dma_busy_q  <= dma_busy_p;
      arb_busy_p  <= arb_fn_busy;
      arb_busy_q  <= arb_busy_p;
      regs_busy_p <= regs_fn_busy;
      regs_busy_q <= regs_busy_p;
      qctx_busy_p <= qctx_fn_busy;
      qctx_busy_q <= qctx_busy_p;
    end
  end

  assign any_busy = cmd_busy_q | xfer_busy_q | tags_busy_q | cpl_busy_q | dma_busy_q | arb_busy_q
                    | regs_busy_q | qctx_busy_q;

  // Requests and events per function
  assign seq_req_ready = 1'b1;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      req_dis[f] = seq_req_valid && (seq_req.fn == FnW'(f)) && (seq_req.kind == SeqDisable);
      req_shn[f] = seq_req_valid && (seq_req.fn == FnW'(f)) && (seq_req.kind == SeqShutdown);
      evt_flr[f] = seq_evt_valid && (seq_evt.fn == FnW'(f)) && (seq_evt.kind == BeFlrRequest);
      evt_flush_done[f] = seq_evt_valid && (seq_evt.fn == FnW'(f))
                          && (seq_evt.kind == BeFlushDone);
      evt_shn_done[f] = seq_evt_valid && (seq_evt.fn == FnW'(f))
                        && (seq_evt.kind == BeShutdownDone);

      in_reset[f] = st[f] inside {FsStop, FsFlush, FsFlushWait, FsDrain, FsClearWait, FsClearRun,
                                  FsDone, FsFlrRegs, FsFlrMsg, FsFlrSent};
      in_shn[f] = st[f] inside {FsShnDrain, FsShnMsg, FsShnWait, FsShnDone};

      // An FLR of a function already in FLR is ignored, and so is a disable
      // while a reset runs. A reset that finds the function between its drain
      // and its done report starts over, which only an FLR can do.
      reset_start[f] = (evt_flr[f] && !flr_q[f]) || (req_dis[f] && !in_reset[f]);
      restart[f] = reset_start[f] && (!in_reset[f] || st[f] == FsDone);
    end
  end

  // Waits on the busy levels
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      unique case (st[f])
        FsStop: wait_busy[f] = xfer_busy_q[f] || dma_busy_q[f];
        FsShnDrain, FsDrain, FsFlrRegs: wait_busy[f] = any_busy[f];
        default: wait_busy[f] = 1'b1;
      endcase
      wait_done[f] = !wait_busy[f] && (settle[f] == SettleW'(SettleCycles));
    end
  end

  // Next state of every function
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      st_next[f] = st[f];
      unique case (st[f])
        FsIdle: if (req_shn[f]) st_next[f] = FsShnDrain;
        FsShnDrain: if (wait_done[f]) st_next[f] = FsShnMsg;
        FsShnMsg: if (msg_load && msg_grant[f]) st_next[f] = FsShnWait;
        FsShnWait: if (evt_shn_done[f]) st_next[f] = FsShnDone;
        FsShnDone: if (shn_released[f] || (done_any && done_grant[f])) st_next[f] = FsIdle;
        FsStop: if (wait_done[f]) st_next[f] = FsFlush;
        FsFlush: if (msg_load && msg_grant[f]) st_next[f] = FsFlushWait;
        FsFlushWait: if (evt_flush_done[f]) st_next[f] = FsDrain;
        FsDrain: if (wait_done[f]) st_next[f] = FsClearWait;
        FsClearWait: if (clr_start && clr_grant[f]) st_next[f] = FsClearRun;
        FsClearRun: if (clr_finish && clr_fn == FnW'(f)) st_next[f] = FsDone;
        FsDone: if (done_any && done_grant[f]) st_next[f] = is_flr[f] ? FsFlrRegs : FsIdle;
        FsFlrRegs: if (wait_done[f]) st_next[f] = FsFlrMsg;
        FsFlrMsg: if (msg_load && msg_grant[f]) st_next[f] = FsFlrSent;
        FsFlrSent: if (flr_done_valid && flr_done_fn == FnW'(f)) st_next[f] = FsIdle;
        default: st_next[f] = FsIdle;
      endcase
      if (restart[f]) st_next[f] = FsStop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        st[f] <= FsIdle;
        settle[f] <= '0;
      end
      is_flr <= '0;
      flr_q <= '0;
      shn_sent <= '0;
      shn_hold <= '0;
      shn_released <= '0;
      ctrl_reset_q <= '0;
      en_q <= '0;
    end else begin
      ctrl_reset_q <= reset_start;
      for (int unsigned f = 0; f < NumFn; f++) begin
        st[f] <= st_next[f];
        en_q[f] <= fn_ctl[f].en;

        if (st_next[f] != st[f]) settle[f] <= '0;
        else if (settle[f] != SettleW'(SettleCycles)) settle[f] <= settle[f] + 1'b1;

        if (evt_flr[f] && !flr_q[f]) begin
          is_flr[f] <= 1'b1;
          flr_q[f] <= 1'b1;
        end else if (restart[f]) begin
          is_flr[f] <= 1'b0;
        end else if (st_next[f] == FsIdle) begin
          is_flr[f] <= 1'b0;
          flr_q[f] <= 1'b0;
        end

        if (msg_load && msg_grant[f] && st[f] == FsShnMsg) shn_sent[f] <= 1'b1;
        else if (evt_shn_done[f]) shn_sent[f] <= 1'b0;

        // Fetch stays stopped after a shutdown until a reset ends or the
        // function is enabled again. An enable while the shutdown still runs
        // releases fetch at once, and the shutdown then ends unreported,
        // since CSTS.SHST went back to 00b at the enabling write.
        if (st[f] == FsShnDone && st_next[f] == FsIdle) begin
          shn_hold[f] <= !shn_released[f] && !en_rise[f];
        end else if (in_reset[f] && st_next[f] == FsIdle) begin
          shn_hold[f] <= 1'b0;
        end else if (en_rise[f]) begin
          shn_hold[f] <= 1'b0;
        end

        if (st[f] == FsIdle) shn_released[f] <= 1'b0;
        else if (in_shn[f] && en_rise[f]) shn_released[f] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      en_rise[f] = fn_ctl[f].en && !en_q[f];
      fn_stop[f] = in_reset[f];
      fn_quiesce[f] = in_reset[f] || (in_shn[f] && !shn_released[f]) || shn_hold[f];
    end
  end

  assign fn_flr = flr_q;
  // The host gate rises with fn_stop. tnv_dma may still raise a piece it took
  // in the cycle before, which is the last one step 2 of the reset allows.
  assign fn_gate = fn_stop;
  assign ctrl_reset = ctrl_reset_q;

  // Back-end messages, one function at a time
  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      msg_want[f] = st[f] inside {FsFlush, FsShnMsg, FsFlrMsg};
      done_want[f] = (st[f] == FsShnDone && !shn_released[f])
                     || (st[f] == FsDone && !shn_sent[f]);
      clr_want[f] = (st[f] == FsClearWait);
    end
  end

  tnv_rr_arb #(
      .N(ArbN)
  ) u_msg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ArbN'(msg_want)),
      .advance(msg_load),
      .grant(msg_grant_pad),
      .grant_idx(msg_idx),
      .grant_valid(msg_any)
  );

  assign msg_grant = msg_grant_pad[NumFn-1:0];

  assign msg_free = !msg_valid_q || seq_msg_ready;
  assign msg_load = msg_any && msg_free;

  always_comb begin
    msg_kind = BeFlush;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (msg_idx == FnIdxW'(f) && st[f] == FsShnMsg) msg_kind = BeShutdown;
      if (msg_idx == FnIdxW'(f) && st[f] == FsFlrMsg) msg_kind = BeFlrDone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_q <= 1'b0;
      msg_q <= '{kind: BeFlush, fn: '0};
    end else if (msg_free) begin
      msg_valid_q <= msg_any;
      if (msg_any) begin
        msg_q.kind <= msg_kind;
        msg_q.fn <= FnW'(msg_idx);
      end
    end
  end

  assign seq_msg_valid = msg_valid_q;
  assign seq_msg = msg_q;

  // Done reports to tnv_regs
  tnv_rr_arb #(
      .N(ArbN)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ArbN'(done_want)),
      .advance(1'b1),
      .grant(done_grant_pad),
      .grant_idx(done_idx),
      .grant_valid(done_any)
  );

  assign done_grant = done_grant_pad[NumFn-1:0];

  // The report's kind and the FLR check select by the one-hot grant rather
  // than by its encoded index, which keeps the encoder and a 32-way compare
  // off the path from the states to the report register.
  logic [NumFn-1:0] shn_done_at;
  logic [NumFn-1:0] done_at;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      shn_done_at[f] = (st[f] == FsShnDone);
      done_at[f] = (st[f] == FsDone);
    end
  end

  always_comb begin
    done_kind = SeqDisable;
    if (|(done_grant & shn_done_at)) done_kind = SeqShutdown;
    else if (|(done_grant & is_flr)) done_kind = SeqFlr;
  end

  // An FLR that arrives as a reset's done report is granted restarts the
  // sequence, so the report is withdrawn and the FLR reports at its own end.
  // Sent as a Disable, it would clear CSTS.RDY before the FLR's register
  // reset. The grant is compared with the event itself to keep the input off
  // the arbiter.
  logic done_flr_hit;
  logic [31:0] flr_q_all;

  assign flr_q_all = 32'(flr_q);
  assign done_flr_hit = seq_evt_valid && (seq_evt.kind == BeFlrRequest)
                        && (seq_evt.fn == FnW'(done_idx)) && !flr_q_all[seq_evt.fn]
                        && |(done_grant & done_at);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q <= '{kind: SeqDisable, fn: '0};
    end else begin
      done_valid_q <= done_any && !done_flr_hit;
      if (done_any) begin
        done_q.kind <= done_kind;
        done_q.fn <= FnW'(done_idx);
      end
    end
  end

  assign seq_done_valid = done_valid_q;
  assign seq_done = done_q;

  // Queue clears: every SQ and CQ number of the function, one a cycle, in
  // two rounds. The first round can leave a CQ whose number had a live SQ on
  // another CQ, and the second round clears it.
  tnv_rr_arb #(
      .N(ArbN)
  ) u_clr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ArbN'(clr_want)),
      .advance(clr_start),
      .grant(clr_grant_pad),
      .grant_idx(clr_pick),
      .grant_valid(clr_any)
  );

  assign clr_grant = clr_grant_pad[NumFn-1:0];
  assign pick_map = fn_map[clr_pick];

  assign clr_start = clr_any && !clr_busy;
  assign qop_free = !qop_valid_q || qop_ready;
  assign clr_issue = clr_busy && !clr_issued && qop_free;
  assign clr_res = qres_valid && (qres.src == QsrcRst) && (qres.op == QopClear);
  assign clr_finish = clr_busy && clr_issued && !qop_valid_q && (clr_inflight == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_busy <= 1'b0;
      clr_fn <= '0;
      clr_idx <= '0;
      clr_last <= '0;
      clr_map <= '0;
      clr_round <= 1'b0;
      clr_issued <= 1'b0;
      clr_inflight <= '0;
      qop_valid_q <= 1'b0;
      qop_q <= '0;
    end else begin
      if (clr_start) begin
        clr_busy <= 1'b1;
        clr_fn <= FnW'(clr_pick);
        clr_idx <= '0;
        clr_last <= pick_map.valid ? IdxW'(pick_map.io_q_count) : '0;
        clr_map <= pick_map;
        clr_round <= 1'b0;
        clr_issued <= 1'b0;
      end else if (clr_finish) begin
        clr_busy <= 1'b0;
      end

      if (clr_issue) begin
        if (clr_idx == clr_last) begin
          clr_idx <= '0;
          clr_round <= 1'b1;
          if (clr_round) clr_issued <= 1'b1;
        end else begin
          clr_idx <= clr_idx + 1'b1;
        end
      end

      if (qop_free) begin
        qop_valid_q <= clr_issue;
        if (clr_issue) begin
          qop_q <= '0;
          qop_q.op <= QopClear;
          qop_q.sq <= fn_global_q(NumFn, clr_map, clr_fn, 16'(clr_idx));
          qop_q.cq <= fn_global_q(NumFn, clr_map, clr_fn, 16'(clr_idx));
          qop_q.fn <= clr_fn;
          qop_q.tag <= TagW'(clr_fn);
        end
      end

      if ((qop_valid_q && qop_ready) && !clr_res) clr_inflight <= clr_inflight + 1'b1;
      else if (!(qop_valid_q && qop_ready) && clr_res) clr_inflight <= clr_inflight - 1'b1;
    end
  end

  assign qop_valid = qop_valid_q;
  assign qop = qop_q;

  // Abort and SQ deletion
  tnv_rst_kill #(
      .Cfg(Cfg)
  ) u_kill (
      .clk(clk),
      .rst_n(rst_n),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

`ifndef SYNTHESIS
  // Functions past the drain of a reset, for the drain check of tnv_top
  logic [NumFn-1:0] drained;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      drained[f] = st[f] inside {FsClearWait, FsClearRun, FsDone};
    end
  end

  // Sequences started and not yet reported, per function
  logic [NumFn-1:0] dis_open;
  logic [NumFn-1:0] shn_open;
  logic [NumFn-1:0] flr_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dis_open <= '0;
      shn_open <= '0;
      flr_open <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (req_dis[f] && !in_reset[f]) dis_open[f] <= 1'b1;
        else if (seq_done_valid && seq_done.fn == FnW'(f)) dis_open[f] <= 1'b0;
        if (req_shn[f] && st[f] == FsIdle) shn_open[f] <= 1'b1;
        else if (seq_done_valid && seq_done.fn == FnW'(f) && seq_done.kind == SeqShutdown) begin
          shn_open[f] <= 1'b0;
        end
        if (evt_flr[f] && !flr_q[f]) flr_open[f] <= 1'b1;
        else if (seq_done_valid && seq_done.fn == FnW'(f) && seq_done.kind == SeqFlr) begin
          flr_open[f] <= 1'b0;
        end
      end
    end
  end

  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_msg_valid && !seq_msg_ready |=> seq_msg_valid && $stable(
      seq_msg
  ));
  a_clear_expected :
  assert property (@(posedge clk) disable iff (!rst_n) clr_res |-> clr_inflight != '0);
  a_clear_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && qop_ready |-> clr_inflight != '1);
  a_done_disable_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_done_valid && seq_done.kind == SeqDisable |-> dis_open[FnIdxW'(seq_done.fn)]);
  a_done_shutdown_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_done_valid && seq_done.kind == SeqShutdown |-> shn_open[FnIdxW'(seq_done.fn)]);
  a_done_flr_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_done_valid && seq_done.kind == SeqFlr |-> flr_open[FnIdxW'(seq_done.fn)]);
  a_one_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) (in_reset & in_shn) == '0);
  a_flush_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_evt_valid && seq_evt.kind == BeFlushDone
      |-> st[FnIdxW'(seq_evt.fn)] == FsFlushWait);
  a_flr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      flr_done_valid |-> st[FnIdxW'(flr_done_fn)] == FsFlrSent);
  a_shutdown_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_evt_valid && seq_evt.kind == BeShutdownDone |-> shn_sent[FnIdxW'(seq_evt.fn)]);
  a_stop_quiesces :
  assert property (@(posedge clk) disable iff (!rst_n) (fn_stop & ~fn_quiesce) == '0);
  a_flr_stops :
  assert property (@(posedge clk) disable iff (!rst_n) (fn_flr & ~fn_stop) == '0);
  a_ctrl_reset_starts :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_reset & ~fn_stop) == '0);
  a_done_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_any && done_flr_hit |-> restart[done_idx]);
  a_clear_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_busy |-> st[FnIdxW'(clr_fn)] == FsClearRun);
`endif

endmodule
