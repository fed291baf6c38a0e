// Unit testbench of tnv_cmd with the tag pool checker beside its pool
module tb_cmd_checked;
  tb_cmd u_tb ();

  tnv_tags_checker #(
      .NumTags(tnv_pkg::TNV_CLIENT.num_tags)
  ) u_check (
      .clk(u_tb.dut.u_tags.clk),
      .rst_n(u_tb.dut.u_tags.rst_n),
      .alloc_ready(u_tb.dut.u_tags.alloc_ready),
      .alloc_tag(u_tb.dut.u_tags.alloc_tag),
      .alloc(u_tb.dut.u_tags.alloc),
      .free_valid(u_tb.dut.u_tags.free_valid),
      .free_tag(u_tb.dut.u_tags.free_tag),
      .drop_valid(u_tb.dut.u_tags.drop_valid),
      .drop_ready(u_tb.dut.u_tags.drop_ready),
      .drop_tag(u_tb.dut.u_tags.drop_tag),
      .untagged(u_tb.dut.u_tags.untagged),
      .tag_return(u_tb.dut.u_tags.tag_return)
  );
endmodule
