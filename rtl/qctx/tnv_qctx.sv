module tnv_qctx
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter int unsigned NumSrc = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [NumSrc-1:0] qop_valid,
    output logic [NumSrc-1:0] qop_ready,
    input tnv_qop_t qop[NumSrc],
    output logic qres_valid,
    output tnv_qres_t qres
);
  assign qop_ready = '0;
  assign qres_valid = 1'b0;
  assign qres = '0;
endmodule
