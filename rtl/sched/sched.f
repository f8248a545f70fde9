rtl/sched/wk_sched_fetch.sv
rtl/sched/wk_sched.sv
