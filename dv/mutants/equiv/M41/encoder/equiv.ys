# Encoder against the same encoder whose start payload is free while start_valid is low

# The constant tables stay muxes. As ROMs their address register would be merged into the read
# port and come back as a data register without a name, which equiv_make can't match.
read_slang -F gold.f --top wk_encoder_ports -G Swap=0
hierarchy -top wk_encoder_ports
proc
flatten
memory -nomap -norom
memory_map
opt_clean
# Each RAM stub's answer becomes a top input, which gold and gate share by name
expose -input w:*.answer
select -assert-count 12 i:*.answer
rename wk_encoder_ports gold
design -stash gold

read_slang -F gold.f --top wk_encoder_ports -G Swap=1
hierarchy -top wk_encoder_ports
proc
flatten
memory -nomap -norom
memory_map
opt_clean
expose -input w:*.answer
select -assert-count 12 i:*.answer
rename wk_encoder_ports gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist blacklist gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_induct -seq 2
equiv_status -assert
