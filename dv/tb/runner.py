import hashlib
import os
import shlex
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

from filelock import FileLock

ROOT = Path(__file__).resolve().parents[2]
SOURCE_ROOT = ROOT
# BV_SIM_ROOT moves the builds, so that parallel work trees do not share them
BUILD_ROOT = Path(os.environ.get("BV_SIM_ROOT", ROOT / "build" / "sim"))
TOPLEVEL = "bv_top"

BUILDS = {
    "default": {"NUM_PORTS": 4, "NUM_PRIOS": 8, "NUM_CELLS": 16384},
    "min": {"NUM_PORTS": 1, "NUM_PRIOS": 4, "NUM_CELLS": 4096},
    "max": {"NUM_PORTS": 8, "NUM_PRIOS": 8, "NUM_CELLS": 65536},
}

BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "+1364-2005ext+v",
    "+1800-2017ext+sv",
    "-j", "2",
]

# The cocotb runner makes every signal public, which keeps Verilator from
# optimizing them away. The option after it takes that back, and a
# configuration file opens only what the testbench reads (see public_config).
PUBLIC_ARGS = ["--no-public-flat-rw"]

# The per-cycle code at -O1 and the start-up code at -O0. A -CFLAGS option would
# also reach the start-up files, which then take more than half of the compile
# time, so the levels go to make through MAKEFLAGS.
MAKE_OPTIONS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"


@contextmanager
def make_options():
    """MAKEFLAGS for the make step of a Verilator build, restored afterwards."""
    saved = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = " -- " + MAKE_OPTIONS
    try:
        yield
    finally:
        if saved is None:
            del os.environ["MAKEFLAGS"]
        else:
            os.environ["MAKEFLAGS"] = saved

# every test leaves line, branch and cover-point counts for make coverage, unless BV_COVERAGE=0
COVERAGE = os.environ.get("BV_COVERAGE", "1") != "0"
# -fno-split because the split optimization counts a function called from a continuous assignment, and some
# combinational blocks, only at their first evaluation at time zero, before the counts are zeroed at reset
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "-fno-split"]
COVERAGE_ROOT = Path(os.environ.get("BV_COVERAGE_ROOT", ROOT / "build" / "coverage"))
# zeroes the counts at the first reset release and leaves the proof of it in every data file
COVERAGE_HOOK = ROOT / "dv" / "tb" / "bv_cov_zero.sv"
COVERAGE_CONFIG = ROOT / "dv" / "coverage.vlt"


def read_file_list(path):
    """Sources, include directories and defines of a .f file, nested lists included."""
    path = Path(path)
    if not path.is_file():
        raise FileNotFoundError("file list %s does not exist" % path)
    sources, includes, defines = [], [], {}

    def resolve(name):
        name = os.path.expandvars(name)
        for base in (SOURCE_ROOT, path.parent):
            candidate = (base / name).resolve()
            if candidate.exists():
                return candidate
        raise FileNotFoundError("%s (listed in %s) does not exist" % (name, path))

    tokens = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        if line:
            tokens += shlex.split(line)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            nested = read_file_list(resolve(tokens[index + 1]))
            sources += nested[0]
            includes += nested[1]
            defines.update(nested[2])
            index += 2
            continue
        if token.startswith("+incdir+"):
            includes += [resolve(item) for item in token[len("+incdir+"):].split("+") if item]
        elif token.startswith("+define+"):
            for item in token[len("+define+"):].split("+"):
                if item:
                    name, _, value = item.partition("=")
                    defines[name] = value or "1"
        elif token.startswith("-I"):
            includes.append(resolve(token[2:]))
        elif token.startswith("-") or token.startswith("+"):
            raise ValueError("unsupported option %s in %s" % (token, path))
        else:
            sources.append(resolve(token))
        index += 1
    return sources, includes, defines


def _config_file(name, text):
    """A Verilator configuration file in the build root, replaced whole so that a parallel build never reads it half written."""
    path = BUILD_ROOT / name
    path.parent.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != text:
        scratch = path.with_name("%s.%d" % (name, os.getpid()))
        scratch.write_text(text)
        os.replace(scratch, path)
    return path


def waiver_config():
    """The Verilator waivers of scripts/lint_waivers.txt as a configuration file, shared with make lint."""
    lines = ["`verilator_config"]
    for line in (SOURCE_ROOT / "scripts" / "lint_waivers.txt").read_text().splitlines():
        fields = line.split(None, 4)
        if len(fields) == 5 and fields[0] == "verilator":
            lines.append('lint_off -rule %s -file "*%s" -match "%s"' % tuple(fields[1:4]))
    return _config_file("waivers.vlt", "\n".join(lines) + "\n")


def coverage_config():
    """The coverage exclusions of dv/coverage.vlt, which make coverage checks for their reasons."""
    if not COVERAGE_CONFIG.is_file():
        raise FileNotFoundError("%s does not exist" % COVERAGE_CONFIG)
    return COVERAGE_CONFIG


def public_config(module=TOPLEVEL, name="public.vlt"):
    """Signals open to the testbench: those of the top module and the enable of every clock gate.

    The enables are read by the enabled-flop monitor of dv/power. A test that
    reads any other signal below the top must add it here. The saturation test
    deposits into the error counters and the words of a flop bank, and into the
    history registers of the checkers that watch them, so that the deposit is
    not taken for a change at a gated edge.
    """
    text = '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' \
        'public_flat_rw -module "bv_clk_gate" -var "en"\n' % module
    if module == TOPLEVEL:
        text += 'public_flat_rw -module "bv_csr_reg" -var "q"\n' \
            'public_flat_rw -module "bv_ram_1r1w" -var "word_q"\n' \
            'public_flat_rw -module "bv_pwr_checker" -var "state_prev"\n' \
            'public_flat_rw -module "bv_stat_checker" -var "word_prev"\n'
    return _config_file(name, text)


def build_args():
    return BUILD_ARGS + PUBLIC_ARGS + (COVERAGE_ARGS if COVERAGE else [])


def build_sources():
    """Sources of rtl/bv.f, every bound checker of dv/sva and the include directory."""
    sources, includes, defines = read_file_list(SOURCE_ROOT / "rtl" / "bv.f")
    checkers = sorted((SOURCE_ROOT / "dv" / "sva").glob("*.sv"))
    include_dir = SOURCE_ROOT / "rtl" / "include"
    if include_dir not in includes:
        includes.append(include_dir)
    configs = [waiver_config(), public_config()] + ([coverage_config()] if COVERAGE else [])
    hooks = [COVERAGE_HOOK] if COVERAGE else []
    return configs + sources + checkers + hooks, includes, defines


def _stamp(sources, includes, defines, parameters, args):
    digest = hashlib.sha256()
    for item in args + sorted("%s=%s" % kv for kv in parameters.items()) + \
            sorted("%s=%s" % kv for kv in defines.items()):
        digest.update(item.encode())
    headers = []
    for directory in includes:
        headers += sorted(Path(directory).glob("*.vh")) + sorted(Path(directory).glob("*.svh"))
    for source in list(sources) + headers:
        digest.update(str(source).encode())
        digest.update(Path(source).read_bytes())
    return digest.hexdigest()


def _tail(path, lines=60):
    try:
        text = Path(path).read_text(errors="replace").splitlines()
    except OSError:
        return "(no log at %s)" % path
    return "\n".join(text[-lines:]) + "\n(full log: %s)" % path


class Bench:
    """A top level with its builds: where they go, what they compile and whether they count coverage."""

    def __init__(self, toplevel, root, builds, sources, args, coverage, coverage_folder="top"):
        self.toplevel = toplevel
        self.root = root
        self.builds = builds
        self.sources = sources
        self.args = args
        self.coverage = coverage
        self.coverage_folder = coverage_folder


def top_bench():
    return Bench(TOPLEVEL, BUILD_ROOT, BUILDS, build_sources, build_args, COVERAGE)


def build(name, waves=False, bench=None):
    """Build a bench's top level (bv_top by default) for one of its builds, once per change of its inputs."""
    from cocotb_tools import runner as cocotb_runner

    bench = bench or top_bench()
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    waves = waves or os.environ.get("WAVES") == "1"
    parameters = bench.builds[name]
    build_dir = bench.root / name
    bench.root.mkdir(parents=True, exist_ok=True)
    with FileLock(str(bench.root / (name + ".lock"))):
        sources, includes, defines = bench.sources()
        args = bench.args()
        stamp = _stamp(sources, includes, defines, dict(parameters, WAVES=int(waves), MAKE=MAKE_OPTIONS), args)
        stamp_file = build_dir / "build.stamp"
        executable = build_dir / bench.toplevel
        simulator = cocotb_runner.get_runner("verilator")
        if not (executable.exists() and stamp_file.exists() and stamp_file.read_text() == stamp):
            if stamp_file.exists():
                stamp_file.unlink()
            log_file = build_dir.parent / (name + ".build.log")
            try:
                with make_options():
                    simulator.build(
                        sources=sources,
                        includes=includes,
                        defines=defines,
                        parameters=parameters,
                        build_args=args,
                        hdl_toplevel=bench.toplevel,
                        build_dir=build_dir,
                        timescale=("1ns", "1ps"),
                        waves=waves,
                        log_file=log_file,
                    )
            except (RuntimeError, SystemExit) as error:
                raise RuntimeError("build %s failed:\n%s" % (name, _tail(log_file))) from error
            stamp_file.write_text(stamp)
    return simulator, build_dir


def run(name, module, testcase, seed, waves=False, bench=None):
    """Run one cocotb test of a test module on a build, each run in its own folder."""
    bench = bench or top_bench()
    waves = waves or os.environ.get("WAVES") == "1"
    simulator, build_dir = build(name, waves, bench)
    parameters = bench.builds[name]
    test_dir = build_dir / "run" / ("%s.%s" % (module, testcase))
    env = {"BV_BUILD": name, "BV_SEED": str(seed)}
    env.update({"BV_" + key: str(value) for key, value in parameters.items()})
    log_file = test_dir / "sim.log"
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+%d" % seed]
    if bench.coverage:
        coverage_file = COVERAGE_ROOT / bench.coverage_folder / name / ("%s.%s.dat" % (module, testcase))
        coverage_file.parent.mkdir(parents=True, exist_ok=True)
        if coverage_file.exists():
            coverage_file.unlink()
        plusargs.append("+verilator+coverage+file+%s" % coverage_file)
    try:
        results = simulator.test(
            test_module=module,
            hdl_toplevel=bench.toplevel,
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
        raise AssertionError("%s on build %s failed:\n%s" % (testcase, name, _tail(log_file))) from error

    # cocotb passes a run in which no test matched the name, or the test was skipped
    cases = ElementTree.parse(results).getroot().iter("testcase")
    ran = [case.get("name") for case in cases if case.find("skipped") is None]
    if ran != [testcase]:
        raise AssertionError("%s on build %s ran %s, not the one test %s" % (module, name, ran, testcase))
