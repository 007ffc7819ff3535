# The top's wiring between its units: synthesis at the lowest effort with the
# units of SYNTH_KEEP_MODULES kept exactly as written, so that the top holds
# only the nets between them and the cells of its own. Inputs as synth.tcl's.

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

set_keep_hierarchy -ports $::env(SYNTH_KEEP_MODULES)
read_rtl -top $::env(SYNTH_TOP) -ignore_assertions {*}[file_list $::env(SYNTH_FILE_LIST)]
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)
synthesize -effort 0

write_netlist $out/$::env(SYNTH_TOP).v
