+define+TNV_BUILD_ENTERPRISE
-f rtl/tnv_common.f
rtl/regs/tnv_regs_seq.sv
rtl/regs/tnv_regs.sv
rtl/qctx/tnv_qctx_pkg.sv
rtl/qctx/tnv_qctx_exec.sv
rtl/qctx/tnv_qctx.sv
rtl/arb/tnv_arb_pkg.sv
rtl/arb/tnv_arb_min.sv
rtl/arb/tnv_arb_reads.sv
rtl/arb/tnv_arb_pick.sv
rtl/arb/tnv_arb_sq.sv
rtl/arb/tnv_arb_tags.sv
rtl/arb/tnv_arb.sv
rtl/cmd/tnv_cmd_pkg.sv
rtl/cmd/tnv_cmd_tags.sv
rtl/cmd/tnv_cmd_refetch.sv
rtl/cmd/tnv_cmd_fetch.sv
rtl/cmd/tnv_cmd_decode.sv
rtl/cmd/tnv_cmd_admin_park.sv
rtl/cmd/tnv_cmd_admin_range.sv
rtl/cmd/tnv_cmd_admin.sv
rtl/cmd/tnv_cmd_event.sv
rtl/cmd/tnv_cmd_grant.sv
rtl/cmd/tnv_cmd_late.sv
rtl/cmd/tnv_cmd_fn_count.sv
rtl/cmd/tnv_cmd_last.sv
rtl/cmd/tnv_cmd_out.sv
rtl/cmd/tnv_cmd.sv
rtl/be/tnv_be_queue.sv
rtl/be/tnv_be_fused.sv
rtl/be/tnv_be_out.sv
rtl/be/tnv_be_flush.sv
rtl/be/tnv_be_post.sv
rtl/be/tnv_be.sv
rtl/dptr/tnv_dptr_pkg.sv
rtl/dptr/tnv_dptr_step.sv
rtl/dptr/tnv_dptr_chan.sv
rtl/dptr/tnv_dptr_defer.sv
rtl/dptr/tnv_dptr.sv
rtl/pi/tnv_pi_crc_pkg.sv
rtl/pi/tnv_pi_pkg.sv
rtl/pi/tnv_pi_split.sv
rtl/pi/tnv_pi_check.sv
rtl/pi/tnv_pi_pack.sv
rtl/pi/tnv_pi_merge.sv
rtl/pi/tnv_pi.sv
rtl/dma/tnv_dma_pkg.sv
rtl/dma/tnv_dma_rob.sv
rtl/dma/tnv_dma_rd.sv
rtl/dma/tnv_dma_wr_buf.sv
rtl/dma/tnv_dma_wr.sv
rtl/dma/tnv_dma_buf.sv
rtl/dma/tnv_dma_align_h2b.sv
rtl/dma/tnv_dma_align_b2h.sv
rtl/dma/tnv_dma_h2b_sep.sv
rtl/dma/tnv_dma_h2b_pi.sv
rtl/dma/tnv_dma_h2b.sv
rtl/dma/tnv_dma_b2h_pi.sv
rtl/dma/tnv_dma_b2h.sv
rtl/dma/tnv_dma.sv
rtl/cpl/tnv_cpl_coal.sv
rtl/cpl/tnv_cpl_msix.sv
rtl/cpl/tnv_cpl.sv
rtl/rst/tnv_rst_kill.sv
rtl/rst/tnv_rst.sv
rtl/fn/tnv_fn.sv
rtl/top/tnv_top.sv
rtl/top/tnv_enterprise_top.sv
