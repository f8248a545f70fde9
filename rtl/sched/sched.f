rtl/sched/wk_sched_pick.sv
rtl/sched/wk_sched_wdog.sv
rtl/sched/wk_sched_fetch.sv
rtl/sched/wk_sched_enc.sv
rtl/sched/wk_sched_wb.sv
rtl/sched/wk_sched_select.sv
rtl/sched/wk_sched.sv
