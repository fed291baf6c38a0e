// Buffer-to-host mover, which also runs Compare.
// Each segment reads its own buffer region, at the segment's offset in the
// transfer kept per walk, so segments of different walks may follow each
// other in any order and a read's data is on its way while the segment before
// is written. Host segments are cut into write bursts ahead of their data,
// never while a Compare is ahead. For Compare the mover issues the command's
// host reads itself and checks each rotated buffer beat against the matching
// host beat, taking a host beat only once its buffer beat is there. In the
// enterprise build the buffer reads go through the protection stage, which
// reads whole blocks for a protected transfer and cuts the host stream it
// makes to each segment.
module tnv_dma_b2h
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
    /* verilator lint_off UNUSEDSIGNAL */  // only the buffer address, lengths, function, format and direction are used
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

  localparam int unsigned NumWalks = 1 << WalkW;
  localparam int unsigned SchedDepth = 16;
  localparam int unsigned CompareW = $clog2(SchedDepth + 4);
  localparam int unsigned TokenDepth = NumWalks;
  localparam int unsigned AheadW = $clog2(TokenDepth + 1);

  // Transfer record per walk, written at the first segment and read by the
  // aligner side until the transfer's last beat
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [FnW-1:0] fn;
    logic compare;
  } xrec_t;

  xrec_t xrec_q[NumWalks];
  tnv_status_t walk_status_q[NumWalks];
  logic [NumWalks-1:0] walk_busy_q;
  logic [OffsetW-1:0] data_off_q[NumWalks];
  logic [OffsetW-1:0] meta_off_q[NumWalks];

  // Segment intake: the segment is registered, then its buffer region, host
  // reads, schedule entry and bursts start together. Its offset in the
  // transfer comes from the walk's running offsets, which move on as it goes.
  logic [OffsetW-1:0] seg_off;
  logic in_take;
  logic s1_valid_q;
  tnv_seg_t seg_q;
  logic [5:0] fill;
  logic [RegionW-1:0] meta_skip_q;
  logic [BaddrW-1:0] buf_addr_q;
  logic [FnW-1:0] fn_q;
  logic compare_dir;
  logic host_seg;
  logic write_seg;
  logic split_active;
  logic sched_ready;
  logic take_seg;
  logic intake_ok;
  logic job_valid;
  logic job_seg;
  logic check_seg;
  logic job_ready;
  dma_breq_t seg_region;
  logic step_done;
  logic [5:0] pi_fill;
  logic pi_seg;
  /* verilator lint_off UNUSEDSIGNAL */  // the end's lane does not change the beat count
  logic [OffsetW-1:0] seg_end;
  /* verilator lint_on UNUSEDSIGNAL */

  assign seg_ready = !s1_valid_q || take_seg;
  assign in_take = seg_valid && seg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= 1'b0;
    else if (seg_ready) s1_valid_q <= seg_valid;
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      seg_q <= seg;
      meta_skip_q <= seg.meta ? data_beats(xfer) : '0;
      buf_addr_q <= xfer.buf_addr;
      fn_q <= xfer.fn;
      compare_dir <= (xfer.dir == DirCompare);
    end
  end

  assign seg_off = seg_q.first ? '0 : (seg_q.meta ? meta_off_q[seg_q.walk] : data_off_q[seg_q.walk]);
  assign fill = seg_off[5:0];
  assign host_seg = !seg_q.bucket && !seg_q.err && (seg_q.len != '0);
  assign write_seg = host_seg && !compare_dir;
  assign seg_end = OffsetW'(fill) + seg_q.len[OffsetW-1:0] + OffsetW'(63);

  // A walk's next transfer waits until the last beat of its previous one is
  // out. No more transfers start than the token queue holds, so a last beat
  // never waits for token room while the bursts ahead of it wait for data.
  logic [AheadW-1:0] ahead;

  assign intake_ok = s1_valid_q && sched_ready && !split_active &&
      (!seg_q.first || (!walk_busy_q[seg_q.walk] && ahead != AheadW'(TokenDepth)));
  assign job_seg = host_seg || check_seg;
  assign take_seg = intake_ok && step_done && (!job_seg || job_ready) &&
      (!(host_seg && compare_dir) || rd_req_ready);

  assign job_valid = job_seg && intake_ok && step_done &&
      (!(host_seg && compare_dir) || rd_req_ready);
  assign seg_region = '{
          addr: buf_addr_q,
          skip: seg_off[OffsetW-1:6] + meta_skip_q,
          beats: BeatsW'(seg_end[OffsetW-1:6])
      };

  assign rd_req_valid = host_seg && compare_dir && intake_ok && step_done && job_ready;
  assign rd_req = '{addr: seg_q.addr, len: seg_q.len, fn: fn_q, ctx: CtxW'(seg_q.tag)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NumWalks; k++) begin
        data_off_q[k] <= '0;
        meta_off_q[k] <= '0;
      end
    end else if (take_seg) begin
      if (seg_q.first) meta_off_q[seg_q.walk] <= '0;
      if (seg_q.meta) meta_off_q[seg_q.walk] <= seg_off + seg_q.len[OffsetW-1:0];
      else data_off_q[seg_q.walk] <= seg_off + seg_q.len[OffsetW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && seg_q.first) begin
      xrec_q[seg_q.walk] <= '{tag: seg_q.tag, fn: fn_q, compare: compare_dir};
    end
    if (take_seg && seg_q.last) walk_status_q[seg_q.walk] <= seg_q.err ? seg_q.status : '0;
  end

  // Aligner schedule
  dma_bseg_t sched_in;
  logic sched_valid;
  logic sched_take;
  dma_bseg_t sched_head;
  logic [$clog2(SchedDepth+1)-1:0] sched_count;

  assign sched_in = '{
          lane: seg_q.addr[5:0],
          fill: pi_seg ? pi_fill : fill,
          len: host_seg ? seg_q.len : '0,
          bucket: !host_seg,
          start: seg_q.first,
          finish: seg_q.last,
          walk: seg_q.walk
      };

  tnv_fifo #(
      .data_t(dma_bseg_t),
      .Depth (SchedDepth)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(take_seg),
      .in_ready(sched_ready),
      .in_data(sched_in),
      .out_valid(sched_valid),
      .out_ready(sched_take),
      .out_data(sched_head),
      .count(sched_count)
  );

  // Host write bursts, cut at 4 KiB
  logic [HaddrW-1:0] split_addr;
  logic [LenW-1:0] split_rem;
  logic [FnW-1:0] split_fn;
  logic [WalkW-1:0] split_walk;
  logic [12:0] split_room;
  logic [12:0] split_bytes;
  logic split_last;
  /* verilator lint_off UNUSEDSIGNAL */  // only the line bits of the end offset matter
  logic [12:0] split_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic burst_push;
  logic token_push;
  logic burst_hold;
  logic [CompareW-1:0] compare_segs;
  logic beat_take;
  logic to_host;
  logic to_compare;
  dma_obeat_t al_beat;

  // A Compare ahead in the data stream waits on host read beats, which may
  // queue in the reorder buffer behind beats that need a completion entry
  // written first. Entries follow the bursts on the write ID, so no burst goes
  // out while a Compare segment is still ahead of its data. No segment is
  // taken while a split runs, so every Compare segment counted is ahead.
  assign burst_hold = (compare_segs != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_segs <= '0;
    end else begin
      compare_segs <= compare_segs + CompareW'(take_seg && host_seg && compare_dir) -
          CompareW'(beat_take && al_beat.seg_last && to_compare);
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
    end else begin
      if (take_seg && write_seg) split_active <= 1'b1;
      else if (burst_push && split_last) split_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_seg && write_seg) begin
      split_addr <= seg_q.addr;
      split_rem  <= seg_q.len;
      split_fn   <= fn_q;
      split_walk <= seg_q.walk;
    end else if (burst_push) begin
      // Only a burst that is not the last moves on, and it ends on a page
      split_addr <= {split_addr[HaddrW-1:12] + 1'b1, 12'b0};
      split_rem  <= split_rem - LenW'(split_room);
    end
  end

  // Aligner with the protection stage slot ahead of it
  logic pi_valid;
  logic pi_ready;
  dma_brbeat_t pi_beat;
  logic al_valid;
  logic al_ready;

  logic [NumWalks-1:0] walk_pending;
  logic [NumWalks-1:0] walk_masked;
  tnv_status_t pi_status[NumWalks];
  logic pi_idle;

  if (Cfg.has_pi) begin : g_pi
    // Block position of the walk in its host stream, moved on by every
    // segment of a protected transfer, one block a cycle
    logic [15:0] block_q[NumWalks];
    logic [12:0] in_block_q[NumWalks];
    logic [15:0] seg_block;
    logic [12:0] seg_in_block;
    logic [19:0] step_rem_q;
    logic [15:0] step_count_q;
    logic step_loaded_q;
    logic [12:0] host_block;
    logic hidden;
    logic meta_words;
    logic protected_q;
    logic separate_q;
    logic [12:0] host_block_q;
    tnv_pi_ctl_t ctl_q;
    logic [RegionW-1:0] data_beats_q;
    logic steps;
    dma_bjob_t job;
    logic keep_q;
    logic [5:0] chain_lane_q;
    logic [5:0] job_fill;
    logic [5:0] job_end_lane;
    logic md_aligned;
    logic next_joins;
    logic keep;

    // Extended formats and formats with PI, separate metadata included
    assign meta_words = (xfer.pi.lbaf.ms == 5'd8) || (xfer.pi.lbaf.ms == 5'd16);
    assign hidden = pract_hides_pi(xfer.pi.lbaf, xfer.pi.pract);
    assign host_block = (xfer.pi.lbaf.lbads == 4'd12 ? 13'd4096 : 13'd512) +
        ((xfer.pi.lbaf.extended && !hidden) ? 13'(xfer.pi.lbaf.ms) : 13'd0);

    always_ff @(posedge clk) begin
      if (in_take) begin
        protected_q <= !seg.meta && meta_words &&
            (xfer.pi.lbaf.extended || (xfer.pi.lbaf.pi_type != '0));
        separate_q <= !xfer.pi.lbaf.extended && !hidden;
        host_block_q <= host_block;
        ctl_q <= xfer.pi;
        data_beats_q <= buffer_data_beats(xfer);
      end
    end

    assign pi_seg = protected_q && host_seg;

    // A bit bucket of a separate format still reads and checks its blocks,
    // because their metadata goes to the host. The job passes no beat.
    assign check_seg = protected_q && separate_q && seg_q.bucket && !seg_q.err && (seg_q.len != '0);
    assign steps = protected_q && !seg_q.err && (seg_q.len != '0);
    assign seg_block = seg_q.first ? '0 : block_q[seg_q.walk];
    assign seg_in_block = seg_q.first ? '0 : in_block_q[seg_q.walk];
    assign pi_fill = job_fill;
    assign step_done = !steps || (step_loaded_q && step_rem_q < 20'(host_block_q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_loaded_q <= 1'b0;
        for (int unsigned k = 0; k < NumWalks; k++) begin
          block_q[k] <= '0;
          in_block_q[k] <= '0;
        end
      end else if (take_seg) begin
        step_loaded_q <= 1'b0;
        if (steps) begin
          block_q[seg_q.walk] <= seg_block + step_count_q;
          in_block_q[seg_q.walk] <= 13'(step_rem_q);
        end else if (seg_q.first) begin
          block_q[seg_q.walk] <= '0;
          in_block_q[seg_q.walk] <= '0;
        end
      end else if (s1_valid_q && steps) begin
        step_loaded_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (s1_valid_q && steps && !step_loaded_q) begin
        step_rem_q <= 20'(seg_in_block) + 20'(seg_q.len);
        step_count_q <= '0;
      end else if (step_loaded_q && step_rem_q >= 20'(host_block_q)) begin
        step_rem_q <= step_rem_q - 20'(host_block_q);
        step_count_q <= step_count_q + 1'b1;
      end
    end

    // Unit transfer kept open into the walk's next segment. The next segment
    // is seen on the intake while this one waits to be taken, so it is the
    // very next job. It must read at least one block past the shared one, and
    // the open transfer's metadata must start on a beat, so that no metadata
    // beat of the stage's shift waits for a read of the next job.
    assign md_aligned = (ctl_q.lbaf.ms == 5'd16) ? (seg_block[1:0] == '0) : (seg_block[2:0] == '0);
    assign next_joins = seg_valid && (seg.walk == seg_q.walk) && !seg.first && !seg.meta &&
        !seg.err && !seg.bucket && (seg.len != '0) &&
        ((LenW + 1)'(step_rem_q) + (LenW + 1)'(seg.len) > (LenW + 1)'(host_block_q));
    assign keep = pi_seg && (step_rem_q != '0) && (keep_q || md_aligned) && next_joins;
    assign job_fill = keep_q ? chain_lane_q : seg_in_block[5:0];
    assign job_end_lane = job_fill + seg_q.len[5:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) keep_q <= 1'b0;
      else if (take_seg) keep_q <= keep;
    end

    always_ff @(posedge clk) begin
      if (take_seg) chain_lane_q <= job_end_lane;
    end

    always_comb begin
      job = '0;
      job.pi = pi_seg || check_seg;
      job.keep = keep;
      job.cont = keep_q;
      job.hold = keep && (job_end_lane != '0);
      job.walk = seg_q.walk;
      job.region = seg_region;
      job.md_base = data_beats_q;
      job.first_block = seg_block;
      job.blocks = (step_rem_q == '0) ? step_count_q : step_count_q + 1'b1;
      job.skip = keep_q ? '0 : RegionW'(seg_in_block[12:6]);
      job.take = check_seg ? '0 : RegionW'((20'(job_fill) + 20'(seg_q.len) + 20'd63) >> 6);
      job.ctl = ctl_q;
    end

    tnv_dma_b2h_pi #(
        .Cfg(Cfg)
    ) u_pi (
        .clk(clk),
        .rst_n(rst_n),
        .job_valid(job_valid),
        .job_ready(job_ready),
        .job(job),
        .clear_valid(take_seg && seg_q.first),
        .clear_walk(seg_q.walk),
        .breq_valid(breq_valid),
        .breq_ready(breq_ready),
        .breq(breq),
        .br_valid(br_valid),
        .br_ready(br_ready),
        .br_beat(br_beat),
        .out_valid(pi_valid),
        .out_ready(pi_ready),
        .out_beat(pi_beat),
        .walk_pending(walk_pending),
        .walk_masked(walk_masked),
        .walk_status(pi_status),
        .idle(pi_idle)
    );
  end else begin : g_plain
    assign pi_seg = 1'b0;
    assign check_seg = 1'b0;
    assign pi_fill = '0;
    assign step_done = 1'b1;
    assign breq_valid = job_valid;
    assign job_ready = breq_ready;
    assign breq = seg_region;
    assign pi_valid = br_valid;
    assign br_ready = pi_ready;
    assign pi_beat = br_beat;
    assign walk_pending = '0;
    assign walk_masked = '0;
    for (genvar k = 0; k < NumWalks; k++) begin : g_status
      assign pi_status[k] = '0;
    end
    assign pi_idle = 1'b1;
  end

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
  xrec_t al_rec;
  logic mismatch;
  tnv_status_t status_q[NumWalks];
  tnv_status_t status_base;
  tnv_status_t status_now;

  assign al_rec = xrec_q[al_beat.walk];
  assign to_host = !al_beat.bucket && !al_rec.compare;
  assign to_compare = !al_beat.bucket && al_rec.compare;

  always_comb begin
    mismatch = 1'b0;
    for (int i = 0; i < StrbW; i++) begin
      if (al_beat.strb[i] && (al_beat.data[8*i+:8] != rob_beat.data[8*i+:8])) mismatch = 1'b1;
    end
  end

  // Tokens wait in their own queue so that a W beat never waits on an AW
  logic token_valid;
  logic token_room;
  dma_hwr_burst_t token_in;
  dma_hwr_burst_t token_q;
  logic [AheadW-1:0] token_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead <= '0;
    end else begin
      ahead <= ahead + AheadW'(take_seg && seg_q.first) - AheadW'(token_valid && aw_ready);
    end
  end

  assign token_push = token_valid;

  logic finish_wait;

  // A transfer ends only once the unit has given the result of its last block
  assign finish_wait = al_beat.finish && walk_pending[al_beat.walk];

  always_comb begin
    beat_take = 1'b0;
    if (al_valid && !finish_wait) begin
      if (to_host) beat_take = w_ready;
      else if (to_compare) beat_take = rob_valid;
      else beat_take = 1'b1;
    end
  end

  assign al_ready = beat_take;
  assign w_valid = al_valid && to_host && !finish_wait;
  // Beats of a walk that failed a block go on without strobes. The burst
  // buffer of the write engine counts them and cuts them from their bursts.
  assign w = '{data: al_beat.data, strb: walk_masked[al_beat.walk] ? '0 : al_beat.strb};
  assign rob_ready = beat_take && to_compare;

  always_comb begin
    token_in = '0;
    token_in.token = 1'b1;
    token_in.walk = al_beat.walk;
    token_in.fn = al_rec.fn;
    token_in.tag = al_rec.tag;
    token_in.status = status_now;
    // A failed check outranks a miscompare, a buffer or host error does not
    if (!status_ok(pi_status[al_beat.walk]) &&
        (status_ok(status_now) || status_now.sc == ScCompareFailure)) begin
      token_in.status = pi_status[al_beat.walk];
    end
  end

  tnv_fifo #(
      .data_t(dma_hwr_burst_t),
      .Depth (TokenDepth)
  ) u_token (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(beat_take && al_beat.finish),
      .in_ready(token_room),
      .in_data(token_in),
      .out_valid(token_valid),
      .out_ready(aw_ready && token_valid),
      .out_data(token_q),
      .count(token_count)
  );

  // First error of the transfer, in stream order, kept per walk
  assign status_base = al_beat.start ? '0 : status_q[al_beat.walk];
  always_comb begin
    status_now = status_base;
    if (status_ok(status_base)) begin
      if (al_beat.err) status_now = dma_status(SctGeneric, ScInternalError);
      else if (to_compare && rob_beat.err) status_now = dma_status(SctGeneric, ScDataXferError);
      else if (to_compare && mismatch) status_now = dma_status(SctMediaIntegrity, ScCompareFailure);
      else if (al_beat.finish) status_now = walk_status_q[al_beat.walk];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= '0;
      for (int unsigned v = 0; v < NumWalks; v++) status_q[v] <= '0;
    end else begin
      if (beat_take) status_q[al_beat.walk] <= status_now;
      if (beat_take && al_beat.finish) walk_busy_q[al_beat.walk] <= 1'b0;
      if (take_seg && seg_q.first) walk_busy_q[seg_q.walk] <= 1'b1;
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
      aw.walk = split_walk;
      aw.addr = split_addr;
      aw.last_beat = BurstLenW'(split_end[12:6]);
      aw.fn = split_fn;
    end
  end

  assign idle = !s1_valid_q && (walk_busy_q == '0) && (token_count == '0) &&
      (sched_count == '0) && !split_active && !al_valid && pi_idle;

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
  a_beat_of_busy_walk :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> walk_busy_q[al_beat.walk]);
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take && al_beat.finish |-> token_room);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ahead <= AheadW'(TokenDepth));
  a_compare_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(compare_segs) <= 32'(sched_count) + 2 + 32'(al_valid));
`endif

endmodule
