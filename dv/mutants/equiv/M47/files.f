rtl/pkg/wk_pkg.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_tbl_if.sv
rtl/sched/wk_sched_fetch.sv
dv/mutants/equiv/M47/wk_sched_fetch_miter.sv
