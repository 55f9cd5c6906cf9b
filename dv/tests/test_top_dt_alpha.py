import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config
from test_top_apb_protocol import StrictEnv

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
            if op.length == 0 or op.in_port >= env.ports or op.out_port >= env.ports:
                continue
            alpha = env.config.queue_profile(op.out_port, op.queue)["alpha"]
            key = (alpha, ticket.expected.reason)
            self.rows[key] = self.rows.get(key, 0) + 1
        free = env.config.shared - env.model.exact("sh_use_in")
        if tickets and (self.least_free is None or free < self.least_free):
            self.least_free = free


async def dt_alpha(env):
    tally = Tally(env)
    env.traffic.malformed = 0.0
    env.traffic.hot = 0.5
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

    rows = sorted(tally.rows.items())
    summary = "dt alpha: verdicts per (alpha, reason) %s, least free shared pool %s, %d batches with both lanes " \
              "on one group" % (rows, tally.least_free, tally.same_group)
    env.log.info(summary)
    print(summary)
    for alpha in range(8):
        for reason in (D["RSN_ADMIT"], D["RSN_DROP_THRESH"]):
            env.check(tally.rows.get((alpha, reason), 0) > 0, "no verdict %d at alpha %d" % (reason, alpha))
    env.check(sum(count for (alpha, reason), count in rows if reason == D["RSN_DROP_POOL"]) > 0, "no DROP_POOL")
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
