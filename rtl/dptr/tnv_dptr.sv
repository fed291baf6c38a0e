module tnv_dptr
  import tnv_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input logic xfer_valid,
    output logic xfer_ready,
    input tnv_xfer_t xfer,
    output logic drd_req_valid,
    input logic drd_req_ready,
    output tnv_hrd_req_t drd_req,
    input logic drd_beat_valid,
    output logic drd_beat_ready,
    input tnv_hrd_beat_t drd_beat,
    output logic h2b_seg_valid,
    input logic h2b_seg_ready,
    output tnv_seg_t h2b_seg,
    output tnv_xfer_t h2b_xfer,
    output logic b2h_seg_valid,
    input logic b2h_seg_ready,
    output tnv_seg_t b2h_seg,
    output tnv_xfer_t b2h_xfer
);
  assign xfer_ready = 1'b0;
  assign drd_req_valid = 1'b0;
  assign drd_req = '0;
  assign drd_beat_ready = 1'b1;
  assign h2b_seg_valid = 1'b0;
  assign h2b_seg = '0;
  assign h2b_xfer = '0;
  assign b2h_seg_valid = 1'b0;
  assign b2h_seg = '0;
  assign b2h_xfer = '0;
endmodule
