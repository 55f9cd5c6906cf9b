import cocotb
import pytest

import sched_runner
from sched_env import (
    CTRL, LEN_MAX, NODE_CFG, NODE_DEFICIT, NODE_QUANTUM, OUTSTANDING, OUT_DEPTH, OVERHEAD, QUANTUM_MAX, QUEUE_BURST,
    QUEUE_CFG, QUEUE_DEFICIT, QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, apply,
    expect_read, node_reg, port_reg, queue_reg, started)

MODULE = "test_sched_bounds"
DEFICIT_FLOOR = -(1 << 21)
TOKEN_FLOOR_BYTES = -(1 << 21)
BURST_MAX = (1 << 20) - 1
RATE_MAX = (1 << 24) - 1
FRAC_MASK = 0xFFFF
# reports within 64 cycles of their take
REPORT_LIMIT = 64
REPORT_DELAY = 48
ROUND_CHARGE = OUT_DEPTH * LEN_MAX


def cfg(strict=False, node=0):
    return int(strict) | node << 4


async def charge_round(env, port, queue, before, after):
    """32 grants of 16,383 bytes picked under the writes before, then reported under the writes after.

    The port starts and ends disabled. Reports come REPORT_DELAY cycles after each take, which leaves
    room for the writes between the last pick and the first report.
    """
    await apply(env, before)
    env.notify(port, queue, count=OUT_DEPTH, length=LEN_MAX)
    await env.drain()
    taken = len(env.taken[port])
    reported = len(env.reports_sent[port])
    env.latency[port] = (REPORT_DELAY, REPORT_DELAY)
    await apply(env, [(port_reg(port, CTRL), 1)])
    await env.until(lambda: env.model.outstanding(port) == OUT_DEPTH, 100, "32 outstanding grants")
    await expect_read(env, port_reg(port, OUTSTANDING), OUT_DEPTH, "outstanding list full")
    switched = await apply(env, [(port_reg(port, CTRL), 0)] + after)
    await env.until(lambda: len(env.reports_sent[port]) - reported == OUT_DEPTH, 200, "32 reports")
    await expect_read(env, port_reg(port, OUTSTANDING), 0, "outstanding list drained")

    takes = [edge for edge, _, _ in env.taken[port][taken:]]
    reports = [edge for edge, _ in env.reports_sent[port][reported:]]
    env.expect(len(takes) == OUT_DEPTH and all(granted == queue for _, granted, _ in env.taken[port][taken:]),
               "round took %d grants, 32 of queue %d expected" % (len(takes), queue))
    env.expect(switched < reports[0], "the configuration changed at edge %d, after the first report at edge %d"
               % (switched, reports[0]))
    late = [report - take for take, report in zip(takes, reports) if report - take > REPORT_LIMIT]
    env.expect(not late, "reports %s cycles after their takes" % late)


async def served_through_refills(env, port, queue, node):
    """Single packets of 1,000 bytes to a queue held at the floor, with the largest quantum."""
    await apply(env, [(queue_reg(port, queue, QUEUE_QUANTUM), QUANTUM_MAX), (port_reg(port, CTRL), 1)])
    env.latency[port] = (4, 4)
    expected = DEFICIT_FLOOR
    for index in range(3):
        sent = len(env.notices_sent)
        presented = len(env.presented[port])
        env.notify(port, queue, length=1000)
        await env.until(lambda: len(env.presented[port]) > presented and env.model.outstanding(port) == 0, 40,
                        "the grant and its report")
        notice = env.notices_sent[sent][0]
        grant = env.presented[port][presented]
        env.expect(grant == (notice + 1, queue), "notice at edge %d: grant %s, the latency rule gives queue %d in "
                   "cycle %d" % (notice, grant, queue, notice + 1))
        # every pick is a refill, and the first two are fallback picks. The third leaves a positive deficit on an
        # empty queue, which is cleared before the report.
        expected += QUANTUM_MAX
        expected = -1000 if expected > 0 else expected - 1000
        await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), expected, "refill %d from the floor" % index)
    await expect_read(env, node_reg(port, node, NODE_DEFICIT), env.model.node_deficit(port, node), "node deficit")


@cocotb.test()
async def queue_deficit_floor(dut):
    env = await started(dut, ports=[0])
    port, queue, node = 0, env.prios - 1, 1
    address = queue_reg(port, queue, QUEUE_CFG)
    await apply(env, [(address, cfg(node=node))])
    for index in range(1, 7):
        await charge_round(env, port, queue, [(address, cfg(strict=True, node=node))], [(address, cfg(node=node))])
        await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), max(-ROUND_CHARGE * index, DEFICIT_FLOOR),
                          "queue deficit after round %d" % index)
    await served_through_refills(env, port, queue, node)
    env.finish()


@cocotb.test()
async def node_deficit_floor_moved_queue(dut):
    env = await started(dut, ports=[0])
    port, queue = 0, 1
    home, target = 1, 3
    address = queue_reg(port, queue, QUEUE_CFG)
    for index in range(1, 6):
        await charge_round(env, port, queue, [(address, cfg(strict=True, node=home))],
                           [(address, cfg(strict=True, node=target))])
        await expect_read(env, node_reg(port, target, NODE_DEFICIT), max(-ROUND_CHARGE * index, DEFICIT_FLOOR),
                          "node %d deficit after round %d" % (target, index))
        await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), 0, "strict queue deficit")

    # the node at the floor refills by its largest quantum while its one queue is served
    await apply(env, [(node_reg(port, target, NODE_QUANTUM), QUANTUM_MAX), (address, cfg(node=target)),
                      (port_reg(port, CTRL), 1)])
    env.latency[port] = (1, 8)
    env.notify(port, queue, count=6, length=9000)
    await env.until(lambda: env.idle() and env.model.outstanding(port) == 0, 200, "the queue to be served")
    await expect_read(env, node_reg(port, target, NODE_DEFICIT), env.model.node_deficit(port, target), "node deficit")
    env.finish()


@cocotb.test()
async def node_deficit_floor_strict_node(dut):
    env = await started(dut, ports=[0])
    port, queue, node = 0, 2, 2
    address = node_reg(port, node, NODE_CFG)
    await apply(env, [(queue_reg(port, queue, QUEUE_CFG), cfg(node=node))])
    for index in range(1, 6):
        await charge_round(env, port, queue, [(address, 1)], [(address, 0)])
        await expect_read(env, node_reg(port, node, NODE_DEFICIT), max(-ROUND_CHARGE * index, DEFICIT_FLOOR),
                          "node deficit after round %d" % index)
        await env.read(queue_reg(port, queue, QUEUE_DEFICIT))
    env.finish()


@cocotb.test()
async def token_floor(dut):
    env = await started(dut, ports=[0])
    port, queue = 0, env.prios - 2
    overhead = 255
    shape = queue_reg(port, queue, QUEUE_SHAPE)
    await apply(env, [(port_reg(port, OVERHEAD), overhead), (queue_reg(port, queue, QUEUE_RATE), 0),
                      (queue_reg(port, queue, QUEUE_BURST), 0)])
    for index in range(1, 6):
        await charge_round(env, port, queue, [(shape, 0)], [(shape, 1)])
        expected = max(-(LEN_MAX + overhead) * OUT_DEPTH * index, TOKEN_FLOOR_BYTES)
        await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS), expected, "tokens after round %d" % index)
        await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS_FRAC), 0, "token fraction after round %d" % index)

    # below zero the queue does not conform, and a refill climbs from the floor
    await apply(env, [(port_reg(port, CTRL), 1), (queue_reg(port, queue, QUEUE_RATE), 0x18000)])
    presented = len(env.presented[port])
    env.notify(port, queue)
    await env.run(40)
    env.expect(len(env.presented[port]) == presented, "a queue below zero with shaping on was granted")
    data, _ = await env.read(queue_reg(port, queue, QUEUE_TOKENS))
    env.expect(TOKEN_FLOOR_BYTES < (data ^ 0x80000000) - 0x80000000 < TOKEN_FLOOR_BYTES + 200,
               "tokens %#x a few dozen refills of 1.5 bytes above the floor" % data)
    await env.read(queue_reg(port, queue, QUEUE_TOKENS_FRAC))
    env.finish()


@cocotb.test()
async def upper_ends(dut):
    env = await started(dut, ports=[0])
    port, queue, node = 0, 1, 2
    await apply(env, [(queue_reg(port, queue, QUEUE_CFG), cfg(node=node)),
                      (queue_reg(port, queue, QUEUE_QUANTUM), QUANTUM_MAX),
                      (node_reg(port, node, NODE_QUANTUM), QUANTUM_MAX)])

    # one refill from zero at both levels, the grant held so the queue stays backlogged
    env.take_prob[port] = 0.0
    env.notify(port, queue, count=2, length=LEN_MAX)
    await env.drain()
    await apply(env, [(port_reg(port, CTRL), 1)])
    await env.until(lambda: env.presented[port], 20, "the grant")
    await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), QUANTUM_MAX, "queue deficit after one refill")
    await expect_read(env, node_reg(port, node, NODE_DEFICIT), QUANTUM_MAX, "node deficit after one refill")
    env.take_prob[port] = 1.0
    await env.until(lambda: env.idle() and env.model.outstanding(port) == 0, 200, "both reports")

    # a bucket filled at the largest rate up to the largest burst
    shaped = env.prios - 1
    opened = await apply(env, [(queue_reg(port, shaped, QUEUE_RATE), RATE_MAX),
                               (queue_reg(port, shaped, QUEUE_BURST), BURST_MAX),
                               (queue_reg(port, shaped, QUEUE_SHAPE), 1)])
    access = env.submit(False, queue_reg(port, shaped, QUEUE_TOKENS))
    await env.until(lambda: access.done, 20, "the read on the ramp")
    # the read returns the value after the edge that ends its setup cycle
    tokens = (access.start + 1 - opened) * RATE_MAX
    env.expect((access.data, access.pslverr) == (tokens >> 16, 0), "tokens on the ramp %#x, the specification "
               "gives %#x" % (access.data, tokens >> 16))
    # 4,095 refills stay below the burst and the 4,096th reaches it
    full = -(-(BURST_MAX << 16) // RATE_MAX)
    await env.run(opened + full + 2 - env.cycle)
    await expect_read(env, queue_reg(port, shaped, QUEUE_TOKENS), BURST_MAX, "bucket at the largest burst")
    await expect_read(env, queue_reg(port, shaped, QUEUE_TOKENS_FRAC), 0, "bucket at the largest burst, fraction")

    # a charge from a full bucket, which then refills to the burst again
    env.notify(port, shaped, count=2, length=LEN_MAX)
    await env.until(lambda: len(env.reports_sent[port]) == 4, 200, "the reports of the shaped queue")
    await env.read(queue_reg(port, shaped, QUEUE_TOKENS))
    await env.run(200)
    await expect_read(env, queue_reg(port, shaped, QUEUE_TOKENS), BURST_MAX, "bucket back at its burst")
    env.finish()


@pytest.mark.parametrize("build", ["default", "min", "max"])
@pytest.mark.parametrize("testcase", ["queue_deficit_floor", "node_deficit_floor_moved_queue",
                                      "node_deficit_floor_strict_node", "token_floor", "upper_ends"])
def test_bounds(build, testcase):
    sched_runner.run(build, MODULE, testcase, 5301)
