# wk_dma reads, with the package that make formal derives for these tasks
# (FORMAL_DMA_PKG): 32-bit data, 16-bit addresses, 8-bit lengths, bursts of
# up to 2 beats and 4 reads outstanding. The proofs are bounded.
# bmc_one drives the LLR client alone, bmc_two the descriptor and LLR clients.
[tasks]
bmc_one bmc one
bmc_two bmc two
cover_two cover two

[options]
bmc_one: depth 16
bmc_two: depth 13
bmc: mode bmc
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
one: read_slang -G Driven=4 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_rd_track.sv wk_dma_rd_responder.sv wk_dma_rd_formal.sv --top wk_dma_rd_formal
two: read_slang -G Driven=5 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_rd_track.sv wk_dma_rd_responder.sv wk_dma_rd_formal.sv --top wk_dma_rd_formal
prep -top wk_dma_rd_formal

[files]
wk_pkg.sv ${FORMAL_DMA_PKG}
../../../rtl/if/wk_axi_if.sv
../../../rtl/if/wk_dma_rd_if.sv
../../../rtl/if/wk_dma_wr_if.sv
../../../rtl/common/wk_fifo.sv
../../../rtl/common/wk_ram_1r1w.sv
../../../rtl/dma/wk_dma_rr_arb.sv
../../../rtl/dma/wk_dma_rd_fifo.sv
../../../rtl/dma/wk_dma_rd_client.sv
../../../rtl/dma/wk_dma_wr_client.sv
../../../rtl/dma/wk_dma.sv
../wk_dma_rd_track.sv
../wk_dma_rd_responder.sv
wk_dma_rd_formal.sv
