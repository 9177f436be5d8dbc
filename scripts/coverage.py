#!/usr/bin/env python3
# =============================================================================
# coverage.py: line and branch coverage of the test list
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

TESTS_LIST = "dv/tests.list"
KNOWN_LIST = "dv/known_issues.list"
WAIVERS = "dv/coverage_waivers"
WORK = "build/cov"
TARGET = 90.0
RUN_TIMEOUT = int(os.environ.get("COV_TIMEOUT", "900"))

VERILATOR_FLAGS = [
    "--cc", "--exe", "--build", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O2", "--prefix", "Vtb", "-o", "Vtb", "rtl/bat_lint_waivers.vlt",
    "--coverage-line", "--coverage-user",
]

# =============================================================================
# Coverage dump hook
# =============================================================================
# Two of the benches never call final(), so the counters are also written on a
# fixed cycle period and the file is overwritten each time.
DUMP_SV = """\
// =============================================================================
// bat_cov_dump.sv: periodic coverage file writer
// =============================================================================

module bat_cov_dump #(
    parameter int unsigned PERIOD_LOG2 = 16
) (
    input logic clk
);

  import "DPI-C" context function void bat_cov_write();

  logic [PERIOD_LOG2-1:0] cycles = '0;

  always @(posedge clk) begin
    cycles <= cycles + 1'b1;
    if (&cycles) bat_cov_write();
  end

  final bat_cov_write();

endmodule

bind {top} bat_cov_dump #(.PERIOD_LOG2({period})) u_bat_cov_dump (.clk(clk));
"""

DUMP_CPP = """\
// =============================================================================
// bat_cov_dump.cpp: coverage file writer called from the model
// =============================================================================

#include <cstdlib>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_syms.h"

extern "C" void bat_cov_write() {
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  const char* path = std::getenv("BAT_COV_FILE");
  scope->symsp()->_vm_contextp__->coveragep()->write(path ? path : "coverage.dat");
}
"""


# Line counters inside checker functions make Verilator see a side effect in
# the assertion, so the benches and checkers carry no line points at all.
DUMP_VLT = """\
`verilator_config
coverage_off -file "dv/*"
coverage_off -file "*/bat_cov_dump.sv"
"""


# =============================================================================
# Lists
# =============================================================================
def read_rows(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append(line.split())
    return rows


def read_waivers():
    if not os.path.exists(WAIVERS):
        sys.exit(f"coverage: {WAIVERS} is missing")
    files, lines, runs = {}, {}, {}
    with open(WAIVERS) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                sys.exit(f"coverage: {WAIVERS}:{number} needs a kind, a target and a reason")
            kind, target, reason = fields
            if kind == "file":
                files[target] = reason
            elif kind == "lines":
                match = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?", target)
                if not match:
                    sys.exit(f"coverage: {WAIVERS}:{number} bad line range {target}")
                first = int(match.group(2))
                last = int(match.group(3) or first)
                for line in range(first, last + 1):
                    lines[(match.group(1), line)] = reason
            elif kind in ("run", "test"):
                runs[(kind, target)] = reason
            else:
                sys.exit(f"coverage: {WAIVERS}:{number} unknown kind {kind}")
    return files, lines, runs


def test_file(test):
    for candidate in (f"dv/unit/{test}/test.f", f"dv/top/{test}/test.f"):
        if os.path.exists(candidate):
            return candidate
    return None


def top_module(path):
    with open(path) as handle:
        words = shlex.split(handle.read(), comments=True)
    for index, word in enumerate(words[:-1]):
        if word == "--top-module":
            return words[index + 1]
    return None


# Include paths in test.f are relative to build/<test>, one level above ours.
def include_flags(path):
    with open(path) as handle:
        folders = re.findall(r"-I\.\./\.\./(\S+)", handle.read())
    flags = []
    for folder in folders:
        flags += ["-CFLAGS", f"-I{os.path.abspath(folder)}"]
    return flags


# =============================================================================
# Build and run
# =============================================================================
def build(test, period):
    started = time.time()
    folder = f"{WORK}/{test}"
    os.makedirs(folder, exist_ok=True)
    log = f"{folder}/build.log"
    testf = test_file(test)
    top = top_module(testf) if testf else None
    if not top:
        return test, f"no test.f or --top-module for {test}", 0.0
    with open(f"{folder}/bat_cov_dump.sv", "w") as handle:
        handle.write(DUMP_SV.format(top=top, period=period))
    with open(f"{folder}/bat_cov_dump.cpp", "w") as handle:
        handle.write(DUMP_CPP)
    with open(f"{folder}/bat_cov.vlt", "w") as handle:
        handle.write(DUMP_VLT)
    command = ["verilator", *VERILATOR_FLAGS, "-j", "2", "-Mdir", folder, "-f", testf,
               *include_flags(testf),
               f"{folder}/bat_cov.vlt", f"{folder}/bat_cov_dump.sv", f"{folder}/bat_cov_dump.cpp"]
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    reason = None if result.returncode == 0 else f"build failed, log {log}"
    return test, reason, time.time() - started


def run(name, test, plusargs):
    seed = "1"
    for arg in plusargs:
        match = re.fullmatch(r"\+seed=(\d+)", arg)
        if match:
            seed = match.group(1)
    if not any(arg.startswith("+seed=") for arg in plusargs):
        plusargs = plusargs + [f"+seed={seed}"]
    data = os.path.abspath(f"{WORK}/data/{name}.dat")
    if os.path.exists(data):
        os.remove(data)
    command = [f"{WORK}/{test}/Vtb", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += plusargs
    log = f"{WORK}/data/{name}.log"
    started = time.time()
    environment = dict(os.environ, BAT_COV_FILE=data)
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=RUN_TIMEOUT, env=environment)
        output, reason = result.stdout, None
        if result.returncode != 0:
            reason = f"exit code {result.returncode}"
        elif re.search(r"\bFAIL\b", output) or not re.search(r"\bPASS\b", output):
            reason = "no PASS line"
    except subprocess.TimeoutExpired:
        output, reason = "", f"wall-clock time-out after {RUN_TIMEOUT} s"
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    if not os.path.exists(data):
        reason = (reason + ", " if reason else "") + "no coverage file written"
    return name, reason, time.time() - started


# =============================================================================
# Coverage data
# =============================================================================
def parse_points(path):
    points = {}
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", line)
            if not match:
                sys.exit(f"coverage: {path}:{number} unparsed line")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            kind = fields.get("page", "").split("/", 1)[0]
            identity = (fields.get("f"), fields.get("l"), fields.get("n"), kind, fields.get("o"),
                        fields.get("S", fields.get("l")))
            points[identity] = points.get(identity, 0) + int(match.group(2))
    return points


def span_lines(span):
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.extend(range(int(first), int(last or first) + 1))
    return lines


def summarize(points, units, waived_lines):
    table = {}
    for unit in units:
        table[unit] = {"lines": {}, "branches": {}}
    for (path, line, column, kind, comment, span), count in points.items():
        if path not in table:
            continue
        entry = table[path]
        if kind == "v_line":
            for number in span_lines(span):
                if (path, number) in waived_lines:
                    continue
                entry["lines"][number] = entry["lines"].get(number, True) and count > 0
        elif kind == "v_branch":
            if (path, int(line)) in waived_lines:
                continue
            entry["branches"][(int(line), column, comment)] = count > 0
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--runs", default="", help="subset of run names")
    parser.add_argument("--report-only", action="store_true", help="reuse build/cov/data")
    args = parser.parse_args()
    started = time.time()

    waived_files, waived_lines, waived_runs = read_waivers()
    known = {row[0] for row in read_rows(KNOWN_LIST)}
    runs = [(row[0], row[1], row[2:]) for row in read_rows(TESTS_LIST)]
    names = {name for name, _, _ in runs}
    for kind, target in waived_runs:
        if target not in (names if kind == "run" else {test for _, test, _ in runs}):
            sys.exit(f"coverage: {WAIVERS} leaves out unknown {kind} {target}")
    if args.runs.split():
        wanted = args.runs.split()
        missing = [name for name in wanted if name not in names]
        if missing:
            sys.exit(f"coverage: unknown run names {missing}")
        runs = [row for row in runs if row[0] in wanted]
    else:
        runs = [row for row in runs
                if ("run", row[0]) not in waived_runs and ("test", row[1]) not in waived_runs]
    failures = []

    # Builds
    if not args.report_only:
        os.makedirs(f"{WORK}/data", exist_ok=True)
        for stale in glob.glob(f"{WORK}/data/*"):
            os.remove(stale)
        tests = sorted({test for _, test, _ in runs})
        builds = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
        simulations = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs * 2)
        jobs = {builds.submit(build, test, 18 if "dv/top/" in (test_file(test) or "") else 12): test
                for test in tests}
        started_runs = []
        for job in concurrent.futures.as_completed(jobs):
            test, reason, seconds = job.result()
            print(f"build {test}: {reason or 'ok'} ({seconds:.0f} s)", flush=True)
            if reason:
                failures.append(f"build {test}: {reason}")
                continue
            started_runs += [simulations.submit(run, name, test, plusargs)
                             for name, run_test, plusargs in runs if run_test == test]

        # Runs
        for job in concurrent.futures.as_completed(started_runs):
            name, reason, seconds = job.result()
            if reason and name in known:
                print(f"KNOWN {name}: {reason} ({seconds:.0f} s)", flush=True)
            elif reason:
                print(f"FAIL {name}: {reason} ({seconds:.0f} s)", flush=True)
                failures.append(f"run {name}: {reason}")
            else:
                print(f"PASS {name} ({seconds:.0f} s)", flush=True)
        builds.shutdown()
        simulations.shutdown()

    # Merge
    data = sorted(glob.glob(f"{WORK}/data/*.dat"))
    if not data:
        sys.exit("coverage: no coverage data files")
    merged = f"{WORK}/merged.dat"
    result = subprocess.run(["verilator_coverage", "-write", merged, *data],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        sys.exit(f"coverage: verilator_coverage merge failed\n{result.stdout}")
    subprocess.run(["verilator_coverage", "--annotate", f"{WORK}/annotated", merged],
                   stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # Per unit table
    points = parse_points(merged)
    units = sorted(path for path in glob.glob("rtl/*.sv") if path not in waived_files)
    table = summarize(points, units, waived_lines)
    report = [f"{'unit':<26} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}"]
    missed = []
    line_hit = line_total = branch_hit = branch_total = 0
    for unit in units:
        entry = table[unit]
        lines_hit = sum(entry["lines"].values())
        branches_hit = sum(entry["branches"].values())
        if not entry["lines"] and not entry["branches"]:
            failures.append(f"{unit}: no coverage points, not built by any run")
        line_hit += lines_hit
        line_total += len(entry["lines"])
        branch_hit += branches_hit
        branch_total += len(entry["branches"])
        line_pct = percent(lines_hit, len(entry["lines"]))
        branch_pct = percent(branches_hit, len(entry["branches"]))
        name = os.path.basename(unit)
        if not entry["lines"] and not entry["branches"]:
            report.append(f"{name:<26} {'not measured':>13}")
            continue
        report.append(f"{name:<26} {lines_hit:>6}/{len(entry['lines']):<6} {line_pct:>7.1f} "
                      f"{branches_hit:>6}/{len(entry['branches']):<6} {branch_pct:>8.1f}")
        lines_missed = sorted(number for number, hit in entry["lines"].items() if not hit)
        branches_missed = sorted(f"{line}:{comment}" for (line, _, comment), hit
                                 in entry["branches"].items() if not hit)
        if lines_missed or branches_missed:
            missed.append(f"{unit}\n  lines    {' '.join(map(str, lines_missed)) or '-'}\n"
                          f"  branches {' '.join(branches_missed) or '-'}")
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    report.append(f"{'total':<26} {line_hit:>6}/{line_total:<6} {line_pct:>7.1f} "
                  f"{branch_hit:>6}/{branch_total:<6} {branch_pct:>8.1f}")

    # Checker cover points
    user = {key: count for key, count in points.items() if key[3] == "v_user"}
    user_missed = sorted(f"{key[0]}:{key[1]}" for key, count in user.items() if count == 0)
    report.append(f"checker cover points hit: {len(user) - len(user_missed)}/{len(user)}")
    report.extend(f"  never hit {where}" for where in user_missed)

    with open(f"{WORK}/report.txt", "w") as handle:
        handle.write("\n".join(report) + "\n")
    with open(f"{WORK}/missed.txt", "w") as handle:
        handle.write("\n".join(missed) + "\n")
    print("\n".join(report))
    print(f"excluded files: {', '.join(sorted(waived_files)) or 'none'}")
    print(f"left out: {', '.join(f'{kind} {target}' for kind, target in sorted(waived_runs))}")
    print(f"missed lines and branches per unit: {WORK}/missed.txt, annotated sources: "
          f"{WORK}/annotated")

    for unit in units:
        entry = table[unit]
        for label, hits in (("line", entry["lines"]), ("branch", entry["branches"])):
            figure = percent(sum(hits.values()), len(hits))
            if figure < TARGET:
                failures.append(f"{unit}: {label} coverage {figure:.1f}% below {TARGET:.0f}%")
    if line_pct < TARGET or branch_pct < TARGET:
        failures.append(f"total below {TARGET:.0f}%")
    for failure in failures:
        print(f"coverage: {failure}")
    verdict = "FAIL" if failures else "PASS"
    print(f"coverage: {verdict}, lines {line_pct:.1f}%, branches {branch_pct:.1f}% "
          f"({time.time() - started:.0f} s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
