// Queue and vector ranges of every function for the admin executor, kept in
// flops two cycles behind the function map. The map changes only at an
// FN_CONFIG, so we take it as it is into a first register, derive the ranges
// from that register into a second, and raise busy for a cycle after the map
// moves, while the second register has yet to catch up.
module tnv_cmd_admin_range
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // tag quota and reserved bits belong elsewhere
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    /* verilator lint_on UNUSEDSIGNAL */
    output tnv_cmd_range_t range[Cfg.num_fn],
    output logic busy
);

  typedef struct packed {
    logic valid;
    logic [QidW-1:0] io_q_base;
    logic [QidW-1:0] io_q_count;
    logic [VecW-1:0] vec_base;
    logic [VecW-1:0] vec_count;
  } map_entry_t;

  function automatic tnv_cmd_range_t range_of(input map_entry_t entry);
    tnv_cmd_range_t result;
    result.io_base   = QidW'(Cfg.num_fn) + entry.io_q_base - 1'b1;
    result.io_count  = entry.valid ? entry.io_q_count : '0;
    result.vec_base  = entry.vec_base;
    result.vec_count = entry.valid ? entry.vec_count : '0;
    return result;
  endfunction

  map_entry_t map_in[Cfg.num_fn];
  map_entry_t map_q[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] map_moved;
  logic busy_q;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      map_in[f] = '{
          valid: fn_map[f].valid,
          io_q_base: fn_map[f].io_q_base,
          io_q_count: fn_map[f].io_q_count,
          vec_base: fn_map[f].vec_base,
          vec_count: fn_map[f].vec_count
      };
      map_moved[f] = map_in[f] != map_q[f];
    end
  end

  // Busy comes out of reset high, and stays high until both registers hold
  // the map
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        map_q[f] <= '0;
        range[f] <= '0;
      end
      busy_q <= 1'b1;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        map_q[f] <= map_in[f];
        range[f] <= range_of(map_q[f]);
      end
      busy_q <= map_moved != '0;
    end
  end

  assign busy = busy_q;

`ifndef SYNTHESIS
  // One bit a function, checked by a single assertion
  logic [Cfg.num_fn-1:0] range_bad;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) range_bad[f] = range[f] != range_of(map_q[f]);
  end

  a_range_current :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> range_bad == '0);
`endif

endmodule
