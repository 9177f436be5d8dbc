# =============================================================================
# synth_blocks.tcl: drop the parameters of block instances
# =============================================================================
# The layout tools read no parameters on an instance. Each block is the one
# macro built at the block's parameters, which syn/block_params.py compares
# with those of every instance before the layout.

foreach block $::env(SYNTH_BLACKBOXES) {
  set names {}
  foreach line [split [tee -q -s result.string dump t:$block] "\n"] {
    if { [regexp {^\s*parameter \\(\S+)} $line -> name] } {
      lappend names $name
    }
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$block
  }
}
