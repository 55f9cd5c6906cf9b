import time

import cocotb
import numpy
import pytest

from model import EnqOp, RelOp
from tb import runner, scenarios
from tb.config import slope, slope_term
from tb.env import Ticket
from tb.regmap import D
from tb.scenarios import base_config
from tb.traffic import Packet

PROB_MAX = 0xFFFF
FRACTION_LIMIT = 0.01
RELEASES_PER_DEPTH = 100000

# the marked queue, fed from one lossy group
GROUP = (1, 2)
QUEUE = (2, 5)
QUEUE_PROFILE = 1
CURVE = 1

# four segments, the last one saturating before K4
SWEEP_CURVE = dict(
    k=[64, 128, 192, 256, 320],
    p=[0x0800, 0x3000, 0x6000, 0xA000],
    slope=[
        slope(slope_term(7, 0), slope_term(5, 0)),
        slope(slope_term(7, 0), slope_term(6, 0)),
        slope(slope_term(8, 0)),
        slope(slope_term(9, 0), slope_term(1, 1)),
    ],
)
SWEEP_DEPTHS = [64, 90, 128, 150, 192, 230, 256, 280, 300]
SWEEP_WEIGHT = 3


def curve_probability(curve, depth):
    """Probability of a depth on a curve in the form the configuration holds it."""
    knees, starts, slopes = curve["k"], curve["p"], curve["slope"]
    if depth < knees[0]:
        return 0
    if depth >= knees[-1]:
        return PROB_MAX
    segment = max(i for i in range(len(starts)) if knees[i] <= depth)
    offset = depth - knees[segment]
    rise = 0
    for term in (slope_ & 0x3F for slope_ in (slopes[segment], slopes[segment] >> D["SLOPE_TERM1_LSB"])):
        if term >> D["SLOPE_EN_BIT"] & 1:
            shift = term & ((1 << D["SLOPE_SHIFT_W"]) - 1)
            rise += offset >> shift if term >> D["SLOPE_RIGHT_BIT"] & 1 else offset << shift
    return min(starts[segment] + rise, PROB_MAX)


def ewma_update(average, depth, weight):
    return average + ((depth - (average >> D["EWMA_FRAC"])) << (D["EWMA_FRAC"] - min(weight, 10)))


def marking_config(env, curve, ewma=0, weight=0, ect_queue=QUEUE):
    config = base_config(env)
    config.ewma_weight = weight
    config.curves[CURVE] = dict(k=list(curve["k"]), p=list(curve["p"]), slope=list(curve["slope"]))
    config.qprof[QUEUE_PROFILE].update(alpha=7, ecn=1, ewma=ewma, curve=CURVE)
    config.qsel[ect_queue[0]][ect_queue[1]] = QUEUE_PROFILE
    return config


def depth_of(env, queue=QUEUE, ewma=False):
    if ewma:
        return env.model.exact("q_ewma", queue) >> D["EWMA_FRAC"]
    return env.model.exact("q_res", queue) + env.model.exact("q_sh", queue)


class DepthHolder:
    """Both enqueue and both release lanes of every batch on one queue, one cell each, so its depth holds."""

    def __init__(self, env, group=GROUP, queue=QUEUE, ect=1):
        self.env = env
        self.group = group
        self.queue = queue
        self.ect = ect
        self.fill = 0
        self.holding = False
        self.ewma = False
        self.target = None
        self.record = None
        self.off_depth = 0
        self.starved = 0
        self.saved = [(lane.source, lane.rate) for lane in env.enq + env.rel]
        for lane in env.enq:
            lane.source = self.enqueue
        for lane in env.rel:
            lane.source = self.release
        env.set_traffic(enq=1.0, rel=1.0)

    def restore(self):
        for lane, (source, rate) in zip(self.env.enq + self.env.rel, self.saved):
            lane.source = source
            lane.rate = rate

    def enqueue(self, lane):
        if self.fill > 0:
            self.fill -= 1
        elif not self.holding:
            return None
        tag = self.env.next_tag()
        op = EnqOp(self.group[0], self.group[1], self.queue[0], self.queue[1], 1, tag)
        return Ticket("enq", op, Packet(self.group[0], self.group[1], self.queue[0], self.queue[1], 1, self.ect, tag),
                      False)

    def release(self, lane):
        if not self.holding:
            return None
        env = self.env
        packet = env.buffer.pick()
        if packet is None:
            self.starved += 1
            return None
        # chosen now and accepted at the next edge, so the depth now is the depth of its batch
        if depth_of(env, self.queue, self.ewma) != self.target:
            self.off_depth += 1
        ticket = Ticket("rel", RelOp(packet.in_port, packet.prio, packet.out_port, packet.queue, packet.length,
                                     packet.ect, env.next_tag()), packet, False)
        if self.record is not None:
            self.record.append(ticket)
        return ticket

    async def fill_to(self, depth):
        env = self.env
        now = depth_of(env, self.queue)
        if depth < now:
            raise ValueError("depth %d below the current %d" % (depth, now))
        self.fill = depth - now
        await env.until(lambda: self.fill == 0 and env.lanes_idle() and env.sb.pending() == 0, 4 * depth + 200,
                        "the queue to fill to %d cells" % depth)
        env.check(depth_of(env, self.queue) == depth, "queue filled to %d cells, not %d"
                  % (depth_of(env, self.queue), depth))

    async def hold(self, depth, releases, ewma=False, settle=None):
        """Hold the queue at depth, settle its EWMA, then record a number of releases."""
        env = self.env
        self.target = depth
        self.ewma = False
        self.holding = True
        if ewma:
            await env.until(lambda: depth_of(env, self.queue, True) == depth, settle or 20000,
                            "the EWMA to settle at %d" % depth)
            self.ewma = True
        record = self.record = []
        await env.until(lambda: len(record) >= releases, releases + 1000, "%d releases" % releases)
        self.holding = False
        self.record = None
        await env.until(lambda: env.lanes_idle() and env.sb.pending() == 0, 200, "the lanes to drain")
        return record[:releases]


def marks_of(env, tickets, label):
    """Marks seen on the responses, every response without error."""
    seen = [ticket.seen for ticket in tickets]
    missing = sum(1 for item in seen if item is None)
    if missing:
        env.sb.error("%s: %d responses not seen" % (label, missing))
        return numpy.zeros(0, dtype=numpy.uint8)
    errors = numpy.fromiter((item[2] for item in seen), dtype=numpy.uint8, count=len(seen))
    if errors.any():
        env.sb.error("%s: %d releases answered with an error" % (label, int(numpy.count_nonzero(errors))))
    return numpy.fromiter((item[1] for item in seen), dtype=numpy.uint8, count=len(seen))


async def sweep(env, ewma, depths=SWEEP_DEPTHS):
    mode = "EWMA" if ewma else "instantaneous"
    config = marking_config(env, SWEEP_CURVE, ewma=int(ewma), weight=SWEEP_WEIGHT)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    holder = DepthHolder(env)
    start = time.monotonic()
    start_edge = env.edge
    rows = []
    for depth in depths:
        await holder.fill_to(depth)
        record = await holder.hold(depth, RELEASES_PER_DEPTH, ewma=ewma)
        marks = marks_of(env, record, "depth %d" % depth)
        probability = curve_probability(SWEEP_CURVE, depth)
        env.check(env.model.probability(CURVE, depth) == probability,
                  "model probability %#x at depth %d, the curve gives %#x"
                  % (env.model.probability(CURVE, depth), depth, probability))
        expected = probability / PROB_MAX
        measured = float(marks.mean()) if marks.size else float("nan")
        rows.append((depth, probability, expected, measured, marks.size))
        env.log.info("%s depth %d: %d releases, marked %.4f, curve %.4f", mode, depth, marks.size, measured, expected)
        env.check(marks.size == RELEASES_PER_DEPTH and abs(measured - expected) <= FRACTION_LIMIT,
                  "%s depth %d: %d releases marked %.4f, curve %.4f" % (mode, depth, marks.size, measured, expected))
    elapsed = time.monotonic() - start
    env.check(holder.off_depth == 0, "%d releases chosen away from the held depth" % holder.off_depth)
    holder.restore()

    env.log.info("%s marking sweep: %d cycles in %.0f s", mode, env.edge - start_edge, elapsed)
    lines = ["%s marking%s: depth, probability, curve, measured, error (points), releases"
             % (mode, ", weight %d" % SWEEP_WEIGHT if ewma else "")]
    for depth, probability, expected, measured, count in rows:
        lines.append("  %3d  %#06x  %.4f  %.4f  %+.3f  %d" % (depth, probability, expected, measured,
                                                               100 * (measured - expected), count))
    lines.append("  %d cycles, %.0f s" % (env.edge - start_edge, elapsed))
    for line in lines:
        env.log.info(line)
    print("\n".join(lines))
    await scenarios.finish_random(env)


async def sweep_instantaneous(env):
    await sweep(env, ewma=False)


async def sweep_ewma(env):
    await sweep(env, ewma=True)


# directed cases

async def fill(env, lengths, queue=QUEUE, group=GROUP, ect=1):
    tickets = [env.enqueue(group[0], group[1], queue[0], queue[1], length, ect=ect) for length in lengths]
    await env.done(tickets)
    for ticket in tickets:
        env.check(ticket.admitted, "fill packet %s not admitted" % ticket.op)
    return tickets


async def release_one(env, ticket, lane=0):
    release = env.release(ticket, lane=lane)
    await env.done(release)
    return release


def mark_of(ticket):
    return None if ticket.seen is None else ticket.seen[1]


async def read_ewma(env, queue=QUEUE):
    txn = await env.read(env.regs.qcnt(queue[0], queue[1], "EWMA"))
    return txn.data


async def kmin_equals_kmax(env):
    step = dict(k=[40] * 5, p=[0x1234, 0x2345, 0x3456, 0x4567], slope=[slope(slope_term(3, 0))] * 4)
    await env.apply(marking_config(env, step))
    base = await fill(env, [38])
    singles = await fill(env, [1] * 4)
    marks = [mark_of(await release_one(env, ticket)) for ticket in singles]
    marks.append(mark_of(await release_one(env, base[0])))
    # depths 42, 41, 40, 39 and 38 against a step at 40
    env.check(marks == [1, 1, 1, 0, 0], "K0 = K4 = 40: marks %s at depths 42 to 38, expected [1, 1, 1, 0, 0]" % marks)
    await scenarios.check_empty(env)


async def pmax_full(env):
    curve = dict(k=[10, 20, 30, 40, 1000], p=[0x4000, 0x8000, 0xC000, PROB_MAX],
                 slope=[slope(slope_term(4, 0)), slope(slope_term(4, 0)), slope(slope_term(12, 0)), 0])
    await env.apply(marking_config(env, curve))
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    holder = DepthHolder(env)
    for depth in (34, 60):
        env.check(curve_probability(curve, depth) == PROB_MAX, "test curve is not at 0xFFFF at depth %d" % depth)
        await holder.fill_to(depth)
        marks = marks_of(env, await holder.hold(depth, 4000), "depth %d" % depth)
        env.check(marks.size == 4000 and marks.all(), "probability 0xFFFF at depth %d: %d of %d releases marked"
                  % (depth, int(marks.sum()), marks.size))
    holder.restore()
    await scenarios.finish_random(env)


async def never_marked(env):
    """Releases that are not compared (non-ECT, ECN off, errors) never mark and leave the lanes still."""
    half = dict(k=[0, 1000, 1000, 1000, 1000], p=[0x8000, 0, 0, 0], slope=[0] * 4)
    config = marking_config(env, half)
    config.qprof[2].update(alpha=7, ecn=0, curve=CURVE)
    config.qsel[3][1] = 2
    full = dict(k=[0] * 5, p=[0] * 4, slope=[0] * 4)
    config.curves[2] = full
    config.qprof[3].update(alpha=7, ecn=1, curve=2)
    config.qsel[3][2] = 3
    await env.apply(config)
    env.traffic.keep_spare()

    # ECT and non-ECT packets in a compared queue, an ECN-disabled queue and a queue at 0xFFFF
    packets = []
    rng = env.rng
    for _ in range(300):
        queue = rng.choice([QUEUE, (3, 1), (3, 2)])
        packets.append(env.enqueue(GROUP[0], GROUP[1], queue[0], queue[1], rng.randrange(1, 4), lane=rng.randrange(2),
                                   ect=rng.randrange(2)))
    await env.done(packets, timeout=2000)

    record = []
    original = env.rel[0].source

    def source(lane):
        ticket = original(lane)
        if ticket is not None:
            record.append(ticket)
        return ticket

    for lane in env.rel:
        lane.source = source
    env.count_errors = 0.15
    env.malformed_releases = 0.1
    env.set_traffic(enq=0.0, rel=1.0)
    await env.until(lambda: env.buffer.packets == 0, 2000, "the buffer to empty")
    await scenarios.drain_traffic(env)
    for lane in env.rel:
        lane.source = original

    compared = marked = 0
    wrong = []
    for ticket in record:
        op = ticket.op
        queue = (op.out_port, op.queue)
        error = ticket.seen[2]
        if op.ect and error == D["RERR_NONE"] and queue in (QUEUE, (3, 2)):
            compared += 1
            marked += ticket.seen[1]
            if queue == (3, 2) and not ticket.seen[1]:
                wrong.append(("unmarked at 0xFFFF", op, ticket.seen))
        elif ticket.seen[1]:
            wrong.append(("marked", op, ticket.seen))
    errors = sum(1 for ticket in record if ticket.seen[2])
    env.log.info("never_marked: %d releases, %d compared, %d marked, %d errors", len(record), compared, marked, errors)
    env.check(not wrong, "%d wrong marks, first %s" % (len(wrong), wrong[:3]))
    env.check(errors >= 20 and len(record) - errors - compared >= 100,
              "too few releases that are not compared: %d errors of %d" % (errors, len(record)))
    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


async def ewma_converges(env):
    depth = 100
    weight = 3
    await env.apply(marking_config(env, SWEEP_CURVE, ewma=1, weight=weight))
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    holder = DepthHolder(env)
    await holder.fill_to(depth)

    # one update per batch at a constant end depth, from 0 to its fixed point
    average, path = 0, [0]
    while ewma_update(average, depth, weight) != average:
        average = ewma_update(average, depth, weight)
        path.append(average)
    env.check(average >> D["EWMA_FRAC"] == depth, "the update formula settles at %d, not %d"
              % (average >> D["EWMA_FRAC"], depth))
    holder.target = depth
    holder.holding = True
    reads = []
    while len(reads) < 60:
        reads.append(await read_ewma(env))
        await env.cycles(3)
    holder.holding = False
    await env.drain()
    final = await read_ewma(env)
    holder.restore()
    env.log.info("EWMA at weight %d: reads %s, settles at %#x after %d updates", weight, reads[:8], average, len(path))
    env.check(all(a <= b for a, b in zip(reads, reads[1:])), "EWMA reads not rising: %s" % reads)
    env.check(all(read in path for read in reads), "EWMA reads off the update path: %s" % [
        read for read in reads if read not in path][:4])
    env.check(final == average, "EWMA settled at %#x, the update formula gives %#x" % (final, average))
    await scenarios.finish_random(env)


async def two_in_one_batch(env):
    step = dict(k=[30] * 5, p=[0] * 4, slope=[0] * 4)
    config = marking_config(env, step, ewma=0)
    ewma_queue = (2, 6)
    config.qprof[4].update(alpha=7, ecn=1, ewma=1, curve=CURVE)
    config.qsel[ewma_queue[0]][ewma_queue[1]] = 4
    await env.apply(config)

    # instantaneous: both releases see depth 30, not 30 and 29
    base = await fill(env, [28])
    pair = await fill(env, [1, 1])
    batch = env.batch(rel=[pair[0], pair[1]])
    await env.done(batch)
    env.check(batch[0].accept_edge == batch[1].accept_edge, "the two releases were not accepted together")
    env.check([mark_of(t) for t in batch] == [1, 1], "two releases at depth 30 against a step at 30 marked %s"
              % [mark_of(t) for t in batch])
    await release_one(env, base[0])

    # EWMA: settle at 33 with weight 0, then one update at weight 1 for the pair
    base = await fill(env, [29] + [1] * 5, queue=ewma_queue)
    await release_one(env, base[1])
    first = await read_ewma(env, ewma_queue)
    env.check(first == 33 << D["EWMA_FRAC"], "EWMA %#x after one release at weight 0, expected %#x"
              % (first, 33 << D["EWMA_FRAC"]))
    weighted = config.copy()
    weighted.ewma_weight = 1
    await env.apply(weighted)
    batch = env.batch(rel=[base[2], base[3]])
    await env.done(batch)
    await env.cycles(8)
    after = await read_ewma(env, ewma_queue)
    once = ewma_update(first, 31, 1)
    twice = ewma_update(once, 31, 1)
    env.check([mark_of(t) for t in batch] == [1, 1], "two releases at an average of 33 marked %s"
              % [mark_of(t) for t in batch])
    env.check(after == once, "EWMA %#x after two releases of one batch, one update gives %#x (two give %#x)"
              % (after, once, twice))
    await scenarios.release_all(env, [base[0], base[4], base[5]])
    await scenarios.check_empty(env)


async def back_to_back_ewma(env):
    step = dict(k=[20] * 5, p=[0] * 4, slope=[0] * 4)
    await env.apply(marking_config(env, step, ewma=1, weight=0))
    base = await fill(env, [18] + [1] * 4)
    await release_one(env, base[1])
    env.check(await read_ewma(env) == 21 << D["EWMA_FRAC"], "EWMA after one release at depth 21 and weight 0")

    # each batch sees the update of the one before: averages 21, 20 and 19 against a step at 20
    releases = [env.release(ticket) for ticket in base[2:]]
    await env.done(releases)
    edges = [ticket.accept_edge for ticket in releases]
    env.check(edges == list(range(edges[0], edges[0] + 3)), "releases not in back-to-back batches: %s" % edges)
    marks = [mark_of(ticket) for ticket in releases]
    env.check(marks == [1, 1, 0], "back-to-back releases at averages 21, 20 and 19 marked %s" % marks)
    await env.cycles(8)
    final = await read_ewma(env)
    env.check(final == 18 << D["EWMA_FRAC"], "EWMA %#x after the releases, expected %#x"
              % (final, 18 << D["EWMA_FRAC"]))
    await release_one(env, base[0])
    await scenarios.check_empty(env)


async def weight_change(env):
    depth = 80
    config = marking_config(env, SWEEP_CURVE, ewma=1, weight=2)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    holder = DepthHolder(env)
    await holder.fill_to(depth)
    holder.target = depth
    holder.holding = True
    await env.until(lambda: depth_of(env, QUEUE, True) == depth, 5000, "the EWMA to settle")
    await env.cycles(50)

    settled = await read_ewma(env)
    env.check(settled >> D["EWMA_FRAC"] == depth, "EWMA %#x held at depth %d" % (settled, depth))
    reads = []
    for weight in (7, 10, 0, 15, 2):
        changed = env.config.copy()
        changed.ewma_weight = weight
        await env.apply(changed)
        for _ in range(4):
            await env.cycles(20)
            reads.append((weight, await read_ewma(env)))
    holder.holding = False
    await env.drain()
    holder.restore()
    moved = [(weight, value) for weight, value in reads if value != settled]
    env.check(not moved, "EWMA %#x at a held depth moved after weight commits: %s" % (settled, moved[:4]))
    await scenarios.finish_random(env)


SCENARIOS = {
    "kmin_equals_kmax": kmin_equals_kmax,
    "pmax_full": pmax_full,
    "never_marked": never_marked,
    "ewma_converges": ewma_converges,
    "two_in_one_batch": two_in_one_batch,
    "back_to_back_ewma": back_to_back_ewma,
    "weight_change": weight_change,
}


@cocotb.test()
async def marking_instantaneous(dut):
    await scenarios.run(dut, sweep_instantaneous)


@cocotb.test()
async def marking_ewma(dut):
    await scenarios.run(dut, sweep_ewma)


# one run per depth point, so that the points of a sweep run side by side
def _marking_test(mode, depth):
    async def test(dut):
        await scenarios.run(dut, sweep, ewma=mode == "ewma", depths=[depth])

    test.__name__ = test.__qualname__ = "marking_%s_%d" % (mode, depth)
    return cocotb.test()(test)


for _mode in ("instantaneous", "ewma"):
    for _depth in SWEEP_DEPTHS:
        globals()["marking_%s_%d" % (_mode, _depth)] = _marking_test(_mode, _depth)


def _cocotb_test(name, scenario):
    async def test(dut):
        await scenarios.run(dut, scenario)

    test.__name__ = test.__qualname__ = name
    return cocotb.test()(test)


for _name, _scenario in SCENARIOS.items():
    globals()["directed_" + _name] = _cocotb_test("directed_" + _name, _scenario)


@pytest.mark.parametrize("depth", SWEEP_DEPTHS)
@pytest.mark.parametrize("mode, seed", [("instantaneous", 701), ("ewma", 702)])
def test_marking(mode, seed, depth):
    runner.run("default", "test_top_ecn", "marking_%s_%d" % (mode, depth), seed)


@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_directed(name):
    runner.run("default", "test_top_ecn", "directed_" + name, 710 + sorted(SCENARIOS).index(name))
