[options]
mode bmc
depth 48

[engines]
smtbmc yices

[script]
read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_fifo.sv tnv_skid.sv tnv_rr_arb.sv tnv_rst_sync.sv tnv_ram_1rw.sv tnv_ram_1r1w.sv tnv_wlast_check.sv tnv_regs_seq.sv tnv_regs.sv tnv_qctx_pkg.sv tnv_qctx_exec.sv tnv_qctx.sv tnv_arb_pkg.sv tnv_arb_min.sv tnv_arb_reads.sv tnv_arb_pick.sv tnv_arb_sq.sv tnv_arb.sv tnv_cmd_pkg.sv tnv_cmd_tags.sv tnv_cmd_refetch.sv tnv_cmd_fetch.sv tnv_cmd_decode.sv tnv_cmd_admin_park.sv tnv_cmd_admin.sv tnv_cmd_event.sv tnv_cmd_grant.sv tnv_cmd_late.sv tnv_cmd_fn_count.sv tnv_cmd_last.sv tnv_cmd_out.sv tnv_cmd.sv tnv_be_queue.sv tnv_be_fused.sv tnv_be_out.sv tnv_be_flush.sv tnv_be_post.sv tnv_be.sv tnv_dptr_pkg.sv tnv_dptr_step.sv tnv_dptr_chan.sv tnv_dptr_defer.sv tnv_dptr.sv tnv_dma_pkg.sv tnv_dma_rd.sv tnv_dma_wr.sv tnv_dma_buf.sv tnv_dma_align_h2b.sv tnv_dma_align_b2h.sv tnv_dma_h2b.sv tnv_dma_b2h.sv tnv_dma.sv tnv_cpl_coal.sv tnv_cpl_msix.sv tnv_cpl.sv tnv_rst_kill.sv tnv_rst.sv tnv_top.sv tnv_rst_formal.sv --top tnv_rst_formal
prep -top tnv_rst_formal
memory_map
opt -fast

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/fn/tnv_fn_pkg.sv
../../rtl/common/tnv_fifo.sv
../../rtl/common/tnv_skid.sv
../../rtl/common/tnv_rr_arb.sv
../../rtl/common/tnv_rst_sync.sv
../../rtl/common/tnv_ram_1rw.sv
../../rtl/common/tnv_ram_1r1w.sv
../../rtl/common/tnv_wlast_check.sv
../../rtl/regs/tnv_regs_seq.sv
../../rtl/regs/tnv_regs.sv
../../rtl/qctx/tnv_qctx_pkg.sv
../../rtl/qctx/tnv_qctx_exec.sv
../../rtl/qctx/tnv_qctx.sv
../../rtl/arb/tnv_arb_pkg.sv
../../rtl/arb/tnv_arb_min.sv
../../rtl/arb/tnv_arb_reads.sv
../../rtl/arb/tnv_arb_pick.sv
../../rtl/arb/tnv_arb_sq.sv
../../rtl/arb/tnv_arb.sv
../../rtl/cmd/tnv_cmd_pkg.sv
../../rtl/cmd/tnv_cmd_tags.sv
../../rtl/cmd/tnv_cmd_refetch.sv
../../rtl/cmd/tnv_cmd_fetch.sv
../../rtl/cmd/tnv_cmd_decode.sv
../../rtl/cmd/tnv_cmd_admin_park.sv
../../rtl/cmd/tnv_cmd_admin.sv
../../rtl/cmd/tnv_cmd_event.sv
../../rtl/cmd/tnv_cmd_grant.sv
../../rtl/cmd/tnv_cmd_late.sv
../../rtl/cmd/tnv_cmd_fn_count.sv
../../rtl/cmd/tnv_cmd_last.sv
../../rtl/cmd/tnv_cmd_out.sv
../../rtl/cmd/tnv_cmd.sv
../../rtl/be/tnv_be_queue.sv
../../rtl/be/tnv_be_fused.sv
../../rtl/be/tnv_be_out.sv
../../rtl/be/tnv_be_flush.sv
../../rtl/be/tnv_be_post.sv
../../rtl/be/tnv_be.sv
../../rtl/dptr/tnv_dptr_pkg.sv
../../rtl/dptr/tnv_dptr_step.sv
../../rtl/dptr/tnv_dptr_chan.sv
../../rtl/dptr/tnv_dptr_defer.sv
../../rtl/dptr/tnv_dptr.sv
../../rtl/dma/tnv_dma_pkg.sv
../../rtl/dma/tnv_dma_rd.sv
../../rtl/dma/tnv_dma_wr.sv
../../rtl/dma/tnv_dma_buf.sv
../../rtl/dma/tnv_dma_align_h2b.sv
../../rtl/dma/tnv_dma_align_b2h.sv
../../rtl/dma/tnv_dma_h2b.sv
../../rtl/dma/tnv_dma_b2h.sv
../../rtl/dma/tnv_dma.sv
../../rtl/cpl/tnv_cpl_coal.sv
../../rtl/cpl/tnv_cpl_msix.sv
../../rtl/cpl/tnv_cpl.sv
../../rtl/rst/tnv_rst_kill.sv
../../rtl/rst/tnv_rst.sv
../../rtl/top/tnv_top.sv
tnv_rst_formal.sv
