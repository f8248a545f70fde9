rtl/pkg/wk_pkg.sv
rtl/common/wk_ram_1r1w.sv
rtl/siso/wk_siso_pkg.sv
rtl/siso/wk_siso_acs4.sv
rtl/siso/wk_siso_branch.sv
rtl/siso/wk_siso_llr.sv
rtl/siso/wk_siso.sv
