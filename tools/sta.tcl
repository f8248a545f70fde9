# laypnr script: timing of a synthesized netlist at one corner, before placement
# Usage: laypnr -exit tools/sta.tcl, with STA_TOP, STA_NETLIST, STA_SDC,
# STA_CORNER (WC or BC) and STA_OUT set in the environment.

foreach name {STA_TOP STA_NETLIST STA_SDC STA_CORNER STA_OUT} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
}
set corner $::env(STA_CORNER)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

switch -- $corner {
  WC {
    set tag SS
  }
  BC {
    set tag FF
  }
  default {
    error "unknown corner $corner"
  }
}

# Standard cells first: they set the units (ps)
foreach lib [list \
    asap7sc7p5t_AO_RVT_${tag}_nldm_211120.lib.gz \
    asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_${tag}_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_${tag}_nldm_211120.lib.gz] {
  read_liberty $lib_dir/$lib
}
foreach lib [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $lib
}

read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)

# The constraints drop reset paths until placement
set ::pre_placement 1
read_sdc $::env(STA_SDC)

set out $::env(STA_OUT)
set summary [open $out/sta_$corner.txt w]
puts $summary "corner $corner"
puts $summary "setup_wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "hold_wns [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $summary "hold_tns [sta::format_time [sta::total_negative_slack_cmd min] 1]"
close $summary

report_checks -path_delay max -group_path_count 10 -fields {fanout slew} \
  > $out/paths_setup_$corner.txt
report_checks -path_delay min -group_path_count 10 -fields {fanout slew} \
  > $out/paths_hold_$corner.txt
report_checks -path_delay max -group_path_count 200 -format end \
  > $out/ends_setup_$corner.txt

# Ten worst setup paths into the registers of each top-level instance
set units {}
foreach cell [get_cells *] {
  if {[regexp {^(u_[^.]+)\.} [get_full_name $cell] -> unit]} {
    dict set units $unit 1
  }
}
set unit_file [open $out/units_$corner.txt w]
foreach unit [lsort [dict keys $units]] {
  set ends [get_pins -quiet $unit.*/D]
  if {[llength $ends] == 0} {
    continue
  }
  puts $unit_file "== $unit"
  close $unit_file
  report_checks -path_delay max -to $ends -group_path_count 10 -format end >> $out/units_$corner.txt
  set unit_file [open $out/units_$corner.txt a]
}
close $unit_file
