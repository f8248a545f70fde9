[tasks]
n8
n2
reach

[options]
n8: mode prove
n8: depth 2
n2: mode prove
n2: depth 2
reach: mode cover
reach: depth 24
reach: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
n8: read_slang -F files.f -F mutant.f --top wk_il_agen_miter -G NumSiso=8
reach: read_slang -F files.f -F mutant.f --top wk_il_agen_miter -G NumSiso=8
n2: read_slang -F files.f -F mutant.f --top wk_il_agen_miter -G NumSiso=2
prep -top wk_il_agen_miter

[files]
files.f
mutant.f
