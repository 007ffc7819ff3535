# Macro pin edges between the via tracks
# The RAM macros have their signal pins as 24 nm stubs on M4 at one edge, with
# their own M4 power stripes 48 nm inside it. The macro placer puts a macro at
# any x, and where an M3 or M5 track crosses a stub the router lands its via
# there, whose M4 enclosure reaches to within spacing of the stripes. Each
# macro is moved by less than one period of the two track grids, so that the
# nearest tracks lie just outside its pin edge and the next ones in the gap
# before the stripes, where no via fits.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]

# Wanted distance, in um, from the pin edge inwards to the first track inside
set window_above {0.028 0.044}
set window_below {0.020 0.032}

proc track_grid {block layer} {
  set grid [$block findTrackGrid $layer]
  if {$grid == "NULL" || [$grid getNumGridPatternsX] != 1} {
    return {}
  }
  lassign [$grid getGridPatternX 0] origin count step
  return [list $origin $step]
}

proc inward_offset {edge right grid} {
  lassign $grid origin step
  if {$right} {
    return [expr {($edge - $origin) % $step}]
  }
  return [expr {($origin - $edge) % $step}]
}

proc gcd {a b} {
  while {$b} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}

proc overlaps_macro {block inst x0 x1 y0 y1} {
  foreach other [$block getInsts] {
    if {$other == $inst || ![[$other getMaster] isBlock]} continue
    set box [$other getBBox]
    if {$x0 < [$box xMax] && $x1 > [$box xMin] && $y0 < [$box yMax] && $y1 > [$box yMin]} {
      return 1
    }
  }
  return 0
}

lassign [lmap value [concat $window_above $window_below] { expr {round($value * $dbu)} }] \
  above_low above_high below_low below_high
lassign [ord::get_core_area] core_x0 core_y0 core_x1 core_y1
set core_x0 [expr {round($core_x0 * $dbu)}]
set core_x1 [expr {round($core_x1 * $dbu)}]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} continue

  # Signal pins on one horizontal layer along one vertical edge
  set layers {}
  set sides {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} continue
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer == "NULL"} continue
        lappend layers [$layer getName]
        if {[$box xMin] == 0} {
          lappend sides left
        } elseif {[$box xMax] == [$master getWidth]} {
          lappend sides right
        } else {
          lappend sides inside
        }
      }
    }
  }
  set layers [lsort -unique $layers]
  set sides [lsort -unique $sides]
  if {[llength $layers] != 1 || [llength $sides] != 1 || $sides == "inside"} {
    puts "macro pin tracks: [$inst getName] left as placed, its pins are not on one edge"
    continue
  }
  set pin_layer [$tech findLayer [lindex $layers 0]]
  set level [$pin_layer getRoutingLevel]
  set layer_above [$tech findRoutingLayer [expr {$level + 1}]]
  set layer_below [$tech findRoutingLayer [expr {$level - 1}]]
  set grid_above [track_grid $block $layer_above]
  set grid_below [track_grid $block $layer_below]
  if {[$pin_layer getDirection] != "HORIZONTAL" || $grid_above == {} || $grid_below == {}} {
    puts "macro pin tracks: [$inst getName] left as placed, no vertical tracks beside its pins"
    continue
  }

  # Pins end up on the right when the macro is mirrored about the y axis
  set right [expr {($sides == "right") ^ ([$inst getOrient] in {MY R180})}]
  set box [$inst getBBox]
  set edge [expr {$right ? [$box xMax] : [$box xMin]}]

  # Every phase of both grids is reached within one common period
  set step_above [lindex $grid_above 1]
  set step_below [lindex $grid_below 1]
  set period [expr {$step_above * $step_below / [gcd $step_above $step_below]}]
  set best {}
  for {set dx [expr {-$period / 2}]} {$dx <= $period / 2} {incr dx} {
    set x0 [expr {[$box xMin] + $dx}]
    set x1 [expr {[$box xMax] + $dx}]
    if {$x0 < $core_x0 || $x1 > $core_x1} continue
    if {[overlaps_macro $block $inst $x0 $x1 [$box yMin] [$box yMax]]} continue
    set above [inward_offset [expr {$edge + $dx}] $right $grid_above]
    set below [inward_offset [expr {$edge + $dx}] $right $grid_below]
    set margin [expr {min($above - $above_low, $above_high - $above,
                          $below - $below_low, $below_high - $below)}]
    set score [list [expr {min($margin, 0)}] [expr {-abs($dx)}]]
    if {$best == {} || [lindex $score 0] > [lindex $best 0]
        || ([lindex $score 0] == [lindex $best 0] && [lindex $score 1] > [lindex $best 1])} {
      set best [concat $score $dx $above $below]
    }
  }
  if {$best == {}} {
    puts "macro pin tracks: [$inst getName] left as placed, no room to move"
    continue
  }
  lassign $best shortfall - dx above below

  # Move the macro and its halo
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] x y
  $inst setLocation [expr {$x + $dx}] $y
  $inst setPlacementStatus $status
  foreach blockage [$block getBlockages] {
    if {[$blockage getInstance] != $inst} continue
    set halo [$blockage getBBox]
    set moved [odb::dbBlockage_create $block [expr {[$halo xMin] + $dx}] [$halo yMin] \
      [expr {[$halo xMax] + $dx}] [$halo yMax] $inst]
    if {[$blockage isSoft]} {
      $moved setSoft
    }
    $moved setMaxDensity [$blockage getMaxDensity]
    odb::dbBlockage_destroy $blockage
  }
  puts [format "macro pin tracks: %s moved %d nm, first %s track %d nm and %s track %d nm inside its %s edge%s" \
    [$inst getName] [expr {$dx * 1000 / $dbu}] [$layer_above getName] [expr {$above * 1000 / $dbu}] \
    [$layer_below getName] [expr {$below * 1000 / $dbu}] [expr {$right ? "right" : "left"}] \
    [expr {$shortfall < 0 ? ", outside the wanted window" : ""}]]
}
