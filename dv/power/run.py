"""Enabled-flop fraction of bv_top under an offered load, and the same run with CG_FORCE set."""

import argparse
import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
for path in (HERE, HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import flops  # noqa: E402
from tb import runner  # noqa: E402


def build(flist, build_name, out, checkers):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    sources, includes, defines = runner.read_file_list(ROOT / flist)
    sources += sorted((ROOT / checkers).glob("*.sv"))
    include_dir = ROOT / "rtl" / "include"
    if include_dir not in includes:
        includes.append(include_dir)
    simulator = cocotb_runner.get_runner("verilator")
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
    return simulator


def simulate(simulator, build_name, out, table, seed, options, force):
    name = "force" if force else "gated"
    result = out / ("%s.json" % name)
    if result.exists():
        result.unlink()
    env = {
        "BV_BUILD": build_name,
        "BV_SEED": str(seed),
        "BV_POWER_TABLE": str(table),
        "BV_POWER_OUT": str(result),
        "BV_CG_FORCE": str(int(force)),
    }
    env.update({"BV_" + key: str(value) for key, value in runner.BUILDS[build_name].items()})
    env.update(options)
    simulator.test(
        test_module="load",
        hdl_toplevel="bv_top",
        hdl_toplevel_lang="verilog",
        testcase="offered_load",
        seed=seed,
        build_dir=out / "sim",
        test_dir=out / name,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
        extra_env=env,
        log_file=out / name / "sim.log",
    )
    if not result.exists():
        raise RuntimeError("the %s run wrote no result, see %s" % (name, out / name / "sim.log"))
    return json.loads(result.read_text())


def print_result(result):
    requests = result["requests"]
    print("load %.2f offered, %.3f accepted per lane and cycle over %d cycles "
          "(%d enqueues, %d drops, %d releases, %d marks), CG_FORCE %d"
          % (result["load"], requests["per_lane_and_cycle"], result["cycles"], requests["enqueues"],
             requests["drops"], requests["releases"], requests["marks"], result["cg_force"]))
    print("%-28s %7s %9s %8s %8s %8s %12s" % ("scope", "flops", "always on", "mean", "99%", "worst", "worst cycle"))
    for name, scope in result["scopes"].items():
        print("%-28s %7d %9d %7.2f%% %7.2f%% %7.2f%% %12d"
              % (name, scope["flops"], scope["always_on"], 100 * scope["mean"], 100 * scope["p99"],
                 100 * scope["worst"], scope["worst_cycle"]))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="default", choices=sorted(runner.BUILDS))
    parser.add_argument("--flist", default="rtl/bv.f")
    parser.add_argument("--checkers", default="dv/sva", help="folder of the bound checkers")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--load", type=float, default=0.1, help="request probability of each lane and cycle")
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--stat-every", type=int, default=1000, help="cycles between statistic reads")
    parser.add_argument("--compare-force", action="store_true")
    parser.add_argument("--out", default=None, help="build/pwr/<build> by default")
    parser.add_argument("--limit", type=float, default=0.15, help="mean fraction allowed")
    parser.add_argument("--worst-limit", type=float, default=None, help="fraction allowed in the worst cycle")
    parser.add_argument("--scope", action="append", default=None,
                        help="scope held to the limit, all of bv_ecn and bv_stat by default")
    args = parser.parse_args(argv)

    out = (Path(args.out) if args.out else ROOT / "build" / "pwr" / args.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    params = tuple(runner.BUILDS[args.build][key] for key in ("NUM_PORTS", "NUM_PRIOS", "NUM_CELLS"))
    design = flops.netlist(args.flist, params, out / "netlist.json")
    table = flops.build_table(design, params)
    if table["other_clocks"]:
        print(flops.summary(table))
        return 1
    table_file = out / "flops.json"
    table_file.write_text(json.dumps(table, indent=1, sort_keys=True))
    print(flops.summary(table))

    simulator = build(args.flist, args.build, out, args.checkers)
    options = {
        "BV_POWER_LOAD": str(args.load),
        "BV_POWER_CYCLES": str(args.cycles),
        "BV_POWER_STAT_EVERY": str(args.stat_every),
    }
    gated = simulate(simulator, args.build, out, table_file, args.seed, options, False)
    print_result(gated)
    failed = False
    for name in args.scope or ["bv_ecn", "bv_stat", "bv_ecn and bv_stat"]:
        scope = gated["scopes"][name]
        if scope["mean"] > args.limit:
            print("%s: mean %.2f%% is above %.0f%%" % (name, 100 * scope["mean"], 100 * args.limit))
            failed = True
        if args.worst_limit is not None and scope["worst"] > args.worst_limit:
            print("%s: worst cycle %.2f%% is above %.0f%%" % (name, 100 * scope["worst"], 100 * args.worst_limit))
            failed = True
    if args.compare_force:
        forced = simulate(simulator, args.build, out, table_file, args.seed, options, True)
        print_result(forced)
        if forced["trace"] != gated["trace"] or forced["edges"] != gated["edges"]:
            print("outputs differ between CG_FORCE set and clear")
            failed = True
        else:
            print("outputs equal in all %d cycles with CG_FORCE set and clear" % gated["edges"])
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
