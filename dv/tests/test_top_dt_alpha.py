import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config
from tb.strict import BackgroundReads, IrqWrites, StrictEnv

ALPHA_SETS = ((0, 1, 2, 3), (4, 5, 6, 7), (7, 0, 5, 2), (3, 6, 1, 4))
CYCLES = 600


def alpha_config(env, alphas):
    config = base_config(env)
    # a pool of 6,144 cells on the larger builds, so that alpha 7 reaches the saturated threshold
    config.shared = min(env.cells - env.cells // 8, 6144)
    config.gprof[1].update(reserve=16, alpha=0)
    # a queue reserve with no group reserve behind it passes the threshold and meets the pool check
    config.qprof[3]["reserve"] = 448
    for queue, alpha in enumerate(alphas):
        config.qprof[queue]["alpha"] = alpha
    for port in range(env.ports):
        for prio in range(env.prios):
            config.qsel[port][prio] = prio % 4
        config.gsel[port][1] = 1
    assert config.obeys_rule()
    return config


class Tally:
    """Verdicts per queue alpha, and how close to empty the shared pool came."""

    def __init__(self, env):
        self.env = env
        self.rows = {}
        self.least_free = None
        self.same_group = 0
        env.retire_hooks.append(self.retire)

    def retire(self, edge):
        env = self.env
        tickets = [lane.accept for lane in env.enq if lane.accept is not None and lane.accept.expected is not None]
        if len(tickets) == 2 and tickets[0].op.in_port == tickets[1].op.in_port \
                and tickets[0].op.prio == tickets[1].op.prio:
            self.same_group += 1
        for ticket in tickets:
            op = ticket.op
            if op.length == 0 or max(op.in_port, op.out_port) >= env.ports or max(op.prio, op.queue) >= env.prios:
                continue
            alpha = env.config.queue_profile(op.out_port, op.queue)["alpha"]
            key = (alpha, ticket.expected.reason)
            self.rows[key] = self.rows.get(key, 0) + 1
        free = env.config.shared - env.model.exact("sh_use_in")
        if tickets and (self.least_free is None or free < self.least_free):
            self.least_free = free


async def pool_edge(env, rounds=6):
    """Batches that pass a high threshold but not the exact pool check, on one group and on two of one port."""
    config = alpha_config(env, (7, 7, 7, 7))
    config.shared = 256
    config.qprof[3]["reserve"] = 0
    await env.apply(config)
    env.set_traffic(enq=0.0, rel=0.0)
    await env.drain()
    pool = []
    for round_index in range(rounds):
        while True:
            free = config.shared - env.model.exact("sh_use_in")
            if free < 63:
                break
            await env.send(0, 2, 0, 0, min(63, free - 30))
        await env.cycles(4)
        free = config.shared - env.model.exact("sh_use_in")
        first = max(1, free // 2)
        other = (0, 0) if round_index % 2 else (0, 1)
        tickets = env.batch(enq=[(0, 0, 0, 1, first), other + (0, 2, min(63, free - first + 1 + round_index))])
        await env.done(tickets)
        single = await env.send(0, 3, 0, 3, min(63, config.shared - env.model.exact("sh_use_in") + 1))
        pool += [ticket for ticket in tickets + [single] if ticket.expected.reason == D["RSN_DROP_POOL"]]
        await scenarios.release_all(env)
    return len(pool)


async def dt_alpha(env):
    tally = Tally(env)
    # drop statistics read back to back while both lanes drop
    reads = BackgroundReads(env, [address for address, name, _ in env.regs.statistics() if name == "q_drops"])
    reads.on = True
    irq_writes = IrqWrites(env)
    irq_writes.on = True
    # malformed requests now and then, so that the interrupt moves under traffic
    env.traffic.malformed = 0.005
    # most packets go to the four queues of port 0, one of each alpha of the set
    env.traffic.hot = 0.8
    env.traffic.hot_queues = [(0, queue) for queue in range(4)]
    env.set_ready(vrd=0.9, rsp=0.9)
    await env.apply(alpha_config(env, ALPHA_SETS[0]))
    lane_modes = (
        ("one group", [(0, 0)]),
        ("two groups of one port", [(0, 0), (0, 1)]),
        ("every group", None),
    )
    for alphas in ALPHA_SETS:
        # only alphas change, so the commit needs no shrink step
        await env.apply(alpha_config(env, alphas))
        for name, groups in lane_modes:
            env.traffic.groups = groups
            env.set_traffic(enq=1.0, rel=0.45)
            await env.cycles(CYCLES * alpha_config(env, alphas).shared // 3584)
            # a short drain keeps the pool moving around its limit
            env.set_traffic(enq=0.2, rel=1.0)
            await env.cycles(60)
    env.traffic.groups = None
    reads.on = False
    irq_writes.on = False
    await env.until(lambda: env.apb.idle(), 100, "the last statistics read")
    await scenarios.drain_traffic(env)
    pool_drops = await pool_edge(env)

    rows = sorted(tally.rows.items())
    summary = "dt alpha: verdicts per (alpha, reason) %s, least free shared pool %s, %d batches with both lanes " \
              "on one group, %d drop statistics reads, longest %d cycles, %d DROP_POOL at the pool edge" % (
                  rows, tally.least_free, tally.same_group, reads.count, reads.longest, pool_drops)
    env.log.info(summary)
    print(summary)
    for alpha in range(8):
        for reason in (D["RSN_ADMIT"], D["RSN_DROP_THRESH"]):
            env.check(tally.rows.get((alpha, reason), 0) > 0, "no verdict %d at alpha %d" % (reason, alpha))
    env.check(pool_drops >= 6, "only %d DROP_POOL verdicts at the pool edge" % pool_drops)
    env.check(tally.least_free is not None and tally.least_free < 64,
              "the shared pool never came within 64 cells of full (least free %s)" % tally.least_free)
    env.check(tally.same_group > 100, "only %d batches with both lanes on one group" % tally.same_group)
    await scenarios.finish_random(env)


@cocotb.test()
async def dt_alpha_test(dut):
    env = StrictEnv(dut)
    await env.start()
    await dt_alpha(env)
    env.finish()


@pytest.mark.parametrize("build, seed", [("min", 2401), ("default", 2402)])
def test_dt_alpha(build, seed):
    runner.run(build, "test_top_dt_alpha", "dt_alpha_test", seed)
