[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -F files.f -F mutant.f --top wk_dma_miter
prep -top wk_dma_miter
# RAMs and FIFOs become flops, so the solver compares them word by word, and opt folds
# the miter's constant-address reads of them
memory_map
opt -fast

[files]
files.f
mutant.f
