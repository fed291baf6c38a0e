// Formal harness of tnv_cpl alone: one function, four tags, two vectors and
// free requesters within the unit interface. We follow one request, the only
// one whose SQ is watch_sq, through RESERVE, POST and its entry write. The
// queue contexts answer each operation four cycles after taking it, in
// order, as tnv_qctx does, and give the watched POST the entry address
// watch_addr, which no other POST gets.
module tnv_cpl_formal
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    // Live adds a fair environment and the bound on the entry write
    parameter bit Live = 1'b0,
    parameter int unsigned Bound = 64,
    // Lane adds the bound on the lane wait
    parameter bit Lane = 1'b0,
    parameter int unsigned LaneBound = 256,
    // HoldCover looks for the watched entry holding the entry grant
    parameter bit HoldCover = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl,
    input logic ctrl_reset,
    input logic fn_stop,
    input logic seq_done_valid,
    input tnv_seq_t seq_done,
    input tnv_be_fn_t fn_map,
    input tnv_vec_owner_t vec_owner[2],
    input logic cmd_cpl_valid,
    input tnv_cpl_req_t cmd_cpl,
    input logic be_cpl_valid,
    input tnv_cpl_req_t be_cpl,
    input logic tagtab_valid,
    input tnv_tagtab_t tagtab,
    input logic qop_ready,
    input logic other_res_valid,
    input tnv_qres_t other_res,
    input tnv_qres_t cpl_res_free,
    input logic hwr_ready,
    input logic hwr_rsp_valid,
    input tnv_hwr_rsp_t hwr_rsp,
    input logic mmio_valid,
    input tnv_mmio_req_t mmio_req,
    input logic msix_ctl_valid,
    input logic [FnW-1:0] msix_ctl_fn,
    input tnv_be_msix_t msix_ctl,
    input logic [15:0] coalesce,
    input logic [1:0] vec_cd,
    input logic [QidW-1:0] watch_sq,
    input logic [HaddrW-1:0] watch_addr
);

  localparam int unsigned NumTags = 4;
  localparam int unsigned IdxW = 2;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned Latency = 4;

  localparam tnv_cfg_t Cfg = '{
      num_fn: 1,
      num_q: 65,
      num_tags: NumTags,
      num_vec: 2,
      num_ns: 8,
      num_walks: 16,
      fn_walks: 16,
      chase_walks: 4,
      num_rid: 128,
      rob_beats: 1024,
      fetch_max: 8,
      fetch_reads: 32,
      max_segs: 64,
      max_burst: 128,
      mdts_bytes: 262144,
      has_pi: 1'b0,
      has_fn: 1'b0
  };

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Watched SQ and entry address, free but fixed for the whole run
  logic [QidW-1:0] watch_sq_q;
  logic [HaddrW-1:0] watch_addr_q;

  always_ff @(posedge clk) begin
    watch_sq_q <= watch_sq;
    watch_addr_q <= watch_addr;
  end

  always_comb begin
    if (started) assume (watch_sq == watch_sq_q && watch_addr == watch_addr_q);
  end

  // Block under proof
  tnv_fn_ctl_t fn_ctl_arr[1];
  tnv_be_fn_t fn_map_arr[1];
  logic [15:0] coalesce_arr[1];
  logic cmd_cpl_ready;
  logic be_cpl_ready;
  logic [0:0] cpl_fn_busy;
  logic [0:0] lane_done;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic qop_valid;
  tnv_qop_t qop;
  logic qres_valid;
  tnv_qres_t qres;
  logic hwr_valid;
  tnv_hwr_req_t hwr_req;
  logic mmio_ready;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic cfs_set_valid;
  logic [FnW-1:0] cfs_set_fn;

  assign fn_ctl_arr[0] = fn_ctl;
  assign fn_map_arr[0] = fn_map;
  assign coalesce_arr[0] = coalesce;

  tnv_cpl #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl_arr),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .cpl_fn_busy(cpl_fn_busy),
      .lane_done(lane_done),
      .fn_map(fn_map_arr),
      .vec_owner(vec_owner),
      .cmd_cpl_valid(cmd_cpl_valid),
      .cmd_cpl_ready(cmd_cpl_ready),
      .cmd_cpl(cmd_cpl),
      .be_cpl_valid(be_cpl_valid),
      .be_cpl_ready(be_cpl_ready),
      .be_cpl(be_cpl),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .coalesce(coalesce_arr),
      .vec_cd(vec_cd),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn)
  );

  // Tag table as tnv_cmd wrote it, and the tags that tnv_cpl holds
  logic [QidW-1:0] tt_sq[NumTags];
  logic [CidW-1:0] tt_cid[NumTags];
  logic [NumTags-1:0] tt_written;
  logic [NumTags-1:0] tag_busy;
  logic cmd_take;
  logic be_take;

  assign cmd_take = cmd_cpl_valid && cmd_cpl_ready;
  assign be_take = be_cpl_valid && be_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_written <= '0;
      tag_busy <= '0;
    end else begin
      if (tagtab_valid) tt_written[tagtab.tag[IdxW-1:0]] <= 1'b1;
      if (cmd_take && cmd_cpl.has_tag) tag_busy[cmd_cpl.tag[IdxW-1:0]] <= 1'b1;
      if (be_take && be_cpl.has_tag) tag_busy[be_cpl.tag[IdxW-1:0]] <= 1'b1;
      if (tag_free_valid && 32'(tag_free) < NumTags) tag_busy[tag_free[IdxW-1:0]] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tagtab_valid) begin
      tt_sq[tagtab.tag[IdxW-1:0]] <= tagtab.sq;
      tt_cid[tagtab.tag[IdxW-1:0]] <= tagtab.cid;
    end
  end

  // SQ and CID of a request as tnv_cpl will see them, also from a tag table
  // write in the same cycle
  function automatic logic tt_now(input tnv_cpl_req_t r);
    return tagtab_valid && tagtab.tag == r.tag;
  endfunction

  function automatic logic [QidW-1:0] req_sq(input tnv_cpl_req_t r);
    return !r.has_tag ? r.sq : tt_now(r) ? tagtab.sq : tt_sq[r.tag[IdxW-1:0]];
  endfunction

  function automatic logic [CidW-1:0] req_cid(input tnv_cpl_req_t r);
    return !r.has_tag ? r.cid : tt_now(r) ? tagtab.cid : tt_cid[r.tag[IdxW-1:0]];
  endfunction

  // A reserve request waits for the lane_done of the one before
  logic lane_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy <= 1'b0;
    end else if ((cmd_take && cmd_cpl.reserve) || (be_take && be_cpl.reserve)) begin
      lane_busy <= 1'b1;
    end else if (lane_done[0]) begin
      lane_busy <= 1'b0;
    end
  end

  // Requests held until taken
  logic cmd_wait;
  logic be_wait;
  tnv_cpl_req_t cmd_q;
  tnv_cpl_req_t be_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wait <= 1'b0;
      be_wait <= 1'b0;
    end else begin
      cmd_wait <= cmd_cpl_valid && !cmd_cpl_ready;
      be_wait <= be_cpl_valid && !be_cpl_ready;
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= cmd_cpl;
    be_q <= be_cpl;
  end

  // The watched request
  logic w_used;
  logic cmd_watched;
  logic be_watched;

  assign cmd_watched = cmd_cpl_valid && req_sq(cmd_cpl) == watch_sq;
  assign be_watched = be_cpl_valid && req_sq(be_cpl) == watch_sq;

  // Requester rules of the unit interface. A tagged request names a tag
  // whose table entry was written, at the latest in the same cycle, and that
  // tnv_cpl does not hold. A reserve request has no tag and waits for its
  // lane. The tag table entry of a tag does not change while tnv_cpl holds
  // the tag or a request waits with it. There is one function, and only the
  // watched request has the watched SQ.
  function automatic logic req_ok(input tnv_cpl_req_t r);
    return r.fn == '0 && (!r.has_tag || (32'(r.tag) < NumTags && !r.reserve &&
        !tag_busy[r.tag[IdxW-1:0]] && (tt_written[r.tag[IdxW-1:0]] || tt_now(r)) &&
        r.sq != watch_sq)) && (!r.reserve || !lane_busy);
  endfunction

  always_comb begin
    if (rst_n) begin
      if (cmd_wait) assume (cmd_cpl_valid && cmd_cpl == cmd_q);
      if (be_wait) assume (be_cpl_valid && be_cpl == be_q);
      if (cmd_cpl_valid) assume (req_ok(cmd_cpl));
      if (be_cpl_valid) assume (req_ok(be_cpl));
      if (cmd_cpl_valid && be_cpl_valid) begin
        assume (!(cmd_cpl.has_tag && be_cpl.has_tag && cmd_cpl.tag == be_cpl.tag));
        assume (!(cmd_cpl.reserve && be_cpl.reserve));
        assume (!(cmd_watched && be_watched));
      end
      if (cmd_watched) assume (!w_used);
      if (be_watched) assume (!w_used);
      if (tagtab_valid) begin
        assume (32'(tagtab.tag) < NumTags && tagtab.fn == '0 &&
                !tag_busy[tagtab.tag[IdxW-1:0]]);
        assume (!(cmd_wait && cmd_cpl.has_tag && cmd_cpl.tag == tagtab.tag));
        assume (!(be_wait && be_cpl.has_tag && be_cpl.tag == tagtab.tag));
      end
    end
  end

  // Queue contexts: a result four cycles after each operation taken
  logic qop_take;
  logic pipe_valid[Latency];
  tnv_qop_e pipe_op[Latency];
  logic [TagW-1:0] pipe_tag[Latency];
  logic pipe_watched[Latency];
  logic [2:0] pipe_slot[Latency];

  assign qop_take = qop_valid && qop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned d = 0; d < Latency; d++) pipe_valid[d] <= 1'b0;
    end else begin
      pipe_valid[0] <= qop_take;
      for (int unsigned d = 1; d < Latency; d++) pipe_valid[d] <= pipe_valid[d-1];
    end
  end

  always_ff @(posedge clk) begin
    pipe_op[0] <= qop.op;
    pipe_tag[0] <= qop.tag;
    pipe_watched[0] <= qop.sq == watch_sq;
    pipe_slot[0] <= dut.qop_slot_q;
    for (int unsigned d = 1; d < Latency; d++) begin
      pipe_op[d] <= pipe_op[d-1];
      pipe_tag[d] <= pipe_tag[d-1];
      pipe_watched[d] <= pipe_watched[d-1];
      pipe_slot[d] <= pipe_slot[d-1];
    end
  end

  logic res_mine;
  logic res_watched;

  assign res_mine = pipe_valid[Latency-1];
  assign res_watched = res_mine && pipe_watched[Latency-1];

  always_comb begin
    if (res_mine) begin
      qres_valid = 1'b1;
      qres = cpl_res_free;
      qres.src = QsrcCpl;
      qres.op = pipe_op[Latency-1];
      qres.tag = pipe_tag[Latency-1];
      if (res_watched && pipe_op[Latency-1] == QopPost) qres.addr = watch_addr;
    end else begin
      qres_valid = other_res_valid;
      qres = other_res;
    end
  end

  // Other units' results never name tnv_cpl, and no other POST result
  // gives the watched address
  always_comb begin
    if (rst_n) begin
      if (!res_mine && other_res_valid) assume (other_res.src != QsrcCpl);
      if (res_mine && !(res_watched && pipe_op[Latency-1] == QopPost)) begin
        assume (cpl_res_free.addr != watch_addr);
      end
    end
  end

  // Register accesses of the MSI-X table, PBA and vector controls, one at a
  // time as tnv_regs sends them, and only in the live proof
  logic mmio_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mmio_out <= 1'b0;
    else if (mmio_valid && mmio_ready) mmio_out <= 1'b1;
    else if (mmio_rsp_valid) mmio_out <= 1'b0;
  end

  always_comb begin
    if (rst_n) begin
      if (!Live) assume (!mmio_valid);
      if (mmio_valid) assume (!mmio_out && mmio_req.fn == '0);
      s_mmio_out : assert (mmio_out == (dut.u_msix.mm_state != 3'd0 ||
                                        dut.u_msix.mmio_rsp_valid_q));
    end
  end

  // Life of the watched request
  tnv_cpl_req_t w_req;
  logic [CidW-1:0] w_cid;
  logic w_resv_wait;
  logic w_resv_ok;
  logic w_post_sent;
  logic w_post_done;
  logic w_post_ok;
  logic w_excused;
  logic w_entry_done;
  logic w_tag_freed;
  logic [QptrW-1:0] w_sqhd;
  logic w_phase;
  logic [15:0] w_sqid;
  logic fn_live;
  logic w_take;
  logic w_op_take;
  logic w_reserve_take;
  logic w_post_take;
  logic w_res_reserve;
  logic w_res_post;
  logic entry_take;
  logic w_entry_seen;

  assign fn_live = fn_ctl.en && fn_ctl.rdy && !ctrl_reset && !fn_stop;
  assign w_take = (cmd_take && req_sq(cmd_cpl) == watch_sq) ||
      (be_take && req_sq(be_cpl) == watch_sq);
  assign w_op_take = qop_take && qop.sq == watch_sq;
  assign w_reserve_take = w_op_take && qop.op == QopReserve;
  assign w_post_take = w_op_take && qop.op == QopPost;
  assign w_res_reserve = res_watched && pipe_op[Latency-1] == QopReserve;
  assign w_res_post = res_watched && pipe_op[Latency-1] == QopPost;
  assign entry_take = hwr_valid && hwr_ready && !hwr_req.msi;
  assign w_entry_seen = hwr_valid && !hwr_req.msi && hwr_req.addr == watch_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_used <= 1'b0;
      w_req <= '0;
      w_cid <= '0;
      w_resv_wait <= 1'b0;
      w_resv_ok <= 1'b0;
      w_post_sent <= 1'b0;
      w_post_done <= 1'b0;
      w_post_ok <= 1'b0;
      w_excused <= 1'b0;
      w_entry_done <= 1'b0;
      w_tag_freed <= 1'b0;
      w_sqhd <= '0;
      w_phase <= 1'b0;
      w_sqid <= '0;
    end else begin
      if (w_take) begin
        w_used <= 1'b1;
        w_req <= (cmd_take && req_sq(cmd_cpl) == watch_sq) ? cmd_cpl : be_cpl;
        w_cid <= (cmd_take && req_sq(cmd_cpl) == watch_sq) ? req_cid(cmd_cpl) : req_cid(be_cpl);
      end
      if ((w_used || w_take) && !fn_live) w_excused <= 1'b1;
      if (w_reserve_take) w_resv_wait <= 1'b1;
      if (w_res_reserve) begin
        w_resv_wait <= 1'b0;
        if (qres.err == QerrNone) w_resv_ok <= 1'b1;
        else if (qres.err != QerrCqFull) w_excused <= 1'b1;
      end
      if (w_post_take) w_post_sent <= 1'b1;
      if (w_res_post) begin
        w_post_done <= 1'b1;
        w_post_ok <= qres.err == QerrNone;
        if (qres.err != QerrNone) w_excused <= 1'b1;
        w_sqhd <= qres.sqhd;
        w_phase <= qres.phase;
        w_sqid <= fn_local_q(1, fn_map, watch_sq);
      end
      if (entry_take && hwr_req.addr == watch_addr) w_entry_done <= 1'b1;
      if (tag_free_valid && w_used && w_req.has_tag && tag_free == w_req.tag) begin
        w_tag_freed <= 1'b1;
      end
    end
  end

  // Properties
  tnv_cqe_t w_cqe;

  assign w_cqe = tnv_cqe_t'(hwr_req.data);

  always_comb begin
    if (rst_n) begin
      if (qop_take) begin
        a_op_kind : assert (qop.op == QopPost || qop.op == QopReserve);
      end
      if (w_op_take) begin
        a_op_after_request : assert (w_used);
      end
      if (w_reserve_take) begin
        a_reserve_when_needed : assert (w_req.reserve && !w_resv_ok && !w_resv_wait &&
                                        !w_post_sent);
      end
      if (w_post_take) begin
        a_post_once : assert (!w_post_sent && !w_resv_wait);
        a_post_reserved : assert (!w_req.reserve || w_resv_ok);
      end
      if (w_entry_seen) begin
        a_entry_after_post : assert (w_post_ok && !w_entry_done);
        a_entry_fields : assert (w_cqe.cid == w_cid && w_cqe.sqid == w_sqid &&
                                 w_cqe.sqhd == w_sqhd && w_cqe.phase == w_phase &&
                                 w_cqe.status == w_req.status && w_cqe.dw0 == w_req.dw0 &&
                                 w_cqe.dw1 == '0 && hwr_req.fn == '0);
      end
      if (tag_free_valid) begin
        a_tag_free_held : assert (32'(tag_free) < NumTags && tag_busy[tag_free[IdxW-1:0]]);
      end
      if (tag_free_valid && w_used && w_req.has_tag && tag_free == w_req.tag && !w_tag_freed) begin
        a_tag_free_after_post : assert (w_post_done || w_excused);
      end
    end
  end

  // The watched request is never lost: until its entry is taken, or its
  // function dies or the queue contexts refuse it, its slot, the lane, the
  // lane register or the host write register holds it. We note the slot
  // that takes it, which keeps the eight slots out of the search.
  logic w_admit;
  logic w_slot_valid;
  logic [2:0] w_slot;
  logic w_in_slot;
  logic w_present;

  assign w_admit = dut.admit &&
      ((dut.in_grant[0] && cmd_cpl_valid && req_sq(cmd_cpl) == watch_sq) ||
       (dut.in_grant[1] && be_cpl_valid && req_sq(be_cpl) == watch_sq) ||
       (dut.in_grant[2] && dut.lane_req.sq == watch_sq));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_slot_valid <= 1'b0;
      w_slot <= '0;
    end else if (w_admit) begin
      w_slot_valid <= 1'b1;
      w_slot <= dut.free_idx;
    end
  end

  assign w_in_slot = w_slot_valid && dut.st[w_slot] != 3'd0 &&
      ((dut.st[w_slot] == 3'd1 && dut.has_tag[w_slot]) ?
       tt_sq[dut.tag[w_slot][IdxW-1:0]] == watch_sq : dut.sq[w_slot] == watch_sq);
  assign w_present = w_in_slot || (dut.lane_valid[0] && dut.lane_data[0].sq == watch_sq) ||
      (dut.lane_req_valid && dut.lane_req.sq == watch_sq) || w_entry_seen;

  always_comb begin
    if (rst_n && w_used && !w_entry_done && !w_excused) begin
      a_kept : assert (w_present);
    end
  end

  // Induction strengthening: operations in flight, the order of results and
  // the tags that the slots hold match the harness's own record
  int unsigned pipe_count;
  int unsigned pipe_rank[Latency];
  int unsigned tag_places[NumTags];
  int unsigned wait_places[NumSlots];

  always_comb begin
    pipe_count = 0;
    for (int d = Latency - 1; d >= 0; d--) begin
      pipe_rank[d] = pipe_count;
      if (pipe_valid[d]) pipe_count += 1;
    end
    for (int unsigned t = 0; t < NumTags; t++) begin
      tag_places[t] = 0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (dut.has_tag[s] && dut.tag[s] == TagW'(t) &&
            (dut.st[s] == 3'd1 || dut.st[s] == 3'd2 || dut.st[s] == 3'd3)) begin
          tag_places[t] += 1;
        end
      end
      if (dut.tag_free_valid_q && dut.tag_free_q == TagW'(t)) tag_places[t] += 1;
      if (dut.spare_valid && dut.spare_tag == TagW'(t)) tag_places[t] += 1;
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      wait_places[s] = 0;
      if (dut.qop_valid_q && dut.qop_slot_q == 3'(s)) wait_places[s] += 1;
      for (int unsigned d = 0; d < Latency; d++) begin
        if (pipe_valid[d] && pipe_slot[d] == 3'(s)) wait_places[s] += 1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      s_order_count : assert (32'(dut.u_order_fifo.count) == pipe_count &&
                              dut.u_order_fifo.wr_ptr == 3'(dut.u_order_fifo.rd_ptr +
                              dut.u_order_fifo.count));
      s_spare_range : assert (!dut.spare_valid || 32'(dut.spare_tag) < NumTags);
      s_free_range : assert (!dut.tag_free_valid_q || 32'(dut.tag_free_q) < NumTags);
      s_lane_busy : assert (lane_busy == (dut.lane_valid[0] || lane_done[0]) &&
                            !dut.lane_valid[1]);
      if (dut.qop_valid_q) begin
        s_qop : assert (dut.st[dut.qop_slot_q] == 3'd3 &&
                        dut.qop_q.op == (dut.resv_done[dut.qop_slot_q] ? QopPost : QopReserve) &&
                        dut.qop_q.sq == dut.sq[dut.qop_slot_q] &&
                        dut.qop_q.tag == (dut.has_tag[dut.qop_slot_q] ?
                                          dut.tag[dut.qop_slot_q] : '0));
      end
    end
  end

  for (genvar d = 0; d < Latency; d++) begin : g_pipe
    always_comb begin
      if (rst_n && pipe_valid[d]) begin
        s_pipe_order : assert (dut.u_order_fifo.mem[3'(dut.u_order_fifo.rd_ptr +
                                                     pipe_rank[d])] == pipe_slot[d]);
        s_pipe_slot : assert (dut.st[pipe_slot[d]] == 3'd3 &&
                              pipe_op[d] == (dut.resv_done[pipe_slot[d]] ? QopPost : QopReserve) &&
                              pipe_tag[d] == (dut.has_tag[pipe_slot[d]] ?
                                              dut.tag[pipe_slot[d]] : '0) &&
                              pipe_watched[d] == (dut.sq[pipe_slot[d]] == watch_sq));
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        s_wait_once : assert (wait_places[s] == ((dut.st[s] == 3'd3) ? 1 : 0));
        s_slot_state : assert (dut.st[s] <= 3'd4 && dut.fn[s] == '0);
        s_tagged_range : assert (!dut.has_tag[s] || dut.st[s] == 3'd0 ||
                                 (32'(dut.tag[s]) < NumTags && !dut.reserve[s]));
        s_load : assert ((dut.st[s] == 3'd1) == (dut.load_valid && dut.load_slot == 3'(s)));
        if (dut.st[s] == 3'd1 && dut.has_tag[s]) begin
          s_load_entry : assert (dut.load_entry.sq == tt_sq[dut.tag[s][IdxW-1:0]] &&
                                 dut.load_entry.cid == tt_cid[dut.tag[s][IdxW-1:0]] &&
                                 dut.load_entry.fn == '0);
        end
        if (dut.has_tag[s] && (dut.st[s] == 3'd2 || dut.st[s] == 3'd3)) begin
          s_slot_table : assert (dut.sq[s] == tt_sq[dut.tag[s][IdxW-1:0]] &&
                                 dut.cid[s] == tt_cid[dut.tag[s][IdxW-1:0]]);
        end
      end
    end
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_tag
    always_comb begin
      if (rst_n) begin
        s_tag_places : assert (tag_places[t] == (tag_busy[t] ? 1 : 0));
        s_tag_written : assert (!tag_busy[t] || tt_written[t]);
        if (tt_written[t]) begin
          s_tag_table : assert (dut.u_tagtab.mem[t] == {tt_sq[t], tt_cid[t], FnW'(0)});
        end
      end
    end
  end

  // The watched request against the slots, the lane and the host write
  // register
  logic w_slot_active;
  logic [2:0] w_state;
  logic qop_watched;
  logic hwr_watched;
  int unsigned pipe_w_reserve;
  int unsigned pipe_w_post;

  int unsigned lane_slots;
  int unsigned lane_parked;
  int unsigned lane_freed;
  int unsigned lane_held;

  always_comb begin
    lane_slots = 0;
    lane_parked = 0;
    lane_freed = 0;
    lane_held = 0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (dut.st[s] != 3'd0 && dut.reserve[s]) lane_slots += 1;
      if (dut.parked_q[s]) lane_parked += 1;
      if (dut.freed[s]) lane_freed += 1;
      if (dut.held_q[s]) lane_held += 1;
    end
  end

  assign w_state = dut.st[w_slot];
  assign w_slot_active = w_in_slot;
  assign qop_watched = dut.qop_valid_q && dut.qop_q.sq == watch_sq;
  assign hwr_watched = dut.hwr_valid_q && !dut.hwr_q.msi && dut.hwr_q.addr == watch_addr;

  always_comb begin
    pipe_w_reserve = 0;
    pipe_w_post = 0;
    for (int unsigned d = 0; d < Latency; d++) begin
      if (pipe_valid[d] && pipe_watched[d] && pipe_op[d] == QopReserve) pipe_w_reserve += 1;
      if (pipe_valid[d] && pipe_watched[d] && pipe_op[d] == QopPost) pipe_w_post += 1;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_watch
    logic mine;

    assign mine = (dut.st[s] == 3'd1 && dut.has_tag[s]) ?
        tt_sq[dut.tag[s][IdxW-1:0]] == watch_sq : dut.sq[s] == watch_sq;

    always_comb begin
      if (rst_n) begin
        if (dut.st[s] != 3'd0 && mine) begin
          s_w_slot : assert (w_used && w_slot_valid && w_slot == 3'(s) && !w_entry_done);
        end
        if (dut.st[s] == 3'd1 && dut.has_tag[s]) begin
          s_load_tag_sq : assert (dut.sq[s] != watch_sq);
        end
        if (dut.st[s] != 3'd0 && !dut.reserve[s]) begin
          s_resv_done : assert (dut.resv_done[s]);
        end
        if (dut.st[s] == 3'd4 && !(w_slot_active && w_slot == 3'(s))) begin
          s_other_addr : assert (dut.addr[s] != watch_addr);
        end
        if (dut.held_q[s] && dut.st[s] == 3'd0 && !dut.parked_q[s]) begin
          s_release_running : assert (dut.lane_out[0] || !dut.lane_valid[0]);
        end
        if (dut.parked_q[s]) begin
          s_parked : assert (dut.held_q[s] && dut.st[s] == 3'd0 && dut.lane_valid[0] &&
                             dut.lane_out[0]);
        end
        if (dut.held_q[s] && dut.st[s] != 3'd0) begin
          s_held_running : assert (dut.reserve[s]);
        end
        if (dut.st[s] != 3'd0 && dut.reserve[s]) begin
          s_lane_slot : assert (!dut.has_tag[s] && dut.sq[s] == dut.lane_data[0].sq &&
                                dut.cid[s] == dut.lane_data[0].cid &&
                                dut.dw0[s] == dut.lane_data[0].dw0 &&
                                dut.status[s] == dut.lane_data[0].status);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      s_w_slot_used : assert (!w_slot_valid || w_used);
      s_w_record : assert ((w_used || !(w_resv_wait || w_resv_ok || w_post_sent || w_excused ||
                                        w_entry_done || w_tag_freed)) &&
                           (!w_post_done || w_post_sent) && (!w_post_ok || w_post_done) &&
                           (!w_entry_done || w_post_ok) &&
                           (!(w_resv_wait || w_resv_ok) || w_req.reserve) &&
                           !(w_resv_wait && w_resv_ok) &&
                           (!w_post_sent || (!w_resv_wait && (!w_req.reserve || w_resv_ok))) &&
                           (!w_tag_freed || w_req.has_tag) &&
                           (!w_req.has_tag || 32'(w_req.tag) < NumTags) &&
                           (!w_req.reserve || !w_req.has_tag) && w_req.fn == '0);
      s_w_pipe : assert (32'(w_resv_wait) == pipe_w_reserve &&
                         32'(w_post_sent && !w_post_done) == pipe_w_post);
      if (qop_watched) begin
        s_w_qop : assert (w_used && !w_resv_wait && !w_post_sent &&
                          (dut.qop_q.op == QopReserve ? (w_req.reserve && !w_resv_ok) :
                           (!w_req.reserve || w_resv_ok)));
      end
      if (w_slot_active) begin
        s_w_fields : assert (dut.dw0[w_slot] == w_req.dw0 && dut.status[w_slot] == w_req.status &&
                             dut.reserve[w_slot] == w_req.reserve &&
                             dut.has_tag[w_slot] == w_req.has_tag &&
                             (!w_req.has_tag || dut.tag[w_slot] == w_req.tag) &&
                             dut.fn[w_slot] == '0 &&
                             (w_state == 3'd1 || dut.cid[w_slot] == w_cid));
        s_w_kill : assert (!dut.kill[w_slot] || w_excused);
        s_w_load : assert (w_state != 3'd1 || (!w_resv_ok && !w_resv_wait && !w_post_sent));
        s_w_lane_running : assert (!w_req.reserve || (dut.lane_valid[0] && dut.lane_out[0] &&
                                                      !dut.lane_req_valid));
        s_w_no_post : assert (w_state == 3'd4 || (w_state == 3'd3 && pipe_w_post != 0) ||
                              !w_post_sent);
        if (w_req.reserve && w_state != 3'd1) begin
          s_w_reserved : assert (dut.resv_done[w_slot] ? w_resv_ok :
                                 (!w_resv_ok || dut.kill[w_slot]));
        end
      end
      if (w_slot_active && w_state == 3'd4) begin
        s_w_entry : assert (w_post_ok && !w_entry_done && dut.addr[w_slot] == watch_addr &&
                            dut.phase[w_slot] == w_phase && dut.sqhd[w_slot] == w_sqhd &&
                            dut.sqid[w_slot] == w_sqid);
      end
      if (hwr_watched) begin
        s_w_hwr : assert (w_post_ok && !w_entry_done && !w_slot_active &&
                          w_cqe.cid == w_cid && w_cqe.sqid == w_sqid && w_cqe.sqhd == w_sqhd &&
                          w_cqe.phase == w_phase && w_cqe.status == w_req.status &&
                          w_cqe.dw0 == w_req.dw0 && w_cqe.dw1 == '0 && hwr_req.fn == '0);
      end
      if (dut.lane_valid[0] && dut.lane_data[0].sq == watch_sq) begin
        s_w_lane : assert (w_used && w_req.reserve && !w_req.has_tag && !w_entry_done &&
                           dut.lane_data[0].cid == w_cid && dut.lane_data[0].dw0 == w_req.dw0 &&
                           dut.lane_data[0].status == w_req.status);
      end
      if (dut.lane_req_valid && dut.lane_req.sq == watch_sq) begin
        s_w_lane_req : assert (w_used && !w_post_sent && !w_resv_ok && !w_resv_wait &&
                               dut.lane_req.reserve && !dut.lane_req.has_tag &&
                               dut.lane_valid[0] && dut.lane_out[0] &&
                               dut.lane_data[0].sq == watch_sq && !w_slot_active &&
                               dut.lane_req.cid == w_cid && dut.lane_req.dw0 == w_req.dw0 &&
                               dut.lane_req.status == w_req.status && dut.lane_req.fn == '0);
      end
      s_lane_one : assert (lane_slots + 32'(dut.lane_req_valid) + lane_parked + lane_freed <= 1 &&
                           lane_held <= 1);
      s_lane_out : assert ((dut.lane_valid[0] && dut.lane_out[0]) ==
                           (lane_slots + 32'(dut.lane_req_valid) + lane_parked + lane_freed == 1));
      s_lane_out_valid : assert (!dut.lane_out[0] || dut.lane_valid[0]);
      s_msg_msi : assert (!dut.u_msix.msg_valid_q || dut.u_msix.msg_q.msi);
      if (dut.lane_req_valid) begin
        s_lane_req_data : assert (dut.lane_req.sq == dut.lane_data[0].sq &&
                                  dut.lane_req.cid == dut.lane_data[0].cid &&
                                  dut.lane_req.dw0 == dut.lane_data[0].dw0 &&
                                  dut.lane_req.status == dut.lane_data[0].status);
      end
      if (w_resv_ok && !w_post_done && !w_excused) begin
        s_w_resv_slot : assert (w_slot_active && (w_state == 3'd2 || w_state == 3'd3));
      end
      s_lane_req_fn : assert (!dut.lane_req_valid || (dut.lane_req.fn == '0 &&
                                                      dut.lane_req.reserve &&
                                                      !dut.lane_req.has_tag));
      if (dut.lane_valid[0] && dut.lane_data[0].sq == watch_sq &&
          (!dut.lane_out[0] || lane_parked != 0)) begin
        s_w_lane_wait : assert (!w_post_sent && !w_resv_ok && !w_resv_wait && !w_slot_active);
      end
      if (w_used && !w_req.reserve) begin
        s_w_direct : assert (!w_resv_ok && !w_resv_wait);
      end
      if (w_post_done) begin
        s_w_posted : assert (!(w_slot_active && w_state != 3'd4) && !qop_watched);
      end
      if (w_entry_done) begin
        s_w_written : assert (!w_slot_active && !hwr_watched && !qop_watched);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && !Live) begin
      c_entry : cover (entry_take && hwr_req.addr == watch_addr);
      c_reserved_post : cover (w_post_take && w_req.reserve);
      c_tagged_entry : cover (entry_take && hwr_req.addr == watch_addr && w_req.has_tag);
      c_parked : cover (w_res_reserve && qres.err == QerrCqFull);
      c_tagtab_same_cycle : cover (dut.admit && dut.in_req.has_tag && tagtab_valid &&
                                   tagtab.tag == dut.in_req.tag);
    end
  end

  // Progress. With the function live, the queue contexts and the host taking
  // every operation and write, and the watched request's own RESERVE and POST
  // answered without error, its entry is taken by the host at most Bound
  // counted cycles after the request entered its slot, or one operation
  // round less without reserve. A cycle is not counted while the entry grant
  // holds on an entry whose interrupt request the request register cannot
  // hand on (irq_wait). MSI-X, the vector owners, the register accesses and
  // every entry's interrupts stay free. The proof keeps an upper bound of the
  // cycles left in each step and shows that it drops every counted cycle and
  // never rises in the others. In the two round-robin arbiters of the slots,
  // the position after the last winner moves towards the watched slot at
  // every grant, so the cycles left there are its distance from that
  // position. A held grant counts as made, from the slot after the held one.
  // Between two grants there can be a message, the held entry's write and a
  // second message, so each grant costs at most four.
  logic irq_wait;

  assign irq_wait = dut.irq_hold_q && !dut.raise_free;

  if (Live) begin : g_live
    localparam int unsigned OpLeft = NumSlots + Latency + 1;
    localparam int unsigned EntryLeft = 4 * (NumSlots - 1) + 6;

    logic [7:0] w_age;
    logic w_age_valid;
    int unsigned op_dist;
    int unsigned w_left;
    int unsigned w_bound;

    // A request without reserve runs no RESERVE round
    assign w_bound = w_req.reserve ? Bound : Bound - OpLeft;

    function automatic int unsigned mask_start(input logic [NumSlots-1:0] mask);
      for (int unsigned i = 0; i < NumSlots; i++) begin
        if (mask[i]) return i;
      end
      return 0;
    endfunction

    function automatic logic mask_form(input logic [NumSlots-1:0] mask);
      return ((~mask) & ((~mask) + 1'b1)) == '0;
    endfunction

    // Cycles left of an entry waiting in slot s. The held slot needs one
    // cycle, or two while a message or the request register is in the way.
    // Another slot's hold costs three, or two once neither is in the way.
    function automatic int unsigned entry_left(input int unsigned s);
      int unsigned start;
      int unsigned extra;
      logic busy;
      busy = dut.u_msix.msg_valid_q || dut.raise_valid_q;
      if (dut.irq_hold_q && 32'(dut.irq_hold_slot_q) == s) return busy ? 2 : 1;
      if (dut.irq_hold_q) begin
        start = (32'(dut.irq_hold_slot_q) + 1) % NumSlots;
        extra = busy ? 3 : 2;
      end else begin
        start = mask_start(dut.u_ent_arb.mask);
        extra = dut.u_msix.msg_valid_q ? 1 : 0;
      end
      return 4 * ((s + NumSlots - start) % NumSlots) + 3 + extra;
    endfunction

    assign op_dist = (32'(w_slot) + NumSlots - mask_start(dut.u_op_arb.mask)) % NumSlots;

    always_comb begin
      if (rst_n) begin
        assume (fn_ctl.en && fn_ctl.rdy && !ctrl_reset && !fn_stop && !seq_done_valid);
        assume (qop_ready && hwr_ready);
        if (res_watched) assume (cpl_res_free.err == QerrNone);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        w_age <= '0;
        w_age_valid <= 1'b0;
      end else if (w_admit) begin
        w_age <= '0;
        w_age_valid <= 1'b1;
      end else if (w_age_valid && !w_entry_done && !irq_wait && w_age != '1) begin
        w_age <= w_age + 1'b1;
      end
    end

    // Cycles left: load, RESERVE round, POST round, entry arbitration
    always_comb begin
      w_left = 0;
      if (hwr_watched) begin
        w_left = 0;
      end else if (w_slot_active) begin
        unique case (w_state)
          3'd1: w_left = 1 + (dut.resv_done[w_slot] ? 0 : OpLeft) + OpLeft + EntryLeft;
          3'd2: w_left = op_dist + 1 + Latency + 1 + (dut.resv_done[w_slot] ? 0 : OpLeft) +
                         EntryLeft;
          3'd3: begin
            w_left = (dut.resv_done[w_slot] ? 0 : OpLeft) + EntryLeft;
            if (qop_watched) w_left += Latency + 1;
            for (int unsigned d = 0; d < Latency; d++) begin
              if (pipe_valid[d] && pipe_watched[d]) w_left += Latency - d;
            end
          end
          3'd4: w_left = entry_left(32'(w_slot));
          default: w_left = 0;
        endcase
      end
    end

    always_comb begin
      if (rst_n) begin
        s_live_excused : assert (!w_excused);
        // A message read waits for the message register, so with the host
        // taking every write no two messages come in a row
        s_live_msg_gap : assert (!(dut.u_msix.msg_valid_q && dut.u_msix.rd_valid_q));
        s_live_masks : assert (mask_form(dut.u_op_arb.mask) && mask_form(dut.u_ent_arb.mask));
        s_live_age : assert (w_age_valid == w_slot_valid);
        if (dut.irq_hold_q) begin
          s_live_hold : assert (dut.st[dut.irq_hold_slot_q] == 3'd4 &&
                                dut.ien[dut.irq_hold_slot_q]);
        end
        if (w_age_valid && !w_entry_done) begin
          s_live_left : assert (32'(w_age) + w_left <= w_bound);
          s_live_place : assert (w_slot_active || hwr_watched);
        end
      end
    end

    // A message goes out while the watched entry waits for its grant, and
    // the watched entry, with interrupts on, holds the grant while the
    // request register is full
    always_comb begin
      if (rst_n && !Lane && !HoldCover) begin
        c_live_msg_ahead : cover (w_slot_active && w_state == 3'd4 && dut.u_msix.msg_valid_q);
      end
      if (rst_n && HoldCover) begin
        c_live_hold : cover (w_slot_active && w_state == 3'd4 && dut.irq_hold_q &&
                             dut.irq_hold_slot_q == w_slot && irq_wait);
      end
    end

    always_comb begin
      if (rst_n && w_age_valid && !w_entry_done && 32'(w_age) >= w_bound) begin
        a_entry_in_time : assert (entry_take && hwr_req.addr == watch_addr);
      end
    end

    // Lane wait. With no RESERVE refused but for a full CQ, no slot is killed
    // and every busy slot frees within SlotLeft counted cycles, by the same
    // count as the watched one. While the watched
    // reserve request waits in the lane register, the input arbiter passes it
    // over at most twice, and only in cycles with a free slot, since no other
    // input can be taken without one. Each of those turns costs at most one
    // slot's cycles left.
    if (Lane) begin : g_lane
      localparam int unsigned SlotLeft = 1 + 2 * OpLeft + EntryLeft;
      localparam int unsigned Turn = SlotLeft + 1;

      logic [7:0] lane_age;
      logic lane_age_valid;
      logic w_take_reserve;
      logic w_in_lane;
      logic w_in_lane_req;
      int unsigned in_dist;
      int unsigned slot_left[NumSlots];
      int unsigned min_left;
      int unsigned lane_left;

      function automatic int unsigned in_start(input logic [2:0] mask);
        for (int unsigned i = 0; i < 3; i++) begin
          if (mask[i]) return i;
        end
        return 0;
      endfunction

      always_comb begin
        if (rst_n && res_mine) begin
          if (pipe_op[Latency-1] == QopReserve) begin
            assume (cpl_res_free.err == QerrNone || cpl_res_free.err == QerrCqFull);
          end
        end
      end

      assign w_take_reserve = (cmd_take && req_sq(cmd_cpl) == watch_sq) ? cmd_cpl.reserve :
          be_cpl.reserve;
      assign w_in_lane = dut.lane_valid[0] && !dut.lane_out[0] &&
          dut.lane_data[0].sq == watch_sq;
      assign w_in_lane_req = dut.lane_req_valid && dut.lane_req.sq == watch_sq;
      assign in_dist = 2 - in_start(dut.u_in_arb.mask);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_age <= '0;
          lane_age_valid <= 1'b0;
        end else if (w_take && w_take_reserve) begin
          lane_age <= '0;
          lane_age_valid <= 1'b1;
        end else if (w_admit) begin
          lane_age_valid <= 1'b0;
        end else if (lane_age_valid && !irq_wait && lane_age != '1) begin
          lane_age <= lane_age + 1'b1;
        end
      end

      // Cycles until each slot is free, as for the watched request
      always_comb begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          int unsigned op_s;
          op_s = (s + NumSlots - mask_start(dut.u_op_arb.mask)) % NumSlots;
          slot_left[s] = 0;
          unique case (dut.st[s])
            3'd1: slot_left[s] = 1 + (dut.resv_done[s] ? 0 : OpLeft) + OpLeft + EntryLeft;
            3'd2: slot_left[s] = op_s + 1 + Latency + 1 + (dut.resv_done[s] ? 0 : OpLeft) +
                                 EntryLeft;
            3'd3: begin
              slot_left[s] = (dut.resv_done[s] ? 0 : OpLeft) + EntryLeft;
              if (dut.qop_valid_q && dut.qop_slot_q == 3'(s)) slot_left[s] += Latency + 1;
              for (int unsigned d = 0; d < Latency; d++) begin
                if (pipe_valid[d] && pipe_slot[d] == 3'(s)) slot_left[s] += Latency - d;
              end
            end
            3'd4: slot_left[s] = entry_left(s);
            default: slot_left[s] = 0;
          endcase
        end
        min_left = SlotLeft;
        for (int unsigned s = 0; s < NumSlots; s++) begin
          if (slot_left[s] < min_left) min_left = slot_left[s];
        end
      end

      // Cycles left: into the lane register, then the input arbiter's turns
      always_comb begin
        lane_left = 0;
        if (w_in_lane) begin
          lane_left = 1 + 2 * Turn + SlotLeft;
        end else if (w_in_lane_req) begin
          lane_left = in_dist * Turn + ((dut.slot_free != '0) ? 0 : min_left);
        end
      end

      always_comb begin
        if (rst_n) begin
          s_lane_masks : assert (((~dut.u_in_arb.mask) & ((~dut.u_in_arb.mask) + 1'b1)) == '0);
          s_lane_kill : assert (dut.kill == '0);
          if (w_in_lane) s_lane_waits : assert (!dut.lane_wait[0] && dut.live_q[0]);
          if (lane_age_valid) begin
            s_lane_place : assert (w_in_lane || w_in_lane_req);
            s_lane_left : assert (32'(lane_age) + lane_left <= LaneBound);
          end
          if (w_in_lane || w_in_lane_req) s_lane_age : assert (lane_age_valid);
        end
      end

      // The watched request in the lane register is passed over, and waits
      // with seven slots busy
      always_comb begin
        if (rst_n) begin
          c_lane_passed : cover (w_in_lane_req && (dut.in_grant[0] || dut.in_grant[1]));
          c_lane_busy : cover (w_in_lane_req && dut.slot_free[NumSlots-1:1] == '0);
        end
      end

      always_comb begin
        if (rst_n && lane_age_valid && 32'(lane_age) >= LaneBound) begin
          a_lane_in_time : assert (w_admit);
        end
      end
    end
  end

endmodule
