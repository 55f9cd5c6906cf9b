import os

import cocotb
import numpy
import pytest

import sched_measure as measure
import sched_runner
from sched_env import (CTRL, ENQ_OVERFLOW, ERR_STATUS, NODE_CFG, NODE_QUANTUM, OUTSTANDING, PAUSE_CLEAR, PAUSE_INCR,
                       QUEUE_BURST, QUEUE_CFG, QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, RPT_ZERO, SchedEnv, node_reg,
                       port_reg, queue_reg)

MODULE = "test_sched_targets"
FIGURES = "measured.txt"

LATENCY_LIMIT = 3
# specification, Timing, Latency
LATENCY_EXACT = 1
SHARE_LIMIT = 1.0
RATE_LIMIT = 0.01
LINE_RATE = measure.PORT_RATE / (64 + measure.WIRE_EXTRA)
RATE_ONE = 1 << 16
INCR_RESET = 0x9600

CONSERVE_CYCLES = 100000
SHARE_GRANTS = 100000
LINE_CYCLES = 20000
STRICT_CYCLES = 20000
# the model adds half again to the long runs, so they go without the scoreboard unless asked
LONG_RUN_CHECK = os.environ.get("BV_TARGETS_CHECK", "0") == "1"


def note(text):
    """One measured figure, in the simulator log and in the file the pytest side prints."""
    print("measured: " + text)
    with open(FIGURES, "a") as handle:
        handle.write("measured: %s\n" % text)


def expect(failures, condition, text):
    if not condition:
        failures.append(text)


def conclude(env, failures):
    if failures:
        raise AssertionError("\n".join(failures))
    env.finish()


# configuration

class Layout:
    """Scheduling configuration of one port."""

    def __init__(self, prios, queue_node=None, queue_strict=None, node_strict=None, queue_quantum=None,
                 node_quantum=None):
        self.queue_node = list(queue_node or [0] * 8)
        self.queue_strict = list(queue_strict or [False] * 8)
        self.node_strict = list(node_strict or [False] * 4)
        self.queue_quantum = list(queue_quantum or [16384] * 8)
        self.node_quantum = list(node_quantum or [16384] * 4)
        self.prios = prios

    @classmethod
    def random(cls, rng, prios):
        node_strict = [rng.random() < 0.5 for _ in range(4)]
        node_strict[rng.randrange(4)] = True
        node_strict[rng.randrange(4)] = False
        return cls(prios,
                   queue_node=[rng.randrange(4) for _ in range(8)],
                   queue_strict=[rng.random() < 0.4 for _ in range(8)],
                   node_strict=node_strict,
                   queue_quantum=[rng.choice((16383, 16384, 30000, 100000)) for _ in range(8)],
                   node_quantum=[rng.choice((16383, 50000, 200000)) for _ in range(4)])

    def writes(self, port):
        writes = []
        for node in range(4):
            if self.node_strict[node]:
                writes.append((node_reg(port, node, NODE_CFG), 1))
            if self.node_quantum[node] != 16384:
                writes.append((node_reg(port, node, NODE_QUANTUM), self.node_quantum[node]))
        for queue in range(self.prios):
            value = int(self.queue_strict[queue]) | self.queue_node[queue] << 4
            if value:
                writes.append((queue_reg(port, queue, QUEUE_CFG), value))
            if self.queue_quantum[queue] != 16384:
                writes.append((queue_reg(port, queue, QUEUE_QUANTUM), self.queue_quantum[queue]))
        return writes


async def apply(env, writes):
    """Every write in order, waiting for the last; fails on any pslverr. Returns the accesses."""
    if not writes:
        return []
    accesses = [env.submit(True, address, data) for address, data in writes]
    await env.until(lambda: accesses[-1].done, 4 * len(accesses) + 40, "%d register writes" % len(accesses))
    refused = ["%#06x" % access.address for access in accesses if access.pslverr != 0]
    assert not refused, "writes refused with pslverr: %s" % ", ".join(refused)
    return accesses


async def bring_up(env, layouts, enable=True, ports=None):
    """Clear the pause that reset leaves on every priority, configure the given ports and enable them."""
    ports = range(env.ports) if ports is None else ports
    writes = [(port_reg(port, PAUSE_CLEAR), 0xFF) for port in ports]
    for port in ports:
        if layouts[port] is not None:
            writes += layouts[port].writes(port)
    if enable:
        writes += [(port_reg(port, CTRL), 1) for port in ports]
    await apply(env, writes)


async def started(dut, check=True):
    env = SchedEnv(dut, check=check)
    await env.start()
    return env


# 1. notice to grant

@cocotb.test()
async def notice_latency(dut):
    env = await started(dut)
    rng = env.rng
    layouts = [Layout.random(rng, env.prios) for _ in range(env.ports)]
    await bring_up(env, layouts)

    trials = [[(port, queue)] for port in range(env.ports) for queue in range(env.prios)]
    if env.ports > 1:
        for _ in range(2 * env.ports):
            first, second = rng.sample(range(env.ports), 2)
            trials.append([(first, rng.randrange(env.prios)), (second, rng.randrange(env.prios))])
    rows = []
    for trial in trials:
        sent = len(env.notices_sent)
        marks = {port: len(env.presented[port]) for port, _ in trial}
        for port, queue in trial:
            env.notify(port, queue)
        await env.run(12)
        for edge, port, queue in env.notices_sent[sent:]:
            grants = [cycle for cycle, granted in env.presented[port][marks[port]:] if granted == queue]
            rows.append((edge, port, queue, grants[0] - edge if grants else None))

    timeline = measure.Timeline(env, env.cycle)
    failures = []
    for edge, port, queue, _ in rows:
        expect(failures, timeline.counts[edge - 1, port].sum() == 0 and not timeline.valid[edge - 1, port],
               "notice at edge %d to port %d: the port was not idle, so the latency rule does not apply"
               % (edge, port))
    latencies = [latency for _, _, _, latency in rows if latency is not None]
    missing = [(edge, port, queue) for edge, port, queue, latency in rows if latency is None]
    note("notice to presented grant %s cycles over %d notices on %d ports and %d queues (limit %d, "
         "specification %d)" % ("%d to %d" % (min(latencies), max(latencies)) if latencies else "none",
                                len(rows), env.ports, env.prios, LATENCY_LIMIT, LATENCY_EXACT))
    expect(failures, not missing, "no grant within 12 cycles of the notices at (edge, port, queue) %s" % missing[:8])
    offered = sum(len(trial) for trial in trials)
    expect(failures, len(rows) == offered, "%d notices measured, %d offered" % (len(rows), offered))
    unmeasured = sorted(set((port, queue) for port in range(env.ports) for queue in range(env.prios))
                        - set((port, queue) for _, port, queue, _ in rows))
    expect(failures, not unmeasured, "no notice measured on (port, queue) %s" % unmeasured)
    late = [row for row in rows if row[3] is not None and row[3] > LATENCY_LIMIT]
    expect(failures, not late, "grants later than %d cycles, (edge, port, queue, cycles): %s"
           % (LATENCY_LIMIT, late[:8]))
    off = [row for row in rows if row[3] is not None and row[3] != LATENCY_EXACT]
    expect(failures, not off, "grants not presented in the cycle after the notice's edge, (edge, port, queue, "
           "cycles): %s" % off[:8])
    conclude(env, failures)


# 2. work conservation

@cocotb.test()
async def work_conservation(dut):
    env = await started(dut, check=LONG_RUN_CHECK)
    rng = env.rng
    ports = env.ports
    layouts = [Layout.random(rng, env.prios) for _ in range(ports)]
    takes = [1.0, 0.5, 0.3, 0.9, 0.7, 0.2, 1.0, 0.6][:ports]
    weights = [0.6, 0.2, 0.12, 0.08, 0.3, 0.2, 0.5, 0.1][:ports]
    env.take_prob = list(takes)
    await bring_up(env, layouts)
    start = env.cycle + 1

    phase = 5000
    draw = numpy.random.default_rng(env.seed)
    for index in range(CONSERVE_CYCLES // phase):
        rate = 1.0 if index % 2 == 0 else 0.3
        env.notice_rate = rate
        count = int(2 * rate * phase)
        targets = draw.choice(ports, size=count, p=numpy.array(weights) / sum(weights))
        queues = draw.integers(0, env.prios, size=count)
        for port, queue in zip(targets.tolist(), queues.tolist()):
            env.notify(port, queue)
        await env.run(phase)
    # picks are measured in cycles start to stop - 1, where stop is the last cycle the bench has sampled
    await env.run(start + CONSERVE_CYCLES + 1 - env.cycle)
    stop = env.cycle - 1

    timeline = measure.Timeline(env, stop + 1)
    figures = measure.conservation(timeline, start, stop)
    failures = []
    note("work conservation: %d missed picks in %d allowed port cycles over %d cycles and %d ports "
         "(grants loaded when not allowed: %d; picks held back by a held grant %d, by 32 outstanding %d, "
         "by no backlog %d)"
         % (figures["missed"].sum(), figures["allowed"].sum(), stop - start, ports, figures["unallowed"].sum(),
            figures["held_grant"].sum(), figures["full"].sum(), figures["empty"].sum()))
    expect(failures, timeline.mismatched == 0, "taken grants do not match the presented ones in %d places"
           % timeline.mismatched)
    expect(failures, stop - start >= CONSERVE_CYCLES, "%d cycles measured, %d are needed"
           % (stop - start, CONSERVE_CYCLES))
    for port in range(ports):
        expect(failures, figures["allowed"][port] > 0, "port %d: the rule allowed no pick in the run" % port)
        expect(failures, figures["missed"][port] == 0, "port %d made no pick in %d cycles where the rule allowed one"
               % (port, figures["missed"][port]))
        expect(failures, figures["unallowed"][port] == 0, "port %d loaded a grant in %d cycles where the rule "
               "allowed none" % (port, figures["unallowed"][port]))
    # every condition of the rule must have held a pick back somewhere, or the count proves less
    expect(failures, figures["full"].sum() > 0, "no port reached 32 outstanding grants")
    expect(failures, figures["held_grant"].sum() > 0, "no grant was held over a cycle")
    expect(failures, figures["empty"].sum() > 0, "no port ran out of backlog")
    conclude(env, failures)


# 3. line rate

@cocotb.test()
async def line_rate_64(dut):
    env = await started(dut)
    ports = env.ports
    queues = [(3 * port + 1) % env.prios for port in range(ports)]
    env.pace = [measure.PORT_RATE] * ports
    env.latency = [(64, 64)] * ports
    await bring_up(env, [None] * ports, enable=False)

    for _ in range(200):
        for port in range(ports):
            env.notify(port, queues[port])
    await env.until(lambda: env.idle(), 200 * ports, "the backlog to be stored")
    await apply(env, [(port_reg(port, CTRL), 1) for port in range(ports)])
    start = env.cycle + 1000
    chunk = 1000
    # each port gets 0.5 notices a cycle against 0.446 grants at line rate
    while env.cycle < start + LINE_CYCLES:
        for _ in range(chunk * 2 // ports):
            for port in range(ports):
                env.notify(port, queues[port])
        await env.run(chunk)
    stop = env.cycle - 1

    timeline = measure.Timeline(env, stop)
    failures = []
    ratios = []
    shortfalls = []
    for port in range(ports):
        rate, grants = measure.grant_rate([edge for edge, _, _ in env.taken[port]], start, stop)
        ratios.append(rate / LINE_RATE if rate else 0.0)
        expect(failures, timeline.counts[start:stop, port, queues[port]].min() > 0,
               "port %d queue %d ran empty, so the test did not hold it backlogged" % (port, queues[port]))
        expect(failures, rate is not None and abs(rate / LINE_RATE - 1) <= RATE_LIMIT,
               "port %d: %s grants a cycle over %d grants, line rate %.6f" % (port, rate, grants, LINE_RATE))
        # the MAC's credit at either end of the window is worth up to one grant
        short = LINE_RATE * (stop - start) - grants
        shortfalls.append(short)
        expect(failures, short <= 2, "port %d: %d grants taken in %d cycles, %.1f short of line rate"
               % (port, grants, stop - start, short))
    note("64-byte grants at %.5f to %.5f of line rate (%.6f a cycle) over %d cycles on %d ports, reports 64 "
         "cycles after the take, at most %.2f grants short of line rate over the window"
         % (min(ratios), max(ratios), LINE_RATE, stop - start, ports, max(shortfalls)))
    conclude(env, failures)


# 4. DWRR byte shares

# three DWRR nodes on the first port and four on the second, with up to three queues each. Quanta run from the
# minimum, under two of the largest packets, to seven times the bytes a port holds outstanding. Every node
# keeps at least a twentieth of its port, so that its queues see enough rounds for a share to settle.
SHARE_LAYOUTS = [
    dict(queue_node=[0, 0, 0, 1, 1, 2, 2, 2], node_quantum=[16383, 60000, 200000, 16384],
         queue_quantum=[16383, 40000, 150000, 20000, 500000, 16383, 100000, 1000000]),
    dict(queue_node=[0, 0, 1, 1, 1, 2, 2, 3], node_quantum=[100000, 16383, 45000, 150000],
         queue_quantum=[16384, 90000, 16383, 70000, 250000, 1048575, 33000, 17000]),
]
ZERO_PORT = 1


class ZeroOnce:
    """Report override that sends one zero length and then the real ones."""

    def __init__(self):
        self.used = False

    def __call__(self, length):
        if self.used:
            return length
        self.used = True
        return 0


@cocotb.test()
async def dwrr_byte_shares(dut):
    env = await started(dut, check=LONG_RUN_CHECK)
    ports = [0, 1]
    layouts = [Layout(env.prios, **SHARE_LAYOUTS[index]) for index in range(2)] + [None] * (env.ports - 2)
    env.take_prob = [0.9] * env.ports
    draw = numpy.random.default_rng(env.seed)

    # notices in proportion to each queue's expected share of the grants
    shares = []
    for port in ports:
        layout = layouts[port]
        nodes = sorted(set(layout.queue_node))
        node_total = sum(layout.node_quantum[node] for node in nodes)
        share = numpy.zeros(env.prios)
        for queue in range(env.prios):
            node = layout.queue_node[queue]
            members = [other for other in range(env.prios) if layout.queue_node[other] == node]
            share[queue] = layout.node_quantum[node] / node_total * \
                layout.queue_quantum[queue] / sum(layout.queue_quantum[other] for other in members)
        shares.append(share)

    def feed(count, floor=0):
        picks = [draw.choice(env.prios, size=count, p=share) for share in shares]
        lengths = draw.integers(64, 9216, size=(len(ports), count + floor * env.prios), endpoint=True)
        for index in range(count):
            for slot, port in enumerate(ports):
                env.notify(port, int(picks[slot][index]), length=int(lengths[slot, index]))
        for index in range(floor):
            for slot, port in enumerate(ports):
                for queue in range(env.prios):
                    env.notify(port, queue, length=int(lengths[slot, count + index * env.prios + queue]))

    await bring_up(env, layouts, enable=False, ports=ports)
    feed(600, floor=40)
    await env.until(lambda: env.idle(), 4000, "the backlog to be stored")
    await apply(env, [(port_reg(port, CTRL), 1) for port in ports])
    start = env.cycle

    zero_edge = None
    # each chunk brings a twentieth more notices than the last one's grants, so that the backlog grows slowly
    # and no queue reaches NUM_CELLS
    granted = 1900
    while min(len(env.taken[port]) for port in ports) < SHARE_GRANTS:
        before = max(len(env.taken[port]) for port in ports)
        feed(int(1.05 * granted) + 20)
        await env.run(2000)
        granted = max(len(env.taken[port]) for port in ports) - before
        if env.rpt_override[ZERO_PORT] is None and len(env.taken[ZERO_PORT]) >= SHARE_GRANTS // 2:
            env.rpt_override[ZERO_PORT] = ZeroOnce()
    zero_reports = [edge for edge, size in env.reports_sent[ZERO_PORT] if size == 0]
    stop = env.cycle

    # stop picking, let every report in, then read back the error bit and the outstanding counts
    await apply(env, [(port_reg(port, CTRL), 0) for port in ports])
    env.notices.clear()
    await env.run(80)
    status, _ = await env.read(ERR_STATUS)
    outstanding = [(await env.read(port_reg(port, OUTSTANDING)))[0] for port in ports]

    timeline = measure.Timeline(env, stop)
    failures = []
    worst = 0.0
    lines = []
    for slot, port in enumerate(ports):
        layout = layouts[port]
        nodes = sorted(set(layout.queue_node))
        empty = [queue for queue in range(env.prios) if timeline.counts[start:stop, port, queue].min() == 0]
        expect(failures, not empty, "port %d queues %s ran empty, so the test did not hold them backlogged"
               % (port, empty))
        windows = [("all", env.taken[port][:SHARE_GRANTS])]
        expect(failures, len(windows[0][1]) == SHARE_GRANTS, "port %d: %d grants taken, %d are needed"
               % (port, len(windows[0][1]), SHARE_GRANTS))
        if port == ZERO_PORT and zero_reports:
            zero_edge = zero_reports[0]
            after = [grant for grant in env.taken[port] if grant[0] > zero_edge]
            windows.append(("after the zero-length report", after))
        for name, taken in windows:
            measured = measure.byte_shares(taken, layout.queue_node, layout.queue_quantum, layout.node_quantum,
                                           range(env.prios), nodes)
            kinds = [kind for kind, _, _, _ in measured]
            expect(failures, kinds.count("queue") == env.prios and kinds.count("node") == len(nodes),
                   "port %d, %s grants: shares of %d queues and %d nodes, %d and %d expected"
                   % (port, name, kinds.count("queue"), kinds.count("node"), env.prios, len(nodes)))
            for kind, index, seen, quantum in measured:
                error = abs(seen - quantum)
                worst = max(worst, error)
                lines.append("port %d %s %s %d: %.3f%% of bytes, quantum share %.3f%%" % (port, name, kind, index,
                                                                                        seen, quantum))
                expect(failures, error <= SHARE_LIMIT, "port %d, %s grants (%d): %s %d has %.3f%% of the bytes, "
                       "its quantum gives %.3f%%" % (port, name, len(taken), kind, index, seen, quantum))
    for line in lines:
        print(line)
    note("DWRR byte shares within %.3f percentage points of the quantum shares over %d grants a port on %d ports "
         "(%d after the zero-length report at edge %s); ERR_STATUS %#x, OUTSTANDING after the drain %s"
         % (worst, SHARE_GRANTS, len(ports), len([g for g in env.taken[ZERO_PORT] if zero_edge and g[0] > zero_edge]),
            zero_edge, status, outstanding))
    expect(failures, len(zero_reports) == 1, "%d zero-length reports were sent, one was meant" % len(zero_reports))
    expect(failures, status & RPT_ZERO, "ERR_STATUS %#x after a zero-length report, RPT_ZERO clear" % status)
    expect(failures, not status & ENQ_OVERFLOW, "ERR_STATUS %#x: a queue overflowed, so the test lost notices"
           % status)
    expect(failures, outstanding == [0] * len(ports), "OUTSTANDING %s after every report came in" % outstanding)
    conclude(env, failures)


# 5. shaping in wire bytes

SHAPE_FRACTIONS = [0.01, 0.10, 0.50, 1.00]
SHAPE_PACKETS = 10000
# packets outside the first and last marks are lost to the figure, up to about 150 at the fast rates
SHAPE_SPARE = [100, 100, 400, 400]
SHAPE_PORT = 0
SHAPE_QUEUE = 2
SHAPE_BURST = 4096
# mostly minimum frames, because each byte of mean length costs the 1% point about 27,000 cycles. The few
# largest frames take length plus overhead past 14 bits.
MIX_COUNTS = [(16383, 3), (9216, 6), (1518, 50), (594, 100), (128, 300)]


def shape_lengths(mixed, spare, draw):
    total = SHAPE_PACKETS + spare
    if not mixed:
        return [64] * total
    lengths = []
    for length, count in MIX_COUNTS:
        lengths += [length] * count
    lengths += [64] * (total - len(lengths))
    draw.shuffle(lengths)
    return lengths


async def top_up(env, port, queue, lengths, sent, timeout):
    """Notices for lengths[sent:], a batch at a time, each once the last is in and the queue is half empty."""
    low = env.cells // 2

    def drained():
        return not env.notices and env.lane_notice == [None, None] and env.counts[port][queue] < low

    while sent < len(lengths):
        await env.until(drained, timeout, "queue %d to fall below %d packets" % (queue, low))
        # the count only falls until the batch is in, so the queue never holds more than NUM_CELLS
        batch = lengths[sent:sent + env.cells - env.counts[port][queue]]
        for length in batch:
            env.notify(port, queue, length=length)
        sent += len(batch)


async def shaped_point(env, fraction, lengths, failures):
    """One rate point on the shaped queue, from reset. Returns its figure."""
    port, queue = SHAPE_PORT, SHAPE_QUEUE
    name = "%.0f%% point" % (100 * fraction)
    rate = int(fraction * measure.PORT_RATE * RATE_ONE)
    # every pick runs ahead of the charge of its report, so the queue is picked in every cycle until the first
    # report lands. Short reports keep those runs short at the slow rates, which leaves more of them to measure.
    env.latency[port] = (1, 4) if fraction < 0.5 else (1, 64)
    marks = (len(env.presented[port]), len(env.taken[port]), len(env.reports_sent[port]), len(env.notices_sent))

    # the first batch goes in while the port is disabled, and the burst of zero left by reset holds the bucket at zero
    await apply(env, [(port_reg(port, PAUSE_CLEAR), 0xFF), (queue_reg(port, queue, QUEUE_RATE), rate),
                      (queue_reg(port, queue, QUEUE_SHAPE), 1)])
    loaded = min(len(lengths), env.cells)
    for length in lengths[:loaded]:
        env.notify(port, queue, length=length)
    await env.drain(loaded + 200)
    await apply(env, [(port_reg(port, CTRL), 1)])

    # the burst opens once the queue has been picked, so the bucket does not start full. Marks count from the
    # edge of that write, because the zero burst caps the refill before it.
    await env.until(lambda: len(env.presented[port]) > marks[0], 100, "the first grant")
    opened = (await apply(env, [(queue_reg(port, queue, QUEUE_BURST), SHAPE_BURST)]))[0].edge
    longest = int(1.1 * sum(length + measure.WIRE_EXTRA for length in lengths) / (rate / RATE_ONE)) + 10000
    await top_up(env, port, queue, lengths, loaded, longest)
    await env.until(lambda: len(env.reports_sent[port]) - marks[2] == len(lengths), longest,
                    "every shaped packet to be reported")
    stop = env.cycle
    status, _ = await env.read(ERR_STATUS)

    presented = env.presented[port][marks[0]:]
    taken = env.taken[port][marks[1]:]
    reports = env.reports_sent[port][marks[2]:]
    notices = [edge for edge, target, target_queue in env.notices_sent[marks[3]:]
               if target == port and target_queue == queue]
    expect(failures, not status & ENQ_OVERFLOW, "%s: ERR_STATUS %#x, a notice overflowed queue %d"
           % (name, status, queue))
    others = sorted(set(granted for _, granted in presented) - {queue})
    expect(failures, not others, "%s: queues %s granted, only queue %d has packets" % (name, others, queue))
    late = [(cycle, edge) for (cycle, _), (edge, _, _) in zip(presented, taken) if edge != cycle + 1]
    expect(failures, len(taken) == len(presented) and not late,
           "%s: %d grants presented, %d taken, %d not taken at the next edge" % (name, len(presented), len(taken),
                                                                                len(late)))
    seen, packets, cycles, first, last = measure.shaped_rate(presented, taken, notices, reports, opened, stop)
    expect(failures, seen is not None, "%s: fewer than two picks at the edge of the bucket" % name)
    expect(failures, packets >= SHAPE_PACKETS, "%s: %d packets between the first and the last pick at the edge "
           "of the bucket, %d are needed" % (name, packets, SHAPE_PACKETS))
    if seen is not None:
        expect(failures, abs(seen / (rate / RATE_ONE) - 1) <= RATE_LIMIT,
               "%s: %.5f wire bytes a cycle over %d packets from cycle %d to %d, configured %.5f"
               % (name, seen, packets, first, last, rate / RATE_ONE))
    return "%.0f%%: %s over %d packets and %d cycles" % (
        100 * fraction, "%.5f" % (seen / (rate / RATE_ONE)) if seen else "none", packets, cycles)


async def shaped_rate(dut, mixed):
    env = SchedEnv(dut, check=LONG_RUN_CHECK)
    env.coast = True
    await env.start()
    draw = numpy.random.default_rng(env.seed)
    batches = [shape_lengths(mixed, spare, draw) for spare in SHAPE_SPARE]

    # a reset before each later point gives it a fresh configuration, an empty queue and a bucket at zero
    failures = []
    figures = []
    for index, fraction in enumerate(SHAPE_FRACTIONS):
        if index:
            await env.reset()
        figures.append(await shaped_point(env, fraction, batches[index], failures))

    mean = numpy.mean(batches[0]) + measure.WIRE_EXTRA
    note("%s shaped wire rate over configured rate, %s; one shaped queue on port %d, the points one after another "
         "from reset, %d packets of %.1f wire bytes on average at 1%%, reports 1 to 4 cycles after the take below "
         "50%% and 1 to 64 from 50%%" % ("mixed-length" if mixed else "64-byte", ", ".join(figures), SHAPE_PORT,
                                         len(batches[0]), mean))
    conclude(env, failures)


@cocotb.test()
async def shaped_rate_64(dut):
    await shaped_rate(dut, mixed=False)


@cocotb.test()
async def shaped_rate_mixed(dut):
    await shaped_rate(dut, mixed=True)


# 6. pause

PAUSE_CASES = [(1, INCR_RESET), (3, INCR_RESET), (40, INCR_RESET), (600, INCR_RESET), (1, 0xFFFF), (25, 0xFFFF),
               (2, 0x2000), (9, 0x2000)]
LONG_PAUSE = 60000


def first_grant(env, port, queue, after):
    found = None
    for cycle, granted in reversed(env.presented[port]):
        if cycle <= after:
            break
        if granted == queue:
            found = cycle
    return found


def grants_between(env, port, queue, low, high):
    found = []
    for cycle, granted in reversed(env.presented[port]):
        if cycle < low:
            break
        if cycle <= high and granted == queue:
            found.append(cycle)
    return found[::-1]


async def send_frame(env, port, queue, time):
    times = [0] * 8
    times[queue] = time
    count = len(env.pfc_sent[port])
    env.send_pfc(port, 1 << queue, times)
    await env.until(lambda: len(env.pfc_sent[port]) > count, 20, "the PFC frame of port %d" % port)
    return env.pfc_sent[port][-1][0]


async def pause_cases(env, port, paused, other, failures, margins, frames):
    """Timed pauses, a zero-time frame and a PAUSE_CLEAR write on one port with paused strict and other DWRR."""
    incr = INCR_RESET
    for time, wanted in PAUSE_CASES:
        if wanted != incr:
            await apply(env, [(port_reg(port, PAUSE_INCR), wanted)])
            incr = wanted
        env.notify(port, paused, count=30)
        env.notify(port, other, count=10)
        mark = env.cycle
        await env.until(lambda: len(grants_between(env, port, paused, mark, env.cycle)) >= 3, 60,
                        "grants of the queue to pause")
        edge = await send_frame(env, port, paused, time)
        frames.append((port, paused, edge))
        low, high = measure.pause_window(time, incr)
        await env.until(lambda: first_grant(env, port, paused, edge) is not None, high + 80,
                        "the paused queue to come back")
        resumed = first_grant(env, port, paused, edge)
        # a pick in cycle edge + k is presented at edge + k + 1
        offset = resumed - edge - 1
        margins.append((offset - low, high - offset))
        expect(failures, low <= offset <= high,
               "port %d, pause of %d quanta at PAUSE_INCR %#x from edge %d: picked again %d cycles after the frame, "
               "expected %d to %d" % (port, time, incr, edge, offset, low, high))
    await apply(env, [(port_reg(port, PAUSE_INCR), INCR_RESET)])

    for ending in ("frame", "clear"):
        env.notify(port, paused, count=20)
        env.notify(port, other, count=20)
        mark = env.cycle
        await env.until(lambda: len(grants_between(env, port, paused, mark, env.cycle)) >= 3, 60,
                        "grants of the queue to pause")
        edge = await send_frame(env, port, paused, LONG_PAUSE)
        frames.append((port, paused, edge))
        await env.run(30)
        if ending == "frame":
            end = await send_frame(env, port, paused, 0)
        else:
            access = (await apply(env, [(port_reg(port, PAUSE_CLEAR), 1 << paused)]))[0]
            end = access.edge
        await env.run(6)
        held = grants_between(env, port, paused, edge + 1, end)
        resumed = first_grant(env, port, paused, end)
        expect(failures, not held, "port %d: paused queue granted at %s while paused from edge %d"
               % (port, held, edge))
        expect(failures, resumed == end + 1, "port %d: %s at edge %d ended a pause, first grant in cycle %s, "
               "expected %d" % (port, "a zero-time frame" if ending == "frame" else "PAUSE_CLEAR", end, resumed,
                                end + 1))
        await env.run(30)


async def reset_in_pause(env, ports, endings, failures, figures):
    """Pause every port, reset in the middle, then end each port's pause by the given means."""
    layouts = [Layout(env.prios, queue_strict=[queue == pause_queue(env, port) for queue in range(8)])
               for port in range(env.ports)]
    for port in ports:
        env.notify(port, pause_queue(env, port), count=10)
    await env.run(20)
    for port in ports:
        await send_frame(env, port, pause_queue(env, port), 1000)
    await env.run(200)
    await env.reset()
    live = env.live_cycle

    mask = (1 << env.prios) - 1
    writes = []
    for port in ports:
        writes += [(port_reg(port, PAUSE_CLEAR), mask & ~(1 << pause_queue(env, port)))]
        writes += layouts[port].writes(port)
        writes.append((port_reg(port, CTRL), 1))
    runout = [port for port in ports if endings[port] == "time"]
    writes += [(port_reg(port, PAUSE_INCR), 0xFFFF) for port in runout]
    accesses = await apply(env, writes)
    incr_edge = {port: access.edge for port, access in zip(runout, accesses[-len(runout):])} if runout else {}
    for port in ports:
        env.notify(port, pause_queue(env, port), count=10)
        env.notify(port, other_queue(env, port), count=10)
    await env.run(3000)

    ends = {}
    for port in ports:
        if endings[port] == "frame":
            ends[port] = await send_frame(env, port, pause_queue(env, port), 0)
        elif endings[port] == "clear":
            ends[port] = (await apply(env, [(port_reg(port, PAUSE_CLEAR), 1 << pause_queue(env, port))]))[0].edge
    expected = {}
    tolerance = {}
    for port in ports:
        if endings[port] == "time":
            # the accumulator starts from zero at the first edge the released logic sees
            zero = measure.pause_end(live, 0xFFFF, [(incr_edge[port], INCR_RESET), (None, 0xFFFF)])
            expected[port] = zero + 1
            tolerance[port] = measure.ceil_div(measure.TICK, 0xFFFF)
        else:
            expected[port] = ends[port] + 1
            tolerance[port] = 0
    last = max(expected.values()) + 8
    while env.cycle < last:
        await env.run(min(5000, last - env.cycle))
        for port in ports:
            if first_grant(env, port, pause_queue(env, port), live) is None:
                env.notify(port, other_queue(env, port), count=5)

    for port in ports:
        queue = pause_queue(env, port)
        resumed = first_grant(env, port, queue, live)
        others = len(grants_between(env, port, other_queue(env, port), live, expected[port]))
        figures.append("%s %+d" % (endings[port], resumed - expected[port] if resumed else 99999))
        expect(failures, others > 0, "port %d: the unpaused queue got no grant after the reset" % port)
        expect(failures, resumed is not None and abs(resumed - expected[port]) <= tolerance[port],
               "port %d: reset at edge %d in a pause of queue %d, ended by %s: first grant in cycle %s, expected %d"
               " (within %d)" % (port, live, queue, endings[port], resumed, expected[port], tolerance[port]))


def pause_queue(env, port):
    return (3 * port + 2) % env.prios


def other_queue(env, port):
    return (pause_queue(env, port) + 1) % env.prios


@cocotb.test()
async def pause_timing(dut):
    env = await started(dut)
    ports = env.ports
    env.latency = [(1, 4)] * ports
    layouts = [Layout(env.prios, queue_strict=[queue == pause_queue(env, port) for queue in range(8)])
               for port in range(ports)]
    await bring_up(env, layouts)
    failures = []
    margins = []
    frames = []
    for port in range(ports):
        await pause_cases(env, port, pause_queue(env, port), other_queue(env, port), failures, margins, frames)

    # a queue with no packets as its frame lands shows nothing about the cycles after the frame
    timeline = measure.Timeline(env, env.cycle - 1)
    backlogs = [int(timeline.counts[edge, port, queue]) for port, queue, edge in frames]
    empty = [(port, edge) for (port, _, edge), backlog in zip(frames, backlogs) if backlog == 0]
    expect(failures, frames and not empty, "paused queue empty in the cycle of its frame, (port, edge): %s"
           % empty[:8])

    figures = []
    order = ["frame", "clear", "time"]
    rounds = [order[index:index + ports] for index in range(0, len(order), ports)]
    for kinds in rounds:
        endings = {port: kinds[port % len(kinds)] for port in range(ports)}
        await reset_in_pause(env, list(range(ports)), endings, failures, figures)

    note("pause: %d timed pauses resumed within their one-tick windows with margins down to %d cycles; zero-time "
         "frames and PAUSE_CLEAR resume in the next cycle; paused queues held %s packets as their frames landed; "
         "after a reset in mid-pause, resume offsets against the specification %s"
         % (len(margins), min(min(pair) for pair in margins) if margins else -1,
            "%d to %d" % (min(backlogs), max(backlogs)) if backlogs else "no", ", ".join(figures)))
    conclude(env, failures)


# 7. strict priority

@cocotb.test()
async def strict_priority(dut):
    env = await started(dut)
    rng = env.rng
    ports = env.ports
    layouts = [Layout.random(rng, env.prios) for _ in range(ports)]
    env.take_prob = [rng.choice((0.3, 0.6, 1.0)) for _ in range(ports)]
    await bring_up(env, layouts)
    start = env.cycle + 1
    draw = numpy.random.default_rng(env.seed)
    phase = 2000
    for index in range(STRICT_CYCLES // phase):
        env.notice_rate = 1.0 if index % 2 == 0 else 0.25
        count = int(2 * env.notice_rate * phase)
        targets = draw.integers(0, ports, size=count)
        queues = draw.integers(0, env.prios, size=count)
        for port, queue in zip(targets.tolist(), queues.tolist()):
            env.notify(port, queue)
        await env.run(phase)
    stop = env.cycle - 1

    timeline = measure.Timeline(env, stop)
    failures = []
    checked = 0
    contested = 0
    violations = 0
    for port in range(ports):
        layout = layouts[port]
        picks, bad, mixed = measure.strict_check(timeline, port, layout.queue_node, layout.queue_strict,
                                                 layout.node_strict, start, stop)
        checked += picks
        contested += mixed
        violations += len(bad)
        expect(failures, not bad, "port %d: %d picks passed over an eligible strict member, (cycle, queue): %s"
               % (port, len(bad), bad[:8]))
    note("strict priority: %d picks checked on %d ports, %d with a strict and a DWRR member eligible at one "
         "level, %d picks passing over a strict member" % (checked, ports, contested, violations))
    expect(failures, contested > 100, "only %d picks had a strict and a DWRR member eligible together" % contested)
    conclude(env, failures)


# pytest side

def run(build, testcase, seed):
    folder = sched_runner.BUILD_ROOT / build / "run" / ("%s.%s" % (MODULE, testcase))
    figures = folder / FIGURES
    if figures.exists():
        figures.unlink()
    try:
        sched_runner.run(build, MODULE, testcase, seed)
    finally:
        if figures.exists():
            print(figures.read_text(), end="")


@pytest.mark.parametrize("build", ["default", "min", "max"])
def test_notice_to_grant_latency(build):
    run(build, "notice_latency", 701)


def test_work_conservation():
    run("default", "work_conservation", 702)


def test_line_rate_64_byte_reports_64_late():
    run("default", "line_rate_64", 703)


def test_dwrr_byte_shares():
    run("default", "dwrr_byte_shares", 704)


def test_shaped_wire_rate_64_byte():
    run("min", "shaped_rate_64", 705)


def test_shaped_wire_rate_mixed():
    run("min", "shaped_rate_mixed", 706)


@pytest.mark.parametrize("build", ["default", "min", "max"])
def test_pause_timing(build):
    run(build, "pause_timing", 707)


@pytest.mark.parametrize("build", ["default", "min", "max"])
def test_strict_priority(build):
    run(build, "strict_priority", 708)
