# laypnr hook: fails unless every net of the routed layout is wired without
# opens. Run through the flow's "run" target.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set faults [check_wiring]
puts "wiring faults: $faults"
if {$faults != 0} {
  error "the routed layout has $faults wiring faults"
}
