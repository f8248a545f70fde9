[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -F files.f -F mutant.f --top wk_rr_soft_miter
prep -top wk_rr_soft_miter
# The byte queue becomes flops, so the solver compares it byte by byte
memory_map
opt -fast

[files]
files.f
mutant.f
