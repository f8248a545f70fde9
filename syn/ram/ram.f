syn/ram/wk_syn_macro_pkg.sv
syn/ram/wk_syn_ram_tile.sv
syn/ram/wk_syn_regfile_tile.sv
syn/ram/wk_ram_1p.sv
syn/ram/wk_ram_1r1w.sv
