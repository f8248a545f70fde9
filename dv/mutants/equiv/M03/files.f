rtl/pkg/wk_pkg.sv
rtl/if/wk_axil_if.sv
rtl/if/wk_fetch_if.sv
rtl/if/wk_cpl_if.sv
rtl/if/wk_qctl_if.sv
rtl/if/wk_tbl_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/common/wk_fifo.sv
rtl/regs/wk_axil_slave.sv
rtl/regs/wk_regs_global.sv
rtl/regs/wk_irq_coal.sv
rtl/regs/wk_queue_state.sv
rtl/regs/wk_queue_arb.sv
rtl/regs/wk_cpl_slots.sv
rtl/regs/wk_cpl_writer.sv
rtl/regs/wk_regs_queues.sv
dv/mutants/equiv/M03/wk_regs_queues_miter.sv
