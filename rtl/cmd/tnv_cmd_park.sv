// Delete I/O SQ commands that found commands in flight, and the SQs being
// deleted. A parked Delete is ready again at the SQ's last POST, or at once
// when its function is reset.
module tnv_cmd_park
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned Depth = 8,
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only POST and CLEAR results are watched
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parking and picking
    input logic enter,
    input logic [QidW-1:0] enter_sq,
    input tnv_cmd_admin_t enter_cmd,
    input logic enter_ready,
    output logic free,
    output logic any_ready,
    output logic [IdxW-1:0] pick,
    output tnv_cmd_admin_t pick_cmd,
    input logic take,
    input logic leave,
    input logic [IdxW-1:0] leave_slot,
    output logic [Depth-1:0] reset_seen,
    output logic [Cfg.num_fn-1:0] fn_busy,

    // SQs being deleted
    input logic mark,
    input logic unmark,
    input logic [QidW-1:0] mark_sq,
    output logic [Cfg.num_q-1:0] sq_deleting
);

  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);

  logic [Depth-1:0] park_valid;
  logic [Depth-1:0] park_ready;
  logic [QidW-1:0] park_sq[Depth];
  tnv_cmd_admin_t park_cmd[Depth];
  logic [IdxW-1:0] slot;

  always_comb begin
    any_ready = 1'b0;
    pick = '0;
    free = 1'b0;
    slot = '0;
    for (int j = Depth - 1; j >= 0; j--) begin
      if (park_valid[j] && park_ready[j]) begin
        any_ready = 1'b1;
        pick = IdxW'(j);
      end
      if (!park_valid[j]) begin
        free = 1'b1;
        slot = IdxW'(j);
      end
    end
  end

  assign pick_cmd = park_cmd[pick];

  // Function of each parked Delete
  logic [Depth-1:0] fn_reset;

  always_comb begin
    fn_busy = '0;
    for (int unsigned j = 0; j < Depth; j++) begin
      fn_reset[j] = (32'(park_cmd[j].fn) < Cfg.num_fn) ? ctrl_reset[FnIdxW'(park_cmd[j].fn)]
          : 1'b0;
      if (park_valid[j] && 32'(park_cmd[j].fn) < Cfg.num_fn) begin
        fn_busy[FnIdxW'(park_cmd[j].fn)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid <= '0;
      park_ready <= '0;
      reset_seen <= '0;
      for (int unsigned j = 0; j < Depth; j++) begin
        park_sq[j]  <= '0;
        park_cmd[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < Depth; j++) begin
        if (park_valid[j] && qres_valid && qres.op == QopPost && qres.sq == park_sq[j]
            && qres.count == '0) begin
          park_ready[j] <= 1'b1;
        end
        if (park_valid[j] && fn_reset[j]) begin
          park_ready[j] <= 1'b1;
          reset_seen[j] <= 1'b1;
        end
      end
      if (take) park_ready[pick] <= 1'b0;
      if (enter) begin
        park_valid[slot] <= 1'b1;
        park_ready[slot] <= enter_ready;
        reset_seen[slot] <= 1'b0;
        park_sq[slot] <= enter_sq;
        park_cmd[slot] <= enter_cmd;
      end
      if (leave) park_valid[leave_slot] <= 1'b0;
    end
  end

  // SQs being deleted, from the Delete's checks until its completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_deleting <= '0;
    end else begin
      if (mark && 32'(mark_sq) < Cfg.num_q) sq_deleting[QIdxW'(mark_sq)] <= 1'b1;
      if (unmark && 32'(mark_sq) < Cfg.num_q) sq_deleting[QIdxW'(mark_sq)] <= 1'b0;
      if (qres_valid && qres.op == QopClear && 32'(qres.sq) < Cfg.num_q) begin
        sq_deleting[QIdxW'(qres.sq)] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> free);
  a_mark_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark && unmark));
`endif

endmodule
