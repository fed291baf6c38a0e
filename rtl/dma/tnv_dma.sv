// Data movement unit: host read engine with its reorder buffer, host write
// engine, data buffer port and the two movers with their byte aligners. All
// host reads share one reorder buffer that drains in issue order to the SQE,
// descriptor, host-to-buffer and Compare consumers. All host writes share one
// AXI ID, so data, completion entries and MSI-X messages stay in order.
module tnv_dma
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type host_req_t = tnv_host_req_t,
    parameter type host_rsp_t = tnv_host_rsp_t,
    parameter type buf_req_t = tnv_buf_req_t,
    parameter type buf_rsp_t = tnv_buf_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output host_req_t m_axi_host_req,
    input host_rsp_t m_axi_host_rsp,
    output buf_req_t m_axi_buf_req,
    input buf_rsp_t m_axi_buf_rsp,
    input logic [Cfg.num_fn-1:0] fn_gate,
    output logic [Cfg.num_fn-1:0] dma_fn_busy,
    input logic fetch_valid,
    output logic fetch_ready,
    input tnv_fetch_req_t fetch_req,
    output logic fetch_done,
    output logic sqe_valid,
    input logic sqe_ready,
    output tnv_hrd_beat_t sqe_beat,
    input logic drd_req_valid,
    output logic drd_req_ready,
    input tnv_hrd_req_t drd_req,
    output logic drd_beat_valid,
    input logic drd_beat_ready,
    output tnv_hrd_beat_t drd_beat,
    input logic h2b_seg_valid,
    output logic h2b_seg_ready,
    input tnv_seg_t h2b_seg,
    input tnv_xfer_t h2b_xfer,
    input logic b2h_seg_valid,
    output logic b2h_seg_ready,
    input tnv_seg_t b2h_seg,
    input tnv_xfer_t b2h_xfer,
    input logic hwr_valid,
    output logic hwr_ready,
    input tnv_hwr_req_t hwr_req,
    output logic hwr_rsp_valid,
    output tnv_hwr_rsp_t hwr_rsp,
    output logic xdone_valid,
    input logic xdone_ready,
    output tnv_xdone_t xdone
);

  localparam int unsigned NumSrc = 4;
  localparam int unsigned SrcW = 2;
  localparam int unsigned SrcFetch = 0;
  localparam int unsigned SrcDesc = 1;
  localparam int unsigned SrcH2b = 2;
  localparam int unsigned SrcCmp = 3;

  /* verilator lint_off UNUSEDSIGNAL */  // the read engine drives only the read channels
  host_req_t rd_host_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumSrc-1:0] rd_req_valid;
  logic [NumSrc-1:0] rd_req_ready;
  tnv_hrd_req_t rd_req[NumSrc];
  logic rd_beat_valid;
  logic [SrcW-1:0] rd_beat_src;
  logic [NumSrc-1:0] rd_beat_ready;
  tnv_hrd_beat_t rd_beat;
  logic [NumSrc-1:0] rd_idle;
  logic [Cfg.num_fn-1:0] rd_fn_busy;
  logic [Cfg.num_fn-1:0] wr_fn_busy;
  tnv_fetch_ctx_t fetch_ctx;

  // Fetch and descriptor requests
  assign fetch_ctx = '{fn: fetch_req.fn, rsvd: 1'b0, sq: fetch_req.sq, slot: fetch_req.slot};
  assign rd_req_valid[SrcFetch] = fetch_valid;
  assign fetch_ready = rd_req_ready[SrcFetch];
  assign rd_req[SrcFetch] = '{
          addr: fetch_req.addr,
          len: LenW'({fetch_req.count, 6'b0}),
          fn: fetch_req.fn,
          ctx: CtxW'(fetch_ctx)
      };
  assign rd_req_valid[SrcDesc] = drd_req_valid;
  assign drd_req_ready = rd_req_ready[SrcDesc];
  assign rd_req[SrcDesc] = drd_req;

  tnv_dma_rd #(
      .Cfg(Cfg),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(rd_host_req),
      .host_rsp(m_axi_host_rsp),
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

  // Drain to consumers
  assign sqe_valid = rd_beat_valid && (rd_beat_src == SrcW'(SrcFetch));
  assign sqe_beat = rd_beat;
  assign rd_beat_ready[SrcFetch] = sqe_ready;
  assign fetch_done = sqe_valid && sqe_ready && rd_beat.last;
  assign drd_beat_valid = rd_beat_valid && (rd_beat_src == SrcW'(SrcDesc));
  assign drd_beat = rd_beat;
  assign rd_beat_ready[SrcDesc] = drd_beat_ready;

  // Host-to-buffer mover
  logic h2b_breq_valid;
  logic h2b_breq_ready;
  dma_breq_t h2b_breq;
  logic h2b_bw_valid;
  logic h2b_bw_ready;
  dma_bwbeat_t h2b_bw;
  logic h2b_bdone_valid;
  logic h2b_bdone_ready;
  logic h2b_bdone_err;
  logic h2b_bmd_valid;
  logic [WalkW-1:0] h2b_bmd_walk;
  logic h2b_bmd_err;
  logic h2b_done_valid;
  logic h2b_done_ready;
  tnv_xdone_t h2b_done;
  logic h2b_idle;

  logic h2b_md_valid;
  logic h2b_md_ready;
  dma_mdbeat_t h2b_md;

  tnv_dma_h2b #(
      .Cfg(Cfg)
  ) u_h2b (
      .clk(clk),
      .rst_n(rst_n),
      .seg_valid(h2b_seg_valid),
      .seg_ready(h2b_seg_ready),
      .seg(h2b_seg),
      .xfer(h2b_xfer),
      .rd_req_valid(rd_req_valid[SrcH2b]),
      .rd_req_ready(rd_req_ready[SrcH2b]),
      .rd_req(rd_req[SrcH2b]),
      .rob_valid(rd_beat_valid && (rd_beat_src == SrcW'(SrcH2b))),
      .rob_ready(rd_beat_ready[SrcH2b]),
      .rob_beat(rd_beat),
      .breq_valid(h2b_breq_valid),
      .breq_ready(h2b_breq_ready),
      .breq(h2b_breq),
      .bw_valid(h2b_bw_valid),
      .bw_ready(h2b_bw_ready),
      .bw_beat(h2b_bw),
      .md_valid(h2b_md_valid),
      .md_ready(h2b_md_ready),
      .md(h2b_md),
      .bdone_valid(h2b_bdone_valid),
      .bdone_ready(h2b_bdone_ready),
      .bdone_err(h2b_bdone_err),
      .bmd_valid(h2b_bmd_valid),
      .bmd_walk(h2b_bmd_walk),
      .bmd_err(h2b_bmd_err),
      .done_valid(h2b_done_valid),
      .done_ready(h2b_done_ready),
      .done(h2b_done),
      .idle(h2b_idle)
  );

  // Buffer-to-host mover
  logic b2h_breq_valid;
  logic b2h_breq_ready;
  dma_breq_t b2h_breq;
  logic b2h_br_valid;
  logic b2h_br_ready;
  dma_brbeat_t b2h_br;
  logic b2h_aw_valid;
  logic b2h_aw_ready;
  dma_hwr_burst_t b2h_aw;
  logic b2h_w_valid;
  logic b2h_w_ready;
  dma_wbeat_t b2h_w;
  logic b2h_idle;

  tnv_dma_b2h #(
      .Cfg(Cfg)
  ) u_b2h (
      .clk(clk),
      .rst_n(rst_n),
      .seg_valid(b2h_seg_valid),
      .seg_ready(b2h_seg_ready),
      .seg(b2h_seg),
      .xfer(b2h_xfer),
      .breq_valid(b2h_breq_valid),
      .breq_ready(b2h_breq_ready),
      .breq(b2h_breq),
      .br_valid(b2h_br_valid),
      .br_ready(b2h_br_ready),
      .br_beat(b2h_br),
      .rd_req_valid(rd_req_valid[SrcCmp]),
      .rd_req_ready(rd_req_ready[SrcCmp]),
      .rd_req(rd_req[SrcCmp]),
      .rob_valid(rd_beat_valid && (rd_beat_src == SrcW'(SrcCmp))),
      .rob_ready(rd_beat_ready[SrcCmp]),
      .rob_beat(rd_beat),
      .aw_valid(b2h_aw_valid),
      .aw_ready(b2h_aw_ready),
      .aw(b2h_aw),
      .w_valid(b2h_w_valid),
      .w_ready(b2h_w_ready),
      .w(b2h_w),
      .idle(b2h_idle)
  );

  // Host writes
  host_req_t wr_host_req;
  logic b2h_done_valid;
  logic b2h_done_ready;
  tnv_xdone_t b2h_done;
  logic wr_idle;

  tnv_dma_wr #(
      .Cfg(Cfg),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(wr_host_req),
      .host_rsp(m_axi_host_rsp),
      .fn_gate(fn_gate),
      .mv_aw_valid(b2h_aw_valid),
      .mv_aw_ready(b2h_aw_ready),
      .mv_aw(b2h_aw),
      .mv_w_valid(b2h_w_valid),
      .mv_w_ready(b2h_w_ready),
      .mv_w(b2h_w),
      .mv_done_valid(b2h_done_valid),
      .mv_done_ready(b2h_done_ready),
      .mv_done(b2h_done),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .idle(wr_idle),
      .fn_busy(wr_fn_busy)
  );

  // A host read or write of the function is outstanding
  assign dma_fn_busy = rd_fn_busy | wr_fn_busy;

  always_comb begin
    m_axi_host_req = wr_host_req;
    m_axi_host_req.ar_valid = rd_host_req.ar_valid;
    m_axi_host_req.ar = rd_host_req.ar;
    m_axi_host_req.r_ready = rd_host_req.r_ready;
  end

  // Data buffer port
  logic buf_idle;

  tnv_dma_buf #(
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .HasMeta(Cfg.has_pi)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .buf_req(m_axi_buf_req),
      .buf_rsp(m_axi_buf_rsp),
      .rd_req_valid(b2h_breq_valid),
      .rd_req_ready(b2h_breq_ready),
      .rd_req(b2h_breq),
      .rd_beat_valid(b2h_br_valid),
      .rd_beat_ready(b2h_br_ready),
      .rd_beat(b2h_br),
      .wr_req_valid(h2b_breq_valid),
      .wr_req_ready(h2b_breq_ready),
      .wr_req(h2b_breq),
      .wr_beat_valid(h2b_bw_valid),
      .wr_beat_ready(h2b_bw_ready),
      .wr_beat(h2b_bw),
      .md_valid(h2b_md_valid),
      .md_ready(h2b_md_ready),
      .md(h2b_md),
      .wr_done_valid(h2b_bdone_valid),
      .wr_done_ready(h2b_bdone_ready),
      .wr_done_err(h2b_bdone_err),
      .md_done_valid(h2b_bmd_valid),
      .md_done_walk(h2b_bmd_walk),
      .md_done_err(h2b_bmd_err),
      .idle(buf_idle)
  );

  // Transfer ends, alternating between the movers
  logic xdone_slot_free;
  logic pick_b2h;
  logic last_b2h;

  assign xdone_slot_free = !xdone_valid || xdone_ready;
  assign pick_b2h = b2h_done_valid && (!h2b_done_valid || !last_b2h);
  assign b2h_done_ready = xdone_slot_free && pick_b2h;
  assign h2b_done_ready = xdone_slot_free && !pick_b2h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xdone_valid <= 1'b0;
      last_b2h <= 1'b0;
    end else if (xdone_slot_free) begin
      xdone_valid <= b2h_done_valid || h2b_done_valid;
      if (b2h_done_valid || h2b_done_valid) last_b2h <= pick_b2h;
    end
  end

  always_ff @(posedge clk) begin
    if (xdone_slot_free) xdone <= pick_b2h ? b2h_done : h2b_done;
  end

`ifndef SYNTHESIS
  /* verilator lint_off UNUSEDSIGNAL */  // read by testbenches to find quiet points
  logic unit_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unit_idle = (rd_idle == '1) && h2b_idle && b2h_idle && wr_idle && buf_idle;

  a_xdone_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xdone_valid && !xdone_ready |=> xdone_valid && $stable(
      xdone
  ));
  a_sqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid && !sqe_ready |=> sqe_valid && $stable(
      sqe_beat
  ));
  a_drd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      drd_beat_valid && !drd_beat_ready |=> drd_beat_valid && $stable(
      drd_beat
  ));
  a_hwr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_valid && !hwr_ready |=> hwr_valid && $stable(
      hwr_req
  ));
`endif

endmodule
