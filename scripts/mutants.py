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

TABLE_HEADER = """\
.. csv-table:: One-line RTL faults
   :header: "Id", "Unit", "Location", "Kind", "Old text", "New text", "Test run"
   :widths: 6, 12, 22, 8, 40, 40, 16

"""
COLUMNS = ["id", "unit", "location", "kind", "old", "new", "run"]
RUN_TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
BUILD_TIMEOUT = int(os.environ.get("MUTANT_BUILD_TIMEOUT", "900"))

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
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(path, rows):
    text = open(path).read() if os.path.exists(path) else "Mutant table\n============\n"
    if TABLE_HEADER.splitlines()[0] not in text:
        text = text.rstrip("\n") + "\n\n" + TABLE_HEADER
    buffer = io.StringIO()
    writer = csv.writer(buffer, quoting=csv.QUOTE_ALL, lineterminator="\n")
    for row in rows:
        writer.writerow([row[column] for column in COLUMNS])
    with open(path, "w") as handle:
        handle.write(text if text.endswith("\n") else text + "\n")
        for line in buffer.getvalue().splitlines():
            handle.write("   " + line + "\n")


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
        test = args.test or unit.removeprefix("bat_")
        if test not in test_runs:
            sys.exit(f"mutants: no run of test '{test}' in {args.tests} for unit {unit}")
        operators = applicable(line)
        digest = int(hashlib.sha256(f"{args.seed}:{location}".encode()).hexdigest(), 16)
        operator = operators[digest % len(operators)]
        new_rows.append({"id": f"M{next_id:03d}", "unit": unit, "location": location, "kind": kind,
                         "old": line.strip(), "new": mutate(line, operator).strip(),
                         "run": test_runs[test]})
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
    path, number = row["location"].rsplit(":", 1)
    target = os.path.join(root, path)
    if not os.path.exists(target):
        return "line gone"
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_row(row, runs):
    root = os.path.join("build", "mutants", row["id"])
    copy_tree(root)
    problem = apply_row(root, row)
    if problem:
        return row, problem, ""
    if row["run"] not in runs:
        return row, "unknown run", ""
    test, plusargs = runs[row["run"]]
    try:
        built = subprocess.run(["make", "--no-print-directory", f"build/{test}/Vtb"], cwd=root,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               timeout=BUILD_TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "no-build (time-out)", ""
    if built.returncode != 0:
        return row, "no-build", built.stdout[-2000:]
    seed = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+seed=")), "1")
    command = [f"build/{test}/Vtb", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    command += plusargs if any(a.startswith("+seed=") for a in plusargs) else plusargs + ["+seed=1"]
    try:
        result = subprocess.run(command, cwd=root, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    output = result.stdout
    passed = result.returncode == 0 and re.search(r"\bPASS\b", output) and not re.search(
        r"\bFAIL\b", output)
    if not passed:
        shutil.rmtree(root, ignore_errors=True)
    return row, "survived" if passed else "killed", output[-2000:]


def run(args):
    rows = read_table(args.table)
    if rows is None:
        sys.exit(f"mutants: table {args.table} is missing")
    if not os.path.exists(args.units):
        sys.exit(f"mutants: unit list {args.units} is missing")
    eligible_units = {line.split("#", 1)[0].strip() for line in open(args.units)} - {""}
    runs = {}
    for line in open(args.tests):
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 2:
            runs[fields[0]] = (fields[1], fields[2:])
    eligible = [row for row in rows if row["unit"] in eligible_units]
    known = set()
    if os.path.exists(args.known):
        known = {line.split()[0] for line in open(args.known)
                 if line.split("#", 1)[0].strip()}
    print(f"mutants: {len(eligible)} eligible rows of {len(rows)} "
          f"(units: {', '.join(sorted(eligible_units)) or 'none'})")

    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, status, output in pool.map(lambda row: run_row(row, runs), eligible):
            # A survivor listed as a known issue is reported and does not fail
            if status == "survived" and row["id"] in known:
                status = "known survivor"
            counts[status] = counts.get(status, 0) + 1
            print(f"{row['id']} {row['location']} {row['run']}: {status}", flush=True)
            if status != "killed" and output:
                for line in output.strip().splitlines()[-5:]:
                    print(f"    {line}")

    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {summary or 'nothing run'}")
    return 0 if set(counts) <= {"killed", "known survivor"} else 1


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
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
