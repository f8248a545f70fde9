rtl/pkg/wk_pkg.sv
rtl/if/wk_dec_if.sv
rtl/if/wk_siso_ctl_if.sv
rtl/if/wk_mem_ctl_if.sv
rtl/if/wk_siso_mem_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/iter/wk_iter_pkg.sv
rtl/iter/wk_iter_crc_weights.sv
rtl/iter/wk_iter_crc_lanes.sv
rtl/iter/wk_iter_store.sv
rtl/iter/wk_iter_drain.sv
rtl/iter/wk_iter_ctrl.sv
dv/mutants/equiv/M41/iter/wk_iter_ctrl_ports.sv
