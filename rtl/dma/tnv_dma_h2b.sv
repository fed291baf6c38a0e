// Host-to-buffer mover.
// Segments are taken as soon as the read engine accepts their host reads, so
// reads run well ahead of the data. An order queue then feeds the aligner from
// the reorder buffer, or with a bare flush for a walk error or for the step
// from the data to the metadata region. A transfer is reported once the buffer
// port has every write response of it.
module tnv_dma_h2b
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
    input logic bdone_valid,
    output logic bdone_ready,
    input logic bdone_err,
    output logic done_valid,
    input logic done_ready,
    output tnv_xdone_t done,
    output logic idle
);

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned PendDepth = 4;

  typedef enum logic {
    FromHost  = 1'b0,
    FlushOnly = 1'b1
  } source_e;

  typedef struct packed {
    source_e source;
    logic start;
    logic cut;
    logic finish;
    logic [TagW-1:0] tag;
    tnv_status_t status;
  } order_t;

  // Segment intake
  order_t order_in;
  order_t order_head;
  logic order_ready;
  logic order_valid;
  logic order_pop;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic host_read;
  logic take_seg;
  logic cut;
  logic meta_open_q;

  // The first metadata segment waits a cycle behind a flush of the data's last beat
  assign cut = seg_valid && seg.meta && !seg.err && !meta_open_q;
  assign host_read = !seg.err && (seg.len != '0);
  assign take_seg = seg_valid && !cut && order_ready && (!host_read || rd_req_ready) &&
      (!seg.first || breq_ready);
  assign seg_ready = take_seg;

  assign rd_req_valid = seg_valid && !cut && host_read && order_ready &&
      (!seg.first || breq_ready);
  assign rd_req = '{addr: seg.addr, len: seg.len, fn: xfer.fn, ctx: CtxW'(seg.tag)};

  assign breq_valid = seg_valid && !cut && seg.first && order_ready &&
      (!host_read || rd_req_ready);
  assign breq = '{addr: xfer.buf_addr, beats: region_beats(xfer)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_open_q <= 1'b0;
    end else if (cut && order_ready) begin
      meta_open_q <= 1'b1;
    end else if (take_seg && seg.last) begin
      meta_open_q <= 1'b0;
    end
  end

  always_comb begin
    order_in.start = seg.first;
    order_in.cut = cut;
    order_in.finish = seg.last && !cut;
    order_in.tag = seg.tag;
    order_in.status = seg.err ? seg.status : '0;
    order_in.source = (host_read && !cut) ? FromHost : FlushOnly;
  end

  tnv_fifo #(
      .data_t(order_t),
      .Depth (OrderDepth)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(take_seg || (cut && order_ready)),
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
  logic pend_ready;

  always_comb begin
    al_valid  = 1'b0;
    al_beat   = '0;
    rob_ready = 1'b0;
    order_pop = 1'b0;
    if (order_valid) begin
      unique case (order_head.source)
        FromHost: begin
          al_valid = rob_valid;
          al_beat.data = rob_beat.data;
          al_beat.first_byte = rob_beat.first_byte;
          al_beat.byte_count = rob_beat.byte_count;
          al_beat.start = order_head.start && rob_beat.first;
          al_beat.finish = order_head.finish && rob_beat.last;
          rob_ready = al_ready && pend_ready;
          order_pop = al_take && rob_beat.last;
        end
        default: begin
          al_valid = 1'b1;
          al_beat.start = order_head.start;
          al_beat.flush = order_head.cut;
          al_beat.finish = order_head.finish;
          order_pop = al_take;
        end
      endcase
    end
  end
  assign al_take = al_valid && al_ready && pend_ready;

  // First error of the transfer, in stream order
  tnv_status_t status_q;
  tnv_status_t status_now;
  tnv_status_t status_base;

  assign status_base = al_beat.start ? '0 : status_q;
  always_comb begin
    status_now = status_base;
    if (status_ok(status_base)) begin
      if (order_head.source == FromHost && rob_beat.err) begin
        status_now = dma_status(SctGeneric, ScDataXferError);
      end else if (order_head.source == FlushOnly && order_head.finish) begin
        status_now = order_head.status;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) status_q <= '0;
    else if (al_take) status_q <= status_now;
  end

  // Transfers waiting for their buffer write responses
  tnv_xdone_t pend_in;
  tnv_xdone_t pend_head;
  logic pend_valid;
  logic [$clog2(PendDepth+1)-1:0] pend_count;

  assign pend_in = '{tag: order_head.tag, status: status_now};

  tnv_fifo #(
      .data_t(tnv_xdone_t),
      .Depth (PendDepth)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(al_take && al_beat.finish),
      .in_ready(pend_ready),
      .in_data(pend_in),
      .out_valid(pend_valid),
      .out_ready(bdone_valid && bdone_ready),
      .out_data(pend_head),
      .count(pend_count)
  );

  // Aligner and the protection stage slot
  logic pi_valid;
  logic pi_ready;
  dma_bwbeat_t pi_beat;

  tnv_dma_align_h2b u_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(al_valid && pend_ready),
      .in_ready(al_ready),
      .in_beat(al_beat),
      .out_valid(pi_valid),
      .out_ready(pi_ready),
      .out_beat(pi_beat)
  );

  // Protection information goes here in the enterprise build
  assign bw_valid = pi_valid;
  assign pi_ready = bw_ready;
  assign bw_beat = pi_beat;

  // Transfer end
  assign bdone_ready = done_ready && pend_valid;
  assign done_valid = bdone_valid && pend_valid;
  always_comb begin
    done.tag = pend_head.tag;
    done.status = pend_head.status;
    if (status_ok(pend_head.status) && bdone_err) begin
      done.status = dma_status(SctGeneric, ScInternalError);
    end
  end

  assign idle = (order_count == '0) && (pend_count == '0) && !pi_valid;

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
  a_bdone_has_xfer :
  assert property (@(posedge clk) disable iff (!rst_n) bdone_valid |-> pend_valid);
  a_rob_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_valid && rob_ready |-> order_valid && order_head.source == FromHost);
`endif

endmodule
