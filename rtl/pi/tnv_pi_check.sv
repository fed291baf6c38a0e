// Guard CRC and protection information checks of tnv_pi. The CRC of each
// 64-byte beat is built from eight lane shares in the first stage, folded
// into the block's running CRC in the second, where the metadata word ahead
// of the PI is closed in as well, and the third checks the PI or makes it.
module tnv_pi_check
  import tnv_pkg::*;
  import tnv_pi_pkg::*;
  import tnv_pi_crc_pkg::*;
#(
    parameter type item_t  = tnv_pi_item_t,
    parameter type done_t  = tnv_pi_done_t,
    parameter type state_t = tnv_pi_check_state_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_valid,
    output logic   in_ready,
    input  item_t  in_item,
    output logic   out_valid,
    input  logic   out_ready,
    output item_t  out_item,
    input  logic   done_room,
    output logic   done_push,
    output done_t  done,
    output logic   fail_valid,
    output done_t  fail,
    input  logic   load,
    input  state_t load_state,
    output state_t state,
    output logic   empty
);

  state_t run;
  assign state = run;

  // Lane shares, stage 1
  logic valid1;
  item_t item1;
  logic [Words-1:0][15:0] share1;
  logic [15:0] meta_share1;
  logic free1;

  // Block CRC, stage 2
  logic valid2;
  item_t item2;
  logic [15:0] guard2;
  logic free2;

  // Checks, stage 3
  logic valid3;
  item_t item3;
  logic [15:0] guard;
  logic free3;
  logic fire3;

  assign empty = !valid1 && !valid2 && !valid3;

  assign fire3 = valid3 && out_ready && (!item3.last || done_room);
  assign free3 = !valid3 || fire3;
  assign free2 = !valid2 || free3;
  assign free1 = !valid1 || free2;
  assign in_ready = free1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
    end else if (load) begin
      valid1 <= 1'b0;
      valid2 <= 1'b0;
      valid3 <= 1'b0;
    end else begin
      if (free1) valid1 <= in_valid;
      if (free2) valid2 <= valid1;
      if (free3) valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (free1 && in_valid) begin
      item1 <= in_item;
      for (int lane = 0; lane < int'(Words); lane++) begin
        share1[lane] <= lane_share(lane, in_item.data[lane*WordW+:WordW]);
      end
      meta_share1 <= lane_share(Words - 1, in_item.meta[WordW-1:0]);
    end
  end

  // Running CRC of the block, and the guard once the metadata word is in
  /* verilator lint_off UNUSEDSIGNAL */  // the layout fields serve the split and back end
  tnv_pi_mode_t mode1;
  tnv_pi_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] beat_crc;
  logic [15:0] crc_next;
  logic [15:0] guard_next;

  assign mode1 = pi_mode(item1.cmd);

  always_comb begin
    beat_crc = '0;
    for (int lane = 0; lane < int'(Words); lane++) beat_crc ^= share1[lane];
    if (item1.first || run.crc_first) crc_next = beat_crc;
    else crc_next = times(Shift512, run.crc) ^ beat_crc;
    if (mode1.guard_meta) guard_next = times(Shift64, crc_next) ^ meta_share1;
    else guard_next = crc_next;
  end

  always_ff @(posedge clk) begin
    if (free2 && valid1) begin
      item2  <= item1;
      guard2 <= guard_next;
    end
    if (free3 && valid2) begin
      item3 <= item2;
      guard <= guard2;
    end
  end

  // PI fields, big-endian
  logic [WordW-1:0] pi;
  logic [15:0] pi_guard;
  logic [15:0] pi_app;
  logic [31:0] pi_ref;

  assign mode = pi_mode(item3.cmd);

  assign pi = mode.pi_word ? item3.meta[MetaW-1:WordW] : item3.meta[WordW-1:0];
  assign pi_guard = {pi[7:0], pi[15:8]};
  assign pi_app = {pi[23:16], pi[31:24]};
  assign pi_ref = {pi[39:32], pi[47:40], pi[55:48], pi[63:56]};

  // Expected reference tag and the checks
  logic [BlockW-1:0] block;
  logic [31:0] ref_expected;
  logic make_pi;
  logic check_pi;
  logic escape;
  logic guard_bad;
  logic app_bad;
  logic ref_bad;
  tnv_status_t status;

  assign block = item3.first ? '0 : run.block;

  // The running tag steps once a block for types 1 and 2
  always_comb begin
    if (item3.cmd.ctl.lbaf.pi_type == 3'd3) ref_expected = item3.cmd.ctl.ref_tag;
    else if (!item3.first) ref_expected = run.ref_tag;
    else if (item3.cmd.ctl.lbaf.pi_type == 3'd1) ref_expected = item3.cmd.lba;
    else ref_expected = item3.cmd.ctl.ref_tag;
  end

  assign make_pi = item3.block_end && mode.hidden && item3.cmd.to_buffer;
  assign check_pi = item3.block_end && mode.pi_on && !make_pi;
  assign escape = (pi_app == 16'hFFFF) &&
      ((item3.cmd.ctl.lbaf.pi_type != 3'd3) || (pi_ref == 32'hFFFF_FFFF));
  assign guard_bad = item3.cmd.ctl.prchk[ChkGuard] && (pi_guard != guard);
  assign app_bad = item3.cmd.ctl.prchk[ChkApp] &&
      (((pi_app ^ item3.cmd.ctl.app_tag) & item3.cmd.ctl.app_mask) != 16'h0000);
  assign ref_bad = item3.cmd.ctl.prchk[ChkRef] && (item3.cmd.ctl.lbaf.pi_type != 3'd3) &&
      (pi_ref != ref_expected);

  always_comb begin
    status = '0;
    if (check_pi && !escape && (guard_bad || app_bad || ref_bad)) begin
      status.dnr = 1'b1;
      status.sct = SctMediaIntegrity;
      if (guard_bad) status.sc = ScGuardCheck;
      else if (app_bad) status.sc = ScAppTagCheck;
      else status.sc = ScRefTagCheck;
    end
  end

  // Output, with the PI made for writes that carry none
  always_comb begin
    out_item = item3;
    if (make_pi) begin
      out_item.meta[WordW-1:0] = {
        ref_expected[7:0],
        ref_expected[15:8],
        ref_expected[23:16],
        ref_expected[31:24],
        item3.cmd.ctl.app_tag[7:0],
        item3.cmd.ctl.app_tag[15:8],
        guard[7:0],
        guard[15:8]
      };
    end
  end

  assign out_valid = valid3 && (!item3.last || done_room);

  // First failure and the transfer result
  logic  failed;
  logic  new_failure;
  done_t failure;

  assign failed = run.failed && !item3.first;
  assign new_failure = fire3 && !failed && (status.sct != 3'd0);
  assign failure = '{status: status, block: block};
  assign done_push = fire3 && item3.last;
  assign done = failed ? run.failure : failure;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= '0;
    end else if (load) begin
      run <= load_state;
    end else begin
      if (free2 && valid1) begin
        run.crc <= crc_next;
        run.crc_first <= item1.block_end || item1.last;
      end
      if (fire3) begin
        if (item3.block_end) begin
          run.block   <= block + 1'b1;
          run.ref_tag <= ref_expected + 32'd1;
        end else begin
          run.block   <= block;
          run.ref_tag <= ref_expected;
        end
        if (new_failure) begin
          run.failed  <= 1'b1;
          run.failure <= failure;
        end else begin
          run.failed <= failed;
        end
      end
    end
  end

  // The failure pulse leaves from a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
      fail <= '0;
    end else begin
      fail_valid <= new_failure;
      if (new_failure) fail <= failure;
    end
  end

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || load)
      out_valid && !out_ready |=> out_valid && $stable(
      out_item
  ));
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_room);
  a_fail_once :
  assert property (@(posedge clk) disable iff (!rst_n) new_failure |-> !failed);
`endif

endmodule
