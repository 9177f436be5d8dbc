# =============================================================================
# repair_hold.tcl: raise the resizer's buffer limit for timing repair
# =============================================================================
# The flow's repair step stops with an error once its buffers reach 20
# percent of the instances. A unit whose flops are loaded straight from its
# input ports (bat_regs, 8,654 flops) needs more hold buffers than that to
# reach the hold margin, so the limit is raised for every repair call.

if { [llength [info procs orfs_repair_timing_helper]] == 0 } {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper {*}$args -max_buffer_percent $::env(BAT_MAX_BUFFER_PERCENT)
  }
}
