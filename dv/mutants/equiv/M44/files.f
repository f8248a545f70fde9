rtl/pkg/wk_pkg.sv
rtl/il/wk_il_setup.sv
dv/mutants/equiv/M44/wk_il_setup_starts.sv
