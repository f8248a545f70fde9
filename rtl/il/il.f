rtl/il/wk_il_default_pkg.sv
rtl/il/wk_il_table.sv
rtl/il/wk_il_setup.sv
rtl/il/wk_il_walk.sv
rtl/il/wk_il_agen.sv
