# Global register page against the same with row M51 applied, matched by name
read_slang -F gold.f --top wk_regs_global_ports
hierarchy -top wk_regs_global_ports
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_regs_global_ports gold
design -stash gold

read_slang -F gate.f --top wk_regs_global_ports
hierarchy -top wk_regs_global_ports
proc
flatten
memory -nomap
memory_map
opt_clean
rename wk_regs_global_ports gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 2
equiv_status -assert
