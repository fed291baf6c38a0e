// Protection information unit, on the buffer side of a mover. Towards the
// buffer it splits extended host blocks into the data and metadata regions,
// checks the PI or makes it under PRACT, and towards the host it does the
// reverse. The block CRC runs at one beat a cycle, and a parked transfer
// leaves its running state on the state port for a later restore.
module tnv_pi
  import tnv_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_ENTERPRISE,
    parameter type cmd_t = tnv_pi_cmd_t,
    parameter type beat_t = tnv_pi_beat_t,
    parameter type done_t = tnv_pi_done_t,
    parameter type state_t = tnv_pi_state_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   start_valid,
    output logic   start_ready,
    input  cmd_t   start,
    input  logic   in_valid,
    output logic   in_ready,
    input  beat_t  in_beat,
    input  logic   in_md_valid,
    output logic   in_md_ready,
    input  beat_t  in_md_beat,
    output logic   out_valid,
    input  logic   out_ready,
    output beat_t  out_beat,
    output logic   out_md_valid,
    input  logic   out_md_ready,
    output beat_t  out_md_beat,
    output logic   done_valid,
    input  logic   done_ready,
    output done_t  done,
    output logic   fail_valid,
    output done_t  fail,
    input  logic   park,
    output logic   quiet,
    output state_t state,
    input  logic   restore_valid,
    output logic   restore_ready,
    input  state_t restore
);

  if (!Cfg.has_pi) begin : g_no_pi
    $error("tnv_pi is built only where the configuration has protection information");
  end

  // Transfer in the front end
  localparam int unsigned ReloadSplit = 0;
  localparam int unsigned ReloadCheck = 1;
  localparam int unsigned ReloadPack = 2;
  localparam int unsigned ReloadMerge = 3;
  localparam int unsigned ReloadCtl = 4;
  localparam int unsigned Reloads = 5;
  localparam int unsigned Clears = 3;

  logic active;
  cmd_t cmd;
  logic take_start;
  logic take_restore;
  logic take_drop;
  (* keep *) logic [Reloads-1:0] reload_q;
  (* keep *) logic [Clears-1:0] clear_q;
  logic front_finish;
  tnv_pi_split_state_t load_split;
  tnv_pi_check_state_t load_check;
  tnv_pi_pack_state_t load_pack;
  tnv_pi_merge_state_t load_merge;

  // The next transfer starts in the cycle that takes the last input beat. A
  // start or restore while parked drops the parked transfer's state.
  assign start_ready = (!active || front_finish || (park && quiet)) && !reload_q[ReloadCtl];
  assign restore_ready = quiet && (!active || park) && !start_valid;
  assign take_start = start_valid && start_ready;
  assign take_restore = restore_valid && restore_ready;
  assign take_drop = take_start && active && !front_finish;

  // Restored state is loaded in the cycle after the handshake, from the word
  // the mover still holds, and a dropped transfer's checks and back end are
  // cleared then too. The load selects come straight from flops, one copy
  // for each part, to keep the handshake logic off the wide load nets.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_q <= '0;
      clear_q  <= '0;
    end else begin
      reload_q <= {Reloads{take_restore}};
      clear_q  <= {Clears{take_restore || take_drop}};
    end
  end

  assign load_split = restore.split;
  assign load_check = reload_q[ReloadCheck] ? restore.check : '0;
  assign load_pack = reload_q[ReloadPack] ? restore.pack : '0;
  assign load_merge = reload_q[ReloadMerge] ? restore.merge : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (take_start) begin
      active <= 1'b1;
    end else if (take_restore) begin
      active <= restore.active;
    end else if (front_finish) begin
      active <= 1'b0;
    end
  end

  // Split
  logic split_valid;
  logic split_ready;
  tnv_pi_item_t split_item;
  logic split_empty;
  tnv_pi_split_state_t split_state;

  tnv_pi_split #(
      .cmd_t (cmd_t),
      .beat_t(beat_t)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .start(take_start),
      .start_cmd(start),
      .active(active),
      .hold(park || reload_q[ReloadCtl]),
      .cmd(cmd),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_beat(in_beat),
      .md_valid(in_md_valid),
      .md_ready(in_md_ready),
      .md_beat(in_md_beat),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_item(split_item),
      .finish(front_finish),
      .load(reload_q[ReloadSplit]),
      .load_cmd(restore.cmd),
      .load_state(load_split),
      .state(split_state),
      .empty(split_empty)
  );

  // Checks
  logic check_valid;
  logic check_ready;
  tnv_pi_item_t check_item;
  logic check_empty;
  tnv_pi_check_state_t check_state;
  logic done_room;
  logic done_push;
  done_t done_in;

  tnv_pi_check #(
      .done_t(done_t)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(split_valid),
      .in_ready(split_ready),
      .in_item(split_item),
      .out_valid(check_valid),
      .out_ready(check_ready),
      .out_item(check_item),
      .done_room(done_room),
      .done_push(done_push),
      .done(done_in),
      .fail_valid(fail_valid),
      .fail(fail),
      .load(clear_q[0]),
      .load_state(load_check),
      .state(check_state),
      .empty(check_empty)
  );

  // Back end, routed by the host layout of a buffer-to-host transfer
  /* verilator lint_off UNUSEDSIGNAL */  // the back end needs only the layout
  tnv_pi_mode_t back_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic back_merge;
  logic [1:0] back_words;

  assign back_mode  = pi_mode(check_item.cmd);
  assign back_merge = !check_item.cmd.to_buffer && back_mode.extended;
  assign back_words = check_item.cmd.to_buffer ? back_mode.buf_words : back_mode.host_words;

  logic data_valid;
  logic data_ready;
  beat_t data_beat;
  logic md_valid;
  logic md_ready;
  beat_t md_beat;
  logic pack_ready;
  logic merge_valid;
  logic merge_ready;
  beat_t merge_beat;
  logic merge_busy;
  tnv_pi_pack_state_t pack_state;
  tnv_pi_merge_state_t merge_state;

  tnv_pi_pack #(
      .beat_t(beat_t)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_valid && !back_merge && !merge_busy && data_ready),
      .in_ready(pack_ready),
      .in_item(check_item),
      .words(back_words),
      .out_valid(md_valid),
      .out_ready(md_ready),
      .out_beat(md_beat),
      .load(clear_q[1]),
      .load_state(load_pack),
      .state(pack_state)
  );

  tnv_pi_merge #(
      .beat_t(beat_t)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_valid && back_merge),
      .in_ready(merge_ready),
      .in_item(check_item),
      .words(back_words),
      .out_valid(merge_valid),
      .out_ready(data_ready),
      .out_beat(merge_beat),
      .busy(merge_busy),
      .load(clear_q[2]),
      .load_state(load_merge),
      .state(merge_state)
  );

  always_comb begin
    if (merge_busy || (check_valid && back_merge)) begin
      data_valid  = merge_valid;
      data_beat   = merge_beat;
      check_ready = back_merge && merge_ready;
    end else begin
      data_valid  = check_valid && pack_ready;
      data_beat   = '{data: check_item.data, strb: check_item.strb, last: check_item.last};
      check_ready = data_ready && pack_ready;
    end
  end

  // Outputs
  logic data_room;
  logic md_room;

  tnv_skid #(
      .data_t(beat_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_valid),
      .in_ready(data_room),
      .in_data(data_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_beat)
  );

  assign data_ready = data_room;

  tnv_skid #(
      .data_t(beat_t)
  ) u_out_md (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(md_valid),
      .in_ready(md_room),
      .in_data(md_beat),
      .out_valid(out_md_valid),
      .out_ready(out_md_ready),
      .out_data(out_md_beat)
  );

  assign md_ready = md_room;

  tnv_skid #(
      .data_t(done_t)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_room),
      .in_data(done_in),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data(done)
  );

  // Park
  assign quiet = split_empty && check_empty && !merge_busy && !out_valid && !out_md_valid &&
      !reload_q[ReloadCtl];
  assign state = '{
          active: active,
          cmd: cmd,
          split: split_state,
          check: check_state,
          pack: pack_state,
          merge: merge_state
      };

`ifndef SYNTHESIS
  // A parking mover may take back a beat it offered
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready && !park |=> park || (in_valid && $stable(
      in_beat
  )));
  a_in_md_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_md_valid && !in_md_ready && !park |=> park || (in_md_valid && $stable(
      in_md_beat
  )));
  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done
  ));
  a_load_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) take_restore || take_drop |-> quiet);
  a_reload_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload_q[ReloadCtl] |-> !take_start && !take_restore && !(in_valid && in_ready));
  a_park_no_input :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> !in_ready && !in_md_ready);
`endif

endmodule
