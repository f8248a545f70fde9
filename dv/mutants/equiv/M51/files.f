rtl/pkg/wk_pkg.sv
rtl/if/wk_tbl_if.sv
rtl/regs/wk_regs_global.sv
dv/mutants/equiv/M51/wk_regs_global_ports.sv
