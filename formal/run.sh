#!/bin/bash
# =============================================================================
# run.sh: run every SymbiYosys proof in proofs.list
# =============================================================================
# Each task runs from the repository root into build/formal/<proof>_<task>.
# Anything but PASS, including a time-out or an error, counts as a failure.

set -u
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
out=build/formal
mkdir -p "$out"

passed=0
failed=0
failed_runs=()

while read -r proof task; do
  [[ -z "$proof" || "$proof" == \#* ]] && continue
  name=${proof%.sby}_$task
  start=$SECONDS
  sby -f -d "$out/$name" "formal/$proof" "$task" > "$out/$name.log" 2>&1
  status=$(grep -Eo 'DONE \([A-Z]+' "$out/$name.log" | tail -n 1 | cut -d'(' -f2)
  status=${status:-NONE}
  printf '%-28s %-6s %4ds\n' "$name" "$status" $((SECONDS - start))
  if [[ "$status" == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failed_runs+=("$name")
    grep -E 'failed assertion|ERROR' "$out/$name.log" | head -n 5
  fi
done < formal/proofs.list

echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
