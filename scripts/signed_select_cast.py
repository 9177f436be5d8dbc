#!/usr/bin/env python3
# =============================================================================
# signed_select_cast.py: widened selects of signed values
# =============================================================================
"""Fails on a bit-select or part-select of a signed vector that is cast, or
that slang types as signed and widens or compares, in the AST that slang
writes with --ast-json-source-info.

The language makes such a select unsigned, so it is zero-extended. slang
keeps the sign of a select of a value of a named signed type (a typedef), and
yosys-slang then sign-extends it, so the netlist differs from the RTL without
a warning. The select must be widened by concatenation instead.

A cast is told from the conversions that slang adds on its own by its source
range, which starts at the cast's size or type, ahead of its operand.
"""

import json
import re
import sys
from pathlib import Path

INT_WIDTHS = {"byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64}
SCALARS = ("logic", "bit", "reg")
SIGNED_OPS = ("LessThan", "LessThanEqual", "GreaterThan", "GreaterThanEqual",
              "ArithmeticShiftRight", "Divide", "Mod", "Power")
ALIAS_RE = re.compile(r"^(\d+) \S+$")
DIM_RE = re.compile(r"\[(-?\d+):(-?\d+)\]")


def start_of(node):
    return (node.get("source_file_start"), node.get("source_line_start"),
            node.get("source_column_start"))


def walk(root):
    stack = [(root, None)]
    while stack:
        item, parent = stack.pop()
        if isinstance(item, dict):
            if "kind" in item:
                yield item, parent
                parent = item
            stack.extend((value, parent) for value in item.values())
        elif isinstance(item, list):
            stack.extend((value, parent) for value in item)


class Types:

    def __init__(self, aliases):
        self.aliases = aliases

    def resolve(self, text):
        text = text or ""
        for _ in range(32):
            match = ALIAS_RE.match(text)
            if not match or match.group(1) not in self.aliases:
                break
            text = self.aliases[match.group(1)]
        return text

    def head(self, text):
        return self.resolve(text).split("{")[0].split("[")[0].split("$")[0].strip()

    def signed(self, text):
        head = self.head(text)
        return head in INT_WIDTHS or head.endswith(" signed")

    def unpacked(self, text):
        return "$" in self.resolve(text)

    def width(self, text):
        text = self.resolve(text)
        head = self.head(text)
        if head in INT_WIDTHS:
            return INT_WIDTHS[head]
        if head.split()[0] not in SCALARS or "{" in text or "$" in text:
            return None
        width = 1
        for left, right in DIM_RE.findall(text):
            width *= abs(int(left) - int(right)) + 1
        return width


def bit_or_part_select(node, types):
    """A part-select, or a bit-select of a packed vector of single bits"""
    if node.get("kind") == "RangeSelect":
        return True
    if node.get("kind") != "ElementSelect":
        return False
    base = node["value"].get("type")
    return not types.unpacked(base) and types.width(node.get("type")) == 1


def main(ast_path, label):
    ast = json.loads(Path(ast_path).read_text())
    nodes = list(walk(ast))
    types = Types({str(node["addr"]): node["target"] for node, _ in nodes
                   if node.get("kind") == "TypeAlias" and "addr" in node})

    findings = set()
    casts = 0
    selects = 0
    for node, parent in nodes:

        # Explicit casts
        if node.get("kind") == "Conversion" and "source_line_start" in node:
            operand = node.get("operand", {})
            if start_of(operand) == start_of(node):
                continue
            casts += 1
            while operand.get("kind") == "Conversion" and \
                    start_of(operand.get("operand", {})) == start_of(operand):
                operand = operand["operand"]
            if not bit_or_part_select(operand, types):
                continue
            base = operand["value"].get("type")
            if types.signed(base):
                findings.add((node["source_file_start"], node["source_line_start"],
                              f"cast of a select of a signed value ({types.resolve(base)})"))

        # Selects that slang types as signed, widened
        elif bit_or_part_select(node, types):
            selects += 1
            if not types.signed(node.get("type")) or parent is None:
                continue
            if parent.get("kind") == "BinaryOp" and parent.get("op") in SIGNED_OPS:
                findings.add((node["source_file_start"], node["source_line_start"],
                              f"signed select in a signed {parent['op']}"))
            if parent.get("kind") != "Conversion":
                continue
            inner = types.width(node.get("type"))
            outer = types.width(parent.get("type"))
            if inner is None or outer is None:
                findings.add((node["source_file_start"], node["source_line_start"],
                              f"signed select converted to {parent.get('type')} "
                              "of unknown width"))
            elif outer > inner:
                findings.add((node["source_file_start"], node["source_line_start"],
                              f"signed select widened from {inner} to {outer} bits"))

    if casts == 0 or selects == 0:
        print(f"FAIL signed select {label}: no casts or selects found in {ast_path}")
        return 1
    for path, line, text in sorted(findings):
        print(f"{path}:{line}: {text}, put the select in a concatenation")
    if findings:
        print(f"FAIL signed select {label}: {len(findings)} findings")
        return 1
    print(f"ok   signed select {label}: {casts} casts and {selects} selects")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: signed_select_cast.py <ast.json> <label>")
    sys.exit(main(sys.argv[1], sys.argv[2]))
