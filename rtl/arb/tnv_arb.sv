module tnv_arb
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input tnv_fn_ctl_t fn_ctl[Cfg.num_fn],
    input tnv_arb_weights_t arb_weights[Cfg.num_fn],
    input logic [Cfg.num_fn-1:0] ctrl_reset,
    output logic qop_valid,
    input logic qop_ready,
    output tnv_qop_t qop,
    input logic qres_valid,
    input tnv_qres_t qres,
    output logic fetch_valid,
    input logic fetch_ready,
    output tnv_fetch_req_t fetch_req,
    input logic fetch_done,
    input logic [1:0] tag_return,
    input logic refetch_valid,
    output logic refetch_ready,
    input tnv_fetch_req_t refetch_req
);
  assign refetch_ready = 1'b0;
  assign qop_valid = 1'b0;
  assign qop = '0;
  assign fetch_valid = 1'b0;
  assign fetch_req = '0;
endmodule
