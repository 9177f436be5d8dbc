# =============================================================================
# check_pdn.tcl: power pins of every macro joined to the grid
# =============================================================================
# Alone on a database: BAT_PDN_DB=<odb> openroad -no_init -exit syn/check_pdn.tcl

if { [info exists ::env(BAT_PDN_DB)] && $::env(BAT_PDN_DB) ne "" } {
  read_db $::env(BAT_PDN_DB)
}
set block [ord::get_db_block]

# =============================================================================
# Vias of the supply nets, by net, layer and column
# =============================================================================
# Vias are kept in 10 um columns of their left edge, so each pin only looks
# at the vias near it.
set column_width 10000
set vias [dict create]
foreach net [$block getNets] {
  if { [$net getSigType] ni {POWER GROUND} } {
    continue
  }
  foreach swire [$net getSWires] {
    foreach shape [$swire getWires] {
      if { ![$shape isVia] } {
        continue
      }
      set via [$shape getBlockVia]
      if { $via eq "NULL" } {
        set via [$shape getTechVia]
      }
      set box [list [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]]
      set column [expr { [$shape xMin] / $column_width }]
      foreach layer [list [$via getBottomLayer] [$via getTopLayer]] {
        dict lappend vias [list [$net getName] [$layer getName] $column] $box
      }
    }
  }
}

# =============================================================================
# Vias on each macro pin
# =============================================================================
set macros 0
set pins 0
set failures {}
puts [format "%-12s %-24s %-4s %-5s %6s  %s" "Check" "Master" "Pin" "Layer" "Vias" "Instance"]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  incr macros
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if { [$mterm getSigType] ni {POWER GROUND} } {
      continue
    }
    incr pins
    set net [$iterm getNet]
    if { $net eq "NULL" } {
      lappend failures "[$inst getName] [$mterm getName] on no net"
      continue
    }

    # Count the vias that touch a shape of the pin
    set count 0
    set layers {}
    foreach geometry [$iterm getGeometries] {
      lassign $geometry layer rect
      set layer_name [$layer getName]
      set layers [lsort -unique [concat $layers $layer_name]]
      set x_min [$rect xMin]
      set y_min [$rect yMin]
      set x_max [$rect xMax]
      set y_max [$rect yMax]
      set first [expr { $x_min / $column_width - 1 }]
      set last [expr { $x_max / $column_width }]
      for { set column $first } { $column <= $last } { incr column } {
        set key [list [$net getName] $layer_name $column]
        if { ![dict exists $vias $key] } {
          continue
        }
        foreach box [dict get $vias $key] {
          lassign $box via_x_min via_y_min via_x_max via_y_max
          if { $via_x_min < $x_max && $via_x_max > $x_min
               && $via_y_min < $y_max && $via_y_max > $y_min } {
            incr count
          }
        }
      }
    }

    set status [expr { $count > 0 ? "connected" : "UNCONNECTED" }]
    puts [format "%-12s %-24s %-4s %-5s %6d  %s" $status [$master getName] \
      [$mterm getName] [join $layers ,] $count [$inst getName]]
    if { $count == 0 } {
      lappend failures "[$inst getName] ([$master getName]) [$mterm getName] has no via"
    }
  }
}
puts "Macros $macros, supply pins $pins, pins without a via [llength $failures]"

# =============================================================================
# Connectivity of the supply nets
# =============================================================================
# The solver's check takes the standard cells as unplaced at the floorplan.
foreach net [$block getNets] {
  if { [$net getSigType] ni {POWER GROUND} } {
    continue
  }
  if { [catch { check_power_grid -net [$net getName] -floorplanning } result] || !$result } {
    lappend failures "check_power_grid failed on [$net getName]"
  }
}

if { $macros == 0 } {
  puts "No macro in [$block getName]"
}
if { [llength $failures] } {
  foreach failure $failures {
    puts "FAIL $failure"
  }
  error "power grid check failed with [llength $failures] failures"
}
puts "PASS power grid of [$block getName]"
