rtl/pkg/wk_pkg.sv
rtl/if/wk_wb_if.sv
rtl/if/wk_sb_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/sb/wk_sb_crc.sv
rtl/sb/wk_sb_addr.sv
rtl/sb/wk_sb_write.sv
dv/mutants/equiv/M41/sbwrite/wk_sb_write_miter.sv
