rtl/mem/wk_xbar.sv
rtl/mem/wk_llr_mem.sv
