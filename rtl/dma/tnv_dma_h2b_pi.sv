// Protection stage of the host-to-buffer mover (enterprise build).
// The aligner's segment beats are joined into one host stream per walk and
// fed to tnv_pi, whose data beats go to the buffer as one region a stay and
// whose metadata beats are written one at a time. When the next segment
// belongs to another walk, we park the unit, keep its state and the partly
// joined beat in a RAM word of the walk, and restore them when the walk comes
// back. Each stay ends its region, and the last one carries the unit's result.
// A walk error can end the stream with the region's burst still open, so the
// region is closed first and the result goes with an empty region behind the
// metadata writes.
// Separate metadata with PI passes the unit as plain bytes and is checked
// against the guards that tnv_dma_h2b_sep keeps from the walk's data.
module tnv_dma_h2b_pi
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_ENTERPRISE
) (
    input logic clk,
    input logic rst_n,
    input logic info_valid,
    output logic info_ready,
    input dma_pseg_t info,
    input logic stat_valid,
    output logic stat_ready,
    input tnv_status_t stat,
    input logic in_valid,
    output logic in_ready,
    input dma_bwbeat_t in_beat,
    output logic breq_valid,
    input logic breq_ready,
    output dma_breq_t breq,
    output logic bw_valid,
    input logic bw_ready,
    output dma_bwbeat_t bw_beat,
    output logic md_valid,
    input logic md_ready,
    output dma_mdbeat_t md,
    output logic visit_valid,
    input logic visit_ready,
    output dma_visit_t visit,
    output logic idle
);

  localparam int unsigned NumWalks = 1 << WalkW;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned MetaDepth = 4;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    tnv_pi_state_t pi;
    tnv_pi_guard_state_t guard;
  } saved_t;

  typedef enum logic [3:0] {
    Idle,
    Start,
    Load,
    Restore,
    Region,
    Run,
    Drain,
    Park,
    Finish,
    Close,
    Settle,
    Seal
  } state_e;

  // Aligner beats enter from a register, so that the ready back into the
  // aligner is a flop
  logic beat_valid;
  logic beat_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // an item without a beat has no strobe either
  dma_bwbeat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  tnv_skid #(
      .data_t(dma_bwbeat_t)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data(beat)
  );

  // Segment records and statuses, in aligner order
  logic info_head_valid;
  logic info_head_ready;
  dma_pseg_t info_head;
  logic head_valid;
  logic head_pop;
  dma_pseg_t head;
  logic [$clog2(InfoDepth+1)-1:0] head_count;
  logic status_valid;
  tnv_status_t status_head;
  logic [$clog2(InfoDepth+1)-1:0] status_count;

  tnv_fifo #(
      .data_t(dma_pseg_t),
      .Depth (InfoDepth)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(info_valid),
      .in_ready(info_ready),
      .in_data(info),
      .out_valid(info_head_valid),
      .out_ready(info_head_ready),
      .out_data(info_head),
      .count(head_count)
  );

  // The record in use comes from a register, off the queue's read mux
  tnv_skid #(
      .data_t(dma_pseg_t)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(info_head_valid),
      .in_ready(info_head_ready),
      .in_data(info_head),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head)
  );

  tnv_fifo #(
      .data_t(tnv_status_t),
      .Depth (InfoDepth)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(stat_valid),
      .in_ready(stat_ready),
      .in_data(stat),
      .out_valid(status_valid),
      .out_ready(head_pop),
      .out_data(status_head),
      .count(status_count)
  );

  // Stay of the current walk
  state_e state_q;
  logic seg_open_q;
  logic [WalkW-1:0] cur_walk_q;
  logic [TagW-1:0] cur_tag_q;
  logic cur_first_q;
  logic cur_last_q;
  logic cur_meta_q;
  logic cur_sep_q;
  tnv_pi_ctl_t cur_ctl_q;
  logic [BaddrW-1:0] cur_buf_addr_q;
  logic [RegionW-1:0] cur_data_beats_q;
  logic [RegionW-1:0] cur_meta_beats_q;
  tnv_status_t cur_status_q;
  tnv_status_t pi_status_q;
  logic pi_done_q;
  logic park_q;
  logic tail_q;
  logic [NumWalks-1:0] saved_q;
  logic [WalkW-1:0] load_walk_q;
  logic [DataW-1:0] part_data_q;
  logic [StrbW-1:0] part_strb_q;
  logic [RegionW-1:0] out_count_q[NumWalks];
  logic [RegionW-1:0] md_count_q[NumWalks];

  // tnv_pi ports
  logic pi_start_valid;
  logic pi_start_ready;
  tnv_pi_cmd_t pi_start;
  logic pi_in_valid;
  logic pi_in_ready;
  tnv_pi_beat_t pi_in;
  logic pi_out_valid;
  logic pi_out_ready;
  logic pi_md_valid;
  logic pi_md_ready;
  logic pi_done_valid;
  logic pi_done_ready;
  // The stay's end, not the unit's last flags, closes a region, and the
  // status alone goes to the back end
  /* verilator lint_off UNUSEDSIGNAL */
  tnv_pi_beat_t pi_out;
  tnv_pi_beat_t pi_md;
  tnv_pi_done_t pi_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pi_quiet;
  tnv_pi_state_t pi_state;
  logic pi_restore_valid;
  logic pi_restore_ready;

  // Guards and checks of separate metadata
  logic sep;
  logic tap_valid;
  logic guard_load;
  logic sep_failed;
  tnv_status_t sep_status;
  tnv_pi_guard_state_t guard_state;
  logic sep_busy;

  // Saved walks
  saved_t save_word;
  saved_t load_word;
  logic save_we;
  logic save_we_q;
  logic [WalkW-1:0] save_walk_q;
  logic load_re;

  assign save_word = '{data: part_data_q, strb: part_strb_q, pi: pi_state, guard: guard_state};

  tnv_ram_1r1w #(
      .Depth(NumWalks),
      .Width($bits(saved_t))
  ) u_saved (
      .clk(clk),
      .re(load_re),
      .raddr(load_walk_q),
      .rdata(load_word),
      .we(save_we_q),
      .waddr(save_walk_q),
      .wdata(save_word)
  );

  // A new segment either continues the stay or ends it
  logic new_seg;
  logic other_walk;
  logic resume;
  logic hidden;
  tnv_pi_ctl_t start_ctl;

  assign new_seg = beat_valid && !seg_open_q;
  assign other_walk = new_seg && head.walk != cur_walk_q;
  assign resume = saved_q[head.walk] && !head.first;
  assign hidden = pract_hides_pi(head.ctl.lbaf, head.ctl.pract);
  assign sep = (head.ctl.lbaf.pi_type != 3'd0) && !head.ctl.lbaf.extended && !hidden &&
      (head.ctl.lbaf.ms == 5'd8 || head.ctl.lbaf.ms == 5'd16) && !head.err;

  // Only extended blocks and PRACT with MS 8 pass through the unit's checks.
  // Separate metadata and its data move as plain bytes, and the guard store
  // below checks them.
  always_comb begin
    start_ctl = head.ctl;
    if (head.meta || head.err || !(head.ctl.lbaf.extended || hidden)) begin
      start_ctl.lbaf.ms = '0;
      start_ctl.lbaf.pi_type = '0;
    end
  end

  assign pi_start_valid = (state_q == Start);
  assign pi_start = '{to_buffer: 1'b1, ctl: start_ctl, lba: start_ctl.lba};
  assign pi_restore_valid = (state_q == Restore);
  assign load_re = (state_q == Load);

  // Join
  logic [DataW-1:0] merged_data;
  logic [StrbW-1:0] merged_strb;
  logic emit;
  logic consume;

  for (genvar i = 0; i < StrbW; i++) begin : g_join
    assign merged_data[8*i+:8] = beat.strb[i] ? beat.data[8*i+:8] : part_data_q[8*i+:8];
  end
  assign merged_strb = part_strb_q | beat.strb;
  assign emit = merged_strb[StrbW-1] || (beat.last && head.stream_end);
  logic join_valid;
  logic join_ready;
  tnv_pi_beat_t join_beat;

  assign beat_ready = (state_q == Run) && head_valid && !other_walk && (!emit || join_ready) &&
      (!beat.last || status_valid);
  assign consume = beat_valid && beat_ready;
  assign head_pop = consume && beat.last;
  assign join_valid = (state_q == Run) && head_valid && beat_valid && !other_walk && emit &&
      (!beat.last || status_valid);
  assign join_beat = '{data: merged_data, strb: merged_strb, last: beat.last && head.stream_end};

  // Joined beats enter the unit from a register. A stay is parked only once
  // this register has drained into the unit, since a parked unit takes none.
  logic join_held;

  tnv_skid #(
      .data_t(tnv_pi_beat_t)
  ) u_join (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(join_valid),
      .in_ready(join_ready),
      .in_data(join_beat),
      .out_valid(pi_in_valid),
      .out_ready(pi_in_ready),
      .out_data(pi_in)
  );

  assign join_held = pi_in_valid;

  // Output side: data beats to the stay's region, metadata beats one by one
  logic out_take;
  logic md_push;
  logic md_room;
  logic [$clog2(MetaDepth+1)-1:0] md_count;
  logic end_base;
  logic end_ready;
  logic region_full;
  logic stay_end;
  dma_mdbeat_t md_in;
  logic [RegionW-1:0] md_beat_index;

  assign out_take = pi_out_valid && pi_out_ready;
  assign pi_out_ready = (pi_out.strb == '0) || bw_ready;
  assign pi_md_ready = md_room;
  assign md_push = pi_md_valid && md_room;
  assign md_beat_index = cur_data_beats_q + md_count_q[cur_walk_q];
  assign md_in = '{
          walk: cur_walk_q,
          addr: cur_buf_addr_q + BaddrW'({md_beat_index, 6'b0}),
          data: pi_md.data,
          strb: pi_md.strb
      };

  tnv_fifo #(
      .data_t(dma_mdbeat_t),
      .Depth (MetaDepth)
  ) u_md (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(pi_md_valid),
      .in_ready(md_room),
      .in_data(md_in),
      .out_valid(md_valid),
      .out_ready(md_ready),
      .out_data(md),
      .count(md_count)
  );

  // A stay ends with an item without a beat once the unit has nothing left.
  // A parked stay may leave metadata beats queued, since they can only go
  // out once its open burst is padded, while the last stay of a transfer
  // waits for them so that the transfer ends after its metadata writes.
  logic close_final_q;

  // The unit's quiet is taken from a flop. Nothing enters the unit while a
  // stay parks or finishes, so a quiet seen in the cycle before, in the same
  // state, still holds.
  logic quiet_q;
  state_e quiet_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
      quiet_state_q <= Idle;
    end else begin
      quiet_q <= pi_quiet;
      quiet_state_q <= state_q;
    end
  end

  assign end_base = quiet_q && (quiet_state_q == state_q) && !pi_md_valid && visit_ready &&
      !sep_busy;
  assign end_ready = end_base && ((state_q == Park) || (md_count == '0));
  assign stay_end = (state_q == Close) && bw_ready;
  assign save_we = (state_q == Park) && end_ready;

  // The save is written a cycle late, so that the write enable of the RAM's
  // many tiles hangs off a flop and not off the stay sequence's decode. The
  // word does not change in the Close step that follows, and a read of the
  // walk comes two steps later at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) save_we_q <= 1'b0;
    else save_we_q <= save_we;
  end

  always_ff @(posedge clk) begin
    if (save_we) save_walk_q <= cur_walk_q;
  end
  assign pi_done_ready = (state_q == Finish) && !pi_done_q;

  always_comb begin
    bw_valid = 1'b0;
    bw_beat  = '0;
    if (state_q == Close) begin
      bw_valid = 1'b1;
      bw_beat.last = 1'b1;
    end else if (pi_out_valid && pi_out.strb != '0) begin
      bw_valid = 1'b1;
      bw_beat.data = pi_out.data;
      bw_beat.strb = pi_out.strb;
      bw_beat.beat = 1'b1;
    end
  end

  assign visit_valid = stay_end;
  always_comb begin
    visit.first = cur_first_q;
    visit.last = close_final_q && cur_last_q;
    visit.walk = cur_walk_q;
    visit.tag = cur_tag_q;
    visit.status = cur_status_q;
    if (close_final_q && status_ok(cur_status_q)) begin
      visit.status = (cur_sep_q && cur_meta_q && sep_failed) ? sep_status : pi_status_q;
    end
  end

  // Region of the stay, from the beats its walk has already written
  logic [RegionW-1:0] region_done;

  assign region_done = out_count_q[cur_walk_q];
  assign region_full = region_done == (cur_meta_q ? cur_meta_beats_q : cur_data_beats_q);
  assign breq_valid = (state_q == Region) || (state_q == Seal);
  always_comb begin
    breq.addr = cur_buf_addr_q;
    if (cur_meta_q) begin
      breq.skip  = cur_data_beats_q + region_done;
      breq.beats = BeatsW'(cur_meta_beats_q - region_done);
    end else begin
      breq.skip  = region_done;
      breq.beats = BeatsW'(cur_data_beats_q - region_done);
    end
    if (state_q == Seal) breq.beats = '0;
  end

  // Stay sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= Idle;
      seg_open_q <= 1'b0;
      park_q <= 1'b0;
      tail_q <= 1'b0;
      pi_done_q <= 1'b0;
      close_final_q <= 1'b0;
      saved_q <= '0;
      part_strb_q <= '0;
      for (int unsigned w = 0; w < NumWalks; w++) begin
        out_count_q[w] <= '0;
        md_count_q[w]  <= '0;
      end
    end else begin
      unique case (state_q)
        Idle: begin
          if (new_seg && head_valid) state_q <= resume ? Load : Start;
        end
        Load: begin
          state_q <= Restore;
        end
        Start: begin
          if (pi_start_ready) begin
            state_q <= Region;
            park_q <= 1'b0;
            part_strb_q <= '0;
            out_count_q[cur_walk_q] <= '0;
            md_count_q[cur_walk_q] <= '0;
          end
        end
        Restore: begin
          if (pi_restore_ready) begin
            state_q <= Region;
            park_q <= 1'b0;
            part_strb_q <= load_word.strb;
          end
        end
        Region: begin
          if (breq_ready) state_q <= Run;
        end
        Run: begin
          if (other_walk) begin
            state_q <= Drain;
          end else if (consume && beat.last && head.stream_end) begin
            state_q <= Finish;
          end
          if (consume) begin
            seg_open_q <= !beat.last;
            part_strb_q <= emit ? '0 : merged_strb;
          end
        end
        Drain: begin
          if (!join_held) begin
            state_q <= Park;
            park_q  <= 1'b1;
          end
        end
        Park: begin
          if (end_ready) begin
            state_q <= Close;
            close_final_q <= 1'b0;
            saved_q[cur_walk_q] <= 1'b1;
          end
        end
        Finish: begin
          if (pi_done_valid && pi_done_ready) pi_done_q <= 1'b1;
          if (pi_done_q && end_ready) begin
            state_q <= Close;
            close_final_q <= 1'b1;
            pi_done_q <= 1'b0;
            saved_q[cur_walk_q] <= 1'b0;
          end else if (pi_done_q && end_base && !region_full) begin
            // Metadata beats wait for the open burst, which only the region's end pads
            state_q <= Close;
            close_final_q <= 1'b0;
            tail_q <= 1'b1;
            pi_done_q <= 1'b0;
            saved_q[cur_walk_q] <= 1'b0;
          end
        end
        Close: begin
          if (bw_ready) state_q <= tail_q ? Settle : Idle;
        end
        Settle: begin
          if (md_count == '0 && visit_ready) state_q <= Seal;
        end
        Seal: begin
          if (breq_ready) begin
            state_q <= Close;
            close_final_q <= 1'b1;
            tail_q <= 1'b0;
          end
        end
        default: state_q <= Idle;
      endcase

      if (out_take && pi_out.strb != '0) out_count_q[cur_walk_q] <= out_count_q[cur_walk_q] + 1'b1;
      if (md_push) md_count_q[cur_walk_q] <= md_count_q[cur_walk_q] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == Idle && new_seg && head_valid) begin
      cur_walk_q <= head.walk;
      load_walk_q <= head.walk;
      cur_tag_q <= head.tag;
      cur_first_q <= head.first && !resume;
      cur_meta_q <= head.meta;
      cur_sep_q <= sep;
      cur_ctl_q <= head.ctl;
      cur_buf_addr_q <= head.buf_addr;
      cur_data_beats_q <= head.data_beats;
      cur_meta_beats_q <= head.meta_beats;
      cur_status_q <= '0;
    end else if (head_pop && status_ok(cur_status_q)) begin
      cur_status_q <= status_head;
    end
    if (head_pop) cur_last_q <= head.last;
    if (stay_end) cur_first_q <= 1'b0;
    if (state_q == Restore && pi_restore_ready) part_data_q <= load_word.data;
    if (consume && !emit) part_data_q <= merged_data;
    if (pi_done_valid && pi_done_ready) pi_status_q <= pi_done.status;
  end

  // Separate metadata does not pass through the unit, and a Write runs to its
  // end after a failing block, so the metadata input and fail are not used
  /* verilator lint_off PINCONNECTEMPTY */
  tnv_pi #(
      .Cfg(Cfg)
  ) u_pi (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(pi_start_valid),
      .start_ready(pi_start_ready),
      .start(pi_start),
      .in_valid(pi_in_valid),
      .in_ready(pi_in_ready),
      .in_beat(pi_in),
      .in_md_valid(1'b0),
      .in_md_ready(),
      .in_md_beat('0),
      .out_valid(pi_out_valid),
      .out_ready(pi_out_ready),
      .out_beat(pi_out),
      .out_md_valid(pi_md_valid),
      .out_md_ready(pi_md_ready),
      .out_md_beat(pi_md),
      .done_valid(pi_done_valid),
      .done_ready(pi_done_ready),
      .done(pi_done),
      .fail_valid(),
      .fail(),
      .park(park_q),
      .quiet(pi_quiet),
      .state(pi_state),
      .restore_valid(pi_restore_valid),
      .restore_ready(pi_restore_ready),
      .restore(load_word.pi)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Guards of separate metadata, taken from the data beats as they leave the
  // unit, and the checks of its metadata beats
  assign tap_valid  = out_take && (pi_out.strb != '0) && cur_sep_q;
  assign guard_load = (state_q == Restore) && pi_restore_ready;

  tnv_dma_h2b_sep #(
      .Cfg(Cfg)
  ) u_sep (
      .clk(clk),
      .rst_n(rst_n),
      .tap_valid(tap_valid),
      .tap_meta(cur_meta_q),
      .tap_walk(cur_walk_q),
      .tap_index(region_done),
      .tap_last(pi_out.last),
      .tap_data(pi_out.data),
      .tap_strb(pi_out.strb),
      .tap_ctl(cur_ctl_q),
      .result_walk(cur_walk_q),
      .result_failed(sep_failed),
      .result_status(sep_status),
      .load(guard_load),
      .load_state(load_word.guard),
      .state(guard_state),
      .busy(sep_busy)
  );

  assign idle = (state_q == Idle) && (head_count == '0) && (status_count == '0) &&
      (md_count == '0) && !sep_busy;

`ifndef SYNTHESIS
  a_bw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !bw_ready |=> bw_valid && $stable(
      bw_beat
  ));
  a_save_late_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      save_we_q |-> state_q == Close && $stable(
      save_word
  ));
  a_breq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      breq_valid && !breq_ready |=> breq_valid && $stable(
      breq
  ));
  a_one_stay_in_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_in_valid |-> (state_q == Run || state_q == Drain || state_q == Finish) && !park_q);
  a_seal_after_metadata :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == Seal |-> md_count == '0 && !pi_md_valid && tail_q);
  a_region_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && pi_out.strb != '0 |-> region_done < (cur_meta_q ? cur_meta_beats_q : cur_data_beats_q));
`endif

endmodule
