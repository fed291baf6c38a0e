-f rtl/tnv_common.f
+incdir+dv/unit/dma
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
dv/unit/dma/tb_dma_pkg.sv
dv/unit/dma/tb_dma_host.sv
dv/unit/dma/tb_dma_buffer.sv
dv/unit/dma/tb_dma_e2e.sv
dv/unit/dma/tb_dma_wr.sv
dv/unit/dma/tb_dma.sv
