# wk_cpl_slots with four queues. The proofs are unbounded (k-induction).
# prove_ring_s4 takes indices from descriptor rings of 2 to 4096 entries.
[tasks]
prove_s4 prove
prove_s2 prove
prove_ring_s4 prove
cover_s4 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove_s4: smtbmc yices
prove_s2: smtbmc yices
prove_ring_s4: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_s4: read_slang -G SlotsPerQueue=4 -G FreeIndex=1 wk_pkg.sv wk_cpl_if.sv wk_cpl_slots.sv wk_cpl_slots_track.sv wk_cpl_slots_formal.sv --top wk_cpl_slots_formal
prove_s2: read_slang -G SlotsPerQueue=2 -G FreeIndex=1 wk_pkg.sv wk_cpl_if.sv wk_cpl_slots.sv wk_cpl_slots_track.sv wk_cpl_slots_formal.sv --top wk_cpl_slots_formal
prove_ring_s4: read_slang -G SlotsPerQueue=4 -G FreeIndex=0 wk_pkg.sv wk_cpl_if.sv wk_cpl_slots.sv wk_cpl_slots_track.sv wk_cpl_slots_formal.sv --top wk_cpl_slots_formal
cover_s4: read_slang -G SlotsPerQueue=4 -G FreeIndex=1 wk_pkg.sv wk_cpl_if.sv wk_cpl_slots.sv wk_cpl_slots_track.sv wk_cpl_slots_formal.sv --top wk_cpl_slots_formal
prep -top wk_cpl_slots_formal

[files]
../../../rtl/pkg/wk_pkg.sv
../../../rtl/if/wk_cpl_if.sv
../../../rtl/regs/wk_cpl_slots.sv
../wk_cpl_slots_track.sv
wk_cpl_slots_formal.sv
