+define+TB_DMA_PI_READ_RATE
-f dv/unit/dma/tb.f
