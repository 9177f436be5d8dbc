# =============================================================================
# budget_check.tcl: fast-corner hold slack of one budget fixture
# =============================================================================
# Run by syn/budget_check.sh once for each of the driver, the receiver and
# the joined top.

set role    $::env(BAT_BUDGET_ROLE)
set design  $::env(BAT_BUDGET_DESIGN)
set netlist $::env(BAT_BUDGET_NETLIST)
set sdc     $::env(BAT_BUDGET_SDC)
set libs    $::env(BAT_BUDGET_LIBS)
set lanes   $::env(BAT_BUDGET_LANES)

# Timing groups from output ports in the ASAP7 libraries
suppress_msg 1212

# =============================================================================
# Fast-corner libraries, netlist and constraints
# =============================================================================
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design $design
read_sdc $sdc

# =============================================================================
# Worst hold path of each lane
# =============================================================================
# The clock stays ideal. The driver is timed to its output port, the receiver
# from its input port to its flops, and the joined top through the net that
# joins the two units.
proc lane_paths { role lane } {
  set port driver_receiver_$lane
  switch $role {
    driver {
      return [find_timing_paths -path_delay min -to [get_ports $port]]
    }
    receiver {
      return [find_timing_paths -path_delay min -from [get_ports $port] \
        -to [all_registers -data_pins]]
    }
    top {
      return [find_timing_paths -path_delay min -through [get_nets $port] \
        -to [all_registers -data_pins]]
    }
  }
  error "unknown role $role"
}

# Cells along a path, one name per instance
proc path_cells { path } {
  set cells {}
  set last ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      continue
    }
    set instance [get_cells -of_objects $pin]
    set name [get_full_name $instance]
    if { $name ne $last } {
      lappend cells [get_property $instance ref_name]
      set last $name
    }
  }
  return $cells
}

foreach lane $lanes {
  set worst {}
  foreach path [lane_paths $role $lane] {
    set slack [get_property $path slack]
    if { $worst eq {} || $slack < [lindex $worst 0] } {
      set worst [list $slack [path_cells $path]]
    }
  }
  if { $worst eq {} } {
    puts "bat_budget $role $lane none"
  } else {
    lassign $worst slack cells
    puts [format "bat_budget %s %s %.1f %s" $role $lane $slack [join $cells ,]]
  }
}
puts "bat_budget_end"
