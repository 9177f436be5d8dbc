#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh: top-level test with one unit as its netlist
# =============================================================================
# Usage: syn/gate_sim.sh <unit> <netlist> <test> <seed>
# VERILATOR and VERILATOR_FLAGS come from the Makefile.
set -euo pipefail

unit=$1
netlist=$2
test=$3
seed=$4
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
out=build/gate_$unit

[ -f "$netlist" ] || { echo "FAIL netlist $netlist not found" >&2; exit 1; }
mkdir -p "$out"

# Cells from Liberty, flattened
# Verilator cannot read the UDP tables of the cell library's Verilog models,
# so the cells are rebuilt from their Liberty functions and flattened into the
# unit. The RAM macros stay as instances of their simulation models.
cells=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib | tr "\n" " ")
macros=$(ls "$lib_dir"/fake{ram7,regfile}_*.lib | tr "\n" " ")
yosys -q -l "$out/flatten.log" -p "
  read_liberty -ignore_miss_func $cells
  read_liberty -lib $macros
  read_verilog $netlist
  hierarchy -check -top $unit
  flatten
  write_verilog -noattr $out/${unit}_gates.v"

# Test list with the unit's RTL and bound checkers left out
{
  echo "-f rtl/bat_common.f"
  grep -v -e '^-f' -e "^rtl/$unit\.sv$" rtl/bat_top.f
  echo "$out/${unit}_gates.v"
  grep -v -e '^-f rtl/bat_top.f$' -e "^dv/checkers/${unit}_chk\.sv$" \
    -e "^dv/checkers/${unit}_cov\.sv$" dv/top/top/test.f
} > "$out/test.f"

# The netlist has no parameters, so the overrides of the instance are ignored
# and the top must keep the unit's default sizes.
# shellcheck disable=SC2086
$VERILATOR $VERILATOR_FLAGS -Wno-fatal -Wno-PINNOTFOUND -Mdir "$out" -f "$out/test.f" \
  > "$out/build.log" 2>&1 || { tail -n 40 "$out/build.log" >&2; exit 1; }

"$out/Vtb" +verilator+rand+reset+2 "+verilator+seed+$seed" "+test=$test" "+seed=$seed" \
  | tee "$out/$test.log"
grep -q '\bPASS\b' "$out/$test.log" && ! grep -q '\bFAIL\b' "$out/$test.log"
