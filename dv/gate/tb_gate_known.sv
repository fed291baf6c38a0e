// Control outputs of the synthesized top are known from the end of reset on
module tb_gate_known
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_axil_rsp_t s_axil_rsp,
    input tnv_host_req_t m_axi_host_req,
    input tnv_buf_req_t m_axi_buf_req,
    input logic be_req_valid,
    input logic be_rsp_ready
);

  localparam int unsigned ReportLimit = 10;

  int unsigned checks;
  int unsigned unknown;

  // Every valid, ready and response output of every port
  logic [20:0] control;
  assign control = {
    s_axil_rsp.aw_ready,
    s_axil_rsp.w_ready,
    s_axil_rsp.b_valid,
    s_axil_rsp.b_resp,
    s_axil_rsp.ar_ready,
    s_axil_rsp.r_valid,
    s_axil_rsp.r_resp,
    m_axi_host_req.aw_valid,
    m_axi_host_req.w_valid,
    m_axi_host_req.b_ready,
    m_axi_host_req.ar_valid,
    m_axi_host_req.r_ready,
    m_axi_buf_req.aw_valid,
    m_axi_buf_req.w_valid,
    m_axi_buf_req.b_ready,
    m_axi_buf_req.ar_valid,
    m_axi_buf_req.r_ready,
    be_req_valid,
    be_rsp_ready
  };

  // Checked on every cycle once reset has been released
  bit released;
  always @(posedge clk) begin
    if (rst_n) released <= 1'b1;
    if (released) begin
      checks++;
      if ($isunknown(control)) begin
        unknown++;
        if (unknown <= ReportLimit) $error("tb_gate_known: unknown control output %b at %0t", control, $time);
      end
    end
  end

  final begin
    if (checks == 0) $error("tb_gate_known: no cycle out of reset was checked");
    $display("tb_gate_known: %0d cycles checked, %0d with an unknown control output", checks, unknown);
  end

endmodule

bind tb_top tb_gate_known u_gate_known (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_rsp(s_axil_rsp),
    .m_axi_host_req(m_axi_host_req),
    .m_axi_buf_req(m_axi_buf_req),
    .be_req_valid(be_req_valid),
    .be_rsp_ready(be_rsp_ready)
);
