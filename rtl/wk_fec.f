-f rtl/wk_fec_logic.f
rtl/common/wk_ram_1p.sv
rtl/common/wk_ram_1r1w.sv
