[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -F files.f -F mutant.f --top wk_sched_fetch_miter
prep -top wk_sched_fetch_miter

[files]
files.f
mutant.f
