[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -F files.f -F mutant.f --top wk_siso_alpha_prop
prep -top wk_siso_alpha_prop

[files]
files.f
mutant.f
