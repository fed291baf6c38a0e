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

  tnv_qctx_pipe_checker #(
      .Cfg(tnv_pkg::TNV_CLIENT)
  ) u_check_pipe (
      .clk(u_tb.u_dut.u_top.u_qctx.clk),
      .rst_n(u_tb.u_dut.u_top.u_qctx.rst_n),
      .sweep_busy(u_tb.u_dut.u_top.u_qctx.sweep_busy),
      .sq_we(u_tb.u_dut.u_top.u_qctx.sq_we),
      .sq_waddr(u_tb.u_dut.u_top.u_qctx.sq_waddr),
      .sq_wdata(u_tb.u_dut.u_top.u_qctx.sq_wdata),
      .sq_rdata(u_tb.u_dut.u_top.u_qctx.sq_rdata),
      .cq_we(u_tb.u_dut.u_top.u_qctx.cq_we),
      .cq_waddr(u_tb.u_dut.u_top.u_qctx.cq_waddr),
      .cq_wdata(u_tb.u_dut.u_top.u_qctx.cq_wdata),
      .cq_rdata(u_tb.u_dut.u_top.u_qctx.cq_rdata),
      .s1_valid(u_tb.u_dut.u_top.u_qctx.s1_valid),
      .s1_op(u_tb.u_dut.u_top.u_qctx.s1_op),
      .s1_sq(u_tb.u_dut.u_top.u_qctx.s1_sq),
      .s2_valid(u_tb.u_dut.u_top.u_qctx.s2_valid),
      .s2_op(u_tb.u_dut.u_top.u_qctx.s2_op),
      .s2_sq_fwd(u_tb.u_dut.u_top.u_qctx.s2_sq_fwd),
      .s2_cq_fwd(u_tb.u_dut.u_top.u_qctx.s2_cq_fwd),
      .s2_cq_num(u_tb.u_dut.u_top.u_qctx.s2_cq_num),
      .s2_limit_cap(u_tb.u_dut.u_top.u_qctx.s2_limit_cap),
      .s2_cq_from_s3(u_tb.u_dut.u_top.u_qctx.s2_cq_from_s3),
      .s2_cq_from_last(u_tb.u_dut.u_top.u_qctx.s2_cq_from_last),
      .s3_valid(u_tb.u_dut.u_top.u_qctx.s3_valid),
      .s3_sq_write(u_tb.u_dut.u_top.u_qctx.s3_sq_write),
      .s3_cq_write(u_tb.u_dut.u_top.u_qctx.s3_cq_write),
      .s3_sq_num(u_tb.u_dut.u_top.u_qctx.s3_sq_num),
      .s3_cq_num(u_tb.u_dut.u_top.u_qctx.s3_cq_num),
      .s3_sq(u_tb.u_dut.u_top.u_qctx.s3_sq),
      .s3_cq(u_tb.u_dut.u_top.u_qctx.s3_cq),
      .lw_sq_valid(u_tb.u_dut.u_top.u_qctx.lw_sq_valid),
      .lw_sq_num(u_tb.u_dut.u_top.u_qctx.lw_sq_num),
      .lw_cq_valid(u_tb.u_dut.u_top.u_qctx.lw_cq_valid),
      .lw_cq_num(u_tb.u_dut.u_top.u_qctx.lw_cq_num)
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
      .cmd_cpl_valid(u_tb.u_dut.u_top.u_cpl.cmd_cpl_valid),
      .cmd_cpl_ready(u_tb.u_dut.u_top.u_cpl.cmd_cpl_ready),
      .cmd_cpl(u_tb.u_dut.u_top.u_cpl.cmd_cpl),
      .be_cpl_valid(u_tb.u_dut.u_top.u_cpl.be_cpl_valid),
      .be_cpl_ready(u_tb.u_dut.u_top.u_cpl.be_cpl_ready),
      .be_cpl(u_tb.u_dut.u_top.u_cpl.be_cpl),
      .qres_valid(u_tb.u_dut.u_top.u_cpl.qres_valid),
      .qres(u_tb.u_dut.u_top.u_cpl.qres),
      .hwr_valid(u_tb.u_dut.u_top.u_cpl.hwr_valid),
      .hwr_ready(u_tb.u_dut.u_top.u_cpl.hwr_ready),
      .hwr_req(u_tb.u_dut.u_top.u_cpl.hwr_req),
      .irq_wait(u_tb.u_dut.u_top.u_cpl.irq_hold_q && !u_tb.u_dut.u_top.u_cpl.raise_free),
      .lane_req_valid(u_tb.u_dut.u_top.u_cpl.lane_req_valid)
  );
endmodule
