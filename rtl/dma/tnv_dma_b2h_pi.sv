// Protection stage of the buffer-to-host mover (enterprise build).
// A segment of a protected transfer starts a tnv_pi transfer over the whole
// blocks it touches, or, when the job before it kept that transfer open,
// carries it on from the block after the one they share. The blocks' data and
// metadata are read in the order the unit takes them, a metadata beat ahead
// of each group of blocks it covers, and the unit's host stream is cut to the
// segment's beats for the aligner. Plain segments pass their buffer beats in
// order.
module tnv_dma_b2h_pi
  import tnv_pkg::*;
  import tnv_dma_pkg::*;
  import tnv_pi_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_ENTERPRISE
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    output logic job_ready,
    input dma_bjob_t job,
    input logic clear_valid,
    input logic [WalkW-1:0] clear_walk,
    output logic breq_valid,
    input logic breq_ready,
    output dma_breq_t breq,
    input logic br_valid,
    output logic br_ready,
    input dma_brbeat_t br_beat,
    output logic out_valid,
    input logic out_ready,
    output dma_brbeat_t out_beat,
    output logic [(1<<WalkW)-1:0] walk_pending,
    output logic [(1<<WalkW)-1:0] walk_masked,
    output tnv_status_t walk_status[1<<WalkW],
    output logic idle
);

  localparam int unsigned NumWalks = 1 << WalkW;
  localparam int unsigned JobDepth = 16;
  localparam int unsigned KindDepth = 32;
  localparam int unsigned CountW = 16;

  typedef struct packed {
    logic plain;
    logic md;
    logic [CountW-1:0] beats;
  } kind_t;

  // What each side keeps of a job. Whole jobs would make a queue too wide
  // for flops (16 by 276 bits), and neither side needs the buffer region.
  typedef struct packed {
    logic keep;
    logic cont;
    logic [WalkW-1:0] walk;
    logic [CountW-1:0] first_block;
    logic [CountW-1:0] blocks;
    tnv_pi_ctl_t ctl;
  } in_job_t;

  typedef struct packed {
    logic pi;
    logic keep;
    logic hold;
    logic [WalkW-1:0] walk;
    logic [RegionW-1:0] skip;
    logic [RegionW-1:0] take;
    logic [BeatsW-1:0] beats;
  } out_job_t;

  // Layout numbers of a protected job
  /* verilator lint_off UNUSEDSIGNAL */  // the block size or the metadata size alone
  function automatic logic [2:0] block_shift(input tnv_lbaf_t f);
    return (f.lbads == 4'd12) ? 3'd6 : 3'd3;
  endfunction

  function automatic logic [2:0] meta_shift(input tnv_lbaf_t f);
    return (f.ms == 5'd16) ? 3'd4 : 3'd3;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Jobs, once for the reads, once for the unit's input and once for its output
  logic in_queue_valid;
  logic in_queue_ready;
  in_job_t in_queue_head;
  logic out_queue_valid;
  logic out_queue_ready;
  out_job_t out_queue_head;
  logic in_job_valid;
  logic in_job_pop;
  in_job_t in_job;
  in_job_t in_job_in;
  logic in_job_room;
  logic out_job_valid;
  logic out_job_pop;
  out_job_t out_job;
  out_job_t out_job_in;
  logic out_job_room;
  logic [$clog2(JobDepth+1)-1:0] in_job_count;
  logic [$clog2(JobDepth+1)-1:0] out_job_count;
  logic seq_busy_q;
  logic job_take;

  assign job_ready = !seq_busy_q && in_job_room && out_job_room;
  assign job_take = job_valid && job_ready;

  assign in_job_in = '{
          keep: job.keep,
          cont: job.cont,
          walk: job.walk,
          first_block: job.first_block,
          blocks: job.blocks,
          ctl: job.ctl
      };
  assign out_job_in = '{
          pi: job.pi,
          keep: job.keep,
          hold: job.hold,
          walk: job.walk,
          skip: job.skip,
          take: job.take,
          beats: job.region.beats
      };

  tnv_fifo #(
      .data_t(in_job_t),
      .Depth (JobDepth)
  ) u_in_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(job_take && job.pi),
      .in_ready(in_job_room),
      .in_data(in_job_in),
      .out_valid(in_queue_valid),
      .out_ready(in_queue_ready),
      .out_data(in_queue_head),
      .count(in_job_count)
  );

  // Each side works from a register holding its job, off the queue's read mux
  tnv_skid #(
      .data_t(in_job_t)
  ) u_in_head (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_queue_valid),
      .in_ready(in_queue_ready),
      .in_data(in_queue_head),
      .out_valid(in_job_valid),
      .out_ready(in_job_pop),
      .out_data(in_job)
  );

  tnv_fifo #(
      .data_t(out_job_t),
      .Depth (JobDepth)
  ) u_out_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(job_take),
      .in_ready(out_job_room),
      .in_data(out_job_in),
      .out_valid(out_queue_valid),
      .out_ready(out_queue_ready),
      .out_data(out_queue_head),
      .count(out_job_count)
  );

  tnv_skid #(
      .data_t(out_job_t)
  ) u_out_head (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_queue_valid),
      .in_ready(out_queue_ready),
      .in_data(out_queue_head),
      .out_valid(out_job_valid),
      .out_ready(out_job_pop),
      .out_data(out_job)
  );

  // Read sequence: for each group of blocks that one metadata beat of the
  // unit's transfer covers, the region beats that beat needs, then the
  // group's data. Groups count from the block that started the transfer, and
  // the group and metadata bounds are kept in registers, off the read path.
  /* verilator lint_off UNUSEDSIGNAL */
  dma_bjob_t seq_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CountW-1:0] seq_block_q;
  logic [CountW-1:0] seq_end_q;
  logic [CountW-1:0] seq_md_next_q;
  logic [CountW-1:0] group_end_q;
  logic [CountW-1:0] group_index_q;
  logic [CountW-1:0] md_first_q;
  logic md_lane_q;
  logic [CountW-1:0] md_last_q;
  logic [CountW-1:0] md_need;
  logic [CountW-1:0] md_group_need;
  logic [CountW-1:0] group_stop;
  logic [CountW-1:0] group_blocks;
  logic [CountW+4:0] job_md_start;
  logic [CountW+4:0] job_md_end;
  logic [CountW-1:0] job_group;
  logic issue_md;
  logic kind_room;
  logic issue;
  kind_t kind_in;

  assign group_stop = (group_end_q > seq_end_q) ? seq_end_q : group_end_q;
  assign group_blocks = group_stop - seq_block_q;
  assign md_group_need = md_first_q + group_index_q + CountW'(md_lane_q);
  assign md_need = (md_group_need > md_last_q) ? md_last_q : md_group_need;
  assign issue_md = seq_q.pi && (seq_md_next_q <= md_need);
  assign issue = seq_busy_q && breq_ready && kind_room;
  assign breq_valid = seq_busy_q && kind_room;

  assign job_md_start = (CountW+5)'(job.first_block) << meta_shift(job.ctl.lbaf);
  assign job_md_end = ((CountW+5)'(job.first_block + job.blocks) << meta_shift(job.ctl.lbaf)) - 1'b1;
  assign job_group = CountW'(1) << (3'd6 - meta_shift(job.ctl.lbaf));

  always_comb begin
    breq = seq_q.region;
    kind_in = '{plain: !seq_q.pi, md: 1'b0, beats: CountW'(seq_q.region.beats)};
    if (seq_q.pi) begin
      if (issue_md) begin
        breq.skip = seq_q.md_base + RegionW'(seq_md_next_q);
        breq.beats = BeatsW'(1);
        kind_in.md = 1'b1;
        kind_in.beats = CountW'(1);
      end else begin
        breq.skip = RegionW'(seq_block_q << block_shift(seq_q.ctl.lbaf));
        breq.beats = BeatsW'(group_blocks << block_shift(seq_q.ctl.lbaf));
        kind_in.beats = CountW'(group_blocks << block_shift(seq_q.ctl.lbaf));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q <= 1'b0;
    end else if (job_take) begin
      seq_busy_q <= 1'b1;
    end else if (issue && (!seq_q.pi || (!issue_md && group_stop == seq_end_q))) begin
      seq_busy_q <= 1'b0;
    end
  end

  // A job that carries a transfer on keeps the group, base and metadata
  // beats already read, and its reads start after the block it shares
  always_ff @(posedge clk) begin
    if (job_take) begin
      seq_q <= job;
      seq_block_q <= job.first_block + CountW'(job.cont);
      seq_end_q <= job.first_block + job.blocks;
      md_last_q <= CountW'(job_md_end >> 6);
      if (!job.cont) begin
        group_end_q <= job.first_block + job_group;
        group_index_q <= '0;
        md_first_q <= CountW'(job_md_start >> 6);
        md_lane_q <= (job_md_start[5:0] != '0);
        seq_md_next_q <= CountW'(job_md_start >> 6);
      end
    end else if (issue && seq_q.pi) begin
      if (issue_md) begin
        seq_md_next_q <= seq_md_next_q + 1'b1;
      end else begin
        seq_block_q <= group_stop;
        if (group_stop == group_end_q) begin
          group_end_q <= group_end_q + (CountW'(1) << (3'd6 - meta_shift(seq_q.ctl.lbaf)));
          group_index_q <= group_index_q + 1'b1;
        end
      end
    end
  end

  // Kinds of the reads in flight, in return order
  logic kind_valid;
  logic kind_pop;
  kind_t kind_head;
  logic [$clog2(KindDepth+1)-1:0] kind_count;
  logic [CountW-1:0] kind_used_q;
  logic br_take;

  tnv_fifo #(
      .data_t(kind_t),
      .Depth (KindDepth)
  ) u_kind (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(issue),
      .in_ready(kind_room),
      .in_data(kind_in),
      .out_valid(kind_valid),
      .out_ready(kind_pop),
      .out_data(kind_head),
      .count(kind_count)
  );

  assign kind_pop = br_take && (kind_used_q + 1'b1 == kind_head.beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_used_q <= '0;
    else if (kind_pop) kind_used_q <= '0;
    else if (br_take) kind_used_q <= kind_used_q + 1'b1;
  end

  // Unit input side
  logic started_q;
  logic started;
  logic md_free;
  logic data_last;
  logic pi_start_valid;
  logic pi_start_ready;
  tnv_pi_cmd_t pi_start;
  logic pi_in_valid;
  logic pi_in_ready;
  tnv_pi_beat_t pi_in;
  logic pi_md_valid;
  logic pi_md_ready;
  tnv_pi_beat_t pi_md;
  logic [CountW-1:0] data_fed_q;
  logic [CountW-1:0] data_total;
  logic md_done_q;
  logic data_done_q;
  tnv_pi_ctl_t start_ctl;
  logic [NumWalks-1:0] buf_err_q;

  assign data_total = (in_job.blocks - CountW'(in_job.cont)) << block_shift(in_job.ctl.lbaf);
  assign data_last = (data_fed_q + 1'b1 == data_total);

  // A job that carries the transfer on never starts it, and the metadata of
  // a kept transfer starts on a beat, so its beats pass as they come and are
  // all in before the job's last data beat
  assign started = started_q || (in_job_valid && in_job.cont);
  assign md_free = in_job.keep || in_job.cont;

  always_comb begin
    start_ctl = in_job.ctl;
    start_ctl.lba = in_job.ctl.lba + 32'(in_job.first_block);
    start_ctl.ref_tag = in_job.ctl.ref_tag + 32'(in_job.first_block);
  end

  assign pi_start_valid = in_job_valid && !started_q && !in_job.cont;
  assign pi_start = '{to_buffer: 1'b0, ctl: start_ctl, lba: start_ctl.lba};

  // Metadata region beats turned into the job's metadata stream
  logic rot_in_valid;
  logic rot_in_ready;
  logic rot_have_q;
  logic rot_flush_q;
  logic [DataW-1:0] rot_prev_q;
  logic [CountW-1:0] rot_in_count_q;
  logic [CountW-1:0] rot_out_count_q;
  logic [CountW-1:0] rot_in_total;
  logic [CountW-1:0] rot_out_total;
  logic [5:0] rot_lane;
  logic [CountW+4:0] in_md_start;
  logic [CountW+4:0] in_md_end;
  logic [DataW-1:0] rot_low;
  logic [DataW-1:0] rot_high;
  logic [StrbW-1:0] rot_low_lanes;
  logic rot_out_take;
  logic rot_in_last;

  assign in_md_start = (CountW+5)'(in_job.first_block) << meta_shift(in_job.ctl.lbaf);
  assign in_md_end = ((CountW+5)'(in_job.first_block + in_job.blocks) << meta_shift(in_job.ctl.lbaf)) - 1'b1;
  assign rot_lane = in_job.cont ? '0 : in_md_start[5:0];
  assign rot_in_total = CountW'(in_md_end >> 6) - CountW'(in_md_start >> 6) + 1'b1;
  assign rot_out_total = CountW'((((CountW+5)'(in_job.blocks) << meta_shift(in_job.ctl.lbaf)) +
      (CountW+5)'(63)) >> 6);
  assign rot_in_last = (rot_in_count_q + 1'b1 == rot_in_total);
  assign rot_low_lanes = lane_range(7'd0, 7'd64 - 7'(rot_lane));
  assign rot_low = rotate_lanes(rot_prev_q, 6'd0 - rot_lane);
  assign rot_high = rotate_lanes(br_beat.data, 6'd0 - rot_lane);

  always_comb begin
    pi_md = '{data: '0, strb: '1, last: (rot_out_count_q + 1'b1 == rot_out_total)};
    pi_md_valid = 1'b0;
    rot_in_ready = 1'b0;
    if (started && !md_done_q) begin
      if (rot_flush_q) begin
        pi_md_valid = 1'b1;
        for (int i = 0; i < StrbW; i++) pi_md.data[8*i+:8] = rot_low_lanes[i] ? rot_low[8*i+:8] : 8'h00;
      end else if (rot_lane == '0) begin
        pi_md_valid = rot_in_valid;
        pi_md.data = br_beat.data;
        rot_in_ready = pi_md_ready;
      end else if (!rot_have_q) begin
        rot_in_ready = 1'b1;
      end else begin
        pi_md_valid = rot_in_valid;
        for (int i = 0; i < StrbW; i++) begin
          pi_md.data[8*i+:8] = rot_low_lanes[i] ? rot_low[8*i+:8] : rot_high[8*i+:8];
        end
        rot_in_ready = pi_md_ready;
      end
    end
  end

  assign rot_out_take = pi_md_valid && pi_md_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_have_q <= 1'b0;
      rot_flush_q <= 1'b0;
      rot_in_count_q <= '0;
      rot_out_count_q <= '0;
      md_done_q <= 1'b0;
    end else if (in_job_pop) begin
      rot_have_q <= 1'b0;
      rot_flush_q <= 1'b0;
      rot_in_count_q <= '0;
      rot_out_count_q <= '0;
      md_done_q <= 1'b0;
    end else begin
      if (rot_in_valid && rot_in_ready) begin
        rot_in_count_q <= rot_in_count_q + 1'b1;
        rot_have_q <= 1'b1;
        // The last region beat may still hold the start of one more stream beat
        if (rot_lane != '0 && rot_in_last &&
            (rot_out_count_q + CountW'(rot_have_q) < rot_out_total)) begin
          rot_flush_q <= 1'b1;
        end
      end
      if (rot_out_take) begin
        rot_out_count_q <= rot_out_count_q + 1'b1;
        if (rot_flush_q) rot_flush_q <= 1'b0;
        if (pi_md.last && !md_free) md_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rot_in_valid && rot_in_ready) rot_prev_q <= br_beat.data;
  end

  // Buffer beats by kind
  logic plain_valid;
  logic plain_ready;

  assign rot_in_valid = br_valid && kind_valid && !kind_head.plain && kind_head.md;
  assign pi_in_valid = br_valid && kind_valid && !kind_head.plain && !kind_head.md && started &&
      !data_done_q;
  assign pi_in = '{data: br_beat.data, strb: '1, last: data_last && !in_job.keep};
  assign plain_valid = br_valid && kind_valid && kind_head.plain;

  always_comb begin
    br_ready = 1'b0;
    if (kind_valid) begin
      if (kind_head.plain) br_ready = plain_ready;
      else if (kind_head.md) br_ready = rot_in_ready;
      else br_ready = pi_in_ready && started && !data_done_q;
    end
  end
  assign br_take = br_valid && br_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      data_fed_q <= '0;
      data_done_q <= 1'b0;
    end else if (in_job_pop) begin
      started_q <= 1'b0;
      data_fed_q <= '0;
      data_done_q <= 1'b0;
    end else begin
      if (pi_start_valid && pi_start_ready) started_q <= 1'b1;
      if (pi_in_valid && pi_in_ready) begin
        data_fed_q <= data_fed_q + 1'b1;
        if (data_last) data_done_q <= 1'b1;
      end
    end
  end

  assign in_job_pop = started && (data_done_q || (pi_in_valid && pi_in_ready && data_last)) &&
      (md_done_q || md_free || (rot_out_take && pi_md.last));

  // Unit output side: the segment's beats out of the job's host stream
  logic pi_out_valid;
  logic pi_out_ready;
  logic pi_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // whole host beats, cut by the job; the status alone
  tnv_pi_beat_t pi_out;
  tnv_pi_done_t pi_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pi_fail_valid;
  logic [CountW-1:0] out_index_q;
  logic out_pass;
  logic out_is_pi;
  logic out_stop;

  assign out_is_pi = out_job_valid && out_job.pi;
  assign out_pass = (out_index_q >= CountW'(out_job.skip)) &&
      (out_index_q < CountW'(out_job.skip) + CountW'(out_job.take));
  assign out_stop = out_job.keep && out_pass &&
      (out_index_q + 1'b1 == CountW'(out_job.skip) + CountW'(out_job.take));

  // A kept transfer's job ends with its last beat, which stays in the unit
  // when the next job starts in it
  assign pi_out_ready = out_is_pi && (!out_pass || out_ready) && !(out_stop && out_job.hold);
  assign plain_ready = out_job_valid && !out_job.pi && out_ready;

  always_comb begin
    out_valid = 1'b0;
    out_beat  = '{data: br_beat.data, err: br_beat.err};
    if (out_is_pi) begin
      out_valid = pi_out_valid && out_pass;
      out_beat  = '{data: pi_out.data, err: buf_err_q[out_job.walk]};
    end else if (out_job_valid) begin
      out_valid = plain_valid;
    end
  end

  assign out_job_pop = out_is_pi ?
      (pi_out_valid && (out_job.keep ? (out_stop && out_ready) : (pi_out_ready && pi_out.last))) :
      (plain_valid && plain_ready && (out_index_q + 1'b1 == CountW'(out_job.beats)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_index_q <= '0;
    else if (out_job_pop) out_index_q <= '0;
    else if ((pi_out_valid && pi_out_ready) || (plain_valid && plain_ready)) begin
      out_index_q <= out_index_q + 1'b1;
    end
  end

  // Results by walk. A failing block stops the walk's host writes.
  logic [WalkW-1:0] unit_walk[JobDepth];
  logic [$clog2(JobDepth)-1:0] unit_head_q;
  logic [$clog2(JobDepth)-1:0] unit_tail_q;
  logic [WalkW-1:0] done_walk;
  logic [5:0] pending_q[NumWalks];

  assign done_walk = unit_walk[unit_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_head_q <= '0;
      unit_tail_q <= '0;
      buf_err_q <= '0;
      walk_masked <= '0;
      for (int unsigned w = 0; w < NumWalks; w++) begin
        walk_status[w] <= '0;
        pending_q[w] <= '0;
      end
    end else begin
      if (pi_start_valid && pi_start_ready) unit_tail_q <= unit_tail_q + 1'b1;
      if (pi_done_valid) unit_head_q <= unit_head_q + 1'b1;
      for (int unsigned w = 0; w < NumWalks; w++) begin
        pending_q[w] <= pending_q[w] + 6'(job_take && job.pi && !job.cont && job.walk == WalkW'(w)) -
            6'(pi_done_valid && done_walk == WalkW'(w));
      end
      if (pi_done_valid && status_ok(walk_status[done_walk])) walk_status[done_walk] <= pi_done.status;
      if (pi_fail_valid) walk_masked[done_walk] <= 1'b1;
      if (br_take && !kind_head.plain && br_beat.err && in_job_valid) buf_err_q[in_job.walk] <= 1'b1;
      if (clear_valid) begin
        walk_status[clear_walk] <= '0;
        walk_masked[clear_walk] <= 1'b0;
        buf_err_q[clear_walk] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pi_start_valid && pi_start_ready) unit_walk[unit_tail_q] <= in_job.walk;
  end

  for (genvar w = 0; w < NumWalks; w++) begin : g_pending
    assign walk_pending[w] = (pending_q[w] != '0);
  end

  // The host metadata of a separate format is dropped, because the walk's
  // metadata segments move it from the metadata region later. The stage
  // never parks the unit, and the failing block's index is not needed.
  logic pi_quiet;
  /* verilator lint_off UNUSEDSIGNAL */
  logic pi_md_out_valid;
  tnv_pi_beat_t pi_md_out;
  tnv_pi_done_t pi_fail;
  tnv_pi_state_t pi_state;
  logic pi_restore_ready;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .in_md_valid(pi_md_valid),
      .in_md_ready(pi_md_ready),
      .in_md_beat(pi_md),
      .out_valid(pi_out_valid),
      .out_ready(pi_out_ready),
      .out_beat(pi_out),
      .out_md_valid(pi_md_out_valid),
      .out_md_ready(1'b1),
      .out_md_beat(pi_md_out),
      .done_valid(pi_done_valid),
      .done_ready(1'b1),
      .done(pi_done),
      .fail_valid(pi_fail_valid),
      .fail(pi_fail),
      .park(1'b0),
      .quiet(pi_quiet),
      .state(pi_state),
      .restore_valid(1'b0),
      .restore_ready(pi_restore_ready),
      .restore('0)
  );

  assign idle = !seq_busy_q && (in_job_count == '0) && (out_job_count == '0) &&
      !in_job_valid && !out_job_valid &&
      (kind_count == '0) && pi_quiet;

`ifndef SYNTHESIS
  logic kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kept_q <= 1'b0;
    else if (job_take) kept_q <= job.keep;
  end

  a_cont_after_keep :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> job.cont == kept_q);
  a_cont_reads_a_block :
  assert property (@(posedge clk) disable iff (!rst_n) job_take && job.cont |-> job.blocks > 1);
  a_check_job_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take && job.pi && job.take == '0 |-> !job.keep && !job.cont);
  a_keep_same_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take && job.cont |-> job.pi && job.walk == seq_q.walk);
  // A plain beat may wait behind the unit's last beats of the protected job
  // before it, but never comes back while a protected job's data is part read
  a_plain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain_valid |-> !(in_job_valid && data_fed_q != '0 && !data_done_q));
  a_breq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      breq_valid && !breq_ready |=> breq_valid && $stable(
      breq
  ));
  a_unit_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_start_valid && pi_start_ready |-> unit_tail_q + 1'b1 != unit_head_q);
`endif

endmodule
