#!/usr/bin/env bash
# =============================================================================
# elab.sh: Yosys elaboration checks for latches, loops and drivers
# =============================================================================
set -uo pipefail
export TMPDIR=/tmp

LOG_DIR=build/elab
mkdir -p "$LOG_DIR"
command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }

failures=0
checks=0

# RAM macros are black boxes, their models give only the port lists
MACRO_ARGS="-f dv/macros/macros.f"
for model in dv/macros/fake*.sv; do
  MACRO_ARGS="$MACRO_ARGS --blackboxed-module $(basename "$model" .sv)"
done

# Read, process, flatten, then the structural checks
elab_one() {
  local top=$1
  shift
  local log="$LOG_DIR/$top.log"
  checks=$((checks + 1))
  yosys -l "$log" -q -p "
    read_slang $* $MACRO_ARGS -y rtl --libext .sv --top $top
    hierarchy -check -top $top
    proc
    flatten
    opt_clean
    tee -o $LOG_DIR/$top.latches select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    check -assert
    write_rtlil $LOG_DIR/$top.il
  " >/dev/null 2>&1
  local status=$?

  # The slang front end ties a variable that nothing drives to x
  grep -E "^  connect .*[0-9]+'[01xz]*x" "$LOG_DIR/$top.il" >"$LOG_DIR/$top.undriven" 2>/dev/null
  if [ $status -ne 0 ] || grep -q "Latch inferred" "$log" || [ -s "$LOG_DIR/$top.undriven" ]; then
    echo "FAIL $top (yosys status $status)"
    grep -E "Latch inferred|ERROR|Warning|[Pp]roblem|logic loop|no driver|conflicting drivers" "$log" | head -n 20
    sed 's/^ *connect/undriven:/' "$LOG_DIR/$top.undriven" 2>/dev/null | head -n 20
    failures=$((failures + 1))
  else
    echo "ok   $top: no latch, no combinational loop, no undriven or multiply driven net"
  fi
}

if [ -f rtl/bat_top.sv ] && [ "${1:-}" != units ]; then
  elab_one bat_top -f rtl/bat_top.f
else
  echo "elab: each module as its own top with defaults"
  common=$(grep -v '^\s*$' rtl/bat_common.f)
  for file in rtl/*.sv; do
    module=$(basename "$file" .sv)
    case $module in *_pkg) continue ;; esac
    extra=""
    for package in rtl/*_pkg.sv; do
      grep -qx "$package" <<<"$common" || extra="$extra $package"
    done
    grep -qx "$file" <<<"$common" || extra="$extra $file"
    elab_one "$module" -f rtl/bat_common.f $extra
  done
fi

echo "elab: $checks designs, $failures failed"
[ "$checks" -gt 0 ] && [ "$failures" -eq 0 ]
