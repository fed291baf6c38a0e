// Host-to-buffer mover.
// Segments are taken as soon as the read engine accepts their host reads, so
// reads run well ahead of the data. Each segment is its own buffer region, at
// the segment's offset in the transfer kept per walk, so segments of different
// walks may follow each other in any order. An order queue feeds the aligner
// from the reorder buffer, or with a bare region end for a walk error. A
// transfer is reported once the buffer port has every write response of it.
// In the enterprise build the protection stage behind the aligner writes the
// buffer instead, one region for each stay of a walk, and its metadata writes
// come back one by one with their walk.
module tnv_dma_h2b
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input logic seg_valid,
    output logic seg_ready,
    input tnv_seg_t seg,
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer address, lengths, function and format are used
    input tnv_xfer_t xfer,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic rd_req_valid,
    input logic rd_req_ready,
    output tnv_hrd_req_t rd_req,
    input logic rob_valid,
    output logic rob_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the context and byte range are not needed here
    input tnv_hrd_beat_t rob_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic breq_valid,
    input logic breq_ready,
    output dma_breq_t breq,
    output logic bw_valid,
    input logic bw_ready,
    output dma_bwbeat_t bw_beat,
    output logic md_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // metadata beats are written alone only behind tnv_pi
    input logic md_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output dma_mdbeat_t md,
    input logic bdone_valid,
    output logic bdone_ready,
    input logic bdone_err,
    input logic bmd_valid,
    input logic [WalkW-1:0] bmd_walk,
    input logic bmd_err,
    output logic done_valid,
    input logic done_ready,
    output tnv_xdone_t done,
    output logic idle
);

  localparam int unsigned NumWalks = 1 << WalkW;
  localparam int unsigned OrderDepth = 16;
  localparam int unsigned PendDepth = 16;

  typedef enum logic {
    FromHost  = 1'b0,
    FlushOnly = 1'b1
  } source_e;

  typedef struct packed {
    source_e source;
    logic [5:0] lane;
    logic first;
    logic last;
    logic [WalkW-1:0] walk;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } order_t;

  // The segment is registered first. Its offset in the transfer comes from
  // the walk's running offsets, which move on as the segment goes ahead.
  logic [OffsetW-1:0] data_off_q[NumWalks];
  logic [OffsetW-1:0] meta_off_q[NumWalks];
  logic s0_take;
  logic s1_valid_q;
  logic s1_go;
  /* verilator lint_off UNUSEDSIGNAL */  // no bit bucket reaches this mover
  tnv_seg_t s1_seg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RegionW-1:0] s1_meta_skip_q;
  logic [BaddrW-1:0] s1_buf_addr_q;
  logic [FnW-1:0] s1_fn_q;
  logic [OffsetW-1:0] s1_off;
  logic [5:0] s1_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // the end's lane does not change the beat count
  logic [OffsetW-1:0] s1_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s1_host_read;

  assign seg_ready = !s1_valid_q || s1_go;
  assign s0_take = seg_valid && seg_ready;

  // The metadata region starts at the beat after the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else if (seg_ready) s1_valid_q <= seg_valid;
  end

  always_ff @(posedge clk) begin
    if (s0_take) begin
      s1_seg_q <= seg;
      s1_meta_skip_q <= seg.meta ? data_beats(xfer) : '0;
      s1_buf_addr_q <= xfer.buf_addr;
      s1_fn_q <= xfer.fn;
    end
  end

  assign s1_off = s1_seg_q.first ? '0 :
      (s1_seg_q.meta ? meta_off_q[s1_seg_q.walk] : data_off_q[s1_seg_q.walk]);
  assign s1_lane = s1_off[5:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < NumWalks; w++) begin
        data_off_q[w] <= '0;
        meta_off_q[w] <= '0;
      end
    end else if (s1_go) begin
      if (s1_seg_q.first) meta_off_q[s1_seg_q.walk] <= '0;
      if (s1_seg_q.meta) meta_off_q[s1_seg_q.walk] <= s1_off + s1_seg_q.len[OffsetW-1:0];
      else data_off_q[s1_seg_q.walk] <= s1_off + s1_seg_q.len[OffsetW-1:0];
    end
  end

  // Host read, buffer region and order entry of the segment, all at once
  order_t order_in;
  // A segment's own region is not used where the protection stage writes the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic s1_breq_valid;
  dma_breq_t s1_breq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_ready;
  logic order_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // behind tnv_pi the stays, not the segments, wait for responses
  order_t order_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_pop;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  assign s1_host_read = !s1_seg_q.err && (s1_seg_q.len != '0);
  assign s1_end = OffsetW'(s1_lane) + s1_seg_q.len[OffsetW-1:0] + OffsetW'(63);
  assign s1_go = s1_valid_q && order_ready && (Cfg.has_pi || breq_ready) &&
      (!s1_host_read || rd_req_ready);
  assign rd_req_valid = s1_valid_q && s1_host_read && order_ready && (Cfg.has_pi || breq_ready);
  assign rd_req = '{addr: s1_seg_q.addr, len: s1_seg_q.len, fn: s1_fn_q, ctx: CtxW'(s1_seg_q.tag)};
  assign s1_breq_valid = s1_valid_q && order_ready && (!s1_host_read || rd_req_ready);

  always_comb begin
    s1_breq.addr = s1_buf_addr_q;
    s1_breq.skip = s1_off[OffsetW-1:6] + s1_meta_skip_q;
    s1_breq.beats = '0;
    if (s1_host_read) s1_breq.beats = BeatsW'(s1_end[OffsetW-1:6]);
    order_in.source = s1_host_read ? FromHost : FlushOnly;
    order_in.lane = s1_host_read ? s1_lane : '0;
    order_in.first = s1_seg_q.first;
    order_in.last = s1_seg_q.last;
    order_in.walk = s1_seg_q.walk;
    order_in.tag = s1_seg_q.tag;
    order_in.status = s1_seg_q.err ? s1_seg_q.status : '0;
  end

  tnv_fifo #(
      .data_t(order_t),
      .Depth (OrderDepth)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(s1_go),
      .in_ready(order_ready),
      .in_data(order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(order_count)
  );

  // Aligner input
  logic al_valid;
  logic al_ready;
  dma_hbeat_t al_beat;
  logic al_take;
  logic side_ready;

  always_comb begin
    al_valid  = 1'b0;
    al_beat   = '0;
    rob_ready = 1'b0;
    order_pop = 1'b0;
    al_beat.start_lane = order_head.lane;
    if (order_valid) begin
      unique case (order_head.source)
        FromHost: begin
          al_valid = rob_valid;
          al_beat.data = rob_beat.data;
          al_beat.first_byte = rob_beat.first_byte;
          al_beat.byte_count = rob_beat.byte_count;
          al_beat.start = rob_beat.first;
          al_beat.flush = rob_beat.last;
          rob_ready = al_ready && side_ready;
          order_pop = al_take && rob_beat.last;
        end
        default: begin
          al_valid = 1'b1;
          al_beat.start = 1'b1;
          al_beat.flush = 1'b1;
          order_pop = al_take;
        end
      endcase
    end
  end
  assign al_take = al_valid && al_ready && side_ready;

  // First error of the segment, in stream order
  tnv_status_t seg_status_q;
  tnv_status_t seg_status_now;
  tnv_status_t seg_status_base;

  assign seg_status_base = al_beat.start ? '0 : seg_status_q;
  always_comb begin
    seg_status_now = seg_status_base;
    if (status_ok(seg_status_base)) begin
      if (order_head.source == FromHost && rob_beat.err) begin
        seg_status_now = dma_status(SctGeneric, ScDataXferError);
      end else if (order_head.source == FlushOnly) begin
        seg_status_now = order_head.status;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seg_status_q <= '0;
    else if (al_take) seg_status_q <= seg_status_now;
  end

  // Segments waiting for their buffer write responses
  typedef struct packed {
    logic first;
    logic last;
    logic [WalkW-1:0] walk;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } pend_t;

  pend_t pend_in;
  pend_t pend_head;
  logic pend_valid;
  logic pend_pop;
  logic [$clog2(PendDepth+1)-1:0] pend_count;

  logic pend_push;
  logic pend_room;

  tnv_fifo #(
      .data_t(pend_t),
      .Depth (PendDepth)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pend_push),
      .in_ready(pend_room),
      .in_data(pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data(pend_head),
      .count(pend_count)
  );

  // Aligner
  logic pi_valid;
  logic pi_ready;
  dma_bwbeat_t pi_beat;
  logic pi_idle;

  tnv_dma_align_h2b u_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(al_valid && side_ready),
      .in_ready(al_ready),
      .in_beat(al_beat),
      .out_valid(pi_valid),
      .out_ready(pi_ready),
      .out_beat(pi_beat)
  );

  if (Cfg.has_pi) begin : g_pi
    // Segment records ride beside the order queue to the aligner's input
    dma_pseg_t s1_pseg_q;
    logic [OffsetW-1:0] s1_len_q;
    dma_pseg_t s1_pseg;
    dma_pseg_t pseg_head;

    always_ff @(posedge clk) begin
      if (s0_take) begin
        s1_pseg_q.walk <= seg.walk;
        s1_pseg_q.tag <= seg.tag;
        s1_pseg_q.first <= seg.first;
        s1_pseg_q.last <= seg.last;
        s1_pseg_q.meta <= seg.meta;
        s1_pseg_q.err <= seg.err;
        s1_pseg_q.stream_end <= seg.last || seg.err;
        s1_pseg_q.buf_addr <= xfer.buf_addr;
        s1_pseg_q.data_beats <= buffer_data_beats(xfer);
        s1_pseg_q.meta_beats <= xfer.meta_len[RegionW+5:6] + RegionW'(xfer.meta_len[5:0] != '0);
        s1_pseg_q.ctl <= xfer.pi;
        s1_len_q <= xfer.len[OffsetW-1:0];
      end
    end

    logic info_ready;
    logic stat_ready;
    logic visit_valid;
    dma_visit_t visit;

    always_comb begin
      s1_pseg = s1_pseg_q;
      s1_pseg.stream_end = s1_pseg_q.stream_end ||
          (!s1_seg_q.meta && (s1_off + s1_seg_q.len[OffsetW-1:0] == s1_len_q));
    end

    /* verilator lint_off PINCONNECTEMPTY */  // moves in step with the order queue
    tnv_fifo #(
        .data_t(dma_pseg_t),
        .Depth (OrderDepth)
    ) u_order_pi (
        .clk(clk),
        .rst_n(rst_n),
        .clear(1'b0),
        .in_valid(s1_go),
        .in_ready(),
        .in_data(s1_pseg),
        .out_valid(),
        .out_ready(order_pop),
        .out_data(pseg_head),
        .count()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign side_ready = (!al_beat.start || info_ready) && (!al_beat.flush || stat_ready);
    assign pend_push = visit_valid;
    assign pend_in = visit;

    tnv_dma_h2b_pi #(
        .Cfg(Cfg)
    ) u_pi (
        .clk(clk),
        .rst_n(rst_n),
        .info_valid(al_take && al_beat.start),
        .info_ready(info_ready),
        .info(pseg_head),
        .stat_valid(al_take && al_beat.flush),
        .stat_ready(stat_ready),
        .stat(seg_status_now),
        .in_valid(pi_valid),
        .in_ready(pi_ready),
        .in_beat(pi_beat),
        .breq_valid(breq_valid),
        .breq_ready(breq_ready),
        .breq(breq),
        .bw_valid(bw_valid),
        .bw_ready(bw_ready),
        .bw_beat(bw_beat),
        .md_valid(md_valid),
        .md_ready(md_ready),
        .md(md),
        .visit_valid(visit_valid),
        .visit_ready(pend_room),
        .visit(visit),
        .idle(pi_idle)
    );
  end else begin : g_plain
    assign side_ready = pend_room;
    assign breq_valid = s1_breq_valid;
    assign breq = s1_breq;
    assign bw_valid = pi_valid;
    assign pi_ready = bw_ready;
    assign bw_beat = pi_beat;
    assign md_valid = 1'b0;
    assign md = '0;
    assign pend_push = al_take && al_beat.flush;
    assign pend_in = '{
            first: order_head.first,
            last: order_head.last,
            walk: order_head.walk,
            tag: order_head.tag,
            status: seg_status_now
        };
    assign pi_idle = 1'b1;
  end

  // Transfer status kept per walk over its segments: the first error in
  // stream order, then any buffer write error. A walk's buffer error is
  // cleared at its transfer's end, not its start, because a metadata write
  // can answer before the first region of its transfer ends.
  tnv_status_t walk_status_q[NumWalks];
  logic [NumWalks-1:0] walk_buf_err_q;
  tnv_status_t acc_base;
  tnv_status_t acc_now;
  logic buf_err_now;

  assign acc_base = pend_head.first ? '0 : walk_status_q[pend_head.walk];
  assign acc_now = status_ok(acc_base) ? pend_head.status : acc_base;
  assign buf_err_now = walk_buf_err_q[pend_head.walk] || bdone_err;
  assign pend_pop = bdone_valid && pend_valid && (!pend_head.last || done_ready);
  assign bdone_ready = pend_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < NumWalks; w++) walk_status_q[w] <= '0;
    end else if (pend_pop) begin
      walk_status_q[pend_head.walk] <= acc_now;
    end
  end

  // Region ends and metadata responses leave the buffer port in turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_buf_err_q <= '0;
    end else if (pend_pop) begin
      walk_buf_err_q[pend_head.walk] <= buf_err_now && !pend_head.last;
    end else if (bmd_valid && bmd_err) begin
      walk_buf_err_q[bmd_walk] <= 1'b1;
    end
  end

  assign done_valid = bdone_valid && pend_valid && pend_head.last;
  always_comb begin
    done.tag = pend_head.tag;
    done.status = acc_now;
    if (status_ok(acc_now) && buf_err_now) done.status = dma_status(SctGeneric, ScInternalError);
  end

  assign idle = !s1_valid_q && (order_count == '0) && (pend_count == '0) && !pi_valid && pi_idle;

`ifndef SYNTHESIS
  a_region_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> xfer.len <= MaxRegionBytes && xfer.meta_len <= MaxRegionBytes);
  a_no_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> !seg.bucket);
  a_seg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid && !seg_ready |=> seg_valid && $stable(
      seg
  ));
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done
  ));
  a_bdone_has_segment :
  assert property (@(posedge clk) disable iff (!rst_n) bdone_valid |-> pend_valid);
  a_rob_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_valid && rob_ready |-> order_valid && order_head.source == FromHost);
  a_bmd_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(bmd_valid && bdone_valid));

  // Metadata writes of each walk between their hand-off and their response
  localparam int unsigned MetaCountW = 6;
  logic [MetaCountW-1:0] md_open_count[NumWalks];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < NumWalks; w++) md_open_count[w] <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWalks; w++) begin
        md_open_count[w] <= md_open_count[w] +
            MetaCountW'(md_valid && md_ready && md.walk == WalkW'(w)) -
            MetaCountW'(bmd_valid && bmd_walk == WalkW'(w));
      end
    end
  end

  a_done_after_metadata :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> md_open_count[pend_head.walk] == '0);
  a_bmd_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      bmd_valid |-> md_open_count[bmd_walk] != '0);
`endif

endmodule
