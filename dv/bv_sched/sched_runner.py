import os
from pathlib import Path

from filelock import FileLock

from tb import runner

ROOT = runner.ROOT
SOURCE_ROOT = runner.SOURCE_ROOT
# next to the engine's builds, so BV_SIM_ROOT moves both and the build names never meet
BUILD_ROOT = Path(str(runner.BUILD_ROOT) + "_sched")
TOPLEVEL = "bv_sched_top"
FILE_LIST = SOURCE_ROOT / "rtl" / "sched.f"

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
    return runner.BUILD_ARGS + runner.PUBLIC_ARGS


def build_sources():
    """Sources of rtl/sched.f, the bound checkers of the scheduler and the FIFO checker."""
    sources, includes, defines = runner.read_file_list(FILE_LIST)
    checkers = sorted((SOURCE_ROOT / "dv" / "bv_sched" / "sva").glob("*.sv"))
    checkers.append(SOURCE_ROOT / "dv" / "sva" / "bv_fifo_checker.sv")
    include_dir = SOURCE_ROOT / "rtl" / "include"
    if include_dir not in includes:
        includes.append(include_dir)
    configs = [runner.waiver_config(), public_config()]
    return configs + sources + checkers, includes, defines


def build(name, waves=False):
    """Build bv_sched_top for one of BUILDS into build/sim_sched/<name>, once per change of its inputs."""
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    waves = waves or os.environ.get("WAVES") == "1"
    parameters = BUILDS[name]
    build_dir = BUILD_ROOT / name
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    with FileLock(str(BUILD_ROOT / (name + ".lock"))):
        sources, includes, defines = build_sources()
        # the engine's stamp covers its own argument list, so the scheduler's goes in with the parameters
        stamp = runner._stamp(sources, includes, defines,
                              dict(parameters, WAVES=int(waves), MAKE=runner.MAKE_OPTIONS, ARGS=" ".join(build_args())))
        stamp_file = build_dir / "build.stamp"
        executable = build_dir / TOPLEVEL
        simulator = cocotb_runner.get_runner("verilator")
        if not (executable.exists() and stamp_file.exists() and stamp_file.read_text() == stamp):
            if stamp_file.exists():
                stamp_file.unlink()
            log_file = build_dir.parent / (name + ".build.log")
            try:
                with runner.make_options():
                    simulator.build(
                        sources=sources,
                        includes=includes,
                        defines=defines,
                        parameters=parameters,
                        build_args=build_args(),
                        hdl_toplevel=TOPLEVEL,
                        build_dir=build_dir,
                        timescale=("1ns", "1ps"),
                        waves=waves,
                        log_file=log_file,
                    )
            except (RuntimeError, SystemExit) as error:
                raise RuntimeError("build %s failed:\n%s" % (name, runner._tail(log_file))) from error
            stamp_file.write_text(stamp)
    return simulator, build_dir


def run(name, module, testcase, seed, waves=False):
    """Run one cocotb test of a test module on a build, each run in its own folder."""
    waves = waves or os.environ.get("WAVES") == "1"
    simulator, build_dir = build(name, waves)
    parameters = BUILDS[name]
    test_dir = build_dir / "run" / ("%s.%s" % (module, testcase))
    env = {"BV_BUILD": name, "BV_SEED": str(seed)}
    env.update({"BV_" + key: str(value) for key, value in parameters.items()})
    log_file = test_dir / "sim.log"
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+%d" % seed]
    try:
        simulator.test(
            test_module=module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=test_dir,
            plusargs=plusargs + os.environ.get("BV_PLUSARGS", "").split(),
            extra_env=env,
            waves=waves,
            log_file=log_file,
        )
    except (RuntimeError, SystemExit) as error:
        raise AssertionError("%s on build %s failed:\n%s" % (testcase, name, runner._tail(log_file))) from error
