# The induction of smtbmc did not finish within ten minutes here (yices at depth 2, bitwuzla
# at depth 1), so the proof runs on pdr, which is unbounded as well
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -F files.f -F mutant.f --top wk_sb_write_miter
prep -top wk_sb_write_miter

[files]
files.f
mutant.f
