# Slack of the routed layout at each corner, from its extracted parasitics.
# Run through the flow's "run" target so that its variables are set.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

# Every input has its delays and every output ends a checked path
if {![check_setup -verbose -no_input_delay -unconstrained_endpoints]} {
  error "ports without delays or endpoints without a check"
}

set summary [open $::env(REPORTS_DIR)/corner_slack.txt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $delay]
    puts $summary "${check}_wns_$corner [sta::format_time $slack 1]"
  }
  report_checks -corner $corner -path_delay max -group_path_count 10 \
    > $::env(REPORTS_DIR)/paths_setup_$corner.txt
  report_checks -corner $corner -path_delay min -group_path_count 10 \
    > $::env(REPORTS_DIR)/paths_hold_$corner.txt
}
close $summary
