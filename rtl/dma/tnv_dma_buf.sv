// Data buffer port.
// Reads for the buffer-to-host mover are cut at 4 KiB into bursts on ID 0 and
// return in order. Writes from the host-to-buffer mover are collected in a RAM
// of two whole bursts, and a burst's AW goes out only once its last beat is in,
// so a stay that is closed early sends a burst cut to the beats it wrote.
// With metadata writes (enterprise build) a metadata beat enters the same RAM
// as a burst of one between data bursts, and its response goes back on its own
// with the beat's walk, since a parked stay's metadata can be written after
// that stay's region has ended. The end of each transfer reports it once all
// of its write responses are back.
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

  // Write transfers are collected a burst at a time
  localparam int unsigned BufBeats = 2 * PageBeats;
  localparam int unsigned BufAddrW = $clog2(BufBeats);
  localparam int unsigned BufPtrW = BufAddrW + 1;
  localparam int unsigned BurstDepth = 8;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned EndCountW = $clog2(BurstDepth + OrderDepth + 2);

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
  } wr_word_t;

  typedef struct packed {
    logic [BaddrW-1:0] addr;
    logic [6:0] beats;
    logic ends;
    logic meta;
    logic [WalkW-1:0] walk;
  } wr_burst_t;

  logic wr_active;
  logic [BaddrW-1:0] wr_addr;
  logic [BeatsW-1:0] wr_rem;
  logic [BaddrW-1:0] fill_addr;
  logic [6:0] fill_beats;
  logic [BufPtrW-1:0] wr_ptr;
  logic [BufPtrW-1:0] rd_ptr;
  logic [BufPtrW-1:0] used;
  logic fill_room;
  logic fill_take;
  logic fill_beat;
  logic fill_close;
  logic md_take;
  logic burst_room;
  logic burst_push;
  wr_burst_t burst_in;
  wr_burst_t data_burst;
  wr_burst_t md_burst;
  logic ram_we;
  wr_word_t ram_wdata;

  assign wq_ready = !wr_active;
  assign used = wr_ptr - rd_ptr;
  assign fill_room = (used != BufPtrW'(BufBeats)) && burst_room;

  // A metadata beat goes in as a burst of one between data bursts, and it
  // comes first there, since a parked stay can leave metadata beats queued
  // that must not wait behind another walk's burst. It also waits until every
  // transfer end taken before it has been reported, because the mover counts
  // a walk's metadata writes from hand-off and a walk can start its next
  // transfer while the end of the one before is still held here.
  logic [EndCountW-1:0] ends_held;

  assign md_take = HasMeta && md_valid && (fill_beats == '0) && fill_room && (ends_held == '0);
  assign md_ready = md_take;
  assign wr_beat_ready = wr_active && fill_room && !(HasMeta && md_valid && (fill_beats == '0));
  assign fill_take = wr_beat_valid && wr_beat_ready;
  assign fill_beat = fill_take && wr_beat.beat;

  // A data burst is complete at the transfer's last item, at the end of the
  // region or at a 4 KiB boundary. A park closes a stay with an item that
  // carries no beat, so the burst is cut to the beats already in.
  assign fill_close = fill_take &&
      (wr_beat.last || (wr_beat.beat && (wr_rem == BeatsW'(1) || wr_addr[11:6] == 6'd63)));
  assign data_burst = '{
          addr: (fill_beats == '0) ? wr_addr : fill_addr,
          beats: fill_beats + 7'(wr_beat.beat),
          ends: wr_beat.last,
          meta: 1'b0,
          walk: '0
      };
  assign md_burst = '{addr: md.addr, beats: 7'd1, ends: 1'b0, meta: 1'b1, walk: md.walk};
  assign burst_push = fill_close || md_take;
  assign burst_in = md_take ? md_burst : data_burst;
  assign ram_we = fill_beat || md_take;
  assign ram_wdata = md_take ?
      '{data: md.data, strb: md.strb} :
      '{data: wr_beat.data, strb: wr_beat.strb};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active <= 1'b0;
      fill_beats <= '0;
      wr_ptr <= '0;
    end else begin
      if (wq_valid && wq_ready) wr_active <= 1'b1;
      else if (fill_take && wr_beat.last) wr_active <= 1'b0;

      if (fill_close) fill_beats <= '0;
      else if (fill_beat) fill_beats <= fill_beats + 1'b1;

      if (ram_we) wr_ptr <= wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wq_valid && wq_ready) begin
      wr_addr <= wq.addr + BaddrW'({wq.skip, 6'b0});
      wr_rem  <= wq.beats;
    end else if (fill_beat) begin
      wr_addr <= wr_addr + BaddrW'(64);
      wr_rem  <= wr_rem - 1'b1;
    end
    if (fill_beat && fill_beats == '0) fill_addr <= wr_addr;
  end

  // Complete bursts in mover order. A data burst with no beat only ends its
  // transfer.
  logic burst_valid;
  logic burst_pop;
  wr_burst_t burst_head;
  logic [$clog2(BurstDepth+1)-1:0] burst_count;

  tnv_fifo #(
      .data_t(wr_burst_t),
      .Depth (BurstDepth)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(burst_push),
      .in_ready(burst_room),
      .in_data(burst_in),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data(burst_head),
      .count(burst_count)
  );

  // Beats through registered reads
  logic ram_read;
  logic read_q;
  wr_word_t ram_rdata;
  logic prefetch_ready;
  logic prefetch_valid;
  logic prefetch_pop;
  wr_word_t prefetch_head;
  logic [PrefetchCountW-1:0] prefetch_count;

  assign ram_read = (used != '0) && (32'(prefetch_count) + 32'(read_q) < PrefetchDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      read_q <= 1'b0;
    end else begin
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      read_q <= ram_read;
    end
  end

  tnv_ram_1r1w #(
      .Depth(BufBeats),
      .Width($bits(wr_word_t))
  ) u_wr_ram (
      .clk(clk),
      .re(ram_read),
      .raddr(rd_ptr[BufAddrW-1:0]),
      .rdata(ram_rdata),
      .we(ram_we),
      .waddr(wr_ptr[BufAddrW-1:0]),
      .wdata(ram_wdata)
  );

  tnv_fifo #(
      .data_t(wr_word_t),
      .Depth (PrefetchDepth)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(read_q),
      .in_ready(prefetch_ready),
      .in_data(ram_rdata),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_pop),
      .out_data(prefetch_head),
      .count(prefetch_count)
  );

  // Write bursts
  logic burst_open;
  logic [6:0] burst_left;
  logic burst_ends;
  logic burst_meta;
  logic [WalkW-1:0] burst_walk;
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

  assign w_slot_free = !w_valid_q || buf_rsp.w_ready;
  assign open_burst = !burst_open && burst_valid && (burst_head.beats != '0) &&
      (!aw_valid_q || buf_rsp.aw_ready) && border_ready;
  assign end_empty = !burst_open && burst_valid && (burst_head.beats == '0) && border_ready;
  assign burst_pop = open_burst || end_empty;
  assign send_beat = burst_open && !aw_valid_q && w_slot_free && prefetch_valid;
  assign prefetch_pop = send_beat;
  assign burst_close = send_beat && (burst_left == 7'd1);
  assign border_push = burst_close || end_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open <= 1'b0;
      burst_left <= '0;
      burst_ends <= 1'b0;
      burst_meta <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (open_burst) begin
        burst_open <= 1'b1;
        burst_left <= burst_head.beats;
        burst_ends <= burst_head.ends;
        burst_meta <= burst_head.meta;
      end else if (send_beat) begin
        burst_open <= !burst_close;
        burst_left <= burst_left - 1'b1;
      end

      if (!aw_valid_q || buf_rsp.aw_ready) aw_valid_q <= open_burst;
      if (w_slot_free) w_valid_q <= send_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (open_burst) begin
      aw_q.id <= '0;
      aw_q.addr <= burst_head.addr;
      aw_q.len <= 8'(burst_head.beats - 1'b1);
      aw_q.size <= 3'd6;
      aw_q.burst <= AxiBurstIncr;
      burst_walk <= burst_head.walk;
    end
    if (send_beat) begin
      w_q.data <= prefetch_head.data;
      w_q.strb <= prefetch_head.strb;
      w_q.last <= burst_close;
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

  assign ends_now = end_empty || (burst_ends && !burst_meta);
  assign border_in = '{
          bus: burst_close,
          ends: ends_now,
          meta: burst_meta && burst_close,
          walk: burst_walk
      };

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

  // Transfer ends between the fill and their report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_held <= '0;
    end else begin
      ends_held <= ends_held + EndCountW'(fill_take && wr_beat.last) -
          EndCountW'(retire && border_head.ends);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_err <= 1'b0;
    end else if (retire && !border_head.meta) begin
      xfer_err <= border_head.ends ? 1'b0 : (xfer_err || bq_err);
    end
  end

  assign idle = (rq_count == '0) && (wq_count == '0) && (border_count == '0) && (bq_count == '0) &&
      !rd_active && !ar_valid_q && !wr_active && (burst_count == '0) && (used == '0) && !read_q &&
      !prefetch_valid && !burst_open && !aw_valid_q && !w_valid_q;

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
  assert property (@(posedge clk) disable iff (!rst_n) fill_beat |-> wr_rem != '0);
  a_beat_has_byte :
  assert property (@(posedge clk) disable iff (!rst_n) buf_req.w_valid |-> buf_req.w.strb != '0);
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> prefetch_ready);
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used <= BufPtrW'(BufBeats));
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_close |-> 32'(burst_in.addr[11:6]) + 32'(burst_in.beats) <= 64);
  a_md_between_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) md_take |-> fill_beats == '0 && !fill_take);
  a_ends_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retire && border_head.ends |-> ends_held != '0) and
      (32'(ends_held) <= BurstDepth + OrderDepth + 1));
  a_md_burst_of_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_burst && burst_head.meta |-> burst_head.beats == 7'd1 && !burst_head.ends);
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
