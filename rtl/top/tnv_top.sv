// Trowbridge-NVMe command and data path. Doorbells from s_axil start fetches
// through the queue contexts, tnv_cmd decodes each SQE and hands it to the back
// end, walks and movers carry the data between host memory and the data buffer,
// and tnv_cpl posts the completion entry and MSI-X message on the host write ID.
module tnv_top
  import tnv_pkg::*;
  import tnv_fn_pkg::*;
#(
    parameter tnv_cfg_t Cfg = TNV_CLIENT,
    parameter type axil_req_t = tnv_axil_req_t,
    parameter type axil_rsp_t = tnv_axil_rsp_t,
    parameter type host_req_t = tnv_host_req_t,
    parameter type host_rsp_t = tnv_host_rsp_t,
    parameter type buf_req_t = tnv_buf_req_t,
    parameter type buf_rsp_t = tnv_buf_rsp_t,
    parameter type be_req_t = tnv_be_req_t,
    parameter type be_rsp_t = tnv_be_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  axil_req_t s_axil_req,
    output axil_rsp_t s_axil_rsp,

    output host_req_t m_axi_host_req,
    input  host_rsp_t m_axi_host_rsp,

    output buf_req_t m_axi_buf_req,
    input  buf_rsp_t m_axi_buf_rsp,

    output logic be_req_valid,
    input logic be_req_ready,
    output be_req_t be_req,

    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp
);

  localparam int unsigned NumSrc = 5;

  logic core_rst_n;

  // Queue context operations
  logic [NumSrc-1:0] qop_valid;
  logic [NumSrc-1:0] qop_ready;
  tnv_qop_t qop[NumSrc];
  logic qres_valid;
  tnv_qres_t qres;

  // Function control
  tnv_fn_ctl_t fn_ctl[Cfg.num_fn];
  logic [Cfg.num_fn-1:0] ctrl_reset;
  logic [Cfg.num_fn-1:0] fn_gate;
  logic [Cfg.num_fn-1:0] fn_stop;
  logic [Cfg.num_fn-1:0] fn_flr;
  logic flr_done_valid;
  logic [FnW-1:0] flr_done_fn;
  logic [Cfg.num_fn-1:0] fn_quiesce;
  tnv_arb_weights_t arb_weights[Cfg.num_fn];
  tnv_be_fn_t fn_map[Cfg.num_fn];
  tnv_vec_owner_t vec_owner[Cfg.num_vec];
  logic fn_cfg_fault;
  logic be_cfs_set_all;
  logic [15:0] coalesce[Cfg.num_fn];
  logic [Cfg.num_vec-1:0] vec_cd;
  logic cfs_set_all;
  logic cfs_set_valid;
  logic [FnW-1:0] cfs_set_fn;

  // Sequences of tnv_rst and their busy levels
  logic seq_req_valid;
  logic seq_req_ready;
  tnv_seq_t seq_req;
  logic seq_done_valid;
  tnv_seq_t seq_done;
  logic seq_msg_valid;
  logic seq_msg_ready;
  tnv_seq_msg_t seq_msg;
  logic seq_evt_valid;
  tnv_seq_evt_t seq_evt;
  logic [Cfg.num_fn-1:0] cmd_fn_busy;
  logic [Cfg.num_fn-1:0] be_fn_xfer;
  logic [Cfg.num_fn-1:0] be_fn_tags;
  logic [Cfg.num_fn-1:0] cpl_fn_busy;
  logic [Cfg.num_fn-1:0] cpl_lane_done;
  logic [Cfg.num_fn-1:0] dma_fn_busy;

  // Register side channels
  logic mmio_valid;
  logic mmio_ready;
  tnv_mmio_req_t mmio_req;
  logic mmio_rsp_valid;
  tnv_mmio_rsp_t mmio_rsp;
  logic reg_event_valid;
  logic reg_event_ready;
  tnv_event_t reg_event;
  logic fw_event_valid;
  logic fw_event_ready;
  tnv_event_t fw_event;

  // Fetch
  logic fetch_valid;
  logic fetch_ready;
  tnv_fetch_req_t fetch_req;
  logic fetch_done;
  logic sqe_valid;
  logic sqe_ready;
  tnv_hrd_beat_t sqe_beat;
  logic [1:0] tag_return;
  logic [FnW-1:0] tag_return_fn[2];
  logic [1:0] tag_return_admin;
  logic fetch_entry_free;
  logic refetch_valid;
  logic refetch_ready;
  tnv_fetch_req_t refetch_req;

  // Command hand-off
  logic be_cmd_valid;
  logic be_cmd_ready;
  tnv_be_cmd_t be_cmd;
  logic grant_valid;
  logic grant_ready;
  tnv_grant_t grant;
  logic ns_wr_valid;
  tnv_be_ns_t ns_wr;
  /* verilator lint_off UNUSEDSIGNAL */  // the client build has no function manager
  logic fn_cfg_valid;
  logic [FnW-1:0] fn_cfg_fn;
  tnv_be_fn_t fn_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_ack_valid;
  logic event_ack_ready;
  logic [FnW-1:0] event_ack_fn;
  logic [31:0] event_ack_dw0;
  logic msix_ctl_valid;
  logic [FnW-1:0] msix_ctl_fn;
  tnv_be_msix_t msix_ctl;

  // Transfers
  logic [Cfg.num_fn-1:0] xfer_fn_room;
  logic xfer_valid;
  logic xfer_ready;
  tnv_xfer_t xfer;
  logic drd_req_valid;
  logic drd_req_ready;
  tnv_hrd_req_t drd_req;
  logic drd_beat_valid;
  logic drd_beat_ready;
  tnv_hrd_beat_t drd_beat;
  logic h2b_seg_valid;
  logic h2b_seg_ready;
  tnv_seg_t h2b_seg;
  tnv_xfer_t h2b_xfer;
  logic b2h_seg_valid;
  logic b2h_seg_ready;
  tnv_seg_t b2h_seg;
  tnv_xfer_t b2h_xfer;
  logic xdone_valid;
  logic xdone_ready;
  tnv_xdone_t xdone;

  // Completions
  logic cmd_cpl_valid;
  logic cmd_cpl_ready;
  tnv_cpl_req_t cmd_cpl;
  logic be_cpl_valid;
  logic be_cpl_ready;
  tnv_cpl_req_t be_cpl;
  logic tagtab_valid;
  tnv_tagtab_t tagtab;
  logic tag_free_valid;
  logic [TagW-1:0] tag_free;
  logic hwr_valid;
  logic hwr_ready;
  tnv_hwr_req_t hwr_req;
  logic hwr_rsp_valid;
  tnv_hwr_rsp_t hwr_rsp;

  // Abort and deletion
  logic kill_req_valid;
  logic kill_req_ready;
  tnv_kill_req_t kill_req;
  logic kill_rsp_valid;
  tnv_kill_rsp_t kill_rsp;
  logic kill_tag_valid;
  logic kill_tag_ready;
  tnv_kill_tag_t kill_tag;
  logic kill_tag_rsp_valid;
  tnv_kill_tag_rsp_t kill_tag_rsp;

  // Reset
  tnv_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(core_rst_n)
  );

  tnv_rst #(
      .Cfg(Cfg)
  ) u_rst (
      .clk(clk),
      .rst_n(core_rst_n),
      .fn_ctl(fn_ctl),
      .fn_map(fn_map),
      .seq_req_valid(seq_req_valid),
      .seq_req_ready(seq_req_ready),
      .seq_req(seq_req),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .fn_flr(fn_flr),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .fn_quiesce(fn_quiesce),
      .fn_gate(fn_gate),
      .cmd_fn_busy(cmd_fn_busy),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .cpl_fn_busy(cpl_fn_busy),
      .dma_fn_busy(dma_fn_busy),
      .seq_msg_valid(seq_msg_valid),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg(seq_msg),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .flr_done_valid(flr_done_valid),
      .flr_done_fn(flr_done_fn),
      .qop_valid(qop_valid[QsrcRst]),
      .qop_ready(qop_ready[QsrcRst]),
      .qop(qop[QsrcRst]),
      .qres_valid(qres_valid),
      .qres(qres),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

  // Function map. The client build has one function that owns the whole
  // controller, so its map is the reset entry for good.
  if (Cfg.has_fn) begin : g_fn
    tnv_fn #(
        .Cfg(Cfg)
    ) u_fn (
        .clk(clk),
        .rst_n(core_rst_n),
        .fn_cfg_valid(fn_cfg_valid),
        .fn_cfg_fn(fn_cfg_fn),
        .fn_cfg(fn_cfg),
        .fn_ctl(fn_ctl),
        .fn_stop(fn_stop),
        .fn_map(fn_map),
        .vec_owner(vec_owner),
        .cfg_fault(fn_cfg_fault)
    );
  end else begin : g_fn_fixed
    for (genvar f = 0; f < Cfg.num_fn; f++) begin : g_map
      assign fn_map[f] = fn_reset_entry(Cfg, f);
    end
    for (genvar v = 0; v < Cfg.num_vec; v++) begin : g_owner
      assign vec_owner[v] = vec_reset_owner(Cfg, v);
    end
    assign fn_cfg_fault = 1'b0;
  end

  assign cfs_set_all = be_cfs_set_all || fn_cfg_fault;

  tnv_regs #(
      .Cfg(Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .qop_valid(qop_valid[QsrcRegs]),
      .qop_ready(qop_ready[QsrcRegs]),
      .qop(qop[QsrcRegs]),
      .qres_valid(qres_valid),
      .qres(qres),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .event_valid(reg_event_valid),
      .event_ready(reg_event_ready),
      .event_out(reg_event),
      .fn_ctl(fn_ctl),
      .seq_req_valid(seq_req_valid),
      .seq_req_ready(seq_req_ready),
      .seq_req(seq_req),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .fn_flr(fn_flr),
      .fn_stop(fn_stop),
      .fn_map(fn_map),
      .cfs_set_all(cfs_set_all),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn)
  );

  tnv_qctx #(
      .Cfg(Cfg),
      .NumSrc(NumSrc)
  ) u_qctx (
      .clk(clk),
      .rst_n(core_rst_n),
      .qop_valid(qop_valid),
      .qop_ready(qop_ready),
      .qop(qop),
      .qres_valid(qres_valid),
      .qres(qres)
  );

  tnv_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk(clk),
      .rst_n(core_rst_n),
      .fn_ctl(fn_ctl),
      .arb_weights(arb_weights),
      .ctrl_reset(ctrl_reset),
      .fn_quiesce(fn_quiesce),
      .fn_map(fn_map),
      .qop_valid(qop_valid[QsrcArb]),
      .qop_ready(qop_ready[QsrcArb]),
      .qop(qop[QsrcArb]),
      .qres_valid(qres_valid),
      .qres(qres),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_req(fetch_req),
      .fetch_done(fetch_done),
      .fetch_entry_free(fetch_entry_free),
      .tag_return(tag_return),
      .tag_return_fn(tag_return_fn),
      .tag_return_admin(tag_return_admin),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req)
  );

  tnv_cmd #(
      .Cfg(Cfg)
  ) u_cmd (
      .clk(clk),
      .rst_n(core_rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .cmd_fn_busy(cmd_fn_busy),
      .arb_weights(arb_weights),
      .coalesce(coalesce),
      .vec_cd(vec_cd),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe_beat(sqe_beat),
      .qop_valid(qop_valid[QsrcCmd]),
      .qop_ready(qop_ready[QsrcCmd]),
      .qop(qop[QsrcCmd]),
      .qres_valid(qres_valid),
      .qres(qres),
      .tag_return(tag_return),
      .tag_return_fn(tag_return_fn),
      .tag_return_admin(tag_return_admin),
      .fetch_entry_free(fetch_entry_free),
      .refetch_valid(refetch_valid),
      .refetch_ready(refetch_ready),
      .refetch_req(refetch_req),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .xfer_fn_room(xfer_fn_room),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer),
      .cpl_valid(cmd_cpl_valid),
      .cpl_ready(cmd_cpl_ready),
      .cpl_req(cmd_cpl),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .reg_event_valid(reg_event_valid),
      .reg_event_ready(reg_event_ready),
      .reg_event(reg_event),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .fn_map(fn_map),
      .event_ack_valid(event_ack_valid),
      .event_ack_ready(event_ack_ready),
      .event_ack_fn(event_ack_fn),
      .event_ack_dw0(event_ack_dw0),
      .cpl_lane_done(cpl_lane_done),
      .kill_req_valid(kill_req_valid),
      .kill_req_ready(kill_req_ready),
      .kill_req(kill_req),
      .kill_rsp_valid(kill_rsp_valid),
      .kill_rsp(kill_rsp)
  );

  tnv_be #(
      .Cfg(Cfg),
      .be_req_t(be_req_t),
      .be_rsp_t(be_rsp_t)
  ) u_be (
      .clk(clk),
      .rst_n(core_rst_n),
      .be_req_valid(be_req_valid),
      .be_req_ready(be_req_ready),
      .be_req(be_req),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .xdone_valid(xdone_valid),
      .xdone_ready(xdone_ready),
      .xdone(xdone),
      .grant_valid(grant_valid),
      .grant_ready(grant_ready),
      .grant(grant),
      .cpl_valid(be_cpl_valid),
      .cpl_ready(be_cpl_ready),
      .cpl_req(be_cpl),
      .ns_wr_valid(ns_wr_valid),
      .ns_wr(ns_wr),
      .fw_event_valid(fw_event_valid),
      .fw_event_ready(fw_event_ready),
      .fw_event(fw_event),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .fn_cfg_valid(fn_cfg_valid),
      .fn_cfg_fn(fn_cfg_fn),
      .fn_cfg(fn_cfg),
      .event_ack_valid(event_ack_valid),
      .event_ack_ready(event_ack_ready),
      .event_ack_fn(event_ack_fn),
      .event_ack_dw0(event_ack_dw0),
      .cfs_set_all(be_cfs_set_all),
      .fn_ctl(fn_ctl),
      .fn_stop(fn_stop),
      .seq_msg_valid(seq_msg_valid),
      .seq_msg_ready(seq_msg_ready),
      .seq_msg(seq_msg),
      .seq_evt_valid(seq_evt_valid),
      .seq_evt(seq_evt),
      .flr_done_valid(flr_done_valid),
      .flr_done_fn(flr_done_fn),
      .be_fn_xfer(be_fn_xfer),
      .be_fn_tags(be_fn_tags),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .kill_tag_valid(kill_tag_valid),
      .kill_tag_ready(kill_tag_ready),
      .kill_tag(kill_tag),
      .kill_tag_rsp_valid(kill_tag_rsp_valid),
      .kill_tag_rsp(kill_tag_rsp)
  );

  tnv_dptr #(
      .Cfg(Cfg)
  ) u_dptr (
      .clk(clk),
      .rst_n(core_rst_n),
      .xfer_fn_room(xfer_fn_room),
      .xfer_valid(xfer_valid),
      .xfer_ready(xfer_ready),
      .xfer(xfer),
      .drd_req_valid(drd_req_valid),
      .drd_req_ready(drd_req_ready),
      .drd_req(drd_req),
      .drd_beat_valid(drd_beat_valid),
      .drd_beat_ready(drd_beat_ready),
      .drd_beat(drd_beat),
      .h2b_seg_valid(h2b_seg_valid),
      .h2b_seg_ready(h2b_seg_ready),
      .h2b_seg(h2b_seg),
      .h2b_xfer(h2b_xfer),
      .b2h_seg_valid(b2h_seg_valid),
      .b2h_seg_ready(b2h_seg_ready),
      .b2h_seg(b2h_seg),
      .b2h_xfer(b2h_xfer)
  );

  tnv_dma #(
      .Cfg(Cfg),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_dma (
      .clk(clk),
      .rst_n(core_rst_n),
      .m_axi_host_req(m_axi_host_req),
      .m_axi_host_rsp(m_axi_host_rsp),
      .m_axi_buf_req(m_axi_buf_req),
      .m_axi_buf_rsp(m_axi_buf_rsp),
      .fn_gate(fn_gate),
      .dma_fn_busy(dma_fn_busy),
      .fetch_valid(fetch_valid),
      .fetch_ready(fetch_ready),
      .fetch_req(fetch_req),
      .fetch_done(fetch_done),
      .sqe_valid(sqe_valid),
      .sqe_ready(sqe_ready),
      .sqe_beat(sqe_beat),
      .drd_req_valid(drd_req_valid),
      .drd_req_ready(drd_req_ready),
      .drd_req(drd_req),
      .drd_beat_valid(drd_beat_valid),
      .drd_beat_ready(drd_beat_ready),
      .drd_beat(drd_beat),
      .h2b_seg_valid(h2b_seg_valid),
      .h2b_seg_ready(h2b_seg_ready),
      .h2b_seg(h2b_seg),
      .h2b_xfer(h2b_xfer),
      .b2h_seg_valid(b2h_seg_valid),
      .b2h_seg_ready(b2h_seg_ready),
      .b2h_seg(b2h_seg),
      .b2h_xfer(b2h_xfer),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .xdone_valid(xdone_valid),
      .xdone_ready(xdone_ready),
      .xdone(xdone)
  );

  tnv_cpl #(
      .Cfg(Cfg)
  ) u_cpl (
      .clk(clk),
      .rst_n(core_rst_n),
      .fn_ctl(fn_ctl),
      .ctrl_reset(ctrl_reset),
      .fn_stop(fn_stop),
      .seq_done_valid(seq_done_valid),
      .seq_done(seq_done),
      .cpl_fn_busy(cpl_fn_busy),
      .lane_done(cpl_lane_done),
      .fn_map(fn_map),
      .vec_owner(vec_owner),
      .cmd_cpl_valid(cmd_cpl_valid),
      .cmd_cpl_ready(cmd_cpl_ready),
      .cmd_cpl(cmd_cpl),
      .be_cpl_valid(be_cpl_valid),
      .be_cpl_ready(be_cpl_ready),
      .be_cpl(be_cpl),
      .tagtab_valid(tagtab_valid),
      .tagtab(tagtab),
      .tag_free_valid(tag_free_valid),
      .tag_free(tag_free),
      .qop_valid(qop_valid[QsrcCpl]),
      .qop_ready(qop_ready[QsrcCpl]),
      .qop(qop[QsrcCpl]),
      .qres_valid(qres_valid),
      .qres(qres),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr_req(hwr_req),
      .hwr_rsp_valid(hwr_rsp_valid),
      .hwr_rsp(hwr_rsp),
      .mmio_valid(mmio_valid),
      .mmio_ready(mmio_ready),
      .mmio_req(mmio_req),
      .mmio_rsp_valid(mmio_rsp_valid),
      .mmio_rsp(mmio_rsp),
      .msix_ctl_valid(msix_ctl_valid),
      .msix_ctl_fn(msix_ctl_fn),
      .msix_ctl(msix_ctl),
      .coalesce(coalesce),
      .vec_cd(vec_cd),
      .cfs_set_valid(cfs_set_valid),
      .cfs_set_fn(cfs_set_fn)
  );

endmodule
