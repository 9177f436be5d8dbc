#!/usr/bin/env python3
# =============================================================================
# check_pnr.py: pass or fail a routed unit from the flow reports
# =============================================================================

import argparse
import json
import os
import re
import sys

SLACK_LINE = re.compile(r"bat_slack (\w+) (setup|hold) (?:(-?\d+\.\d) (\S+)|none)$")
PORT_LINE = re.compile(r"bat_port (\w+) (max|min) (input|output) (\S*)$")
NETS_LINE = re.compile(r"bat_nets (\d+) unrouted (\d+)$")
UNROUTED_LINE = re.compile(r"bat_unrouted (\S+)$")
STAGE_LINE = re.compile(r"bat_stage (\w+)$")
EXTERNAL_LINE = re.compile(r"^\s*(-?\d+\.\d)\s+(-?\d+\.\d)\s+(?:[\^v]\s+)?(input|output) external delay$")
NETWORK_LINE = re.compile(r"^\s*(-?\d+\.\d)\s+(-?\d+\.\d)\s+clock network delay \((\w+)\)$")
LATENCY_MARK = re.compile(r"bat_latency (\w+)$")
LATENCY_LINE = re.compile(r"^\s*(-?\d+\.\d)\s+(-?\d+\.\d) latency$")
REFERENCE_PIN = re.compile(r"-reference_pin \[get_pins \{([^}]*)\}\]")


def read_text(path, failures):
    if not os.path.exists(path):
        failures.append(f"missing report {path}")
        return None
    with open(path) as handle:
        return handle.read()


def read_metrics(path, keys, failures):
    text = read_text(path, failures)
    if text is None:
        return {}
    metrics = json.loads(text)
    values = {}
    for key in keys:
        if key not in metrics or not isinstance(metrics[key], (int, float)):
            failures.append(f"{path}: no numeric {key}")
        else:
            values[key] = metrics[key]
    return values


def sdc_delays(path, failures):
    text = read_text(path, failures) or ""
    names = ("clk_period", "in_max_pct", "in_min_pct", "out_max_pct", "out_min_pct")
    found = dict(re.findall(r"^set (\w+)\s+(\S+)\s*$", text, re.M))
    if any(name not in found for name in names):
        failures.append(f"{path}: port delay settings not found")
        return {}
    period = float(found["clk_period"])
    return {
        ("input", "max"): period * float(found["in_max_pct"]),
        ("input", "min"): period * float(found["in_min_pct"]),
        ("output", "max"): period * float(found["out_max_pct"]),
        ("output", "min"): period * float(found["out_min_pct"]),
    }


def reference_pin(path, failures):
    text = read_text(path, failures)
    if text is None:
        return None
    pins = set()
    for line in text.splitlines():
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = REFERENCE_PIN.search(line)
            if not match:
                failures.append(f"{path}: port delay without a reference pin: {line}")
                continue
            pins.add(match.group(1))
    if len(pins) != 1:
        failures.append(f"{path}: {len(pins)} port reference pins, expected one")
        return None
    return pins.pop()


# =============================================================================
# Corner report
# =============================================================================
def check_corners(path, corners, expected, failures):
    text = read_text(path, failures)
    if text is None:
        return {}, {}, {}
    slacks = {}
    nets = None
    section = None
    network = None
    latency_corner = None
    latencies = {}
    references = {}
    seen_delays = set()
    unrouted = []
    for line in text.splitlines():
        if line.startswith("bat_"):
            section = None
            latency_corner = None
            match = SLACK_LINE.match(line)
            if match:
                corner, check, value, endpoint = match.groups()
                slacks[(corner, check)] = (float(value), endpoint) if value else None
                continue
            match = PORT_LINE.match(line)
            if match:
                section = match.groups()
                network = None
                if not section[3]:
                    failures.append(f"{path}: no timed {section[2]} port")
                continue
            match = LATENCY_MARK.match(line)
            if match:
                latency_corner = match.group(1)
                continue
            match = NETS_LINE.match(line)
            if match:
                nets = (int(match.group(1)), int(match.group(2)))
                continue
            match = UNROUTED_LINE.match(line)
            if match:
                unrouted.append(match.group(1))
                continue
            match = STAGE_LINE.match(line)
            if match:
                if match.group(1) != "6_final":
                    failures.append(f"{path}: reports stage {match.group(1)}, not the routed design")
                continue
            failures.append(f"{path}: unparsed line: {line}")
        elif latency_corner:
            # First range of the report, rise to rise
            match = LATENCY_LINE.match(line)
            if match and latency_corner not in latencies:
                latencies[latency_corner] = (float(match.group(1)), float(match.group(2)))
        elif section and "clock network delay" in line:
            match = NETWORK_LINE.match(line)
            if not match:
                failures.append(f"{path}: unparsed line: {line}")
                continue
            network = (float(match.group(1)), match.group(3))
        elif section and "external delay" in line:
            match = EXTERNAL_LINE.match(line)
            corner, delay, kind, port = section
            if not match or match.group(3) != kind:
                failures.append(f"{path}: unparsed line: {line}")
                continue
            value = abs(float(match.group(1)))
            target = expected.get((kind, delay))
            if target is None or abs(value - target) > 0.1:
                failures.append(f"{corner} {delay} {kind} delay of {port} is {value}, SDC gives {target}")
            if network is None:
                failures.append(f"{corner} {delay} {kind} delay of {port}: no clock latency read")
            else:
                references[(corner, delay, kind)] = network
            seen_delays.add((corner, delay, kind))

    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                failures.append(f"{path}: no {check} slack at {corner}")
            elif slacks[(corner, check)] is None:
                failures.append(f"{check} at {corner}: no timed path")
            elif slacks[(corner, check)][0] < 0:
                value, endpoint = slacks[(corner, check)]
                failures.append(f"{check} at {corner}: slack {value} ps at {endpoint}")
        if corner not in latencies:
            failures.append(f"{path}: no clock latency at {corner}")
        for delay in ("max", "min"):
            for kind in ("input", "output"):
                if (corner, delay, kind) not in seen_delays:
                    failures.append(f"{path}: no {delay} {kind} delay read at {corner}")
                reference = references.get((corner, delay, kind))
                if reference is None or corner not in latencies:
                    continue
                value, mode = reference
                low, high = latencies[corner]
                if mode != "propagated":
                    failures.append(f"{corner} {delay} {kind} delay starts from an {mode} clock")
                elif not low - 0.1 <= value <= high + 0.1:
                    failures.append(f"{corner} {delay} {kind} delay starts {value} ps after the clock, "
                                    f"outside the flop latency of {low} to {high} ps")
    if nets is None:
        failures.append(f"{path}: no net count")
    elif nets[1] != 0 or unrouted:
        shown = " ".join(unrouted[:10]) + (" ..." if len(unrouted) > 10 else "")
        failures.append(f"{nets[1]} of {nets[0]} nets unrouted: {shown}")
    return slacks, latencies, references


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="flow work folder of the unit")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--sdc", default="syn/constraint.sdc")
    parser.add_argument("--corners", default="WC BC")
    args = parser.parse_args()

    failures = []
    logs = os.path.join(args.work, "logs/asap7", args.unit, "base")
    reports = os.path.join(args.work, "reports/asap7", args.unit, "base")
    corners = args.corners.split()

    # Routing
    route = read_metrics(os.path.join(logs, "5_2_route.json"),
                         ["detailedroute__route__drc_errors"], failures)
    if route.get("detailedroute__route__drc_errors", 0) != 0:
        failures.append(f"{route['detailedroute__route__drc_errors']} router DRC violations")
    read_text(os.path.join(reports, "5_route_drc.rpt"), failures)

    # Area
    finish_keys = ["finish__design__instance__area", "finish__design__instance__utilization",
                   "finish__design__instance__count__macros"]
    finish = read_metrics(os.path.join(logs, "6_report.json"), finish_keys, failures)

    # Timing per corner
    expected = sdc_delays(args.sdc, failures)
    results = os.path.join(args.work, "results/asap7", args.unit, "base")
    pin = reference_pin(os.path.join(results, "6_final.sdc"), failures)
    slacks, latencies, references = check_corners(os.path.join(logs, "sta_corners.log"), corners,
                                                  expected, failures)

    print(f"unit {args.unit}")
    for key in finish_keys:
        if key in finish:
            print(f"  {key.split('__', 1)[1]:<34} {finish[key]}")
    for (corner, check), value in sorted(slacks.items()):
        if value:
            print(f"  {corner} {check:<5} worst slack {value[0]:>8.1f} ps at {value[1]}")
    print(f"  port reference pin {pin}")
    for corner, (low, high) in sorted(latencies.items()):
        print(f"  {corner} flop clock latency {low:.1f} to {high:.1f} ps")
    for (corner, delay, kind), (value, mode) in sorted(references.items()):
        print(f"  {corner} {delay} {kind} delay from the clock at {value:.1f} ps ({mode})")
    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS" if not failures else f"FAIL {len(failures)} problems")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
