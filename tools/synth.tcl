# gatesyn script: synthesis of one top at the slow corner of ASAP7
# Usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST SDC [NAME=VALUE ..]
# Writes OUT_DIR/TOP.v, the stages for eqcheck and the reports.

if {[llength $argv] < 4} {
  error "usage: gatesyn tools/synth.tcl TOP OUT_DIR FILE_LIST SDC \[NAME=VALUE ..\]"
}
lassign $argv top out_dir file_list sdc_file
set parameters [lrange $argv 4 end]

set threads 3
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set_thread_count $threads

set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM

# Standard cells, RVT at SS; the first library sets the units (ps)
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}

# Memory macros last, one library each
set macro_libs [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]]
if {[llength $macro_libs] == 0} {
  error "no memory macro libraries in $lib_dir"
}
foreach lib $macro_libs {
  read_liberty $lib
}

# The platform's own dont-use list
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# File lists: one word a line, -f for a nested list, // comments
proc expand_file_list {path} {
  if {![file readable $path]} {
    error "file list $path cannot be read"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set files {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set words [regexp -all -inline {\S+} $line]
    if {[llength $words] == 0} {
      continue
    }
    if {[lindex $words 0] eq "-f"} {
      lappend files {*}[expand_file_list [lindex $words 1]]
    } else {
      foreach word $words {
        if {![file readable $word]} {
          error "source $word of $path cannot be read"
        }
        lappend files $word
      }
    }
  }
  return $files
}

set sources [expand_file_list $file_list]
set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

set_reset_inputs rst_n

# Registers keep their polarity so that the equivalence check pairs them
set_design_rules -same_polarity

# The constraints drop reset paths until placement
set pre_placement 1
read_sdc $sdc_file

file mkdir $out_dir
# SYNTH_GOAL=speed builds past the clock, to measure how much room a path has
set goal balanced
if {[info exists ::env(SYNTH_GOAL)]} {
  set goal $::env(SYNTH_GOAL)
}
synthesize -goal $goal -stages $out_dir/stages

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_delay max -group_path_count 10 -format full > $out_dir/paths.txt
report_checks -path_delay max -group_path_count 200 -format end > $out_dir/ends.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
write_netlist $out_dir/$top.v
