# =============================================================================
# constraint.sdc: 450 MHz clock and port delays for ASAP7
# =============================================================================

# ASAP7 time unit is the picosecond
set clk_period  2222
set in_max_pct  0.30
set in_min_pct  0.05
set out_max_pct 0.30
set out_min_pct 0.05

# =============================================================================
# Clock
# =============================================================================
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# =============================================================================
# Port delays
# =============================================================================
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay  -max [expr {$clk_period * $in_max_pct}]  -clock clk $data_inputs
set_input_delay  -min [expr {$clk_period * $in_min_pct}]  -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * $out_min_pct}] -clock clk [all_outputs]

# =============================================================================
# Reset
# =============================================================================
# The reset input is asynchronous and is released through the reset
# synchronizer, so it carries no input delay and is not timed from the port.
set_false_path -from [get_ports rst_n]
