import cocotb
import pytest

import sched_runner
from sched_env import (
    CTRL, LEN_MAX, NODE_DEFICIT, NODE_QUANTUM, PAUSE_CLEAR, QUANTUM_MIN, QUEUE_CFG, QUEUE_COUNT, QUEUE_DEFICIT,
    QUEUE_PAUSE, QUEUE_QUANTUM, apply, expect_read, node_reg, port_reg, queue_reg, started)

MODULE = "test_sched_scenarios"


def grants(env, port, start=0):
    return [queue for _, queue in env.presented[port][start:]]


def settled(env, port):
    model = env.model
    return env.idle() and not model.outstanding(port) and not model.grant_valid[port] \
        and not any(model.count(port, queue) for queue in range(env.prios))


async def settle(env, port):
    await env.until(lambda: settled(env, port), 400, "port %d to send its backlog" % port)


@cocotb.test()
async def refill_both_levels(dut):
    env = await started(dut)
    port = env.ports - 1
    await apply(env, [(queue_reg(port, 3, QUEUE_CFG), 1 << 4), (node_reg(port, 0, NODE_QUANTUM), 20000),
                      (node_reg(port, 1, NODE_QUANTUM), 30000), (queue_reg(port, 1, QUEUE_QUANTUM), 17000),
                      (queue_reg(port, 2, QUEUE_QUANTUM), 18000), (queue_reg(port, 3, QUEUE_QUANTUM), 19000)])
    for queue in (1, 2, 3):
        env.notify(port, queue, count=2)
    await env.drain()

    # the first pick refills both nodes, and both queues of the chosen node 0
    env.take_prob[port] = 0.0
    env.latency[port] = (20, 20)
    await apply(env, [(port_reg(port, CTRL), 1)])
    await env.until(lambda: env.presented[port], 20, "the first grant")
    env.expect(grants(env, port) == [1], "first grant of queue %s, queue 1 expected" % grants(env, port))
    for node, value in ((0, 20000), (1, 30000)):
        await expect_read(env, node_reg(port, node, NODE_DEFICIT), value, "node %d after the refill" % node)
    for queue, value in ((1, 17000), (2, 18000), (3, 0)):
        await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), value, "queue %d after the refill" % queue)

    # then rule 2 at the node level, with a refill of queue 3 alone in node 1
    env.take_prob[port] = 1.0
    await settle(env, port)
    env.expect(grants(env, port) == [1, 3, 2, 3, 1, 2], "grants %s, the pick rules give 1, 3, 2, 3, 1, 2"
               % grants(env, port))
    env.finish()


@cocotb.test()
async def fallback_pick(dut):
    env = await started(dut)
    port = 0
    first, second = 1, 2
    await apply(env, [(queue_reg(port, first, QUEUE_QUANTUM), QUANTUM_MIN),
                      (queue_reg(port, second, QUEUE_QUANTUM), QUANTUM_MIN),
                      (node_reg(port, 0, NODE_QUANTUM), QUANTUM_MIN)])
    for _ in range(16):
        env.notify(port, first, length=LEN_MAX)
        env.notify(port, second, length=LEN_MAX)
    await env.drain()

    # 32 picks on one refill while the reports lag, then every report lands on an empty member
    env.latency[port] = (48, 48)
    await apply(env, [(port_reg(port, CTRL), 1)])
    await settle(env, port)
    await apply(env, [(port_reg(port, CTRL), 0)])
    env.expect(grants(env, port) == [first, second] * 16, "grants %s do not alternate" % grants(env, port)[:8])
    charge = 16 * LEN_MAX
    await expect_read(env, queue_reg(port, first, QUEUE_DEFICIT), -charge, "first queue after its reports")
    await expect_read(env, queue_reg(port, second, QUEUE_DEFICIT), -charge, "second queue after its reports")
    await expect_read(env, node_reg(port, 0, NODE_DEFICIT), -2 * charge, "node after the reports")

    # no member is above zero with its quantum, so the pick is the first after the pointer, at both levels
    env.take_prob[port] = 0.0
    env.notify(port, first)
    env.notify(port, second)
    await env.drain()
    mark = len(env.presented[port])
    await apply(env, [(port_reg(port, CTRL), 1)])
    await env.until(lambda: len(env.presented[port]) > mark, 20, "the fallback grant")
    env.expect(grants(env, port, mark) == [first], "fallback grant %s, queue %d expected"
               % (grants(env, port, mark), first))
    await expect_read(env, queue_reg(port, first, QUEUE_DEFICIT), QUANTUM_MIN - charge, "first queue refilled")
    await expect_read(env, queue_reg(port, second, QUEUE_DEFICIT), QUANTUM_MIN - charge, "second queue refilled")
    await expect_read(env, node_reg(port, 0, NODE_DEFICIT), QUANTUM_MIN - 2 * charge, "node refilled")
    env.take_prob[port] = 1.0
    await settle(env, port)
    env.finish()


@cocotb.test()
async def notices_meet_pick(dut):
    env = await started(dut)
    port, queue = env.ports - 1, env.prios - 2
    env.take_prob[port] = 0.0
    await apply(env, [(port_reg(port, CTRL), 1)])

    # one notice at edge E, picked in cycle E, and a notice on each lane at edge E + 1
    edge = env.cycle + 6
    sent = len(env.notices_sent)
    env.notify(port, queue, at=edge)
    env.notify(port, queue, count=2, at=edge + 1)
    await env.run(10)
    edges = [cycle for cycle, _, _ in env.notices_sent[sent:]]
    env.expect(edges == [edge, edge + 1, edge + 1], "notices at edges %s, expected %s"
               % (edges, [edge, edge + 1, edge + 1]))
    env.expect(env.presented[port] == [(edge + 1, queue)], "grants %s, queue %d in cycle %d expected"
               % (env.presented[port], queue, edge + 1))
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), 2, "count after two notices and a pick")
    env.take_prob[port] = 1.0
    await settle(env, port)
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), 0, "count after every pick")
    env.finish()


@cocotb.test()
async def pfc_while_stalled(dut):
    env = await started(dut)
    port = env.ports - 1
    paused, other = 1, 2
    time = 300
    env.notify(port, paused, count=3)
    env.notify(port, other, count=3)
    await env.drain()
    env.take_prob[port] = 0.0
    await apply(env, [(port_reg(port, CTRL), 1)])
    await env.until(lambda: env.presented[port], 20, "the first grant")

    # the frame lands while grant_ready is low, and the held grant stays
    env.send_pfc(port, 1 << paused, [time if queue == paused else 0 for queue in range(8)])
    await env.until(lambda: env.pfc_sent[port], 20, "the frame")
    frame = env.pfc_sent[port][0][0]
    await env.run(10)
    valid = int(dut.grant_valid.value) >> port & 1
    queue = int(dut.grant_queue.value) >> (3 * port) & 7
    env.expect(not env.taken[port] and env.presented[port] == [env.presented[port][0]],
               "grants taken %s or presented %s while grant_ready was low" % (env.taken[port], env.presented[port]))
    env.expect(env.presented[port][0][0] < frame and (valid, queue) == (1, paused),
               "frame at edge %d: grant valid %d queue %d, the held grant of queue %d expected"
               % (frame, valid, queue, paused))
    data, _ = await env.read(queue_reg(port, paused, QUEUE_PAUSE))
    env.expect(0 < data <= time, "pause timer %d after a frame of %d" % (data, time))

    # the held grant goes, and the paused queue waits
    mark = len(env.presented[port])
    env.take_prob[port] = 1.0
    await env.until(lambda: env.model.count(port, other) == 0, 40, "the other queue's grants")
    await env.run(6)
    env.expect(grants(env, port, mark) == [other] * 3, "grants %s during the pause of queue %d"
               % (grants(env, port, mark), paused))
    cleared = await apply(env, [(port_reg(port, PAUSE_CLEAR), 1 << paused)])
    await settle(env, port)
    first = [cycle for cycle, granted in env.presented[port][mark:] if granted == paused]
    env.expect(first and first[0] == cleared + 1, "paused queue granted in cycle %s after the clear at edge %d"
               % (first[:1], cleared))
    env.finish()


@cocotb.test()
async def every_port_picks(dut):
    env = await started(dut)
    env.latency = [(1, 4)] * env.ports
    for port in range(env.ports):
        env.notify(port, (3 * port + 1) % env.prios, count=80)
    await env.drain()
    enabled = await apply(env, [(port_reg(port, CTRL), 1) for port in range(env.ports)])
    await env.run(30)

    # with backlog, no pause and every grant taken, each port picks in every cycle
    window = range(enabled + 2, enabled + 24)
    cycles = [set(cycle for cycle, _ in env.presented[port]) for port in range(env.ports)]
    missing = [(cycle, port) for cycle in window for port in range(env.ports) if cycle not in cycles[port]]
    env.expect(not missing, "no grant presented in (cycle, port) %s" % missing[:8])
    for port in range(env.ports):
        await env.write(port_reg(port, CTRL), 0)
    await env.run(80)
    env.finish()


@cocotb.test()
async def strict_beside_dwrr(dut):
    env = await started(dut)
    port = 0
    strict = env.prios - 1
    await apply(env, [(queue_reg(port, strict, QUEUE_CFG), 1)])
    for queue in (strict, 0, 1):
        env.notify(port, queue, count=5)
    await env.drain()
    await apply(env, [(port_reg(port, CTRL), 1)])
    await settle(env, port)

    # the strict queue goes first while all three are eligible, then the DWRR pair alternates
    expected = [strict] * 5 + [0, 1] * 5
    env.expect(grants(env, port) == expected, "grants %s, expected %s" % (grants(env, port), expected))
    env.finish()


CASES = [
    ("refill_both_levels", ("default", "min", "max")),
    ("fallback_pick", ("default", "min", "max")),
    ("notices_meet_pick", ("default", "min", "max")),
    ("pfc_while_stalled", ("default", "min", "max")),
    ("every_port_picks", ("default", "max")),
    ("strict_beside_dwrr", ("default", "min", "max")),
]


@pytest.mark.parametrize("testcase, build", [(testcase, build) for testcase, builds in CASES for build in builds])
def test_scenarios(testcase, build):
    sched_runner.run(build, MODULE, testcase, 5401)
