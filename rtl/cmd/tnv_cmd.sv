module tnv_cmd
  import tnv_pkg::*;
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
    input tnv_be_ns_t ns_wr
);
  assign arb_weights = '{default: '0};
  assign sqe_ready = 1'b1;
  assign qop_valid = 1'b0;
  assign qop = '0;
  assign tag_return = '0;
  assign refetch_valid = 1'b0;
  assign refetch_req = '0;
  assign be_cmd_valid = 1'b0;
  assign be_cmd = '0;
  assign grant_ready = 1'b1;
  assign xfer_valid = 1'b0;
  assign xfer = '0;
  assign cpl_valid = 1'b0;
  assign cpl_req = '0;
  assign tagtab_valid = 1'b0;
  assign tagtab = '0;
  assign reg_event_ready = 1'b1;
  assign fw_event_ready = 1'b1;
endmodule
