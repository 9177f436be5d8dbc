# =============================================================================
# sta_corners.tcl: routed timing per corner for the layout check
# =============================================================================
# Run through the flow's run target after finish, so the flow's settings are
# in the environment.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The timer leaves recovery and removal out unless told
set sta_recovery_removal_checks_enabled 1

# =============================================================================
# Clock and ports
# =============================================================================
foreach clock [all_clocks] {
  puts [format "bat_clock %s %.3f" [get_full_name $clock] [get_property $clock period]]
}

# An input without a load and an output driven by a tie cell have no path
set block [ord::get_db_block]
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  set net [[$block findBTerm $name] getNet]
  set untimed [expr {$net == "NULL" || [llength [$net getITerms]] == 0}]
  puts "bat_port input $name [expr {$untimed ? "unloaded" : "timed"}]"
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set net [[$block findBTerm $name] getNet]
  set untimed 0
  if { $net != "NULL" } {
    foreach iterm [$net getITerms] {
      if { [string match "TIE*" [[[$iterm getInst] getMaster] getName]] } {
        set untimed 1
      }
    }
  }
  puts "bat_port output $name [expr {$untimed ? "tied" : "timed"}]"
}

# =============================================================================
# Worst slack per corner and check
# =============================================================================
# The timer puts recovery and removal in a path group of their own, so one
# path per group gives the worst of each check.
foreach corner $::env(CORNERS) {
  foreach {delay checks} {max {setup recovery} min {hold removal}} {
    set worst [dict create]
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set check [lindex $checks [expr {[$path check_role] in {recovery removal}}]]
      set slack [get_property $path slack]
      if { ![dict exists $worst $check] || $slack < [lindex [dict get $worst $check] 0] } {
        dict set worst $check [list $slack [get_full_name [get_property $path endpoint]]]
      }
    }
    foreach check $checks {
      if { [dict exists $worst $check] } {
        lassign [dict get $worst $check] slack endpoint
        puts [format "bat_slack %s %s %.6f %s" $corner $check $slack $endpoint]
      } else {
        puts "bat_slack $corner $check none"
      }
    }
  }
}

# =============================================================================
# Port delays per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    foreach port [all_inputs -no_clocks] {
      puts "bat_path $corner $delay input [get_full_name $port]"
      report_checks -from $port -path_delay $delay -scenes $corner -digits 3
    }
    foreach port [all_outputs] {
      puts "bat_path $corner $delay output [get_full_name $port]"
      report_checks -to $port -path_delay $delay -scenes $corner -digits 3
    }
  }
}

# =============================================================================
# Routing
# =============================================================================
# A signal net with more than one pin and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { ![$net isSpecial] && $pins > 1 && [$net getWire] == "NULL" } {
    puts "bat_unrouted [$net getName]"
    incr unrouted
  }
}
puts "bat_nets [llength [$block getNets]] unrouted $unrouted"
puts "bat_end"
