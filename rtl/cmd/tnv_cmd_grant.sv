// Grant reader of tnv_cmd. A GRANT waits for a free cycle on the command table
// port, reads the command back and leaves as the transfer record that starts
// the walk. A grant that has waited a few cycles holds off the decode stage's
// next table write so a steady SQE stream cannot starve it.
module tnv_cmd_grant
  import tnv_pkg::*;
  import tnv_cmd_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    localparam int unsigned TagIdxW = $clog2(Cfg.num_tags)
) (
    input logic clk,
    input logic rst_n,

    // Grants from tnv_be
    input logic grant_valid,
    output logic grant_ready,
    input tnv_grant_t grant,

    // Command table port
    input logic port_busy,
    output logic read_req,
    output logic [TagIdxW-1:0] read_addr,
    output logic urgent,
    /* verilator lint_off UNUSEDSIGNAL */  // status fields matter only to fused pairing
    input tnv_cmd_entry_t rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Namespace format of the command read back
    output logic [31:0] lookup_nsid,
    input tnv_lbaf_t lookup_lbaf,

    // Transfers to tnv_dptr
    output logic xfer_valid,
    input logic xfer_ready,
    output tnv_xfer_t xfer
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned Patience = 3;

  logic g1_valid;
  tnv_grant_t g1;
  logic [1:0] g1_wait;
  logic g2_valid;
  tnv_grant_t g2;
  logic xfer_push;
  tnv_xfer_t xfer_push_data;
  logic xfer_in_ready;
  logic [OutCountW-1:0] xfer_count;

  // Wait for the port, with room kept for the word in flight. A grant held back
  // only by a full transfer queue must not stop decode, because the walks that
  // free the queue wait on descriptor beats queued behind the SQE beats.
  assign grant_ready = !g1_valid;
  logic out_room;

  assign out_room = (32'(xfer_count) + 32'(g2_valid) < OutDepth);
  assign urgent = g1_valid && g1_wait == 2'(Patience) && out_room;
  assign read_req = g1_valid && !port_busy && out_room;
  assign read_addr = TagIdxW'(g1.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g1 <= '0;
      g1_wait <= '0;
      g2_valid <= 1'b0;
      g2 <= '0;
    end else begin
      if (grant_valid && grant_ready) begin
        g1_valid <= 1'b1;
        g1 <= grant;
        g1_wait <= '0;
      end else if (read_req) begin
        g1_valid <= 1'b0;
      end else if (g1_valid && g1_wait != 2'(Patience)) begin
        g1_wait <= g1_wait + 1'b1;
      end
      g2_valid <= read_req;
      if (read_req) g2 <= g1;
    end
  end

  // Transfer record
  logic block_cmd;
  logic [16:0] blocks;
  logic pi_hidden;
  logic [LenW-1:0] host_meta_len;

  assign lookup_nsid = rdata.sqe.nsid;
  assign block_cmd = !rdata.admin && rdata.sqe.opc != OpcDsm;
  assign blocks = {1'b0, rdata.sqe.cdw12[15:0]} + 17'd1;
  assign xfer_push = g2_valid;

  // With PRACT and MS 8 the host moves no metadata, and extended metadata
  // counts in the host data length
  assign pi_hidden = (lookup_lbaf.pi_type != '0) && rdata.sqe.cdw12[29] && (lookup_lbaf.ms == 5'd8);
  assign host_meta_len = (block_cmd && !pi_hidden) ? LenW'(blocks) * LenW'(lookup_lbaf.ms) : '0;

  always_comb begin
    xfer_push_data = '0;
    xfer_push_data.tag = g2.tag;
    xfer_push_data.fn = rdata.fn;
    xfer_push_data.dir = rdata.dir;
    xfer_push_data.psdt = rdata.admin ? 2'b00 : rdata.sqe.psdt;
    xfer_push_data.dptr1 = rdata.sqe.dptr1;
    xfer_push_data.dptr2 = rdata.sqe.dptr2;
    xfer_push_data.mptr = rdata.sqe.mptr;
    xfer_push_data.len = rdata.admin ? g2.xfer_len : rdata.len;
    if (block_cmd && lookup_lbaf.extended) xfer_push_data.len = rdata.len + host_meta_len;
    xfer_push_data.meta_len = host_meta_len;
    xfer_push_data.buf_addr = g2.buf_addr;
    if (block_cmd) begin
      xfer_push_data.pi.lbaf = lookup_lbaf;
      xfer_push_data.pi.pract = rdata.sqe.cdw12[29];
      xfer_push_data.pi.prchk = rdata.sqe.cdw12[28:26];
      xfer_push_data.pi.ref_tag = rdata.sqe.cdw14;
      xfer_push_data.pi.app_tag = rdata.sqe.cdw15[15:0];
      xfer_push_data.pi.app_mask = rdata.sqe.cdw15[31:16];
      xfer_push_data.pi.lba = rdata.sqe.cdw10;
    end
  end

  tnv_fifo #(
      .data_t(tnv_xfer_t),
      .Depth (OutDepth)
  ) u_xfer_out (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(xfer_push),
      .in_ready(xfer_in_ready),
      .in_data(xfer_push_data),
      .out_valid(xfer_valid),
      .out_ready(xfer_ready),
      .out_data(xfer),
      .count(xfer_count)
  );

`ifndef SYNTHESIS
  a_xfer_room :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_push |-> xfer_in_ready);
  a_read_free_port :
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> !port_busy);
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  a_xfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xfer_valid && !xfer_ready |=> xfer_valid && $stable(
      xfer
  ));
`endif

endmodule
