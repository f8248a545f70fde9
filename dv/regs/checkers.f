dv/regs/wk_regs_queues_checker.sv
dv/regs/wk_regs_queues_bind.sv
