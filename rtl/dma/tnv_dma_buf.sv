// Data buffer port.
// Reads for the buffer-to-host mover are cut at 4 KiB into bursts on ID 0 and
// return in order. Writes from the host-to-buffer mover open a burst when its
// first beat is ready, so a transfer that ends early only pads the open burst
// with empty strobes. A token after each transfer's last burst reports the
// transfer once all of its write responses are back. With metadata writes
// (enterprise build) a metadata beat goes out as a burst of one between write
// bursts. Its response goes back on its own with the beat's walk, since a
// parked stay's metadata can be written after that stay's region has ended.
module tnv_dma_buf
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
#(
    parameter type buf_req_t = tnv_buf_req_t,
    parameter type buf_rsp_t = tnv_buf_rsp_t,
    parameter bit HasMeta = 1'b0
) (
    input logic clk,
    input logic rst_n,
    output buf_req_t buf_req,
    input buf_rsp_t buf_rsp,
    input logic rd_req_valid,
    output logic rd_req_ready,
    input dma_breq_t rd_req,
    output logic rd_beat_valid,
    input logic rd_beat_ready,
    output dma_brbeat_t rd_beat,
    input logic wr_req_valid,
    output logic wr_req_ready,
    input dma_breq_t wr_req,
    input logic wr_beat_valid,
    output logic wr_beat_ready,
    input dma_bwbeat_t wr_beat,
    input logic md_valid,
    output logic md_ready,
    input dma_mdbeat_t md,
    output logic wr_done_valid,
    input logic wr_done_ready,
    output logic wr_done_err,
    output logic md_done_valid,
    output logic [WalkW-1:0] md_done_walk,
    output logic md_done_err,
    output logic idle
);

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned PageBeats = 64;

  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Regions queue up, one a segment, so that a mover can run ahead
  logic rq_valid;
  logic rq_ready;
  dma_breq_t rq;
  logic [$clog2(QueueDepth+1)-1:0] rq_count;
  logic wq_valid;
  logic wq_ready;
  dma_breq_t wq;
  logic [$clog2(QueueDepth+1)-1:0] wq_count;

  tnv_fifo #(
      .data_t(dma_breq_t),
      .Depth (QueueDepth)
  ) u_rd_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(rd_req_valid),
      .in_ready(rd_req_ready),
      .in_data(rd_req),
      .out_valid(rq_valid),
      .out_ready(rq_ready),
      .out_data(rq),
      .count(rq_count)
  );

  tnv_fifo #(
      .data_t(dma_breq_t),
      .Depth (QueueDepth)
  ) u_wr_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(wr_req_valid),
      .in_ready(wr_req_ready),
      .in_data(wr_req),
      .out_valid(wq_valid),
      .out_ready(wq_ready),
      .out_data(wq),
      .count(wq_count)
  );

  // Read bursts
  logic rd_active;
  logic [BaddrW-1:0] rd_addr;
  logic [BeatsW-1:0] rd_rem;
  logic [6:0] rd_room;
  logic [6:0] rd_burst;
  logic ar_valid_q;
  tnv_buf_ax_t ar_q;
  logic ar_load;

  assign rq_ready = !rd_active;
  assign rd_room  = 7'(PageBeats) - 7'(rd_addr[11:6]);
  assign rd_burst = (rd_rem < BeatsW'(rd_room)) ? 7'(rd_rem) : rd_room;
  assign ar_load  = rd_active && (!ar_valid_q || buf_rsp.ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (rq_valid && rq_ready) rd_active <= (rq.beats != '0);
      else if (ar_load && rd_rem == BeatsW'(rd_burst)) rd_active <= 1'b0;
      if (!ar_valid_q || buf_rsp.ar_ready) ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_valid && rq_ready) begin
      rd_addr <= rq.addr + BaddrW'({rq.skip, 6'b0});
      rd_rem  <= rq.beats;
    end else if (ar_load) begin
      rd_addr <= rd_addr + BaddrW'({rd_burst, 6'b0});
      rd_rem  <= rd_rem - BeatsW'(rd_burst);
    end
    if (ar_load) begin
      ar_q.id <= '0;
      ar_q.addr <= rd_addr;
      ar_q.len <= 8'(rd_burst - 1'b1);
      ar_q.size <= 3'd6;
      ar_q.burst <= AxiBurstIncr;
    end
  end

  // Read data through a skid so that r_ready comes from a flop
  logic skid_in_ready;
  dma_brbeat_t r_in;

  assign r_in = '{data: buf_rsp.r.data, err: buf_rsp.r.resp[1]};

  tnv_skid #(
      .data_t(dma_brbeat_t)
  ) u_r_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buf_rsp.r_valid && out_of_reset),
      .in_ready(skid_in_ready),
      .in_data(r_in),
      .out_valid(rd_beat_valid),
      .out_ready(rd_beat_ready),
      .out_data(rd_beat)
  );

  // Write transfers
  logic wr_active;
  logic [BaddrW-1:0] wr_addr;
  logic [BeatsW-1:0] wr_rem;
  logic [6:0] wr_room;
  logic [6:0] wr_burst;
  logic burst_open;
  logic [6:0] burst_left;
  logic padding;
  logic ending;
  logic aw_valid_q;
  tnv_buf_ax_t aw_q;
  logic w_valid_q;
  tnv_axi_w_t w_q;
  logic w_slot_free;
  logic open_burst;
  logic end_empty;
  logic send_beat;
  logic burst_close;
  logic border_ready;
  logic border_push;
  logic border_bus;
  logic md_open;
  logic md_pending;
  logic md_send;
  logic [DataW-1:0] md_data_q;
  logic [StrbW-1:0] md_strb_q;
  logic [WalkW-1:0] md_walk_q;

  // Metadata beats take the channels only between bursts, ahead of a new one
  assign md_open = HasMeta && md_valid && !burst_open && !md_pending &&
      (!aw_valid_q || buf_rsp.aw_ready) && border_ready;
  assign md_send = md_pending && !aw_valid_q && w_slot_free;
  assign md_ready = md_open;

  assign wq_ready = !wr_active;
  assign wr_room = 7'(PageBeats) - 7'(wr_addr[11:6]);
  assign wr_burst = (wr_rem < BeatsW'(wr_room)) ? 7'(wr_rem) : wr_room;
  assign w_slot_free = !w_valid_q || buf_rsp.w_ready;

  assign open_burst = wr_active && !burst_open && wr_beat_valid && wr_beat.beat &&
      (!aw_valid_q || buf_rsp.aw_ready) && border_ready && !md_open && !md_pending;
  assign end_empty = wr_active && !burst_open && wr_beat_valid && !wr_beat.beat && border_ready &&
      !md_pending;
  assign send_beat = burst_open && !aw_valid_q && w_slot_free && (padding || wr_beat_valid);
  assign burst_close = send_beat && (burst_left == 7'd1);
  assign wr_beat_ready = end_empty || (send_beat && !padding);
  assign border_push = burst_close || end_empty || md_send;
  assign border_bus = burst_close || md_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active <= 1'b0;
      burst_open <= 1'b0;
      burst_left <= '0;
      padding <= 1'b0;
      ending <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      md_pending <= 1'b0;
    end else begin
      if (md_open) md_pending <= 1'b1;
      else if (md_send) md_pending <= 1'b0;

      if (wq_valid && wq_ready) wr_active <= 1'b1;
      else if (end_empty || (burst_close && (ending || (!padding && wr_beat.last)))) begin
        wr_active <= 1'b0;
      end

      if (open_burst) begin
        burst_open <= 1'b1;
        burst_left <= wr_burst;
      end else if (send_beat) begin
        burst_open <= !burst_close;
        burst_left <= burst_left - 1'b1;
      end

      if (send_beat && !padding && wr_beat.last) begin
        padding <= !burst_close;
        ending  <= !burst_close;
      end else if (burst_close) begin
        padding <= 1'b0;
        ending  <= 1'b0;
      end

      if (!aw_valid_q || buf_rsp.aw_ready) aw_valid_q <= open_burst || md_open;
      if (w_slot_free) w_valid_q <= send_beat || md_send;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_valid && wq_ready) begin
      wr_addr <= wq.addr + BaddrW'({wq.skip, 6'b0});
      wr_rem  <= wq.beats;
    end else if (send_beat) begin
      wr_addr <= wr_addr + BaddrW'(64);
      wr_rem  <= wr_rem - 1'b1;
    end
    if (open_burst) begin
      aw_q.id <= '0;
      aw_q.addr <= wr_addr;
      aw_q.len <= 8'(wr_burst - 1'b1);
      aw_q.size <= 3'd6;
      aw_q.burst <= AxiBurstIncr;
    end else if (md_open) begin
      aw_q.id <= '0;
      aw_q.addr <= md.addr;
      aw_q.len <= '0;
      aw_q.size <= 3'd6;
      aw_q.burst <= AxiBurstIncr;
      md_data_q <= md.data;
      md_strb_q <= md.strb;
      md_walk_q <= md.walk;
    end
    if (send_beat) begin
      w_q.data <= padding ? '0 : wr_beat.data;
      w_q.strb <= padding ? '0 : wr_beat.strb;
      w_q.last <= burst_close;
    end else if (md_send) begin
      w_q.data <= md_data_q;
      w_q.strb <= md_strb_q;
      w_q.last <= 1'b1;
    end
  end

  // Write responses in order, a transfer ends at its token. Data bursts
  // count towards the region that follows them, metadata bursts towards the
  // walk they carry.
  typedef struct packed {
    logic bus;
    logic ends;
    logic meta;
    logic [WalkW-1:0] walk;
  } border_t;

  border_t border_in;
  border_t border_head;
  logic border_valid;
  logic border_pop;
  logic [$clog2(OrderDepth+1)-1:0] border_count;
  logic ends_now;

  assign ends_now  = !md_send && (end_empty || ending || (!padding && wr_beat.last));
  assign border_in = '{bus: border_bus, ends: ends_now, meta: md_send, walk: md_walk_q};

  tnv_fifo #(
      .data_t(border_t),
      .Depth (OrderDepth)
  ) u_border (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(border_push),
      .in_ready(border_ready),
      .in_data(border_in),
      .out_valid(border_valid),
      .out_ready(border_pop),
      .out_data(border_head),
      .count(border_count)
  );

  logic bq_valid;
  logic bq_pop;
  logic bq_err;
  logic bq_in_ready;
  logic [$clog2(OrderDepth+1)-1:0] bq_count;
  logic xfer_err;
  logic retire;

  tnv_fifo #(
      .data_t(logic),
      .Depth (OrderDepth)
  ) u_bq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(buf_rsp.b_valid && out_of_reset),
      .in_ready(bq_in_ready),
      .in_data(buf_rsp.b.resp[1]),
      .out_valid(bq_valid),
      .out_ready(bq_pop),
      .out_data(bq_err),
      .count(bq_count)
  );

  always_comb begin
    retire = 1'b0;
    if (border_valid) begin
      if (border_head.bus) retire = bq_valid && (!border_head.ends || wr_done_ready);
      else retire = wr_done_ready;
    end
  end
  assign bq_pop = retire && border_head.bus;
  assign border_pop = retire;
  assign wr_done_valid = border_valid && border_head.ends && (!border_head.bus || bq_valid);
  assign wr_done_err = xfer_err || (border_head.bus && bq_err);

  // Metadata responses are always taken
  assign md_done_valid = border_valid && border_head.meta && bq_valid;
  assign md_done_walk = border_head.walk;
  assign md_done_err = bq_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_err <= 1'b0;
    end else if (retire && !border_head.meta) begin
      xfer_err <= border_head.ends ? 1'b0 : (xfer_err || bq_err);
    end
  end

  assign idle = (rq_count == '0) && (wq_count == '0) && (border_count == '0) && (bq_count == '0) &&
      !rd_active && !ar_valid_q && !wr_active && !aw_valid_q && !w_valid_q && !md_pending;

  always_comb begin
    buf_req = '0;
    buf_req.ar_valid = ar_valid_q;
    buf_req.ar = ar_q;
    buf_req.r_ready = skid_in_ready && out_of_reset;
    buf_req.aw_valid = aw_valid_q;
    buf_req.aw = aw_q;
    buf_req.w_valid = w_valid_q;
    buf_req.w = w_q;
    buf_req.b_ready = out_of_reset;
  end

`ifndef SYNTHESIS
  tnv_wlast_check u_wlast_check (
      .clk(clk),
      .rst_n(rst_n),
      .aw_take(buf_req.aw_valid && buf_rsp.aw_ready),
      .aw_len(buf_req.aw.len),
      .w_valid(buf_req.w_valid),
      .w_take(buf_req.w_valid && buf_rsp.w_ready),
      .w_last(buf_req.w.last)
  );

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_req.ar_valid && !buf_rsp.ar_ready |=> buf_req.ar_valid && $stable(
      buf_req.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_req.aw_valid && !buf_rsp.aw_ready |=> buf_req.aw_valid && $stable(
      buf_req.aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_req.w_valid && !buf_rsp.w_ready |=> buf_req.w_valid && $stable(
      buf_req.w
  ));
  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_req.ar_valid |-> 32'(buf_req.ar.addr[11:6]) + 32'(buf_req.ar.len) < 64) and
      (buf_req.aw_valid |-> 32'(buf_req.aw.addr[11:6]) + 32'(buf_req.aw.len) < 64));
  a_beats_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) send_beat |-> wr_rem != '0);
  a_md_between_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) md_send |-> !burst_open && !send_beat);
  a_md_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      md_valid && !md_ready |=> md_valid && $stable(
      md
  ));
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) buf_rsp.b_valid |-> bq_in_ready);
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid && !wr_done_ready |=> wr_done_valid && $stable(
      wr_done_err
  ));
  a_md_burst_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      border_valid && border_head.meta |-> border_head.bus && !border_head.ends);
  a_md_done_retires :
  assert property (@(posedge clk) disable iff (!rst_n) md_done_valid |-> retire && !wr_done_valid);
`endif

endmodule
