module tnv_cpl
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    input logic cmd_cpl_valid,
    output logic cmd_cpl_ready,
    input tnv_cpl_req_t cmd_cpl,
    input logic be_cpl_valid,
    output logic be_cpl_ready,
    input tnv_cpl_req_t be_cpl,
    input logic tagtab_valid,
    input tnv_tagtab_t tagtab,
    output logic tag_free_valid,
    output logic [TagW-1:0] tag_free,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    input tnv_qres_t qres,
    output logic hwr_valid,
    input logic hwr_ready,
    output tnv_hwr_req_t hwr_req,
    input logic hwr_rsp_valid,
    input tnv_hwr_rsp_t hwr_rsp,
    input logic mmio_valid,
    output logic mmio_ready,
    input tnv_mmio_req_t mmio_req,
    output logic mmio_rsp_valid,
    output tnv_mmio_rsp_t mmio_rsp,
    input logic msix_ctl_valid,
    input logic [FnW-1:0] msix_ctl_fn,
    input tnv_be_msix_t msix_ctl,
    output logic cfs_set_valid,
    output logic [FnW-1:0] cfs_set_fn
);
  assign cmd_cpl_ready = 1'b0;
  assign be_cpl_ready = 1'b0;
  assign tag_free_valid = 1'b0;
  assign tag_free = '0;
  assign qop_valid = 1'b0;
  assign qop = '0;
  assign hwr_valid = 1'b0;
  assign hwr_req = '0;
  assign mmio_ready = 1'b1;
  assign mmio_rsp_valid = 1'b0;
  assign mmio_rsp = '0;
  assign cfs_set_valid = 1'b0;
  assign cfs_set_fn = '0;
endmodule
