[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 60

[engines]
smtbmc yices

[script]
read_slang -F files.f -F mutant.f --top wk_iter_order_prop
prep -top wk_iter_order_prop

[files]
files.f
mutant.f
