[tasks]
n8
n2
reach

[options]
n8: mode prove
n8: depth 4
n2: mode prove
n2: depth 4
reach: mode cover
reach: depth 60

[engines]
smtbmc yices

[script]
n8: read_slang -F files.f -F mutant.f --top wk_iter_order_prop -G NumSiso=8
reach: read_slang -F files.f -F mutant.f --top wk_iter_order_prop -G NumSiso=8
n2: read_slang -F files.f -F mutant.f --top wk_iter_order_prop -G NumSiso=2
prep -top wk_iter_order_prop

[files]
files.f
mutant.f
