// Abort and SQ deletion search. We keep a hash of (SQ, CID) and a live bit
// per tag in flops, so an Abort starts from the few tags whose hash matches,
// and a deletion from every live tag. Candidates are taken one at a time, a
// group of 32 tags a cycle, and each is confirmed against our copy of the tag
// table before tnv_be is asked to kill it. A tag that tnv_cmd completes
// itself is answered here as late, without asking tnv_be.
module tnv_rst_kill
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input logic tagtab_valid,
    input tnv_tagtab_t tagtab,
    input logic tag_free_valid,
    input logic [TagW-1:0] tag_free,
    input logic kill_req_valid,
    output logic kill_req_ready,
    input tnv_kill_req_t kill_req,
    output logic kill_rsp_valid,
    output tnv_kill_rsp_t kill_rsp,
    output logic kill_tag_valid,
    input logic kill_tag_ready,
    output tnv_kill_tag_t kill_tag,
    input logic kill_tag_rsp_valid,
    input tnv_kill_tag_rsp_t kill_tag_rsp
);

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned TagIdxW = $clog2(NumTags);
  localparam int unsigned HashW = 8;
  localparam int unsigned GroupSize = 32;
  localparam int unsigned PosW = $clog2(GroupSize);
  localparam int unsigned NumGroups = (NumTags + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned PadTags = NumGroups * GroupSize;

  // A fused half that tnv_be does not hold yet is asked again after RetryGap
  // cycles. After RetryLimit tries we stop, since a half whose partner never
  // came is completed by tnv_cmd and never reaches the back end.
  localparam int unsigned RetryGap = 16;
  localparam int unsigned RetryLimit = 64;
  localparam int unsigned GapW = $clog2(RetryGap + 1);
  localparam int unsigned TryW = $clog2(RetryLimit + 1);

  typedef enum logic [3:0] {
    KsIdle,
    KsMatch,
    KsScan,
    KsCheck,
    KsSend,
    KsWait,
    KsRetry,
    KsHold,
    KsAnswer
  } kill_state_e;

  typedef struct packed {
    logic [QidW-1:0] sq;
    logic [CidW-1:0] cid;
    logic [FnW-1:0]  fn;
    tnv_tag_route_e  route;
  } tt_entry_t;

  localparam int unsigned TtW = $bits(tt_entry_t);

  kill_state_e state;
  tnv_kill_req_t req_q;
  logic [HashW-1:0] req_hash;

  // Per-tag state in flops
  logic [NumTags-1:0] live;
  logic [HashW-1:0] tag_hash[NumTags];
  logic [PadTags-1:0] cand;
  logic [NumTags-1:0] hash_hit;

  // Scan
  logic [GroupW-1:0] grp;
  logic [GroupSize-1:0] slice;
  logic [PosW-1:0] pos;
  logic pick;
  logic [TagIdxW-1:0] pick_tag;
  logic [TagIdxW-1:0] cur_tag;
  logic cur_stale;
  logic cur_moves;
  tt_entry_t tt_rdata;
  tt_entry_t tt_wdata;
  logic confirm;
  logic cur_direct;
  logic marked_any;
  logic found;

  // Retries
  logic [GapW-1:0] gap_cnt;
  logic [TryW-1:0] tries;
  logic rsp_here;

  function automatic logic [HashW-1:0] sq_cid_hash(input logic [QidW-1:0] q,
                                                   input logic [CidW-1:0] c);
    return c[7:0] ^ c[15:8] ^ q[7:0] ^ HashW'(q[QidW-1:8]);
  endfunction

  assign req_hash = sq_cid_hash(req_q.sq, req_q.cid);

  // Live tags and their hashes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      for (int unsigned t = 0; t < NumTags; t++) tag_hash[t] <= '0;
    end else begin
      if (tag_free_valid) live[TagIdxW'(tag_free)] <= 1'b0;
      if (tagtab_valid) begin
        live[TagIdxW'(tagtab.tag)] <= 1'b1;
        tag_hash[TagIdxW'(tagtab.tag)] <= sq_cid_hash(tagtab.sq, tagtab.cid);
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      hash_hit[t] = live[t] && (tag_hash[t] == req_hash);
    end
  end

  // Tag table copy, for the confirming read
  assign tt_wdata = '{sq: tagtab.sq, cid: tagtab.cid, fn: tagtab.fn, route: tagtab.route};

  tnv_ram_1r1w #(
      .Depth(NumTags),
      .Width(TtW)
  ) u_tagtab (
      .clk(clk),
      .re(pick),
      .raddr(pick_tag),
      .rdata(tt_rdata),
      .we(tagtab_valid),
      .waddr(TagIdxW'(tagtab.tag)),
      .wdata(tt_wdata)
  );

  // Lowest candidate of the current group
  assign slice = cand[grp*GroupSize+:GroupSize];

  always_comb begin
    pos = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (slice[i]) pos = PosW'(i);
    end
  end

  assign pick = (state == KsScan) && (slice != '0);
  assign pick_tag = TagIdxW'({grp, pos});

  // A tag freed or given out again since it was picked is no target. A kill
  // of a direct tag must not reach tnv_be after the tag is freed, since tnv_be
  // would keep it for the tag's next command, so a free in this very cycle
  // counts too and tnv_be takes every kill in its first cycle.
  assign cur_moves = (tag_free_valid && TagIdxW'(tag_free) == cur_tag)
                     || (tagtab_valid && TagIdxW'(tagtab.tag) == cur_tag);
  assign confirm = !cur_stale && !cur_moves && live[cur_tag] && (tt_rdata.sq == req_q.sq)
                   && (tt_rdata.fn == req_q.fn)
                   && ((req_q.kind == KillSqDelete) || (tt_rdata.cid == req_q.cid));

  assign rsp_here = kill_tag_rsp_valid && (kill_tag_rsp.tag == TagW'(cur_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= KsIdle;
      req_q <= '0;
      cand <= '0;
      grp <= '0;
      cur_tag <= '0;
      cur_stale <= 1'b0;
      cur_direct <= 1'b0;
      marked_any <= 1'b0;
      found <= 1'b0;
      gap_cnt <= '0;
      tries <= '0;
    end else begin
      // Candidates drop out when their tag is freed or allocated anew
      if (tag_free_valid) cand[TagIdxW'(tag_free)] <= 1'b0;
      if (tagtab_valid) cand[TagIdxW'(tagtab.tag)] <= 1'b0;
      if (pick) cand[pick_tag] <= 1'b0;

      if (cur_moves) cur_stale <= 1'b1;

      unique case (state)
        KsIdle: begin
          marked_any <= 1'b0;
          found <= 1'b0;
          grp <= '0;
          if (kill_req_valid) begin
            req_q <= kill_req;
            state <= KsMatch;
          end
        end
        KsMatch: begin
          cand <= PadTags'((req_q.kind == KillSqDelete) ? live : hash_hit);
          state <= KsScan;
        end
        KsScan: begin
          if (pick) begin
            cur_tag <= pick_tag;
            cur_stale <= (tag_free_valid && TagIdxW'(tag_free) == pick_tag)
                         || (tagtab_valid && TagIdxW'(tagtab.tag) == pick_tag);
            state <= KsCheck;
          end else if (grp == GroupW'(NumGroups - 1)) begin
            state <= KsAnswer;
          end else begin
            grp <= grp + 1'b1;
          end
        end
        KsCheck: begin
          tries <= '0;
          cur_direct <= (tt_rdata.route == RouteBackEnd);
          if (!confirm) begin
            state <= KsScan;
          end else if (tt_rdata.route == RouteLocal) begin
            found <= 1'b1;
            state <= (req_q.kind == KillAbort) ? KsAnswer : KsScan;
          end else begin
            state <= KsSend;
          end
        end
        KsSend: begin
          if (kill_tag_ready) state <= KsWait;
        end
        KsWait: begin
          if (rsp_here) begin
            tries <= tries + 1'b1;
            unique case (kill_tag_rsp.res)
              KillMarked: begin
                marked_any <= 1'b1;
                found <= 1'b1;
                state <= (req_q.kind == KillAbort) ? KsAnswer : KsScan;
              end
              KillLate: begin
                found <= 1'b1;
                state <= (req_q.kind == KillAbort) ? KsAnswer : KsScan;
              end
              KillPending: begin
                marked_any <= 1'b1;
                found <= 1'b1;
                state <= (req_q.kind == KillAbort) ? KsHold : KsScan;
              end
              default: begin
                gap_cnt <= GapW'(RetryGap);
                state <= KsRetry;
              end
            endcase
          end
        end
        KsRetry: begin
          if (cur_stale || cur_moves || !live[cur_tag] || tries == TryW'(RetryLimit)) begin
            state <= KsScan;
          end else if (gap_cnt == '0) begin
            state <= KsSend;
          end else begin
            gap_cnt <= gap_cnt - 1'b1;
          end
        end
        // An Abort answers after its target's CQE, which waits behind
        // commands already queued for the back end
        KsHold: begin
          if (cur_stale || cur_moves || !live[cur_tag]) state <= KsAnswer;
        end
        KsAnswer: begin
          cand <= '0;
          state <= KsIdle;
        end
        default: state <= KsIdle;
      endcase
    end
  end

  assign kill_req_ready = (state == KsIdle);

  assign kill_tag_valid = (state == KsSend);
  assign kill_tag.tag = TagW'(cur_tag);
  assign kill_tag.status = '{
          dnr: 1'b0,
          more: 1'b0,
          crd: 2'b00,
          sct: SctGeneric,
          sc: (req_q.kind == KillAbort) ? ScAbortRequested : ScAbortSqDeleted
      };
  assign kill_tag.direct = cur_direct;

  assign kill_rsp_valid = (state == KsAnswer);
  assign kill_rsp.kind = req_q.kind;
  assign kill_rsp.hit = marked_any;

`ifndef SYNTHESIS
  a_kill_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_tag_valid && !kill_tag_ready |=> kill_tag_valid && $stable(
      kill_tag
  ));
  a_kill_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_tag_rsp_valid |-> state == KsWait && rsp_here);
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_req_valid && kill_req_ready |=> !kill_req_ready until kill_rsp_valid);
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) kill_rsp_valid |=> !kill_rsp_valid);
  a_abort_one_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_tag_valid && req_q.kind == KillAbort |-> !found);
  a_target_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == KsCheck && confirm |-> live[cur_tag]);
  a_free_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tagtab_valid && tag_free_valid && tagtab.tag == tag_free));
`endif

endmodule
