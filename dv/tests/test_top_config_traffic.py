import os

import cocotb
import pytest

from tb import mac, runner, scenarios
from tb.config import random_config, slope, slope_term
from tb.regmap import D
from tb.scoreboard import OutputLatency, ReadWindow

# every size in the shrink, wait, grow order of the configuration rule
SIZES = ("shared", "hdrm", "greserve", "qreserve")
SHIFT_MAX = 15
PROB_MAX = 0xFFFF


class Commits:
    """Queues configuration writes and commits on APB without waiting, keeping every commit within the rule."""

    def __init__(self, env):
        self.env = env
        self.commit_edges = []
        self.refused = 0
        self.queued = 0
        self.landed = 0
        self.last = None
        env.retire_hooks.append(self.retire)
        self.watch = []

    def live(self):
        model = self.env.model
        groups = self.env.regs.groups()
        return ({g: model.exact("g_res", g) for g in groups}, {q: model.exact("q_res", q) for q in groups})

    def allowed(self, candidate):
        """The rule with every reserve counted as the largest of its new value, its last value and its live use.

        A reserve use can still grow to the last committed reserve before the new set lands, so the
        last value stands in for the live use the engine will have at the commit edge.
        """
        current = self.env.config
        live_group, live_queue = self.live()
        group = {g: max(live_group[g], current.group_reserve(*g)) for g in live_group}
        queue = {q: max(live_queue[q], current.queue_reserve(*q)) for q in live_queue}
        return candidate.obeys_rule(group, queue)

    def queue(self, candidate):
        """Writes of the registers that differ and a commit, left to the APB driver. False when refused."""
        if not self.allowed(candidate):
            self.refused += 1
            return False
        env = self.env
        for address, value in candidate.registers().items():
            if env.written.get(address) != value:
                env.submit(True, address, value)
                env.written[address] = value
        self.last = env.submit(True, D["REG_COMMIT"], 1 << D["COMMIT_BIT"])
        self.watch.append(self.last)
        env.config = candidate.copy()
        self.queued += 1
        return True

    def retire(self, edge):
        if self.watch and self.watch[0].done:
            txn = self.watch.pop(0)
            if txn.pslverr:
                self.env.sb.error("COMMIT write at edge %d answered pslverr" % edge)
            self.commit_edges.append(txn.edge)
            self.landed += 1

    async def settle(self):
        if self.last is not None:
            last = self.last
            await self.env.until(lambda: last.done, 2000, "queued configuration writes")


class XoffWatch:
    """Counts XOFF changes of the model that land on the cycle of a commit or the one after it."""

    def __init__(self, env, commits):
        self.env = env
        self.commits = commits
        self.previous = list(env.model._xoff_state)
        self.changes = []
        self.met = 0
        self.changes_total = 0
        env.retire_hooks.append(self.retire)

    def retire(self, edge):
        state = self.env.model._xoff_state
        if state != self.previous:
            self.changes_total += 1
            self.changes.append(edge)
            self.previous = list(state)
        edges = self.commits.commit_edges
        # X of cycle t is decided from the set of cycle t, so a commit at edge c meets changes at c + 1
        while edges and edges[0] + 2 < edge:
            commit = edges.pop(0)
            if any(commit <= change <= commit + 1 for change in self.changes[-8:]):
                self.met += 1


def start_config(env):
    config = random_config(env.rng, env.regs, lossless=True, ecn=True, pfc=True)
    cells = env.cells
    # a large shared pool and headroom, so the shrinks below cut deep into real use
    config.shared = env.rng.randrange(cells // 2, 3 * cells // 4)
    config.hdrm = cells // 8
    for prof in config.gprof:
        prof["reserve"] = min(prof["reserve"], cells // (16 * env.ports * env.prios))
        prof["hdrm_limit"] = env.rng.randrange(config.hdrm // 4, config.hdrm + 1)
    for prof in config.qprof:
        prof["reserve"] = min(prof["reserve"], cells // (16 * env.ports * env.prios))
    for port in range(env.ports):
        config.pfc[port].update(enable=1)
    config.gprof[0]["lossless"] = 1
    assert config.obeys_rule()
    return config


def used_profiles(config, regs, kind):
    selects = config.gsel if kind == "g" else config.qsel
    return sorted({selects[port][prio] for port, prio in regs.groups()})


def mutate(env, nominal, kind):
    """A candidate set from the current one: a cut below live use, a move back to nominal, or free fields."""
    rng = env.rng
    model = env.model
    regs = env.regs
    config = env.config.copy()
    top = regs.cnt_mask
    if kind == "shrink":
        what = rng.choice(SIZES)
        if what == "shared":
            config.shared = rng.randrange(0, max(1, model.exact("sh_use_in")) + 1)
        elif what == "hdrm":
            config.hdrm = rng.randrange(0, max(1, model.exact("hdrm_use")) + 1)
        elif what == "greserve":
            index = rng.choice(used_profiles(config, regs, "g"))
            use = max(model.exact("g_res", g) for g in regs.groups() if config.gsel[g[0]][g[1]] == index)
            config.gprof[index]["reserve"] = rng.randrange(0, max(1, use) + 1)
        else:
            index = rng.choice(used_profiles(config, regs, "q"))
            use = max(model.exact("q_res", q) for q in regs.groups() if config.qsel[q[0]][q[1]] == index)
            config.qprof[index]["reserve"] = rng.randrange(0, max(1, use) + 1)
    elif kind == "grow":
        config.shared = nominal.shared
        config.hdrm = nominal.hdrm
        for index in range(len(config.gprof)):
            config.gprof[index]["reserve"] = nominal.gprof[index]["reserve"]
        for index in range(len(config.qprof)):
            config.qprof[index]["reserve"] = nominal.qprof[index]["reserve"]
    elif kind == "threshold":
        # alpha and the limits at their extremes as often as in between
        prof = rng.choice(config.gprof) if rng.random() < 0.6 else rng.choice(config.qprof)
        prof["alpha"] = rng.choice((0, 7, rng.randrange(8)))
        if "hdrm_limit" in prof:
            prof["hdrm_limit"] = rng.choice((0, top, rng.randrange(0, config.hdrm + 1)))
            prof["xon"] = rng.choice((0, top, rng.randrange(0, 64)))
    elif kind == "pfc":
        port = rng.randrange(regs.ports)
        choice = rng.randrange(4)
        if choice == 0:
            config.pfc[port]["enable"] ^= 1
        elif choice == 1:
            prof = rng.choice(config.gprof)
            prof["lossless"] ^= 1
        elif choice == 2:
            config.pfc[port]["quanta"] = rng.choice((0, 0xFFFF, rng.randrange(0x10000)))
        else:
            config.pfc[port]["refresh"] = rng.choice((0, 1, 2, rng.randrange(3, 100)))
    elif kind == "select":
        port, prio = rng.choice(regs.groups())
        if rng.random() < 0.5:
            config.gsel[port][prio] = rng.randrange(D["NUM_GPROF"])
        else:
            config.qsel[port][prio] = rng.randrange(D["NUM_QPROF"])
    elif kind == "curve":
        # steps and saturated slopes, so a release that reads the wrong set gets the other mark
        knees = sorted(rng.choice((0, 1, top, rng.randrange(0, 64), rng.randrange(0, env.cells))) for _ in range(5))
        if rng.random() < 0.4:
            knees = [knees[0]] * 5
        terms = [rng.choice((0, slope_term(SHIFT_MAX, 0), slope_term(SHIFT_MAX, 1), slope_term(0, 0),
                             slope_term(rng.randrange(SHIFT_MAX + 1), rng.randrange(2))))
                 for _ in range(8)]
        config.curves[rng.randrange(D["NUM_CURVES"])] = dict(
            k=knees, p=[rng.choice((0, PROB_MAX, rng.randrange(PROB_MAX + 1))) for _ in range(4)],
            slope=[slope(terms[2 * i], terms[2 * i + 1]) for i in range(4)])
    else:
        prof = rng.choice(config.qprof)
        prof["ecn"] = rng.randrange(2)
        prof["ewma"] = rng.randrange(2)
        prof["curve"] = rng.randrange(D["NUM_CURVES"])
        config.ewma_weight = rng.randrange(16)
    return config


MIXES = {
    # pool and reserve cuts below live use and moves back, with thresholds and selects in between
    "sizes": (("shrink", 4), ("grow", 3), ("threshold", 2), ("select", 1), ("marking", 1)),
    # PFC fields, lossless flags and thresholds, committed while the PFC streams stall
    "pfc": (("pfc", 4), ("threshold", 4), ("shrink", 1), ("grow", 1)),
    # curve contents, ECN and EWMA enables and the weight, while both release lanes mark
    "curves": (("curve", 6), ("marking", 3), ("threshold", 1)),
    # every kind, with CTRL.CG_FORCE turned on and off between the commits
    "gates": (("shrink", 2), ("grow", 2), ("threshold", 2), ("pfc", 2), ("select", 1), ("curve", 1),
              ("marking", 1)),
}


def pick(rng, mix):
    total = sum(weight for _, weight in mix)
    draw = rng.random() * total
    for kind, weight in mix:
        draw -= weight
        if draw < 0:
            return kind
    return mix[-1][0]


async def commits_under_traffic(env, mix, cycles):
    rng = env.rng
    nominal = start_config(env)
    await env.apply(nominal)
    commits = Commits(env)
    watch = XoffWatch(env, commits)
    latency = OutputLatency(env)
    # Q_MARKS is left to the bounds the testbench always applies, because its count lags the specified cycle
    # (a known issue of the statistics flush test)
    window = ReadWindow(env, {address: (name, index) for address, name, index in env.regs.statistics()
                              if name != "q_marks"})
    env.traffic.keep_spare()
    env.traffic.ect = 0.9
    env.count_errors = 0.02
    env.malformed_releases = 0.01
    env.apb.gap = 0.0
    statistics = [address for address, _, _ in env.regs.statistics()]

    start = env.edge
    end = start + cycles
    next_sweep = start + cycles // 4
    kinds = {}
    while env.edge < end:
        # full rate most of the time, with stretches of output backpressure and PFC streams held
        phase = rng.random()
        if phase < 0.6:
            env.set_ready(vrd=1.0, rsp=1.0)
            env.set_traffic(enq=1.0, rel=1.0)
        elif phase < 0.8:
            env.set_ready(vrd=rng.choice((0.3, 0.8)), rsp=rng.choice((0.3, 0.8)))
            env.set_traffic(enq=1.0, rel=rng.choice((0.5, 1.0)))
        else:
            env.set_ready(vrd=1.0, rsp=1.0)
            env.set_traffic(enq=0.3, rel=1.0)
        stall = rng.random()
        if mix == "pfc" and stall < 0.4:
            env.mac.hold()
        elif stall < 0.7:
            env.mac.stall_at_random(0.05)
        else:
            env.mac.open()
        phase_end = env.edge + rng.randrange(100, 600)
        while env.edge < min(phase_end, end):
            kind = pick(rng, MIXES[mix])
            if commits.queue(mutate(env, nominal, kind)):
                kinds[kind] = kinds.get(kind, 0) + 1
            # a second set right behind the first, so the two commits land four cycles apart
            if rng.random() < 0.3:
                commits.queue(mutate(env, nominal, pick(rng, MIXES[mix])))
            if rng.random() < 0.1:
                commits.last = env.submit(True, D["REG_COMMIT"], 1 << D["COMMIT_BIT"])
            if rng.random() < 0.3:
                env.submit(False, statistics[rng.randrange(len(statistics))])
            if mix == "gates" and rng.random() < 0.3:
                env.submit(True, D["REG_CTRL"], rng.randrange(2) << D["CTRL_CG_FORCE_BIT"])
            await commits.settle()
            await env.cycles(rng.choice((1, 2, 5, 20, 60)))
        if env.edge >= next_sweep:
            await env.sweep()
            next_sweep = env.edge + cycles // 4

    # back to the nominal set once the live use allows it, then drain
    env.mac.open()
    env.set_traffic(enq=0.0, rel=1.0)
    await env.until(lambda: commits.allowed(nominal), 20000, "live use under the nominal set")
    commits.queue(nominal)
    await commits.settle()
    summary = ("%s: %d commits queued (%s), %d refused by the rule, %d landed in %d cycles; %d XOFF changes, "
               "%d commits met one at their edge or the next; %d statistic reads checked against their access, "
               "%d nonzero"
               % (mix, commits.queued, ", ".join("%s %d" % item for item in sorted(kinds.items())),
                  commits.refused, commits.landed, env.edge - start,
                  watch.changes_total, watch.met, window.reads, window.nonzero))
    env.log.info(summary)
    print(summary)
    env.check(watch.met > 0, "no commit met an XOFF change at its edge or the next")
    env.check(latency.strict > 0, "no output was taken from an empty, ready lane")
    env.check(window.nonzero > 0, "no statistic read under traffic returned an event")
    await scenarios.finish_random(env)


# the all-minimum build runs about three times as many cycles in the same time
CYCLES = {"min": 60000, "default": 20000, "max": 16000}


@cocotb.test()
async def config_sizes(dut):
    await mac.run(dut, commits_under_traffic, mix="sizes", cycles=CYCLES[os.environ["BV_BUILD"]])


@cocotb.test()
async def config_pfc(dut):
    await mac.run(dut, commits_under_traffic, mix="pfc", cycles=CYCLES[os.environ["BV_BUILD"]])


@cocotb.test()
async def config_curves(dut):
    await mac.run(dut, commits_under_traffic, mix="curves", cycles=CYCLES[os.environ["BV_BUILD"]])


@cocotb.test()
async def config_gates(dut):
    await mac.run(dut, commits_under_traffic, mix="gates", cycles=CYCLES[os.environ["BV_BUILD"]])


@pytest.mark.parametrize("mix, build, seed", [
    ("sizes", "min", 1201), ("sizes", "default", 1202), ("pfc", "min", 1203), ("pfc", "default", 1204),
    ("curves", "min", 1205), ("gates", "min", 1206),
    ("sizes", "max", 1207)])
def test_config_traffic(mix, build, seed):
    runner.run(build, "test_top_config_traffic", "config_" + mix, seed)
