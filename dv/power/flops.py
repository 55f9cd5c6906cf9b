"""Flop count behind every clock gate of bv_top, read from the elaborated netlist."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CLOCK = "clk_core"
RAM_FLOP_BITS = 4096
GATE_PORTS = ("clk", "en", "test_en", "gclk")
FLOP_TYPE = re.compile(r"^\$_?(a|al|s)?dff(e|sr|sre|ce)?")
DRIVER = re.compile(r"^\$driver\$(.*?)(\[\d+:\d+\])?$")

BUILDS = {
    "default": (4, 8, 16384),
    "min": (1, 4, 4096),
    "max": (8, 8, 65536),
    "formal": (2, 2, 32),
}


def netlist(flist, params, out_json, top="bv_top"):
    """Flops and memory write ports of the flattened design, as Yosys JSON."""
    ports, prios, cells = params
    script = "; ".join([
        "read_slang --top %s -G NUM_PORTS=%d -G NUM_PRIOS=%d -G NUM_CELLS=%d -f %s" % (top, ports, prios, cells, flist),
        "hierarchy -top %s" % top,
        "proc",
        "flatten",
        "opt_clean",
        "select -set keep t:$*dff* t:$memwr_v2",
        "delete t:* @keep %d",
        "write_json %s" % out_json,
    ])
    log = Path(out_json).with_suffix(".log")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("yosys failed (log %s):\n%s" % (log, result.stdout[-3000:] + result.stderr[-3000:]))
    return json.loads(Path(out_json).read_text())


def unit_of(name):
    """Instance below the top that holds a net, or top."""
    first = name.split(".", 1)[0]
    return first if first.startswith("u_") and "." in name else "top"


def owner(cell_name, names):
    """Register a flop belongs to.

    read_slang names a flop cell after the register it drives. Otherwise the
    deepest net name of its output is taken, which can be a port it feeds.
    """
    match = DRIVER.match(cell_name)
    if match:
        return match.group(1)
    return min(names, key=lambda name: (-name.count("."), len(name))) if names else "(unnamed)"


def build_table(design, params, top="bv_top"):
    module = design["modules"][top]
    nets = {name: net["bits"] for name, net in module["netnames"].items() if not net.get("hide_name")}
    names_of_bit = {}
    for name, bits in nets.items():
        for index, bit in enumerate(bits):
            if isinstance(bit, int):
                names_of_bit.setdefault(bit, []).append((name, index))

    clock_bit = nets[CLOCK][0]
    gates = {}
    for name in nets:
        if name.endswith(".gclk"):
            path = name[:-len(".gclk")]
            if all(path + "." + port in nets for port in GATE_PORTS):
                gates[nets[name][0]] = path

    table = {
        "top": top,
        "params": dict(zip(("NUM_PORTS", "NUM_PRIOS", "NUM_CELLS"), params)),
        "clock": CLOCK,
        "ram_flop_bits": RAM_FLOP_BITS,
        "gates": {},
        "always_on": {},
        "macros": [],
        "other_clocks": [],
    }
    for bit, path in gates.items():
        en_bit = nets[path + ".en"][0]
        if isinstance(en_bit, int):
            # read the widest net that carries the enable, so a vector is read once per cycle
            signal, index = min(names_of_bit[en_bit], key=lambda item: (-len(nets[item[0]]), item[0].count("."),
                                                                         len(item[0])))
        else:
            signal, index = None, int(en_bit == "1")
        # a gate clocked from another gate's gclk is enabled only when that one is
        clock = nets[path + ".clk"][0]
        parent = gates.get(clock)
        if parent is None and clock != clock_bit:
            table["other_clocks"].append({"register": path, "flops": 0})
        table["gates"][path] = {"unit": unit_of(path), "flops": 0, "registers": {},
                                "signal": signal, "bit": index, "fallback": path + ".en", "parent": parent}

    def add(clock, name, width):
        group = None
        if clock == clock_bit:
            group = table["always_on"].setdefault(name, {"unit": unit_of(name), "flops": 0})
            group["flops"] += width
        elif clock in gates:
            group = table["gates"][gates[clock]]
            group["flops"] += width
            group["registers"][name] = group["registers"].get(name, 0) + width
        else:
            table["other_clocks"].append({"register": name, "flops": width})

    memories = module.get("memories", {})
    seen_memories = set()
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        if kind == "$memwr_v2":
            name = cell["parameters"]["MEMID"].lstrip("\\")
            if name in seen_memories:
                continue
            seen_memories.add(name)
            memory = memories[name]
            bits = memory["width"] * memory["size"]
            if bits > RAM_FLOP_BITS:
                table["macros"].append({"memory": name, "unit": unit_of(name), "bits": bits})
            else:
                add(cell["connections"]["CLK"][0], name, bits)
        elif FLOP_TYPE.match(kind):
            width = int(cell["parameters"]["WIDTH"], 2)
            q_bits = [bit for bit in cell["connections"]["Q"] if isinstance(bit, int)]
            name = owner(cell_name, [item[0] for item in names_of_bit.get(q_bits[0], [])] if q_bits else [])
            add(cell["connections"]["CLK"][0], name, width)

    units = {}
    for group in list(table["gates"].values()) + list(table["always_on"].values()):
        units.setdefault(group["unit"], {"gated": 0, "always_on": 0, "gates": 0})
    for group in table["gates"].values():
        units[group["unit"]]["gated"] += group["flops"]
        units[group["unit"]]["gates"] += 1
    for group in table["always_on"].values():
        units[group["unit"]]["always_on"] += group["flops"]
    table["units"] = units
    return table


def summary(table):
    lines = ["%-12s %6s %8s %9s" % ("unit", "gates", "gated", "always on")]
    for unit, counts in sorted(table["units"].items()):
        lines.append("%-12s %6d %8d %9d" % (unit, counts["gates"], counts["gated"], counts["always_on"]))
    for macro in table["macros"]:
        lines.append("RAM macro %s: %d bits, not counted" % (macro["memory"], macro["bits"]))
    for other in table["other_clocks"]:
        lines.append("on an unknown clock: %s (%d flops)" % (other["register"], other["flops"]))
    return "\n".join(lines)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="default", choices=sorted(BUILDS))
    parser.add_argument("--flist", default="rtl/bv.f")
    parser.add_argument("--top", default="bv_top")
    parser.add_argument("--out", default=None, help="table file, build/pwr/<build>/flops.json by default")
    parser.add_argument("--groups", action="store_true", help="print every gated group")
    args = parser.parse_args(argv)

    out = Path(args.out) if args.out else ROOT / "build" / "pwr" / args.build / "flops.json"
    out.parent.mkdir(parents=True, exist_ok=True)
    design = netlist(args.flist, BUILDS[args.build], out.with_name("netlist.json"), args.top)
    table = build_table(design, BUILDS[args.build], args.top)
    out.write_text(json.dumps(table, indent=1, sort_keys=True))
    print(summary(table))
    if args.groups:
        for path, group in sorted(table["gates"].items()):
            print("%-45s %6d  %s[%d]" % (path, group["flops"], group["signal"], group["bit"]))
    if table["other_clocks"]:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
