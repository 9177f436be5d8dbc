#!/usr/bin/env bash
# =============================================================================
# elapsed.sh: run one step and print its start and end times
# =============================================================================
# Times are seconds since BAT_CLOCK_START (epoch seconds), which .ci/run sets,
# else since the step began
label=$1
shift

started=$(date +%s)
origin=${BAT_CLOCK_START:-$started}
origin=${origin%%.*}

"$@"
status=$?

ended=$(date +%s)
echo "$label: exit $status after $((ended - started)) s, from $((started - origin)) s to $((ended - origin)) s"
exit "$status"
