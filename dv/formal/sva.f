rtl/pkg/wk_pkg.sv
rtl/if/wk_cpl_if.sv
rtl/if/wk_fetch_if.sv
rtl/common/wk_fifo.sv
rtl/regs/wk_cpl_slots.sv
rtl/regs/wk_queue_arb.sv
dv/formal/wk_fifo_track.sv
dv/formal/wk_cpl_slots_track.sv
dv/formal/wk_queue_arb_track.sv
dv/formal/wk_fifo_sva.sv
dv/formal/wk_cpl_slots_sva.sv
dv/formal/wk_queue_arb_sva.sv
dv/formal/wk_formal_sva_binds.sv
dv/formal/tb_formal_sva.sv
