# Synthesis and timing of one top at the slow corner
# Inputs come from the environment: SYNTH_TOP, SYNTH_FILE_LIST, SYNTH_SDC,
# SYNTH_OUT, SYNTH_LIBS (standard cells first, macros last), SYNTH_DONT_USE
# and SYNTH_THREADS; SYNTH_DEFINES and SYNTH_PARAMETERS (NAME=VALUE of the
# top) are optional.

proc file_list {path} {
  set files {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [lindex [split $line "#"] 0]]
    if {[string match "//*" $line] || $line eq ""} {
      continue
    }
    lappend files $line
  }
  close $channel
  return $files
}

set out $::env(SYNTH_OUT)
file mkdir $out

foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

set defines {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend defines -define $define
  }
}
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $::env(SYNTH_TOP) -ignore_assertions {*}$defines {*}$parameters {*}[file_list $::env(SYNTH_FILE_LIST)]
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)

# The stages guide the equivalence checker
synthesize -stages $out/stages

write_netlist $out/$::env(SYNTH_TOP).v

# The layout estimate behind the closing FLOW-040 note is the synthesis
# figure. report_results and report_checks time the same netlist with ideal
# clocks and wires by fan-out alone, before any repair.
report_estimate -path_count 4 > $out/estimate.txt
report_results > $out/results.txt
report_worst_slack -digits 1 > $out/worst_slack.txt
report_cell_usage -flat > $out/cells.txt
report_checks -path_count 20 > $out/paths.txt
report_memories > $out/memories.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out/failing_endpoints.txt
