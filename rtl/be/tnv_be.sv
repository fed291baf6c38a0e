module tnv_be
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type be_req_t = tnv_be_req_t,
    parameter type be_rsp_t = tnv_be_rsp_t
) (
    input logic clk,
    input logic rst_n,
    output logic be_req_valid,
    input logic be_req_ready,
    output be_req_t be_req,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,
    input logic be_cmd_valid,
    output logic be_cmd_ready,
    input tnv_be_cmd_t be_cmd,
    input logic xdone_valid,
    output logic xdone_ready,
    input tnv_xdone_t xdone,
    output logic grant_valid,
    input logic grant_ready,
    output tnv_grant_t grant,
    output logic cpl_valid,
    input logic cpl_ready,
    output tnv_cpl_req_t cpl_req,
    output logic ns_wr_valid,
    output tnv_be_ns_t ns_wr,
    output logic fw_event_valid,
    input logic fw_event_ready,
    output tnv_event_t fw_event,
    output logic msix_ctl_valid,
    output logic [FnW-1:0] msix_ctl_fn,
    output tnv_be_msix_t msix_ctl,
    output logic cfs_set_all
);
  assign be_req_valid = 1'b0;
  assign be_req = '0;
  assign be_rsp_ready = 1'b0;
  assign be_cmd_ready = 1'b0;
  assign xdone_ready = 1'b0;
  assign grant_valid = 1'b0;
  assign grant = '0;
  assign cpl_valid = 1'b0;
  assign cpl_req = '0;
  assign ns_wr_valid = 1'b0;
  assign ns_wr = '0;
  assign fw_event_valid = 1'b0;
  assign fw_event = '0;
  assign msix_ctl_valid = 1'b0;
  assign msix_ctl_fn = '0;
  assign msix_ctl = '0;
  assign cfs_set_all = 1'b0;
endmodule
