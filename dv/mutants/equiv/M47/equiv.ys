# Descriptor fetch against the same with row M47 applied, by induction over matched state
read_slang -F gold.f --top wk_sched_fetch_ports
hierarchy -top wk_sched_fetch_ports
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_sched_fetch_ports gold
design -stash gold

read_slang -F gate.f --top wk_sched_fetch_ports
hierarchy -top wk_sched_fetch_ports
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_sched_fetch_ports gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 4
equiv_status -assert
