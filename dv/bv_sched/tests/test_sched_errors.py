import cocotb
import pytest

import sched_runner
from sched_env import (
    BUILD, CTRL, DEFICIT_W, ENQ_OVERFLOW, ENQ_RANGE, ERR_ENABLE, ERR_STATUS, ID, NODE_CFG, NODE_DEFICIT,
    NODE_QUANTUM, OUTSTANDING, OUT_DEPTH, OVERHEAD, PAUSE_CLEAR, PAUSE_INCR, QUANTUM_MAX, QUANTUM_MIN, QUEUE_BURST,
    QUEUE_CFG, QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_PAUSE, QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS,
    QUEUE_TOKENS_FRAC, RPT_EMPTY, RPT_ZERO, TOKEN_W, SchedEnv, node_reg, port_reg, queue_reg)

DEFICIT_MIN = -(1 << (DEFICIT_W - 1))
TOKEN_MIN = -(1 << (TOKEN_W - 1))


async def started(dut):
    env = SchedEnv(dut)
    await env.start()
    for port in range(env.ports):
        await env.write(port_reg(port, PAUSE_CLEAR), 0xFF)
    return env


async def expect_read(env, address, value, label):
    data, pslverr = await env.read(address)
    env.expect((data, pslverr) == (value & 0xFFFFFFFF, 0), "%s: read %#06x gave %#x pslverr %d, the specification "
               "gives %#x" % (label, address, data, pslverr, value & 0xFFFFFFFF))
    return data


async def expect_status(env, bits, label):
    return await expect_read(env, ERR_STATUS, bits, label)


async def clear_status(env):
    await env.write(ERR_STATUS, 0xF)
    await expect_status(env, 0, "after clearing")


async def some_traffic(env, cycles=300):
    """Traffic on every port, so an error meets grants, reports and picks."""
    for port in range(env.ports):
        await env.enable_port(port)
        for queue in range(env.prios):
            env.notify(port, queue, count=4)
    await env.run(cycles)


@cocotb.test()
async def enq_range(dut):
    env = await started(dut)
    await some_traffic(env, 50)
    cases = []
    if env.ports < 8:
        cases += [(env.ports, 0), (7, env.prios - 1)]
    if env.prios < 8:
        cases += [(0, env.prios), (env.ports - 1, 7)]
    assert cases, "no notice field lies outside this build"
    for port, queue in cases:
        await env.drain()
        await clear_status(env)
        env.notify(0, 0)
        env.notify_raw(port, queue)
        await env.drain()
        await env.run(2)
        await expect_status(env, ENQ_RANGE, "notice to port %d queue %d" % (port, queue))
        await expect_read(env, queue_reg(0, 0, QUEUE_COUNT), env.model.count(0, 0), "count beside the range error")
    env.finish()


@cocotb.test()
async def enq_overflow(dut):
    env = await started(dut)
    port, queue = 0, env.prios - 1
    await env.write(ERR_ENABLE, ENQ_OVERFLOW)
    # the port stays disabled, so every notice stays counted
    env.notify(port, queue, count=env.cells - 1)
    await env.drain(env.cells)
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), env.cells - 1, "one below NUM_CELLS")
    await expect_status(env, 0, "below NUM_CELLS")

    # two notices at one edge: lane 0 fills the queue and lane 1 overflows
    env.notify(port, queue, count=2)
    await env.drain()
    await env.run(2)
    edges = [cycle for cycle, p, q in env.notices_sent[-2:] if (p, q) == (port, queue)]
    env.expect(len(edges) == 2 and edges[0] == edges[1], "the two last notices did not meet at one edge: %s" % edges)
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), env.cells, "full queue")
    await expect_status(env, ENQ_OVERFLOW, "notice to a full queue")
    env.expect(dut.irq.value == 1, "irq low with ENQ_OVERFLOW enabled and set")

    # one pick frees a place, which the next notice takes
    await clear_status(env)
    env.notify(port, queue)
    await env.drain()
    await env.run(2)
    await expect_status(env, ENQ_OVERFLOW, "second notice to a full queue")
    await clear_status(env)
    env.take_prob[port] = 0.0
    await env.enable_port(port)
    await env.run(4)
    await env.enable_port(port, False)
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), env.cells - 1, "after one pick")
    env.notify(port, queue)
    await env.drain()
    await env.run(2)
    await expect_status(env, 0, "notice after the pick")
    await expect_read(env, queue_reg(port, queue, QUEUE_COUNT), env.cells, "full again")
    env.take_prob[port] = 1.0
    await env.enable_port(port)
    await env.run(200)
    env.finish()


@cocotb.test()
async def rpt_empty(dut):
    env = await started(dut)
    await env.write(ERR_ENABLE, RPT_EMPTY)
    port = env.ports - 1
    env.report_raw(port, 64)
    await env.drain()
    await env.run(2)
    await expect_status(env, RPT_EMPTY, "report with nothing outstanding")
    await expect_read(env, port_reg(port, OUTSTANDING), 0, "outstanding after an empty report")
    await clear_status(env)

    # the same under traffic on the other ports, and after every grant of the port is reported
    await some_traffic(env, 200)
    await env.until(lambda: env.model.outstanding(port) == 0 and env.idle(), 2000, "port %d to go quiet" % port)
    env.report_raw(port, 1500)
    await env.run(200)
    data, _ = await env.read(ERR_STATUS)
    env.expect(data & RPT_EMPTY, "RPT_EMPTY not set by a report with nothing outstanding under traffic")
    env.finish()


@cocotb.test()
async def rpt_zero(dut):
    env = await started(dut)
    for port in range(env.ports):
        await env.set_queue(port, 1, quantum=QUANTUM_MIN)
        await env.set_queue(port, 2, shape=1, rate=0x10000, burst=4000)
    env.length = lambda port, queue, rng: rng.randint(1, 9000)
    await some_traffic(env, 200)
    port = 0
    zeroed = []

    def once(length):
        if zeroed:
            return length
        zeroed.append(env.cycle)
        return 0

    env.rpt_override[port] = once
    for queue in range(env.prios):
        env.notify(port, queue, count=6)
    await env.run(400)
    env.expect(zeroed, "no report was sent with length zero")
    data, _ = await env.read(ERR_STATUS)
    env.expect(data & RPT_ZERO, "RPT_ZERO not set by a zero-length report")
    env.rpt_override[port] = None
    for queue in range(env.prios):
        env.notify(port, queue, count=10)
        await env.read(queue_reg(port, queue, QUEUE_DEFICIT))
        await env.read(queue_reg(port, queue, QUEUE_TOKENS))
    await env.run(1500)
    for queue in range(env.prios):
        await env.read(queue_reg(port, queue, QUEUE_COUNT))
    env.finish()


async def expect_error(env, address, data=0, strb=0xF, label=""):
    """A write that must answer pslverr and leave the register as it was."""
    before, before_error = await env.read(address)
    pslverr = await env.write(address, data, strb)
    env.expect(pslverr == 1, "%s: write %#06x data %#x strb %#x answered pslverr %d" % (label, address, data, strb,
                                                                                       pslverr))
    if not before_error:
        after, _ = await env.read(address)
        if address != ERR_STATUS:
            env.expect(after == before, "%s: write %#06x answered pslverr and changed %#x to %#x"
                       % (label, address, before, after))


async def expect_read_error(env, address, label):
    _, pslverr = await env.read(address)
    env.expect(pslverr == 1, "%s: read %#06x answered pslverr %d" % (label, address, pslverr))


@cocotb.test()
async def apb_errors(dut):
    env = await started(dut)
    last_port = env.ports - 1
    await some_traffic(env, 100)

    # misaligned
    for address in (ID + 1, ERR_ENABLE + 2, port_reg(0, CTRL) + 3, queue_reg(0, 0, QUEUE_QUANTUM) + 1):
        await expect_read_error(env, address, "misaligned")
        pslverr = await env.write(address, 0x4000)
        env.expect(pslverr == 1, "misaligned write %#06x answered pslverr %d" % (address, pslverr))

    # not listed
    holes = [0x0008, 0x000C, 0x0018, 0x00FC, port_reg(0, 0x14), port_reg(0, 0x1C), node_reg(0, 0, 0xC),
             queue_reg(0, 0, 0x28), queue_reg(0, 0, 0x3C), 0x3000, 0xFFFC]
    # blocks of ports and queues outside the build
    if env.ports < 8:
        holes += [port_reg(env.ports, CTRL), port_reg(7, OUTSTANDING), node_reg(env.ports, 0, NODE_QUANTUM),
                  node_reg(7, 3, NODE_DEFICIT), queue_reg(env.ports, 0, QUEUE_QUANTUM), queue_reg(7, 7, QUEUE_PAUSE)]
    if env.prios < 8:
        holes += [queue_reg(0, env.prios, QUEUE_QUANTUM), queue_reg(last_port, 7, QUEUE_COUNT)]
    for address in holes:
        await expect_read_error(env, address, "unlisted")
        pslverr = await env.write(address, 0x4000)
        env.expect(pslverr == 1, "unlisted write %#06x answered pslverr %d" % (address, pslverr))

    # read-only registers
    for address in (ID, BUILD, port_reg(last_port, OUTSTANDING), node_reg(last_port, 3, NODE_DEFICIT),
                    *(queue_reg(last_port, env.prios - 1, offset) for offset in
                      (QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, QUEUE_PAUSE))):
        await expect_error(env, address, 0x5A5A5A5A, label="read-only")

    # locked registers while the port is enabled
    await env.enable_port(last_port)
    await expect_error(env, node_reg(last_port, 2, NODE_CFG), 1, label="locked")
    await expect_error(env, queue_reg(last_port, env.prios - 1, QUEUE_CFG), 0x31, label="locked")
    await expect_error(env, queue_reg(last_port, 0, QUEUE_CFG), 0x01, strb=0x1, label="locked")
    await env.enable_port(last_port, False)
    await env.run(4)
    pslverr = await env.write(queue_reg(last_port, 0, QUEUE_CFG), 0x11)
    env.expect(pslverr == 0, "QUEUE_CFG write with the port disabled answered pslverr")
    await env.write(queue_reg(last_port, 0, QUEUE_CFG), 0x00)
    await env.enable_port(last_port)

    # quanta outside 16,383 to 1,048,575, in the value merged from the byte lanes
    for address in (node_reg(0, 1, NODE_QUANTUM), queue_reg(last_port, 1, QUEUE_QUANTUM)):
        await expect_error(env, address, QUANTUM_MIN - 1, label="quantum")
        await expect_error(env, address, 0, label="quantum")
        await expect_error(env, address, QUANTUM_MAX + 1, label="quantum")
        await expect_error(env, address, 0xFFFFFFFF, label="quantum")
        # 16,384 has 0x40 in byte 1, so clearing byte 1 alone leaves zero
        await expect_error(env, address, 0, strb=0x2, label="quantum by byte lane")
        for value in (QUANTUM_MIN, QUANTUM_MAX, 16384):
            pslverr = await env.write(address, value)
            env.expect(pslverr == 0, "quantum %d answered pslverr" % value)
        pslverr = await env.write(address, 0xFFFFFFFF, strb=0x0)
        env.expect(pslverr == 0, "a write with no byte lane of a legal quantum answered pslverr")

    # writable registers answer no error
    for address, value in ((ERR_ENABLE, 0), (port_reg(0, PAUSE_INCR), 0x9600), (port_reg(0, OVERHEAD), 20),
                           (port_reg(0, PAUSE_CLEAR), 0xFF), (queue_reg(0, 0, QUEUE_SHAPE), 0),
                           (queue_reg(0, 0, QUEUE_RATE), 0x258000), (queue_reg(0, 0, QUEUE_BURST), 9000)):
        pslverr = await env.write(address, value)
        env.expect(pslverr == 0, "write %#06x answered pslverr" % address)
    await expect_read(env, port_reg(0, PAUSE_CLEAR), 0, "PAUSE_CLEAR")
    await env.run(200)
    env.finish()


@cocotb.test()
async def outstanding_full(dut):
    env = await started(dut)
    port = 0
    env.latency[port] = (64, 64)
    await env.enable_port(port)
    env.notify(port, 0, count=100)
    env.notify(port, env.prios - 1, count=20)
    await env.until(lambda: env.model.outstanding(port) == OUT_DEPTH, 200, "32 outstanding grants")
    start = env.cycle
    await expect_read(env, port_reg(port, OUTSTANDING), OUT_DEPTH, "outstanding list full")
    first_report = []
    await env.until(lambda: env.reports_sent[port], 200, "the first report")
    first_report = env.reports_sent[port][0][0]
    picks = [cycle for cycle, _ in env.presented[port] if start < cycle <= first_report]
    env.expect(not picks, "grants presented in cycles %s while 32 were unreported" % picks)
    await env.run(10)
    resumed = [cycle for cycle, _ in env.presented[port] if cycle > first_report]
    env.expect(resumed, "no pick after the first report freed a place")
    # the report edge's pick saw the full list, so the first new grant comes in the cycle after it
    env.expect(resumed and resumed[0] == first_report + 1, "picks resumed in cycle %s, the first report was at edge "
               "%d" % (resumed[:1], first_report))
    await env.run(600)
    env.finish()


@cocotb.test()
async def irq_enable(dut):
    env = await started(dut)
    bits = [(ENQ_RANGE, None), (RPT_EMPTY, None), (RPT_ZERO, None)]
    await some_traffic(env, 100)
    for bit, _ in bits:
        await clear_status(env)
        await env.write(ERR_ENABLE, 0xF & ~bit)
        if bit == ENQ_RANGE:
            env.notify_raw(7 if env.ports < 8 else 0, 7 if env.prios < 8 else 0)
            if env.ports == 8 and env.prios == 8:
                continue
        elif bit == RPT_EMPTY:
            await env.until(lambda: env.model.outstanding(0) == 0, 2000, "port 0 to report every grant")
            env.report_raw(0, 64)
        else:
            env.rpt_override[0] = lambda length: 0
            env.notify(0, 0, count=2)
            await env.until(lambda: env.reports_sent[0] and env.reports_sent[0][-1][1] == 0, 500, "a zero report")
            env.rpt_override[0] = None
        await env.drain()
        await env.run(3)
        await expect_status(env, bit, "error %#x" % bit)
        env.expect(dut.irq.value == 0, "irq high with the error's enable clear")
        await env.write(ERR_ENABLE, bit)
        env.expect(dut.irq.value == 1, "irq low with the error's enable set")
        await env.write(ERR_STATUS, bit)
        env.expect(dut.irq.value == 0, "irq high after the error was cleared")
    env.finish()


@cocotb.test()
async def w1c_same_edge(dut):
    env = await started(dut)
    await env.write(ERR_ENABLE, 0xF)
    port, queue = env.ports - 1, env.prios - 1
    raw = (env.ports, 0) if env.ports < 8 else (0, env.prios) if env.prios < 8 else None
    for bit in (ENQ_RANGE, RPT_EMPTY):
        if bit == ENQ_RANGE and raw is None:
            continue
        await env.drain()
        # set the bit once, then clear it with a write that completes with a new error of that bit
        if bit == ENQ_RANGE:
            env.notify_raw(*raw)
        else:
            env.report_raw(port, 64)
        await env.drain()
        await env.run(2)
        await expect_status(env, bit, "first error")
        at = env.cycle + 4
        access = env.submit(True, ERR_STATUS, bit)
        if bit == ENQ_RANGE:
            env.notify_raw(*raw, at=at)
        else:
            env.report_raw(port, 64, at=at)
        await env.until(lambda: access.done, 40, "the clearing write")
        await env.run(2)
        same = env.notices_sent[-1][0] if bit == ENQ_RANGE else env.reports_sent[port][-1][0]
        env.expect(access.edge == same, "the clearing write completed at edge %s, the error came at edge %s"
                   % (access.edge, same))
        await expect_status(env, bit, "error and clear at one edge")
        await clear_status(env)
    env.notify(port, queue, count=3)
    await env.enable_port(port)
    await env.run(300)
    env.finish()


async def hold_one_grant(env, port, queue):
    """One grant of the queue picked and held untaken, the port's only one."""
    env.take_prob[port] = 0.0
    env.latency[port] = (40, 40)
    await env.enable_port(port)
    env.notify(port, queue, length=1500)
    await env.until(lambda: env.model.grant_valid[port], 40, "the grant")
    await env.run(3)


@cocotb.test()
async def deficit_saturation(dut):
    env = await started(dut)
    port, queue = 0, 1
    node = 2
    await env.set_queue(port, queue, node=node)
    await hold_one_grant(env, port, queue)
    # the charge at the report crosses the lower bound of both deficits
    env.set_deficit(port, queue, DEFICIT_MIN + 100)
    env.set_node_deficit(port, node, DEFICIT_MIN + 1499)
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), DEFICIT_MIN + 100, "queue deficit deposit")
    await expect_read(env, node_reg(port, node, NODE_DEFICIT), DEFICIT_MIN + 1499, "node deficit deposit")
    env.take_prob[port] = 1.0
    await env.until(lambda: env.reports_sent[port], 100, "the report")
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), DEFICIT_MIN, "queue deficit past the bound")
    await expect_read(env, node_reg(port, node, NODE_DEFICIT), DEFICIT_MIN, "node deficit past the bound")

    # one above the bound, charged exactly onto it
    await hold_one_grant(env, port, queue)
    env.set_deficit(port, queue, DEFICIT_MIN + 1500)
    env.take_prob[port] = 1.0
    await env.until(lambda: len(env.reports_sent[port]) == 2, 100, "the second report")
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_DEFICIT), DEFICIT_MIN, "queue deficit charged onto the bound")

    # a refill from the bound, then traffic against the model
    env.length = lambda port, queue, rng: rng.randint(1, 16383)
    for other in range(env.prios):
        env.notify(port, other, count=8)
    await env.run(1500)
    await env.read(queue_reg(port, queue, QUEUE_DEFICIT))
    await env.read(node_reg(port, node, NODE_DEFICIT))
    env.finish()


@cocotb.test()
async def token_saturation(dut):
    env = await started(dut)
    port, queue = env.ports - 1, 0
    burst = 3000
    await env.set_queue(port, queue, shape=1, rate=0, burst=burst)
    await hold_one_grant(env, port, queue)
    await env.write(port_reg(port, OVERHEAD), 24)
    env.set_tokens(port, queue, TOKEN_MIN + (1000 << 16))
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS), (TOKEN_MIN >> 16) + 1000, "token deposit")
    env.take_prob[port] = 1.0
    await env.until(lambda: env.reports_sent[port], 100, "the report")
    await env.run(2)
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS), TOKEN_MIN >> 16, "tokens past the bound")
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS_FRAC), 0, "token fraction past the bound")

    # a full bucket drops to a lowered burst at the next edge
    env.set_tokens(port, queue, (burst - 2) << 16 | 0x1234)
    await env.set_queue(port, queue, rate=0x7FFFFF)
    await env.run(3)
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS), burst, "bucket refilled to its burst")
    await env.set_queue(port, queue, burst=burst // 3)
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS), burst // 3, "bucket above a lowered burst")
    await expect_read(env, queue_reg(port, queue, QUEUE_TOKENS_FRAC), 0, "bucket above a lowered burst, fraction")

    # the shaper runs against the model afterwards
    await env.set_queue(port, queue, rate=0x258000, burst=burst)
    env.notify(port, queue, count=20)
    await env.run(800)
    await env.read(queue_reg(port, queue, QUEUE_TOKENS))
    env.finish()


@cocotb.test()
async def idle_fields(dut):
    """The fields of a notice lane whose valid is low mean nothing, so outside the build they set no error."""
    env = await started(dut)
    await some_traffic(env, 100)
    await env.drain()
    await env.run(80)
    await clear_status(env)
    fields = [(7, 7), (env.ports, 0), (0, env.prios)] + [(env.rng.randrange(8), env.rng.randrange(8)) for _ in range(40)]
    for port, queue in fields:
        for lane in (0, 1):
            getattr(dut, "enq%d_port" % lane).value = port
            getattr(dut, "enq%d_queue" % lane).value = queue ^ lane
        await env.run(1)
    await expect_status(env, 0, "idle notice lanes holding fields outside the build")
    env.finish()


@pytest.mark.parametrize("build, testcase, seed", [
    ("min", "enq_range", 5201), ("default", "enq_range", 5202), ("min", "enq_overflow", 5203),
    ("default", "rpt_empty", 5204), ("default", "rpt_zero", 5205), ("min", "apb_errors", 5206),
    ("default", "apb_errors", 5207), ("max", "apb_errors", 5208), ("default", "outstanding_full", 5209),
    ("default", "irq_enable", 5210), ("min", "w1c_same_edge", 5211), ("default", "deficit_saturation", 5212),
    ("default", "token_saturation", 5213), ("min", "idle_fields", 5214), ("default", "enq_overflow", 5215),
    ("max", "enq_overflow", 5216), ("min", "rpt_empty", 5217), ("max", "rpt_empty", 5218), ("min", "rpt_zero", 5219),
    ("max", "rpt_zero", 5220)])
def test_errors(build, testcase, seed):
    sched_runner.run(build, "test_sched_errors", testcase, seed)
