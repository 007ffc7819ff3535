# Via keep-out along macro pin edges
# The router reaches the RAM pins on M4 and changes layer right beside them,
# on the first M3 or M5 track at the pin edge. There the vias of neighbouring
# pins meet, and their M4 enclosures come within spacing of the macro's M4
# stripes. We block M3 and M5 in a strip from just inside each pin edge to a
# little outside it, so the vias move out along each pin's own M4 track. The
# final report step deletes the obstructions before the layout is written.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]

# Strip in um: into the macro up to its M4 obstruction, and out from the edge
set depth_inside 0.1
set width_outside 0.3

proc subtract_interval {intervals low high} {
  set result {}
  foreach interval $intervals {
    lassign $interval x0 x1
    if {$high <= $x0 || $low >= $x1} {
      lappend result $interval
      continue
    }
    if {$low > $x0} {
      lappend result [list $x0 $low]
    }
    if {$high < $x1} {
      lappend result [list $high $x1]
    }
  }
  return $result
}

# Supply wires per layer, which the strips leave alone
set supply_boxes [dict create]
foreach net [$block getNets] {
  if {![$net isSpecial]} continue
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia]} continue
      dict lappend supply_boxes [[$box getTechLayer] getName] \
        [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
}

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue

  # Signal pins on one layer along one vertical edge
  set box [$inst getBBox]
  set layers {}
  set sides {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} continue
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach pin_box [$mpin getGeometry] {
        set layer [$pin_box getTechLayer]
        if {$layer == "NULL"} continue
        lappend layers [$layer getName]
      }
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      lappend sides left
    } elseif {[$pin xMax] == [$box xMax]} {
      lappend sides right
    } else {
      lappend sides inside
    }
  }
  set layers [lsort -unique $layers]
  set sides [lsort -unique $sides]
  if {[llength $layers] != 1 || [llength $sides] != 1 || $sides == "inside"} {
    puts "macro pin keep-out: [$inst getName] left open, its pins are not on one edge"
    continue
  }
  set level [[$tech findLayer [lindex $layers 0]] getRoutingLevel]

  set inside [expr {round($depth_inside * $dbu)}]
  set outside [expr {round($width_outside * $dbu)}]
  if {$sides == "right"} {
    set x0 [expr {[$box xMax] - $inside}]
    set x1 [expr {[$box xMax] + $outside}]
  } else {
    set x0 [expr {[$box xMin] - $outside}]
    set x1 [expr {[$box xMin] + $inside}]
  }
  set y0 [$box yMin]
  set y1 [$box yMax]

  foreach layer [list [$tech findRoutingLayer [expr {$level - 1}]] [$tech findRoutingLayer [expr {$level + 1}]]] {
    if {$layer == "NULL"} continue
    set spacing [$layer getSpacing]
    set intervals [list [list $x0 $x1]]
    set supplies {}
    if {[dict exists $supply_boxes [$layer getName]]} {
      set supplies [dict get $supply_boxes [$layer getName]]
    }
    foreach supply $supplies {
      lassign $supply sx0 sy0 sx1 sy1
      if {$sy1 <= $y0 || $sy0 >= $y1} continue
      set intervals [subtract_interval $intervals [expr {$sx0 - 3 * $spacing}] [expr {$sx1 + 3 * $spacing}]]
    }
    foreach interval $intervals {
      lassign $interval ix0 ix1
      if {$ix1 - $ix0 < [$layer getWidth]} continue
      odb::dbObstruction_create $block $layer $ix0 $y0 $ix1 $y1
      incr count
    }
  }
}
puts "macro pin keep-out: $count obstructions"
