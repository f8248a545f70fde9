# wk_sched with the package that make formal derives for these tasks
# (FORMAL_SCHED_PKG): four job contexts and 4-bit watchdog windows. The
# short tasks replace the descriptor fetch by wk_sched_fetch_stub.sv, so a
# job can be staged two cycles after its fetch starts. bmc_full keeps the
# real fetch. All safety tasks are bounded.
[tasks]
bmc_short short
cover_short short
bmc_full

[options]
bmc_short: mode bmc
bmc_short: depth 15
cover_short: mode cover
cover_short: depth 30
bmc_full: mode bmc
bmc_full: depth 22

[engines]
bmc_short: abc bmc3
cover_short: smtbmc yices
bmc_full: abc bmc3

[script]
short: read_slang wk_pkg.sv wk_fetch_if.sv wk_dma_rd_if.sv wk_tbl_if.sv wk_qctl_if.sv wk_cpl_if.sv wk_load_if.sv wk_dec_if.sv wk_wb_if.sv wk_enc_if.sv wk_sched_pick.sv wk_sched_wdog.sv wk_sched_fetch_stub.sv wk_sched_enc.sv wk_sched_wb.sv wk_sched_select.sv wk_sched.sv wk_sched_own_track.sv wk_sched_formal.sv --top wk_sched_formal
~short: read_slang wk_pkg.sv wk_fetch_if.sv wk_dma_rd_if.sv wk_tbl_if.sv wk_qctl_if.sv wk_cpl_if.sv wk_load_if.sv wk_dec_if.sv wk_wb_if.sv wk_enc_if.sv wk_sched_pick.sv wk_sched_wdog.sv wk_sched_fetch.sv wk_sched_enc.sv wk_sched_wb.sv wk_sched_select.sv wk_sched.sv wk_sched_own_track.sv wk_sched_formal.sv --top wk_sched_formal
prep -top wk_sched_formal
short: setundef -undriven -anyseq
memory_map
opt -fast

[files]
wk_pkg.sv ${FORMAL_SCHED_PKG}
../../../rtl/if/wk_fetch_if.sv
../../../rtl/if/wk_dma_rd_if.sv
../../../rtl/if/wk_tbl_if.sv
../../../rtl/if/wk_qctl_if.sv
../../../rtl/if/wk_cpl_if.sv
../../../rtl/if/wk_load_if.sv
../../../rtl/if/wk_dec_if.sv
../../../rtl/if/wk_wb_if.sv
../../../rtl/if/wk_enc_if.sv
../../../rtl/sched/wk_sched_pick.sv
../../../rtl/sched/wk_sched_wdog.sv
../../../rtl/sched/wk_sched_fetch.sv
../../../rtl/sched/wk_sched_enc.sv
../../../rtl/sched/wk_sched_wb.sv
../../../rtl/sched/wk_sched_select.sv
../../../rtl/sched/wk_sched.sv
../wk_sched_own_track.sv
wk_sched_fetch_stub.sv
wk_sched_formal.sv
