// Asynchronous events of tnv_cmd. Every function keeps up to four outstanding
// AER commands and one pending event of each type; an event meets an AER in
// the same function and completes it through tnv_cpl, which takes a CQ entry
// with RESERVE first because the AER gave its reservation back when it was
// decoded. A reported event type stays masked until firmware unmasks it or its
// completion fails, and a controller reset or FLR drops the function's AERs,
// events and masks, and every event raised until its sequence ends. EVENT_ACK
// goes out only once tnv_cpl reports the entry's host write answered without
// error, so a completion that a reset discards, or whose write fails, is never
// acknowledged. A function has one event completion at a time in flight, until
// tnv_be reports its EVENT_ACK taken on be_req or tnv_cpl reports it dropped.
module tnv_cmd_event
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned FnIdxW = (Cfg.num_fn > 1) ? $clog2(Cfg.num_fn) : 1
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic [Cfg.num_fn-1:0] fn_stop,

    // Event sources
    input logic reg_event_valid,
    output logic reg_event_ready,
    input tnv_event_t reg_event,
    input logic fw_event_valid,
    output logic fw_event_ready,
    input tnv_event_t fw_event,
    input logic unmask_valid,
    input logic [FnW-1:0] unmask_fn,
    input logic [2:0] unmask_type,

    // AER commands from the decode stage
    output logic [Cfg.num_fn-1:0] aer_full,
    output logic aer_room,
    input logic aer_push,
    input logic [FnW-1:0] aer_fn,
    input logic [CidW-1:0] aer_cid,

    // Event completions and reservation returns
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    input logic [Cfg.num_fn-1:0] cpl_aer_done,
    input logic [Cfg.num_fn-1:0] cpl_aer_written,
    output logic unreserve_valid,
    input logic unreserve_ready,
    output tnv_qop_t unreserve_qop,

    // Acknowledgement of each reported event to firmware
    output logic ack_valid,
    input logic ack_ready,
    output logic [FnW-1:0] ack_fn,
    output logic [31:0] ack_dw0,
    input logic ack_sent_valid,
    input logic [FnW-1:0] ack_sent_fn
);

  localparam int unsigned AerMax = 4;
  localparam int unsigned NumTypes = 8;

  logic [2:0] aer_count[Cfg.num_fn];
  logic [1:0] aer_rd[Cfg.num_fn];
  logic [CidW-1:0] aer_cids[Cfg.num_fn][AerMax];
  logic [NumTypes-1:0] pending[Cfg.num_fn];
  logic [NumTypes-1:0] masked[Cfg.num_fn];
  logic [7:0] info[Cfg.num_fn][NumTypes];
  logic [7:0] log_page[Cfg.num_fn][NumTypes];
  logic [Cfg.num_fn-1:0] in_flight;
  logic [Cfg.num_fn-1:0] ack_due;
  logic [Cfg.num_fn-1:0] ack_out;
  logic [Cfg.num_fn-1:0] ack_sent;
  logic [Cfg.num_fn-1:0] cpl_failed;
  logic [NumTypes-1:0] failed_type[Cfg.num_fn];

  assign reg_event_ready = 1'b1;
  assign fw_event_ready  = 1'b1;

  // Function ready to complete an AER
  logic [Cfg.num_fn-1:0] fn_ready;
  logic [Cfg.num_fn-1:0] pick_grant;
  logic [FnIdxW-1:0] pick_fn;
  logic pick_valid;
  logic [2:0] pick_type;
  logic load;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      fn_ready[f] = aer_count[f] != '0 && (pending[f] & ~masked[f]) != '0 && !in_flight[f];
      aer_full[f] = aer_count[f] == 3'(AerMax);
    end
  end

  // A function reset in this cycle holds the pick back rather than leaving
  // the arbiter, which keeps the reset input off the arbitration path
  logic pick_reset;

  assign load = (!cpl_valid || cpl_ready) && pick_valid && !pick_reset;

  if (Cfg.num_fn > 1) begin : g_pick
    tnv_rr_arb #(
        .N(Cfg.num_fn)
    ) u_pick (
        .clk(clk),
        .rst_n(rst_n),
        .req(fn_ready),
        .advance(load),
        .grant(pick_grant),
        .grant_idx(pick_fn),
        .grant_valid(pick_valid)
    );
  end else begin : g_single
    assign pick_grant = fn_ready;
    assign pick_fn = '0;
    assign pick_valid = fn_ready[0];
  end

  assign pick_reset = 32'(pick_fn) < Cfg.num_fn && ctrl_reset[pick_fn];

  // State of the picked function. Each function's oldest open event and its
  // fields are found ahead of the pick and selected by the one-hot grant,
  // which keeps the arbiter in front of a single select.
  logic [2:0] fn_type[Cfg.num_fn];
  logic [CidW-1:0] fn_cid[Cfg.num_fn];
  logic [7:0] fn_info[Cfg.num_fn];
  logic [7:0] fn_log[Cfg.num_fn];
  logic [CidW-1:0] pick_cid;
  logic [7:0] pick_info;
  logic [7:0] pick_log;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      logic [NumTypes-1:0] open;
      open = pending[f] & ~masked[f];
      fn_type[f] = '0;
      for (int t = NumTypes - 1; t >= 0; t--) begin
        if (open[t]) fn_type[f] = 3'(t);
      end
      fn_cid[f]  = aer_cids[f][aer_rd[f]];
      fn_info[f] = info[f][fn_type[f]];
      fn_log[f]  = log_page[f][fn_type[f]];
    end
  end

  always_comb begin
    pick_type = '0;
    pick_cid  = '0;
    pick_info = '0;
    pick_log  = '0;
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      pick_type = pick_type | (fn_type[f] & {3{pick_grant[f]}});
      pick_cid  = pick_cid | (fn_cid[f] & {CidW{pick_grant[f]}});
      pick_info = pick_info | (fn_info[f] & {8{pick_grant[f]}});
      pick_log  = pick_log | (fn_log[f] & {8{pick_grant[f]}});
    end
  end

  // AER completion DW0: log page, event information, event type
  logic [31:0] pick_dw0;

  assign pick_dw0 = {8'h00, pick_log, pick_info, 5'h00, pick_type};

  // Completion register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid <= 1'b0;
      cpl_req   <= '0;
    end else if (load) begin
      cpl_valid <= 1'b1;
      cpl_req <= '0;
      cpl_req.has_tag <= 1'b0;
      cpl_req.sq <= QidW'(pick_fn);
      cpl_req.fn <= FnW'(pick_fn);
      cpl_req.cid <= pick_cid;
      cpl_req.reserve <= 1'b1;
      cpl_req.dw0 <= pick_dw0;
    end else if (cpl_ready) begin
      cpl_valid <= 1'b0;
    end
  end

  // Per-function strobes. An FLR leaves CC.EN and CSTS.RDY set while it
  // drains, so the stop level has to drop the events raised meanwhile.
  logic [Cfg.num_fn-1:0] take;
  logic [Cfg.num_fn-1:0] push;
  logic [NumTypes-1:0] raise_reg[Cfg.num_fn];
  logic [NumTypes-1:0] raise_fw[Cfg.num_fn];
  logic [NumTypes-1:0] clear_type;

  always_comb begin
    clear_type = '0;
    clear_type[pick_type] = 1'b1;
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      take[f] = load && pick_fn == FnIdxW'(f);
      push[f] = aer_push && aer_fn == FnW'(f);
      for (int unsigned t = 0; t < NumTypes; t++) begin
        raise_reg[f][t] = reg_event_valid && !reg_event.unmask && reg_event.fn == FnW'(f)
            && reg_event.event_type == 3'(t) && fn_ctl[f].en && fn_ctl[f].rdy
            && !fn_stop[f];
        raise_fw[f][t] = fw_event_valid && !fw_event.unmask && fw_event.fn == FnW'(f)
            && fw_event.event_type == 3'(t) && fn_ctl[f].en && fn_ctl[f].rdy
            && !fn_stop[f];
      end
    end
  end

  // Per-function state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        aer_count[f] <= '0;
        aer_rd[f] <= '0;
        pending[f] <= '0;
        masked[f] <= '0;
        for (int unsigned k = 0; k < AerMax; k++) aer_cids[f][k] <= '0;
        for (int unsigned t = 0; t < NumTypes; t++) begin
          info[f][t] <= '0;
          log_page[f][t] <= '0;
        end
      end
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        // AER queue
        if (push[f]) aer_cids[f][aer_rd[f]+2'(aer_count[f])] <= aer_cid;
        if (take[f]) aer_rd[f] <= aer_rd[f] + 1'b1;
        if (push[f] && !take[f]) aer_count[f] <= aer_count[f] + 1'b1;
        else if (take[f] && !push[f]) aer_count[f] <= aer_count[f] - 1'b1;

        // Events, one pending per type; one of a masked or pending type is dropped
        for (int unsigned t = 0; t < NumTypes; t++) begin
          if (take[f] && clear_type[t]) begin
            pending[f][t] <= 1'b0;
            masked[f][t]  <= 1'b1;
          end
          if (cpl_failed[f] && failed_type[f][t]) masked[f][t] <= 1'b0;
          if (unmask_valid && unmask_fn == FnW'(f) && unmask_type == 3'(t)) begin
            masked[f][t] <= 1'b0;
          end
          if ((raise_reg[f][t] || raise_fw[f][t]) && !pending[f][t] && !masked[f][t]) begin
            pending[f][t] <= 1'b1;
            info[f][t] <= raise_reg[f][t] ? reg_event.event_info : fw_event.event_info;
            log_page[f][t] <= raise_reg[f][t] ? reg_event.log_page : fw_event.log_page;
          end
        end

        // Controller reset drops everything of the function
        if (ctrl_reset[f]) begin
          aer_count[f] <= '0;
          pending[f] <= '0;
          masked[f] <= '0;
        end
      end
    end
  end

  // Completion of each function in flight. tnv_cpl reports it done, either
  // dropped without a write or with its entry write answered. A reset of the
  // function leaves it set, because the completion still comes to tnv_cpl and
  // is reported there. A completion whose write failed or that was dropped is
  // released without EVENT_ACK and unmasks its type, so firmware, which never
  // got the acknowledgement, can raise the event again. A written completion
  // stays in flight until tnv_be reports its EVENT_ACK taken on be_req. Once
  // in the output queue the acknowledgement always goes out, because tnv_be
  // drops no EVENT_ACK of a stopped function.
  logic [Cfg.num_fn-1:0] ack_take;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      cpl_failed[f] = cpl_aer_done[f] && !cpl_aer_written[f];
      ack_sent[f] = ack_sent_valid && ack_sent_fn == FnW'(f);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      ack_due <= '0;
      ack_out <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (take[f]) in_flight[f] <= 1'b1;
        else if (cpl_failed[f] || ack_sent[f]) in_flight[f] <= 1'b0;
        if (cpl_aer_done[f] && cpl_aer_written[f]) ack_due[f] <= 1'b1;
        else if (ack_take[f]) ack_due[f] <= 1'b0;
        if (ack_take[f]) ack_out[f] <= 1'b1;
        else if (ack_sent[f]) ack_out[f] <= 1'b0;
      end
    end
  end

  // DW0 of each function's completion in flight, kept for its EVENT_ACK. It
  // is taken from the completion register as tnv_cpl accepts it, which keeps
  // the pick's fan-out small.
  typedef struct packed {
    logic [7:0] log_page;
    logic [7:0] info;
    logic [2:0] event_type;
  } ack_word_t;

  ack_word_t ack_word[Cfg.num_fn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) ack_word[f] <= '0;
    end else begin
      for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
        if (cpl_valid && cpl_ready && cpl_req.fn == FnW'(f)) begin
          ack_word[f] <= '{
              log_page: cpl_req.dw0[23:16],
              info: cpl_req.dw0[15:8],
              event_type: cpl_req.dw0[2:0]
          };
        end
      end
    end
  end

  // Type of a failed or discarded completion, whose mask it releases
  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      failed_type[f] = '0;
      failed_type[f][ack_word[f].event_type] = 1'b1;
    end
  end

  // Event acknowledgements, one function at a time into the output queue
  logic ack_room;
  logic ack_load;
  logic ack_any;
  logic [FnIdxW-1:0] ack_pick;
  logic [Cfg.num_fn-1:0] ack_grant;
  ack_word_t ack_sel;
  logic [1:0] ack_count_unused;

  if (Cfg.num_fn > 1) begin : g_ack_pick
    tnv_rr_arb #(
        .N(Cfg.num_fn)
    ) u_ack_arb (
        .clk(clk),
        .rst_n(rst_n),
        .req(ack_due),
        .advance(ack_load),
        .grant(ack_grant),
        .grant_idx(ack_pick),
        .grant_valid(ack_any)
    );
  end else begin : g_ack_single
    assign ack_grant = ack_due;
    assign ack_pick = '0;
    assign ack_any = ack_due[0];
  end

  assign ack_load = ack_any && ack_room;
  assign ack_take = ack_load ? ack_grant : '0;

  always_comb begin
    ack_sel = '0;
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      ack_sel = ack_sel | (ack_word[f] & {$bits(ack_word_t){ack_grant[f]}});
    end
  end

  tnv_fifo #(
      .data_t(logic [FnW+31:0]),
      .Depth (2)
  ) u_ack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(ack_load),
      .in_ready(ack_room),
      .in_data({FnW'(ack_pick), 8'h00, ack_sel.log_page, ack_sel.info, 5'h00, ack_sel.event_type}),
      .out_valid(ack_valid),
      .out_ready(ack_ready),
      .out_data({ack_fn, ack_dw0}),
      .count(ack_count_unused)
  );

  // Reservation returns
  logic unreserve_fifo_valid;
  logic [FnW-1:0] unreserve_fn;
  logic [2:0] unreserve_count_unused;

  tnv_fifo #(
      .data_t(logic [FnW-1:0]),
      .Depth (AerMax)
  ) u_unreserve (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(aer_push),
      .in_ready(aer_room),
      .in_data(aer_fn),
      .out_valid(unreserve_fifo_valid),
      .out_ready(unreserve_ready),
      .out_data(unreserve_fn),
      .count(unreserve_count_unused)
  );

  assign unreserve_valid = unreserve_fifo_valid;
  always_comb begin
    unreserve_qop = '0;
    unreserve_qop.op = QopUnreserve;
    unreserve_qop.sq = QidW'(unreserve_fn);
    unreserve_qop.fn = unreserve_fn;
  end

`ifndef SYNTHESIS
  // The one-hot select against a lookup by the picked index
  logic [NumTypes-1:0] ref_open;
  logic [2:0] ref_type;

  always_comb begin
    ref_open = pending[pick_fn] & ~masked[pick_fn];
    ref_type = '0;
    for (int t = NumTypes - 1; t >= 0; t--) begin
      if (ref_open[t]) ref_type = 3'(t);
    end
  end

  a_pick_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> pick_type == ref_type && pick_cid == aer_cids[pick_fn][aer_rd[pick_fn]]
      && pick_info == info[pick_fn][ref_type] && pick_log == log_page[pick_fn][ref_type]);

  a_aer_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aer_push |-> aer_room && !aer_full[FnIdxW'(aer_fn)]);
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_req
  ));
  a_cpl_reserves :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_req.reserve);

  // One bit a function for each rule, each rule checked by one assertion
  logic [Cfg.num_fn-1:0] aer_over;
  logic [Cfg.num_fn-1:0] event_left;
  logic [Cfg.num_fn-1:0] stop_raise;
  logic [Cfg.num_fn-1:0] failed_masked;

  always_comb begin
    for (int unsigned f = 0; f < Cfg.num_fn; f++) begin
      failed_masked[f] = (masked[f] & failed_type[f]) != '0;
      aer_over[f]   = aer_count[f] > 3'(AerMax);
      event_left[f] = aer_count[f] != '0 || pending[f] != '0;
      stop_raise[f] = fn_stop[f] && (raise_reg[f] | raise_fw[f]) != '0;
    end
  end

  a_aer_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aer_over == '0);
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (take & in_flight) == '0);
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_aer_done & ~in_flight) == '0);
  a_ack_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_take & ~ack_due) == '0);
  a_ack_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ack_take));
  a_written_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_aer_written & ~(cpl_aer_done & in_flight)) == '0);
  a_ack_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_due & ~in_flight) == '0);
  a_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_aer_written & ack_due) == '0);
  a_ack_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) (take & ack_due) == '0);
  a_sent_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) (take & ack_out) == '0);
  a_sent_was_out :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_sent & ~ack_out) == '0);
  a_out_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_out & ~in_flight) == '0);
  a_failed_unmasks :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_failed != '0 |=> ($past(cpl_failed) & failed_masked) == '0);
  a_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_reset != '0 |=> (event_left & $past(ctrl_reset)) == '0);
  a_stop_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) stop_raise == '0);
`endif

endmodule
