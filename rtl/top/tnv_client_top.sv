// Client build of the block
module tnv_client_top
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_axil_req_t s_axil_req,
    output tnv_axil_rsp_t s_axil_rsp,
    output tnv_host_req_t m_axi_host_req,
    input tnv_host_rsp_t m_axi_host_rsp,
    output tnv_buf_req_t m_axi_buf_req,
    input tnv_buf_rsp_t m_axi_buf_rsp,
    output logic be_req_valid,
    input logic be_req_ready,
    output tnv_be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input tnv_be_rsp_t be_rsp
);

  tnv_top #(
      .Cfg(TNV_CLIENT)
  ) u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_host_req(m_axi_host_req),
      .m_axi_host_rsp(m_axi_host_rsp),
      .m_axi_buf_req(m_axi_buf_req),
      .m_axi_buf_rsp(m_axi_buf_rsp),
      .be_req_valid(be_req_valid),
      .be_req_ready(be_req_ready),
      .be_req(be_req),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp)
  );

endmodule
