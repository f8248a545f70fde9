# Row cut, taps and end caps, kept clear of the supply straps

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
set tap_master $::env(TAP_CELL_NAME)
set strap_layer M5
set pin_layer M4

# Clearance between a strap and the end of a shape it must not half cover
set clearance_um 0.048
# Macro steps keep every track and site in line (lcm of 36, 48 and 54 nm)
set macro_step_um 0.432
set macro_steps_max 6
# Least gap to a neighbouring macro after a nudge, as the macro placer leaves
set macro_gap_um 0.27

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set clearance [expr {round($clearance_um * $dbu)}]

proc supply_straps {layer} {
  set straps {}
  foreach net [[ord::get_db_block] getNets] {
    if {![$net isSpecial]} {
      continue
    }
    foreach swire [$net getSWires] {
      foreach box [$swire getWires] {
        if {[$box isVia] || [[$box getTechLayer] getName] ne $layer} {
          continue
        }
        lappend straps [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
  return $straps
}

proc trial_straps {layer} {
  source $::env(PDN_TCL)
  pdngen -dont_add_pins
  set straps [supply_straps $layer]
  pdngen -ripup
  pdngen -reset
  return $straps
}

# True if some strap crossing y0..y1 covers x only in part
proc end_under_strap {x y0 y1 straps clearance} {
  foreach strap $straps {
    lassign $strap sx0 sy0 sx1 sy1
    if {$sy1 <= $y0 || $sy0 >= $y1} {
      continue
    }
    if {$x > $sx0 - $clearance && $x < $sx1 + $clearance} {
      return 1
    }
  }
  return 0
}

# Supply pin boxes of a macro master on one layer, in master coordinates
proc master_supply_boxes {master layer} {
  set boxes {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne "NULL" && [[$box getTechLayer] getName] eq $layer} {
          lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        }
      }
    }
  }
  return $boxes
}

# Supply pin boxes of a macro placed with its lower left corner at x, y
proc placed_boxes {boxes orient x y width height} {
  set placed {}
  foreach box $boxes {
    lassign $box bx0 by0 bx1 by1
    switch $orient {
      R0 { set box [list $bx0 $by0 $bx1 $by1] }
      MX { set box [list $bx0 [expr {$height - $by1}] $bx1 [expr {$height - $by0}]] }
      MY { set box [list [expr {$width - $bx1}] $by0 [expr {$width - $bx0}] $by1] }
      R180 {
        set box [list [expr {$width - $bx1}] [expr {$height - $by1}] \
          [expr {$width - $bx0}] [expr {$height - $by0}]]
      }
      default { return {} }
    }
    lassign $box px0 py0 px1 py1
    lappend placed [list [expr {$x + $px0}] [expr {$y + $py0}] \
      [expr {$x + $px1}] [expr {$y + $py1}]]
  }
  return $placed
}

proc pins_clear {boxes straps clearance} {
  foreach box $boxes {
    lassign $box px0 py0 px1 py1
    if {[end_under_strap $px0 $py0 $py1 $straps $clearance]
        || [end_under_strap $px1 $py0 $py1 $straps $clearance]} {
      return 0
    }
  }
  return 1
}

proc macro_fits {inst macros x0 y0 x1 y1 gap} {
  set core [[ord::get_db_block] getCoreArea]
  if {$x0 < [$core xMin] || $x1 > [$core xMax]} {
    return 0
  }
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set box [$other getBBox]
    if {[$box xMin] < $x1 + $gap && [$box xMax] > $x0 - $gap
        && [$box yMin] < $y1 && [$box yMax] > $y0} {
      return 0
    }
  }
  return 1
}

proc row_list {} {
  set rows {}
  foreach row [[ord::get_db_block] getRows] {
    lassign [$row getOrigin] x y
    lappend rows [list [$row getName] [$row getSite] $x $y [$row getOrient] \
      [$row getSiteCount] [$row getSpacing]]
  }
  return $rows
}

proc restore_rows {rows} {
  set block [ord::get_db_block]
  foreach row [$block getRows] {
    odb::dbRow_destroy $row
  }
  foreach row $rows {
    lassign $row name site x y orient sites spacing
    odb::dbRow_create $block $name $site $x $y $orient HORIZONTAL $sites $spacing
  }
}

# Macro nudge. The grid drops a via wherever a strap covers only part of the
# shape below it, such as the end of a macro's M4 supply pin or of a row's M2
# rail. We build the grid on trial, move each macro with a pin end under an
# M5 strap sideways by a few steps, then trim rows the same way below.
set full_rows [row_list]
cut_rows -endcap_master $tap_master -halo_width_x $halo_x -halo_width_y $halo_y
set straps [trial_straps $strap_layer]
restore_rows $full_rows
set step [expr {round($macro_step_um * $dbu)}]
set gap [expr {round($macro_gap_um * $dbu)}]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set nudged 0
set stuck {}
foreach inst $macros {
  set master [$inst getMaster]
  set boxes [master_supply_boxes $master $pin_layer]
  set orient [$inst getOrient]
  set bbox [$inst getBBox]
  set x [$bbox xMin]
  set y [$bbox yMin]
  set width [$master getWidth]
  set height [$master getHeight]
  if {$orient ni {R0 MX MY R180}} {
    lappend stuck [$inst getName]
    continue
  }
  if {[pins_clear [placed_boxes $boxes $orient $x $y $width $height] $straps $clearance]} {
    continue
  }
  set placed 0
  for {set count 1} {$count <= $macro_steps_max && !$placed} {incr count} {
    foreach sign {1 -1} {
      set new_x [expr {$x + $sign * $count * $step}]
      set new_x1 [expr {$new_x + $width}]
      set pins [placed_boxes $boxes $orient $new_x $y $width $height]
      if {[pins_clear $pins $straps $clearance]
          && [macro_fits $inst $macros $new_x $y $new_x1 [expr {$y + $height}] $gap]} {
        set status [$inst getPlacementStatus]
        lassign [$inst getLocation] location_x location_y
        $inst setPlacementStatus PLACED
        $inst setLocation [expr {$location_x + $new_x - $x}] $location_y
        $inst setPlacementStatus $status
        set placed 1
        incr nudged
        break
      }
    }
  }
  if {!$placed} {
    lappend stuck [$inst getName]
  }
}
puts "macros nudged clear of $strap_layer straps: $nudged"
foreach name $stuck {
  puts "macro left in place, turned or with a pin end under a $strap_layer strap: $name"
}

cut_rows -endcap_master $tap_master -halo_width_x $halo_x -halo_width_y $halo_y

# Row trim, repeated because the repair straps of the grid follow the rows
proc clear_row_end {x y0 y1 side straps clearance site_width} {
  while {[end_under_strap $x $y0 $y1 $straps $clearance]} {
    if {$side eq "left"} {
      set x [expr {$x + $site_width}]
    } else {
      set x [expr {$x - $site_width}]
    }
  }
  return $x
}

proc trim_rows {straps clearance} {
  set block [ord::get_db_block]
  set trimmed 0
  foreach row [$block getRows] {
    set site [$row getSite]
    set spacing [$row getSpacing]
    set box [$row getBBox]
    set y0 [$box yMin]
    set y1 [$box yMax]
    set x0 [clear_row_end [$box xMin] $y0 $y1 left $straps $clearance $spacing]
    set x1 [clear_row_end [$box xMax] $y0 $y1 right $straps $clearance $spacing]
    if {$x0 == [$box xMin] && $x1 == [$box xMax]} {
      continue
    }
    set name [$row getName]
    set orient [$row getOrient]
    odb::dbRow_destroy $row
    set sites [expr {($x1 - $x0) / $spacing}]
    if {$sites > 0} {
      odb::dbRow_create $block $name $site $x0 $y0 $orient HORIZONTAL $sites $spacing
    }
    incr trimmed
  }
  return $trimmed
}

for {set pass 1} {$pass <= 4} {incr pass} {
  set trimmed [trim_rows [trial_straps $strap_layer] $clearance]
  puts "row ends moved clear of $strap_layer straps, pass $pass: $trimmed rows"
  if {$trimmed == 0} {
    break
  }
}
if {$trimmed != 0} {
  puts "rows still end under $strap_layer straps after four passes"
}

tapcell \
  -distance 25 \
  -tapcell_master $tap_master \
  -endcap_master $tap_master \
  -halo_width_x $halo_x \
  -halo_width_y $halo_y
