rtl/pkg/wk_pkg.sv
rtl/siso/wk_siso_pkg.sv
rtl/if/wk_siso_ctl_if.sv
rtl/if/wk_siso_mem_if.sv
rtl/common/wk_ram_1p.sv
rtl/siso/wk_siso_acs4.sv
rtl/siso/wk_siso_tail.sv
rtl/siso/wk_siso_bound.sv
rtl/siso/wk_siso_array.sv
dv/mutants/equiv/M09/array/wk_siso_stub.sv
dv/mutants/equiv/M09/wk_siso_ctl_order.sv
dv/mutants/equiv/M09/array/wk_siso_array_prop.sv
