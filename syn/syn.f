-f rtl/wk_fec_logic.f
-f syn/ram/ram.f
