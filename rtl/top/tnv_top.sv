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
  logic [Cfg.num_fn-1:0] cpl_aer_done;
  logic [Cfg.num_fn-1:0] cpl_aer_written;
  logic [Cfg.num_fn-1:0] dma_fn_busy;
  logic [Cfg.num_fn-1:0] arb_fn_busy;
  logic [Cfg.num_fn-1:0] regs_fn_busy;
  logic [Cfg.num_fn-1:0] qctx_fn_busy;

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
  logic event_ack_sent_valid;
  logic [FnW-1:0] event_ack_sent_fn;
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
      .arb_fn_busy(arb_fn_busy),
      .regs_fn_busy(regs_fn_busy),
      .qctx_fn_busy(qctx_fn_busy),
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
      .cfs_set_fn(cfs_set_fn),
      .regs_fn_busy(regs_fn_busy)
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
      .qres(qres),
      .qctx_fn_busy(qctx_fn_busy)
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
      .refetch_req(refetch_req),
      .arb_fn_busy(arb_fn_busy)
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
      .event_ack_sent_valid(event_ack_sent_valid),
      .event_ack_sent_fn(event_ack_sent_fn),
      .cpl_aer_done(cpl_aer_done),
      .cpl_aer_written(cpl_aer_written),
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
      .event_ack_sent_valid(event_ack_sent_valid),
      .event_ack_sent_fn(event_ack_sent_fn),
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
      /* verilator lint_off PINCONNECTEMPTY */  // lane state is for the proofs
      .lane_done(),
      /* verilator lint_on PINCONNECTEMPTY */
      .aer_done(cpl_aer_done),
      .aer_written(cpl_aer_written),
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

`ifndef SYNTHESIS
  // Drain rule. When tnv_rst sees every busy level of a function low, then
  // FnLevelDelay cycles earlier no channel between the units carried an item
  // of that function and none of its host or buffer transactions waited for
  // a response. After the drain of a reset no such item appears at all. The
  // function of a tag is kept from the tag table writes, and the function of
  // a buffer transaction is that of the granted region it falls in.
  localparam int unsigned NumFn = Cfg.num_fn;
  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned FnIdxW = (NumFn > 1) ? $clog2(NumFn) : 1;

  logic [FnW-1:0] drain_tag_fn[2**TagW];
  logic [2**TagW-1:0] drain_tag_granted;
  logic [BaddrW-1:0] drain_tag_buf[2**TagW];
  logic [FnW-1:0] drain_ctx_fn[logic [CtxW-1:0]];
  logic [FnW-1:0] drain_host_rd[2**HostIdW][$];
  logic [FnW-1:0] drain_host_wr[2**HostIdW][$];
  logic [FnW-1:0] drain_buf_rd[$];
  logic [FnW-1:0] drain_buf_wr[$];
  logic [FnW+2:0] drain_qctx[$];
  int drain_open[NumFn][2+NumSrc];
  logic [NumFn-1:0] drain_items;

  function automatic logic [FnW-1:0] drain_buf_fn(input logic [BaddrW-1:0] addr);
    logic found = 1'b0;
    logic [BaddrW-1:0] best = '0;
    logic [FnW-1:0] fn = '1;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (drain_tag_granted[t] && drain_tag_buf[t] <= addr && (!found || drain_tag_buf[t] > best))
      begin
        found = 1'b1;
        best = drain_tag_buf[t];
        fn = drain_tag_fn[t];
      end
    end
    return fn;
  endfunction

  function automatic logic [FnW-1:0] drain_ctx(input logic [CtxW-1:0] ctx);
    if (drain_ctx_fn.exists(ctx)) return drain_ctx_fn[ctx];
    return '1;
  endfunction

  // Labels and transactions still open
  always_ff @(posedge clk) begin
    logic [FnW-1:0] fn;
    int delta[NumFn][2+NumSrc];
    for (int unsigned f = 0; f < NumFn; f++) begin
      for (int unsigned k = 0; k < 2 + NumSrc; k++) delta[f][k] = 0;
    end
    if (!core_rst_n) begin
      drain_tag_granted <= '0;
      drain_ctx_fn.delete();
      for (int unsigned i = 0; i < 2 ** HostIdW; i++) begin
        drain_host_rd[i].delete();
        drain_host_wr[i].delete();
      end
      drain_buf_rd.delete();
      drain_buf_wr.delete();
      drain_qctx.delete();
      for (int unsigned f = 0; f < NumFn; f++) begin
        for (int unsigned k = 0; k < 2 + NumSrc; k++) drain_open[f][k] <= 0;
      end
    end else begin
      if (tagtab_valid) drain_tag_fn[tagtab.tag] <= tagtab.fn;
      if (grant_valid && grant_ready) begin
        drain_tag_granted[grant.tag] <= 1'b1;
        drain_tag_buf[grant.tag] <= grant.buf_addr;
      end
      if (xdone_valid && xdone_ready) drain_tag_granted[xdone.tag] <= 1'b0;
      /* verilator lint_off BLKSEQ */
      if (drd_req_valid && drd_req_ready) drain_ctx_fn[drd_req.ctx] = drd_req.fn;
      /* verilator lint_on BLKSEQ */

      if (m_axi_host_req.ar_valid && m_axi_host_rsp.ar_ready) begin
        fn = u_dma.u_rd.ar_fn_q;
        drain_host_rd[m_axi_host_req.ar.id].push_back(fn);
        delta[FnIdxW'(fn)][0]++;
      end
      if (m_axi_host_rsp.r_valid && m_axi_host_req.r_ready && m_axi_host_rsp.r.last) begin
        fn = drain_host_rd[m_axi_host_rsp.r.id].pop_front();
        delta[FnIdxW'(fn)][0]--;
      end
      if (m_axi_host_req.aw_valid && m_axi_host_rsp.aw_ready) begin
        fn = u_dma.u_wr.aw_fn_q;
        drain_host_wr[m_axi_host_req.aw.id].push_back(fn);
        delta[FnIdxW'(fn)][0]++;
      end
      if (m_axi_host_rsp.b_valid && m_axi_host_req.b_ready) begin
        fn = drain_host_wr[m_axi_host_rsp.b.id].pop_front();
        delta[FnIdxW'(fn)][0]--;
      end
      if (m_axi_buf_req.ar_valid && m_axi_buf_rsp.ar_ready) begin
        fn = drain_buf_fn(m_axi_buf_req.ar.addr);
        drain_buf_rd.push_back(fn);
        if (32'(fn) < NumFn) delta[FnIdxW'(fn)][1]++;
      end
      if (m_axi_buf_rsp.r_valid && m_axi_buf_req.r_ready && m_axi_buf_rsp.r.last) begin
        fn = drain_buf_rd.pop_front();
        if (32'(fn) < NumFn) delta[FnIdxW'(fn)][1]--;
      end
      if (m_axi_buf_req.aw_valid && m_axi_buf_rsp.aw_ready) begin
        fn = drain_buf_fn(m_axi_buf_req.aw.addr);
        drain_buf_wr.push_back(fn);
        if (32'(fn) < NumFn) delta[FnIdxW'(fn)][1]++;
      end
      if (m_axi_buf_rsp.b_valid && m_axi_buf_req.b_ready) begin
        fn = drain_buf_wr.pop_front();
        if (32'(fn) < NumFn) delta[FnIdxW'(fn)][1]--;
      end
      // Operations inside tnv_qctx, which answers them in the order taken
      for (int unsigned q = 0; q < NumSrc; q++) begin
        if (qop_valid[q] && qop_ready[q] && q != 32'(QsrcRst)) begin
          drain_qctx.push_back({3'(q), qop[q].fn});
          delta[FnIdxW'(qop[q].fn)][2+q]++;
        end else if (qop_valid[q] && qop_ready[q]) begin
          drain_qctx.push_back({3'(q), FnW'('1)});
        end
      end
      if (qres_valid) begin
        logic [FnW+2:0] head;
        head = drain_qctx.pop_front();
        a_drain_qctx_order : assert (head[FnW+:3] == 3'(qres.src));
        if (head[FnW+:3] != 3'(QsrcRst)) delta[FnIdxW'(head[FnW-1:0])][2+head[FnW+:3]]--;
      end

      for (int unsigned f = 0; f < NumFn; f++) begin
        for (int unsigned k = 0; k < 2 + NumSrc; k++) begin
          drain_open[f][k] <= drain_open[f][k] + delta[f][k];
        end
      end
    end
  end

  // Items on the channels between units, one bit per kind for the message:
  // host transactions (0), queue operations presented by each source (1 to
  // 5), the channels (6 to 18), buffer transactions (19) and the operations
  // of each source inside tnv_qctx (20 to 24). The queue clears of tnv_rst
  // are the drain's own work and do not count.
  localparam int unsigned DrainKinds = 25;
  logic [NumFn-1:0][DrainKinds-1:0] drain_kind;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    tnv_fetch_ctx_t sqe_ctx;
    /* verilator lint_on UNUSEDSIGNAL */
    sqe_ctx = tnv_fetch_ctx_t'(sqe_beat.ctx);
    for (int unsigned f = 0; f < NumFn; f++) begin
      drain_kind[f] = '0;
      drain_kind[f][0] = (drain_open[f][0] != 0);
      drain_kind[f][19] = (drain_open[f][1] != 0);
      for (int unsigned s = 0; s < NumSrc; s++) drain_kind[f][20+s] = (drain_open[f][2+s] != 0);
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (s != 32'(QsrcRst) && qop_valid[s] && qop[s].fn == FnW'(f)) drain_kind[f][1+s] = 1'b1;
      end
      drain_kind[f][6] = fetch_valid && fetch_req.fn == FnW'(f);
      drain_kind[f][7] = refetch_valid && refetch_req.fn == FnW'(f);
      drain_kind[f][8] = sqe_valid && sqe_ctx.fn == FnW'(f);
      drain_kind[f][9] = be_cmd_valid && be_cmd.fn == FnW'(f);
      drain_kind[f][10] = grant_valid && drain_tag_fn[grant.tag] == FnW'(f);
      drain_kind[f][11] = xfer_valid && xfer.fn == FnW'(f);
      drain_kind[f][12] = (drd_req_valid && drd_req.fn == FnW'(f))
                          || (drd_beat_valid && drain_ctx(drd_beat.ctx) == FnW'(f));
      drain_kind[f][13] = (h2b_seg_valid && h2b_xfer.fn == FnW'(f))
                          || (b2h_seg_valid && b2h_xfer.fn == FnW'(f));
      drain_kind[f][14] = xdone_valid && drain_tag_fn[xdone.tag] == FnW'(f);
      drain_kind[f][15] = cmd_cpl_valid && cmd_cpl.fn == FnW'(f);
      drain_kind[f][16] = be_cpl_valid && drain_tag_fn[be_cpl.tag] == FnW'(f);
      drain_kind[f][17] = hwr_valid && hwr_req.fn == FnW'(f);
      drain_kind[f][18] = hwr_rsp_valid && hwr_rsp.fn == FnW'(f);
      drain_items[f] = |drain_kind[f];
    end
  end

  // Both rules over every function at once, one bit a function
  a_drain_exact :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      ($past(drain_items, FnLevelDelay) & ~u_rst.any_busy) == '0)
  else
    $error("functions %b idle to tnv_rst with items of kinds %h",
           $past(drain_items, FnLevelDelay) & ~$sampled(u_rst.any_busy),
           $past(drain_kind, FnLevelDelay));

  // Once the drain of a reset has ended, nothing of the function moves
  a_drain_holds :
  assert property (@(posedge clk) disable iff (!core_rst_n) (drain_items & u_rst.drained) == '0)
  else
    $error("functions %b drained with items of kinds %h", $sampled(drain_items & u_rst.drained),
           $sampled(drain_kind));
`endif

endmodule
