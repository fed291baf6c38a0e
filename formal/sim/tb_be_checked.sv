// Unit testbench of tnv_be with the back-end tag checker beside the unit
module tb_be_checked;
  tb_be u_tb ();

  tnv_be_checker #(
      .NumTags(tnv_pkg::TNV_CLIENT.num_tags),
      .NumFn  (tnv_pkg::TNV_CLIENT.num_fn)
  ) u_check (
      .clk(u_tb.dut.clk),
      .rst_n(u_tb.dut.rst_n),
      .be_req_valid(u_tb.dut.be_req_valid),
      .be_req_ready(u_tb.dut.be_req_ready),
      .be_req(u_tb.dut.be_req),
      .be_cmd_valid(u_tb.dut.be_cmd_valid),
      .be_cmd_ready(u_tb.dut.be_cmd_ready),
      .be_cmd(u_tb.dut.be_cmd),
      .xdone_valid(u_tb.dut.xdone_valid),
      .xdone_ready(u_tb.dut.xdone_ready),
      .xdone(u_tb.dut.xdone),
      .grant_valid(u_tb.dut.grant_valid),
      .grant_ready(u_tb.dut.grant_ready),
      .grant(u_tb.dut.grant),
      .cpl_valid(u_tb.dut.cpl_valid),
      .cpl_ready(u_tb.dut.cpl_ready),
      .cpl_req(u_tb.dut.cpl_req),
      .fn_stop(u_tb.dut.fn_stop),
      .kill_tag_rsp_valid(u_tb.dut.kill_tag_rsp_valid),
      .kill_tag_rsp(u_tb.dut.kill_tag_rsp)
  );
endmodule
