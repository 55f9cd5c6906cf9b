import cocotb
import pytest

from tb import mac, runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config

# accesses whose setup edge falls from the operation's own edge to well after its landing at n + 4
OFFSETS = range(0, 9)

RESERVED = (0, 0)
SHARED = (0, 2)
LOSSLESS = (0, 3)
RESERVE_QUEUE = (0, 0)
EWMA_QUEUE = (0, 1)


def timing_config(env):
    config = base_config(env)
    # a group threshold of 20 cells, so longer lossless packets reach XOFF
    config.shared = 320
    config.hdrm = 200
    config.ewma_weight = 0
    config.gprof[1].update(reserve=200)
    config.gprof[2].update(lossless=1, alpha=0, hdrm_limit=150, xon=0)
    config.qprof[1].update(reserve=200)
    config.qprof[2].update(ecn=1, ewma=1, curve=0)
    config.curves[0] = dict(k=[0] * 5, p=[0] * 4, slope=[0] * 4)
    config.gsel[RESERVED[0]][RESERVED[1]] = 1
    config.gsel[LOSSLESS[0]][LOSSLESS[1]] = 2
    config.qsel[RESERVE_QUEUE[0]][RESERVE_QUEUE[1]] = 1
    config.qsel[EWMA_QUEUE[0]][EWMA_QUEUE[1]] = 2
    config.pfc[LOSSLESS[0]].update(enable=1)
    assert config.obeys_rule()
    return config


class TimedRead:
    """Starts an APB read a given number of edges after a request is accepted."""

    def __init__(self, env):
        self.env = env
        self.plan = None
        env.retire_hooks.append(self.retire)

    def arm(self, ticket, offset, address):
        self.plan = (ticket, offset, address, [])

    def retire(self, edge):
        if self.plan is None:
            return
        ticket, offset, address, started = self.plan
        if not started and ticket.accept_edge is not None and edge == ticket.accept_edge + offset:
            # submitted before the driver's turn at this edge, so the setup edge is this one
            started.append(self.env.submit(False, address))

    async def read(self):
        env = self.env
        await env.until(lambda: self.plan[3], 50, "a timed read to start")
        txn = self.plan[3][0]
        await env.until(lambda: txn.done, 50, "a timed read")
        self.plan = None
        return txn


async def live_timing(env):
    regs = env.regs
    await env.apply(timing_config(env))
    env.set_ready(vrd=1.0, rsp=1.0)
    env.mac.open()
    timer = TimedRead(env)
    rows = []

    def counters(group, queue, port=0):
        return [
            regs.gcnt(group[0], group[1], "RESERVE_USE"), regs.gcnt(group[0], group[1], "SHARED_USE"),
            regs.gcnt(group[0], group[1], "HDRM_USE"), regs.gcnt(group[0], group[1], "STATE"),
            regs.qcnt(queue[0], queue[1], "RESERVE_USE"), regs.qcnt(queue[0], queue[1], "SHARED_USE"),
            regs.qcnt(queue[0], queue[1], "EWMA"), regs.in_total(port), regs.out_total(port),
            D["REG_SHARED_USE_IN"], D["REG_SHARED_USE_OUT"], D["REG_HDRM_POOL_USE"],
        ]

    cases = [(RESERVED, RESERVE_QUEUE), (SHARED, EWMA_QUEUE), (LOSSLESS, EWMA_QUEUE), (LOSSLESS, RESERVE_QUEUE)]
    for group, queue in cases:
        for address in counters(group, queue):
            for offset in OFFSETS:
                # an enqueue and its release, each followed by one read at the offset
                enqueue = env.enqueue(group[0], group[1], queue[0], queue[1], env.rng.randrange(1, 64), ect=1)
                timer.arm(enqueue, offset, address)
                txn = await timer.read()
                await env.done(enqueue)
                rows.append((address, offset, txn.data))
                if not enqueue.admitted:
                    env.sb.error("timing enqueue %s gets %s from the model" % (enqueue.op, enqueue.expected))
                    continue
                release = env.release(enqueue, lane=env.rng.randrange(2))
                timer.arm(release, offset, address)
                txn = await timer.read()
                await env.done(release)
                rows.append((address, offset, txn.data))
                await env.cycles(6)

    moved = sum(1 for _, _, data in rows if data)
    summary = "live timing: %d reads of %d registers at setup offsets %d to %d after the request, %d nonzero" % (
        len(rows), len({row[0] for row in rows}), OFFSETS[0], OFFSETS[-1], moved)
    env.log.info(summary)
    print(summary)
    env.check(moved > len(rows) // 4, "only %d of %d timed reads saw a nonzero counter" % (moved, len(rows)))
    await scenarios.finish_random(env)


@cocotb.test()
async def live_counter_timing(dut):
    await mac.run(dut, live_timing)


@pytest.mark.parametrize("build, seed", [("min", 1501)])
def test_live_timing(build, seed):
    runner.run(build, "test_top_live_timing", "live_counter_timing", seed)
