// Formal harness of the host gate: tnv_rst with the host read and write
// engines of tnv_dma, two functions and free requesters. A host address names
// its function in bit 63, so the bus alone tells whose AR or AW it is. With
// FnByAddress at 0 the function is instead the one of the piece or burst the
// engine took, which keeps the address adders out of the unbounded proof.
module tnv_rst_formal
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
#(
    parameter bit FnByAddress = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[2],
    input tnv_be_fn_t fn_map[2],
    input logic seq_req_valid,
    input tnv_seq_t seq_req,
    input logic [1:0] cmd_fn_busy,
    input logic [1:0] be_fn_xfer,
    input logic [1:0] be_fn_tags,
    input logic [1:0] cpl_fn_busy,
    input logic seq_msg_ready,
    input logic seq_evt_valid,
    input tnv_seq_evt_t seq_evt,
    input logic flr_done_valid,
    input logic [FnW-1:0] flr_done_fn,
    input logic qop_ready,
    input logic qres_valid,
    input tnv_qres_t qres,
    input logic kill_tag_ready,
    input tnv_host_rsp_t host_rsp,
    input logic [3:0] rd_req_valid,
    input tnv_hrd_req_t rd_req[4],
    input logic [3:0] rd_beat_ready,
    input logic mv_aw_valid,
    input dma_hwr_burst_t mv_aw,
    input logic mv_w_valid,
    input dma_wbeat_t mv_w,
    input logic mv_done_ready,
    input logic hwr_valid,
    input tnv_hwr_req_t hwr_req
);

  localparam int unsigned NumFn = 2;
  localparam int unsigned NumId = 16;
  localparam int unsigned IdW = 4;
  localparam int unsigned FnTop = HaddrW - 1;

  localparam tnv_cfg_t Cfg = '{
      num_fn: NumFn,
      num_q: 3,
      num_tags: 8,
      num_vec: 3,
      num_ns: 2,
      num_walks: 2,
      fn_walks: 2,
      chase_walks: 4,
      num_rid: NumId,
      rob_beats: 2 * NumId,
      fetch_max: 8,
      fetch_reads: 2,
      max_segs: 4,
      max_burst: 8,
      mdts_bytes: 8192,
      has_pi: 1'b0,
      has_fn: 1'b1
  };

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Units under proof
  logic seq_req_ready;
  logic seq_done_valid;
  tnv_seq_t seq_done;
  logic [NumFn-1:0] fn_flr;
  logic [NumFn-1:0] ctrl_reset;
  logic [NumFn-1:0] fn_stop;
  logic [NumFn-1:0] fn_quiesce;
  logic [NumFn-1:0] fn_gate;
  logic [NumFn-1:0] dma_fn_busy;
  logic seq_msg_valid;
  tnv_seq_msg_t seq_msg;
  logic qop_valid;
  tnv_qop_t qop;
  logic kill_req_ready;
  logic kill_rsp_valid;
  tnv_kill_rsp_t kill_rsp;
  logic kill_tag_valid;
  tnv_kill_tag_t kill_tag;

  tnv_rst #(
      .Cfg(Cfg)
  ) u_rst (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .fn_map(fn_map),
      .seq_req_valid(seq_req_valid),
      .seq_req_ready(seq_req_ready),
      .seq_req(seq_req),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .fn_flr(fn_flr),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .fn_quiesce(fn_quiesce),
      .fn_gate(fn_gate),
      .cmd_fn_busy(cmd_fn_busy),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .cpl_fn_busy(cpl_fn_busy),
      .dma_fn_busy(dma_fn_busy),
      .seq_msg_valid(seq_msg_valid),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg(seq_msg),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .flr_done_valid(flr_done_valid),
      .flr_done_fn(flr_done_fn),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .tagtab_valid(1'b0),
      .tagtab('0),
      .tag_free_valid(1'b0),
      .tag_free('0),
      .kill_req_valid(1'b0),
      .kill_req_ready(kill_req_ready),
      .kill_req('0),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(1'b0),
      .kill_tag_rsp('0)
  );

  tnv_host_req_t rd_host_req;
  tnv_host_req_t wr_host_req;
  logic [3:0] rd_req_ready;
  logic rd_beat_valid;
  logic [1:0] rd_beat_src;
  tnv_hrd_beat_t rd_beat;
  logic [3:0] rd_idle;
  logic [NumFn-1:0] rd_fn_busy;
  logic [NumFn-1:0] wr_fn_busy;
  logic mv_aw_ready;
  logic mv_w_ready;
  logic mv_done_valid;
  tnv_xdone_t mv_done;
  logic hwr_ready;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;
  logic wr_idle;

  tnv_dma_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(rd_host_req),
      .host_rsp(host_rsp),
      .fn_gate(fn_gate),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req(rd_req),
      .beat_valid(rd_beat_valid),
      .beat_src(rd_beat_src),
      .beat_ready(rd_beat_ready),
      .beat(rd_beat),
      .idle(rd_idle),
      .fn_busy(rd_fn_busy)
  );

  tnv_dma_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(wr_host_req),
      .host_rsp(host_rsp),
      .fn_gate(fn_gate),
      .mv_aw_valid(mv_aw_valid),
      .mv_aw_ready(mv_aw_ready),
      .mv_aw(mv_aw),
      .mv_w_valid(mv_w_valid),
      .mv_w_ready(mv_w_ready),
      .mv_w(mv_w),
      .mv_done_valid(mv_done_valid),
      .mv_done_ready(mv_done_ready),
      .mv_done(mv_done),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .idle(wr_idle),
      .fn_busy(wr_fn_busy)
  );

  assign dma_fn_busy = rd_fn_busy | wr_fn_busy;

  // Requesters: functions in range, named by address bit 63, and held until taken
  logic mv_aw_wait;
  logic hwr_wait;
  dma_hwr_burst_t mv_aw_q;
  tnv_hwr_req_t hwr_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_aw_wait <= 1'b0;
      hwr_wait   <= 1'b0;
    end else begin
      mv_aw_wait <= mv_aw_valid && !mv_aw_ready;
      hwr_wait   <= hwr_valid && !hwr_ready;
    end
  end

  always_ff @(posedge clk) begin
    mv_aw_q   <= mv_aw;
    hwr_req_q <= hwr_req;
  end

  always_comb begin
    for (int unsigned s = 0; s < 4; s++) begin
      if (rd_req_valid[s]) begin
        assume (rd_req[s].fn < FnW'(NumFn));
        assume (rd_req[s].addr[FnTop] == rd_req[s].fn[0]);
        assume (!rd_req[s].addr[FnTop-1]);
        assume (rd_req[s].len != '0);
      end
    end
    if (mv_aw_valid) begin
      assume (mv_aw.fn < FnW'(NumFn));
      assume (mv_aw.addr[FnTop] == mv_aw.fn[0]);
      assume (32'(mv_aw.addr[11:6]) + 32'(mv_aw.last_beat) < 64);
    end
    if (mv_aw_wait) assume (mv_aw_valid && mv_aw == mv_aw_q);
    if (hwr_valid) begin
      assume (hwr_req.fn < FnW'(NumFn));
      assume (hwr_req.addr[FnTop] == hwr_req.fn[0]);
      assume (hwr_req.msi ? hwr_req.addr[1:0] == '0 : hwr_req.addr[3:0] == '0);
    end
    if (hwr_wait) assume (hwr_valid && hwr_req == hwr_req_q);
  end

  // Host bus as both engines drive it
  tnv_host_req_t host_req;

  always_comb begin
    host_req = wr_host_req;
    host_req.ar_valid = rd_host_req.ar_valid;
    host_req.ar = rd_host_req.ar;
    host_req.r_ready = rd_host_req.r_ready;
  end

  // Host: R beats only for reads on the bus, last on the last, and a B only
  // for a write whose beats have all gone
  logic [3:0] r_left[NumId];
  logic [4:0] b_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NumId; i++) r_left[i] <= '0;
      b_owed <= '0;
    end else begin
      for (int unsigned i = 0; i < NumId; i++) begin
        if (host_req.ar_valid && host_rsp.ar_ready && host_req.ar.id == HostIdW'(i)) begin
          r_left[i] <= 4'(host_req.ar.len) + 1'b1;
        end else if (host_rsp.r_valid && host_rsp.r.id == HostIdW'(i)) begin
          r_left[i] <= r_left[i] - 1'b1;
        end
      end
      b_owed <= b_owed + 5'(host_req.w_valid && host_rsp.w_ready && host_req.w.last) -
          5'(host_rsp.b_valid);
    end
  end

  always_comb begin
    if (host_rsp.r_valid) begin
      assume (host_req.r_ready);
      assume (host_rsp.r.id < HostIdW'(NumId));
      assume (r_left[IdW'(host_rsp.r.id)] != '0);
      assume (host_rsp.r.last == (r_left[IdW'(host_rsp.r.id)] == 4'd1));
    end
    if (host_rsp.b_valid) begin
      assume (host_req.b_ready);
      assume (b_owed != '0);
    end
  end

  // Back end and queue contexts: events and results only for what was asked
  logic [NumFn-1:0] flush_owed;
  logic [NumFn-1:0] shn_owed;
  logic [NumFn-1:0] flr_done_owed;
  logic [7:0] clears_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_owed  <= '0;
      shn_owed    <= '0;
      flr_done_owed <= '0;
      clears_owed <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        if (seq_msg_valid && seq_msg_ready && seq_msg.fn == FnW'(f)) begin
          if (seq_msg.kind == BeFlush) flush_owed[f] <= 1'b1;
          if (seq_msg.kind == BeShutdown) shn_owed[f] <= 1'b1;
          if (seq_msg.kind == BeFlrDone) flr_done_owed[f] <= 1'b1;
        end
        if (flr_done_valid && flr_done_fn == FnW'(f)) flr_done_owed[f] <= 1'b0;
        if (seq_evt_valid && seq_evt.fn == FnW'(f)) begin
          if (seq_evt.kind == BeFlushDone) flush_owed[f] <= 1'b0;
          if (seq_evt.kind == BeShutdownDone) shn_owed[f] <= 1'b0;
        end
      end
      clears_owed <= clears_owed + 8'(qop_valid && qop_ready) - 8'(qres_valid);
    end
  end

  always_comb begin
    if (seq_req_valid) begin
      assume (seq_req.fn < FnW'(NumFn));
      assume (seq_req.kind inside {SeqDisable, SeqShutdown});
    end
    if (seq_evt_valid) begin
      assume (seq_evt.fn < FnW'(NumFn));
      assume (seq_evt.kind inside {BeFlrRequest, BeFlushDone, BeShutdownDone});
      if (seq_evt.kind == BeFlushDone) assume (flush_owed[seq_evt.fn[0]]);
      if (seq_evt.kind == BeShutdownDone) assume (shn_owed[seq_evt.fn[0]]);
    end
    if (qres_valid) assume (clears_owed != '0);
    // tnv_be reports FLR_DONE once be_req takes the message it was given
    if (flr_done_valid) assume (flr_done_fn < FnW'(NumFn) && flr_done_owed[flr_done_fn[0]]);
  end

  // Reset windows. A disable or FLR of f opens one, the disable's done report
  // or FLR_DONE closes it, and an FLR that comes during a disable keeps it
  // open until FLR_DONE. An FLR_REQUEST of a function in FLR starts nothing.
  logic [NumFn-1:0] win_start;
  logic [NumFn-1:0] win_close;
  logic [NumFn-1:0] win_open;
  logic [NumFn-1:0] win_armed;
  logic [NumFn-1:0] win_flr;

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      win_start[f] = (seq_req_valid && seq_req_ready && seq_req.fn == FnW'(f) &&
                      seq_req.kind == SeqDisable) ||
          (seq_evt_valid && seq_evt.fn == FnW'(f) && seq_evt.kind == BeFlrRequest &&
           !win_flr[f]);
      win_close[f] = (seq_done_valid && seq_done.fn == FnW'(f) && seq_done.kind == SeqDisable &&
                      !win_flr[f]) ||
          (flr_done_valid && flr_done_fn == FnW'(f));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_open  <= '0;
      win_armed <= '0;
      win_flr   <= '0;
    end else begin
      for (int unsigned f = 0; f < NumFn; f++) begin
        win_open[f]  <= win_start[f] || (win_open[f] && !win_close[f]);
        win_armed[f] <= win_open[f] && !win_close[f];
        if (seq_evt_valid && seq_evt.fn == FnW'(f) && seq_evt.kind == BeFlrRequest &&
            !win_flr[f]) begin
          win_flr[f] <= 1'b1;
        end else if (win_close[f]) begin
          win_flr[f] <= 1'b0;
        end
      end
    end
  end

  // tnv_regs asks for a disable only of a running function, since CC.EN is
  // already 0 while its reset runs
  always_comb begin
    if (seq_req_valid && seq_req.kind == SeqDisable) assume (!win_open[seq_req.fn[0]]);
  end

  // An AR or AW is new in the cycle it is first presented
  logic ar_held;
  logic aw_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      aw_held <= 1'b0;
    end else begin
      ar_held <= host_req.ar_valid && !host_rsp.ar_ready;
      aw_held <= host_req.aw_valid && !host_rsp.aw_ready;
    end
  end

  // Function of the AR and AW on the bus
  logic taken_ar_fn;
  logic taken_aw_fn;
  logic ar_fn;
  logic aw_fn;

  always_ff @(posedge clk) begin
    if (u_rd.alloc && !u_rd.alloc_gated) taken_ar_fn <= u_rd.split_fn[u_rd.grant_idx][0];
    if (u_wr.pick_bus) taken_aw_fn <= u_wr.pick_fn[0];
  end

  assign ar_fn = FnByAddress ? host_req.ar.addr[FnTop] : taken_ar_fn;
  assign aw_fn = FnByAddress ? host_req.aw.addr[FnTop] : taken_aw_fn;

  // No new AR or AW of a function from two cycles after its request reached
  // tnv_rst, the cycle after the function's stop cycle
  always_comb begin
    if (rst_n) begin
      if (host_req.ar_valid && !ar_held) a_no_new_ar : assert (!win_armed[ar_fn]);
      if (host_req.aw_valid && !aw_held) a_no_new_aw : assert (!win_armed[aw_fn]);
    end
  end

  // Induction strengthening. An open window is a reset of tnv_rst, or the
  // cycle of its done report, and the FLR flags agree with it.
  localparam logic [3:0] FirstFlrState = 4'd12;
  localparam logic [3:0] LastState = 4'd14;

  for (genvar f = 0; f < NumFn; f++) begin : g_window
    always_comb begin
      if (rst_n) begin
        s_state : assert (u_rst.st[f] <= LastState);
        s_armed_open : assert (!win_armed[f] || win_open[f]);
        s_open_reset : assert (!win_open[f] || u_rst.in_reset[f] ||
                               (seq_done_valid && seq_done.fn == FnW'(f) &&
                                seq_done.kind == SeqDisable && !win_flr[f]));
        s_open_flr : assert (win_open[f] ? win_flr[f] == u_rst.is_flr[f] : !win_flr[f]);
        s_flr : assert (u_rst.flr_q[f] == u_rst.is_flr[f] &&
                        (!u_rst.flr_q[f] || u_rst.in_reset[f]) &&
                        (u_rst.st[f] < FirstFlrState || u_rst.is_flr[f]));
        s_reset_open : assert (!u_rst.in_reset[f] || win_open[f]);
        s_flr_done_owed : assert (!flr_done_owed[f] ||
                                  (u_rst.st[f] == LastState && win_open[f] && win_flr[f] &&
                                   !(seq_msg_valid && seq_msg.fn == FnW'(f) &&
                                     seq_msg.kind == BeFlrDone)));
        s_flr_done_sent : assert (!(seq_msg_valid && seq_msg.fn == FnW'(f) &&
                                    seq_msg.kind == BeFlrDone) || u_rst.st[f] == LastState);
        s_done_idle : assert (!(seq_done_valid && seq_done.fn == FnW'(f) &&
                                seq_done.kind == SeqDisable) || !u_rst.in_reset[f] ||
                              u_rst.is_flr[f]);
      end
    end
  end

  for (genvar s = 0; s < 4; s++) begin : g_split
    always_comb begin
      if (rst_n) s_split_fn : assert (!u_rd.split_active[s] || u_rd.split_fn[s] < FnW'(NumFn));
    end
  end

  // Bursts and tokens waiting in the write engine's burst buffer name a
  // function in range, as the requester gave them
  localparam int unsigned WrItems = 16;

  always_comb begin
    if (rst_n) begin
      s_wr_item_count : assert (u_wr.u_buf.u_item.count <= 5'(WrItems) &&
                                4'(u_wr.u_buf.u_item.wr_ptr - u_wr.u_buf.u_item.rd_ptr) ==
                                4'(u_wr.u_buf.u_item.count));
    end
  end

  for (genvar i = 0; i < WrItems; i++) begin : g_wr_item
    always_comb begin
      if (rst_n) begin
        s_wr_item_fn : assert (32'(4'(i - u_wr.u_buf.u_item.rd_ptr)) >=
                               32'(u_wr.u_buf.u_item.count) ||
                               u_wr.u_buf.u_item.mem[i].aw.fn < FnW'(NumFn));
      end
    end
  end

  // The last AR and AW that may still go out
  always_comb begin
    if (rst_n) begin
      c_last_ar : cover (host_req.ar_valid && !ar_held && win_open[ar_fn] && !win_armed[ar_fn]);
      c_last_aw : cover (host_req.aw_valid && !aw_held && win_open[aw_fn] && !win_armed[aw_fn]);
      c_other_fn_ar : cover (host_req.ar_valid && !ar_held && win_armed[!ar_fn]);
    end
  end

endmodule
