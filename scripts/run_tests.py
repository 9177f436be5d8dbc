#!/usr/bin/env python3
# =============================================================================
# run_tests.py: build and run the test list
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

TESTS_LIST = os.environ.get("BAT_TESTS_LIST", "dv/tests.list")
KNOWN_LIST = os.environ.get("BAT_KNOWN_LIST", "dv/known_issues.list")
RUN_TIMEOUT = int(os.environ.get("TEST_TIMEOUT", "900"))
COVERAGE = os.environ.get("COVERAGE", "1") == "1"
COVERAGE_DATA = "build/cov/data"


def read_list(path, required):
    if not os.path.exists(path):
        if required:
            sys.exit(f"test: {path} is missing")
        return []
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append((number, line.split()))
    return rows


def build(test):
    started = time.time()
    result = subprocess.run(["make", "--no-print-directory", f"build/{test}/Vtb"],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return test, result.returncode == 0, result.stdout, time.time() - started


def run(name, test, plusargs):
    seed = "1"
    for arg in plusargs:
        match = re.fullmatch(r"\+seed=(\d+)", arg)
        if match:
            seed = match.group(1)
    if not any(arg.startswith("+seed=") for arg in plusargs):
        plusargs = plusargs + [f"+seed={seed}"]
    command = [f"build/{test}/Vtb", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + plusargs
    log_path = f"build/{test}/{name}.log"
    environment = dict(os.environ)
    if COVERAGE:
        environment["BAT_COV_FILE"] = os.path.abspath(f"{COVERAGE_DATA}/{name}.dat")
    started = time.time()
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=RUN_TIMEOUT, env=environment)
        output, code, reason = result.stdout, result.returncode, None
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code, reason = None, f"wall-clock time-out after {RUN_TIMEOUT} s"
    with open(log_path, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)
    if reason is None:
        has_pass = re.search(r"\bPASS\b", output) is not None
        has_fail = re.search(r"\bFAIL\b", output) is not None
        if code != 0:
            reason = f"exit code {code}"
        elif has_fail or not has_pass:
            reason = "no PASS line" if not has_pass else "FAIL line printed"
    return name, reason, log_path, output, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", default="", help="subset of run names")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = read_list(TESTS_LIST, required=True)
    known = {fields[0] for _, fields in read_list(KNOWN_LIST, required=False)}
    runs = []
    for number, fields in rows:
        if len(fields) < 2:
            sys.exit(f"test: {TESTS_LIST}:{number} needs a run name and a test")
        runs.append((fields[0], fields[1], fields[2:]))
    names = [name for name, _, _ in runs]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"test: duplicate run names {sorted(duplicates)}")
    if args.runs.split():
        wanted = args.runs.split()
        missing = [name for name in wanted if name not in names]
        if missing:
            sys.exit(f"test: unknown run names {missing}")
        runs = [run_row for run_row in runs if run_row[0] in wanted]
    if not runs:
        sys.exit("test: no runs selected")

    # Coverage data of the selected runs is written afresh or not at all
    os.makedirs(COVERAGE_DATA, exist_ok=True)
    for name, _, _ in runs:
        if os.path.exists(f"{COVERAGE_DATA}/{name}.dat"):
            os.remove(f"{COVERAGE_DATA}/{name}.dat")

    # Builds
    tests = sorted({test for _, test, _ in runs})
    built = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, output, seconds in pool.map(build, tests):
            built[test] = ok
            print(f"build {test}: {'ok' if ok else 'FAILED'} ({seconds:.0f} s)", flush=True)
            if not ok:
                print(output.rstrip())

    # Runs
    passed = failed = known_failed = 0
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs * 2) as pool:
        futures = {}
        for name, test, plusargs in runs:
            if built[test]:
                futures[name] = pool.submit(run, name, test, plusargs)
            else:
                results[name] = (f"build of {test} failed", None, "", 0.0)
        for name, future in futures.items():
            _, reason, log_path, output, seconds = future.result()
            results[name] = (reason, log_path, output, seconds)

    for name, _, _ in runs:
        reason, log_path, output, seconds = results[name]
        if reason is None:
            passed += 1
            note = " (listed as a known issue)" if name in known else ""
            print(f"PASS {name} ({seconds:.1f} s){note}")
            continue
        if name in known:
            known_failed += 1
            print(f"KNOWN {name}: {reason}")
        else:
            failed += 1
            print(f"FAIL {name}: {reason}" + (f", log {log_path}" if log_path else ""))
            for line in output.strip().splitlines()[-10:]:
                print(f"    {line}")

    summary = f"test: {passed} passed, {failed} failed"
    if known_failed:
        summary += f", {known_failed} known"
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
