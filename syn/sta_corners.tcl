# =============================================================================
# sta_corners.tcl: routed slack per corner and unrouted nets
# =============================================================================
# Run through the flow's run target after finish, so the flow's settings are
# in the environment. BAT_PNR_STAGE names an earlier database to report
# instead (5_1_grt or 4_cts), with estimated parasitics.

set stage [expr {[info exists ::env(BAT_PNR_STAGE)] ? $::env(BAT_PNR_STAGE) : "6_final"}]

source $::env(SCRIPTS_DIR)/load.tcl
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
if { $stage == "6_final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif { $stage == "5_1_grt" } {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}
puts "bat_stage $stage"

# =============================================================================
# Worst slack per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner] 0]
    if { $path == "" } {
      puts "bat_slack $corner $check none"
    } else {
      puts [format "bat_slack %s %s %.1f %s" $corner $check [get_property $path slack] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# =============================================================================
# Port delays per corner
# =============================================================================
# One timed path from an input and one to an output are reported at each
# corner and check, and the external delays are read back from them.
proc first_timed_port { ports direction } {
  set names {}
  foreach port $ports {
    lappend names [get_full_name $port]
  }
  foreach name [lsort $names] {
    if { [llength [find_timing_paths -$direction [get_ports $name]]] > 0 } {
      return $name
    }
  }
  return ""
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set timed_input  [first_timed_port $data_inputs from]
set timed_output [first_timed_port [all_outputs] to]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts "bat_port $corner $delay input $timed_input"
    if { $timed_input != "" } {
      report_checks -from [get_ports $timed_input] -path_delay $delay -corner $corner -digits 1
    }
    puts "bat_port $corner $delay output $timed_output"
    if { $timed_output != "" } {
      report_checks -to [get_ports $timed_output] -path_delay $delay -corner $corner -digits 1
    }
  }
}

# =============================================================================
# Clock latency per corner
# =============================================================================
# The port delays start from the clock at one flop of the unit, so the
# latency in the port reports above must lie in this range.
foreach corner $::env(CORNERS) {
  puts "bat_latency $corner"
  report_clock_latency -scenes $corner -digits 1
}

# =============================================================================
# Routing
# =============================================================================
# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    puts "bat_unrouted [$net getName]"
    incr unrouted
  }
}
puts "bat_nets [llength [[ord::get_db_block] getNets]] unrouted $unrouted"
