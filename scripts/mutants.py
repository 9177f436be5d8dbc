#!/usr/bin/env python3
# =============================================================================
# mutants.py: draw one-line RTL faults and run them on copies
# =============================================================================

import argparse
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import shutil
import subprocess
import sys
import time

import jobserver

TABLE_HEADER = """\
.. csv-table:: One-line RTL faults
   :header: "Id", "Unit", "Location", "Kind", "Old text", "New text", "Test run", "Anchor"
   :widths: 6, 12, 22, 8, 40, 40, 16, 10

"""
COLUMNS = ["id", "unit", "location", "kind", "old", "new", "run", "anchor"]
RUN_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "900"))
MAX_WAIVED = 2

# =============================================================================
# Operators
# =============================================================================
# Each entry is a name, a pattern and its replacement, tried in this order.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("le-to-lt", r"<=(?=[^=])", "<"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("add-to-sub", r"(?<![+])\+(?![+:])", "-"),
    ("sub-to-add", r"(?<![-:\[])-(?![-:>])", "+"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-or", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-and", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-or", r"\^", "|"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"'0", "'1"),
    ("fill-one-to-zero", r"'1", "'0"),
    ("invert-if", r"\bif \((.*)\)(\s*begin)?\s*$", r"if (!(\1))\2"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|\?|valid|ready|_en\b|\ben\b|state|count|ptr|full|empty|stall|fire|last|"
    r"done|busy|start|grant|sel|release|ref|pending|frontier|abandon|rst_n")
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|package\b|endpackage|import\b|typedef\b|"
    r"localparam\b|parameter\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|bit\b|int\b|"
    r"genvar\b|function\b|endfunction|task\b|endtask|end\b|begin\b|else\s*(begin)?\s*$|"
    r"always|assert|assume|cover|for\b|\$|\)|\(|\.[a-z_0-9]+\s*\()")
GENERATE_OR_CHECK = re.compile(r"begin\s*:\s*g_|\$fatal|\$error")
DECLARATION = re.compile(r"^\s*[a-z_][a-z_0-9:]*(_t|_e)\s+[a-z_]")


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[A-Za-z_][\w.\[\]:+*' ]*?(?:<=|=)(?!=))")
KEYWORD_START = re.compile(r"^\s*(if|else|case|for|while|return)\b")


def split_code(line):
    return line.split("//", 1)[0].rstrip()


def split_target(code):
    # Only the right-hand side of an assignment is mutated
    match = None if KEYWORD_START.match(code) else ASSIGNMENT.match(code)
    return (match.group(1), code[match.end():]) if match else ("", code)


def applicable(line):
    _, code = split_target(split_code(line))
    found = []
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            found.append((name, pattern, replacement))
    return found


def mutate(line, operator):
    _, pattern, replacement = operator
    code = split_code(line)
    comment = line[len(code):]
    target, expression = split_target(code)
    return target + re.sub(pattern, replacement, expression, count=1) + comment


# =============================================================================
# Table
# =============================================================================
def read_table(path):
    if not os.path.exists(path):
        return None
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("   \"M"):
                fields = next(csv.reader(io.StringIO(line.strip()), skipinitialspace=True))
                row = dict(zip(COLUMNS, fields))
                row.setdefault("anchor", "")
                rows.append(row)
    return rows


def format_rows(rows):
    buffer = io.StringIO()
    writer = csv.writer(buffer, quoting=csv.QUOTE_ALL, lineterminator="\n")
    for row in rows:
        writer.writerow([row.get(column, "") for column in COLUMNS])
    return "".join("   " + line + "\n" for line in buffer.getvalue().splitlines())


def write_table(path, rows):
    # The table block runs from its directive to the end of its rows
    lines = open(path).read().splitlines(keepends=True)
    first = next(i for i, line in enumerate(lines) if line.startswith(".. csv-table::"))
    last = max(i for i, line in enumerate(lines) if line.startswith("   \"M"))
    text = "".join(lines[:first]) + TABLE_HEADER + format_rows(rows) + "".join(lines[last + 1:])
    with open(path, "w") as handle:
        handle.write(text)


def append_rows(path, rows):
    old_rows = read_table(path) or []
    if old_rows:
        write_table(path, old_rows + rows)
        return
    text = open(path).read() if os.path.exists(path) else "Mutant table\n============\n"
    with open(path, "w") as handle:
        handle.write(text.rstrip("\n") + "\n\n" + TABLE_HEADER + format_rows(rows))


# =============================================================================
# Anchors
# =============================================================================
# A row is found by its old text. Where that text occurs more than once in
# the file, the anchor holds a hash of the nearest non-blank lines on either
# side, as many as the draw needed to single the line out.
ANCHOR_MAX = 8


def neighbours(lines, index, count):
    before = [line.strip() for line in reversed(lines[:index]) if line.strip()][:count]
    after = [line.strip() for line in lines[index + 1:] if line.strip()][:count]
    return before, after


def anchor_hash(lines, index, count):
    before, after = neighbours(lines, index, count)
    digest = hashlib.sha1("\n".join(before + ["@"] + after).encode()).hexdigest()
    return f"{count}:{digest[:8]}"


def make_anchor(lines, index):
    old = lines[index].strip()
    matches = [i for i, line in enumerate(lines) if line.strip() == old]
    if len(matches) == 1:
        return ""
    for count in range(1, ANCHOR_MAX + 1):
        mine = anchor_hash(lines, index, count)
        if sum(anchor_hash(lines, i, count) == mine for i in matches) == 1:
            return mine
    return ""


def locate(lines, row):
    """Return (status, index, candidates) for a row in the lines of its file.

    status is found (at its recorded line), moved (found elsewhere, uniquely),
    ambiguous (several candidates) or gone (old text not in the file).
    """
    number = int(row["location"].rsplit(":", 1)[1])
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not matches:
        return "gone", None, []
    chosen = matches
    if len(matches) > 1 and row.get("anchor"):
        count = int(row["anchor"].split(":", 1)[0])
        chosen = [i for i in matches if anchor_hash(lines, i, count) == row["anchor"]]
    if len(chosen) != 1:
        return "ambiguous", None, [i + 1 for i in matches]
    index = chosen[0]
    return ("found" if index == number - 1 else "moved"), index, [index + 1]


def row_lines(root, row):
    path = os.path.join(root, row["location"].rsplit(":", 1)[0])
    if not os.path.exists(path):
        return None
    return open(path).read().split("\n")


def unit_files(unit):
    files = [f"rtl/{unit}.sv"] if os.path.exists(f"rtl/{unit}.sv") else []
    files += sorted(
        os.path.join("rtl", name) for name in os.listdir("rtl")
        if name.startswith(unit + "_") and name.endswith(".sv"))
    return files


def random_source(seed, path):
    # shuf reads its randomness from this file, so the draw repeats for a seed
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


# =============================================================================
# Draw
# =============================================================================
def draw(args):
    rows = read_table(args.table) or []
    used = {row["location"] for row in rows}
    test_runs = {}
    if os.path.exists(args.tests):
        for line in open(args.tests):
            fields = line.split("#", 1)[0].split()
            if len(fields) >= 2:
                test_runs.setdefault(fields[1], fields[0])

    candidates = {}
    for unit in args.units:
        files = unit_files(unit)
        if not files:
            sys.exit(f"mutants: no RTL file for unit {unit}")
        for path in files:
            in_comment = False
            for number, line in enumerate(open(path), 1):
                stripped = line.strip()
                if "/*" in stripped:
                    in_comment = "*/" not in stripped
                    continue
                if in_comment:
                    in_comment = "*/" not in stripped
                    continue
                if (not stripped or SKIP_LINE.match(line) or DECLARATION.match(line)
                        or GENERATE_OR_CHECK.search(line)):
                    continue
                location = f"{path}:{number}"
                if location in used or not applicable(line):
                    continue
                kind = "control" if CONTROL_WORDS.search(split_code(line)) else "data"
                if args.kind != "any" and kind != args.kind:
                    continue
                candidates[location] = (unit, line.rstrip("\n"), kind)

    if not candidates:
        sys.exit("mutants: no candidate lines")
    os.makedirs("build/mutants", exist_ok=True)
    source = "build/mutants/random.bin"
    random_source(args.seed, source)
    shuffled = subprocess.run(["shuf", f"--random-source={source}"],
                              input="\n".join(sorted(candidates)) + "\n",
                              stdout=subprocess.PIPE, text=True, check=True).stdout.split()

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for location in shuffled[:args.count]:
        unit, line, kind = candidates[location]
        path, number = location.rsplit(":", 1)
        lines, number = open(path).read().split("\n"), int(number)
        test = args.test or unit.removeprefix("bat_")
        if test not in test_runs:
            sys.exit(f"mutants: no run of test '{test}' in {args.tests} for unit {unit}")
        operators = applicable(line)
        digest = int(hashlib.sha256(f"{args.seed}:{location}".encode()).hexdigest(), 16)
        operator = operators[digest % len(operators)]
        new_rows.append({"id": f"M{next_id:03d}", "unit": unit, "location": location, "kind": kind,
                         "old": line.strip(), "new": mutate(line, operator).strip(),
                         "run": test_runs[test], "anchor": make_anchor(lines, number - 1)})
        next_id += 1

    append_rows(args.table, new_rows)
    control = sum(row["kind"] == "control" for row in new_rows)
    print(f"mutants: appended {len(new_rows)} rows to {args.table} "
          f"({control} control, {len(new_rows) - control} data)")
    return 0


# =============================================================================
# Run
# =============================================================================
def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    ignore = shutil.ignore_patterns(".git", "build")
    shutil.copytree(".", destination, ignore=ignore, symlinks=True)


def apply_row(root, row):
    lines = row_lines(root, row)
    if lines is None:
        return "line gone (file missing)"
    status, index, candidates = locate(lines, row)
    if status == "gone":
        return "line gone"
    if status == "ambiguous":
        return f"line ambiguous (lines {', '.join(map(str, candidates))})"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path = os.path.join(root, row["location"].rsplit(":", 1)[0])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def build_environment(root, slots):
    # Every copy shares one compiler cache, so a mutant build recompiles only
    # the files that its fault changes. A CCACHE_DIR already set is kept, so
    # that CI can carry the cache from one run to the next.
    environment = slots.environment()
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", os.path.abspath(os.path.join("build", "ccache")))
        environment["CCACHE_BASEDIR"] = os.path.abspath(root)
        environment["CCACHE_NOHASHDIR"] = "1"
    return environment


def run_test(root, row, runs, slots):
    test, plusargs = runs[row["run"]]
    try:
        built = subprocess.run(["make", "--no-print-directory", f"build/{test}/Vtb"], cwd=root,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               timeout=BUILD_TIMEOUT, env=build_environment(root, slots))
    except subprocess.TimeoutExpired:
        return "no-build (time-out)", ""
    if built.returncode != 0:
        return "no-build", built.stdout[-2000:]
    seed = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+seed=")), "1")
    command = [f"build/{test}/Vtb", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += plusargs if any(a.startswith("+seed=") for a in plusargs) else plusargs + ["+seed=1"]
    try:
        result = subprocess.run(command, cwd=root, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "time-out", ""
    output = result.stdout
    passed = result.returncode == 0 and re.search(r"\bPASS\b", output) and not re.search(
        r"\bFAIL\b", output)
    return ("survived" if passed else "killed"), output[-2000:]


# =============================================================================
# Equivalence
# =============================================================================
# A row listed as equivalent is checked by its own SymbiYosys miter,
# formal/equiv/<id>.sby, of the product against the mutated copy of its file,
# both started from reset.
def prove_equivalent(root, row):
    path = row["location"].rsplit(":", 1)[0]
    module = os.path.splitext(os.path.basename(path))[0]
    template = os.path.join("formal", "equiv", f"{row['id']}.sby")
    if not os.path.exists(template):
        return "no equivalence proof", f"{template} is missing"
    work = os.path.abspath(os.path.join("build", "mutants", f"{row['id']}_equiv"))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    declaration = re.compile(rf"^module {module}\b", re.M)
    for side, source in (("gold", path), ("gate", os.path.join(root, path))):
        text = open(source).read()
        if len(declaration.findall(text)) != 1:
            return "no equivalence proof", f"module {module} not found in {source}"
        with open(os.path.join(work, f"{side}.sv"), "w") as handle:
            handle.write(declaration.sub(f"module {module}_{side}", text))
    config = open(template).read().replace("@GOLD@", os.path.join(work, "gold.sv"))
    config = config.replace("@GATE@", os.path.join(work, "gate.sv"))
    with open(os.path.join(work, "equiv.sby"), "w") as handle:
        handle.write(config)
    log = os.path.join(work, "equiv.log")
    with open(log, "w") as handle:
        subprocess.run(["sby", "-f", "-d", os.path.join(work, "run"),
                        os.path.join(work, "equiv.sby")],
                       stdout=handle, stderr=subprocess.STDOUT,
                       env=dict(os.environ, TMPDIR="/tmp"))
    result = re.findall(r"DONE \(([A-Z]+)", open(log).read())
    status = result[-1] if result else "NONE"
    if status == "PASS":
        return "equivalent", ""
    return f"equivalence {status.lower()}", "".join(open(log).readlines()[-5:])


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    for line in open(path):
        fields = line.split("#", 1)[0].split(None, 2)
        if not fields:
            continue
        if len(fields) < 3 or fields[1] not in ("waived", "equivalent"):
            sys.exit(f"mutants: {path}: cannot parse '{line.strip()}'")
        known[fields[0]] = fields[1]
    return known


def run_row(row, runs, known, slots):
    root = os.path.join("build", "mutants", row["id"])
    copy_tree(root)
    problem = apply_row(root, row)
    if problem:
        return row, problem, ""
    if known.get(row["id"]) == "equivalent":
        status, output = prove_equivalent(root, row)
    elif row["run"] not in runs:
        status, output = "unknown run", ""
    else:
        status, output = run_test(root, row, runs, slots)
        # A survivor listed as waived is reported and does not fail
        if status == "survived" and known.get(row["id"]) == "waived":
            status = "waived survivor"
    if status in ("killed", "equivalent"):
        shutil.rmtree(root, ignore_errors=True)
    return row, status, output


def load_rows(args, known):
    rows = read_table(args.table)
    if rows is None:
        sys.exit(f"mutants: table {args.table} is missing")
    if not os.path.exists(args.units):
        sys.exit(f"mutants: unit list {args.units} is missing")
    eligible_units = {line.split("#", 1)[0].strip() for line in open(args.units)} - {""}
    eligible = [row for row in rows if row["unit"] in eligible_units]
    if args.rows:
        eligible = [row for row in eligible if row["id"] in args.rows]
    if args.equivalent_only:
        eligible = [row for row in eligible if known.get(row["id"]) == "equivalent"]
    print(f"mutants: {len(eligible)} eligible rows of {len(rows)} "
          f"(units: {', '.join(sorted(eligible_units)) or 'none'})")
    return eligible


def run(args):
    start = time.monotonic()
    known = read_known(args.known)
    eligible = load_rows(args, known)
    runs = {}
    for line in open(args.tests):
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 2:
            runs[fields[0]] = (fields[1], fields[2:])

    # Each row holds one job slot, from make's job server under make -j
    slots = jobserver.Slots(args.jobs)

    def run_in_slot(row):
        token = slots.take()
        try:
            return run_row(row, runs, known, slots)
        finally:
            slots.give(token)

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(len(eligible), 1)) as pool:
        for row, status, output in pool.map(run_in_slot, eligible):
            counts[status] = counts.get(status, 0) + 1
            print(f"{row['id']} {row['location']} {row['run']}: {status}", flush=True)
            if status not in ("killed", "equivalent") and output:
                for line in output.strip().splitlines()[-5:]:
                    print(f"    {line}")
            if status == "killed":
                reason = next((line for line in output.splitlines()
                               if re.search(r"ERROR|FAIL|Assertion|%Error", line)), "")
                if reason:
                    print(f"    {reason.strip()[:160]}")
            if status == "killed" and row["id"] in known:
                print(f"    {row['id']} is listed in {args.known} but was killed")

    waived = sorted(row_id for row_id, kind in known.items() if kind == "waived")
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary or 'nothing run'} in {time.monotonic() - start:.0f} s")
    failed = not set(counts) <= {"killed", "waived survivor", "equivalent"}
    if len(waived) > MAX_WAIVED and not args.equivalent_only:
        print(f"mutants: {len(waived)} waived rows ({', '.join(waived)}), "
              f"at most {MAX_WAIVED} are allowed")
        failed = True
    return 1 if failed else 0


# =============================================================================
# Check
# =============================================================================
# Lists every row as found, moved, ambiguous or gone in the product source.
# With --update, moved rows take their new line number and every row that
# was found gets a fresh anchor. --pin names the line of an ambiguous row.
def check(args):
    rows = read_table(args.table)
    if rows is None:
        sys.exit(f"mutants: table {args.table} is missing")
    pins = {}
    for pin in args.pin or []:
        row_id, _, number = pin.partition(":")
        if not number.isdigit():
            sys.exit(f"mutants: --pin takes ID:LINE, not '{pin}'")
        pins[row_id] = int(number)
    counts = {}
    changed = False
    for row in rows:
        lines = row_lines(".", row)
        if lines is None:
            status, index, candidates = "gone", None, []
        elif row["id"] in pins:
            index = pins.pop(row["id"]) - 1
            if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
                sys.exit(f"mutants: line {index + 1} does not hold the old text of {row['id']}")
            number = int(row["location"].rsplit(":", 1)[1])
            status, candidates = ("found" if index == number - 1 else "moved"), [index + 1]
        else:
            status, index, candidates = locate(lines, row)
        counts[status] = counts.get(status, 0) + 1
        detail = ""
        if status == "moved":
            detail = f" to line {index + 1}"
        elif status == "ambiguous":
            detail = f" among lines {', '.join(map(str, candidates))}"
        print(f"{row['id']} {row['location']}: {status}{detail}")
        if args.update and index is not None:
            path = row["location"].rsplit(":", 1)[0]
            location = f"{path}:{index + 1}"
            anchor = make_anchor(lines, index)
            if (location, anchor) != (row["location"], row["anchor"]):
                row["location"], row["anchor"] = location, anchor
                changed = True
    if pins:
        sys.exit(f"mutants: no row {', '.join(pins)} in {args.table}")
    if changed:
        write_table(args.table, rows)
        print(f"mutants: {args.table} updated")
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary}")
    return 0 if set(counts) <= {"found", "moved"} else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--count", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["any", "control", "data"], default="any")
    draw_parser.add_argument("--seed", default="belfort")
    draw_parser.add_argument("--test", help="test that catches the unit's faults")
    draw_parser.add_argument("--table", default="doc/mutants.rst")
    draw_parser.add_argument("--tests", default="dv/tests.list")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="doc/mutants.rst")
    run_parser.add_argument("--units", default="dv/mutant_units.list")
    run_parser.add_argument("--tests", default="dv/tests.list")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--known", default="dv/mutant_known.list")
    run_parser.add_argument("--rows", nargs="+", help="run only these rows")
    run_parser.add_argument("--equivalent-only", action="store_true",
                            help="run only the equivalence proofs")
    check_parser = commands.add_parser("check")
    check_parser.add_argument("--table", default="doc/mutants.rst")
    check_parser.add_argument("--update", action="store_true",
                              help="write moved line numbers and anchors into the table")
    check_parser.add_argument("--pin", nargs="+", metavar="ID:LINE",
                              help="take this line for an ambiguous row and anchor it there")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
