# wk_dma writes, with the package that make formal derives for these tasks
# (FORMAL_DMA_PKG): 32-bit data, 16-bit addresses, 8-bit lengths, bursts of
# up to 2 beats and 4 writes outstanding. Requests of 1 to 16 bytes lie in the
# lowest 64 bytes. The proofs are bounded.
# The one tasks drive the decoded-output client alone, the two tasks the
# completion and decoded-output clients, the soft tasks the decoded-output and
# soft-output clients. Check 0 holds the bursts and strobes
# on the bus, 1 what the clients see of their responses and the abandoned
# count, 2 one watched byte.
[tasks]
bus_one bmc
client_one bmc
data_one bmc
bus_two bmc
client_two bmc
bus_soft bmc
client_soft bmc
cover_two cover

[options]
bus_one: depth 12
client_one: depth 17
data_one: depth 13
bus_two: depth 11
client_two: depth 13
bus_soft: depth 11
client_soft: depth 13
bmc: mode bmc
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bus_one: read_slang -G Driven=2 -G Check=0 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
client_one: read_slang -G Driven=2 -G Check=1 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
data_one: read_slang -G Driven=2 -G Check=2 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
bus_two: read_slang -G Driven=3 -G Check=0 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
client_two: read_slang -G Driven=3 -G Check=1 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
bus_soft: read_slang -G Driven=18 -G Check=0 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
client_soft: read_slang -G Driven=18 -G Check=1 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
cover_two: read_slang -G Driven=3 -G Check=1 -G MaxLen=16 -G Window=64 wk_pkg.sv wk_axi_if.sv wk_dma_rd_if.sv wk_dma_wr_if.sv wk_fifo.sv wk_ram_1r1w.sv wk_dma_rr_arb.sv wk_dma_rd_fifo.sv wk_dma_rd_client.sv wk_dma_wr_client.sv wk_dma.sv wk_dma_wr_track.sv wk_dma_wr_responder.sv wk_dma_wr_formal.sv --top wk_dma_wr_formal
prep -top wk_dma_wr_formal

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
../wk_dma_wr_track.sv
../wk_dma_wr_responder.sv
wk_dma_wr_formal.sv
