[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 16
reach: vcd_sim on

[engines]
smtbmc bitwuzla

# The context results are a small memory, mapped to flops so that the miter's equalities on
# them are plain register equalities
[script]
read_slang -F files.f -F mutant.f --top wk_sched_miter
prep -top wk_sched_miter
memory_map
opt -fast

[files]
files.f
mutant.f
