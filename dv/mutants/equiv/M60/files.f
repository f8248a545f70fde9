rtl/pkg/wk_pkg.sv
rtl/if/wk_dma_wr_if.sv
rtl/rr/wk_rr_soft.sv
dv/mutants/equiv/M60/wk_rr_soft_miter.sv
