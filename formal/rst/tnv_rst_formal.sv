// Formal harness of the top level: once a CC write clears CC.EN, the host port
// starts no new read or write until CC.EN is set again. Requests that were
// already waiting for ready when enable fell may still be taken.
module tnv_rst_formal
  import tnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tnv_axil_req_t s_axil_req,
    input tnv_host_rsp_t m_axi_host_rsp,
    input tnv_buf_rsp_t m_axi_buf_rsp,
    input logic be_req_ready,
    input logic be_rsp_valid,
    input tnv_be_rsp_t be_rsp
);

  localparam logic [AxilAddrW-1:0] OffCc = 16'h0014;

  localparam tnv_cfg_t Cfg = '{
      num_fn: 1,
      num_q: 3,
      num_tags: 8,
      num_vec: 3,
      num_ns: 2,
      num_walks: 2,
      fn_walks: 2,
      chase_walks: 4,
      num_rid: 8,
      rob_beats: 64,
      fetch_max: 8,
      fetch_reads: 2,
      max_segs: 4,
      max_burst: 8,
      mdts_bytes: 8192,
      has_pi: 1'b0,
      has_fn: 1'b0
  };

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  tnv_axil_rsp_t s_axil_rsp;
  tnv_host_req_t m_axi_host_req;
  tnv_buf_req_t m_axi_buf_req;
  logic be_req_valid;
  tnv_be_req_t be_req;
  logic be_rsp_ready;

  tnv_top #(
      .Cfg(Cfg)
  ) dut (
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

  // CC.EN as the host last wrote it, taken at the write response. The slave
  // decodes dword addresses, takes AW and W together, and a write without
  // strobe 0 keeps EN.
  logic aw_cc_q;
  logic w_en_q;
  logic en_model;
  logic en_cleared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_cc_q <= 1'b0;
      w_en_q <= 1'b0;
      en_model <= 1'b0;
      en_cleared <= 1'b0;
    end else begin
      if (s_axil_req.aw_valid && s_axil_rsp.aw_ready) begin
        aw_cc_q <= ({s_axil_req.aw.addr[AxilAddrW-1:2], 2'b00} == OffCc)
                   && (s_axil_req.aw.user == '0);
        w_en_q <= s_axil_req.w_strb[0] ? s_axil_req.w_data[0] : en_model;
      end
      if (s_axil_rsp.b_valid && s_axil_req.b_ready && s_axil_rsp.b_resp == AxiRespOkay &&
          aw_cc_q) begin
        en_model <= w_en_q;
        en_cleared <= !w_en_q;
      end
    end
  end

  // Host requests already waiting when enable fell
  logic ar_waiting;
  logic aw_waiting;
  logic fall;

  assign fall = s_axil_rsp.b_valid && s_axil_req.b_ready && s_axil_rsp.b_resp == AxiRespOkay &&
      aw_cc_q && !w_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
    end else begin
      if (fall) begin
        ar_waiting <= m_axi_host_req.ar_valid && !m_axi_host_rsp.ar_ready;
        aw_waiting <= m_axi_host_req.aw_valid && !m_axi_host_rsp.aw_ready;
      end else begin
        if (m_axi_host_rsp.ar_ready) ar_waiting <= 1'b0;
        if (m_axi_host_rsp.aw_ready) aw_waiting <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && en_cleared) begin
      a_no_read_after_disable : assert (!m_axi_host_req.ar_valid || ar_waiting);
      a_no_write_after_disable : assert (!m_axi_host_req.aw_valid || aw_waiting);
    end
  end

endmodule
