// Top-level testbench of the client build with the queue context checker beside tnv_qctx
module tb_top_checked;
  tb_top u_tb ();

  tnv_qctx_checker #(
      .Cfg(tnv_pkg::TNV_CLIENT),
      .NumSrc(5)
  ) u_check (
      .clk(u_tb.u_dut.u_top.u_qctx.clk),
      .rst_n(u_tb.u_dut.u_top.u_qctx.rst_n),
      .qop_valid(u_tb.u_dut.u_top.u_qctx.qop_valid),
      .qop_ready(u_tb.u_dut.u_top.u_qctx.qop_ready),
      .qop(u_tb.u_dut.u_top.u_qctx.qop),
      .qres_valid(u_tb.u_dut.u_top.u_qctx.qres_valid),
      .qres(u_tb.u_dut.u_top.u_qctx.qres)
  );
endmodule
