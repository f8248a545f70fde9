rtl/pkg/wk_pkg.sv
rtl/if/wk_cpl_if.sv
rtl/if/wk_fetch_if.sv
rtl/if/wk_axi_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/common/wk_fifo.sv
rtl/common/wk_ram_1r1w.sv
rtl/regs/wk_cpl_slots.sv
rtl/regs/wk_queue_arb.sv
rtl/dma/wk_dma_rr_arb.sv
rtl/dma/wk_dma_rd_fifo.sv
rtl/dma/wk_dma_rd_client.sv
rtl/dma/wk_dma_wr_client.sv
rtl/dma/wk_dma.sv
dv/formal/wk_fifo_track.sv
dv/formal/wk_cpl_slots_track.sv
dv/formal/wk_queue_arb_track.sv
dv/formal/wk_dma_rd_track.sv
dv/formal/wk_dma_rd_responder.sv
dv/formal/wk_dma_wr_track.sv
dv/formal/wk_dma_wr_responder.sv
dv/formal/wk_fifo_sva.sv
dv/formal/wk_cpl_slots_sva.sv
dv/formal/wk_queue_arb_sva.sv
dv/formal/wk_dma_rd_sva.sv
dv/formal/wk_dma_wr_sva.sv
dv/formal/wk_formal_sva_binds.sv
dv/formal/tb_formal_sva.sv
