[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 48
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bmc: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_dma_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_rst_kill.sv tnv_rst.sv tnv_dma_rob.sv tnv_dma_rd.sv tnv_dma_wr_buf.sv tnv_dma_wr.sv tnv_wlast_check.sv tnv_rst_formal.sv --top tnv_rst_formal
cover: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_dma_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_rst_kill.sv tnv_rst.sv tnv_dma_rob.sv tnv_dma_rd.sv tnv_dma_wr_buf.sv tnv_dma_wr.sv tnv_wlast_check.sv tnv_rst_formal.sv --top tnv_rst_formal
prove: read_slang tnv_pkg.sv tnv_fn_pkg.sv tnv_dma_pkg.sv tnv_rr_arb.sv tnv_ram_1r1w.sv tnv_ram_1rw.sv tnv_fifo.sv tnv_rst_kill.sv tnv_rst.sv tnv_dma_rob.sv tnv_dma_rd.sv tnv_dma_wr_buf.sv tnv_dma_wr.sv tnv_wlast_check.sv tnv_rst_formal.sv -G FnByAddress=0 --top tnv_rst_formal
prep -top tnv_rst_formal

[files]
../../rtl/common/tnv_pkg.sv
../../rtl/fn/tnv_fn_pkg.sv
../../rtl/dma/tnv_dma_pkg.sv
../../rtl/common/tnv_rr_arb.sv
../common/tnv_ram_1r1w.sv
../../rtl/common/tnv_ram_1rw.sv
../../rtl/common/tnv_fifo.sv
../../rtl/common/tnv_wlast_check.sv
../../rtl/rst/tnv_rst_kill.sv
../../rtl/rst/tnv_rst.sv
../../rtl/dma/tnv_dma_rob.sv
../../rtl/dma/tnv_dma_rd.sv
../../rtl/dma/tnv_dma_wr_buf.sv
../../rtl/dma/tnv_dma_wr.sv
tnv_rst_formal.sv
