rtl/iter/wk_iter_pkg.sv
rtl/iter/wk_iter_crc_weights.sv
rtl/iter/wk_iter_crc_lanes.sv
rtl/iter/wk_iter_store.sv
rtl/iter/wk_iter_drain.sv
rtl/iter/wk_iter_ctrl.sv
