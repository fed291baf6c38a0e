// Completion engine. Each request takes one of eight slots, reads its SQ, CID
// and function from the tag table, and runs a POST on the queue contexts
// (after a RESERVE for requests that hold no CQ entry). The POST result gives
// the entry address, phase and SQ head. We write the entry to the host, then
// hand the CQ's vector to the MSI-X block. Requests that need a RESERVE (AER
// completions) wait in a lane of their function instead of a slot, one per
// function, and take a slot only to run their operations. A RESERVE that finds
// its CQ full puts the request back in its lane until credit returns to that
// CQ, so a full admin CQ never holds a slot or the input of another function.
module tnv_cpl
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic [Cfg.num_fn-1:0] fn_stop,
    input logic seq_done_valid,
    input tnv_seq_t seq_done,
    output logic [Cfg.num_fn-1:0] cpl_fn_busy,
    output logic [Cfg.num_fn-1:0] lane_done,
    output logic [Cfg.num_fn-1:0] aer_done,
    output logic [Cfg.num_fn-1:0] aer_written,
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    input tnv_vec_owner_t vec_owner[Cfg.num_vec],
    input logic cmd_cpl_valid,
    output logic cmd_cpl_ready,
    input tnv_cpl_req_t cmd_cpl,
    input logic be_cpl_valid,
    output logic be_cpl_ready,
    input tnv_cpl_req_t be_cpl,
    input logic tagtab_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the route is for tnv_rst
    input tnv_tagtab_t tagtab,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic tag_free_valid,
    output logic [TagW-1:0] tag_free,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // results carry fields for every unit
    input tnv_qres_t qres,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic hwr_valid,
    input logic hwr_ready,
    output tnv_hwr_req_t hwr_req,
    input logic hwr_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the error and function matter here
    input tnv_hwr_rsp_t hwr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mmio_valid,
    output logic mmio_ready,
    input tnv_mmio_req_t mmio_req,
    output logic mmio_rsp_valid,
    output tnv_mmio_rsp_t mmio_rsp,
    input logic msix_ctl_valid,
    input logic [FnW-1:0] msix_ctl_fn,
    input tnv_be_msix_t msix_ctl,
    input logic [15:0] coalesce[Cfg.num_fn],
    input logic [Cfg.num_vec-1:0] vec_cd,
    output logic cfs_set_valid,
    output logic [FnW-1:0] cfs_set_fn
);

  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;
  localparam int unsigned FnPad = 2 ** FnIdxW;
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned TagIdxW = $clog2(NumTags);
  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned SlotCntW = $clog2(NumSlots + 1);
  localparam int unsigned MaxReserveSlots = NumSlots / 2;

  typedef enum logic [2:0] {
    SlotFree,
    SlotLoad,
    SlotOp,
    SlotWait,
    SlotEntry
  } slot_state_e;

  typedef struct packed {
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
    logic [FnW-1:0]  fn;
  } tt_entry_t;

  localparam int unsigned TtW = $bits(tt_entry_t);

  typedef struct packed {
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
    logic [31:0] dw0;
    tnv_status_t status;
  } lane_data_t;

  // Slots
  slot_state_e st[NumSlots];
  logic [NumSlots-1:0] has_tag;
  logic [NumSlots-1:0] reserve;
  logic [NumSlots-1:0] resv_done;
  logic [NumSlots-1:0] kill;
  logic [TagW-1:0] tag[NumSlots];
  logic [QidW-1:0] sq[NumSlots];
  logic [CidW-1:0] cid[NumSlots];
  logic [FnW-1:0] fn[NumSlots];
  logic [15:0] res_sqid;
  logic [15:0] sqid[NumSlots];
  logic [31:0] dw0[NumSlots];
  tnv_status_t status[NumSlots];
  logic [HaddrW-1:0] addr[NumSlots];
  logic [NumSlots-1:0] phase;
  logic [QptrW-1:0] sqhd[NumSlots];
  logic [VecW-1:0] vec[NumSlots];
  logic [NumSlots-1:0] ien;
  logic [NumSlots-1:0] dead;
  logic [FnPad-1:0] fn_live;

  // Admission
  logic [NumSlots-1:0] slot_free;
  logic [SlotW-1:0] free_idx;
  logic [SlotCntW-1:0] resv_count;
  logic [2:0] in_ok;
  logic [2:0] in_grant;
  logic [1:0] in_grant_idx;
  logic in_any;
  logic admit;
  logic lane_admit;
  tnv_cpl_req_t in_req;

  // Reserve lanes, one per function
  logic [FnPad-1:0] lane_valid;
  logic [FnPad-1:0] lane_wait;
  logic [FnPad-1:0] lane_out;
  logic [QidW-1:0] lane_cq[FnPad];
  lane_data_t lane_data[FnPad];
  logic [FnPad-1:0] lane_cand;
  logic [FnPad-1:0] lane_grant_unused;
  logic [FnIdxW-1:0] lane_pick;
  logic lane_any;
  logic lane_load;
  logic lane_req_valid;
  tnv_cpl_req_t lane_req;
  logic [FnPad-1:0] lane_release;
  logic [FnPad-1:0] lane_park;
  logic [FnIdxW-1:0] cmd_lane;
  logic [FnIdxW-1:0] be_lane;
  logic [FnIdxW-1:0] in_lane;
  logic [NumSlots-1:0] sent_q;
  logic [NumFn-1:0] lane_wrote;
  logic [NumSlots-1:0] to_park;
  logic [NumSlots-1:0] held_q;
  logic [NumSlots-1:0] freed;
  logic [NumSlots-1:0] parked_q;
  logic [QidW-1:0] parked_cq_q;
  logic parked_wake;
  logic [FnPad-1:0] live_q;

  // Tag table
  tt_entry_t tt_rdata;
  tt_entry_t tt_wdata;
  logic load_valid;
  logic [SlotW-1:0] load_slot;
  logic load_byp;
  tt_entry_t load_byp_data;
  tt_entry_t load_entry;

  // Operation issue
  logic [NumSlots-1:0] op_cand;
  logic [NumSlots-1:0] op_grant;
  logic [SlotW-1:0] op_slot;
  logic op_any;
  logic op_drop;
  logic op_issue;
  logic qop_free;
  logic qop_valid_q;
  tnv_qop_t qop_q;
  logic [SlotW-1:0] qop_slot_q;
  tnv_qop_t op_new;

  // Results, in issue order
  logic cpl_res;
  logic order_valid;
  logic [SlotW-1:0] res_slot;
  logic post_res;
  logic resv_res;
  logic credit_evt;

  // Host writes
  logic [NumSlots-1:0] ent_cand;
  logic [NumSlots-1:0] ent_grant;
  logic [SlotW-1:0] ent_slot;
  logic ent_any;
  logic [NumSlots-1:0] ent_go;
  logic ent_write;
  logic irq_hold_q;
  logic [SlotW-1:0] irq_hold_slot_q;
  logic hwr_free;
  logic hwr_valid_q;
  tnv_hwr_req_t hwr_q;
  tnv_cqe_t cqe;
  logic msg_valid;
  logic msg_ready;
  tnv_hwr_req_t msg;
  logic raise_valid_q;
  logic [VecW-1:0] raise_vec_q;
  logic [FnW-1:0] raise_fn_q;
  logic raise_ready;
  logic raise_free;

  // Tag return and fatal status
  logic tag_free_valid_q;
  logic [TagW-1:0] tag_free_q;
  logic post_free;
  logic drop_free;
  logic spare_valid;
  logic [TagW-1:0] spare_tag;
  logic cfs_set_valid_q;
  logic [FnW-1:0] cfs_set_fn_q;

  // Reset hooks
  logic [NumFn-1:0] msix_busy;
  logic flr_clear;

  function automatic logic [15:0] local_sq(input logic [QidW-1:0] q, input tnv_be_fn_t entry);
    return fn_local_q(NumFn, entry, q);
  endfunction

  // A function that is not ready, or whose reset runs, loses its completions
  always_comb begin
    fn_live = '0;
    for (int unsigned f = 0; f < NumFn; f++) begin
      fn_live[f] = fn_ctl[f].en && fn_ctl[f].rdy && !ctrl_reset[f] && !fn_stop[f];
    end
    for (int unsigned s = 0; s < NumSlots; s++) begin
      dead[s] = kill[s] || !fn_live[FnIdxW'(fn[s])];
      slot_free[s] = (st[s] == SlotFree);
    end
  end

  // Admission. A request that needs a RESERVE goes to its function's lane,
  // which must be empty, and lanes may hold at most half the slots.
  assign cmd_lane = FnIdxW'(cmd_cpl.fn);
  assign be_lane  = FnIdxW'(be_cpl.fn);

  always_comb begin
    free_idx = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slot_free[s]) free_idx = SlotW'(s);
    end
    resv_count = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      resv_count = resv_count + SlotCntW'(!slot_free[s] && reserve[s]);
    end
    in_ok[0] = cmd_cpl_valid && (cmd_cpl.reserve ? !lane_valid[cmd_lane] : (slot_free != '0));
    in_ok[1] = be_cpl_valid && (be_cpl.reserve ? !lane_valid[be_lane] : (slot_free != '0));
    in_ok[2] = lane_req_valid && (slot_free != '0) && (resv_count < SlotCntW'(MaxReserveSlots));
  end

  tnv_rr_arb #(
      .N(3)
  ) u_in_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(in_ok),
      .advance(1'b1),
      .grant(in_grant),
      .grant_idx(in_grant_idx),
      .grant_valid(in_any)
  );

  always_comb begin
    unique case (in_grant_idx)
      2'd0: in_req = cmd_cpl;
      2'd1: in_req = be_cpl;
      default: in_req = lane_req;
    endcase
  end

  assign in_lane = FnIdxW'(in_req.fn);
  assign lane_admit = in_any && !in_grant[2] && in_req.reserve;
  assign admit = in_any && !lane_admit;
  assign cmd_cpl_ready = in_grant[0];
  assign be_cpl_ready = in_grant[1];

  // Lanes ready to run take turns into the request register
  always_comb begin
    for (int unsigned f = 0; f < FnPad; f++) begin
      lane_cand[f] = lane_valid[f] && !lane_wait[f] && !lane_out[f] && live_q[f];
    end
  end

  if (NumFn > 1) begin : g_lane_pick
    tnv_rr_arb #(
        .N(FnPad)
    ) u_lane_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(lane_cand),
        .advance(lane_load),
        .grant(lane_grant_unused),
        .grant_idx(lane_pick),
        .grant_valid(lane_any)
    );
  end else begin : g_lane_single
    assign lane_grant_unused = lane_cand;
    assign lane_pick = '0;
    assign lane_any = lane_cand[0];
  end

  assign lane_load = lane_any && (!lane_req_valid || in_grant[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_req_valid <= 1'b0;
      lane_req <= '0;
    end else if (!lane_req_valid || in_grant[2]) begin
      lane_req_valid <= lane_any;
      if (lane_any) begin
        lane_req <= '0;
        lane_req.sq <= lane_data[lane_pick].sq;
        lane_req.cid <= lane_data[lane_pick].cid;
        lane_req.fn <= FnW'(lane_pick);
        lane_req.reserve <= 1'b1;
        lane_req.dw0 <= lane_data[lane_pick].dw0;
        lane_req.status <= lane_data[lane_pick].status;
      end
    end
  end

  // Tag table, written when tnv_cmd allocates the tag
  assign tt_wdata = '{sq: tagtab.sq, cid: tagtab.cid, fn: tagtab.fn};

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(TtW)
  ) u_tagtab (
      .clk(clk),
      .re(admit && in_req.has_tag),
      .raddr(TagIdxW'(in_req.tag)),
      .rdata(tt_rdata),
      .we(tagtab_valid),
      .waddr(TagIdxW'(tagtab.tag)),
      .wdata(tt_wdata)
  );

  // A write in the cycle of our read returns the old word, so we take it here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_slot <= '0;
      load_byp <= 1'b0;
      load_byp_data <= '0;
    end else begin
      load_valid <= admit;
      load_slot <= free_idx;
      load_byp <= tagtab_valid && (tagtab.tag == in_req.tag);
      load_byp_data <= tt_wdata;
    end
  end

  assign load_entry = load_byp ? load_byp_data : tt_rdata;

  // Operation issue. A dead slot is dropped here instead.
  assign qop_free = !qop_valid_q || qop_ready;
  assign cpl_res = qres_valid && (qres.src == QsrcCpl);
  assign post_res = cpl_res && (qres.op == QopPost);
  assign resv_res = cpl_res && (qres.op == QopReserve);

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      op_cand[s] = (st[s] == SlotOp) && (dead[s] ? !spare_valid : qop_free);
    end
  end

  tnv_rr_arb #(
      .N(NumSlots)
  ) u_op_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(op_cand),
      .advance(1'b1),
      .grant(op_grant),
      .grant_idx(op_slot),
      .grant_valid(op_any)
  );

  assign op_drop  = op_any && dead[op_slot];
  assign op_issue = op_any && !dead[op_slot];

  always_comb begin
    op_new = '0;
    op_new.op = resv_done[op_slot] ? QopPost : QopReserve;
    op_new.sq = sq[op_slot];
    op_new.fn = fn[op_slot];
    op_new.tag = has_tag[op_slot] ? tag[op_slot] : '0;
  end

  // The operation loads whenever the register is free, since it is read only
  // while valid, which keeps the reset inputs off its enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qop_valid_q <= 1'b0;
      qop_q <= '0;
      qop_slot_q <= '0;
    end else if (qop_free) begin
      qop_valid_q <= op_issue;
      qop_q <= op_new;
      qop_slot_q <= op_slot;
    end
  end

  assign qop_valid = qop_valid_q;
  assign qop = qop_q;

  /* verilator lint_off PINCONNECTEMPTY */  // at most one entry per slot, never full
  tnv_fifo #(
      .data_t(logic [SlotW-1:0]),
      .Depth (NumSlots)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(qop_valid_q && qop_ready),
      .in_ready(),
      .in_data(qop_slot_q),
      .out_valid(order_valid),
      .out_ready(cpl_res),
      .out_data(res_slot),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Credit returned to a CQ wakes the slots parked on it
  assign credit_evt = qres_valid && (qres.op inside {QopCqDoorbell, QopRewind, QopUnreserve})
                      && (qres.err == QerrNone) && (qres.cq_credit != '0);

  // Reserve slots that go back to their lane, whether or not the function
  // is still live, since the lane itself lets go of a dead function
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      to_park[s] = (st[s] == SlotWait) && cpl_res && (res_slot == SlotW'(s)) && resv_res
          && (qres.err == QerrCqFull);
    end
  end

  // Lane state. A lane is freed when its request's slot is free again without
  // going back to the lane, or when its function is no longer live while the
  // request waits in the lane. Both are seen a cycle late, from flops, which
  // keeps the reset inputs and the slot arbiters off the lane registers. A
  // slot's function is still the old one in that cycle, since a new request
  // writes it only at the cycle's end.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      sent_q <= '0;
      parked_q <= '0;
      parked_cq_q <= '0;
      live_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) held_q[s] <= !slot_free[s] && reserve[s];
      sent_q <= ent_go;
      parked_q <= to_park;
      parked_cq_q <= qres.cq;
      live_q <= fn_live;
    end
  end

  assign freed = held_q & slot_free & ~parked_q;

  // A credit result in the cycle after the RESERVE's wakes the lane at once
  assign parked_wake = credit_evt && qres.cq == parked_cq_q;

  always_comb begin
    for (int unsigned f = 0; f < FnPad; f++) begin
      lane_release[f] = lane_valid[f] && !lane_out[f] && !live_q[f];
      lane_park[f] = 1'b0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (fn[s] == FnW'(f)) begin
          if (freed[s]) lane_release[f] = 1'b1;
          if (parked_q[s]) lane_park[f] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
      lane_wait  <= '0;
      lane_out   <= '0;
      for (int unsigned f = 0; f < FnPad; f++) begin
        lane_cq[f]   <= '0;
        lane_data[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < FnPad; f++) begin
        if (lane_wait[f] && credit_evt && qres.cq == lane_cq[f]) lane_wait[f] <= 1'b0;
        if (lane_park[f]) begin
          lane_wait[f] <= !parked_wake;
          lane_out[f]  <= 1'b0;
          lane_cq[f]   <= parked_cq_q;
        end
        if (lane_load && lane_pick == FnIdxW'(f)) lane_out[f] <= 1'b1;
        if (lane_release[f]) begin
          lane_valid[f] <= 1'b0;
          lane_wait[f]  <= 1'b0;
          lane_out[f]   <= 1'b0;
        end
      end
      if (lane_admit) begin
        lane_valid[in_lane] <= 1'b1;
        lane_wait[in_lane] <= 1'b0;
        lane_out[in_lane] <= 1'b0;
        lane_data[in_lane] <= '{
            sq: in_req.sq,
            cid: in_req.cid,
            dw0: in_req.dw0,
            status: in_req.status
        };
      end
    end
  end

  // Host writes, MSI-X messages ahead of entries
  assign hwr_free = !hwr_valid_q || hwr_ready;
  assign msg_ready = hwr_free;
  assign raise_free = !raise_valid_q || raise_ready;

  // An entry that raises an interrupt takes its turn whether or not the
  // interrupt request register is free. If it is not, the grant holds on that
  // slot, and no other entry is granted, until the register frees or the
  // entry is dropped. Without the hold the arbiter could pass such an entry
  // over for as long as the MSI-X request queue stays full.
  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      ent_cand[s] = (st[s] == SlotEntry) && !dead[s] && hwr_free && !msg_valid
                    && (!irq_hold_q || irq_hold_slot_q == SlotW'(s));
    end
  end

  tnv_rr_arb #(
      .N(NumSlots)
  ) u_ent_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ent_cand),
      .advance(ent_write),
      .grant(ent_grant),
      .grant_idx(ent_slot),
      .grant_valid(ent_any)
  );

  // Taken per slot, which keeps the slot index mux off the slot state path
  assign ent_go = ent_grant & (~ien | {NumSlots{raise_free}});
  assign ent_write = (ent_go != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_hold_q <= 1'b0;
      irq_hold_slot_q <= '0;
    end else if (irq_hold_q) begin
      if (ent_write || dead[irq_hold_slot_q]) irq_hold_q <= 1'b0;
    end else begin
      irq_hold_q <= ent_any && !ent_write;
      irq_hold_slot_q <= ent_slot;
    end
  end

  // Queue id of the result's slot as its function numbers it, kept with the
  // POST result so that the entry path does not subtract
  assign res_sqid = local_sq(sq[res_slot], fn_map[FnIdxW'(fn[res_slot])]);

  always_comb begin
    cqe.dw0 = dw0[ent_slot];
    cqe.dw1 = '0;
    cqe.sqhd = sqhd[ent_slot];
    cqe.sqid = sqid[ent_slot];
    cqe.cid = cid[ent_slot];
    cqe.phase = phase[ent_slot];
    cqe.status = status[ent_slot];
  end

  // The interrupt request waits in a register beside the entry, which keeps
  // the entry grant, and so the reset inputs, off the request queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_valid_q <= 1'b0;
      raise_vec_q <= '0;
      raise_fn_q <= '0;
    end else if (raise_free) begin
      raise_valid_q <= ent_write && ien[ent_slot];
      raise_vec_q <= vec[ent_slot];
      raise_fn_q <= fn[ent_slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwr_valid_q <= 1'b0;
      hwr_q <= '0;
    end else if (hwr_free) begin
      hwr_valid_q <= msg_valid || ent_write;
      if (msg_valid) begin
        hwr_q <= msg;
      end else begin
        hwr_q.addr <= addr[ent_slot];
        hwr_q.data <= cqe;
        hwr_q.msi  <= 1'b0;
        hwr_q.fn   <= fn[ent_slot];
      end
    end
  end

  assign hwr_valid = hwr_valid_q;
  assign hwr_req   = hwr_q;

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        st[s] <= SlotFree;
        has_tag[s] <= 1'b0;
        reserve[s] <= 1'b0;
        resv_done[s] <= 1'b0;
        kill[s] <= 1'b0;
        tag[s] <= '0;
        sq[s] <= '0;
        cid[s] <= '0;
        fn[s] <= '0;
        dw0[s] <= '0;
        status[s] <= '0;
        addr[s] <= '0;
        phase[s] <= 1'b0;
        sqhd[s] <= '0;
        sqid[s] <= '0;
        vec[s] <= '0;
        ien[s] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (!(st[s] inside {SlotFree, SlotLoad}) && dead[s]) kill[s] <= 1'b1;

        unique case (st[s])
          SlotFree: begin
            if (admit && free_idx == SlotW'(s)) begin
              st[s] <= SlotLoad;
              has_tag[s] <= in_req.has_tag;
              reserve[s] <= in_req.reserve;
              resv_done[s] <= !in_req.reserve;
              kill[s] <= 1'b0;
              tag[s] <= in_req.tag;
              sq[s] <= in_req.sq;
              cid[s] <= in_req.cid;
              fn[s] <= in_req.fn;
              dw0[s] <= in_req.dw0;
              status[s] <= in_req.status;
            end
          end
          SlotLoad: begin
            if (load_valid && load_slot == SlotW'(s)) begin
              st[s] <= SlotOp;
              if (has_tag[s]) begin
                sq[s]  <= load_entry.sq;
                cid[s] <= load_entry.cid;
                fn[s]  <= load_entry.fn;
              end
            end
          end
          SlotOp: begin
            if (op_drop && op_grant[s]) st[s] <= SlotFree;
            else if (op_issue && op_grant[s]) st[s] <= SlotWait;
          end
          SlotWait: begin
            if (cpl_res && res_slot == SlotW'(s)) begin
              if (resv_res) begin
                if (qres.err == QerrCqFull) begin
                  st[s] <= SlotFree;
                end else if (dead[s]) begin
                  st[s] <= SlotOp;
                end else if (qres.err == QerrNone) begin
                  resv_done[s] <= 1'b1;
                  st[s] <= SlotOp;
                end else begin
                  kill[s] <= 1'b1;
                  st[s]   <= SlotOp;
                end
              end else if (dead[s] || qres.err != QerrNone) begin
                st[s] <= SlotFree;
              end else begin
                addr[s] <= qres.addr;
                phase[s] <= qres.phase;
                sqhd[s] <= qres.sqhd;
                sqid[s] <= res_sqid;
                vec[s] <= qres.vec;
                ien[s] <= qres.ien;
                st[s] <= SlotEntry;
              end
            end
          end
          SlotEntry: begin
            if (dead[s]) st[s] <= SlotFree;
            else if (ent_go[s]) st[s] <= SlotFree;
          end
          default: st[s] <= SlotFree;
        endcase
      end
    end
  end

  // Tags go back once their POST is done or the completion is dropped. A
  // drop that meets a POST result waits in the spare register, and no drop
  // is picked while it is full, which keeps results off the issue path.
  assign post_free = post_res && has_tag[res_slot];
  assign drop_free = op_drop && has_tag[op_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_valid_q <= 1'b0;
      tag_free_q <= '0;
      spare_valid <= 1'b0;
      spare_tag <= '0;
      cfs_set_valid_q <= 1'b0;
      cfs_set_fn_q <= '0;
    end else begin
      tag_free_valid_q <= post_free || spare_valid || drop_free;
      if (post_free) tag_free_q <= tag[res_slot];
      else if (spare_valid) tag_free_q <= spare_tag;
      else if (drop_free) tag_free_q <= tag[op_slot];

      if (post_free && drop_free) begin
        spare_valid <= 1'b1;
        spare_tag   <= tag[op_slot];
      end else if (!post_free) begin
        spare_valid <= 1'b0;
      end

      cfs_set_valid_q <= hwr_rsp_valid && hwr_rsp.err;
      cfs_set_fn_q <= hwr_rsp.fn;
    end
  end

  assign tag_free_valid = tag_free_valid_q;
  assign tag_free = tag_free_q;
  assign cfs_set_valid = cfs_set_valid_q;
  assign cfs_set_fn = cfs_set_fn_q;

  tnv_cpl_msix #(
      .Cfg(Cfg)
  ) u_msix (
      .clk(clk),
      .rst_n(rst_n),
      .raise_valid(raise_valid_q),
      .raise_ready(raise_ready),
      .raise_vec(raise_vec_q),
      .raise_fn(raise_fn_q),
      .msg_valid(msg_valid),
      .msg_ready(msg_ready),
      .msg(msg),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .fn_live(fn_live[NumFn-1:0]),
      .flr_valid(flr_clear),
      .flr_fn(seq_done.fn),
      .fn_busy(msix_busy),
      .fn_map(fn_map),
      .vec_owner(vec_owner),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .coalesce(coalesce),
      .vec_cd(vec_cd)
  );

  // Busy levels for tnv_rst. A slot still loading its tag table entry counts
  // for the function its requester named.
  assign flr_clear = seq_done_valid && (seq_done.kind == SeqFlr);

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      cpl_fn_busy[f] = msix_busy[f] || (hwr_valid_q && hwr_q.fn == FnW'(f)) || lane_valid[f]
                       || (raise_valid_q && raise_fn_q == FnW'(f));
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (st[s] != SlotFree && fn[s] == FnW'(f)) cpl_fn_busy[f] = 1'b1;
      end
    end
  end

  // Lanes freed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_done <= '0;
    else lane_done <= lane_release[NumFn-1:0];
  end

  always_comb begin
    for (int unsigned f = 0; f < NumFn; f++) begin
      lane_wrote[f] = 1'b0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (fn[s] == FnW'(f) && freed[s] && sent_q[s]) lane_wrote[f] = 1'b1;
      end
    end
  end

  // AER entry writes and their responses. The write engine answers every
  // host write of ours once, in order, so we number the writes as they are
  // issued and as they are answered, and keep for each function the number
  // of its AER entry write. A function has at most one AER completion out,
  // since tnv_cmd waits for aer_done before it sends the next.
  localparam int unsigned HwrMax = 32;  // B order queue of the write engine
  localparam int unsigned HwrNumW = $clog2(HwrMax) + 1;

  logic hwr_aer_q;
  logic hwr_issue;
  logic [HwrNumW-1:0] hwr_issued_q;
  logic [HwrNumW-1:0] hwr_answered_q;
  logic [FnPad-1:0] aer_wait_q;
  logic [HwrNumW-1:0] aer_num_q[FnPad];
  logic [FnPad-1:0] aer_answer;

  assign hwr_issue = hwr_valid_q && hwr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hwr_aer_q <= 1'b0;
    else if (hwr_free) hwr_aer_q <= !msg_valid && ent_write && reserve[ent_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hwr_issued_q <= '0;
      hwr_answered_q <= '0;
    end else begin
      if (hwr_issue) hwr_issued_q <= hwr_issued_q + 1'b1;
      if (hwr_rsp_valid) hwr_answered_q <= hwr_answered_q + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < FnPad; f++) begin
      aer_answer[f] = hwr_rsp_valid && aer_wait_q[f] && aer_num_q[f] == hwr_answered_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aer_wait_q <= '0;
      for (int unsigned f = 0; f < FnPad; f++) aer_num_q[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < FnPad; f++) begin
        if (aer_answer[f]) aer_wait_q[f] <= 1'b0;
        if (hwr_issue && hwr_aer_q && hwr_q.fn == FnW'(f)) begin
          aer_wait_q[f] <= 1'b1;
          aer_num_q[f]  <= hwr_issued_q;
        end
      end
    end
  end

  // An AER completion is done when its lane lets go of it without a write,
  // or when its entry write is answered. Only an answer without error counts
  // as written, because a write gated by a reset or refused by the host
  // never reached the CQ.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aer_done <= '0;
      aer_written <= '0;
    end else begin
      aer_done <= (lane_release[NumFn-1:0] & ~lane_wrote) | aer_answer[NumFn-1:0];
      aer_written <= aer_answer[NumFn-1:0] & {NumFn{!hwr_rsp.err}};
    end
  end

`ifndef SYNTHESIS
  logic [ NumTags-1:0] tag_held;
  logic [NumSlots-1:0] resv_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held  <= '0;
      resv_seen <= '0;
    end else begin
      if (admit && in_req.has_tag) tag_held[TagIdxW'(in_req.tag)] <= 1'b1;
      if (tag_free_valid) tag_held[TagIdxW'(tag_free)] <= 1'b0;
      for (int unsigned s = 0; s < NumSlots; s++) begin
        if (admit && free_idx == SlotW'(s)) resv_seen[s] <= 1'b0;
        else if (resv_res && res_slot == SlotW'(s) && qres.err == QerrNone) resv_seen[s] <= 1'b1;
      end
    end
  end

  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_hwr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_valid && !hwr_ready |=> hwr_valid && $stable(
      hwr_req
  ));
  a_raise_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      raise_valid_q && !raise_ready |=> raise_valid_q && $stable(
      {raise_vec_q, raise_fn_q}
  ));
  a_irq_hold_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_hold_q |-> st[irq_hold_slot_q] == SlotEntry && ien[irq_hold_slot_q]);
  a_irq_hold_until_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_hold_q && !dead[irq_hold_slot_q] && !raise_free |=> irq_hold_q && $stable(
      irq_hold_slot_q
  ));
  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_res |-> order_valid);
  a_result_slot_waits :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_res |-> st[res_slot] == SlotWait);
  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_res && has_tag[res_slot] |-> qres.tag == tag[res_slot]);
  a_result_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_res |-> qres.op inside {QopPost, QopReserve});
  a_post_after_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && qop.op == QopPost && reserve[qop_slot_q] |-> resv_seen[qop_slot_q]);
  a_spare_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) drop_free |-> !spare_valid);
  a_tag_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_free_valid |-> tag_held[TagIdxW'(tag_free)]);
  a_tag_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit && in_req.has_tag |-> !tag_held[TagIdxW'(in_req.tag)]
      || (tag_free_valid && tag_free == in_req.tag));
  a_written_done :
  assert property (@(posedge clk) disable iff (!rst_n) (aer_written & ~aer_done) == '0);
  a_hwr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      HwrNumW'(hwr_issued_q - hwr_answered_q) <= HwrNumW'(HwrMax));
  a_hwr_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_rsp_valid |-> hwr_issued_q != hwr_answered_q);
  a_aer_answer_fn :
  assert property (@(posedge clk) disable iff (!rst_n)
      aer_answer != '0 |-> $onehot(aer_answer) && !hwr_rsp.msi
      && aer_answer[FnIdxW'(hwr_rsp.fn)]);
  a_aer_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_issue && hwr_aer_q |-> !aer_wait_q[FnIdxW'(hwr_q.fn)]);
  a_aer_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lane_release[NumFn-1:0] & ~lane_wrote & aer_answer[NumFn-1:0]) == '0);
  a_aer_written_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      aer_written != '0 |-> $past(
      hwr_rsp_valid && !hwr_rsp.err && !hwr_rsp.msi
  ) && $onehot(aer_written) && aer_written[FnIdxW'($past(hwr_rsp.fn))]);
  a_aer_entry_fn :
  assert property (@(posedge clk) disable iff (!rst_n)
      hwr_valid && hwr_aer_q |-> !hwr_q.msi);
  a_written_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ent_any && reserve[ent_slot] |=> freed[$past(ent_slot)]);
  a_lane_empty_at_admit :
  assert property (@(posedge clk) disable iff (!rst_n) lane_admit |-> !lane_valid[in_lane]);
  a_lane_slot_reserves :
  assert property (@(posedge clk) disable iff (!rst_n) admit && in_grant[2] |-> in_req.reserve);
  a_slot_no_reserve_from_input :
  assert property (@(posedge clk) disable iff (!rst_n) admit && !in_grant[2] |-> !in_req.reserve);
  a_reserve_slot_cap :
  assert property (@(posedge clk) disable iff (!rst_n) resv_count <= SlotCntW'(MaxReserveSlots));
  a_input_stable_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_cpl_valid && !cmd_cpl_ready |=> cmd_cpl_valid && $stable(
      cmd_cpl
  ));
  a_input_stable_be :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_cpl_valid && !be_cpl_ready |=> be_cpl_valid && $stable(
      be_cpl
  ));
`endif

endmodule
