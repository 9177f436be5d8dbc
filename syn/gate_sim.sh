#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh: top-level test with one unit as its netlist
# =============================================================================
# Usage: syn/gate_sim.sh <unit> <netlist> <test> <seed>
# VERILATOR, VERILATOR_FLAGS and BAT_PARAMS come from the Makefile.
set -euo pipefail

unit=$1
netlist=$2
test=$3
seed=$4
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
out=build/gate_$unit
read -r -a params <<< "${BAT_PARAMS:-}"

[ -f "$netlist" ] || { echo "FAIL netlist $netlist not found" >&2; exit 1; }
[ $((${#params[@]} % 2)) -eq 0 ] || { echo "FAIL BAT_PARAMS needs name value pairs" >&2; exit 1; }
mkdir -p "$out"

# Unit defaults that differ from the top's
# A parameter left out of BAT_PARAMS has the unit's default in the netlist
# and the top's default in the testbench. bat_texstore defaults to 4,096
# lines under a top of 8,192, and CACHE_LINES changes no port width, so the
# width check below would not see it.
int_defaults() {
  sed -nE 's/^\s*parameter\s+int\s+(\w+)\s*=\s*([0-9]+)\s*,?\s*$/\1 \2/p' "$1"
}
declare -A given=() top_default=()
for ((i = 0; i < ${#params[@]}; i += 2)); do given[${params[i]}]=1; done
while read -r name value; do top_default[$name]=$value; done < <(int_defaults rtl/bat_top.sv)
while read -r name value; do
  top_value=${top_default[$name]:-}
  if [ -z "${given[$name]:-}" ] && [ -n "$top_value" ] && [ "$top_value" != "$value" ]; then
    echo "FAIL $unit defaults to $name $value and the top to $top_value, so BAT_PARAMS must give $name" >&2
    exit 1
  fi
done < <(int_defaults "rtl/$unit.sv")

# Units that select their eye's fields by parameter
# The netlist was synthesized with the default EYE 0, so it replaces the unit
# in eye 0 only and eye 1 keeps the RTL. In eye 1 the netlist would read eye
# 0's border colour or fade gain.
per_eye=0
if grep -Eq '^\s*parameter\s+int\s+EYE\b' "rtl/$unit.sv"; then per_eye=1; fi
gates_name=$unit
[ $per_eye -eq 1 ] && gates_name=${unit}_gates

# Cells from Liberty, flattened
# Verilator cannot read the UDP tables of the cell library's Verilog models,
# so the cells are rebuilt from their Liberty functions and flattened into the
# unit. The RAM macros stay as instances of their simulation models.
cells=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib | tr "\n" " ")
macros=$(ls "$lib_dir"/fake{ram7,regfile}_*.lib | tr "\n" " ")
rename_step=""
[ $per_eye -eq 1 ] && rename_step="rename $unit $gates_name"
yosys -q -l "$out/flatten.log" -p "
  read_liberty -ignore_miss_func $cells
  read_liberty -lib $macros
  read_verilog $netlist
  hierarchy -check -top $unit
  flatten
  $rename_step
  write_verilog -noattr $out/${unit}_gates.v"

# Eye wrapper
# The RTL copy is renamed, and the wrapper takes the unit's name, its
# parameters and the netlist's ports.
if [ $per_eye -eq 1 ]; then
  sed -E "s/^module $unit\b/module ${unit}_rtl/" "rtl/$unit.sv" > "$out/${unit}_rtl.sv"
  python3 - "$unit" "rtl/$unit.sv" "$out/${unit}_gates.v" > "$out/${unit}_eye.sv" <<'PYTHON'
import re
import sys

unit, rtl_path, gates_path = sys.argv[1:4]

rtl = open(rtl_path).read()
header = rtl[rtl.index(f"module {unit}"):]
header = header[:header.index(");")]
params = re.findall(r"^\s*parameter\s+int\s+(\w+)\s*=\s*([^,\n]+?)\s*,?\s*$", header, re.M)

gates = open(gates_path).read()
body = gates[gates.index(f"module {unit}_gates"):]
body = body[:body.index("endmodule")]
ports = re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+)\s*;", body, re.M)
if not params or not ports:
    sys.exit(f"no parameters or ports found for {unit}")

param_text = ",\n".join(f"    parameter int {name} = {value}" for name, value in params)
port_text = ",\n".join(f"    {direction} logic {(width or '').strip()} {name}".replace("  ", " ")
                       for direction, width, name in ports)
override = ", ".join(f".{name}({name})" for name, _ in params)
print(f"""module {unit} #(
{param_text}
) (
{port_text}
);

  if (EYE == 0) begin : g_gates
    {unit}_gates u_gates (.*);
  end else begin : g_rtl
    {unit}_rtl #({override}) u_rtl (.*);
  end

endmodule""")
PYTHON
fi

# Test list with the unit's RTL and bound checkers left out
# A checker bound to the unit would see none of the netlist's inner signals.
# BAT_PARAMS sets the same top parameters as the netlist's synthesis, and the
# C++ bench reads the ones it needs as BAT_<name> defines.
mapfile -t bound < <(grep -lE "^\s*bind\s+$unit\b" dv/checkers/*.sv || true)
left_out=(-e '-f rtl/bat_top.f')
for checker in "${bound[@]}"; do left_out+=(-e "$checker"); done
{
  echo "-f rtl/bat_common.f"
  grep -v -e '^-f' -e "^rtl/$unit\.sv$" rtl/bat_top.f
  echo "$out/${unit}_gates.v"
  if [ $per_eye -eq 1 ]; then
    echo "$out/${unit}_rtl.sv"
    echo "$out/${unit}_eye.sv"
  fi
  grep -v -x -F "${left_out[@]}" dv/top/top/test.f
  for ((i = 0; i < ${#params[@]}; i += 2)); do
    echo "-G${params[i]}=${params[i + 1]}"
    echo "-CFLAGS -DBAT_${params[i]}=${params[i + 1]}"
  done
} > "$out/test.f"

# The netlist has no parameters, so the overrides of the instance are ignored.
# A port of another width means that BAT_PARAMS differs from the synthesis.
# shellcheck disable=SC2086
$VERILATOR $VERILATOR_FLAGS -Wno-fatal -Wno-PINNOTFOUND -Mdir "$out" -f "$out/test.f" \
  > "$out/build.log" 2>&1 || { tail -n 40 "$out/build.log" >&2; exit 1; }
if grep -E "^%Warning-WIDTH.*port connection" "$out/build.log" | grep -q .; then
  grep -E "^%Warning-WIDTH.*port connection" "$out/build.log" | head -n 5 >&2
  echo "FAIL port widths of $netlist differ from the top at BAT_PARAMS=\"${BAT_PARAMS:-}\"" >&2
  exit 1
fi

"$out/Vtb" +verilator+rand+reset+2 "+verilator+seed+$seed" "+test=$test" "+seed=$seed" \
  | tee "$out/$test.log"
grep -q '\bPASS\b' "$out/$test.log" && ! grep -q '\bFAIL\b' "$out/$test.log"
