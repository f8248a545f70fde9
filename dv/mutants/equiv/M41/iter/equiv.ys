# Iteration control with its decoder start payload passed on (gold), and replaced by other_job
# and other_buf_sel in every cycle in which start_valid is low (gate), at eight and two decoders.
# Only registers and ports keep their names, so equiv_make matches every register bit and every
# port bit. The wires between them are logic that may differ by design, the payload and what is
# computed from it, and the proof decides whether any of it reaches a register or an output.

read_slang -F gold.f --top wk_iter_ctrl_ports -G NumSiso=8 -G Swapped=0
hierarchy -top wk_iter_ctrl_ports
proc
flatten
opt_clean
check -assert
select -assert-none t:$mem* t:$mem_v2 t:$*latch*
select -set state t:$dff %x:+$dff[Q] t:$dff %d
select -assert-none t:$*ff* t:$dff %d
rename -hide w:* @state %d x:* %d
opt_clean
rename wk_iter_ctrl_ports gold8
design -stash gold8

read_slang -F gold.f --top wk_iter_ctrl_ports -G NumSiso=8 -G Swapped=1
hierarchy -top wk_iter_ctrl_ports
proc
flatten
opt_clean
check -assert
select -assert-none t:$mem* t:$mem_v2 t:$*latch*
select -set state t:$dff %x:+$dff[Q] t:$dff %d
select -assert-none t:$*ff* t:$dff %d
rename -hide w:* @state %d x:* %d
opt_clean
rename wk_iter_ctrl_ports gate8
design -stash gate8

read_slang -F gold.f --top wk_iter_ctrl_ports -G NumSiso=2 -G Swapped=0
hierarchy -top wk_iter_ctrl_ports
proc
flatten
opt_clean
check -assert
select -assert-none t:$mem* t:$mem_v2 t:$*latch*
select -set state t:$dff %x:+$dff[Q] t:$dff %d
select -assert-none t:$*ff* t:$dff %d
rename -hide w:* @state %d x:* %d
opt_clean
rename wk_iter_ctrl_ports gold2
design -stash gold2

read_slang -F gold.f --top wk_iter_ctrl_ports -G NumSiso=2 -G Swapped=1
hierarchy -top wk_iter_ctrl_ports
proc
flatten
opt_clean
check -assert
select -assert-none t:$mem* t:$mem_v2 t:$*latch*
select -set state t:$dff %x:+$dff[Q] t:$dff %d
select -assert-none t:$*ff* t:$dff %d
rename -hide w:* @state %d x:* %d
opt_clean
rename wk_iter_ctrl_ports gate2
design -stash gate2

design -copy-from gold8 -as gold8 gold8
design -copy-from gate8 -as gate8 gate8
design -copy-from gold2 -as gold2 gold2
design -copy-from gate2 -as gate2 gate2
equiv_make gold8 gate8 equiv8
equiv_make gold2 gate2 equiv2

# Both sizes in one module, whose inputs are the free ports of the two
read_verilog -sv <<EOT
module equiv;
  equiv8 sizes8 ();
  equiv2 sizes2 ();
endmodule
EOT
hierarchy -top equiv
flatten

# Merge cells of the two sides that have the same type and the same inputs, before the solver
# sees them. Such a merge changes no function, and it folds the write logic of the output
# store's 8,192 flops into one copy, which otherwise takes most of the run. The $equiv cells
# are left out, so every matched bit keeps its own cell and is proved below.
opt_merge t:$equiv %n

equiv_simple
equiv_induct
equiv_status -assert
