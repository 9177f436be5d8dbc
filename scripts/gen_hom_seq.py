#!/usr/bin/env python3
# =============================================================================
# gen_hom_seq.py: writes the homography sequence table, rtl/bat_hom_seq_pkg.sv
# =============================================================================

import argparse
import shutil
import subprocess

RULE = "// " + "=" * 77
LANES = 4
LATENCY = 8  # issue to first step that may read the result
SHIFTS = [0, 18, 28, 29, 30]
EYES = 2


# =============================================================================
# Operations
# =============================================================================
class Op:
    def __init__(self, dest, terms, shift, round_down=False):
        self.dest = dest
        self.terms = terms  # (source a, source b, negate)
        self.shift = shift
        self.round_down = round_down
        assert 1 <= len(terms) <= LANES and shift in SHIFTS


def rotation(ops, prefix, a_names, b_names):
    w, x, y, z = range(4)

    def term(first, second, negate=False):
        return (a_names[first], b_names[second], negate)

    one = ("C30", "C29", False)
    rows = [
        [one, term(y, y, True), term(z, z, True)],
        [term(x, y), term(w, z, True)],
        [term(x, z), term(w, y)],
        [term(x, y), term(w, z)],
        [one, term(x, x, True), term(z, z, True)],
        [term(y, z), term(w, x, True)],
        [term(x, z), term(w, y, True)],
        [term(y, z), term(w, x)],
        [one, term(x, x, True), term(y, y, True)],
    ]
    # rs(2^60 - 2p, 30) equals rs(2^59 - p, 29), which needs no doubling
    for index, terms in enumerate(rows):
        ops.append(Op(f"{prefix}{index}", terms, 29))


def build_ops():
    ops = []
    render_q = [f"RQ{index}" for index in range(4)]
    latched_q = [f"LQ{index}" for index in range(4)]
    rel_q = [f"Q{index}" for index in range(4)]

    # Position difference
    for i in range(3):
        ops.append(Op(f"DP{i}", [(f"RT{i}", "ONE", False), (f"LT{i}", "ONE", True)], 0))

    # Relative rotation
    rw, rx, ry, rz = render_q
    dw, dx, dy, dz = latched_q
    ops.append(Op("Q0", [(rw, dw, False), (rx, dx, False), (ry, dy, False), (rz, dz, False)], 30))
    ops.append(Op("Q1", [(rw, dx, False), (rx, dw, True), (ry, dz, True), (rz, dy, False)], 30))
    ops.append(Op("Q2", [(rw, dy, False), (rx, dz, False), (ry, dw, True), (rz, dx, True)], 30))
    ops.append(Op("Q3", [(rw, dz, False), (rx, dy, True), (ry, dx, False), (rz, dw, True)], 30))

    # Rotation matrices
    rotation(ops, "RR", render_q, render_q)
    rotation(ops, "R", rel_q, rel_q)

    # Head translation in the render frame, plane term
    for i in range(3):
        ops.append(Op(f"U{i}", [(f"RR{3 * k + i}", f"DP{k}", False) for k in range(3)], 30))
    for j in range(3):
        ops.append(Op(f"MV{j}", [(f"PN{j}", "PG", False)], 30))

    # Per eye
    for eye in range(EYES):
        e = f"E{eye}_"
        for i in range(3):
            ops.append(Op(f"{e}RE{i}", [(f"R{3 * i + k}", f"{e}EO{k}", False) for k in range(3)], 30))
        for i in range(3):
            ops.append(Op(f"{e}T{i}", [(f"U{i}", "ONE", False), (f"{e}EO{i}", "ONE", False),
                                       (f"{e}RE{i}", "ONE", True)], 0))
        # R - rs(p, 18) is fl(R * 2^18 - p + 2^17 - 1, 18), rounded half down
        for i in range(3):
            for j in range(3):
                ops.append(Op(f"{e}M{3 * i + j}", [(f"R{3 * i + j}", "C18", False),
                                                   (f"{e}T{i}", f"MV{j}", True)], 18, True))
        for i in range(3):
            for j in range(3):
                dest = f"{e}N{3 * i + j}" if i < 2 else f"{e}H{6 + j}"
                ops.append(Op(dest, [(f"{e}M{3 * i + k}", f"{e}K{3 * k + j}", False)
                                     for k in range(3)], 30))
        for j in range(3):
            ops.append(Op(f"{e}H{j}", [(f"{e}FX", f"{e}N{j}", False),
                                       (f"{e}CX", f"{e}H{6 + j}", False)], 28))
            ops.append(Op(f"{e}H{3 + j}", [(f"{e}FY", f"{e}N{3 + j}", False),
                                           (f"{e}CY", f"{e}H{6 + j}", False)], 28))
    return ops


# =============================================================================
# Scheduling
# =============================================================================
def schedule(ops):
    writer = {op.dest: index for index, op in enumerate(ops)}
    assert len(writer) == len(ops)
    deps = []
    for op in ops:
        sources = {name for a, b, _ in op.terms for name in (a, b)}
        deps.append(sorted(writer[name] for name in sources if name in writer))

    height = [0] * len(ops)
    for index in reversed(range(len(ops))):
        users = [user for user in range(len(ops)) if index in deps[user]]
        height[index] = max([height[user] + LATENCY for user in users], default=0)

    issued = {}
    slots = []
    cycle = 0
    while len(issued) < len(ops):
        ready = [index for index in range(len(ops)) if index not in issued
                 and all(dep in issued and issued[dep] + LATENCY <= cycle for dep in deps[index])]
        if ready:
            chosen = max(ready, key=lambda index: (height[index], -index))
            issued[chosen] = cycle
            slots.append(chosen)
        else:
            slots.append(None)
        cycle += 1
    return slots


# =============================================================================
# Output
# =============================================================================
def ordered_names(ops, side):
    names = []
    for op in ops:
        for term in op.terms:
            name = term[side]
            if name not in names:
                names.append(name)
    return names


def ordered_lane_names(ops, lane, side):
    names = []
    for op in ops:
        if lane < len(op.terms) and op.terms[lane][side] not in names:
            names.append(op.terms[lane][side])
    return names


def render(ops, slots):
    registers = [op.dest for op in ops]
    a_names = ordered_names(ops, 0)
    b_names = ordered_names(ops, 1)
    lane_a = [ordered_lane_names(ops, lane, 0) for lane in range(LANES)]
    lane_b = [ordered_lane_names(ops, lane, 1) for lane in range(LANES)]
    max_a = max(len(names) for names in lane_a)
    max_b = max(len(names) for names in lane_b)
    sel_w = max(1, (max(max_a, max_b) - 1).bit_length())
    step_w = max(1, (len(slots) + LATENCY).bit_length())
    reg_w = max(1, (len(registers) - 1).bit_length())
    a_w = max(1, (len(a_names) - 1).bit_length())
    b_w = max(1, (len(b_names) - 1).bit_length())

    def enum(name, prefix, items, width):
        lines = [f"  typedef enum logic [{width - 1}:0] {{"]
        for index, item in enumerate(items):
            comma = "," if index + 1 < len(items) else ""
            lines.append(f"    {prefix}{item} = {width}'d{index}{comma}")
        lines.append(f"  }} {name};")
        return lines

    def reg_map(names, label):
        values = [str(registers.index(name)) if name in registers else "-1" for name in names]
        lines = [f"  localparam int {label}[{len(names)}] = '{{"]
        for start in range(0, len(values), 12):
            chunk = ", ".join(values[start:start + 12])
            comma = "," if start + 12 < len(values) else ""
            lines.append(f"      {chunk}{comma}")
        lines.append("  };")
        return lines

    out = [
        RULE,
        "// bat_hom_seq_pkg.sv: homography sequence table, generated by gen_hom_seq.py",
        RULE,
        "",
        "package bat_hom_seq_pkg;",
        "",
        f"  localparam int NUM_STEPS = {len(slots)};",
        f"  localparam int STEP_LATENCY = {LATENCY};",
        f"  localparam int STEP_W = {step_w};",
        f"  localparam int NUM_REGS = {len(registers)};",
        f"  localparam int NUM_SRC_A = {len(a_names)};",
        f"  localparam int NUM_SRC_B = {len(b_names)};",
        f"  localparam int HOM_LANES = {LANES};",
        "",
    ]
    out += enum("hom_reg_e", "REG_", registers, reg_w) + [""]
    out += enum("hom_src_a_e", "SRC_A_", a_names, a_w) + [""]
    out += enum("hom_src_b_e", "SRC_B_", b_names, b_w) + [""]
    out += enum("hom_shift_e", "SHIFT_", [str(shift) for shift in SHIFTS], 3) + [""]
    out += [
        "  // Register read by each source, -1 for inputs and constants",
    ]
    out += reg_map(a_names, "SRC_A_REG") + [""]
    out += reg_map(b_names, "SRC_B_REG") + [""]

    # Each lane selects among the sources its terms use, by a local index
    out += ["  // Sources seen by each lane, by local index"]
    out.append(f"  localparam int LANE_SEL_W = {sel_w};")
    for label, side_lists, max_count in (("A", lane_a, max_a), ("B", lane_b, max_b)):
        out.append(f"  localparam int LANE_{label}_MAX = {max_count};")
        counts = ", ".join(str(len(names)) for names in side_lists)
        out.append(f"  localparam int LANE_{label}_COUNT[HOM_LANES] = '{{{counts}}};")
        out.append(f"  localparam int LANE_{label}_SRC[HOM_LANES][LANE_{label}_MAX] = '{{")
        for lane, names in enumerate(side_lists):
            prefix = "SRC_A_" if label == "A" else "SRC_B_"
            padded = [f"int'({prefix}{name})" for name in names]
            padded += ["0"] * (max_count - len(names))
            comma = "," if lane + 1 < LANES else ""
            out.append(f"      '{{{', '.join(padded)}}}{comma}")
        out.append("  };")
        out.append("")
    out += ["  // Homography entry registers, [eye][row * 3 + column]",
            f"  localparam int HMAT_REG[{EYES}][9] = '{{"]
    for eye in range(EYES):
        values = ", ".join(str(registers.index(f"E{eye}_H{index}")) for index in range(9))
        comma = "," if eye + 1 < EYES else ""
        out.append(f"      '{{{values}}}{comma}")
    out += ["  };", ""]
    out += [
        "  typedef struct packed {",
        "    logic       enable;",
        "    logic       negate;",
        "    logic [LANE_SEL_W-1:0] src_a;",
        "    logic [LANE_SEL_W-1:0] src_b;",
        "  } hom_lane_t;",
        "",
        "  typedef struct packed {",
        "    hom_lane_t [HOM_LANES-1:0] lane;",
        "    hom_shift_e                shift;",
        "    logic                      round_down;",
        "    logic                      write;",
        "    hom_reg_e                  dest;",
        "  } hom_step_t;",
        "",
        "  function automatic hom_step_t hom_step(logic [STEP_W-1:0] index);",
        "    hom_step_t step;",
        "    step = '0;",
        "    case (index)",
    ]
    for cycle, chosen in enumerate(slots):
        if chosen is None:
            continue
        op = ops[chosen]
        out.append(f"      {step_w}'d{cycle}: begin")
        for lane, (a, b, negate) in enumerate(op.terms):
            local_a = lane_a[lane].index(a)
            local_b = lane_b[lane].index(b)
            sign = "-" if negate else "+"
            out.append(f"        // {sign} {a} x {b}")
            out.append(f"        step.lane[{lane}] = '{{1'b1, 1'b{int(negate)}, {sel_w}'d{local_a}, "
                       f"{sel_w}'d{local_b}}};")
        out.append(f"        step.shift = SHIFT_{op.shift};")
        if op.round_down:
            out.append("        step.round_down = 1'b1;")
        out.append("        step.write = 1'b1;")
        out.append(f"        step.dest = REG_{op.dest};")
        out.append("      end")
    out += [
        "      default: ;",
        "    endcase",
        "    return step;",
        "  endfunction",
        "",
        "endpackage",
    ]
    return "\n".join(out) + "\n"


def render_header(ops):
    names = ",\n".join(f'    "{op.dest}"' for op in ops)
    return "\n".join([
        "/* " + "=" * 76,
        " * bat_hom_regs.h: homography register names, generated by gen_hom_seq.py",
        " * " + "=" * 76,
        " */",
        "",
        "#ifndef BAT_HOM_REGS_H",
        "#define BAT_HOM_REGS_H",
        "",
        f"static const int kHomNumRegs = {len(ops)};",
        "",
        "static const char* const kHomRegNames[] = {",
        names,
        "};",
        "",
        "#endif",
        "",
    ])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", default="rtl/bat_hom_seq_pkg.sv")
    parser.add_argument("--header", default="dv/unit/homography/bat_hom_regs.h")
    args = parser.parse_args()
    ops = build_ops()
    slots = schedule(ops)
    with open(args.header, "w") as handle:
        handle.write(render_header(ops))
    with open(args.output, "w") as handle:
        handle.write(render(ops, slots))
    # The committed file is the formatter's output
    formatter = shutil.which("verible-verilog-format")
    if formatter is None:
        raise SystemExit("gen_hom_seq: verible-verilog-format is not on PATH")
    subprocess.run([formatter, "--indentation_spaces=2", "--column_limit=100", "--inplace",
                    args.output], check=True)
    print(f"{len(ops)} operations in {len(slots)} steps")


if __name__ == "__main__":
    main()
