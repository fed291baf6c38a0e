// Port checker of tnv_cpl for simulation: the last steps of the cpl progress proofs
module tnv_cpl_checker
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic [Cfg.num_fn-1:0] fn_stop,
    input logic [Cfg.num_fn-1:0] cpl_fn_busy,
    input logic cmd_cpl_valid,
    input logic cmd_cpl_ready,
    input tnv_cpl_req_t cmd_cpl,
    input logic be_cpl_valid,
    input logic be_cpl_ready,
    input tnv_cpl_req_t be_cpl,
    input logic qres_valid,
    input tnv_qres_t qres,
    input logic hwr_valid,
    input logic hwr_ready,
    input tnv_hwr_req_t hwr_req,
    // Internal: the entry grant holds on an entry whose interrupt request the
    // request register cannot hand on, and the lane register holds a reserve
    // request
    input logic irq_wait,
    input logic lane_req_valid
);

  // One entry per slot of tnv_cpl, and the bound of the proof's entry step:
  // a grant and at most one held entry's write for each slot
  localparam int unsigned NumSlots = 8;
  localparam int unsigned Bound = 2 * NumSlots + 1;
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;

  // A function that stopped being live may have killed slots, which then
  // write no entry. It counts again once tnv_cpl holds nothing of it.
  logic [Cfg.num_fn-1:0] fn_live;
  logic [Cfg.num_fn-1:0] fn_tainted;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      fn_live[f] = fn_ctl[f].en && fn_ctl[f].rdy && !ctrl_reset[f] && !fn_stop[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_tainted <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (!fn_live[f]) fn_tainted[f] <= 1'b1;
        else if (!cpl_fn_busy[f]) fn_tainted[f] <= 1'b0;
      end
    end
  end

  // Entries promised by a POST result without error
  logic post_ok;
  logic entry_take;
  logic port_free;
  logic msg_take;
  logic [NumSlots-1:0] pend_valid;
  logic [HaddrW-1:0] pend_addr[NumSlots];
  logic [FnIdxW-1:0] pend_fn[NumSlots];
  logic [7:0] pend_wait[NumSlots];
  logic [7:0] pend_msgs[NumSlots];
  logic [NumSlots-1:0] pend_free;
  logic [$clog2(NumSlots)-1:0] free_idx;
  logic overflow;

  assign post_ok = qres_valid && qres.src == QsrcCpl && qres.op == QopPost &&
      qres.err == QerrNone && 32'(qres.fn) < Cfg.num_fn &&
      fn_live[FnIdxW'(qres.fn)] && !fn_tainted[FnIdxW'(qres.fn)];
  assign entry_take = hwr_valid && hwr_ready && !hwr_req.msi;
  assign msg_take = hwr_valid && hwr_ready && hwr_req.msi;
  assign port_free = !hwr_valid || hwr_ready;
  assign pend_free = ~pend_valid;

  always_comb begin
    free_idx = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (pend_free[s]) free_idx = $clog2(NumSlots)'(s);
    end
  end

  assign overflow = post_ok && pend_free == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= '0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        pend_addr[s] <= '0;
        pend_fn[s] <= '0;
        pend_wait[s] <= '0;
        pend_msgs[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (pend_valid[s]) begin
          if ((entry_take && hwr_req.addr == pend_addr[s]) || !fn_live[pend_fn[s]]) begin
            pend_valid[s] <= 1'b0;
          end else begin
            if (port_free && !irq_wait && pend_wait[s] != '1) begin
              pend_wait[s] <= pend_wait[s] + 1'b1;
            end
            if (msg_take && pend_msgs[s] != '1) pend_msgs[s] <= pend_msgs[s] + 1'b1;
          end
        end
      end
      if (post_ok && !overflow) begin
        pend_valid[free_idx] <= 1'b1;
        pend_addr[free_idx] <= qres.addr;
        pend_fn[free_idx] <= FnIdxW'(qres.fn);
        pend_wait[free_idx] <= '0;
        pend_msgs[free_idx] <= '0;
      end
    end
  end

  // Cycles count while the host port is free and the entry grant does not
  // wait for the interrupt request register. Each MSI-X message ahead of the
  // entry holds back at most one such cycle.
  for (genvar s = 0; s < NumSlots; s++) begin : g_pend
    a_entry_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        pend_valid[s] |-> 32'(pend_wait[s]) <= Bound + 32'(pend_msgs[s]));
  end

  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // A message read waits for the message register, so two messages are taken
  // in a row only when the port held the first one the cycle before
  a_msg_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_take && $past(msg_take) |-> $past(hwr_valid && !hwr_ready, 2));

  // With one function, no other input is taken into a slot while the lane
  // register waits unless it could have been taken itself, and the input
  // arbiter passes it over at most twice. Several functions share the
  // reserve slot limit, which the proof does not cover.
  if (Cfg.num_fn == 1) begin : g_lane
    logic slot_take;
    logic [1:0] lane_passed;

    assign slot_take = (cmd_cpl_valid && cmd_cpl_ready && !cmd_cpl.reserve) ||
        (be_cpl_valid && be_cpl_ready && !be_cpl.reserve);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) lane_passed <= '0;
      else if (!lane_req_valid) lane_passed <= '0;
      else if (slot_take && lane_passed != '1) lane_passed <= lane_passed + 1'b1;
    end

    a_lane_turns :
    assert property (@(posedge clk) disable iff (!rst_n) lane_req_valid |-> lane_passed <= 2'd2);
  end

endmodule
