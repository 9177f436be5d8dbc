# =============================================================================
# sta_corners.tcl: routed timing per corner and routing state
# =============================================================================
# Run through the flow's run target after finish, so the flow's settings are
# in the environment. BAT_PNR_STAGE names an earlier database to report
# instead (5_1_grt or 4_cts), with estimated parasitics.

set stage [expr {[info exists ::env(BAT_PNR_STAGE)] ? $::env(BAT_PNR_STAGE) : "6_final"}]

source $::env(SCRIPTS_DIR)/load.tcl
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
if { $stage == "6_final" } {
  set spef $::env(RESULTS_DIR)/6_final.spef
  read_spef $spef
  puts "bat_spef [file normalize $spef]"
} elseif { $stage == "5_1_grt" } {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}
puts "bat_stage $stage"

# Recovery and removal are part of the pass criteria, so they are enabled
# here rather than left to the timer's default.
set sta_recovery_removal_checks_enabled 1

# =============================================================================
# Clock and parasitics
# =============================================================================
foreach clock [all_clocks] {
  puts [format "bat_clock %s period %.3f" [get_full_name $clock] [get_property $clock period]]
}

# A driver without a load (an unused input or macro output, or a clock
# tree dummy load) has nothing to extract and is listed as unannotated.
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
foreach port $data_inputs {
  set name [get_full_name $port]
  set net [[[ord::get_db_block] findBTerm $name] getNet]
  if { $net == "NULL" || [llength [$net getITerms]] == 0 } {
    puts "bat_unloaded input $name"
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set net [[[ord::get_db_block] findBTerm $name] getNet]
  if { $net == "NULL" } {
    continue
  }
  foreach iterm [$net getITerms] {
    if { [string match "TIE*" [[[$iterm getInst] getMaster] getName]] } {
      puts "bat_constant output $name"
    }
  }
}
foreach inst [[ord::get_db_block] getInsts] {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] && [$iterm getNet] == "NULL" } {
      puts "bat_unloaded driver [$inst getName]/[[$iterm getMTerm] getName]"
    }
  }
}
foreach net [[ord::get_db_block] getNets] {
  set iterms [$net getITerms]
  if { [$net isSpecial] || [llength $iterms] != 1 || [llength [$net getBTerms]] != 0 } {
    continue
  }
  set iterm [lindex $iterms 0]
  if { [$iterm isOutputSignal] } {
    puts "bat_unloaded driver [[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
  }
}
puts "bat_annotation"
report_parasitic_annotation -report_unannotated
puts "bat_annotation_end"

# =============================================================================
# Worst slack per corner and check
# =============================================================================
# The sign is tested here on the unrounded slack, and the value is printed
# with more digits than the reports use.
proc report_worst { corner delay checks } {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
    set role [$path check_role]
    set check [expr {[lsearch -exact {recovery removal} $role] >= 0 ? $role : [lindex $checks 0]}]
    set slack [get_property $path slack]
    if { ![dict exists $worst $check] || $slack < [lindex [dict get $worst $check] 0] } {
      dict set worst $check [list $slack [get_full_name [get_property $path endpoint]]]
    }
  }
  foreach check $checks {
    if { ![dict exists $worst $check] } {
      puts "bat_slack $corner $check none"
      continue
    }
    lassign [dict get $worst $check] slack endpoint
    set flag [expr {$slack < 0 ? "violated" : "met"}]
    puts [format "bat_slack %s %s %.6f %s %s" $corner $check $slack $flag $endpoint]
  }
}

foreach corner $::env(CORNERS) {
  report_worst $corner max {setup recovery}
  report_worst $corner min {hold removal}
}

# =============================================================================
# Port delays per corner
# =============================================================================
# The worst path of every data port is reported at each corner and check,
# and its external delay is read back from it.
foreach port $data_inputs {
  puts "bat_data_port input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts "bat_data_port output [get_full_name $port]"
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    foreach port $data_inputs {
      set name [get_full_name $port]
      puts "bat_port $corner $delay input $name"
      report_checks -from [get_ports $name] -path_delay $delay -corner $corner -digits 3
    }
    foreach port [all_outputs] {
      set name [get_full_name $port]
      puts "bat_port $corner $delay output $name"
      report_checks -to [get_ports $name] -path_delay $delay -corner $corner -digits 3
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
  report_clock_latency -scenes $corner -digits 3
}

# =============================================================================
# Routing
# =============================================================================
# A signal net with more than one pin and no wire is unrouted. A net with a
# wire that misses a pin shows as partly annotated above.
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
puts "bat_end"
