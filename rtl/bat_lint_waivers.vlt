// =============================================================================
// bat_lint_waivers.vlt: Verilator lint waivers
// =============================================================================

`verilator_config

// Package constants
// Each build and each unit uses only part of a package.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Multiplier partial products
// With a product narrower than 36 bits the top partial-product bits carry
// nothing and are trimmed by synthesis.
lint_off -rule UNUSEDSIGNAL -file "*/bat_mul.sv" -match "*pp_*_s1*"

// Slang waivers are written below as "// slang -Wno-<warning>" lines, each
// under its reason, and read by the lint script.

