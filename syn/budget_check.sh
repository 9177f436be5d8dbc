#!/usr/bin/env bash
# =============================================================================
# budget_check.sh: hold budgets of two joined units at BC
# =============================================================================
# Usage: syn/budget_check.sh [sdc], syn/constraint.sdc unless given
set -uo pipefail

sdc=${1:-syn/constraint.sdc}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
platform_dir=$flow_home/platforms/asap7
fixture=dv/tests/cases/budget
out=build/budget
lanes="direct inverted"

fail() {
  echo "budget: FAIL $*" >&2
  exit 1
}

for tool in yosys sta make awk; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -f "$sdc" ] || fail "SDC $sdc not found"
[ -f "$platform_dir/config.mk" ] || fail "platform settings $platform_dir/config.mk not found"
mkdir -p "$out" || fail "cannot write $out"
rm -f "$out"/*.v "$out"/*.log

# =============================================================================
# Fast-corner libraries
# =============================================================================
# The files and the cells left out are read from the platform settings, so
# they are the ones the flow times at BC.
platform_value() {
  make -s --no-print-directory -f - FLOW_HOME="$flow_home" PLATFORM_DIR="$platform_dir" \
    print <<EOF
include \$(PLATFORM_DIR)/config.mk
print: ; @echo \$($1)
EOF
}

libs=$(platform_value BC_NLDM_LIB_FILES) || fail "BC_NLDM_LIB_FILES not read from the platform"
dont_use=$(platform_value DONT_USE_CELLS) || fail "DONT_USE_CELLS not read from the platform"
[ -n "$libs" ] || fail "BC_NLDM_LIB_FILES is empty"
for lib in $libs; do
  [ -f "$lib" ] || fail "library $lib not found"
done

# =============================================================================
# Synthesis
# =============================================================================
# Each unit is mapped on its own, and the joined top flat, from the same RTL
map_args=""
read_cells=""
for lib in $libs; do
  map_args+=" -liberty $lib"
  read_cells+="read_liberty -lib $lib; "
done
set -f
for cell in $dont_use; do map_args+=" -dont_use $cell"; done
set +f
sources="$fixture/bat_budget_driver.sv $fixture/bat_budget_receiver.sv $fixture/bat_budget_top.sv"

for role in driver receiver top; do
  design=bat_budget_$role
  yosys -m slang -q -l "$out/$role.yosys.log" -p "
    $read_cells
    read_slang $sources --top $design
    hierarchy -check -top $design
    synth -flatten -top $design
    dfflibmap $map_args
    opt
    abc $map_args
    opt_clean -purge
    check -assert
    write_verilog -noattr $out/$role.v
  " >/dev/null 2>&1 || fail "synthesis of $design, see $out/$role.yosys.log"
  [ -s "$out/$role.v" ] || fail "no netlist $out/$role.v"
done

# =============================================================================
# Timing
# =============================================================================
for role in driver receiver top; do
  BAT_BUDGET_ROLE=$role BAT_BUDGET_DESIGN=bat_budget_$role BAT_BUDGET_NETLIST=$out/$role.v \
    BAT_BUDGET_SDC=$sdc BAT_BUDGET_LIBS="$libs" BAT_BUDGET_LANES="$lanes" \
    sta -no_init -exit syn/budget_check.tcl >"$out/$role.sta.log" 2>&1 ||
    fail "timing of bat_budget_$role, see $out/$role.sta.log"
  grep -q '^Error' "$out/$role.sta.log" && fail "error in $out/$role.sta.log"
  grep -qx 'bat_budget_end' "$out/$role.sta.log" || fail "$out/$role.sta.log is incomplete"
done

# =============================================================================
# Budgets
# =============================================================================
# A lane passes when the joined path has at least the slack of its two parts.
# Its joined path must run from flop to flop, through one inverter in the
# inverted lane and through no cell in the direct lane.
slack_of() {
  awk -v role="$1" -v lane="$2" '
    $1 == "bat_budget" && $2 == role && $3 == lane {
      found++
      if ($4 ~ /^-?[0-9]+\.[0-9]$/) { slack = $4; cells = $5 }
    }
    END {
      if (found != 1 || slack == "") exit 1
      print slack, cells
    }' "$out/$1.sta.log"
}

status=0
echo "budget: SDC $sdc, BC libraries, ideal clock"
printf "%-10s %10s %10s %10s %10s  %s\n" lane s_d s_r s_j "s_d + s_r" result
for lane in $lanes; do
  read -r driver_slack _ < <(slack_of driver "$lane") || fail "no driver slack for $lane"
  read -r receiver_slack _ < <(slack_of receiver "$lane") || fail "no receiver slack for $lane"
  read -r joined_slack joined_cells < <(slack_of top "$lane") || fail "no joined slack for $lane"

  case $lane in
    direct) expected='^DFF[^,]*,DFF[^,]*$' ;;
    inverted) expected='^DFF[^,]*,INV[^,]*,DFF[^,]*$' ;;
  esac
  [[ $joined_cells =~ $expected ]] || fail "joined $lane path runs through $joined_cells"

  verdict=$(awk -v d="$driver_slack" -v r="$receiver_slack" -v j="$joined_slack" \
    'BEGIN { printf "%.1f %s", d + r, (j >= d + r) ? "pass" : "FAIL" }')
  read -r sum result <<<"$verdict"
  printf "%-10s %10s %10s %10s %10s  %s (%s)\n" "$lane" "$driver_slack" "$receiver_slack" \
    "$joined_slack" "$sum" "$result" "$joined_cells"
  [ "$result" = pass ] || status=1
done

if [ $status -ne 0 ]; then
  echo "budget: FAIL, a joined path has less hold slack than its two units"
else
  echo "budget: pass"
fi
exit $status
