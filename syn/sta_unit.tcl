# =============================================================================
# sta_unit.tcl: slow-corner setup report of a synthesized unit
# =============================================================================
# Run from the repository root after `make synth-unit UNIT=<unit>`:
#   BAT_UNIT=<unit> sta -no_init -exit syn/sta_unit.tcl

set unit      $::env(BAT_UNIT)
set flow_home [expr {[info exists ::env(FLOW_HOME)] ? $::env(FLOW_HOME) : "/opt/orfs/flow"}]
set pnr_work  [expr {[info exists ::env(PNR_WORK)] ? $::env(PNR_WORK) : "/tmp/bat_pnr"}]
set netlist   $pnr_work/$unit/results/asap7/$unit/base/1_2_yosys.v

# =============================================================================
# Slow-corner libraries and netlist
# =============================================================================
foreach lib [lsort [glob $flow_home/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*]] {
  read_liberty $lib
}
foreach lib [lsort [glob $flow_home/platforms/asap7/lib/NLDM/fake{ram7,regfile}_*.lib]] { read_liberty $lib }
read_verilog $netlist
link_design $unit
read_sdc syn/constraint.sdc

# =============================================================================
# Setup checks
# =============================================================================
# An unconstrained endpoint would hide a path, so the report lists them first.
check_setup -verbose -unconstrained_endpoints -no_clock -loops

puts "worst path, all groups"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -format full -digits 1

puts "worst path, register to register"
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format summary -digits 1

puts "worst path, input to register"
report_checks -path_delay max -from [all_inputs] -to [all_registers -data_pins] \
  -format summary -digits 1

puts "worst path, register to output"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_outputs] \
  -format summary -digits 1

puts "worst path, input to output"
report_checks -path_delay max -from [all_inputs] -to [all_outputs] -format summary -digits 1
