// Command unit. SQE beats from the reorder buffer are checked in a short
// pipeline, given a tag and written to the command table, and leave as a
// back-end command, a completion, an admin command for the executor or an AER.
// The last stage also pairs fused commands, reading the held Compare back from
// the command table, and a GRANT reads the table again to start the walk.
module tnv_cmd
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    output tnv_arb_weights_t arb_weights[Cfg.num_fn],
    input logic sqe_valid,
    output logic sqe_ready,
    input tnv_hrd_beat_t sqe_beat,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    input tnv_qres_t qres,
    output logic [1:0] tag_return,
    output logic fetch_entry_free,
    output logic refetch_valid,
    input logic refetch_ready,
    output tnv_fetch_req_t refetch_req,
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output tnv_be_cmd_t be_cmd,
    input logic grant_valid,
    output logic grant_ready,
    input tnv_grant_t grant,
    output logic xfer_valid,
    input logic xfer_ready,
    output tnv_xfer_t xfer,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    output logic tagtab_valid,
    output tnv_tagtab_t tagtab,
    input logic tag_free_valid,
    input logic [TagW-1:0] tag_free,
    input logic reg_event_valid,
    output logic reg_event_ready,
    input tnv_event_t reg_event,
    input logic fw_event_valid,
    output logic fw_event_ready,
    input tnv_event_t fw_event,
    input logic ns_wr_valid,
    input tnv_be_ns_t ns_wr,
    input tnv_be_fn_t fn_map[Cfg.num_fn],
    output logic event_ack_valid,
    input logic event_ack_ready,
    output logic [FnW-1:0] event_ack_fn,
    output logic [31:0] event_ack_dw0
);

  localparam int unsigned TagIdxW = $clog2(Cfg.num_tags);
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);

  // Input register
  logic a_valid;
  logic a_take;
  tnv_hrd_beat_t a_beat;
  tnv_fetch_ctx_t a_ctx;
  logic advance;

  tnv_skid #(
      .data_t(tnv_hrd_beat_t)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sqe_valid),
      .in_ready(sqe_ready),
      .in_data(sqe_beat),
      .out_valid(a_valid),
      .out_ready(advance),
      .out_data(a_beat)
  );

  assign a_ctx  = tnv_fetch_ctx_t'(a_beat.ctx);
  assign a_take = a_valid && advance;

  // Fetch table
  logic [Cfg.num_q-1:0] cq_small;
  logic a_normal;
  logic [EntW-1:0] a_entry;
  logic [SlotOffW-1:0] a_off;
  logic a_first;
  logic a_last;
  logic a_retry;
  logic a_at_tail;
  logic a_small_cq;

  logic settle_valid;
  logic start_valid;
  logic fix_valid;
  logic query_next_bad;
  logic query_next_done;
  logic [EntW-1:0] query_next_entry;
  logic [SlotOffW-1:0] query_next_off;
  logic query_prev_bad;
  logic [EntW-1:0] query_prev_entry;
  logic [SlotOffW-1:0] query_prev_off;
  logic query_consumed;
  logic cover_valid;
  logic [EntW-1:0] cover_entry;
  logic [SlotOffW:0] cover_upto;
  logic consume_issue;
  logic late_in_ready;
  logic [Cfg.num_q-1:0] sq_deleting;
  logic rewind_start;
  logic link_set;
  logic link_take;
  logic [TagW-1:0] c_tag;
  logic query_later;
  logic [EntW-1:0] query_later_entry;
  logic query_rewind_busy;
  logic query_link_valid;
  logic [TagW-1:0] query_link_tag;

  logic drop_valid;
  logic drop_ready;
  logic [TagW-1:0] drop_tag;
  logic orphan_valid;
  logic orphan_ready;
  logic [TagW-1:0] orphan_tag;

  logic consume_valid;
  logic consume_ready;
  tnv_qop_t consume_qop;
  logic rewind_valid;
  logic rewind_ready;
  tnv_qop_t rewind_qop;

  logic c_valid;
  tnv_cmd_dec_t c;

  tnv_cmd_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .qres_valid(qres_valid),
      .qres(qres),
      .cq_small(cq_small),
      .beat_take(a_take),
      .beat_ctx(a_ctx),
      .beat_err(a_beat.err),
      .beat_normal(a_normal),
      .beat_entry(a_entry),
      .beat_off(a_off),
      .beat_first(a_first),
      .beat_last(a_last),
      .beat_retry(a_retry),
      .beat_at_tail(a_at_tail),
      .beat_small_cq(a_small_cq),
      .settle_valid(settle_valid),
      .settle_entry(c.entry),
      .start_valid(start_valid),
      .start_entry(c.entry),
      .fix_valid(fix_valid),
      .fix_entry(c.entry),
      .fix_off(c.off),
      .rewind_start(rewind_start),
      .rewind_entry(c.entry),
      .rewind_tag(c_tag),
      .link_set(link_set),
      .link_set_entry(query_later_entry),
      .link_set_tag(c_tag),
      .link_take(link_take),
      .link_take_entry(c.entry),
      .query_sq(c.sq),
      .query_entry(c.entry),
      .query_off(c.off),
      .query_later(query_later),
      .query_later_entry(query_later_entry),
      .query_rewind_busy(query_rewind_busy),
      .query_link_valid(query_link_valid),
      .query_link_tag(query_link_tag),
      .query_next_bad(query_next_bad),
      .query_next_done(query_next_done),
      .query_next_entry(query_next_entry),
      .query_next_off(query_next_off),
      .query_prev_bad(query_prev_bad),
      .query_prev_entry(query_prev_entry),
      .query_prev_off(query_prev_off),
      .query_consumed(query_consumed),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_tag(drop_tag),
      .orphan_valid(orphan_valid),
      .orphan_ready(orphan_ready),
      .orphan_tag(orphan_tag),
      .entry_free(fetch_entry_free),
      .consume_valid(consume_valid),
      .consume_ready(consume_ready),
      .consume_qop(consume_qop),
      .consume_load(cover_valid),
      .consume_load_entry(cover_entry),
      .consume_load_upto(cover_upto),
      .consume_issue(consume_issue),
      .rewind_valid(rewind_valid),
      .rewind_ready(rewind_ready),
      .rewind_qop(rewind_qop),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req)
  );

  // Checks
  logic [31:0] lookup_nsid;
  tnv_lbaf_t lookup_lbaf;

  tnv_cmd_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .a_valid(a_valid),
      .a_beat(a_beat),
      .a_normal(a_normal),
      .a_entry(a_entry),
      .a_off(a_off),
      .a_first(a_first),
      .a_last(a_last),
      .a_retry(a_retry),
      .a_at_tail(a_at_tail),
      .a_small_cq(a_small_cq),
      .advance(advance),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .lookup_nsid(lookup_nsid),
      .lookup_lbaf(lookup_lbaf),
      .c_valid(c_valid),
      .c(c)
  );

  // Tags and credits
  logic alloc_ready;
  logic [TagW-1:0] alloc_tag;
  logic alloc;
  logic untagged;

  tnv_cmd_tags #(
      .NumTags(Cfg.num_tags)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_ready(alloc_ready),
      .alloc_tag(alloc_tag),
      .alloc(alloc),
      .free_valid(tag_free_valid),
      .free_tag(tag_free),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_tag(drop_tag),
      .untagged(untagged),
      .tag_return(tag_return)
  );

  // Command table port, shared by the last stage and the grant reader
  logic table_req;
  logic table_we;
  logic [TagIdxW-1:0] table_addr;
  tnv_cmd_entry_t table_wdata;
  tnv_cmd_entry_t table_rdata;

  tnv_ram_1rw #(
      .Depth(Cfg.num_tags),
      .Width($bits(tnv_cmd_entry_t))
  ) u_table (
      .clk(clk),
      .req(table_req),
      .we(table_we),
      .addr(table_addr),
      .wdata(table_wdata),
      .rdata(table_rdata)
  );

  // Output queues
  logic be_push;
  tnv_be_cmd_t be_push_data;
  logic be_in_ready;
  logic [OutCountW-1:0] be_count;

  tnv_fifo #(
      .data_t(tnv_be_cmd_t),
      .Depth (OutDepth)
  ) u_be_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(be_push),
      .in_ready(be_in_ready),
      .in_data(be_push_data),
      .out_valid(be_cmd_valid),
      .out_ready(be_cmd_ready),
      .out_data(be_cmd),
      .count(be_count)
  );

  logic cpl_push;
  tnv_cpl_req_t cpl_push_data;
  logic cpl_in_ready;
  logic [OutCountW-1:0] cpl_count_unused;

  tnv_fifo #(
      .data_t(tnv_cpl_req_t),
      .Depth (OutDepth)
  ) u_cpl_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(cpl_push),
      .in_ready(cpl_in_ready),
      .in_data(cpl_push_data),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl_req),
      .count(cpl_count_unused)
  );

  // Admin executor and events
  logic admin_valid;
  logic admin_ready;
  tnv_cmd_admin_t admin_cmd;
  logic admin_qop_valid;
  logic admin_qop_ready;
  tnv_qop_t admin_qop;
  logic admin_cpl_valid;
  logic admin_cpl_ready;
  tnv_cpl_req_t admin_cpl;

  tnv_cmd_admin #(
      .Cfg(Cfg)
  ) u_admin (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_map(fn_map),
      .cmd_valid(admin_valid),
      .cmd_ready(admin_ready),
      .cmd(admin_cmd),
      .qop_valid(admin_qop_valid),
      .qop_ready(admin_qop_ready),
      .qop(admin_qop),
      .qres_valid(qres_valid),
      .qres(qres),
      .cpl_valid(admin_cpl_valid),
      .cpl_ready(admin_cpl_ready),
      .cpl_req(admin_cpl),
      .arb_weights(arb_weights),
      .cq_small(cq_small),
      .sq_deleting(sq_deleting)
  );

  logic [Cfg.num_fn-1:0] aer_full;
  logic aer_room;
  logic aer_push;
  logic event_cpl_valid;
  logic event_cpl_ready;
  tnv_cpl_req_t event_cpl;
  logic unreserve_valid;
  logic unreserve_ready;
  tnv_qop_t unreserve_qop;

  tnv_cmd_event #(
      .Cfg(Cfg)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .reg_event_valid(reg_event_valid),
      .reg_event_ready(reg_event_ready),
      .reg_event(reg_event),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .unmask_valid(fw_event_valid && fw_event.unmask),
      .unmask_fn(fw_event.fn),
      .unmask_type(fw_event.event_type),
      .aer_full(aer_full),
      .aer_room(aer_room),
      .aer_push(aer_push),
      .aer_fn(c.fn),
      .aer_cid(c.sqe.cid),
      .cpl_valid(event_cpl_valid),
      .cpl_ready(event_cpl_ready),
      .cpl_req(event_cpl),
      .unreserve_valid(unreserve_valid),
      .unreserve_ready(unreserve_ready),
      .unreserve_qop(unreserve_qop),
      .ack_valid(event_ack_valid),
      .ack_ready(event_ack_ready),
      .ack_fn(event_ack_fn),
      .ack_dw0(event_ack_dw0)
  );

  // Grant reader
  logic g1_go;
  logic g1_urgent;
  logic [TagIdxW-1:0] g1_addr;
  logic c_port;

  tnv_cmd_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .port_busy(c_port),
      .read_req(g1_go),
      .read_addr(g1_addr),
      .urgent(g1_urgent),
      .rdata(table_rdata),
      .lookup_nsid(lookup_nsid),
      .lookup_lbaf(lookup_lbaf),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer)
  );

  // Last stage: pairing and hand-off
  localparam int unsigned WaitDepth = 4;

  logic c_cpl;
  logic c_cpl_direct;
  tnv_cpl_req_t c_cpl_data;
  logic late_valid;
  tnv_cpl_req_t late_req;

  typedef enum logic [1:0] {
    CsMain,
    CsPairRead,
    CsPairDecide,
    CsPairFinish
  } cstate_e;

  typedef enum logic [3:0] {
    ActNone,
    ActCplUntagged,
    ActAer,
    ActCpl,
    ActHold,
    ActWait,
    ActLink,
    ActRewind,
    ActBe,
    ActAdmin
  } act_e;

  cstate_e cstate;
  logic h_valid;
  logic [TagW-1:0] h_tag;
  logic partner_done;
  logic [TagW-1:0] p_tag;
  logic p_write;
  logic [WaitDepth-1:0] p_wait;
  logic [TagW-1:0] x_tag;
  logic fin_be;
  tnv_status_t fin_status;

  // Fused commands waiting for a partner that is being read again, by the
  // fetch table slot of that partner
  logic [WaitDepth-1:0] wait_valid;
  logic [EntW-1:0] wait_entry[WaitDepth];
  logic [SlotOffW-1:0] wait_off[WaitDepth];
  logic [TagW-1:0] wait_tag[WaitDepth];
  logic [WaitDepth-1:0] wait_second;

  logic [WaitDepth-1:0] wait_hit_vec;
  logic wait_hit;
  logic [TagW-1:0] wait_hit_tag;
  logic wait_hit_second;
  logic [WaitDepth-1:0] wait_free_vec;
  logic wait_free;

  always_comb begin
    wait_hit_tag = '0;
    wait_hit_second = 1'b0;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      wait_hit_vec[w] = wait_valid[w] && !c.normal && wait_entry[w] == c.entry
          && wait_off[w] == c.off;
      if (wait_hit_vec[w]) begin
        wait_hit_tag |= wait_tag[w];
        wait_hit_second |= wait_second[w];
      end
    end
  end

  assign wait_hit = wait_hit_vec != '0;
  assign wait_free_vec = ~wait_valid & (wait_valid + 1'b1);
  assign wait_free = wait_valid != '1;

  logic c_good;
  logic c_second;
  logic c_first;
  logic c_deleting;
  logic partner_h;
  logic partner_l;
  logic partner_w;
  logic partner_write;
  logic partner;
  logic [TagW-1:0] partner_tag;
  logic wait_convert;
  logic wait_keep;
  logic rewind_wait;
  logic cpl_room;

  assign c_good = c.kind != KindRetry && c.kind != KindFetchError;
  assign c_second = c.kind == KindIo && c.fuse_second;
  assign c_first = c.kind == KindIo && c.fuse_first;
  assign c_deleting = 32'(c.sq) < Cfg.num_q && sq_deleting[QIdxW'(c.sq)];
  assign partner_h = h_valid && c.normal;
  assign partner_l = c.normal && c.first && query_link_valid;
  assign partner_w = wait_hit;
  assign partner_write = partner_w && wait_hit_second;
  assign partner_tag = partner_h ? h_tag : partner_l ? query_link_tag : wait_hit_tag;

  // A failed read of the held Compare's partner turns the hold into a wait
  // for the refetch, and a refetch that fails again keeps it
  assign wait_convert = c.kind == KindRetry && (partner_h || partner_l) && !partner_done
      && wait_free;
  assign wait_keep = c.kind == KindRetry && partner_w;
  assign partner = (partner_h || partner_l || partner_w) && !partner_done && !wait_convert
      && !wait_keep;

  // Nothing of an SQ is taken while its REWIND is out
  assign rewind_wait = query_rewind_busy;

  // A deleting SQ's completions go through the late buffer
  assign cpl_room = c_deleting ? late_in_ready : cpl_in_ready;

  // Standalone action of the command in the last stage
  act_e act;
  tnv_status_t act_status;

  always_comb begin
    act = ActNone;
    act_status = '0;
    if (c.kind == KindRetry) begin
      act = ActNone;
    end else if (c.kind == KindFetchError) begin
      act = ActCplUntagged;
      act_status = status_of(SctGeneric, ScDataXferError);
    end else if (c.kind == KindAer && !c.fail) begin
      if (32'(c.fn) >= Cfg.num_fn || aer_full[FnIdxW'(c.fn)]) begin
        act = ActCplUntagged;
        act_status = status_of(SctCmdSpecific, ScAerLimitExceeded);
      end else begin
        act = ActAer;
      end
    end else if (c_first) begin
      act = ActCpl;
      act_status = c.early_fail ? c.status : status_of(SctGeneric, ScAbortMissingFused);
      if (c.normal && !c.last) act = ActHold;
      else if (c.small_cq) act = ActCpl;
      else if (!c.normal && query_next_bad) act = wait_free ? ActWait : ActCpl;
      else if (!c.normal && query_next_done) act = ActCpl;
      else if (query_later) act = ActLink;
      else if (!c.at_tail) act = ActRewind;
    end else if (c_second) begin
      act = (query_prev_bad && wait_free) ? ActWait : ActCpl;
      act_status = c.early_fail ? c.status : status_of(SctGeneric, ScAbortMissingFused);
    end else if (c.fail) begin
      act = ActCpl;
      act_status = c.status;
    end else if (c.kind == KindIo || c.kind == KindAdminFw) begin
      act = ActBe;
    end else begin
      act = ActAdmin;
    end
  end

  logic act_tagged;
  logic act_writes;
  logic act_cpl;
  logic act_ok;

  assign act_tagged = act inside {ActCpl, ActHold, ActWait, ActLink, ActRewind, ActBe, ActAdmin};
  assign act_writes = act inside {ActHold, ActWait, ActLink, ActRewind, ActBe};
  assign act_cpl = act inside {ActCplUntagged, ActCpl};
  assign act_ok = (!act_tagged || alloc_ready) && (!act_cpl || cpl_room)
      && (act != ActBe || be_in_ready) && (act != ActAdmin || admin_ready)
      && (act != ActAer || aer_room) && (!act_writes || !g1_urgent);

  // Step decisions. A partner is always read back first: a pair needs its
  // SQE, and a partner left alone needs its own status. The held partner is
  // the Compare, except after a refetch of the Compare, when the Write waits.
  logic main_step;
  logic pairing;
  logic pair_write;
  logic main_read;
  logic main_pair;
  logic main_done;
  logic pair_ok;
  logic decide_step;
  logic missing_step;
  logic finish_step;
  logic c_leave;

  assign pair_write = (cstate == CsMain) ? partner_write : p_write;
  assign main_step = cstate == CsMain && c_valid && !rewind_wait;
  assign pairing = c_good && (pair_write ? c_first : c_second);
  assign main_read = main_step && partner
      && (!pairing || (alloc_ready && be_count <= OutCountW'(OutDepth - 2)));
  assign main_pair = main_read && pairing;
  assign main_done = main_step && !partner && act_ok;
  assign pair_ok = !c.fail && !table_rdata.fail;
  assign decide_step = cstate == CsPairDecide && pairing && (pair_ok || cpl_room);
  assign missing_step = cstate == CsPairDecide && !pairing && cpl_room;
  assign finish_step = cstate == CsPairFinish && (fin_be || cpl_room) && (p_write || !g1_urgent);
  assign c_leave = main_done || finish_step;

  assign advance = !c_valid || c_leave;
  assign c_tag = alloc_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cstate <= CsMain;
      h_valid <= 1'b0;
      h_tag <= '0;
      partner_done <= 1'b0;
      p_tag <= '0;
      p_write <= 1'b0;
      p_wait <= '0;
      x_tag <= '0;
      fin_be <= 1'b0;
      fin_status <= '0;
    end else begin
      unique case (cstate)
        CsMain: begin
          if (main_read) begin
            p_tag <= partner_tag;
            p_write <= partner_write;
            p_wait <= partner_w ? wait_hit_vec : '0;
            cstate <= CsPairRead;
          end
          if (main_pair) x_tag <= alloc_tag;
          if (main_done) begin
            partner_done <= 1'b0;
            if (act == ActHold) begin
              h_valid <= 1'b1;
              h_tag   <= alloc_tag;
            end
            if (wait_convert && partner_h) h_valid <= 1'b0;
          end
        end
        CsPairRead: begin
          cstate <= CsPairDecide;
        end
        CsPairDecide: begin
          if (missing_step) begin
            if (partner_h) h_valid <= 1'b0;
            partner_done <= 1'b1;
            cstate <= CsMain;
          end
          if (decide_step) begin
            if (partner_h) h_valid <= 1'b0;
            fin_be <= pair_ok;
            fin_status <= c.fail ? c.status : status_of(SctGeneric, ScAbortFailedFused);
            cstate <= CsPairFinish;
          end
        end
        default: begin
          if (finish_step) begin
            partner_done <= 1'b0;
            cstate <= CsMain;
          end
        end
      endcase
    end
  end

  // Waits open for a fused command whose partner slot is being read again,
  // and close when that partner has been read back
  logic wait_open;
  logic [EntW-1:0] wait_open_entry;
  logic [SlotOffW-1:0] wait_open_off;
  logic [TagW-1:0] wait_open_tag;

  assign wait_open = main_done && (act == ActWait || wait_convert);
  always_comb begin
    if (wait_convert) begin
      wait_open_entry = c.entry;
      wait_open_off = c.off;
      wait_open_tag = partner_tag;
    end else if (c_first) begin
      wait_open_entry = query_next_entry;
      wait_open_off = query_next_off;
      wait_open_tag = alloc_tag;
    end else begin
      wait_open_entry = query_prev_entry;
      wait_open_off = query_prev_off;
      wait_open_tag = alloc_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
      wait_second <= '0;
      for (int unsigned w = 0; w < WaitDepth; w++) begin
        wait_entry[w] <= '0;
        wait_off[w] <= '0;
        wait_tag[w] <= '0;
      end
    end else begin
      if (missing_step || decide_step) wait_valid <= wait_valid & ~p_wait;
      for (int unsigned w = 0; w < WaitDepth; w++) begin
        if (wait_open && wait_free_vec[w]) begin
          wait_valid[w] <= 1'b1;
          wait_entry[w] <= wait_open_entry;
          wait_off[w] <= wait_open_off;
          wait_tag[w] <= wait_open_tag;
          wait_second[w] <= !wait_convert && c_second;
        end
      end
    end
  end

  // Tags, credits and fetch table reports
  assign alloc = main_pair || (main_done && act_tagged);
  assign untagged = main_done && (act == ActCplUntagged || act == ActAer);
  assign settle_valid = c_leave && c.normal && c.last;
  assign start_valid = c_leave && c.normal && c.first;
  assign fix_valid = c_leave && !c.normal && c.kind != KindRetry;
  assign rewind_start = main_done && act == ActRewind;
  assign link_set = main_done && act == ActLink;
  assign link_take = partner_l && (missing_step || decide_step || (main_done && wait_convert));
  assign aer_push = main_done && act == ActAer;
  assign orphan_ready = cpl_in_ready && !c_cpl_direct && !late_valid && !admin_cpl_valid
      && !event_cpl_valid;

  // Tag table entry, written when the tag is given
  always_comb begin
    tagtab_valid = (main_done && act_tagged) || (finish_step);
    tagtab.tag = finish_step ? x_tag : alloc_tag;
    tagtab.sq = c.sq;
    tagtab.cid = c.sqe.cid;
    tagtab.fn = c.fn;
  end

  // Command table port. The partner's word must stay on the read port until
  // it is used; a write leaves it there, so a Compare decoded after its Write
  // is written while the Write's word is still to be sent.
  logic pair_write_now;
  logic table_from_rdata;
  logic table_pair_c;

  assign pair_write_now = cstate == CsPairDecide && decide_step && pair_ok && p_write;
  assign c_port = (main_done && act_writes) || cstate == CsPairRead || cstate == CsPairDecide
      || (finish_step && fin_be && !p_write);
  assign table_req = c_port || g1_go;
  assign table_we = (main_done && act_writes) || (finish_step && fin_be && !p_write)
      || pair_write_now;
  always_comb begin
    if (pair_write_now || cstate == CsPairFinish) table_addr = TagIdxW'(x_tag);
    else if (cstate == CsPairRead || cstate == CsPairDecide) table_addr = TagIdxW'(p_tag);
    else if (c_port) table_addr = TagIdxW'(alloc_tag);
    else table_addr = g1_addr;
    table_wdata.early_fail = c.early_fail;
    table_wdata.fail = c.fail;
    table_wdata.status = c.status;
    table_wdata.fn = c.fn;
    table_wdata.admin = c.kind != KindIo;
    table_wdata.dir = c.dir;
    table_wdata.len = c.len;
    table_wdata.sqe = c.sqe;
  end

  // Back-end commands. A pair goes out Compare first: the held word first
  // when it is the Compare, the decoded command first when it is.
  assign table_from_rdata = (cstate == CsPairDecide && !p_write)
      || (cstate == CsPairFinish && p_write);
  assign table_pair_c = (cstate == CsPairDecide && p_write)
      || (cstate == CsPairFinish && !p_write);
  assign be_push = (main_done && act == ActBe) || (decide_step && pair_ok)
      || (finish_step && fin_be);
  always_comb begin
    be_push_data = '0;
    if (table_from_rdata) begin
      be_push_data.tag = p_tag;
      be_push_data.fn = table_rdata.fn;
      be_push_data.xfer = table_rdata.len != '0;
      be_push_data.linked = 1'b1;
      be_push_data.link_tag = x_tag;
      be_push_data.xfer_len = table_rdata.len;
      be_push_data.sqe = table_rdata.sqe;
    end else begin
      be_push_data.tag = table_pair_c ? x_tag : alloc_tag;
      be_push_data.fn = c.fn;
      be_push_data.admin = c.kind == KindAdminFw;
      be_push_data.xfer = (c.kind == KindAdminFw) ? c.dir != DirNone : c.len != '0;
      be_push_data.linked = table_pair_c;
      be_push_data.link_tag = table_pair_c ? p_tag : '0;
      be_push_data.xfer_len = c.len;
      be_push_data.sqe = c.sqe;
    end
  end

  // Admin executor input
  assign admin_valid = main_done && act == ActAdmin;
  always_comb begin
    admin_cmd.tag = alloc_tag;
    admin_cmd.fn = c.fn;
    admin_cmd.opc = c.sqe.opc;
    admin_cmd.cdw10 = c.sqe.cdw10;
    admin_cmd.cdw11 = c.sqe.cdw11;
    admin_cmd.dptr1 = c.sqe.dptr1;
  end

  // Completions: the last stage first, then the late buffer, the executor,
  // events and orphans
  assign c_cpl = missing_step || (main_done && act_cpl) || (decide_step && !pair_ok)
      || (finish_step && !fin_be);
  assign c_cpl_direct = c_cpl && !c_deleting;
  always_comb begin
    c_cpl_data = '0;
    c_cpl_data.has_tag = 1'b1;
    if (missing_step) begin
      c_cpl_data.tag = p_tag;
      c_cpl_data.status = table_rdata.early_fail ? table_rdata.status :
          status_of(SctGeneric, ScAbortMissingFused);
    end else if (cstate == CsMain) begin
      c_cpl_data.has_tag = act != ActCplUntagged;
      c_cpl_data.tag = alloc_tag;
      c_cpl_data.sq = c.sq;
      c_cpl_data.fn = c.fn;
      c_cpl_data.cid = (c.kind == KindFetchError) ? 16'hFFFF : c.sqe.cid;
      c_cpl_data.status = act_status;
    end else if (cstate == CsPairDecide) begin
      c_cpl_data.tag = p_tag;
      c_cpl_data.status = table_rdata.fail ? table_rdata.status :
          status_of(SctGeneric, ScAbortFailedFused);
    end else begin
      c_cpl_data.tag = x_tag;
      c_cpl_data.status = fin_status;
    end
  end

  // The slot of the decoded command stands for its partner's too, which is
  // never later
  logic late_ready;
  logic consume_sent;

  assign consume_sent = qop_valid && qop_ready && qop.op == QopConsume;
  assign late_ready = cpl_in_ready && !c_cpl_direct;

  tnv_cmd_late #(
      .Depth(8)
  ) u_late (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(c_cpl && c_deleting),
      .push_ready(late_in_ready),
      .push_req(c_cpl_data),
      .push_entry(c.entry),
      .push_off(c.off),
      .push_consumed(query_consumed),
      .cover_valid(cover_valid),
      .cover_entry(cover_entry),
      .cover_upto(cover_upto),
      .consume_issue(consume_issue),
      .consume_sent(consume_sent),
      .out_valid(late_valid),
      .out_ready(late_ready),
      .out_req(late_req)
  );

  assign admin_cpl_ready = cpl_in_ready && !c_cpl_direct && !late_valid;
  assign event_cpl_ready = cpl_in_ready && !c_cpl_direct && !late_valid && !admin_cpl_valid;
  assign cpl_push = cpl_in_ready
      && (c_cpl_direct || late_valid || admin_cpl_valid || event_cpl_valid || orphan_valid);
  always_comb begin
    if (c_cpl_direct) begin
      cpl_push_data = c_cpl_data;
    end else if (late_valid) begin
      cpl_push_data = late_req;
    end else if (admin_cpl_valid) begin
      cpl_push_data = admin_cpl;
    end else if (event_cpl_valid) begin
      cpl_push_data = event_cpl;
    end else begin
      cpl_push_data = '0;
      cpl_push_data.has_tag = 1'b1;
      cpl_push_data.tag = orphan_tag;
      cpl_push_data.status = status_of(SctGeneric, ScAbortMissingFused);
    end
  end

  // Queue context operations: executor, REWIND, CONSUME, reservation returns
  logic qop_push;
  tnv_qop_t qop_push_data;
  logic qop_in_ready;
  logic [1:0] qop_count_unused;

  assign admin_qop_ready = qop_in_ready;
  assign rewind_ready = qop_in_ready && !admin_qop_valid;
  assign consume_ready = qop_in_ready && !admin_qop_valid && !rewind_valid;
  assign unreserve_ready = qop_in_ready && !admin_qop_valid && !rewind_valid && !consume_valid;
  assign qop_push = qop_in_ready
      && (admin_qop_valid || rewind_valid || consume_valid || unreserve_valid);
  always_comb begin
    if (admin_qop_valid) qop_push_data = admin_qop;
    else if (rewind_valid) qop_push_data = rewind_qop;
    else if (consume_valid) qop_push_data = consume_qop;
    else qop_push_data = unreserve_qop;
  end

  tnv_fifo #(
      .data_t(tnv_qop_t),
      .Depth (2)
  ) u_qop_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(qop_push),
      .in_ready(qop_in_ready),
      .in_data(qop_push_data),
      .out_valid(qop_valid),
      .out_ready(qop_ready),
      .out_data(qop),
      .count(qop_count_unused)
  );

`ifndef SYNTHESIS
  // Credits: every SQE of a FETCH result is paid back once
  logic [TagW+1:0] credits_out;
  logic fetch_result;

  assign fetch_result = qres_valid && qres.op == QopFetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_out <= '0;
    end else begin
      credits_out <= credits_out + (fetch_result ? (TagW + 2)'(qres.count) : '0)
          - (TagW + 2)'(tag_return);
    end
  end

  a_credits_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= (TagW + 2)'(Cfg.num_tags));
  a_cpl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) c_cpl_direct |-> cpl_in_ready);
  a_late_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) c_cpl && c_deleting |-> late_in_ready);
  a_wait_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wait_hit_vec));
  a_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) wait_open |-> wait_free);
  a_be_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) be_push |-> be_in_ready);
  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_port && g1_go));
  a_be_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_cmd_valid && !be_cmd_ready |=> be_cmd_valid && $stable(
      be_cmd
  ));
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_req
  ));
  a_qop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qop_valid && !qop_ready |=> qop_valid && $stable(
      qop
  ));
  a_pair_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_step && pair_ok |=> cstate == CsPairFinish && fin_be);
  a_pair_finish_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      cstate == CsPairFinish && be_push |-> finish_step);
  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) main_done && act == ActHold |-> !h_valid);
  a_tag_before_cpl :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_cpl && c_cpl_data.has_tag && cstate == CsMain |-> tagtab_valid);
`endif

endmodule
