rtl/pkg/wk_pkg.sv
rtl/if/wk_tbl_if.sv
rtl/if/wk_mem_ctl_if.sv
rtl/if/wk_siso_mem_if.sv
rtl/if/wk_route_if.sv
rtl/common/wk_fifo.sv
rtl/il/wk_il_setup.sv
rtl/il/wk_il_walk.sv
rtl/il/wk_il_agen.sv
dv/mutants/equiv/M44/wk_il_table_stub.sv
dv/mutants/equiv/M44/wk_il_agen_miter.sv
