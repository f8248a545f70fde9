# SISO datapath and relabelling constants against the same with row M43 applied
read_slang -F gold.f --top wk_siso_order
hierarchy -top wk_siso_order
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_siso_order gold
design -stash gold

read_slang -F gate.f --top wk_siso_order
hierarchy -top wk_siso_order
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_siso_order gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 2
equiv_status -assert
