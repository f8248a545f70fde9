[tasks]
n8
n2
reach

[options]
n8: mode prove
n8: depth 3
n2: mode prove
n2: depth 3
reach: mode cover
reach: depth 45

[engines]
smtbmc yices

[script]
n8: read_slang -F files.f -F mutant.f --top wk_siso_array_prop -G NumSiso=8
reach: read_slang -F files.f -F mutant.f --top wk_siso_array_prop -G NumSiso=8
n2: read_slang -F files.f -F mutant.f --top wk_siso_array_prop -G NumSiso=2
prep -top wk_siso_array_prop

[files]
files.f
mutant.f
