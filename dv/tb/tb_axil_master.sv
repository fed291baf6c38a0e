// Register accesses on s_axil, one at a time, served from the driver's mailbox
module tb_axil_master
  import tnv_pkg::*;
  import tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output tnv_axil_req_t req,
    input tnv_axil_rsp_t rsp
);

  task automatic run_write(tb_axil_op op);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned aw_wait = $urandom_range(0, knobs.axil_gap_max);
    int unsigned w_wait = $urandom_range(0, knobs.axil_gap_max);
    req.aw.addr <= op.addr;
    req.aw.prot <= '0;
    req.aw.user <= op.fn;
    req.w_data <= op.data;
    req.w_strb <= op.strb;
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_wait == 0) req.aw_valid <= 1'b1;
      if (!w_done && w_wait == 0) req.w_valid <= 1'b1;
      @(posedge clk);
      if (aw_wait != 0) aw_wait--;
      if (w_wait != 0) w_wait--;
      if (req.aw_valid && rsp.aw_ready) begin
        aw_done = 1;
        req.aw_valid <= 1'b0;
      end
      if (req.w_valid && rsp.w_ready) begin
        w_done = 1;
        op.t_w = now();
        req.w_valid <= 1'b0;
      end
      if (!rst_n) begin
        op.aborted = 1;
        return;
      end
    end
    req.b_ready <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        op.aborted = 1;
        return;
      end
    end while (!(req.b_ready && rsp.b_valid));
    op.resp = rsp.b_resp;
    req.b_ready <= 1'b0;
  endtask

  task automatic run_read(tb_axil_op op);
    req.ar.addr <= op.addr;
    req.ar.prot <= '0;
    req.ar.user <= op.fn;
    repeat ($urandom_range(0, knobs.axil_gap_max)) @(posedge clk);
    req.ar_valid <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        op.aborted = 1;
        return;
      end
    end while (!(req.ar_valid && rsp.ar_ready));
    req.ar_valid <= 1'b0;
    req.r_ready <= 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        op.aborted = 1;
        return;
      end
    end while (!(req.r_ready && rsp.r_valid));
    op.data = rsp.r_data;
    op.resp = rsp.r_resp;
    req.r_ready <= 1'b0;
  endtask

  initial begin
    tb_axil_op op;
    req = '0;
    forever begin
      axil_mb.get(op);
      if (op.write) run_write(op);
      else run_read(op);
      if (op.aborted) req <= '0;
      op.finished = 1;
    end
  end

endmodule
