module tnv_dma
  import tnv_pkg::*;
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

  host_req_t rd_host_req;
  logic [NumSrc-1:0] rd_req_valid;
  logic [NumSrc-1:0] rd_req_ready;
  tnv_hrd_req_t rd_req[NumSrc];
  logic rd_beat_valid;
  logic [SrcW-1:0] rd_beat_src;
  logic [NumSrc-1:0] rd_beat_ready;
  tnv_hrd_beat_t rd_beat;
  logic [NumSrc-1:0] rd_idle;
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
      .idle(rd_idle)
  );

  // Drain to consumers
  assign sqe_valid = rd_beat_valid && (rd_beat_src == SrcW'(SrcFetch));
  assign sqe_beat = rd_beat;
  assign rd_beat_ready[SrcFetch] = sqe_ready;
  assign fetch_done = sqe_valid && sqe_ready && rd_beat.last;
  assign drd_beat_valid = rd_beat_valid && (rd_beat_src == SrcW'(SrcDesc));
  assign drd_beat = rd_beat;
  assign rd_beat_ready[SrcDesc] = drd_beat_ready;

  assign rd_req_valid[SrcH2b] = 1'b0;
  assign rd_req[SrcH2b] = '0;
  assign rd_req_valid[SrcCmp] = 1'b0;
  assign rd_req[SrcCmp] = '0;
  assign rd_beat_ready[SrcH2b] = 1'b1;
  assign rd_beat_ready[SrcCmp] = 1'b1;
  always_comb begin
    m_axi_host_req = rd_host_req;
  end
  assign m_axi_buf_req = '0;
  assign h2b_seg_ready = 1'b0;
  assign b2h_seg_ready = 1'b0;
  assign hwr_ready = 1'b0;
  assign hwr_rsp_valid = 1'b0;
  assign hwr_rsp = '0;
  assign xdone_valid = 1'b0;
  assign xdone = '0;
endmodule
