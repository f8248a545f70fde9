rtl/regs/wk_axil_slave.sv
rtl/regs/wk_regs_global.sv
rtl/regs/wk_irq_coal.sv
rtl/regs/wk_queue_state.sv
rtl/regs/wk_queue_arb.sv
rtl/regs/wk_cpl_slots.sv
rtl/regs/wk_cpl_writer.sv
rtl/regs/wk_regs_queues.sv
