// Function manager of the enterprise build. We keep one FN_CONFIG entry per
// function (its I/O queue range, vector range, tag quota and valid bit) and
// drive the table to every unit as flops, with a table of the owner of each
// global MSI-X vector beside it. A message is taken into a register first and
// written the cycle after, so both tables change in the same cycle. An
// FN_CONFIG for a function whose CSTS.RDY is 1 is a protocol fault and is
// dropped.
module tnv_fn
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_ENTERPRISE
) (
    input logic clk,
    input logic rst_n,
    input logic fn_cfg_valid,
    input logic [FnW-1:0] fn_cfg_fn,
    input tnv_be_fn_t fn_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only CSTS.RDY is read
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    output tnv_be_fn_t fn_map[Cfg.num_fn],
    output tnv_vec_owner_t vec_owner[Cfg.num_vec],
    output logic cfg_fault
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned NumVec = Cfg.num_vec;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned VecEndW = VecW + 1;

  logic cfg_fn_ok;
  logic cfg_fn_rdy;
  logic cfg_take;
  logic cfg_fault_q;

  // Message register
  logic upd_valid;
  logic [FnIdxW-1:0] upd_fn;
  tnv_be_fn_t upd_cfg;
  logic [VecEndW-1:0] upd_vec_end;

  assign cfg_fn_ok = (32'(fn_cfg_fn) < NumFn);

  always_comb begin
    cfg_fn_rdy = 1'b0;
    for (int unsigned f = 0; f < NumFn; f++) begin
      if (fn_cfg_fn == FnW'(f)) cfg_fn_rdy = fn_ctl[f].rdy;
    end
  end

  assign cfg_take = fn_cfg_valid && cfg_fn_ok && !cfg_fn_rdy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
      upd_fn <= '0;
      upd_cfg <= '0;
      upd_vec_end <= '0;
      cfg_fault_q <= 1'b0;
    end else begin
      upd_valid   <= cfg_take;
      cfg_fault_q <= fn_cfg_valid && cfg_fn_ok && cfg_fn_rdy;
      if (cfg_take) begin
        upd_fn <= FnIdxW'(fn_cfg_fn);
        upd_cfg <= fn_cfg;
        upd_cfg.rsvd <= '0;
        upd_vec_end <= VecEndW'(fn_cfg.vec_base) + VecEndW'(fn_cfg.vec_count);
      end
    end
  end

  assign cfg_fault = cfg_fault_q;

  // Function table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NumFn; f++) fn_map[f] <= fn_reset_entry(Cfg, f);
    end else if (upd_valid) begin
      fn_map[upd_fn] <= upd_cfg;
    end
  end

  // Vector owners. A vector in the new range goes to the function, and one
  // that the function held outside it is released.
  for (genvar v = 0; v < NumVec; v++) begin : g_owner
    logic in_range;

    assign in_range = upd_cfg.valid && (VecEndW'(upd_cfg.vec_base) <= VecEndW'(v))
                      && (VecEndW'(v) < upd_vec_end);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vec_owner[v] <= vec_reset_owner(Cfg, v);
      end else if (upd_valid) begin
        if (in_range) begin
          vec_owner[v].valid <= 1'b1;
          vec_owner[v].first <= (VecEndW'(upd_cfg.vec_base) == VecEndW'(v));
          vec_owner[v].fn <= FnW'(upd_fn);
        end else if (vec_owner[v].fn == FnW'(upd_fn)) begin
          vec_owner[v].valid <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < NumVec; v++) begin : g_owner_check
    tnv_be_fn_t owner_entry;
    logic owner_holds;

    assign owner_entry = fn_map[FnIdxW'(vec_owner[v].fn)];
    assign owner_holds = fn_vec_owned(owner_entry, 16'(v) - 16'(owner_entry.vec_base));

    a_owner_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) vec_owner[v].valid |-> owner_holds);
  end

  for (genvar f = 0; f < NumFn; f++) begin : g_fn_check
    tnv_be_fn_t entry;
    logic rdy;

    assign entry = fn_map[f];
    assign rdy   = fn_ctl[f].rdy;

    a_ready_map_stable :
    assert property (@(posedge clk) disable iff (!rst_n) rdy && $past(rdy) |-> $stable(entry));
  end

  a_fault_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_fault |-> !upd_valid);
`endif

endmodule
