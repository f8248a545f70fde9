rtl/pkg/wk_pkg.sv
rtl/siso/wk_siso_pkg.sv
dv/mutants/equiv/M09/wk_ram_1p_stub.sv
rtl/siso/wk_siso_bound.sv
dv/mutants/equiv/M09/wk_siso_bound_miter.sv
