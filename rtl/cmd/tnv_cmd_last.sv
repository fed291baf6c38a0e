// Last stage of tnv_cmd and its command table. Each decoded command is given
// its tag here and leaves as a back-end command, a completion, an admin
// command or an AER. Fused commands are paired here: a held partner is read
// back from the command table, and a pair goes to the back end Compare first.
module tnv_cmd_last
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned TagIdxW = $clog2(Cfg.num_tags),
    localparam int unsigned SqGroups = (Cfg.num_q + SqGroupSize - 1) / SqGroupSize,
    localparam int unsigned OutCountW = $clog2(4 + 1)
) (
    input logic clk,
    input logic rst_n,

    // Decoded command
    input logic c_valid,
    input tnv_cmd_dec_t c,
    input logic [Cfg.num_fn-1:0] c_fn_hot,
    input logic [SqGroups-1:0] c_sq_group,
    input logic [SqGroupSize-1:0] c_sq_member,
    output logic advance,
    input logic [Cfg.num_q-1:0] sq_deleting,
    output logic c_deleting,
    input logic [Cfg.num_fn-1:0] delete_unchecked,
    input logic [Cfg.num_fn-1:0] fn_stop,

    // Fetch table queries and reports
    input logic query_later,
    input logic query_rewind_busy,
    input logic query_link_valid,
    input logic [TagW-1:0] query_link_tag,
    input logic query_next_bad,
    input logic query_next_done,
    input logic [EntW-1:0] query_next_entry,
    input logic [SlotOffW-1:0] query_next_off,
    input logic query_prev_bad,
    input logic [EntW-1:0] query_prev_entry,
    input logic [SlotOffW-1:0] query_prev_off,
    input logic query_consumed,
    input logic query_front,
    input logic query_bounce_ok,
    output logic settle_valid,
    output logic start_valid,
    output logic fix_valid,
    output logic rewind_start,
    output logic link_set,
    output logic link_take,
    output logic bounce,

    // Tags
    input logic alloc_ready,
    input logic [TagW-1:0] alloc_tag,
    output logic alloc,
    output logic untagged,
    output logic tagtab_valid,
    output tnv_tagtab_t tagtab,

    // Events
    input logic [Cfg.num_fn-1:0] aer_full,
    input logic aer_room,
    output logic aer_push,

    // Grant reader on the command table port
    input logic g1_go,
    input logic g1_urgent,
    input logic [TagIdxW-1:0] g1_addr,
    output logic c_port,
    output tnv_cmd_entry_t table_rdata,

    // Hand-off
    output logic be_push,
    output tnv_be_cmd_t be_push_data,
    input logic be_in_ready,
    input logic [OutCountW-1:0] be_count,
    output logic admin_valid,
    input logic admin_ready,
    output tnv_cmd_admin_t admin_cmd,
    output logic c_cpl,
    output tnv_cpl_req_t c_cpl_data,
    input logic cpl_in_ready,
    input logic late_in_ready,
    input logic front_in_ready
);

  localparam int unsigned WaitKeyW = EntW + SlotOffW;
  localparam int unsigned WaitPlaces = 1 << WaitKeyW;
  localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1;
  localparam int unsigned QIdxW = $clog2(Cfg.num_q);
  localparam int unsigned OutDepth = 4;

  // Command table, shared by the last stage and the grant reader
  logic table_req;
  logic table_we;
  logic [TagIdxW-1:0] table_addr;
  tnv_cmd_entry_t table_wdata;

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
    ActAdmin,
    ActDrop
  } act_e;

  cstate_e cstate;
  logic h_valid;
  logic [TagW-1:0] h_tag;
  logic partner_done;
  logic [TagW-1:0] p_tag;
  logic p_write;
  logic p_wait;
  logic p_wait_write;
  logic p_wait_both;
  logic [WaitKeyW-1:0] p_wait_key;
  logic [TagW-1:0] x_tag;
  logic fin_be;
  tnv_status_t fin_status;

  // Fused commands waiting for a partner that is being read again, kept at
  // the partner's fetch table slot. Each slot has a place for the Compare
  // before it and one for the Write after it, and each of those is a single
  // SQE, so a wait always finds its place free. When both wait for one slot,
  // the one that cannot pair with it is completed first.
  logic [WaitPlaces-1:0] cmp_valid;
  logic [TagW-1:0] cmp_tag[WaitPlaces];
  logic [WaitPlaces-1:0] wr_valid;
  logic [TagW-1:0] wr_tag[WaitPlaces];

  logic [WaitKeyW-1:0] wait_key;
  logic cmp_hit;
  logic wr_hit;
  logic wait_hit;
  logic wait_both;
  logic [TagW-1:0] wait_hit_tag;
  logic wait_hit_second;

  logic c_good;
  logic c_second;
  logic c_first;
  logic c_stop;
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
  assign c_stop = (fn_stop & c_fn_hot) != '0;

  // Waits on the slot of this SQE
  assign wait_key = {c.entry, c.off};
  assign cmp_hit = cmp_valid[wait_key] && !c.normal;
  assign wr_hit = wr_valid[wait_key] && !c.normal;
  assign wait_hit = cmp_hit || wr_hit;
  assign wait_both = cmp_hit && wr_hit;
  assign wait_hit_second = wr_hit && (!cmp_hit || c_second);
  assign wait_hit_tag = wait_hit_second ? wr_tag[wait_key] : cmp_tag[wait_key];

  assign partner_h = h_valid && c.normal;
  assign partner_l = c.normal && c.first && query_link_valid;
  assign partner_w = wait_hit;
  assign partner_write = partner_w && wait_hit_second;
  assign partner_tag = partner_h ? h_tag : partner_l ? query_link_tag : wait_hit_tag;

  // A failed read of the held Compare's partner turns the hold into a wait
  // for the refetch, and a refetch that fails again keeps it
  assign wait_convert = c.kind == KindRetry && (partner_h || partner_l) && !partner_done;
  assign wait_keep = c.kind == KindRetry && partner_w;
  assign partner = (partner_h || partner_l || partner_w) && !partner_done && !wait_convert
      && !wait_keep;

  // Nothing of an SQ is taken while its REWIND is out
  assign rewind_wait = query_rewind_busy;

  // An I/O command waits while a Delete of its function is on its way to the
  // executor's checks, which set the SQ's deleting mark
  logic delete_wait;

  assign delete_wait = c.kind == KindIo && !c_stop && (delete_unchecked & c_fn_hot) != '0;

  // A deleting SQ's completions wait in the late buffer for their CONSUME.
  // When it is full, the one whose CONSUME needs nothing more from the
  // pipeline takes the front buffer, and any other is sent back to be read
  // again. Waiting here instead would hold back the refetched SQEs that the
  // late buffer itself waits for.
  logic front_ok;

  assign front_ok = query_consumed || query_front;
  assign cpl_room = c_deleting ? late_in_ready || (front_ok && front_in_ready) : cpl_in_ready;

  // Deleting flag of the command's SQ, by group and member. SQs past num_q
  // read the padding, which is zero.
  localparam int unsigned SqPad = SqGroups * SqGroupSize;

  logic [SqPad-1:0] deleting_pad;
  logic [SqGroups-1:0] group_deleting;

  assign deleting_pad = SqPad'(sq_deleting);

  always_comb begin
    for (int unsigned g = 0; g < SqGroups; g++) begin
      group_deleting[g] = c_sq_group[g]
          && ((deleting_pad[g*SqGroupSize+:SqGroupSize] & c_sq_member) != '0);
    end
  end

  assign c_deleting = group_deleting != '0;

  // Standalone action of the command in the last stage
  act_e act;
  tnv_status_t act_status;

  always_comb begin
    act = ActNone;
    act_status = '0;
    if (c.kind == KindRetry) begin
      act = ActNone;
    end else if (c_stop) begin
      act = ActDrop;
    end else if (c.kind == KindFetchError) begin
      act = ActCplUntagged;
      act_status = status_of(SctGeneric, ScDataXferError);
    end else if (c.kind == KindAer && !c.fail) begin
      if (c_fn_hot == '0 || (aer_full & c_fn_hot) != '0) begin
        act = ActCplUntagged;
        act_status = status_of(SctCmdSpecific, ScAerLimitExceeded);
      end else begin
        act = ActAer;
      end
    end else if (c_deleting && c.kind == KindIo) begin
      act = ActCpl;
      act_status = status_of(SctGeneric, ScAbortSqDeleted);
    end else if (c_first) begin
      act = ActCpl;
      act_status = c.early_fail ? c.status : status_of(SctGeneric, ScAbortMissingFused);
      if (c.normal && !c.last) act = ActHold;
      else if (c.small_cq) act = ActCpl;
      else if (!c.normal && query_next_bad) act = ActWait;
      else if (!c.normal && query_next_done) act = ActCpl;
      else if (query_later) act = ActLink;
      else if (!c.at_tail) act = ActRewind;
    end else if (c_second) begin
      act = query_prev_bad ? ActWait : ActCpl;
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
  assign main_step = cstate == CsMain && c_valid && !rewind_wait && !delete_wait;
  assign pairing = c_good && !c_stop && !c_deleting && (pair_write ? c_first : c_second);
  assign main_read = main_step && partner
      && (!pairing || (alloc_ready && be_count <= OutCountW'(OutDepth - 2)));
  assign main_pair = main_read && pairing;
  assign bounce = main_step && !partner && c_deleting && act_cpl && !late_in_ready && !front_ok
      && query_bounce_ok;
  assign main_done = main_step && !partner && (act_ok || bounce);
  assign pair_ok = !c.fail && !table_rdata.fail;
  assign decide_step = cstate == CsPairDecide && pairing && (pair_ok || cpl_room);
  assign missing_step = cstate == CsPairDecide && !pairing && cpl_room;
  assign finish_step = cstate == CsPairFinish && (fin_be || cpl_room) && (p_write || !g1_urgent);
  assign c_leave = main_done || finish_step;

  assign advance = !c_valid || c_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cstate <= CsMain;
      h_valid <= 1'b0;
      h_tag <= '0;
      partner_done <= 1'b0;
      p_tag <= '0;
      p_write <= 1'b0;
      p_wait <= 1'b0;
      p_wait_write <= 1'b0;
      p_wait_both <= 1'b0;
      p_wait_key <= '0;
      x_tag <= '0;
      fin_be <= 1'b0;
      fin_status <= '0;
    end else begin
      unique case (cstate)
        CsMain: begin
          if (main_read) begin
            p_tag <= partner_tag;
            p_write <= partner_write;
            p_wait <= partner_w;
            p_wait_write <= wait_hit_second;
            p_wait_both <= partner_w && wait_both;
            p_wait_key <= wait_key;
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
            partner_done <= !p_wait_both;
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
  logic wait_open_write;
  logic [WaitKeyW-1:0] wait_open_key;
  logic [TagW-1:0] wait_open_tag;
  logic wait_close;

  assign wait_open = main_done && (act == ActWait || wait_convert);
  assign wait_open_write = !wait_convert && c_second;
  assign wait_close = (missing_step || decide_step) && p_wait;
  always_comb begin
    if (wait_convert) begin
      wait_open_key = wait_key;
      wait_open_tag = partner_tag;
    end else if (c_first) begin
      wait_open_key = {query_next_entry, query_next_off};
      wait_open_tag = alloc_tag;
    end else begin
      wait_open_key = {query_prev_entry, query_prev_off};
      wait_open_tag = alloc_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid <= '0;
      wr_valid <= '0;
      for (int unsigned w = 0; w < WaitPlaces; w++) begin
        cmp_tag[w] <= '0;
        wr_tag[w]  <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < WaitPlaces; w++) begin
        if (wait_close && p_wait_key == WaitKeyW'(w)) begin
          if (p_wait_write) wr_valid[w] <= 1'b0;
          else cmp_valid[w] <= 1'b0;
        end
        if (wait_open && wait_open_key == WaitKeyW'(w)) begin
          if (wait_open_write) begin
            wr_valid[w] <= 1'b1;
            wr_tag[w] <= wait_open_tag;
          end else begin
            cmp_valid[w] <= 1'b1;
            cmp_tag[w] <= wait_open_tag;
          end
        end
      end
    end
  end

  // Tags, credits and fetch table reports
  assign alloc = main_pair || (main_done && act_tagged && !bounce);
  assign untagged = main_done && !bounce
      && (act == ActCplUntagged || act == ActAer || act == ActDrop);
  assign settle_valid = c_leave && c.normal && c.last;
  assign start_valid = c_leave && c.normal && c.first;
  assign fix_valid = c_leave && c.kind != KindRetry && !bounce;
  assign rewind_start = main_done && act == ActRewind;
  assign link_set = main_done && act == ActLink;
  assign link_take = partner_l && (missing_step || decide_step || (main_done && wait_convert));
  assign aer_push = main_done && act == ActAer;

  // Tag table entry of the tag given here. It leaves through a register,
  // because the tag tables of tnv_cpl and tnv_rst decode the tag into a
  // thousand words and the decision behind the write is already long. The
  // entry of a pair's second tag is written at the decision, a cycle before
  // the pair's last half goes out, so that no half reaches tnv_be before
  // its entry.
  logic tag_write;
  tnv_tagtab_t tag_entry;

  always_comb begin
    tag_write = (main_done && act_tagged && !bounce) || decide_step;
    tag_entry.tag = decide_step ? x_tag : alloc_tag;
    tag_entry.sq = c.sq;
    tag_entry.cid = c.sqe.cid;
    tag_entry.fn = c.fn;
    if (decide_step || act inside {ActHold, ActWait, ActLink, ActRewind}) begin
      tag_entry.route = RouteFused;
    end else if (act == ActBe) begin
      tag_entry.route = RouteBackEnd;
    end else begin
      tag_entry.route = RouteLocal;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tagtab_valid <= 1'b0;
      tagtab <= '0;
    end else begin
      tagtab_valid <= tag_write;
      if (tag_write) tagtab <= tag_entry;
    end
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

  // Completions
  assign c_cpl = missing_step || (main_done && act_cpl && !bounce) || (decide_step && !pair_ok)
      || (finish_step && !fin_be);
  always_comb begin
    c_cpl_data = '0;
    c_cpl_data.has_tag = 1'b1;
    c_cpl_data.fn = c.fn;
    if (missing_step) begin
      c_cpl_data.tag = p_tag;
      if (c_deleting) c_cpl_data.status = status_of(SctGeneric, ScAbortSqDeleted);
      else if (table_rdata.early_fail) c_cpl_data.status = table_rdata.status;
      else c_cpl_data.status = status_of(SctGeneric, ScAbortMissingFused);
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

`ifndef SYNTHESIS
  a_stop_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> c_stop == (32'(c.fn) < Cfg.num_fn && fn_stop[FnIdxW'(c.fn)]));
  a_deleting_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> c_deleting == (32'(c.sq) < Cfg.num_q && sq_deleting[QIdxW'(c.sq)]));
  // No command of an SQ reaches the back end once the SQ is marked deleting
  a_deleting_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) be_push && c.kind == KindIo |-> !c_deleting);
  a_delete_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) delete_wait && c_valid |-> !c_leave);
  a_aer_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> (c_fn_hot == '0 || (aer_full & c_fn_hot) != '0)
          == (32'(c.fn) >= Cfg.num_fn || aer_full[FnIdxW'(c.fn)]));
  a_bounce_deleting :
  assert property (@(posedge clk) disable iff (!rst_n)
      bounce |-> c_deleting && cstate == CsMain && c.kind != KindRetry && !alloc && !c_cpl);
  a_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_open |-> !(wait_open_write ? wr_valid[wait_open_key] : cmp_valid[wait_open_key]));
  a_wait_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_open && wait_close |-> wait_open_key != p_wait_key || wait_open_write != p_wait_write);
  a_wait_closes_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_close |-> (p_wait_write ? wr_valid[p_wait_key] : cmp_valid[p_wait_key]));
  a_wait_both_missing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cstate == CsPairDecide && p_wait_both |-> !pairing);
  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(c_port && g1_go));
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
      c_cpl && c_cpl_data.has_tag && cstate == CsMain |-> tag_write);
`endif

endmodule
