#!/bin/bash
# =============================================================================
# check_pnr_faults.sh: plant one fault per copy of a layout, check each
# =============================================================================
# Usage: syn/check_pnr_faults.sh <unit> <work folder>
# The work folder must already hold a passing make pnr-check. Each fault is
# planted in a copy beside it, never in the folder itself.

set -u
unit=$1
clean=$2
results=results/asap7/$unit/base
logs=logs/asap7/$unit/base
status=0

# Fault copy and check
run_case() {
  local name=$1 expected=$2 rerun=$3 plant=$4
  local copy=${clean}_$name
  rm -rf "$copy"
  cp -a "$clean" "$copy"
  (cd "$copy/$unit" && $plant)
  if [ "$rerun" = yes ]; then
    make -s pnr-check UNIT="$unit" PNR_WORK="$copy" > "$copy/check.log" 2>&1
  else
    python3 syn/check_pnr.py --work "$copy/$unit" --design "$unit" > "$copy/check.log" 2>&1
  fi
  local rc=$?
  if [ $rc -ne 0 ] && grep -q -- "$expected" "$copy/check.log"; then
    echo "caught     $name: $(grep -m1 -- "$expected" "$copy/check.log")"
  else
    echo "NOT CAUGHT $name (exit $rc)"
    status=1
  fi
}

# =============================================================================
# Faults
# =============================================================================
drc_count() {
  sed -i 's/"detailedroute__route__drc_errors": 0/"detailedroute__route__drc_errors": 3/' $logs/5_2_route.json
}

missing_report() {
  rm $results/6_final.sdc
}

garbled_line() {
  sed -i '0,/^bat_slack WC setup/s//bat_slack WC setup x/' $logs/sta_corners.log
}

timer_error() {
  sed -i '0,/^bat_nets/s//[ERROR STA-0000] planted\n&/' $logs/sta_corners.log
}

unrouted_net() {
  cat > unroute.tcl <<EOF
read_db $results/6_final.odb
foreach net [[ord::get_db_block] getNets] {
  if { ![\$net isSpecial] && [\$net getWire] != "NULL" && [llength [\$net getITerms]] > 1 } {
    puts "unrouted [\$net getName]"
    odb::dbWire_destroy [\$net getWire]
    break
  }
}
write_db $results/6_final.odb
EOF
  openroad -no_init -exit -no_splash unroute.tcl > unroute.log 2>&1
}

negative_slack() {
  echo 'set_clock_uncertainty -setup 2500 [get_clocks clk]' >> $results/6_final.sdc
}

port_without_delay() {
  sed -i '0,/^set_input_delay .*-min/{/^set_input_delay .*-min/d}' $results/6_final.sdc
}

run_case drc "DRC count 3" no drc_count
run_case report "missing report" no missing_report
run_case garbled "unparsed line" no garbled_line
run_case error "timer error" no timer_error
run_case unrouted "nets unrouted" yes unrouted_net
run_case slack "setup at WC: slack -" yes negative_slack
run_case nodelay "min delay not 111.1 ps in the SDC on 1 ports" yes port_without_delay
exit $status
