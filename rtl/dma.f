rtl/ozp_dma_rd.v
rtl/ozp_dma_unpack.v
rtl/ozp_dma_stage.v
rtl/ozp_dma_wr.v
rtl/ozp_dma.v
