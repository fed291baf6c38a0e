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
  assign m_axi_host_req = '0;
  assign m_axi_buf_req = '0;
  assign fetch_ready = 1'b0;
  assign fetch_done = 1'b0;
  assign sqe_valid = 1'b0;
  assign sqe_beat = '0;
  assign drd_req_ready = 1'b0;
  assign drd_beat_valid = 1'b0;
  assign drd_beat = '0;
  assign h2b_seg_ready = 1'b0;
  assign b2h_seg_ready = 1'b0;
  assign hwr_ready = 1'b0;
  assign hwr_rsp_valid = 1'b0;
  assign hwr_rsp = '0;
  assign xdone_valid = 1'b0;
  assign xdone = '0;
endmodule
