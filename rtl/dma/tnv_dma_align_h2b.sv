// Byte aligner from host lanes to the logical stream.
// The first stage works out the shift and the lane masks from the fill level,
// the second rotates the beat and merges it into the partial logical beat,
// sending the beat once it is full or at the segment's end. Each segment is
// its own buffer region and starts at the lane of its first buffer byte, so
// nothing carries over from one segment to the next.
module tnv_dma_align_h2b
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input dma_hbeat_t in_beat,
    output logic out_valid,
    input logic out_ready,
    output dma_bwbeat_t out_beat
);

  // Control stage
  logic [5:0] fill;
  logic [5:0] low;
  logic [6:0] total;
  logic s1_valid;
  logic s1_take;
  logic [DataW-1:0] s1_data;
  logic [5:0] s1_shift;
  logic [StrbW-1:0] s1_mask_now;
  logic [StrbW-1:0] s1_mask_next;
  logic [6:0] s1_total;
  logic [5:0] s1_low;
  logic s1_flush;
  logic [5:0] fill_base;
  logic [5:0] low_base;

  assign fill_base = in_beat.start ? in_beat.start_lane : fill;
  assign low_base = in_beat.start ? in_beat.start_lane : low;
  assign total = 7'(fill_base) + in_beat.byte_count;
  assign in_ready = !s1_valid || s1_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      fill <= '0;
      low <= '0;
    end else if (in_ready) begin
      s1_valid <= in_valid;
      if (in_valid) begin
        fill <= in_beat.flush ? '0 : total[5:0];
        low  <= (in_beat.flush || total >= 7'd64) ? '0 : low_base;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready && in_valid) begin
      s1_data <= in_beat.data;
      s1_shift <= fill_base - in_beat.first_byte;
      s1_mask_now <= lane_range(7'(fill_base), (total > 7'd64) ? 7'd64 : total);
      s1_mask_next <= lane_range(7'd0, (total > 7'd64) ? total - 7'd64 : 7'd0);
      s1_total <= total;
      s1_low <= low_base;
      s1_flush <= in_beat.flush;
    end
  end

  // Rotate and merge
  logic [DataW-1:0] rotated;
  logic [DataW-1:0] merged;
  logic [DataW-1:0] acc;
  logic tail_pending;
  logic [6:0] tail_bytes;
  logic slot_free;
  logic emit_full;
  logic emit_flush;
  logic out_valid_q;
  dma_bwbeat_t out_q;

  assign rotated = rotate_lanes(s1_data, s1_shift);
  for (genvar i = 0; i < StrbW; i++) begin : g_merge
    assign merged[8*i+:8] = s1_mask_now[i] ? rotated[8*i+:8] : acc[8*i+:8];
  end

  assign slot_free = !out_valid_q || out_ready;
  assign s1_take = slot_free && !tail_pending;
  assign emit_full = s1_valid && (s1_total >= 7'd64);
  assign emit_flush = s1_valid && s1_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      tail_pending <= 1'b0;
    end else if (slot_free) begin
      if (tail_pending) begin
        out_valid_q  <= 1'b1;
        tail_pending <= 1'b0;
      end else begin
        out_valid_q  <= emit_full || emit_flush;
        tail_pending <= emit_flush && (s1_total > 7'd64);
      end
    end
  end

  // A segment end with no byte gathered sends an item without a beat, which
  // ends the buffer region
  always_ff @(posedge clk) begin
    if (slot_free) begin
      if (tail_pending) begin
        out_q.data <= acc;
        out_q.strb <= lane_range(7'd0, tail_bytes);
        out_q.beat <= 1'b1;
        out_q.last <= 1'b1;
      end else if (s1_valid) begin
        out_q.data <= merged;
        out_q.strb <= lane_range(7'(s1_low), (s1_total > 7'd64) ? 7'd64 : s1_total);
        out_q.beat <= (s1_total != 7'(s1_low));
        out_q.last <= s1_flush && (s1_total <= 7'd64);
        tail_bytes <= s1_total - 7'd64;
        if (emit_full) begin
          for (int i = 0; i < StrbW; i++) begin
            if (s1_mask_next[i]) acc[8*i+:8] <= rotated[8*i+:8];
          end
        end else begin
          acc <= merged;
        end
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_beat  = out_q;

`ifndef SYNTHESIS
  a_in_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_beat.byte_count <= 7'd64 &&
      7'(in_beat.first_byte) + in_beat.byte_count <= 7'd64);
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && in_beat.start |-> fill == '0 && low == '0);
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));
`endif

endmodule
