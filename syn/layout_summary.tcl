# Routing state, cell area, and worst setup and hold slack at each corner in
# ps, for the layout table
set layout_report [open $::env(REPORTS_DIR)/6_layout_summary.rpt w]
puts $layout_report "routed [design_is_routed]"
puts $layout_report [format "area %.1f" [expr {[rsz::design_area] * 1e12}]]
lassign [ord::get_die_area] die_x0 die_y0 die_x1 die_y1
puts $layout_report [format "die %.1f %.1f" [expr {$die_x1 - $die_x0}] [expr {$die_y1 - $die_y0}]]
foreach corner [sta::scenes] {
  set setup [expr {[sta::worst_slack_scene $corner max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $corner min] * 1e12}]
  puts $layout_report [format "corner %s setup %.3f hold %.3f" [$corner name] $setup $hold]
}
close $layout_report
