rtl/pkg/wk_pkg.sv
rtl/if/wk_axi_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/common/wk_fifo.sv
rtl/common/wk_ram_1r1w.sv
-f rtl/dma/dma.f
dv/dma/wk_axi_checker.sv
dv/dma/wk_dma_client_checker.sv
dv/dma/wk_dma_budget_checker.sv
dv/dma/wk_dma_wr_checker.sv
dv/dma/wk_dma_bind.sv
dv/dma/tb_dma_pkg.sv
dv/dma/tb_axi_mem.sv
dv/dma/tb_dma_rd_driver.sv
dv/dma/tb_dma_wr_driver.sv
dv/dma/tb_dma.sv
