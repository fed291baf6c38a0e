// Ordering of fused Compare and Write transfer ends. A pair is opened when its
// Compare is taken from tnv_cmd. A Write whose transfer ends cleanly while the
// pair is open is held here instead of going out, and the Compare's result
// closes the pair and releases it, unchanged after a match or failed with
// Command Aborted due to Failed Fused Command. A Write that ends after its
// Compare's result gets that verdict at once in its own TRANSFER_DONE.
// The open and failed bits of the tag in tnv_be's stage are kept in flops,
// loaded with the stage, to keep the num_tags-wide select off its ready.
module tnv_be_fused
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned TagIdxW = (Cfg.num_tags > 1) ? $clog2(Cfg.num_tags) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic pair_valid,
    input logic [TagIdxW-1:0] pair_compare_tag,
    input logic [TagIdxW-1:0] pair_write_tag,
    input logic link_we,
    input logic [TagIdxW-1:0] link_tag,
    input logic [FnW-1:0] link_fn,
    input logic link_linked,
    input logic link_first,
    input logic [TagIdxW-1:0] link_partner,
    input logic xd_load,
    input logic [TagIdxW-1:0] xd_load_tag,
    input logic xd_valid,
    input tnv_xdone_t xd,
    input logic [FnW-1:0] xd_fn,
    input logic xd_linked,
    input logic xd_first,
    input logic [TagIdxW-1:0] xd_partner,
    input logic xd_retire,
    output logic xd_hold,
    output logic xd_wait,
    output tnv_status_t xd_status,
    input logic done_valid,
    input logic [TagIdxW-1:0] done_tag,
    input logic [Cfg.num_tags-1:0] done_hit,
    input logic free_valid,
    input logic [TagIdxW-1:0] free_tag,
    input logic free_partner_valid,
    input logic [TagIdxW-1:0] free_partner,
    output logic release_valid,
    input logic release_ready,
    output tnv_xdone_t release_xdone,
    output logic [FnW-1:0] release_fn
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned ReleaseDepth = (NumTags > 1) ? NumTags / 2 : 1;
  localparam int unsigned ReleaseCountW = $clog2(ReleaseDepth + 1);
  localparam tnv_status_t FailedFused = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SctGeneric,
      sc: ScAbortFailedFused
  };

  typedef struct packed {
    logic [FnW-1:0] fn;
    logic linked;
    logic first;
    logic [TagIdxW-1:0] partner;
  } link_t;

  typedef struct packed {
    tnv_xdone_t xdone;
    logic [FnW-1:0] fn;
  } release_t;

  // Pair open, Write held, Compare failed
  logic [NumTags-1:0] open_q;
  logic [NumTags-1:0] held_q;
  logic [NumTags-1:0] failed_q;
  logic [NumTags-1:0] open_d;
  logic [NumTags-1:0] open_stage_d;
  logic [NumTags-1:0] held_d;
  logic [NumTags-1:0] failed_d;

  // Link of each tag, read back at its DONE
  link_t link_wdata;
  link_t done_link;

  assign link_wdata.fn = link_fn;
  assign link_wdata.linked = link_linked;
  assign link_wdata.first = link_first;
  assign link_wdata.partner = link_partner;

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width($bits(link_t))
  ) u_link (
      .clk(clk),
      .re(done_valid),
      .raddr(done_tag),
      .rdata(done_link),
      .we(link_we),
      .waddr(link_tag),
      .wdata(link_wdata)
  );

  // DONE of a tag whose pair is still open
  logic done_s1_q;
  logic done_open_s1_q;
  logic compare_gone;
  logic write_gone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s1_q <= 1'b0;
      done_open_s1_q <= 1'b0;
    end else begin
      done_s1_q <= done_valid;
      done_open_s1_q <= done_valid && open_q[done_tag];
    end
  end

  // A Compare ended without a transfer fails its Write. A Write ended first
  // closes the pair, so that its tag can be reused while the Compare runs.
  assign compare_gone = done_s1_q && done_open_s1_q && done_link.linked && done_link.first;
  assign write_gone   = done_s1_q && done_open_s1_q && done_link.linked && !done_link.first;

  // Transfer end in the stage of tnv_be
  logic [TagIdxW-1:0] xd_index;
  logic xd_write;
  logic xd_compare;
  logic xd_clean;
  logic xd_late_fail;

  assign xd_index   = xd.tag[TagIdxW-1:0];
  assign xd_clean   = (xd.status.sct == SctGeneric) && (xd.status.sc == ScSuccess);
  assign xd_write   = xd_valid && xd_linked && !xd_first;
  assign xd_compare = xd_valid && xd_linked && xd_first;
  logic xd_open_q;
  logic xd_failed_q;
  logic [TagIdxW-1:0] xd_next_index;

  assign xd_hold = xd_write && xd_open_q && xd_clean;
  assign xd_wait = compare_gone;
  assign xd_late_fail = xd_write && !xd_open_q && xd_failed_q && xd_clean;
  assign xd_status = xd_late_fail ? FailedFused : xd.status;

  // Verdict of a Compare for its Write
  logic verdict_valid;
  logic [TagIdxW-1:0] verdict_tag;
  logic verdict_failed;
  logic [FnW-1:0] verdict_fn;
  logic verdict_live;
  logic release_push;
  logic release_in_ready;
  release_t release_in;
  release_t release_out;
  logic [ReleaseCountW-1:0] release_count;

  always_comb begin
    if (compare_gone) begin
      verdict_valid = 1'b1;
      verdict_tag = done_link.partner;
      verdict_failed = 1'b1;
      verdict_fn = done_link.fn;
    end else begin
      verdict_valid = xd_retire && xd_compare && xd_open_q;
      verdict_tag = xd_partner;
      verdict_failed = !xd_clean;
      verdict_fn = xd_fn;
    end
  end

  assign verdict_live = verdict_valid && open_q[verdict_tag];
  assign release_push = verdict_live && held_q[verdict_tag];
  assign release_in.xdone.tag = TagW'(verdict_tag);
  assign release_in.xdone.status = verdict_failed ? FailedFused : '0;
  assign release_in.fn = verdict_fn;

  always_comb begin
    open_d   = open_q;
    held_d   = held_q;
    failed_d = failed_q;
    if (pair_valid) begin
      open_d[pair_compare_tag] = 1'b1;
      open_d[pair_write_tag]   = 1'b1;
      held_d[pair_write_tag]   = 1'b0;
      failed_d[pair_write_tag] = 1'b0;
    end
    if (xd_retire && xd_hold) held_d[xd_index] = 1'b1;
    if (xd_retire && xd_compare) open_d[xd_index] = 1'b0;
    if (verdict_live) begin
      open_d[verdict_tag]   = 1'b0;
      held_d[verdict_tag]   = 1'b0;
      failed_d[verdict_tag] = verdict_failed;
    end
    if (write_gone) open_d[done_link.partner] = 1'b0;

    // A tag freed without its DONE closes its pair, both halves when the
    // other half is still with the back end
    if (free_partner_valid) open_d[free_partner] = 1'b0;

    // The tags closed below are never granted, so never in the stage, which
    // keeps the response check off the stage's open bit
    open_stage_d = open_d;
    open_d = open_d & ~done_hit;
    if (free_valid) begin
      open_d[free_tag] = 1'b0;
      held_d[free_tag] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      held_q   <= '0;
      failed_q <= '0;
    end else begin
      open_q   <= open_d;
      held_q   <= held_d;
      failed_q <= failed_d;
    end
  end

  // Pair bits of the staged tag, following the tag that the stage will hold.
  // Both tags are looked up and the load picks one after, which keeps the
  // load decision off the wide selects.
  assign xd_next_index = xd_load ? xd_load_tag : xd_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xd_open_q   <= 1'b0;
      xd_failed_q <= 1'b0;
    end else begin
      xd_open_q   <= xd_load ? open_stage_d[xd_load_tag] : open_stage_d[xd_index];
      xd_failed_q <= xd_load ? failed_d[xd_load_tag] : failed_d[xd_index];
    end
  end

  // Held Writes leave in release order
  tnv_be_queue #(
      .data_t(release_t),
      .Depth (ReleaseDepth)
  ) u_release_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_push),
      .in_ready(release_in_ready),
      .in_data(release_in),
      .out_valid(release_valid),
      .out_ready(release_ready),
      .out_data(release_out),
      .count(release_count)
  );

  assign release_xdone = release_out.xdone;
  assign release_fn = release_out.fn;

`ifndef SYNTHESIS
  a_held_is_open :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q & ~open_q) == '0);
  a_one_verdict_source :
  assert property (@(posedge clk) disable iff (!rst_n) compare_gone |-> !xd_retire);
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_push |-> release_in_ready && 32'(release_count) < ReleaseDepth);
  a_no_done_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !held_q[done_tag]);
  a_pair_tags_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> !open_q[pair_compare_tag] &&
      !open_q[pair_write_tag] && (pair_compare_tag != pair_write_tag));
  a_hold_only_when_retiring :
  assert property (@(posedge clk) disable iff (!rst_n) xd_retire |-> xd_valid);
  a_stage_open_bit :
  assert property (@(posedge clk) disable iff (!rst_n)
      xd_valid |-> xd_open_q == open_q[xd_index] && xd_failed_q == failed_q[xd_index]);
  a_stage_never_closed_by_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid && (xd_valid || xd_load) |-> done_tag != xd_next_index) and
      (free_valid && (xd_valid || xd_load) |-> free_tag != xd_next_index));
  a_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> !(xd_retire && xd_index == free_tag) && !(release_valid &&
      release_xdone.tag[TagIdxW-1:0] == free_tag));
  a_done_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_hit == (done_valid ? (NumTags'(1) << done_tag) : '0));
  a_compare_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) xd_compare |-> !xd_hold);
`endif

endmodule
