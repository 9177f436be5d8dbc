# =============================================================================
# constraint.sdc: 450 MHz clock and port delays for ASAP7
# =============================================================================

# ASAP7 time unit is the picosecond
set clk_period  2222
set in_max_pct  0.30
set out_max_pct 0.30

# Minimum budgets. The units are laid out one by one from this file, so what
# a driving unit guarantees at an output must be at least what the unit it
# drives assumes at the input. An input is assumed to change no earlier than
# 5 percent of the period after the clock edge, and an output must therefore
# not change before that, plus the clock uncertainty of its own side: the
# output minimum is minus the input minimum. A path between two units that
# each meet hold alone then meets it joined, with the uncertainty counted once
# more than needed. syn/budget_check.sh times such a path at the fast corner.
set in_min_delay  [expr {$clk_period * 0.05}]
set out_min_delay [expr {-$in_min_delay}]

# =============================================================================
# Clock
# =============================================================================
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# =============================================================================
# Port delays
# =============================================================================
# The port delays are taken from the clock as it reaches the unit's flops,
# because the neighbouring unit that drives or reads a port sits on the same
# clock tree. Each delay is referenced to the clock pin of one flop of the
# unit, so once the clock is propagated it starts from that pin's insertion
# delay at the corner being timed, and from the clock edge while the clock is
# ideal. A fixed latency on a virtual clock would carry the slow-corner value
# into the fast corner, where output hold would then need delay cells.
proc port_reference_pin {} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if { [string match "DFF*" [get_property $cell ref_name]] } {
      lappend names [get_full_name $pin]
    }
  }
  return [lindex [lsort $names] 0]
}

# rst_n is an input like the others: at the unit level it comes from
# bat_top's reset synchronizer, a flop on the same clock, so it gets the same
# budgets and its recovery and removal checks are timed at both corners.
set data_inputs   [all_inputs -no_clocks]
set reference_pin [get_pins [port_reference_pin]]

set_input_delay  -max [expr {$clk_period * $in_max_pct}]  -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay  -min $in_min_delay                         -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $out_min_delay                        -clock clk -reference_pin $reference_pin [all_outputs]
