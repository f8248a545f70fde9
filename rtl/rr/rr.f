rtl/rr/wk_rr_walk.sv
rtl/rr/wk_rr_store.sv
rtl/rr/wk_rr_bytes.sv
rtl/rr/wk_rr_pack.sv
rtl/rr/wk_rr_soft.sv
rtl/rr/wk_rr_combine.sv
rtl/rr/wk_rate_recovery.sv
