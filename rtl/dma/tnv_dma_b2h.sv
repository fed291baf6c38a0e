// Buffer-to-host mover, which also runs Compare.
// The first segment of a walk starts the buffer read of the whole transfer, so
// the next command's data is on its way while the current one is written. Host
// segments are cut into write bursts ahead of their data, at most one transfer
// ahead of the transfer end tokens and never while a Compare is ahead. For
// Compare the mover issues the command's host reads itself and checks each
// rotated buffer beat against the matching host beat, taking a host beat only
// once its buffer beat is there.
module tnv_dma_b2h
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seg_valid,
    output logic seg_ready,
    input tnv_seg_t seg,
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer address, length, function and direction are used
    input tnv_xfer_t xfer,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic breq_valid,
    input logic breq_ready,
    output dma_breq_t breq,
    input logic br_valid,
    output logic br_ready,
    input dma_brbeat_t br_beat,
    output logic rd_req_valid,
    input logic rd_req_ready,
    output tnv_hrd_req_t rd_req,
    input logic rob_valid,
    output logic rob_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the context and byte range are not needed here
    input tnv_hrd_beat_t rob_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic aw_valid,
    input logic aw_ready,
    output dma_hwr_burst_t aw,
    output logic w_valid,
    input logic w_ready,
    output dma_wbeat_t w,
    output logic idle
);

  localparam int unsigned SchedDepth = 8;
  localparam int unsigned XferDepth = 4;

  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic compare;
    tnv_status_t status;
  } xrec_t;

  // Segment intake
  logic compare_dir;
  logic host_seg;
  logic write_seg;
  logic split_active;
  logic sched_ready;
  logic xrec_ready;
  logic take_seg;
  logic intake_ok;
  logic [1:0] ahead;
  logic [1:0] parity_split;

  assign compare_dir = (xfer.dir == DirCompare);
  assign host_seg = !seg.bucket && !seg.err && (seg.len != '0);
  assign write_seg = host_seg && !compare_dir;

  // The first metadata segment waits a cycle behind a bit bucket over the
  // unused bytes of the data's last buffer beat
  logic gap;
  logic meta_open_q;
  logic [5:0] gap_bytes;

  assign gap_bytes = 6'd0 - xfer.len[5:0];
  assign gap = seg_valid && seg.meta && !seg.err && !meta_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_open_q <= 1'b0;
    end else if (gap && sched_ready) begin
      meta_open_q <= 1'b1;
    end else if (take_seg && seg.last) begin
      meta_open_q <= 1'b0;
    end
  end

  // At most one transfer of bursts ahead of the tokens
  assign intake_ok = sched_ready && xrec_ready && !split_active && !gap &&
      (!seg.first || ahead < 2'd2);
  assign take_seg = seg_valid && intake_ok && (!seg.first || breq_ready) &&
      (!(host_seg && compare_dir) || rd_req_ready);
  assign seg_ready = take_seg;

  assign breq_valid = seg_valid && seg.first && intake_ok &&
      (!(host_seg && compare_dir) || rd_req_ready);
  assign breq = '{addr: xfer.buf_addr, beats: region_beats(xfer)};

  assign rd_req_valid = seg_valid && host_seg && compare_dir && intake_ok &&
      (!seg.first || breq_ready);
  assign rd_req = '{addr: seg.addr, len: seg.len, fn: xfer.fn, ctx: CtxW'(seg.tag)};

  // Aligner schedule
  dma_bseg_t sched_in;
  logic sched_valid;
  logic sched_take;
  dma_bseg_t sched_head;
  logic [$clog2(SchedDepth+1)-1:0] sched_count;
  logic sched_push;

  assign sched_push = take_seg || (gap && sched_ready && gap_bytes != '0);
  always_comb begin
    sched_in = '{
        lane: host_seg ? seg.addr[5:0] : 6'd0,
        len: seg.err ? '0 : seg.len,
        bucket: !host_seg,
        start: seg.first,
        finish: seg.last,
        xfer_beats: region_beats(xfer)
    };
    if (gap) begin
      sched_in.lane = '0;
      sched_in.len = LenW'(gap_bytes);
      sched_in.bucket = 1'b1;
      sched_in.start = 1'b0;
      sched_in.finish = 1'b0;
    end
  end

  tnv_fifo #(
      .data_t(dma_bseg_t),
      .Depth (SchedDepth)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(sched_push),
      .in_ready(sched_ready),
      .in_data(sched_in),
      .out_valid(sched_valid),
      .out_ready(sched_take),
      .out_data(sched_head),
      .count(sched_count)
  );

  // Transfer records, written at the first segment and completed at the last
  xrec_t xrec_in;
  /* verilator lint_off UNUSEDSIGNAL */  // the record status field is spare
  xrec_t xrec_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic xrec_valid;
  logic xrec_pop;
  logic [$clog2(XferDepth+1)-1:0] xrec_count;
  tnv_status_t walk_status[XferDepth];
  logic [$clog2(XferDepth)-1:0] walk_wr;
  logic [$clog2(XferDepth)-1:0] walk_rd;

  assign xrec_in = '{tag: seg.tag, fn: xfer.fn, compare: compare_dir, status: '0};

  tnv_fifo #(
      .data_t(xrec_t),
      .Depth (XferDepth)
  ) u_xrec (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(take_seg && seg.first),
      .in_ready(xrec_ready),
      .in_data(xrec_in),
      .out_valid(xrec_valid),
      .out_ready(xrec_pop),
      .out_data(xrec_head),
      .count(xrec_count)
  );

  // The walk status arrives with the last segment, after the record was written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_wr <= '0;
      walk_rd <= '0;
    end else begin
      if (take_seg && seg.last) walk_wr <= walk_wr + 1'b1;
      if (xrec_pop) walk_rd <= walk_rd + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && seg.last) walk_status[walk_wr] <= seg.err ? seg.status : '0;
  end

  // Host write bursts, cut at 4 KiB
  logic [HaddrW-1:0] split_addr;
  logic [LenW-1:0] split_rem;
  logic [FnW-1:0] split_fn;
  logic [12:0] split_room;
  logic [12:0] split_bytes;
  logic split_last;
  /* verilator lint_off UNUSEDSIGNAL */  // only the line bits of the end offset matter
  logic [12:0] split_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_push;
  logic token_push;
  logic burst_hold;
  logic [$clog2(XferDepth+1)-1:0] compare_count;

  // A Compare ahead in the data stream waits on host read beats, which may
  // queue in the reorder buffer behind beats that need a completion entry
  // written first. Entries follow the bursts on the write ID, so no burst goes
  // out while a Compare is still ahead of its data.
  assign burst_hold = (compare_count != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_count <= '0;
    end else begin
      compare_count <= compare_count + $bits(compare_count)'(take_seg && seg.first && compare_dir) -
          $bits(compare_count)'(xrec_pop && xrec_head.compare);
    end
  end

  assign split_room  = 13'h1000 - 13'(split_addr[11:0]);
  assign split_last  = (split_rem <= LenW'(split_room));
  assign split_bytes = split_last ? 13'(split_rem) : split_room;
  assign split_end   = 13'(split_addr[5:0]) + split_bytes - 1'b1;
  assign burst_push  = split_active && !burst_hold && !token_push && aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_active <= 1'b0;
      parity_split <= '0;
    end else begin
      if (take_seg && write_seg) split_active <= 1'b1;
      else if (burst_push && split_last) split_active <= 1'b0;
      if (take_seg && seg.first) parity_split <= parity_split + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && write_seg) begin
      split_addr <= seg.addr;
      split_rem  <= seg.len;
      split_fn   <= xfer.fn;
    end else if (burst_push) begin
      // Only a burst that is not the last moves on, and it ends on a page
      split_addr <= {split_addr[HaddrW-1:12] + 1'b1, 12'b0};
      split_rem  <= split_rem - LenW'(split_bytes);
    end
  end

  // Aligner with the protection stage slot ahead of it
  logic pi_valid;
  logic pi_ready;
  dma_brbeat_t pi_beat;
  logic al_valid;
  logic al_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // segment ends are not needed past the aligner
  dma_obeat_t al_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Protection information goes here in the enterprise build
  assign pi_valid = br_valid;
  assign br_ready = pi_ready;
  assign pi_beat  = br_beat;

  tnv_dma_align_b2h u_align (
      .clk(clk),
      .rst_n(rst_n),
      .seg_valid(sched_valid),
      .seg_ready(sched_take),
      .seg(sched_head),
      .in_valid(pi_valid),
      .in_ready(pi_ready),
      .in_beat(pi_beat),
      .out_valid(al_valid),
      .out_ready(al_ready),
      .out_beat(al_beat)
  );

  // Data side: write, compare or skip each host beat
  logic to_host;
  logic to_compare;
  logic beat_take;
  logic mismatch;
  tnv_status_t status_q;
  tnv_status_t status_now;
  logic parity_token;

  assign to_host = !al_beat.bucket && !xrec_head.compare;
  assign to_compare = !al_beat.bucket && xrec_head.compare;

  always_comb begin
    mismatch = 1'b0;
    for (int i = 0; i < StrbW; i++) begin
      if (al_beat.strb[i] && (al_beat.data[8*i+:8] != rob_beat.data[8*i+:8])) mismatch = 1'b1;
    end
  end

  // Tokens wait in their own queue so that a W beat never waits on an AW. With at
  // most two transfers past the last token, two entries always have room.
  logic token_valid;
  logic token_room;
  dma_hwr_burst_t token_in;
  dma_hwr_burst_t token_q;
  logic [1:0] token_count;

  assign token_push = token_valid;

  always_comb begin
    beat_take = 1'b0;
    if (al_valid && xrec_valid) begin
      if (to_host) beat_take = w_ready;
      else if (to_compare) beat_take = rob_valid;
      else beat_take = 1'b1;
    end
  end

  assign al_ready = beat_take;
  assign w_valid = al_valid && xrec_valid && to_host;
  assign w = '{data: al_beat.data, strb: al_beat.strb};
  assign rob_ready = beat_take && to_compare;
  assign xrec_pop = beat_take && al_beat.finish;

  always_comb begin
    token_in = '0;
    token_in.token = 1'b1;
    token_in.parity = parity_token;
    token_in.fn = xrec_head.fn;
    token_in.tag = xrec_head.tag;
    token_in.status = status_now;
  end

  tnv_fifo #(
      .data_t(dma_hwr_burst_t),
      .Depth (2)
  ) u_token (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(xrec_pop),
      .in_ready(token_room),
      .in_data(token_in),
      .out_valid(token_valid),
      .out_ready(aw_ready && token_valid),
      .out_data(token_q),
      .count(token_count)
  );

  // First error of the transfer, in stream order
  always_comb begin
    status_now = status_q;
    if (status_ok(status_q)) begin
      if (al_beat.err) status_now = dma_status(SctGeneric, ScInternalError);
      else if (to_compare && rob_beat.err) status_now = dma_status(SctGeneric, ScDataXferError);
      else if (to_compare && mismatch) status_now = dma_status(SctMediaIntegrity, ScCompareFailure);
      else if (al_beat.finish) status_now = walk_status[walk_rd];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      parity_token <= 1'b1;
    end else if (beat_take) begin
      status_q <= al_beat.finish ? '0 : status_now;
      if (al_beat.finish) parity_token <= !parity_token;
    end
  end

  // Bursts ahead, one transfer at most past the last token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      ahead <= ahead + 2'(take_seg && seg.first) - 2'(token_valid && aw_ready);
    end
  end

  always_comb begin
    aw = '0;
    aw_valid = 1'b0;
    if (token_valid) begin
      aw_valid = 1'b1;
      aw = token_q;
    end else if (split_active && !burst_hold) begin
      aw_valid = 1'b1;
      aw.parity = parity_split[0];
      aw.addr = split_addr;
      aw.last_beat = BurstLenW'(split_end[12:6]);
      aw.fn = split_fn;
    end
  end

  assign idle = (xrec_count == '0) && (token_count == '0) && (sched_count == '0) && !split_active &&
      !al_valid;

`ifndef SYNTHESIS
  a_region_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> xfer.len <= MaxRegionBytes && xfer.meta_len <= MaxRegionBytes);
  a_seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg
  ));
  a_cmp_waits_on_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rob_ready |-> al_valid);
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_push |-> 32'(split_addr[11:0]) + 32'(split_bytes) <= 32'h1000);
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n) xrec_pop |-> token_room);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ahead <= 2'd2);
  a_compare_count :
  assert property (@(posedge clk) disable iff (!rst_n) compare_count <= xrec_count);
  a_no_burst_past_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw.token |-> !(xrec_valid && xrec_head.compare));
`endif

endmodule
