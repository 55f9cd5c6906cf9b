#!/usr/bin/env python3
"""Gate-level simulation of one build of a block in Icarus, from X and with top-level traffic."""

import argparse
import json
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from collections import namedtuple
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
SCHED = HERE.parent / "bv_sched"
for path in (HERE, HERE.parent, SCHED, SCHED / "tests"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import sched_runner  # noqa: E402
from gate_level import PROBE  # noqa: E402
from tb import runner  # noqa: E402

Block = namedtuple("Block", "top file_list builds module prefix")

# the engine keeps the flow variant names of its builds, bv_sched's carry the prefix of make synth-sched
BLOCKS = {
    "bv_top": Block("bv_top", "rtl/bv.f", runner.BUILDS, "netlist", ""),
    "bv_sched_top": Block("bv_sched_top", "rtl/sched.f", sched_runner.BUILDS, "sched_netlist", "sched-"),
}
TESTS = ("from_x", "traffic")

# the enable latch of the clock gate and every flop store their state in these primitives
STATE_UDP = re.compile(r"^\s*(altos_(?:dff|latch)\w*)\s*\(\s*(\w+)\s*,")
MODULE = re.compile(r"^\s*module\s+(\w+)")
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


def fail(text):
    print("gls: %s" % text, file=sys.stderr)
    sys.exit(1)


def tail(path, lines=40):
    try:
        return "\n".join(Path(path).read_text(errors="replace").splitlines()[-lines:])
    except OSError:
        return "(no log at %s)" % path


def netlist_path(work, variant):
    return work / "results" / "asap7" / "belvedere" / variant / "1_2_yosys.v"


def synthesize(block, build, work):
    """Netlist of one build from the synthesis step of the flow."""
    flow_home = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
    if not Path(flow_home, "Makefile").is_file():
        fail("no OpenROAD flow at %s" % flow_home)
    params = block.builds[build]
    variant = block.prefix + build
    netlist = netlist_path(work, variant)
    env = dict(os.environ, FLOW_HOME=flow_home, TMPDIR="/tmp", BV_FLIST=block.file_list, DESIGN_NAME=block.top)
    # the flow is a make of its own, and yosys-abc hangs on a long TMPDIR
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    command = ["make", "-f", str(Path(flow_home, "Makefile")), "DESIGN_CONFIG=%s" % (ROOT / "syn" / "config.mk"),
               "WORK_HOME=%s" % work, "FLOW_VARIANT=%s" % variant,
               "VERILOG_TOP_PARAMS=NUM_PORTS %(NUM_PORTS)d NUM_PRIOS %(NUM_PRIOS)d NUM_CELLS %(NUM_CELLS)d" % params,
               str(netlist)]
    log = work / ("synth-%s.log" % variant)
    work.mkdir(parents=True, exist_ok=True)
    print("gls: synthesis of %s, build %s, log %s" % (block.top, build, log), flush=True)
    start = time.monotonic()
    with open(log, "w") as handle:
        status = subprocess.run(command, cwd=ROOT, env=env, stdout=handle, stderr=subprocess.STDOUT).returncode
    print("gls: synthesis ended after %d s" % (time.monotonic() - start))
    if status != 0 or not netlist.is_file():
        fail("synthesis failed (exit %d):\n%s" % (status, tail(log)))
    return netlist


def cell_models():
    folder = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7", "verilog", "stdcell")
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(path) for path in models if not path.is_file()]
    if len(models) < 2 or missing:
        fail("cell models missing in %s %s" % (folder, missing))
    return models


def code_of(path):
    text = Path(path).read_text(errors="replace")
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return [line.split("//", 1)[0] for line in text.splitlines()]


def no_initializers(paths):
    """No initial block, so nothing can give a flop or latch a value before reset."""
    for path in paths:
        for number, line in enumerate(code_of(path), 1):
            if re.search(r"\binitial\b|\$deposit", line):
                fail("%s:%d sets a value before reset: %s" % (path, number, line.strip()))


def state_nets(models):
    """Module name to the nets its flop or latch primitives drive, and the set of all modules."""
    nets = {}
    modules = set()
    for path in models:
        module = None
        for line in code_of(path):
            match = MODULE.match(line)
            if match:
                module = match.group(1)
                modules.add(module)
                continue
            match = STATE_UDP.match(line)
            if match and module is not None and not match.group(1).endswith("_err"):
                nets.setdefault(module, []).append(match.group(2))
    if not nets:
        fail("no flop or latch primitive found in the cell models")
    return nets, modules


def netlist_cells(netlist, top):
    cells = []
    module = None
    for line in Path(netlist).read_text().splitlines():
        match = MODULE.match(line)
        if match:
            if module is not None:
                fail("the netlist holds more than one module (%s and %s)" % (module, match.group(1)))
            module = match.group(1)
            continue
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS:
            cells.append((match.group(1), match.group(2)))
    if module != top:
        fail("the netlist's module is %s, not %s" % (module, top))
    if not cells:
        fail("no cell instance parsed from %s" % netlist)
    return cells


def check_count(cells, work, variant):
    """The parsed instances must match the cell count of the flow's own report."""
    report = work / "reports" / "asap7" / "belvedere" / variant / "synth_stat.txt"
    if not report.is_file():
        fail("no synthesis report at %s" % report)
    match = re.search(r"^\s*(\d+)\s+[-+.\dEe]+\s+cells\s*$", report.read_text(), re.M)
    if not match:
        fail("no cell count in %s" % report)
    if int(match.group(1)) != len(cells):
        fail("%d cell instances parsed from the netlist, the synthesis report counts %s" % (len(cells), match.group(1)))


def write_probe(cells, nets, modules, folder, top):
    """A second root that gathers the state net of every flop and latch into one vector."""
    unknown = sorted({kind for kind, _ in cells if kind not in modules})
    if unknown:
        fail("cells without a model: %s" % ", ".join(unknown))
    bits = []
    for kind, name in cells:
        for net in nets.get(kind, ()):
            bits.append((kind, name, net))
    if not bits:
        fail("the netlist holds no flop or latch")
    lines = ["module %s;" % PROBE, "", "  wire [%d:0] state;" % (len(bits) - 1), ""]
    for index, (_, name, net) in enumerate(bits):
        # an escaped name ends at white space
        lines.append("  assign state[%d] = %s.%s%s.%s;" % (index, top, name, " " if name.startswith("\\") else "", net))
    lines += ["", "endmodule", ""]
    folder.mkdir(parents=True, exist_ok=True)
    probe = folder / (PROBE + ".v")
    probe.write_text("\n".join(lines))
    names = folder / "state.json"
    names.write_text(json.dumps([["%s/%s" % (name.lstrip("\\"), net), kind] for kind, name, net in bits]))
    kinds = {}
    for kind, _ in cells:
        kinds[kind] = kinds.get(kind, 0) + 1
    state_cells = sum(count for kind, count in kinds.items() if kind in nets)
    latches = sum(count for kind, count in kinds.items() if kind in nets and kind.startswith(("ICG", "DHL", "DLL")))
    print("gls: %d cells, %d of them flops or latches (%d latches), %d state bits probed"
          % (len(cells), state_cells, latches, len(bits)))
    return probe, names


def results_of(xml_file, testcase):
    """Pass or the failure text of one test in a cocotb result file."""
    if not Path(xml_file).is_file():
        return "no result file %s" % xml_file
    try:
        tree = ElementTree.parse(xml_file)
    except ElementTree.ParseError as error:
        return "unreadable result file %s: %s" % (xml_file, error)
    cases = [case for case in tree.iter("testcase") if case.get("name", "").split(".")[-1] == testcase]
    if len(cases) != 1:
        return "%d results for %s in %s" % (len(cases), testcase, xml_file)
    case = cases[0]
    for tag in ("failure", "error", "skipped"):
        found = case.find(tag)
        if found is not None:
            return "%s: %s" % (tag, found.get("message") or (found.text or "").strip()[:400])
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", choices=sorted(BLOCKS), default="bv_top")
    parser.add_argument("--build", choices=sorted(runner.BUILDS), default="min")
    parser.add_argument("--seed", type=int, default=901)
    parser.add_argument("--test", action="append", choices=TESTS, help="run only this test")
    parser.add_argument("--no-synth", action="store_true", help="reuse the netlist already in build/gls")
    args = parser.parse_args(argv)

    from cocotb_tools import runner as cocotb_runner

    block = BLOCKS[args.top]
    top = block.top
    variant = block.prefix + args.build
    work = ROOT / "build" / "gls"
    if args.no_synth:
        netlist = netlist_path(work, variant)
        if not netlist.is_file():
            fail("no netlist at %s" % netlist)
    else:
        netlist = synthesize(block, args.build, work)
    models = cell_models()
    no_initializers(models + [netlist])
    nets, modules = state_nets(models)
    sim = work / "sim" / variant
    cells = netlist_cells(netlist, top)
    check_count(cells, work, variant)
    probe, names = write_probe(cells, nets, modules, sim, top)

    simulator = cocotb_runner.get_runner("icarus")
    try:
        simulator.build(
            sources=[netlist] + models + [probe],
            hdl_toplevel=top,
            build_args=["-s", PROBE],
            build_dir=sim,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=sim / "build.log",
        )
    except (RuntimeError, SystemExit, subprocess.CalledProcessError) as error:
        fail("Icarus build failed (%s):\n%s" % (error, tail(sim / "build.log")))

    params = block.builds[args.build]
    failed = []
    for testcase in args.test or TESTS:
        test_dir = sim / testcase
        out = test_dir / "out"
        out.mkdir(parents=True, exist_ok=True)
        for old in out.glob("*.json"):
            old.unlink()
        env = {"BV_BUILD": args.build, "BV_SEED": str(args.seed), "BV_GLS_STATE": str(names), "BV_GLS_OUT": str(out)}
        env.update({"BV_" + key: str(value) for key, value in params.items()})
        xml_file = test_dir / "results.xml"
        print("gls: running %s, log %s" % (testcase, test_dir / "sim.log"), flush=True)
        start = time.monotonic()
        try:
            simulator.test(
                test_module=block.module,
                hdl_toplevel=top,
                hdl_toplevel_lang="verilog",
                testcase=testcase,
                seed=args.seed,
                build_dir=sim,
                test_dir=test_dir,
                results_xml=str(xml_file),
                extra_env=env,
                log_file=test_dir / "sim.log",
            )
        except (RuntimeError, SystemExit, subprocess.CalledProcessError) as error:
            print("gls: %s: the simulator stopped (%s)" % (testcase, error))
        problem = results_of(xml_file, testcase)
        summary = out / (testcase + ".json")
        if summary.is_file():
            print("gls: %s: %s" % (testcase, summary.read_text().strip()))
        elif problem is None:
            problem = "no summary %s" % summary
        if problem is None:
            print("gls: %s passed in %d s" % (testcase, time.monotonic() - start))
        else:
            print("gls: %s FAILED: %s\n%s" % (testcase, problem, tail(test_dir / "sim.log", 30)))
            failed.append(testcase)
    if failed:
        print("gls: failed: %s" % ", ".join(failed))
        return 1
    print("gls: every test passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
