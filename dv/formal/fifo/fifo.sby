# wk_fifo at Depth 2 and 4: unbounded proofs with PDR, reachability by BMC to depth 16
[tasks]
prove_d2 prove depth2
prove_d4 prove depth4
cover_d2 cover depth2
cover_d4 cover depth4

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang -G Depth=2 wk_fifo.sv wk_fifo_track.sv wk_fifo_formal.sv --top wk_fifo_formal
depth4: read_slang -G Depth=4 wk_fifo.sv wk_fifo_track.sv wk_fifo_formal.sv --top wk_fifo_formal
prep -top wk_fifo_formal

[files]
../../../rtl/common/wk_fifo.sv
../wk_fifo_track.sv
wk_fifo_formal.sv
