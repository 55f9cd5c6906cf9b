"""Enabled-flop fraction of bv_top under an offered load, and the same run with CG_FORCE set."""

import argparse
import json
import math
import sys
from pathlib import Path

from filelock import FileLock

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for path in (HERE, HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import flops  # noqa: E402
from tb import runner  # noqa: E402

FLIST = "rtl/bv.f"
CHECKERS = "dv/sva"
LIMIT = 0.15
LOAD_SIGMAS = 5
SCOPE = "bv_top"
SUMMARY = ROOT / "build" / "pwr" / "enabled_fraction.json"
DEFAULTS = {"seed": 1, "load": 0.1, "cycles": 20000, "stat_every": 1000}


def flop_table(build_name, out, flist=FLIST):
    params = tuple(runner.BUILDS[build_name][key] for key in ("NUM_PORTS", "NUM_PRIOS", "NUM_CELLS"))
    design = flops.netlist(flist, params, out / "netlist.json")
    table = flops.build_table(design, params)
    table_file = out / "flops.json"
    table_file.write_text(json.dumps(table, indent=1, sort_keys=True))
    if table["other_clocks"]:
        raise RuntimeError("flops on an unknown clock:\n%s" % flops.summary(table))
    return table, table_file


def build(build_name, out, flist=FLIST, checkers=CHECKERS):
    """The top-level test build when the sources are the usual ones, so both share one Verilator build."""
    if flist == FLIST and checkers == CHECKERS:
        return runner.build(build_name)

    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources, includes, defines = runner.read_file_list(ROOT / flist)
    sources += sorted((ROOT / checkers).glob("*.sv"))
    include_dir = ROOT / "rtl" / "include"
    if include_dir not in includes:
        includes.append(include_dir)
    simulator = cocotb_runner.get_runner("verilator")
    with runner.make_options():
        simulator.build(
            sources=[runner.waiver_config()] + sources,
            includes=includes,
            defines=defines,
            parameters=runner.BUILDS[build_name],
            build_args=runner.BUILD_ARGS,
            hdl_toplevel="bv_top",
            build_dir=out / "sim",
            timescale=("1ns", "1ps"),
            log_file=out / "build.log",
        )
    return simulator, out / "sim"


def simulate(simulator, build_dir, build_name, out, table_file, force, seed=1, load=0.1, cycles=20000,
             stat_every=1000):
    from cocotb_tools.check_results import get_results

    name = "force" if force else "gated"
    result = out / ("%s.json" % name)
    if result.exists():
        result.unlink()
    env = {
        "BV_BUILD": build_name,
        "BV_SEED": str(seed),
        "BV_POWER_TABLE": str(table_file),
        "BV_POWER_OUT": str(result),
        "BV_CG_FORCE": str(int(force)),
        "BV_POWER_LOAD": str(load),
        "BV_POWER_CYCLES": str(cycles),
        "BV_POWER_STAT_EVERY": str(stat_every),
    }
    env.update({"BV_" + key: str(value) for key, value in runner.BUILDS[build_name].items()})
    log_file = out / name / "sim.log"
    try:
        results = simulator.test(
            test_module="load",
            hdl_toplevel="bv_top",
            hdl_toplevel_lang="verilog",
            testcase="offered_load",
            seed=seed,
            build_dir=build_dir,
            test_dir=out / name,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
            extra_env=env,
            log_file=log_file,
        )
        total, failed = get_results(results)
    except (RuntimeError, SystemExit) as error:
        raise RuntimeError("the %s run on build %s failed, see %s" % (name, build_name, log_file)) from error
    if total != 1 or failed:
        raise RuntimeError("the %s run on build %s failed, see %s" % (name, build_name, log_file))
    if not result.exists():
        raise RuntimeError("the %s run wrote no result, see %s" % (name, log_file))
    return json.loads(result.read_text())


def scope_line(name, scope):
    return "%-28s %7d %9d %7.2f%% %7.2f%% %7.2f%% %12d" % (
        name, scope["flops"], scope["always_on"], 100 * scope["mean"], 100 * scope["p99"], 100 * scope["worst"],
        scope["worst_cycle"])


def print_result(result):
    requests = result["requests"]
    print("load %.2f offered, %.3f accepted per lane and cycle over %d cycles "
          "(%d enqueues, %d drops, %d releases, %d marks), CG_FORCE %d"
          % (result["load"], requests["per_lane_and_cycle"], result["cycles"], requests["enqueues"],
             requests["drops"], requests["releases"], requests["marks"], result["cg_force"]))
    print("%-28s %7s %9s %8s %8s %8s %12s" % ("scope", "flops", "always on", "mean", "99%", "worst", "worst cycle"))
    for name, scope in result["scopes"].items():
        print(scope_line(name, scope))


def record(build_name, result, limit=LIMIT):
    """Add the scopes of one build to the summary under build/pwr, shared by every build and worker."""
    SUMMARY.parent.mkdir(parents=True, exist_ok=True)
    with FileLock(str(SUMMARY) + ".lock"):
        summary = json.loads(SUMMARY.read_text()) if SUMMARY.exists() else {}
        summary[build_name] = {
            "load": result["load"],
            "cycles": result["cycles"],
            "limit": limit,
            "requests": result["requests"],
            "scopes": {name: {key: scope[key] for key in ("flops", "always_on", "mean", "p99", "worst",
                                                          "worst_cycle")}
                       for name, scope in result["scopes"].items()},
        }
        SUMMARY.write_text(json.dumps(summary, indent=1, sort_keys=True))


def check(result, scopes=(SCOPE,), limit=LIMIT, worst_limit=None):
    """Failure lines of the scopes held to the limits, empty when all pass."""
    failures = []

    # with every output ready no enqueue is held off, so each enqueue lane carries its offered load within the
    # binomial spread of its count
    offered = result["load"]
    trials = 2 * result["cycles"]
    carried = result["requests"]["enqueues"] / float(trials)
    if abs(carried - offered) > LOAD_SIGMAS * math.sqrt(offered * (1 - offered) / trials):
        failures.append("the enqueue lanes carried %.4f requests per lane and cycle, the offered load is %.2f"
                        % (carried, offered))

    for name in scopes:
        scope = result["scopes"][name]
        if scope["mean"] > limit:
            failures.append("%s: mean %.2f%% is above %.0f%% (99th percentile %.2f%%, worst cycle %.2f%%)"
                            % (name, 100 * scope["mean"], 100 * limit, 100 * scope["p99"], 100 * scope["worst"]))
        if worst_limit is not None and scope["worst"] > worst_limit:
            failures.append("%s: worst cycle %.2f%% is above %.0f%%" % (name, 100 * scope["worst"], 100 * worst_limit))
    return failures


def compare(gated, forced):
    if forced["trace"] != gated["trace"] or forced["edges"] != gated["edges"]:
        return "outputs differ between CG_FORCE set and clear (%d and %d cycles)" % (gated["edges"], forced["edges"])
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="default", choices=sorted(runner.BUILDS))
    parser.add_argument("--flist", default=FLIST)
    parser.add_argument("--checkers", default=CHECKERS, help="folder of the bound checkers")
    parser.add_argument("--seed", type=int, default=DEFAULTS["seed"])
    parser.add_argument("--load", type=float, default=DEFAULTS["load"],
                        help="request probability of each lane and cycle")
    parser.add_argument("--cycles", type=int, default=DEFAULTS["cycles"])
    parser.add_argument("--stat-every", type=int, default=DEFAULTS["stat_every"], help="cycles between statistic reads")
    parser.add_argument("--compare-force", action="store_true")
    parser.add_argument("--out", default=None, help="build/pwr/<build> by default")
    parser.add_argument("--limit", type=float, default=LIMIT, help="mean fraction allowed")
    parser.add_argument("--worst-limit", type=float, default=None, help="fraction allowed in the worst cycle")
    parser.add_argument("--scope", action="append", default=None, help="scope held to the limit, bv_top by default")
    args = parser.parse_args(argv)

    out = (Path(args.out) if args.out else ROOT / "build" / "pwr" / args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    table, table_file = flop_table(args.build, out, args.flist)
    print(flops.summary(table))

    simulator, build_dir = build(args.build, out, args.flist, args.checkers)
    options = dict(seed=args.seed, load=args.load, cycles=args.cycles, stat_every=args.stat_every)
    gated = simulate(simulator, build_dir, args.build, out, table_file, False, **options)
    print_result(gated)
    record(args.build, gated, args.limit)
    failures = check(gated, args.scope or [SCOPE], args.limit, args.worst_limit)
    if args.compare_force:
        forced = simulate(simulator, build_dir, args.build, out, table_file, True, **options)
        print_result(forced)
        difference = compare(gated, forced)
        if difference:
            failures.append(difference)
        else:
            print("outputs equal in all %d cycles with CG_FORCE set and clear" % gated["edges"])
    for line in failures:
        print(line)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
