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
CLOCK_NAME = "clk"
CLOCK_PERIOD_PS = 2222.0
CLOCK_UNCERTAINTY_PS = 50.0
CHECKS = ("setup", "hold", "recovery", "removal")
TOLERANCE_PS = 0.002

# Warnings of the library load, each cell's SS and FF timing groups differ
KNOWN_WARNINGS = {"STA-1111", "STA-1140"}

NUMBER = r"-?\d+\.\d+"
SLACK_LINE = re.compile(rf"bat_slack (\w+) ({'|'.join(CHECKS)}) (?:({NUMBER}) (met|violated) (\S+)|none)$")
PORT_LINE = re.compile(r"bat_port (\w+) (max|min) (input|output) (\S+)$")
NETS_LINE = re.compile(r"bat_nets (\d+) unrouted (\d+)$")
UNROUTED_LINE = re.compile(r"bat_unrouted (\S+)$")
STAGE_LINE = re.compile(r"bat_stage (\w+)$")
CLOCK_LINE = re.compile(rf"bat_clock (\S+) period ({NUMBER})$")
SPEF_LINE = re.compile(r"bat_spef (\S+)$")
CONSTANT_LINE = re.compile(r"bat_constant output (\S+)$")
UNLOADED_LINE = re.compile(r"bat_unloaded (input|driver) (\S+)$")
EXTERNAL_LINE = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+(?:[\^v]\s+)?(input|output) external delay$")
NETWORK_LINE = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+clock network delay \((\w+)\)$")
LATENCY_MARK = re.compile(r"bat_latency (\w+)$")
LATENCY_LINE = re.compile(rf"^\s*({NUMBER})\s+({NUMBER}) latency$")
ANNOTATION_COUNT = re.compile(r"Found (\d+) (unannotated|partially unannotated) drivers\.$")
MESSAGE_LINE = re.compile(r"^\[(ERROR|WARNING|INFO|CRITICAL)\s+([A-Z]+-\d+)\]")
PLAIN_MESSAGE = re.compile(r"^\s*(Error|Warning|ERROR|WARNING)\b")
PREAMBLE_LINE = re.compile(r"^(source|read_liberty|read_db|read_sdc) (\S+)( \S+)*$")
REFERENCE_PIN = re.compile(r"-reference_pin \[get_pins \{([^}]*)\}\]")
DATA_PORT_LINE = re.compile(r"bat_data_port (input|output) (\S+)$")
SDC_DELAY = re.compile(r"^set_(input|output)_delay (-?\d+(?:\.\d+)?) .*-(min|max) .*\[get_ports \{([^}]*)\}\]$")
SDC_CLOCK = re.compile(r"^create_clock -name (\S+) -period (\S+) ")
SDC_UNCERTAINTY = re.compile(r"^set_clock_uncertainty (?:-(setup|hold) )?(\S+) (\S+)$")
DRC_VIOLATION = re.compile(r"^\s*violation type:")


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


def final_sdc(path, failures):
    text = read_text(path, failures)
    if text is None:
        return None, {}
    pins = set()
    delays = {}
    periods = []
    uncertainties = {}
    for line in text.splitlines():
        match = SDC_CLOCK.match(line)
        if match:
            periods.append((match.group(1), float(match.group(2))))
            continue
        match = SDC_UNCERTAINTY.match(line)
        if match:
            check, value, clock = match.groups()
            for kind in ((check,) if check else ("setup", "hold")):
                uncertainties[(clock, kind)] = float(value)
            continue
        if line.startswith(("set_input_delay", "set_output_delay")):
            match = REFERENCE_PIN.search(line)
            if not match:
                failures.append(f"{path}: port delay without a reference pin: {line}")
                continue
            pins.add(match.group(1))
            match = SDC_DELAY.match(line)
            if not match:
                failures.append(f"{path}: unparsed line: {line}")
                continue
            kind, value, delay, ports = match.groups()
            for port in ports.split():
                delays[(kind, delay, port)] = float(value)

    # Clock
    if periods != [(CLOCK_NAME, CLOCK_PERIOD_PS)]:
        failures.append(f"{path}: clocks {periods}, expected {CLOCK_NAME} at {CLOCK_PERIOD_PS} ps only")
    for kind in ("setup", "hold"):
        value = uncertainties.get((CLOCK_NAME, kind))
        if value is None or abs(value - CLOCK_UNCERTAINTY_PS) > TOLERANCE_PS:
            failures.append(f"{path}: {kind} uncertainty of {CLOCK_NAME} is {value}, "
                            f"expected {CLOCK_UNCERTAINTY_PS} ps")

    if len(pins) != 1:
        failures.append(f"{path}: {len(pins)} port reference pins, expected one")
        return None, delays
    return pins.pop(), delays


def check_port_delays(ports, delays, expected, failures):
    if not ports:
        failures.append("no data ports listed by the corner report")
    for kind, port in ports:
        for delay in ("max", "min"):
            value = delays.get((kind, delay, port))
            target = expected.get((kind, delay))
            if value is None:
                failures.append(f"final SDC: no {delay} delay on {kind} {port}")
            elif target is None or abs(value - target) > 0.1:
                failures.append(f"final SDC: {delay} delay of {kind} {port} is {value}, SDC gives {target}")


def shorten(names, count=5):
    return " ".join(names[:count]) + (" ..." if len(names) > count else "")


# =============================================================================
# Corner report
# =============================================================================
class CornerReport:
    def __init__(self):
        self.slacks = {}
        self.ports = []
        self.unloaded = set()
        self.floating = set()
        self.constant = set()
        self.nets = None
        self.unrouted = []
        self.stages = []
        self.clocks = []
        self.spef = []
        self.loaded = {}
        self.ends = 0
        self.latencies = {}
        self.external = {}
        self.through = []
        self.network = {}
        self.unannotated = {}
        self.unannotated_names = {"unannotated": [], "partially unannotated": []}


def parse_corners(path, failures):
    text = read_text(path, failures)
    report = CornerReport()
    if text is None:
        return report
    section = None
    port_key = None
    latency_corner = None
    annotation_kind = None
    for line in text.splitlines():
        # Any tool message outside the known library warnings fails
        match = MESSAGE_LINE.match(line)
        if match and match.group(2) not in KNOWN_WARNINGS:
            failures.append(f"{path}: {line}")
            continue
        if match or line.strip() == "":
            continue
        if PLAIN_MESSAGE.match(line):
            failures.append(f"{path}: {line}")
            continue

        if line.startswith("bat_"):
            section = None
            port_key = None
            latency_corner = None
            if report.ends:
                failures.append(f"{path}: line after the end mark: {line}")
            if line == "bat_annotation":
                section = "annotation"
                annotation_kind = None
                continue
            if line == "bat_annotation_end":
                continue
            if line == "bat_end":
                report.ends += 1
                continue
            match = SLACK_LINE.match(line)
            if match:
                corner, check, value, flag, endpoint = match.groups()
                if (corner, check) in report.slacks:
                    failures.append(f"{path}: second {check} slack at {corner}")
                report.slacks[(corner, check)] = (float(value), flag, endpoint) if value else None
                continue
            match = PORT_LINE.match(line)
            if match:
                section = "port"
                port_key = match.groups()
                if port_key in report.external:
                    failures.append(f"{path}: second report of {' '.join(port_key)}")
                report.external[port_key] = []
                report.network[port_key] = None
                continue
            match = LATENCY_MARK.match(line)
            if match:
                section = "latency"
                latency_corner = match.group(1)
                continue
            match = DATA_PORT_LINE.match(line)
            if match:
                report.ports.append(match.groups())
                continue
            match = UNLOADED_LINE.match(line)
            if match:
                kind, name = match.groups()
                (report.unloaded if kind == "input" else report.floating).add(name.replace("\\", ""))
                continue
            match = CONSTANT_LINE.match(line)
            if match:
                report.constant.add(match.group(1))
                continue
            match = NETS_LINE.match(line)
            if match:
                report.nets = (int(match.group(1)), int(match.group(2)))
                continue
            match = UNROUTED_LINE.match(line)
            if match:
                report.unrouted.append(match.group(1))
                continue
            match = STAGE_LINE.match(line)
            if match:
                report.stages.append(match.group(1))
                continue
            match = CLOCK_LINE.match(line)
            if match:
                report.clocks.append((match.group(1), float(match.group(2))))
                continue
            match = SPEF_LINE.match(line)
            if match:
                report.spef.append(match.group(1))
                continue
            failures.append(f"{path}: unparsed line: {line}")
        elif section == "annotation":
            match = ANNOTATION_COUNT.match(line)
            if match:
                annotation_kind = match.group(2)
                report.unannotated[annotation_kind] = int(match.group(1))
            elif annotation_kind and line.startswith(" "):
                report.unannotated_names[annotation_kind].append(line.strip())
            else:
                failures.append(f"{path}: unparsed line: {line}")
        elif section == "latency":
            # First range of the report, rise to rise
            match = LATENCY_LINE.match(line)
            if match and latency_corner not in report.latencies:
                report.latencies[latency_corner] = (float(match.group(1)), float(match.group(2)))
        elif section == "port":
            if "clock network delay" in line:
                match = NETWORK_LINE.match(line)
                if not match:
                    failures.append(f"{path}: unparsed line: {line}")
                    continue
                report.network[port_key] = (float(match.group(1)), match.group(3))
            elif "external delay" in line:
                match = EXTERNAL_LINE.match(line)
                if not match:
                    failures.append(f"{path}: unparsed line: {line}")
                    continue
                # A path from an input straight to an output shows both delays
                value, kind = float(match.group(1)), match.group(3)
                if kind == port_key[2]:
                    report.external[port_key].append((value, report.network[port_key]))
                else:
                    report.through.append((port_key, kind, value))
        else:
            match = PREAMBLE_LINE.match(line)
            if not match:
                failures.append(f"{path}: unparsed line: {line}")
            elif match.group(1) in ("read_db", "read_sdc"):
                report.loaded.setdefault(match.group(1), []).append(match.group(2))
    return report


def check_corners(report, path, corners, expected, files, failures):
    # One run of the script on the routed database of this folder
    if report.stages != ["6_final"]:
        failures.append(f"{path}: stage lines {report.stages}, expected one 6_final")
    if report.ends != 1:
        failures.append(f"{path}: {report.ends} end marks, the script did not run to its end once")
    for command, name in (("read_db", "odb"), ("read_sdc", "sdc")):
        loaded = report.loaded.get(command, [])
        if len(loaded) != 1 or os.path.realpath(loaded[0]) != os.path.realpath(files[name]):
            failures.append(f"{path}: {command} {loaded}, expected {files[name]}")
    if len(report.spef) != 1 or os.path.realpath(report.spef[0]) != os.path.realpath(files["spef"]):
        failures.append(f"{path}: parasitics {report.spef}, expected {files['spef']}")

    # Clock as the timer has it
    if report.clocks != [(CLOCK_NAME, CLOCK_PERIOD_PS)]:
        failures.append(f"{path}: timed clocks {report.clocks}, expected {CLOCK_NAME} at {CLOCK_PERIOD_PS} ps")

    # Parasitics, where a partly annotated driver is a net whose wires miss a pin
    for kind in ("unannotated", "partially unannotated"):
        if kind not in report.unannotated:
            failures.append(f"{path}: no count of {kind} drivers")
    names = report.unannotated_names["unannotated"]
    if len(names) != report.unannotated.get("unannotated", len(names)):
        failures.append(f"{path}: {len(names)} unannotated drivers listed, "
                        f"{report.unannotated['unannotated']} counted")
    unloaded = report.unloaded | report.floating
    loaded_drivers = [name for name in names if name.replace("\\", "") not in unloaded]
    if loaded_drivers:
        failures.append(f"{len(loaded_drivers)} drivers with loads and no parasitics: {shorten(loaded_drivers)}")
    partial = report.unannotated.get("partially unannotated", 0)
    if partial:
        shown = shorten(report.unannotated_names["partially unannotated"])
        failures.append(f"{partial} drivers whose parasitics miss a load (partly routed): {shown}")

    # Worst slack, the sign taken from the timer's own test
    for corner in corners:
        for check in CHECKS:
            if (corner, check) not in report.slacks:
                failures.append(f"{path}: no {check} slack at {corner}")
                continue
            value = report.slacks[(corner, check)]
            if value is None:
                failures.append(f"{check} at {corner}: no timed path")
                continue
            slack, flag, endpoint = value
            if flag == "violated" or slack < 0:
                failures.append(f"{check} at {corner}: slack {slack} ps ({flag}) at {endpoint}")

    # Port delays of every data port, signed as the timer prints them
    for corner in corners:
        if corner not in report.latencies:
            failures.append(f"{path}: no clock latency at {corner}")
        for delay in ("max", "min"):
            for kind in ("input", "output"):
                missing = []
                wrong = []
                unloaded = []
                constant = []
                for port_kind, port in report.ports:
                    if port_kind != kind:
                        continue
                    key = (corner, delay, kind, port)
                    found = report.external.get(key)
                    if found is None:
                        missing.append(port)
                        continue
                    if len(found) != 1:
                        if port in report.unloaded:
                            unloaded.append(port)
                        elif port in report.constant:
                            constant.append(port)
                        else:
                            missing.append(port)
                        continue
                    value, network = found[0]
                    target = expected.get((kind, delay))
                    target = None if target is None else (target if kind == "input" else -target)
                    if target is None or abs(value - target) > TOLERANCE_PS:
                        wrong.append(f"{port} {value}")
                    if network is None:
                        wrong.append(f"{port} without a clock latency")
                        continue
                    latency, mode = network
                    low, high = report.latencies.get(corner, (None, None))
                    if mode != "propagated":
                        wrong.append(f"{port} from an {mode} clock")
                    elif low is not None and not low - TOLERANCE_PS <= latency <= high + TOLERANCE_PS:
                        wrong.append(f"{port} from {latency} ps, outside the flop latency {low} to {high} ps")
                if missing:
                    failures.append(f"{corner} {delay} {kind} delay not read back on {len(missing)} "
                                    f"ports: {shorten(missing)}")
                if unloaded:
                    failures.append(f"{corner} {delay} {kind} delay not read back on {len(unloaded)} "
                                    f"ports without a load: {shorten(unloaded)}")
                if constant:
                    failures.append(f"{corner} {delay} {kind} delay not read back on {len(constant)} "
                                    f"ports driven by a tie cell: {shorten(constant)}")
                if wrong:
                    target = expected.get((kind, delay))
                    failures.append(f"{corner} {delay} {kind} delay wrong on {len(wrong)} ports "
                                    f"(SDC gives {target} ps): {shorten(wrong, 3)}")

    # The far end of a path from an input to an output
    wrong = []
    for (corner, delay, _, port), kind, value in report.through:
        target = expected.get((kind, delay))
        target = None if target is None else (target if kind == "input" else -target)
        if target is None or abs(value - target) > TOLERANCE_PS:
            wrong.append(f"{corner} {delay} {kind} {value} on the path of {port}")
    if wrong:
        failures.append(f"{len(wrong)} port delays wrong at the far end of a path: {shorten(wrong, 3)}")

    # Routing
    if report.nets is None:
        failures.append(f"{path}: no net count")
    elif report.nets[1] != 0 or report.unrouted:
        failures.append(f"{report.nets[1]} of {report.nets[0]} nets unrouted: {shorten(report.unrouted, 10)}")


def read_back(report, corners):
    counts = {}
    for (corner, delay, kind, port), found in report.external.items():
        if len(found) == 1:
            counts[(corner, delay, kind)] = counts.get((corner, delay, kind), 0) + 1
    return counts


# =============================================================================
# Routing reports
# =============================================================================
def check_drc_report(path, failures):
    text = read_text(path, failures)
    if text is None:
        return None
    violations = sum(1 for line in text.splitlines() if DRC_VIOLATION.match(line))
    if violations:
        failures.append(f"{path}: {violations} DRC violations")
    elif text.strip():
        failures.append(f"{path}: no violation counted in a report that is not empty")
    return violations


# =============================================================================
# One run
# =============================================================================
# Each step's files must be at least as new as those of the step before, so
# that the reports of a failed later run are never read with an older
# database.
def check_run_order(steps, failures):
    previous = None
    for step in steps:
        times = {}
        for path in step:
            if not os.path.exists(path):
                failures.append(f"missing report {path}")
            else:
                times[path] = os.path.getmtime(path)
        if previous and times:
            older = [path for path, time in times.items() if time < previous[1]]
            for path in older:
                failures.append(f"{path} is older than {previous[0]}, not from the same run")
        if times:
            newest = max(times, key=times.get)
            previous = (newest, times[newest])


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
    results = os.path.join(args.work, "results/asap7", args.unit, "base")
    corners = args.corners.split()
    files = {
        "grt": os.path.join(results, "5_1_grt.odb"),
        "drc": os.path.join(reports, "5_route_drc.rpt"),
        "route": os.path.join(logs, "5_2_route.json"),
        "odb": os.path.join(results, "6_final.odb"),
        "spef": os.path.join(results, "6_final.spef"),
        "sdc": os.path.join(results, "6_final.sdc"),
        "finish": os.path.join(logs, "6_report.json"),
        "corners": os.path.join(logs, "sta_corners.log"),
    }
    check_run_order([[files["grt"]], [files["drc"], files["route"]], [files["odb"]],
                     [files["spef"], files["sdc"], files["finish"]], [files["corners"]]], failures)

    # Routing
    route_keys = ["detailedroute__route__drc_errors", "detailedroute__flow__errors__count"]
    route = read_metrics(files["route"], route_keys, failures)
    for key in route_keys:
        if route.get(key, 0) != 0:
            failures.append(f"{files['route']}: {key} is {route[key]}")
    violations = check_drc_report(files["drc"], failures)

    # Area
    finish_keys = ["finish__design__instance__area", "finish__design__instance__utilization",
                   "finish__design__instance__count__macros"]
    finish = read_metrics(files["finish"], finish_keys, failures)

    # Timing per corner
    expected = sdc_delays(args.sdc, failures)
    pin, delays = final_sdc(files["sdc"], failures)
    report = parse_corners(files["corners"], failures)
    check_corners(report, files["corners"], corners, expected, files, failures)
    check_port_delays(report.ports, delays, expected, failures)

    print(f"unit {args.unit}")
    for key in finish_keys:
        if key in finish:
            print(f"  {key.split('__', 1)[1]:<34} {finish[key]}")
    print(f"  router DRC violations in the report {violations}")
    print(f"  clocks timed {report.clocks}")
    print(f"  unannotated drivers {report.unannotated}, inputs without a load {len(report.unloaded)}, "
          f"cell outputs without a load {len(report.floating)}, tied outputs {len(report.constant)}")
    for (corner, check), value in sorted(report.slacks.items()):
        if value:
            print(f"  {corner} {check:<8} worst slack {value[0]:>11.3f} ps {value[1]:<8} at {value[2]}")
        else:
            print(f"  {corner} {check:<8} no timed path")
    print(f"  port reference pin {pin}")
    inputs = sum(1 for kind, _ in report.ports if kind == "input")
    outputs = len(report.ports) - inputs
    print(f"  data ports {inputs} inputs and {outputs} outputs")
    for (corner, delay, kind), count in sorted(read_back(report, corners).items()):
        print(f"  {corner} {delay} {kind} delay read back on {count} ports")
    for corner, (low, high) in sorted(report.latencies.items()):
        print(f"  {corner} flop clock latency {low:.3f} to {high:.3f} ps")
    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS" if not failures else f"FAIL {len(failures)} problems")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
