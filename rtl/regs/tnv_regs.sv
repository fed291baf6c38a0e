module tnv_regs
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type axil_req_t = tnv_axil_req_t,
    parameter type axil_rsp_t = tnv_axil_rsp_t
) (
    input logic clk,
    input logic rst_n,
    input axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    input tnv_qres_t qres,
    output logic mmio_valid,
    input logic mmio_ready,
    output tnv_mmio_req_t mmio_req,
    input logic mmio_rsp_valid,
    input tnv_mmio_rsp_t mmio_rsp,
    output logic event_valid,
    input logic event_ready,
    output tnv_event_t event_out,
    output tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    output logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic cfs_set_all,
    input logic cfs_set_valid,
    input logic [FnW-1:0] cfs_set_fn
);
  assign s_axil_rsp = '0;
  assign qop_valid = 1'b0;
  assign qop = '0;
  assign mmio_valid = 1'b0;
  assign mmio_req = '0;
  assign event_valid = 1'b0;
  assign event_out = '0;
  assign fn_ctl = '{default: '0};
  assign ctrl_reset = '0;
endmodule
