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

# Value of an [options] key for one task, a task prefix taking precedence
option() {
  awk -v task="$2" -v key="$3" '
    /^\[/ { in_options = ($0 == "[options]"); next }
    in_options {
      line = $0
      prefix = ""
      if (match(line, /^[A-Za-z0-9_]+:/)) {
        prefix = substr(line, 1, RLENGTH - 1)
        line = substr(line, RLENGTH + 1)
      }
      split(line, field, " ")
      if (field[1] == key && prefix == task) { tasked = field[2] }
      if (field[1] == key && prefix == "") { common = field[2] }
    }
    END { print (tasked != "") ? tasked : common }' "$1"
}

# What a pass establishes, from the task's mode and depth (sby default 20)
reach() {
  local mode depth engine
  mode=$(option "formal/$1" "$2" mode)
  depth=$(option "formal/$1" "$2" depth)
  engine=$(grep -A3 '^\[engines\]' "formal/$1" | grep -E "^($2: )?(smtbmc|abc)" | head -n 1)
  case "$mode" in
    prove)
      if [[ "$engine" == *smtbmc* ]]; then
        echo "unbounded, k-induction depth ${depth:-20}"
      else
        echo "unbounded"
      fi
      ;;
    bmc) echo "bounded, ${depth:-20} cycles" ;;
    cover) echo "cover within ${depth:-20} steps" ;;
    *) echo "mode '$mode' unknown" ;;
  esac
}

while read -r proof task; do
  [[ -z "$proof" || "$proof" == \#* ]] && continue
  name=${proof%.sby}_$task
  start=$SECONDS
  sby -f -d "$out/$name" "formal/$proof" "$task" > "$out/$name.log" 2>&1
  status=$(grep -Eo 'DONE \([A-Z]+' "$out/$name.log" | tail -n 1 | cut -d'(' -f2)
  status=${status:-NONE}
  printf '%-32s %-7s %4ds  %s\n' "$name" "$status" $((SECONDS - start)) "$(reach "$proof" "$task")"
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
