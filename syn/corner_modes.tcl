# One timing mode for each corner
# The port clock takes the arrival of our clock tree as its latency, and a
# clock has one latency per mode. With both corners in one mode it spans the
# fast tree and the slow one, so a port's hold at BC was judged against the WC
# tree and its setup at WC against the BC tree, some 80 ps wrong each way. Each
# corner therefore gets its own mode and its own copy of every SDC that a step
# reads. The platform's own hook still runs first.
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

if { [env_var_exists_and_non_empty CORNERS] } {
  foreach corner $::env(CORNERS) {
    set corner_libs $::env([string toupper $corner]_LIB_FILES)
    foreach lib_file $corner_libs {
      read_liberty $lib_file
    }
    set_mode $corner
    define_scene $corner -mode $corner -liberty $corner_libs
  }

  # The flow then reads each library into its corner again, and would define
  # the corners anew in one mode, which is too late once libraries are read
  rename define_corners {}
  proc define_corners { args } { }

  rename read_sdc read_sdc_in_mode
  proc read_sdc { args } {
    foreach mode [get_modes] {
      set_mode [get_full_name $mode]
      read_sdc_in_mode {*}$args
    }
  }
}
