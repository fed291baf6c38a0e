// Output register towards the back end, two entries deep like tnv_skid, with
// the tag, function and kind of each entry kept beside it. A COMMAND or ADMIN
// whose function stops or whose tag is killed before it is shown is dropped
// from the head instead of going out. Once shown, an entry goes out whatever
// happens to its function, because a valid is never taken back.
module tnv_be_out
  import tnv_pkg::*;
#(
    parameter type data_t = logic [7:0],
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input data_t in_data,
    input logic [TagW-1:0] in_tag,
    input logic [FnW-1:0] in_fn,
    input logic in_command,
    input logic in_linked,
    input logic in_xfer,
    input logic in_killed,
    output logic out_valid,
    input logic out_ready,
    output data_t out_data,
    output logic [TagW-1:0] out_tag,
    output logic [FnW-1:0] out_fn,
    output logic out_stopped,
    output logic out_busy,
    input logic [Cfg.num_fn-1:0] fn_stop,
    output logic drop_valid,
    input logic drop_ready,
    output logic drop_killed,
    input logic kill_valid,
    input logic [TagW-1:0] kill_tag,
    output logic kill_queued,
    output logic kill_shown,
    output logic kill_shown_xfer
);

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic command;
    logic linked;
    logic xfer;
  } meta_t;

  data_t main_data;
  data_t spare_data;
  meta_t main_meta;
  meta_t spare_meta;
  meta_t in_meta;
  logic main_full;
  logic spare_full;
  logic main_killed;
  logic spare_killed;
  logic shown_q;
  logic stopped_q;
  logic [31:0] stop_all;
  logic main_stopped;
  logic head_drop;
  logic pop;
  logic push;
  logic kill_main;
  logic kill_spare;
  logic kill_in;
  logic push_killed;

  assign in_meta.tag = in_tag;
  assign in_meta.fn = in_fn;
  assign in_meta.command = in_command;
  assign in_meta.linked = in_linked;
  assign in_meta.xfer = in_xfer;

  // Head drop
  assign stop_all = 32'(fn_stop);
  assign main_stopped = stop_all[main_meta.fn];
  assign head_drop = main_full && main_meta.command && !shown_q && (main_stopped || main_killed);

  assign in_ready = !spare_full;
  assign push = in_valid && in_ready;
  assign out_valid = main_full && !head_drop;
  assign drop_valid = head_drop;
  assign drop_killed = main_killed || kill_main;
  assign pop = (out_valid && out_ready) || (head_drop && drop_ready);

  assign out_data = main_data;
  assign out_tag = main_meta.tag;
  assign out_fn = main_meta.fn;
  assign out_stopped = shown_q ? stopped_q : main_stopped;
  assign out_busy = main_full;

  // Kill probe. An entry on show this cycle may be taken now, so it counts
  // as sent. Halves of a fused pair are never dropped here.
  assign kill_main = kill_valid && main_full && main_meta.command && !main_meta.linked &&
      (main_meta.tag == kill_tag);
  assign kill_spare = kill_valid && spare_full && spare_meta.command && !spare_meta.linked &&
      (spare_meta.tag == kill_tag);
  assign kill_in = kill_valid && push && in_command && !in_linked && (in_tag == kill_tag);
  assign push_killed = kill_in || (push && in_command && !in_linked && in_killed);
  assign kill_shown = kill_main && out_valid;
  assign kill_shown_xfer = main_meta.xfer;
  assign kill_queued = (kill_main && !out_valid) || kill_spare || kill_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_full <= 1'b0;
      spare_full <= 1'b0;
      main_killed <= 1'b0;
      spare_killed <= 1'b0;
      shown_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      shown_q <= out_valid && !out_ready;
      stopped_q <= out_stopped;
      if (pop || !main_full) begin
        main_full <= spare_full || push;
        spare_full <= 1'b0;
        main_killed <= spare_full ? (spare_killed || kill_spare) : push_killed;
        spare_killed <= 1'b0;
      end else begin
        if (push) begin
          spare_full   <= 1'b1;
          spare_killed <= push_killed;
        end else if (kill_spare) begin
          spare_killed <= 1'b1;
        end
        if (kill_main && !out_valid) main_killed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !main_full) begin
      main_data <= spare_full ? spare_data : in_data;
      main_meta <= spare_full ? spare_meta : in_meta;
    end
    if (push && main_full && !pop) begin
      spare_data <= in_data;
      spare_meta <= in_meta;
    end
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_full && !main_full));
  a_shown_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) shown_q |-> !head_drop);
  a_one_exit :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && head_drop));
  a_kill_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({kill_main, kill_spare, kill_in}));
`endif

endmodule
