import os
import shlex
import sys
from pathlib import Path

import pytest
from filelock import FileLock

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
if str(ROOT / "dv") not in sys.path:
    sys.path.insert(0, str(ROOT / "dv"))

from tb.runner import PUBLIC_ARGS, make_options, public_config, waiver_config  # noqa: E402

MODEL_DIR = ROOT / "dv" / "model"
RTL_DIR = ROOT / "rtl"
# the clock-gate checker binds into units outside bv_commit too, which Verilator
# skips when they are not in the design
CHECKERS = (ROOT / "dv" / "sva" / "bv_commit_checker.sv", ROOT / "dv" / "sva" / "bv_pwr_checker.sv")
BUILD_ROOT = ROOT / "build" / "unit_commit"
TOPLEVEL = "bv_commit"

# two compile jobs per build, since xdist workers build side by side
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

BUILDS = {
    "default": (4, 8, 16384),
    "min": (1, 4, 4096),
    "max": (8, 8, 65536),
}

# build, cocotb test, seed, cycles, extra settings
RUNS = [
    ("default", "full_rate", 11, 200000, {"BV_REQUIRE_SPLITS": "1"}),
    ("min", "full_rate", 12, 60000, {}),
    ("max", "full_rate", 13, 40000, {}),
    ("default", "mixed_lanes", 21, 40000, {}),
    ("min", "mixed_lanes", 22, 20000, {}),
    ("max", "mixed_lanes", 23, 20000, {}),
    ("default", "reset_under_traffic", 31, 30000, {}),
    ("min", "reset_under_traffic", 32, 15000, {}),
    ("max", "reset_under_traffic", 33, 15000, {}),
]

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "+1364-2005ext+v",
    "+1800-2017ext+sv",
]


def file_list():
    """Sources and include folders of the shortest .f list that holds bv_commit.v."""
    found = []
    for candidate in sorted(RTL_DIR.glob("*.f")):
        tokens = []
        for line in candidate.read_text().splitlines():
            line = line.split("//", 1)[0].strip()
            if line:
                tokens += shlex.split(line)
        if not any(Path(token).name == "bv_commit.v" for token in tokens):
            continue
        sources, includes = [], []
        for token in tokens:
            if token.startswith("+incdir+"):
                includes += [ROOT / path for path in token[len("+incdir+"):].split("+") if path]
            elif not token.startswith(("+", "-")):
                sources.append(ROOT / token)
        found.append((len(sources), candidate.name, sources, includes))
    if not found:
        raise FileNotFoundError("no file list in rtl/ holds bv_commit.v")
    _, _, sources, includes = min(found)
    return sources, includes


def build(name):
    ports, prios, cells = BUILDS[name]
    sources, includes = file_list()
    # the clock gate's latch is waived as in make lint
    sources = [waiver_config(), public_config(TOPLEVEL, "public_commit.vlt")] + sources + list(CHECKERS)
    build_dir = BUILD_ROOT / name
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    with FileLock(str(build_dir) + ".lock"), make_options():
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=TOPLEVEL,
            parameters={"NUM_PORTS": ports, "NUM_PRIOS": prios, "NUM_CELLS": cells},
            build_args=BUILD_ARGS + PUBLIC_ARGS,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            log_file=build_dir / "build.log",
        )
    return runner, build_dir


@pytest.mark.parametrize(
    "build_name,testcase,seed,cycles,extra",
    RUNS,
    ids=["%s-%s" % (run[0], run[1]) for run in RUNS],
)
def test_commit(build_name, testcase, seed, cycles, extra):
    for path in (MODEL_DIR, HERE):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    runner, build_dir = build(build_name)
    ports, prios, cells = BUILDS[build_name]
    test_dir = build_dir / testcase
    test_dir.mkdir(exist_ok=True)
    env = {
        "BV_NUM_PORTS": str(ports),
        "BV_NUM_PRIOS": str(prios),
        "BV_NUM_CELLS": str(cells),
        "BV_SEED": str(seed),
        "BV_CYCLES": os.environ.get("BV_COMMIT_CYCLES", str(cycles)),
    }
    env.update(extra)
    log = test_dir / "sim.log"
    try:
        results = runner.test(
            test_module="commit_bench",
            hdl_toplevel=TOPLEVEL,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=test_dir,
            extra_env=env,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
            results_xml=str(test_dir / "results.xml"),
            log_file=log,
        )
    except (SystemExit, RuntimeError):
        pytest.fail("%s failed, first errors:\n%s" % (testcase, first_errors(log)), pytrace=False)
    total, failed = get_results(results)
    assert total == 1, "expected one cocotb test, ran %d" % total
    assert failed == 0, "see %s" % log


def first_errors(log, count=40):
    lines = []
    if log.exists():
        text = log.read_text(errors="replace").splitlines()
        for number, line in enumerate(text):
            if " ERROR " in line or "AssertionError" in line or "%Error" in line:
                lines += text[number:number + 5]
            if len(lines) >= count:
                break
    return "\n".join(lines[:count]) or "no error lines in %s" % log
