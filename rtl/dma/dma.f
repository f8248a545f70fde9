rtl/dma/wk_dma_rr_arb.sv
rtl/dma/wk_dma_rd_fifo.sv
rtl/dma/wk_dma_rd_client.sv
rtl/dma/wk_dma_wr_client.sv
rtl/dma/wk_dma.sv
