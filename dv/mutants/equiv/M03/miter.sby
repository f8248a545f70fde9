[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -F files.f -F mutant.f --top wk_regs_queues_miter
prep -top wk_regs_queues_miter

[files]
files.f
mutant.f
