-f rtl/tnv_common.f
rtl/dma/tnv_dma_rd.sv
dv/unit/dma/tb_dma_pkg.sv
dv/unit/dma/tb_dma_host.sv
dv/unit/dma/tb_dma.sv
