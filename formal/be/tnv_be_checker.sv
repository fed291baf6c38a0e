// Port checker of the back-end messages of tnv_be for simulation: the formal
// properties as concurrent assertions. A tag's life ends when its completion
// request is taken, since the tag is freed only after that. A tag that was
// killed, or whose function stopped, may end without its COMMAND or transfer.
module tnv_be_checker
  import tnv_pkg::*;
#(
    parameter int unsigned NumTags = 256,
    parameter int unsigned NumFn   = 1
) (
    input logic clk,
    input logic rst_n,
    input logic be_req_valid,
    input logic be_req_ready,
    input tnv_be_req_t be_req,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input tnv_be_cmd_t be_cmd,
    input logic xdone_valid,
    input logic xdone_ready,
    input tnv_xdone_t xdone,
    input logic grant_valid,
    input logic grant_ready,
    input tnv_grant_t grant,
    input logic cpl_valid,
    input logic cpl_ready,
    input tnv_cpl_req_t cpl_req,
    input logic [NumFn-1:0] fn_stop,
    input logic kill_tag_rsp_valid,
    input tnv_kill_tag_rsp_t kill_tag_rsp
);

  localparam int unsigned IdxW = $clog2(NumTags);

  logic cmd_take;
  logic xdone_take;
  logic send_command;
  logic send_transfer_done;
  logic grant_take;
  logic cpl_take;

  assign cmd_take = be_cmd_valid && be_cmd_ready;
  assign xdone_take = xdone_valid && xdone_ready;
  assign send_command = be_req_valid && be_req_ready &&
      (be_req.kind == BeCommand || be_req.kind == BeAdmin);
  assign send_transfer_done = be_req_valid && be_req_ready && be_req.kind == BeTransferDone;
  assign grant_take = grant_valid && grant_ready;
  assign cpl_take = cpl_valid && cpl_ready;

  logic [NumTags-1:0] in_use;
  logic [NumTags-1:0] wants_grant;
  logic [NumTags-1:0] commanded;
  logic [NumTags-1:0] granted;
  logic [NumTags-1:0] ended;
  logic [NumTags-1:0] transfer_done;
  logic [NumTags-1:0] killed;
  logic [NumTags-1:0] stopped;
  logic [FnW-1:0] tag_fn[NumTags];
  logic [31:0] stop_all;

  assign stop_all = 32'(fn_stop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      wants_grant <= '0;
      commanded <= '0;
      granted <= '0;
      ended <= '0;
      transfer_done <= '0;
      killed <= '0;
      stopped <= '0;
      for (int unsigned t = 0; t < NumTags; t++) tag_fn[t] <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (cmd_take && be_cmd.tag == TagW'(t)) begin
          in_use[t] <= 1'b1;
          wants_grant[t] <= be_cmd.xfer;
          tag_fn[t] <= be_cmd.fn;
        end
        if (kill_tag_rsp_valid && (kill_tag_rsp.res == KillMarked || kill_tag_rsp.res == KillPending)
            && kill_tag_rsp.tag == TagW'(t)) begin
          killed[t] <= 1'b1;
        end
        if (in_use[t] && stop_all[tag_fn[t]]) stopped[t] <= 1'b1;
        if (send_command && be_req.tag == TagW'(t)) commanded[t] <= 1'b1;
        if (grant_take && grant.tag == TagW'(t)) granted[t] <= 1'b1;
        if (xdone_take && xdone.tag == TagW'(t)) ended[t] <= 1'b1;
        if (send_transfer_done && be_req.tag == TagW'(t)) transfer_done[t] <= 1'b1;
        if (cpl_take && cpl_req.tag == TagW'(t)) begin
          in_use[t] <= 1'b0;
          commanded[t] <= 1'b0;
          granted[t] <= 1'b0;
          ended[t] <= 1'b0;
          transfer_done[t] <= 1'b0;
          killed[t] <= 1'b0;
          stopped[t] <= 1'b0;
        end
      end
    end
  end

  // Requester side
  a_cmd_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take |-> 32'(be_cmd.tag) < NumTags && !in_use[IdxW'(be_cmd.tag)]);
  a_xdone_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      xdone_take |-> granted[IdxW'(xdone.tag)] && !ended[IdxW'(xdone.tag)]);

  // COMMAND or ADMIN once, at most one GRANT, TRANSFER_DONE after it, one DONE
  a_command_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_command |-> in_use[IdxW'(be_req.tag)] && !commanded[IdxW'(be_req.tag)]);
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_take |-> commanded[IdxW'(grant.tag)] && wants_grant[IdxW'(grant.tag)] &&
      !granted[IdxW'(grant.tag)]);
  a_transfer_done_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_transfer_done |-> ((granted[IdxW'(be_req.tag)] && ended[IdxW'(be_req.tag)]) ||
      killed[IdxW'(be_req.tag)]) && commanded[IdxW'(be_req.tag)] &&
      !transfer_done[IdxW'(be_req.tag)]);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> cpl_req.has_tag && in_use[IdxW'(cpl_req.tag)] &&
      (commanded[IdxW'(cpl_req.tag)] || killed[IdxW'(cpl_req.tag)] ||
      stopped[IdxW'(cpl_req.tag)]) &&
      (!granted[IdxW'(cpl_req.tag)] || transfer_done[IdxW'(cpl_req.tag)]));

  // A killed tag never starts a walk
  a_no_grant_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> !killed[IdxW'(grant.tag)]);

endmodule
