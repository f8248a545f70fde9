rtl/pkg/wk_pkg.sv
rtl/if/wk_axi_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/common/wk_fifo.sv
rtl/common/wk_ram_1r1w.sv
rtl/dma/wk_dma_rr_arb.sv
rtl/dma/wk_dma_rd_fifo.sv
rtl/dma/wk_dma_rd_client.sv
rtl/dma/wk_dma_wr_client.sv
rtl/dma/wk_dma.sv
dv/mutants/equiv/M06/wk_dma_miter.sv
