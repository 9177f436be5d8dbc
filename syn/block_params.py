#!/usr/bin/env python3
# =============================================================================
# block_params.py: compare block parameters with the unit's instances
# =============================================================================
# Every instance of a block becomes the one macro built at the block's
# parameters, so the unit is elaborated with its blocks as black boxes,
# beside one probe instance of each block at the parameters given for it, and
# every instance must match its probe in all parameters.

import argparse
import glob
import json
import os
import subprocess
import sys
import tempfile


def sources():
    files = []
    for list_file, skip in (("rtl/bat_common.f", ()), ("rtl/bat_top.f", ("-",))):
        with open(list_file) as handle:
            files += [line.strip() for line in handle if line.strip() and not line.strip().startswith(skip)]
    return files


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--params", default="", help="unit parameters as name value pairs")
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    parser.add_argument("--block", nargs=2, action="append", default=[], metavar=("NAME", "PARAMS"))
    args = parser.parse_args()

    pairs = args.params.split()
    arguments = ["-D", "SYNTHESIS", "--compat=vcs", "--ignore-assertions", "--keep-hierarchy", "--top", args.unit]
    arguments += [f"-G{name}={value}" for name, value in zip(pairs[::2], pairs[1::2])]
    # RAM macros as the flow reads them
    macros = sorted(glob.glob(os.path.join(args.flow_home, "platforms/asap7/lib/NLDM/fake*.lib")))
    for name in [os.path.basename(macro)[:-4] for macro in macros] + [name for name, _ in args.block]:
        arguments += ["--blackboxed-module", name]
    with tempfile.TemporaryDirectory() as folder:
        netlist = os.path.join(folder, "unit.json")
        probe = os.path.join(folder, "probe.sv")
        with open(probe, "w") as handle:
            handle.write("module bat_block_probe;\n")
            for index, (name, given) in enumerate(args.block):
                values = given.split()
                overrides = ", ".join(f".{key}({value})" for key, value in zip(values[::2], values[1::2]))
                handle.write(f"  {name} #({overrides}) u_probe_{index} ();\n")
            handle.write("endmodule\n")
        arguments += ["--top", "bat_block_probe"]
        script = f"plugin -i slang\nread_liberty -lib {' '.join(macros)}\nread_slang {' '.join(arguments + sources() + [probe])}\nwrite_json {netlist}\n"
        run = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if run.returncode:
            print(run.stdout + run.stderr)
            print(f"FAIL elaboration of {args.unit}")
            return 1
        with open(netlist) as handle:
            modules = json.load(handle)["modules"]

    failures = []
    for index, (name, given) in enumerate(args.block):
        instances = [(f"{module}.{cell}", {key: int(value, 2) for key, value in body["parameters"].items()})
                     for module, content in modules.items()
                     for cell, body in content["cells"].items() if body["type"] == name]
        probe = dict(instances).pop(f"bat_block_probe.u_probe_{index}")
        instances = [(instance, parameters) for instance, parameters in instances
                     if not instance.startswith("bat_block_probe.")]
        if not instances:
            failures.append(f"block {name} has no instance in {args.unit}")
        for instance, parameters in instances:
            wrong = [f"{key} {parameters.get(key)} against {probe.get(key)}"
                     for key in sorted(set(probe) | set(parameters)) if parameters.get(key) != probe.get(key)]
            if wrong:
                failures.append(f"{instance} differs from block {name} built at '{given}': {', '.join(wrong)}")
        print(f"{name}: {len(instances)} instances, built at {probe}")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
