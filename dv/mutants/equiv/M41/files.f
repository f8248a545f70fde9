rtl/pkg/wk_pkg.sv
rtl/if/wk_fetch_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_tbl_if.sv
rtl/if/wk_qctl_if.sv
rtl/if/wk_cpl_if.sv
rtl/if/wk_load_if.sv
rtl/if/wk_dec_if.sv
rtl/if/wk_wb_if.sv
rtl/if/wk_enc_if.sv
rtl/sched/wk_sched_pick.sv
rtl/sched/wk_sched_wdog.sv
rtl/sched/wk_sched_fetch.sv
rtl/sched/wk_sched_enc.sv
rtl/sched/wk_sched_wb.sv
rtl/sched/wk_sched_select.sv
rtl/sched/wk_sched.sv
dv/mutants/equiv/M41/wk_sched_miter.sv
