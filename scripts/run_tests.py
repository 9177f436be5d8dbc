#!/usr/bin/env python3
# =============================================================================
# run_tests.py: build and run the test list
# =============================================================================

import argparse
import concurrent.futures
import heapq
import os
import re
import subprocess
import sys
import threading
import time

import jobserver

TESTS_LIST = os.environ.get("BAT_TESTS_LIST", "dv/tests.list")
KNOWN_LIST = os.environ.get("BAT_KNOWN_LIST", "dv/known_issues.list")
RUN_TIMEOUT = int(os.environ.get("TEST_TIMEOUT", "900"))
COVERAGE = os.environ.get("COVERAGE", "1") == "1"
COVERAGE_DATA = "build/cov/data"


# Times are printed as seconds since BAT_CLOCK_START (epoch seconds), which
# .ci/run sets so that every step of one CI run reads on one time line
script_start = time.time()
clock_start = float(os.environ.get("BAT_CLOCK_START", script_start))


def span(started, ended):
    return (f"({ended - started:.1f} s, from {started - clock_start:.0f} s "
            f"to {ended - clock_start:.0f} s)")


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


def build(test, environment):
    started = time.time()
    result = subprocess.run(["make", "--no-print-directory", f"build/{test}/Vtb"],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env=environment)
    return test, result.returncode == 0, result.stdout, started, time.time()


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
    return name, reason, log_path, output, started, time.time()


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

    # Builds and runs share one pool of job slots, taken from make's job
    # server under make -j. A run starts as soon as its own build is done,
    # and every job starts in the order of its first line in the list, so
    # the list puts the longest builds and runs first.
    order = {}
    for index, (name, test, _) in enumerate(runs):
        order.setdefault(test, index)
        order[name] = index
    waiting = {}
    for name, test, plusargs in runs:
        waiting.setdefault(test, []).append((name, test, plusargs))
    ready = [(order[test], "build", test) for test in waiting]
    heapq.heapify(ready)
    results = {}
    builds = {}
    slots = jobserver.Slots(args.jobs)
    condition = threading.Condition()
    active = 0

    def finished(kind, item, token, future):
        nonlocal active
        try:
            outcome = future.result()
        except Exception as error:
            now = time.time()
            outcome = ((item, False, f"{error!r}", now, now) if kind == "build" else
                       (item[0], f"runner error {error!r}", None, "", now, now))
        with condition:
            if kind == "build":
                test, ok, output, started, ended = outcome
                builds[test] = (started, ended)
                print(f"build {test}: {'ok' if ok else 'FAILED'} {span(started, ended)}",
                      flush=True)
                if not ok:
                    print(output.rstrip(), flush=True)
                for name, _, plusargs in waiting.pop(test):
                    if ok:
                        heapq.heappush(ready, (order[name], "run", (name, test, plusargs)))
                    else:
                        results[name] = (f"build of {test} failed", None, "", ended, ended)
            else:
                name, reason, log_path, output, started, ended = outcome
                results[name] = (reason, log_path, output, started, ended)
            active -= 1
            slots.give(token)
            condition.notify_all()

    with concurrent.futures.ThreadPoolExecutor(max_workers=len(runs) + len(waiting)) as pool:
        while True:
            with condition:
                while not ready and active:
                    condition.wait()
                if not ready:
                    break
            token = slots.take()
            with condition:
                if not ready:
                    slots.give(token)
                    continue
                _, kind, item = heapq.heappop(ready)
                active += 1
            if kind == "build":
                future = pool.submit(build, item, slots.environment())
            else:
                future = pool.submit(run, *item)
            future.add_done_callback(
                lambda done, kind=kind, item=item, token=token: finished(kind, item, token, done))

    passed = failed = known_failed = 0
    for name, _, _ in runs:
        reason, log_path, output, started, ended = results[name]
        if reason is None:
            passed += 1
            note = " (listed as a known issue)" if name in known else ""
            print(f"PASS {name} {span(started, ended)}{note}")
            continue
        if name in known:
            known_failed += 1
            print(f"KNOWN {name}: {reason} {span(started, ended)}")
        else:
            failed += 1
            print(f"FAIL {name}: {reason}" + (f", log {log_path}" if log_path else ""))
            for line in output.strip().splitlines()[-10:]:
                print(f"    {line}")

    summary = f"test: {passed} passed, {failed} failed"
    if known_failed:
        summary += f", {known_failed} known"
    print(summary)
    build_seconds = sum(ended - started for started, ended in builds.values())
    run_seconds = sum(ended - started for _, _, _, started, ended in results.values())
    print(f"test: {len(builds)} builds took {build_seconds:.0f} s and {len(results)} runs "
          f"{run_seconds:.0f} s, in {time.time() - script_start:.0f} s from the start of the "
          f"list")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
