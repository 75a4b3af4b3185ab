# Macro pins between the tracks above

# Move each macro by a few nanometres so that its pins lie halfway between two
# tracks of the layer above. The pins are half a pitch wide, so a track over
# them, or a wire on it that overlaps them, leaves the router one via spot for
# a whole column of pins, and the route does not close.

# Distance from a span to the nearest track of a grid, negative where one crosses it
proc track_clearance {low high origin pitch} {
  set below [expr {$origin + floor(double($low - $origin) / $pitch) * $pitch}]
  set above [expr {$below + $pitch}]
  if {$below >= $low || $above <= $high} {
    return [expr {-1}]
  }
  return [expr {min($low - $below, $above - $high)}]
}

set block [ord::get_db_block]
set tech [ord::get_db_tech]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Collect the signal pin spans across each direction of the layer above
  set spans [dict create VERTICAL {} HORIZONTAL {}]
  set grids [dict create]
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set layer {}
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
      }
    }
    if {$layer eq {} || [$layer getType] ne "ROUTING"} {
      continue
    }
    set upper [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
    if {$upper eq "NULL" || $upper eq {}} {
      continue
    }
    set direction [$upper getDirection]
    set grid [$block findTrackGrid $upper]
    if {$grid eq "NULL" || $grid eq {}} {
      continue
    }
    set box [$iterm getBBox]
    if {$direction eq "VERTICAL"} {
      set tracks [$grid getGridX]
      set span [list [$box xMin] [$box xMax]]
    } else {
      set tracks [$grid getGridY]
      set span [list [$box yMin] [$box yMax]]
    }
    dict set grids $direction [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
    dict lappend spans $direction $span
  }

  # Find the least shift on each axis that gives every pin the most room
  set shift [dict create VERTICAL 0 HORIZONTAL 0]
  dict for {direction list} $spans {
    if {$list eq {}} {
      continue
    }
    lassign [dict get $grids $direction] origin pitch
    set best_step 0
    set best_clearance {}
    for {set step 0} {$step < $pitch} {incr step} {
      foreach offset [lsort -unique [list $step [expr {-$step}]]] {
        set clearance $pitch
        foreach span $list {
          lassign $span low high
          set clearance [expr {min($clearance,
            [track_clearance [expr {$low + $offset}] [expr {$high + $offset}] $origin $pitch])}]
        }
        if {$best_clearance eq {} || $clearance > $best_clearance} {
          set best_clearance $clearance
          set best_step $offset
        }
      }
    }
    set clearance_now [expr {$pitch}]
    foreach span $list {
      lassign $span low high
      set clearance_now [expr {min($clearance_now, [track_clearance $low $high $origin $pitch])}]
    }
    if {$clearance_now < $best_clearance} {
      dict set shift $direction $best_step
    }
  }

  # Move the macro and keep its status
  set dx [dict get $shift VERTICAL]
  set dy [dict get $shift HORIZONTAL]
  if {$dx != 0 || $dy != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    puts "Macro [$inst getName] moved by $dx $dy to put its pins between the tracks above"
  }
}
