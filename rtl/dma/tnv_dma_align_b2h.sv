// Byte aligner from the logical stream to host lanes.
// Segments are scheduled one host beat at a time. Each host beat needs the
// logical bytes from the fill position onward, which may span the two oldest
// beats of a four-beat window, so the two are combined by lane first and then
// rotated once. Every segment reads its own buffer region, which starts at the
// segment's fill lane, and its last one or two beats leave the window with
// its last host beat.
module tnv_dma_align_b2h
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seg_valid,
    output logic seg_ready,
    input dma_bseg_t seg,
    input logic in_valid,
    output logic in_ready,
    input dma_brbeat_t in_beat,
    output logic out_valid,
    input logic out_ready,
    output dma_obeat_t out_beat
);

  localparam int unsigned WinDepth = 4;

  // Window of logical beats
  dma_brbeat_t win[WinDepth];
  logic [1:0] win_rd;
  logic [1:0] win_wr;
  logic [2:0] win_count;
  logic win_push;
  logic [1:0] win_pops;
  dma_brbeat_t cur;
  dma_brbeat_t nxt;

  assign in_ready = (win_count != 3'(WinDepth));
  assign win_push = in_valid && in_ready;
  assign cur = win[win_rd];
  assign nxt = win[win_rd+1'b1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd <= '0;
      win_wr <= '0;
      win_count <= '0;
    end else begin
      if (win_push) win_wr <= win_wr + 1'b1;
      win_rd <= win_rd + win_pops;
      win_count <= win_count + 3'(win_push) - 3'(win_pops);
    end
  end

  always_ff @(posedge clk) begin
    if (win_push) win[win_wr] <= in_beat;
  end

  // Host beat schedule
  logic seg_active;
  logic [5:0] lane;
  logic [LenW-1:0] rem;
  logic [5:0] fill;
  logic s1_valid;
  logic s1_free;
  logic [6:0] room;
  logic [6:0] count;
  logic [6:0] total;
  logic need_next;
  logic use_up;
  logic have_data;
  logic step;
  logic seg_done;
  logic has_region;
  logic start_q;
  logic first_step;
  logic finish_q;
  logic bucket_q;
  logic [WalkW-1:0] walk_q;

  assign room = 7'd64 - 7'(lane);
  assign count = (rem < LenW'(room)) ? 7'(rem) : room;
  assign total = 7'(fill) + count;
  assign need_next = total > 7'd64;
  assign use_up = total >= 7'd64;
  assign have_data = (count == '0) || (win_count >= (need_next ? 3'd2 : 3'd1));
  assign step = seg_active && have_data && s1_free;
  assign seg_done = step && (LenW'(count) == rem);
  assign has_region = (count != '0);
  assign seg_ready = !seg_active;

  // The segment's last step also drops what is left of its region
  always_comb begin
    win_pops = '0;
    if (step && has_region) begin
      if (seg_done) win_pops = need_next ? 2'd2 : 2'd1;
      else win_pops = 2'(use_up);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_active <= 1'b0;
      fill <= '0;
    end else begin
      if (seg_valid && seg_ready) begin
        seg_active <= 1'b1;
        fill <= (seg.len == '0) ? '0 : seg.fill;
      end else if (step) begin
        fill <= total[5:0];
        if (seg_done) seg_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid && seg_ready) begin
      lane <= seg.lane;
      rem <= seg.len;
      start_q <= seg.start;
      first_step <= 1'b1;
      finish_q <= seg.finish;
      bucket_q <= seg.bucket;
      walk_q <= seg.walk;
    end else if (step) begin
      lane <= '0;
      rem  <= rem - LenW'(count);
      first_step <= 1'b0;
    end
  end

  // Combine the two beats by lane, then rotate
  logic [DataW-1:0] s1_data;
  logic [5:0] s1_shift;
  logic [StrbW-1:0] s1_strb;
  logic s1_bucket;
  logic s1_start;
  logic s1_seg_last;
  logic s1_finish;
  logic [WalkW-1:0] s1_walk;
  logic s1_err;
  logic [StrbW-1:0] from_cur;
  logic out_valid_q;
  dma_obeat_t out_q;
  logic out_free;

  assign from_cur = lane_range(7'(fill), 7'd64);
  assign out_free = !out_valid_q || out_ready;
  assign s1_free  = !s1_valid || out_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_free) s1_valid <= step;
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < StrbW; i++) begin
        s1_data[8*i+:8] <= from_cur[i] ? cur.data[8*i+:8] : nxt.data[8*i+:8];
      end
      s1_shift <= lane - fill;
      s1_strb <= lane_range(7'(lane), 7'(lane) + count);
      s1_bucket <= bucket_q;
      s1_start <= start_q && first_step;
      s1_seg_last <= seg_done;
      s1_finish <= seg_done && finish_q;
      s1_walk <= walk_q;
      s1_err <= has_region && (cur.err || (need_next && nxt.err));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid_q <= 1'b0;
    else if (out_free) out_valid_q <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (out_free && s1_valid) begin
      out_q.data <= rotate_lanes(s1_data, s1_shift);
      out_q.strb <= s1_strb;
      out_q.bucket <= s1_bucket;
      out_q.start <= s1_start;
      out_q.seg_last <= s1_seg_last;
      out_q.finish <= s1_finish;
      out_q.walk <= s1_walk;
      out_q.err <= s1_err;
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_q;

`ifndef SYNTHESIS
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_count <= 3'(WinDepth));
  a_pop_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(win_pops) <= win_count);
  a_no_region_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) step && !has_region |-> win_pops == '0);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
`endif

endmodule
