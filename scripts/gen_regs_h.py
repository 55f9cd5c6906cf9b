#!/usr/bin/env python3
"""Generate include/bv_regs.h and include/bv_sched_regs.h from the shared definitions."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
DEFS = ROOT / "rtl" / "include" / "bv_defs.vh"
HEADER = ROOT / "include" / "bv_regs.h"

# the register map leaves room for 8 priorities per port, x = 8 * port + priority
MAP_PRIOS = 8

# port totals sit in pairs, not named in the shared definitions
PORT_TOTAL_OFFSETS = (("IN_PORT_TOTAL", 0x0), ("OUT_PORT_TOTAL", 0x4))

LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
SECTION = re.compile(r"^\s*//\s*(.+?)\s*$")
SIZED = re.compile(r"(\d+)?'([hdb])([0-9a-fA-F_]+)")


def literal(match):
    base = {"h": 16, "d": 10, "b": 2}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


def evaluate(expression, known):
    """Evaluate a constant expression of literals, names and + - * << >>."""
    text = SIZED.sub(literal, expression)
    text = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(known[m.group(0)]), text)
    if not re.fullmatch(r"[\d\s+\-*()<>]+", text):
        raise ValueError(f"unsupported expression: {expression}")
    return int(eval(text, {"__builtins__": {}}))  # noqa: S307, digits and operators only


def parse(path):
    """Return the sections of bv_defs.vh as (title, [(name, value, is_hex)])."""
    sections = []
    known = {}
    title = None
    for line in path.read_text().splitlines():
        section = SECTION.match(line)
        if section:
            title = section.group(1)
            continue
        match = LOCALPARAM.match(line)
        if not match:
            continue
        if title is None:
            raise ValueError(f"{path}: localparam before any section comment")
        name, expression = match.group(1), match.group(2).strip()
        value = evaluate(expression, known)
        known[name] = value
        if not sections or sections[-1][0] != title:
            sections.append((title, []))
        sections[-1][1].append((name, value, "'h" in expression))
    return sections, known


def engine_macros():
    """Map room, port total pairs, address and field macros of bv_top."""
    lines = [
        "/* register map room per port */",
        f"#define BV_MAP_PRIOS {MAP_PRIOS}u",
        "",
        "/* port total pairs */",
    ]
    for name, offset in PORT_TOTAL_OFFSETS:
        lines.append(f"#define BV_{name} 0x{offset:X}u")
    lines.append("")

    lines += [
        "/* register addresses */",
        "#define BV_ENTRY_INDEX(port, prio) (BV_MAP_PRIOS * (port) + (prio))",
        "#define BV_GPROF_ADDR(profile, offset) \\",
        "  (BV_REG_GPROF_BASE + BV_PROF_STRIDE * (profile) + (offset))",
        "#define BV_QPROF_ADDR(profile, offset) \\",
        "  (BV_REG_QPROF_BASE + BV_PROF_STRIDE * (profile) + (offset))",
        "#define BV_CURVE_K_ADDR(curve, k) \\",
        "  (BV_REG_CURVE_BASE + BV_CURVE_STRIDE * (curve) + BV_CURVE_K0 + 4u * (k))",
        "#define BV_CURVE_P_ADDR(curve, segment) \\",
        "  (BV_REG_CURVE_BASE + BV_CURVE_STRIDE * (curve) + BV_CURVE_P0 + 4u * (segment))",
        "#define BV_CURVE_SLOPE_ADDR(curve, segment) \\",
        "  (BV_REG_CURVE_BASE + BV_CURVE_STRIDE * (curve) + BV_CURVE_SLOPE0 + 4u * (segment))",
        "#define BV_GSEL_ADDR(port) (BV_REG_GSEL_BASE + BV_SEL_STRIDE * (port))",
        "#define BV_QSEL_ADDR(port) (BV_REG_QSEL_BASE + BV_SEL_STRIDE * (port))",
        "#define BV_PFC_ADDR(port, offset) (BV_REG_PFC_BASE + BV_PFC_STRIDE * (port) + (offset))",
        "#define BV_GCNT_ADDR(port, prio, offset) \\",
        "  (BV_REG_GCNT_BASE + BV_CNT_STRIDE * BV_ENTRY_INDEX(port, prio) + (offset))",
        "#define BV_QCNT_ADDR(port, queue, offset) \\",
        "  (BV_REG_QCNT_BASE + BV_CNT_STRIDE * BV_ENTRY_INDEX(port, queue) + (offset))",
        "#define BV_PORT_TOTAL_ADDR(port, offset) \\",
        "  (BV_REG_PORT_TOTAL_BASE + BV_PORT_TOTAL_STRIDE * (port) + (offset))",
        "#define BV_QSTAT_ADDR(port, queue, offset) \\",
        "  (BV_REG_QSTAT_BASE + BV_STAT_STRIDE * BV_ENTRY_INDEX(port, queue) + (offset))",
        "#define BV_GSTAT_ADDR(port, prio, offset) \\",
        "  (BV_REG_GSTAT_BASE + BV_STAT_STRIDE * BV_ENTRY_INDEX(port, prio) + (offset))",
        "",
        "/* field access */",
        "#define BV_GET_FIELD(word, lsb, width) (((word) >> (lsb)) & ((1u << (width)) - 1u))",
        "#define BV_SEL_FIELD_LSB(prio) (BV_SEL_FIELD_STRIDE * (prio))",
        "#define BV_BUILD_PORTS(word) BV_GET_FIELD(word, BV_BUILD_PORTS_LSB, 4u)",
        "#define BV_BUILD_PRIOS(word) BV_GET_FIELD(word, BV_BUILD_PRIOS_LSB, 4u)",
        "#define BV_BUILD_CNT_W(word) BV_GET_FIELD(word, BV_BUILD_CNT_W_LSB, 5u)",
        "#define BV_BUILD_CELLS(word) (BV_GET_FIELD(word, BV_BUILD_CELLS_LSB, 16u) << 8)",
        "",
    ]
    return lines


def sched_macros():
    """Map room, address and field macros of bv_sched."""
    return [
        "/* register map room per port */",
        f"#define BV_SCHED_MAP_QUEUES {MAP_PRIOS}u",
        "",
        "/* register addresses */",
        "#define BV_SCHED_NODE_INDEX(port, node) (BV_SCHED_NUM_NODES * (port) + (node))",
        "#define BV_SCHED_QUEUE_INDEX(port, queue) (BV_SCHED_MAP_QUEUES * (port) + (queue))",
        "#define BV_SCHED_PORT_ADDR(port, offset) \\",
        "  (BV_SCHED_REG_PORT_BASE + BV_SCHED_PORT_STRIDE * (port) + (offset))",
        "#define BV_SCHED_NODE_ADDR(port, node, offset) \\",
        "  (BV_SCHED_REG_NODE_BASE + BV_SCHED_NODE_STRIDE * BV_SCHED_NODE_INDEX(port, node) + (offset))",
        "#define BV_SCHED_QUEUE_ADDR(port, queue, offset) \\",
        "  (BV_SCHED_REG_QUEUE_BASE + BV_SCHED_QUEUE_STRIDE * BV_SCHED_QUEUE_INDEX(port, queue) + (offset))",
        "",
        "/* field access */",
        "#define BV_SCHED_GET_FIELD(word, lsb, width) (((word) >> (lsb)) & ((1u << (width)) - 1u))",
        "#define BV_SCHED_BUILD_PORTS(word) BV_SCHED_GET_FIELD(word, BV_SCHED_BUILD_PORTS_LSB, 4u)",
        "#define BV_SCHED_BUILD_PRIOS(word) BV_SCHED_GET_FIELD(word, BV_SCHED_BUILD_PRIOS_LSB, 4u)",
        "#define BV_SCHED_BUILD_CNT_W(word) BV_SCHED_GET_FIELD(word, BV_SCHED_BUILD_CNT_W_LSB, 5u)",
        "#define BV_SCHED_BUILD_CELLS(word) (BV_SCHED_GET_FIELD(word, BV_SCHED_BUILD_CELLS_LSB, 16u) << 8)",
        "#define BV_SCHED_QUEUE_CFG_NODE(word) BV_SCHED_GET_FIELD(word, BV_SCHED_QUEUE_CFG_NODE_LSB, BV_SCHED_NODE_W)",
        "",
    ]


# the macros after the shared constants, by name prefix
MACROS = {"BV_": engine_macros, "BV_SCHED_": sched_macros}


def source_name(path):
    """The path as the header names it, relative to the repository when inside it."""
    path = path.resolve()
    return path.relative_to(ROOT).as_posix() if path.is_relative_to(ROOT) else str(path)


def render(sections, prefix, defs):
    guard = f"{prefix}REGS_H"
    lines = [
        f"/* Generated by scripts/gen_regs_h.py from {source_name(defs)}, do not edit. */",
        f"#ifndef {guard}",
        f"#define {guard}",
        "",
    ]
    for title, entries in sections:
        lines.append(f"/* {title} */")
        for name, value, is_hex in entries:
            text = f"0x{value:04X}u" if is_hex else f"{value}u"
            lines.append(f"#define {prefix}{name} {text}")
        lines.append("")
    lines += MACROS[prefix]()
    lines += ["#endif", ""]
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--defs", type=Path, default=DEFS, help="shared definitions to read")
    parser.add_argument("--out", type=Path, default=HEADER, help="header to write")
    parser.add_argument("--prefix", default="BV_", choices=sorted(MACROS), help="prefix of every macro")
    args = parser.parse_args(argv)

    sections, _ = parse(args.defs)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(render(sections, args.prefix, args.defs))
    return 0


if __name__ == "__main__":
    sys.exit(main())
