rtl/pkg/wk_pkg.sv
rtl/if/wk_enc_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/common/wk_fifo.sv
dv/mutants/equiv/M41/encoder/wk_ram_1r1w_stub.sv
rtl/enc/wk_enc_pkg.sv
rtl/enc/wk_enc_rows.sv
rtl/enc/wk_enc_store.sv
rtl/enc/wk_enc_load.sv
rtl/enc/wk_enc_perm.sv
rtl/enc/wk_enc_match.sv
rtl/enc/wk_encoder.sv
dv/mutants/equiv/M41/encoder/wk_encoder_ports.sv
