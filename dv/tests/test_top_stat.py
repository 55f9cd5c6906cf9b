import cocotb
import pytest

from tb import mac, runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config

FULL_RATE_CYCLES = 12000
READ_DEPTH = 4

# events of batch n are counted from cycle n + 4
LANDING = 4

KINDS = ("q_drops", "q_marks", "g_xoff_cycles", "g_hdrm_ovf", "hdrm_ovf", "rel_err", "malformed")


def event_config(env):
    """Small pools, tiny headroom, PFC on every port and a curve at 0xFFFF, so most operations count somewhere."""
    regs = env.regs
    config = base_config(env)
    config.shared = 256
    config.hdrm = 128
    config.gprof[1].update(alpha=0, lossless=1, hdrm_limit=20, xon=4)
    config.qprof[0].update(alpha=4, ecn=1, curve=0)
    config.qprof[1].update(reserve=32, alpha=0, ecn=1, curve=0)
    config.curves[0] = dict(k=[0] * 5, p=[0] * 4, slope=[0] * 4)
    for port in range(regs.ports):
        config.gsel[port][regs.prios - 1] = 1
        config.gsel[port][regs.prios - 2] = 1
        config.qsel[port][0] = 1
        config.qsel[port][1] = 1
        config.pfc[port].update(enable=1, quanta=0x100 + port, refresh=20)
    assert config.obeys_rule()
    return config


class Landings:
    """Cycles in which the model counts an event of each watched statistic."""

    def __init__(self, env, watched):
        self.env = env
        self.watched = watched
        self.totals = {key: self.total(key) for key in watched}
        self.cycles = {key: set() for key in watched}
        self.active = True
        env.retire_hooks.append(self.retire)

    def total(self, key):
        name, index = key
        if index is None:
            return self.env.model.errors(name)
        return self.env.model.stat(name, index)

    def retire(self, edge):
        if not self.active:
            return
        for key in self.watched:
            total = self.total(key)
            if total != self.totals[key]:
                # a cycle with X set counts in that cycle, every other event once its batch lands
                self.cycles[key].add(edge if key[0] == "g_xoff_cycles" else edge + LANDING)
                self.totals[key] = total


async def full_rate(env):
    regs = env.regs
    config = event_config(env)
    await env.apply(config)
    traffic = env.traffic
    traffic.keep_spare()
    traffic.malformed = 0.05
    traffic.ect = 0.9
    env.count_errors = 0.25
    env.malformed_releases = 0.05
    env.set_ready(vrd=1.0, rsp=1.0)
    env.mac.stall_at_random(0.05)
    env.apb.gap = 0.0

    lossless = [(port, prio) for port in range(regs.ports) for prio in (regs.prios - 2, regs.prios - 1)
                if (port, prio) != traffic.spare]
    hot = list(traffic.hot_queues)
    watched = [("q_drops", queue) for queue in hot] + [("q_marks", queue) for queue in hot]
    watched += [("g_xoff_cycles", group) for group in lossless[:2]] + [("g_hdrm_ovf", group) for group in lossless]
    watched += [(name, None) for name in ("hdrm_ovf", "rel_err", "malformed")]
    addresses = {}
    for address, name, index in regs.statistics():
        addresses[(name, index)] = address
    landings = Landings(env, watched)

    reads = []
    start = env.edge
    events_before = total_events(env)
    env.set_traffic(enq=1.0, rel=1.0)
    rng = env.rng
    while env.edge < start + FULL_RATE_CYCLES:
        while len(env.apb.queue) < READ_DEPTH:
            key = watched[rng.randrange(len(watched))]
            reads.append((key, env.submit(False, addresses[key])))
        await env.cycles(4)
    env.set_traffic(enq=0.0)
    cycles = env.edge - start
    operations, xoff = (now - before for now, before in zip(total_events(env), events_before))
    landings.active = False

    # a read meets an event when one lands during the access or at its completing edge
    met = {kind: [0, 0] for kind in KINDS}
    done = [(key, txn) for key, txn in reads if txn.done]
    for key, txn in done:
        landed = landings.cycles[key]
        if txn.edge in landed:
            met[key[0]][0] += 1
        if any(cycle in landed for cycle in range(txn.start_edge, txn.edge + 1)):
            met[key[0]][1] += 1
    outcomes = sorted(env.sb.outcomes.items())
    summary = ("full event rate: %d operation events (%.2f per cycle) and %d XOFF cycles in %d cycles, "
               "%d statistic reads under traffic; reads meeting a landing at the completing edge and within "
               "the access: %s"
               % (operations, operations / cycles, xoff, cycles, len(done),
                  ", ".join("%s %d/%d" % (kind, met[kind][0], met[kind][1]) for kind in KINDS)))
    env.log.info(summary)
    env.log.info("outcomes %s", outcomes)
    print(summary)

    for kind in KINDS:
        env.check(met[kind][0] > 0, "no read of %s completed at an edge where one of its events landed" % kind)
    reasons = {key[1] for key, _ in outcomes if key[0] == "vrd"}
    for reason in ("RSN_DROP_THRESH", "RSN_DROP_POOL", "RSN_DROP_HDRM", "RSN_MALFORMED"):
        env.check(D[reason] in reasons, "no verdict %s under full event rate" % reason)
    env.check(operations / cycles >= 2.0, "only %.2f operation events per cycle" % (operations / cycles))

    # a read after 8 idle cycles returns every event so far, and the reads of each add up to the model's total
    env.mac.open()
    await scenarios.finish_random(env)


def total_events(env):
    """Events of operations (drops, marks, errors, overflows) and cycles in XOFF, both summed over all entries."""
    model = env.model
    operations = sum(model.errors(name) for name in ("hdrm_ovf", "rel_err", "malformed"))
    xoff = 0
    for _, name, index in env.regs.statistics():
        if name == "g_xoff_cycles":
            xoff += model.stat(name, index)
        elif index is not None:
            operations += model.stat(name, index)
    return operations, xoff


@cocotb.test()
async def statistics_full_rate(dut):
    await mac.run(dut, full_rate)


@pytest.mark.parametrize("build, seed", [("default", 801), ("min", 802)])
def test_statistics(build, seed):
    runner.run(build, "test_top_stat", "statistics_full_rate", seed)
