# Macro fence inside the core
# The macro placer pushes macros to the edge of its region, and attempt 2 left
# most of its router violations on M4 where register-file macros stood against
# the die's lower edge among the port pins. The fence keeps every macro
# MACRO_EDGE_CLEARANCE um inside the core, so that the pins, their buffers and
# the macros' own M4 pins do not meet.
lassign [ord::get_core_area] core_x0 core_y0 core_x1 core_y1
set clearance $::env(MACRO_EDGE_CLEARANCE)
set ::env(RTLMP_FENCE_LX) [expr {$core_x0 + $clearance}]
set ::env(RTLMP_FENCE_LY) [expr {$core_y0 + $clearance}]
set ::env(RTLMP_FENCE_UX) [expr {$core_x1 - $clearance}]
set ::env(RTLMP_FENCE_UY) [expr {$core_y1 - $clearance}]
puts [format "macro fence %.1f %.1f %.1f %.1f" $::env(RTLMP_FENCE_LX) $::env(RTLMP_FENCE_LY) \
  $::env(RTLMP_FENCE_UX) $::env(RTLMP_FENCE_UY)]
