// Top-level testbench of the client build with the queue context and completion checkers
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

  tnv_cpl_checker #(
      .Cfg(tnv_pkg::TNV_CLIENT)
  ) u_check_cpl (
      .clk(u_tb.u_dut.u_top.u_cpl.clk),
      .rst_n(u_tb.u_dut.u_top.u_cpl.rst_n),
      .fn_ctl(u_tb.u_dut.u_top.u_cpl.fn_ctl),
      .ctrl_reset(u_tb.u_dut.u_top.u_cpl.ctrl_reset),
      .fn_stop(u_tb.u_dut.u_top.u_cpl.fn_stop),
      .cpl_fn_busy(u_tb.u_dut.u_top.u_cpl.cpl_fn_busy),
      .qres_valid(u_tb.u_dut.u_top.u_cpl.qres_valid),
      .qres(u_tb.u_dut.u_top.u_cpl.qres),
      .hwr_valid(u_tb.u_dut.u_top.u_cpl.hwr_valid),
      .hwr_ready(u_tb.u_dut.u_top.u_cpl.hwr_ready),
      .hwr_req(u_tb.u_dut.u_top.u_cpl.hwr_req),
      .raise_ready(u_tb.u_dut.u_top.u_cpl.raise_ready)
  );
endmodule
