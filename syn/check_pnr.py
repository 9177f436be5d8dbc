#!/usr/bin/env python3
# =============================================================================
# check_pnr.py: pass or fail a routed unit from the flow reports
# =============================================================================

import argparse
import json
import os
import re
import sys

# Pass criteria, fixed here rather than read from the files under test
CLOCK = ("clk", 2222.0)
CORNERS = ("WC", "BC")
CHECKS = ("setup", "recovery", "hold", "removal")
# The output minimum is minus the input minimum, so that the units' hold
# budgets add up (Synthesis Timing, section 2.1)
PORT_DELAY = {
    ("input", "max"): 666.6,
    ("input", "min"): 111.1,
    ("output", "max"): 666.6,
    ("output", "min"): -111.1,
}
TOLERANCE = 0.01

NUMBER = r"-?\d+(?:\.\d+)?"
CLOCK_LINE = re.compile(rf"bat_clock (\S+) ({NUMBER})$")
PORT_LINE = re.compile(r"bat_port (input|output) (\S+) (timed|unloaded|tied)$")
SLACK_LINE = re.compile(rf"bat_slack (\w+) (\w+) (?:({NUMBER}) (\S+)|none)$")
PATH_LINE = re.compile(r"bat_path (\w+) (max|min) (input|output) (\S+)$")
UNROUTED_LINE = re.compile(r"bat_unrouted (\S+)$")
NETS_LINE = re.compile(r"bat_nets (\d+) unrouted (\d+)$")
EXTERNAL_LINE = re.compile(rf"^\s*({NUMBER})\s+{NUMBER}\s+(?:[\^v]\s+)?(input|output) external delay$")
ERROR_LINE = re.compile(r"^\s*(\[(ERROR|CRITICAL)\b|Error\b|ERROR\b)")
SDC_DELAY = re.compile(rf"^set_(input|output)_delay ({NUMBER}) .*-(min|max) .*\[get_ports \{{([^}}]*)\}}\]$")
DRC_VIOLATION = re.compile(r"^\s*violation type:")


def read(path, failures):
    if not os.path.isfile(path):
        failures.append(f"missing report {path}")
        return ""
    with open(path) as handle:
        return handle.read()


def shorten(names, count=5):
    return " ".join(names[:count]) + (" ..." if len(names) > count else "")


# =============================================================================
# Timer log
# =============================================================================
def parse_log(path, failures):
    log = {"clocks": [], "ports": {}, "slacks": {}, "external": {}, "unrouted": [], "nets": None, "end": 0}
    path_key = None
    for line in read(path, failures).splitlines():
        if ERROR_LINE.match(line):
            failures.append(f"timer error: {line.strip()}")
        elif line.startswith("bat_"):
            path_key = None
            if line == "bat_end":
                log["end"] += 1
            elif match := CLOCK_LINE.match(line):
                log["clocks"].append((match[1], float(match[2])))
            elif match := PORT_LINE.match(line):
                log["ports"][(match[1], match[2])] = match[3]
            elif match := SLACK_LINE.match(line):
                log["slacks"][(match[1], match[2])] = (float(match[3]), match[4]) if match[3] else None
            elif match := PATH_LINE.match(line):
                path_key = match.groups()
                log["external"][path_key] = []
            elif match := UNROUTED_LINE.match(line):
                log["unrouted"].append(match[1])
            elif match := NETS_LINE.match(line):
                log["nets"] = (int(match[1]), int(match[2]))
            else:
                failures.append(f"unparsed line in {path}: {line}")
        elif path_key and "external delay" in line:
            # A path from an input to an output shows the delays of both ports
            match = EXTERNAL_LINE.match(line)
            if not match:
                failures.append(f"unparsed line in {path}: {line}")
            elif match[2] == path_key[2]:
                log["external"][path_key].append(float(match[1]))
    if log["end"] != 1:
        failures.append(f"{path}: the timing script did not run to its end")
    return log


# =============================================================================
# Pass criteria
# =============================================================================
def check_timing(log, failures):
    if log["clocks"] != [CLOCK]:
        failures.append(f"timed clocks {log['clocks']}, expected {CLOCK[0]} at {CLOCK[1]} ps")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in log["slacks"]:
                failures.append(f"no {check} slack at {corner}")
            elif log["slacks"][(corner, check)] is None:
                failures.append(f"{check} at {corner}: no timed path")
            elif log["slacks"][(corner, check)][0] < 0:
                failures.append(f"{check} at {corner}: slack %.3f ps at %s" % log["slacks"][(corner, check)])


def check_ports(log, sdc, failures):
    if not log["ports"]:
        failures.append("no ports listed by the timer")
    wrong = {}
    for (kind, port), state in sorted(log["ports"].items()):
        for delay in ("max", "min"):
            value = PORT_DELAY[(kind, delay)]
            set_value = sdc.get((kind, delay, port))
            if set_value is None or abs(set_value - value) > TOLERANCE:
                wrong.setdefault(f"{kind} {delay} delay not {value} ps in the SDC", []).append(
                    f"{port} ({'unset' if set_value is None else set_value})")
            target = value if kind == "input" else -value
            for corner in CORNERS if state == "timed" else ():
                found = log["external"].get((corner, delay, kind, port))
                if not found or len(found) > 1:
                    wrong.setdefault(f"{kind} {delay} delay not read back once at {corner}", []).append(port)
                elif abs(found[0] - target) > TOLERANCE:
                    wrong.setdefault(f"{kind} {delay} delay not {target} ps at {corner}", []).append(f"{port} ({found[0]})")
    for message, ports in wrong.items():
        failures.append(f"{message} on {len(ports)} ports: {shorten(ports)}")


def read_sdc(path, failures):
    delays = {}
    for line in read(path, failures).splitlines():
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = SDC_DELAY.match(line)
            if not match:
                failures.append(f"unparsed line in {path}: {line}")
                continue
            for port in match[4].split():
                delays[(match[1], match[3], port)] = float(match[2])
    return delays


def check_routing(log, drc_path, route_path, failures):
    if log["nets"] is None:
        failures.append("no net count from the timer")
    elif log["nets"][1] or log["unrouted"]:
        failures.append(f"{log['nets'][1]} of {log['nets'][0]} nets unrouted: {shorten(log['unrouted'])}")
    text = read(drc_path, failures)
    violations = sum(1 for line in text.splitlines() if DRC_VIOLATION.match(line))
    if violations:
        failures.append(f"{drc_path}: {violations} DRC violations")
    elif text.strip():
        failures.append(f"{drc_path}: no violation counted in a report that is not empty")
    try:
        count = json.loads(read(route_path, failures) or "{}").get("detailedroute__route__drc_errors")
    except json.JSONDecodeError as error:
        count = f"unreadable ({error})"
    if count != 0:
        failures.append(f"{route_path}: router DRC count {count}")
    return violations


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="flow work folder of the unit")
    parser.add_argument("--design", required=True, help="design nickname in the work folder")
    args = parser.parse_args()

    def path(kind, name):
        return os.path.join(args.work, kind, "asap7", args.design, "base", name)

    failures = []
    log = parse_log(path("logs", "sta_corners.log"), failures)
    check_timing(log, failures)
    check_ports(log, read_sdc(path("results", "6_final.sdc"), failures), failures)
    violations = check_routing(log, path("reports", "5_route_drc.rpt"), path("logs", "5_2_route.json"), failures)

    print(f"design {args.design}")
    print(f"  router DRC violations {violations}, nets and unrouted {log['nets']}")
    for (corner, check), value in sorted(log["slacks"].items()):
        print(f"  {corner} {check:<8} " + ("worst slack %10.3f ps at %s" % value if value else "no timed path"))
    for kind, state in (("input", "timed"), ("output", "timed"), ("input", "unloaded"), ("output", "tied")):
        names = [port for (port_kind, port), port_state in sorted(log["ports"].items())
                 if (port_kind, port_state) == (kind, state)]
        print(f"  {kind}s {state} {len(names)}" + (f": {' '.join(names)}" if names and state != "timed" else ""))
    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS" if not failures else f"FAIL {len(failures)} problems")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
