rtl/siso/wk_siso_pkg.sv
rtl/siso/wk_siso_acs4.sv
rtl/siso/wk_siso_branch.sv
rtl/siso/wk_siso_llr.sv
rtl/siso/wk_siso.sv
rtl/siso/wk_siso_tail.sv
rtl/siso/wk_siso_bound.sv
rtl/siso/wk_siso_array.sv
