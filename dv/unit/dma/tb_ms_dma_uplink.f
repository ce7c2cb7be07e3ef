+define+MS_DMA_UPLINK
-F tb_ms_dma.f
