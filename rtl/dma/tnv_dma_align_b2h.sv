// Byte aligner from the logical stream to host lanes.
// Segments are scheduled one host beat at a time. Each host beat needs the
// logical bytes from the fill position onward, which may span the two oldest
// beats of a four-beat window, so the two are combined by lane first and then
// rotated once. At the end of a transfer the logical beats still unused are
// dropped, and only then is the transfer's last beat marked, so that a
// transfer that ended early is not reported while its buffer reads return.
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
  logic win_pop;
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
      if (win_pop) win_rd <= win_rd + 1'b1;
      win_count <= win_count + 3'(win_push) - 3'(win_pop);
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
  logic [BeatsW-1:0] beats_left;
  logic draining;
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
  logic drop;
  logic drain_more;
  logic closing;
  logic finish_q;
  logic bucket_q;

  assign room = 7'd64 - 7'(lane);
  assign count = (rem < LenW'(room)) ? 7'(rem) : room;
  assign total = 7'(fill) + count;
  assign need_next = total > 7'd64;
  assign use_up = total >= 7'd64;
  assign have_data = (count == '0) || (win_count >= (need_next ? 3'd2 : 3'd1));
  assign step = seg_active && !draining && have_data && s1_free;
  assign seg_done = step && (LenW'(count) == rem);
  assign drop = draining && (beats_left != '0) && (win_count != '0);
  assign drain_more = (beats_left != BeatsW'(use_up));
  assign closing = draining && s1_free && ((beats_left == '0) || (beats_left == BeatsW'(1) && drop));
  assign win_pop = (step && use_up) || drop;
  assign seg_ready = !seg_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_active <= 1'b0;
      draining <= 1'b0;
      fill <= '0;
      beats_left <= '0;
    end else begin
      if (seg_valid && seg_ready) begin
        seg_active <= 1'b1;
        if (seg.start) begin
          fill <= '0;
          beats_left <= seg.xfer_beats;
        end
      end else if (step) begin
        fill <= total[5:0];
        beats_left <= beats_left - BeatsW'(use_up);
        if (seg_done) begin
          draining   <= finish_q && drain_more;
          seg_active <= finish_q && drain_more;
        end
      end else if (draining) begin
        beats_left <= beats_left - BeatsW'(drop);
        if (closing) begin
          draining <= 1'b0;
          seg_active <= 1'b0;
          fill <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seg_valid && seg_ready) begin
      lane <= seg.lane;
      rem <= seg.len;
      finish_q <= seg.finish;
      bucket_q <= seg.bucket;
    end else if (step) begin
      lane <= '0;
      rem  <= rem - LenW'(count);
    end
  end

  // Combine the two beats by lane, then rotate
  logic [DataW-1:0] s1_data;
  logic [5:0] s1_shift;
  logic [StrbW-1:0] s1_strb;
  logic s1_bucket;
  logic s1_seg_last;
  logic s1_finish;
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
    else if (s1_free) s1_valid <= step || closing;
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < StrbW; i++) begin
        s1_data[8*i+:8] <= from_cur[i] ? cur.data[8*i+:8] : nxt.data[8*i+:8];
      end
      s1_shift <= lane - fill;
      s1_strb <= lane_range(7'(lane), 7'(lane) + count);
      s1_bucket <= bucket_q;
      s1_seg_last <= seg_done;
      s1_finish <= seg_done && finish_q && !drain_more;
      s1_err <= (count != '0) && (cur.err || (need_next && nxt.err));
    end else if (closing) begin
      s1_strb <= '0;
      s1_bucket <= 1'b1;
      s1_seg_last <= 1'b1;
      s1_finish <= 1'b1;
      s1_err <= 1'b0;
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
      out_q.seg_last <= s1_seg_last;
      out_q.finish <= s1_finish;
      out_q.err <= s1_err;
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_q;

`ifndef SYNTHESIS
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_count <= 3'(WinDepth));
  a_pop_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) win_pop |-> win_count != '0);
  a_beats_cover_segment :
  assert property (@(posedge clk) disable iff (!rst_n) step && use_up |-> beats_left != '0);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
`endif

endmodule
