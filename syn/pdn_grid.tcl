# =============================================================================
# pdn_grid.tcl: power grid of blocks and units around blocks
# =============================================================================
# The platform's unit grid joins every macro on M5 and M6, which misses the M4
# power pins of the RAM macros, so each macro master is given the grid of its
# own power pin layer.

set grid_role $::env(BAT_GRID)
if { $grid_role ni {block unit} } {
  error "BAT_GRID must be block or unit, not '$grid_role'"
}

# =============================================================================
# Global connections
# =============================================================================
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# =============================================================================
# Macro masters by power pin layer
# =============================================================================
set ram_masters {}
set block_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  set pin_layers {}
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ni {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        lappend pin_layers [[$shape getTechLayer] getName]
      }
    }
  }
  set pin_layers [lsort -unique $pin_layers]
  switch -- $pin_layers {
    M4 { lappend ram_masters [$master getName] }
    M5 { lappend block_masters [$master getName] }
    default {
      error "[$master getName] has power pins on '$pin_layers', not on M4 or M5 alone"
    }
  }
}
set ram_masters [lsort -unique $ram_masters]
set block_masters [lsort -unique $block_masters]
if { $grid_role eq "block" && [llength $block_masters] } {
  error "a block cannot hold the blocks $block_masters"
}

# =============================================================================
# Standard cell grid and straps
# =============================================================================
if { $grid_role eq "block" } {
  # Pins on M5 inside an M4 and M5 ring
  define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
  add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
    -core_offset {0.084}
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
    -offset {1.5} -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M4 M5}
} else {
  # Pins on M6 inside an M5 and M6 ring
  define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
    -core_offset {0.504}
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
    -offset {1.50} -extend_to_core_ring
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
    -offset {1.504} -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M5 M6}
}

# =============================================================================
# Macro grids
# =============================================================================
# The halo keeps the standard cell rails off the macro's pin edge.
set halo [list $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) \
  $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)]

if { [llength $ram_masters] } {
  define_pdn_grid -macro -cells $ram_masters -halo $halo -voltage_domains {CORE} \
    -name {ram_grid}
  add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}

if { [llength $block_masters] } {
  define_pdn_grid -macro -cells $block_masters -halo $halo -voltage_domains {CORE} \
    -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}

puts "Power grid of a $grid_role: RAM macros [list $ram_masters], blocks [list $block_masters]"
