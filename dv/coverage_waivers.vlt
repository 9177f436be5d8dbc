`verilator_config
// =============================================================================
// coverage_waivers.vlt: code coverage exclusions with their reasons
// =============================================================================

// Benches and checkers
// Line points inside checker functions give the assertion a side effect, so the testbench files carry none. Their cover properties are
// user points, which this does not turn off.
coverage_off -file "dv/*"

// Packages
// Types, widths and constants only, with no statements to count.
coverage_off -file "rtl/bat_pkg.sv"
coverage_off -file "rtl/bat_tag_pkg.sv"
coverage_off -file "rtl/bat_walk_pkg.sv"
coverage_off -file "rtl/bat_regs_pkg.sv"

// RAM macro selection
// The package picks a macro by constant functions folded at elaboration, and
// the tile wrappers hold only the macro instance chosen by a generate case,
// so none of the three has a statement to count.
coverage_off -file "rtl/bat_ram_pkg.sv"
coverage_off -file "rtl/bat_ram_sp_tile.sv"
coverage_off -file "rtl/bat_ram_rf_tile.sv"

// Generated constant tables
// Each entry is a case arm reached only by its own index, so a hit count
// measures the spread of the stimulus, not hand-written logic. The tables
// come from scripts/gen_hom_seq.py, gen_recip_seed.py and gen_srgb_table.py.
coverage_off -file "rtl/bat_hom_seq_pkg.sv"
coverage_off -file "rtl/bat_recip_seed.sv"
coverage_off -file "rtl/bat_srgb_table.sv"

// Constant function
// Function line_bases builds a constant table, folded at elaboration, so its
// body never runs in the model.
coverage_off -file "rtl/bat_rob.sv" -lines 86-92

// Blocks that end in a return
// The line counter of such a block sits after the return and never counts,
// although the block runs. The half-float classes of these lines are counted
// by the cover points of dv/checkers/bat_unpack_cov.sv instead.
coverage_off -file "rtl/bat_unpack.sv" -lines 67-76
