from pathlib import Path

from tb import runner

ROOT = runner.ROOT
SOURCE_ROOT = runner.SOURCE_ROOT
# next to the engine's builds, so BV_SIM_ROOT moves both and the build names never meet
BUILD_ROOT = Path(str(runner.BUILD_ROOT) + "_sched")
TOPLEVEL = "bv_sched_top"
FILE_LIST = SOURCE_ROOT / "rtl" / "sched.f"
# line and branch coverage off in the checkers and the testbench, kept apart from the engine's exclusions
COVERAGE_CONFIG = SOURCE_ROOT / "dv" / "bv_sched" / "coverage.vlt"

BUILDS = {
    "default": {"NUM_PORTS": 4, "NUM_PRIOS": 8, "NUM_CELLS": 16384},
    "min": {"NUM_PORTS": 1, "NUM_PRIOS": 4, "NUM_CELLS": 4096},
    "max": {"NUM_PORTS": 8, "NUM_PRIOS": 8, "NUM_CELLS": 65536},
}

# the top ports, and the deficits and tokens that the saturation tests deposit into
PUBLIC = (
    ("bv_sched_top", "*"),
    ("bv_sched_arb", "deficit"),
    ("bv_sched_shaper", "tokens"),
    ("bv_sched_shaper_checker", "tokens_expected"),
)


def public_config():
    lines = ["`verilator_config"]
    for module, var in PUBLIC:
        lines.append('public_flat_rw -module "%s" -var "%s"' % (module, var))
    return runner._config_file("sched_public.vlt", "\n".join(lines) + "\n")


def build_args():
    return runner.BUILD_ARGS + runner.PUBLIC_ARGS + (runner.COVERAGE_ARGS if runner.COVERAGE else [])


def coverage_config():
    if not COVERAGE_CONFIG.is_file():
        raise FileNotFoundError("%s does not exist" % COVERAGE_CONFIG)
    return COVERAGE_CONFIG


def build_sources():
    """Sources of rtl/sched.f, the bound checkers of the scheduler, the FIFO checker and, with coverage, the reset hook."""
    sources, includes, defines = runner.read_file_list(FILE_LIST)
    checkers = sorted((SOURCE_ROOT / "dv" / "bv_sched" / "sva").glob("*.sv"))
    checkers.append(SOURCE_ROOT / "dv" / "sva" / "bv_fifo_checker.sv")
    include_dir = SOURCE_ROOT / "rtl" / "include"
    if include_dir not in includes:
        includes.append(include_dir)
    configs = [runner.waiver_config(), public_config()] + ([coverage_config()] if runner.COVERAGE else [])
    hooks = [runner.COVERAGE_HOOK] if runner.COVERAGE else []
    return configs + sources + checkers + hooks, includes, defines


# counts go to build/coverage/sched/<build>, beside the engine's in build/coverage/top
BENCH = runner.Bench(TOPLEVEL, BUILD_ROOT, BUILDS, build_sources, build_args, runner.COVERAGE, "sched")


def build(name, waves=False):
    """Build bv_sched_top for one of BUILDS into build/sim_sched/<name>, once per change of its inputs."""
    return runner.build(name, waves, BENCH)


def run(name, module, testcase, seed, waves=False):
    """Run one cocotb test of a test module on a build, each run in its own folder."""
    runner.run(name, module, testcase, seed, waves, BENCH)
