#!/usr/bin/env bash
# =============================================================================
# lint.sh: Verilator and slang lint over the shipped builds
# =============================================================================
set -uo pipefail

WAIVERS=rtl/bat_lint_waivers.vlt
LOG_DIR=build/lint
mkdir -p "$LOG_DIR"

for tool in verilator slang python3; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found" >&2; exit 1; }
done

failures=0
checks=0

# Slang waivers sit in the Verilator waiver file as "// slang -Wno-..." lines
mapfile -t SLANG_WAIVERS < <(sed -n 's|^// slang \(-Wno-[a-z-]*\)$|\1|p' "$WAIVERS")
SLANG_FLAGS=(-Werror -Wunassigned-variable -Wundriven-port "${SLANG_WAIVERS[@]}")

# RAM macros resolve to their simulation models
MACROS=(-f dv/macros/macros.f)

# One build through both tools, the verdict goes to a result file
# slang's AST is also scanned for a widened select of a signed value, because
# yosys-slang sign-extends a select that slang types as signed, where the
# language and Verilator zero-extend it.
lint_one_job() {
  local label=$1 top=$2
  shift 2
  set -- "$@" "${MACROS[@]}"
  local log="$LOG_DIR/$label"
  if ! verilator --lint-only -Wall "$WAIVERS" --top-module "$top" "$@" >"$log.verilator" 2>&1; then
    {
      echo "FAIL verilator $label"
      grep -E '^%(Warning|Error)' "$log.verilator" | head -n 20
    } >"$log.result"
  elif ! slang "${SLANG_FLAGS[@]}" -q --top "$top" "$@" --ast-json "$log.ast.json" \
    --ast-json-source-info >"$log.slang" 2>&1; then
    {
      echo "FAIL slang $label"
      head -n 20 "$log.slang"
    } >"$log.result"
  elif ! python3 scripts/signed_select_cast.py "$log.ast.json" "$label" >"$log.select" 2>&1; then
    {
      echo "FAIL signed select $label"
      head -n 20 "$log.select"
    } >"$log.result"
  else
    echo "ok   $label" >"$log.result"
  fi
  rm -f "$log.ast.json"
}

JOBS=${LINT_JOBS:-4}
labels=()

lint_one() {
  labels+=("$1")
  rm -f "$LOG_DIR/$1.result"
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  lint_one_job "$@" &
}

if [ -f rtl/bat_top.sv ] && [ "${1:-}" != units ]; then

  # Default build and the one-at-a-time sweep
  lint_one bat_top.default bat_top -f rtl/bat_top.f
  for value in 1 2 4; do
    lint_one "bat_top.PIX_PER_CLK=$value" bat_top -f rtl/bat_top.f -GPIX_PER_CLK=$value
  done
  for value in 1280 2880 4096; do
    lint_one "bat_top.MAX_WIDTH=$value" bat_top -f rtl/bat_top.f -GMAX_WIDTH=$value
  done
  for value in 64 256 512; do
    lint_one "bat_top.OUTSTANDING=$value" bat_top -f rtl/bat_top.f -GOUTSTANDING=$value
  done
  for value in 256 512 1024 4096 8192; do
    lint_one "bat_top.CACHE_LINES=$value" bat_top -f rtl/bat_top.f -GCACHE_LINES=$value
  done

else

  # Each module as its own top until the top level exists
  echo "lint: each module as its own top with defaults"
  common=$(grep -v '^\s*$' rtl/bat_common.f)
  for file in rtl/*.sv; do
    module=$(basename "$file" .sv)
    case $module in *_pkg) continue ;; esac
    extra=()
    for package in rtl/*_pkg.sv; do
      grep -qx "$package" <<<"$common" || extra+=("$package")
    done
    grep -qx "$file" <<<"$common" || extra+=("$file")
    lint_one "$module" "$module" -f rtl/bat_common.f "${extra[@]}" -y rtl +libext+.sv
  done

fi

wait
for label in "${labels[@]}"; do
  checks=$((checks + 1))
  result="$LOG_DIR/$label.result"
  if [ ! -s "$result" ]; then
    echo "FAIL $label: no result"
    failures=$((failures + 1))
    continue
  fi
  cat "$result"
  grep -q '^ok ' "$result" || failures=$((failures + 1))
done

echo "lint: $checks builds, $failures failed"
[ "$checks" -gt 0 ] && [ "$failures" -eq 0 ]
