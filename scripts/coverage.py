#!/usr/bin/env python3
# =============================================================================
# coverage.py: merge and check the coverage data of make test
# =============================================================================

import argparse
import glob
import os
import re
import subprocess
import sys

TESTS_LIST = "dv/tests.list"
KNOWN_LIST = "dv/coverage_known.list"
WAIVERS = "dv/coverage_waivers.vlt"
DATA = "build/cov/data"
WORK = "build/cov"
TARGET = 90.0
LCOV_RC = ["--rc", "branch_coverage=1"]


def fail(message):
    sys.exit(f"coverage: FAIL, {message}")


def tool(command):
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0:
        fail(f"{' '.join(command[:2])} returned {result.returncode}\n{result.stdout}")
    return result.stdout


def read_rows(path):
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path) as handle:
        lines = [line.split("#", 1)[0].split() for line in handle]
    return [fields for fields in lines if fields]


# =============================================================================
# Tracefile written by lcov, one record per source file
# =============================================================================
def read_tracefile(path):
    units, current = {}, None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            key, _, value = line.strip().partition(":")
            if key == "SF":
                current = units.setdefault(value, {})
            elif key in ("LF", "LH", "BRF", "BRH") and current is not None:
                current[key] = int(value)
            elif key not in ("TN", "DA", "BRDA", "FNF", "FNH", "VER", "end_of_record"):
                fail(f"{path}:{number} unparsed line: {line.strip()}")
    return units


# =============================================================================
# User points in the merged data file, summed over instances
# =============================================================================
def read_cover_points(path):
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                fail(f"{path}:{number} unparsed line")
            fields = dict(item.split("\002", 1) for item in match.group(1).split("\001")[1:])
            if fields.get("t") == "user":
                name = f"{os.path.basename(fields['f'])[:-3]}.{fields['o']}"
                points[name] = points.get(name, 0) + int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", default="", help="subset of run names")
    parser.add_argument("--left-out", default="", help="tests built without coverage")
    args = parser.parse_args()

    # Data files of the selected runs
    runs = {fields[0]: fields[1] for fields in read_rows(TESTS_LIST)}
    unknown = [name for name in args.runs.split() if name not in runs]
    unknown += [test for test in args.left_out.split() if test not in runs.values()]
    if unknown:
        fail(f"unknown run or test names {unknown}")
    left_out = sorted(name for name, test in runs.items() if test in args.left_out.split())
    wanted = [name for name in args.runs.split() or runs if name not in left_out]
    print(f"left out, built without coverage: {len(left_out)} runs of "
          f"{', '.join(sorted(set(args.left_out.split())))}")
    problems = []
    for name in wanted:
        data = f"{DATA}/{name}.dat"
        binary = f"build/{runs[name]}/Vtb"
        if not os.path.exists(data):
            problems.append(f"run {name}: no data file {data}")
        elif not os.path.exists(binary):
            problems.append(f"run {name}: no test binary {binary}")
        elif os.path.getmtime(data) < os.path.getmtime(binary):
            problems.append(f"run {name}: {data} is older than {binary}")

    # Merge, tracefile and HTML from verilator_coverage, lcov and genhtml
    found = [f"{DATA}/{name}.dat" for name in wanted if os.path.exists(f"{DATA}/{name}.dat")]
    if not found:
        fail("no coverage data files")
    merged, info, units_info = f"{WORK}/merged.dat", f"{WORK}/merged.info", f"{WORK}/rtl.info"
    for path in (merged, info, units_info):
        if os.path.exists(path):
            os.remove(path)

    # Each test top names its instances differently, so the hierarchy key is
    # dropped before the merge to sum a point over every test that holds it
    os.makedirs(f"{WORK}/flat", exist_ok=True)
    flat = []
    for path in found:
        flat.append(f"{WORK}/flat/{os.path.basename(path)}")
        with open(path, errors="replace") as source, open(flat[-1], "w") as target:
            target.write(re.sub("\001h\002[^'\001]*", "", source.read()))
    tool(["verilator_coverage", "--write", merged, *flat])
    tool(["verilator_coverage", "--write-info", info, merged])
    tool(["lcov", *LCOV_RC, "--extract", info, "rtl/*", "--output-file", units_info])
    tool(["genhtml", *LCOV_RC, "--quiet", "--output-directory", f"{WORK}/html", units_info])
    print(tool(["lcov", *LCOV_RC, "--list", units_info]).rstrip())

    # Expected units, the RTL files not turned off whole in the waivers
    with open(WAIVERS) as handle:
        waived = set(re.findall(r'^coverage_off -file "(rtl/[^"*]+)"\s*$', handle.read(), re.M))
    expected = sorted(set(glob.glob("rtl/*.sv")) - waived)
    known = {fields[0]: " ".join(fields[1:]) for fields in read_rows(KNOWN_LIST)}

    # Per-unit table
    units = read_tracefile(units_info)
    print(f"\n{'unit':<24} {'lines':>11} {'line %':>7} {'branches':>11} {'branch %':>8}")
    for unit in expected:
        if unit not in units:
            if unit in known:
                print(f"KNOWN {unit}: {known[unit]}")
            elif not args.runs.split():
                problems.append(f"{unit}: no coverage points in the data")
            continue
        record = units[unit]
        lines = 100.0 * record["LH"] / record["LF"] if record.get("LF") else 100.0
        branches = 100.0 * record["BRH"] / record["BRF"] if record.get("BRF") else 100.0
        print(f"{os.path.basename(unit):<24} {record.get('LH', 0):>5}/{record.get('LF', 0):<5} "
              f"{lines:>7.1f} {record.get('BRH', 0):>5}/{record.get('BRF', 0):<5} "
              f"{branches:>8.1f}")
        if min(lines, branches) < TARGET:
            if unit in known:
                print(f"KNOWN {unit}: {known[unit]}")
            else:
                problems.append(f"{unit}: lines {lines:.1f}%, branches {branches:.1f}%, "
                                f"target {TARGET:.0f}%")

    # Cover points
    points = read_cover_points(merged)
    missed = sorted(name for name, count in points.items() if count == 0)
    print(f"\ncover points hit: {len(points) - len(missed)} of {len(points)}")
    for name in sorted(points):
        print(f"  {points[name]:>10}  {name}")
    for name in missed:
        if name in known:
            print(f"KNOWN {name}: {known[name]}")
        else:
            problems.append(f"cover point {name} never hit")
    if not args.runs.split():
        for name in sorted(set(known) - set(points) - set(expected)):
            problems.append(f"{KNOWN_LIST} names {name}, which is no unit or cover point")

    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: {'FAIL' if problems else 'PASS'}, {len(found)} data files, "
          f"report {WORK}/html/index.html")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
