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

  // A clocked state machine rather than tasks, so that every simulator samples
  // the handshakes before the edge's updates.
  typedef enum int {
    Idle,
    WriteAddr,
    WriteResp,
    ReadAddr,
    ReadData
  } state_e;

  state_e state;
  tb_axil_op op;
  int unsigned aw_wait;
  int unsigned w_wait;
  int unsigned ar_wait;
  bit aw_done;
  bit w_done;

  function automatic void start(bit in_reset);
    if (op.write) begin
      req.aw.addr <= op.addr;
      req.aw.prot <= '0;
      req.aw.user <= op.fn;
      req.w_data <= op.data;
      req.w_strb <= op.strb;
      aw_wait = in_reset ? 0 : $urandom_range(0, knobs.axil_gap_max);
      w_wait = in_reset ? 0 : $urandom_range(0, knobs.axil_gap_max);
      aw_done = 0;
      w_done = 0;
      req.aw_valid <= aw_wait == 0;
      req.w_valid <= w_wait == 0;
      state = WriteAddr;
    end else begin
      req.ar.addr <= op.addr;
      req.ar.prot <= '0;
      req.ar.user <= op.fn;
      ar_wait = in_reset ? 0 : $urandom_range(0, knobs.axil_gap_max);
      req.ar_valid <= ar_wait == 0;
      state = ReadAddr;
    end
  endfunction

  function automatic void done();
    op.finished = 1;
    op = null;
    state = Idle;
  endfunction

  initial begin
    req = '0;
    state = Idle;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (op != null && !op.hold) begin
        op.aborted = 1;
        done();
        req <= '0;
      end
      // an access queued for the first cycle after reset is presented during reset
      if (state == Idle && axil_preload && axil_mb.try_get(op)) begin
        axil_preload = 0;
        op.hold = 1;
        start(1);
      end
    end else begin
      case (state)
        Idle: if (axil_mb.try_get(op)) start(0);
        WriteAddr: begin
          if (req.aw_valid && rsp.aw_ready) begin
            aw_done = 1;
            req.aw_valid <= 1'b0;
          end
          if (req.w_valid && rsp.w_ready) begin
            w_done = 1;
            op.t_w = now();
            op.t_a = now();
            if (op.arm_reset >= 0) arm_reset(op.arm_reset, now(), StopLagWrite);
            if (cover_points != null) begin
              if (op.addr == RegCc && op.strb == 4'hF) cover_points.cc_write(op.fn, op.data);
              cover_points.axil_access(op.fn, op.hold);
            end
            req.w_valid <= 1'b0;
          end
          if (!aw_done && !req.aw_valid) begin
            if (aw_wait <= 1) req.aw_valid <= 1'b1;
            if (aw_wait != 0) aw_wait--;
          end
          if (!w_done && !req.w_valid) begin
            if (w_wait <= 1) req.w_valid <= 1'b1;
            if (w_wait != 0) w_wait--;
          end
          if (aw_done && w_done) begin
            req.b_ready <= 1'b1;
            state = WriteResp;
          end
        end
        WriteResp: begin
          if (req.b_ready && rsp.b_valid) begin
            op.resp = rsp.b_resp;
            req.b_ready <= 1'b0;
            done();
          end
        end
        ReadAddr: begin
          if (req.ar_valid && rsp.ar_ready) begin
            op.t_a = now();
            if (cover_points != null) cover_points.axil_access(op.fn, op.hold);
            req.ar_valid <= 1'b0;
            req.r_ready <= 1'b1;
            state = ReadData;
          end else if (!req.ar_valid) begin
            if (ar_wait <= 1) req.ar_valid <= 1'b1;
            if (ar_wait != 0) ar_wait--;
          end
        end
        ReadData: begin
          if (req.r_ready && rsp.r_valid) begin
            op.data = rsp.r_data;
            op.resp = rsp.r_resp;
            req.r_ready <= 1'b0;
            done();
          end
        end
      endcase
    end
  end

endmodule
