#!/usr/bin/env bash
# =============================================================================
# model.sh: build and run the Murphi cache-protocol models
# =============================================================================
set -uo pipefail

WORK=build/model
LIMIT=${MODEL_TIMEOUT:-300}
THREADS=${MODEL_THREADS:-2}
mkdir -p "$WORK"

if ! command -v rumur >/dev/null; then
  echo "model: rumur not found (apt-get install rumur)" >&2
  exit 1
fi

failures=0

# name, model file, constant edit, expected outcome (pass or the error text).
# A run that expects a counterexample uses one thread, so that the search
# order, and with it the first error found, is the same on every run.
run_model() {
  local name=$1 source=$2 edit=$3 expected=$4
  local model="$WORK/$name.m" log="$WORK/$name.log" threads=$THREADS
  [ "$expected" = pass ] || threads=1
  sed "$edit" "$source" >"$model"
  if ! rumur --threads "$threads" "$model" --output "$WORK/$name.c" >"$log" 2>&1 \
    || ! gcc -O2 -mcx16 -o "$WORK/$name" "$WORK/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name: model did not build, see $log"
    failures=$((failures + 1))
    return
  fi
  local start=$SECONDS
  timeout "$LIMIT" "$WORK/$name" >"$log" 2>&1
  local status=$? seconds=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1)
  local found
  found=$(grep -A2 'error trace for' "$log" | sed -n '3p' | sed 's/^[[:space:]]*//')

  if [ $status -eq 124 ]; then
    echo "FAIL $name: not finished within $LIMIT s"
    failures=$((failures + 1))
  elif [ "$expected" = pass ] && grep -q 'No error found' "$log" && [ $status -eq 0 ]; then
    echo "ok   $name: no error, $states, $seconds s"
  elif [ "$expected" != pass ] && [ "$found" = "$expected" ]; then
    echo "ok   $name: counterexample as expected ($found), $states, $seconds s"
  else
    echo "FAIL $name: expected ${expected}, got '${found:-no error}' (status $status), see $log"
    failures=$((failures + 1))
  fi
}

# Message model, with and without mid-band stops
run_model cache_msg model/bat_cache_msg.m 's/^  STOPS    : true;/  STOPS    : true;/' pass
run_model cache_msg_nostop model/bat_cache_msg.m 's/^  STOPS    : true;/  STOPS    : false;/' pass

# Pipeline model: counts and the count limit, line ages, releases with lanes
# in a second set
ages='s/^  REFS_MAX : 2;/  REFS_MAX : 1;/;s/^  STAMP_M  : 1;/  STAMP_M  : 2;/'
sets='s/^  REFS_MAX : 2;/  REFS_MAX : 1;/;s/^  OTHER    : false;/  OTHER    : true;/'
run_model tag_pipe model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 0;/' pass
run_model tag_pipe_ages model/bat_tag_pipe.m "$ages" pass
run_model tag_pipe_sets model/bat_tag_pipe.m "$sets" pass

# Deliberate faults, each of which the model must catch
run_model tag_pipe_v1 model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 1;/' \
  "stage 1 took a use RAM word read while it was written"
run_model tag_pipe_v2 model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 2;/' \
  "R1 took a release RAM word read while it was written"
run_model tag_pipe_v3 model/bat_tag_pipe.m "$sets;s/^  VARIANT  : 0;/  VARIANT  : 3;/" \
  "a release arrived at a full release queue"
run_model tag_pipe_v4 model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 4;/' \
  "stage 1 misses a release after the stated time"
run_model tag_pipe_v5 model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 5;/' \
  "stage 1 took a view RAM word read while it was written"
run_model tag_pipe_v6 model/bat_tag_pipe.m 's/^  VARIANT  : 0;/  VARIANT  : 6;/' \
  "stage 1 decided on words not read in the cycle before"

echo "model: $failures failed"
[ $failures -eq 0 ]
