# SISO datapath against the same with row M63 applied, matched by name
read_slang -F gold.f --top wk_siso
hierarchy -top wk_siso
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_siso gold
design -stash gold

read_slang -F gate.f --top wk_siso
hierarchy -top wk_siso
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_siso gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 2
equiv_status -assert
