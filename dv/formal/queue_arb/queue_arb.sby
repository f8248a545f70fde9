# wk_queue_arb with weights of 0 to 3. The proof is unbounded (PDR).
[tasks]
prove_w3 prove
cover_w3 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove_w3: read_slang -G MaxWeight=3 wk_pkg.sv wk_fetch_if.sv wk_queue_arb.sv wk_queue_arb_track.sv wk_queue_arb_formal.sv --top wk_queue_arb_formal
cover_w3: read_slang -G MaxWeight=3 wk_pkg.sv wk_fetch_if.sv wk_queue_arb.sv wk_queue_arb_track.sv wk_queue_arb_formal.sv --top wk_queue_arb_formal
prep -top wk_queue_arb_formal

[files]
../../../rtl/pkg/wk_pkg.sv
../../../rtl/if/wk_fetch_if.sv
../../../rtl/regs/wk_queue_arb.sv
../wk_queue_arb_track.sv
wk_queue_arb_formal.sv
