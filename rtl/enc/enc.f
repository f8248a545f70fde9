rtl/enc/wk_enc_pkg.sv
rtl/enc/wk_enc_rows.sv
rtl/enc/wk_enc_store.sv
rtl/enc/wk_enc_load.sv
rtl/enc/wk_enc_perm.sv
rtl/enc/wk_enc_match.sv
rtl/enc/wk_encoder.sv
