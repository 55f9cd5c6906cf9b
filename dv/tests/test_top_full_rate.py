import os
import time
from collections import deque

import cocotb

from model import EnqOp, RelOp
from tb import runner, scenarios
from tb.config import Config, slope, slope_term
from tb.env import ENQ_FIELDS, REL_FIELDS
from tb.regmap import D
from tb.scoreboard import ERROR_REASONS, RESPONSE_MIN, VERDICT_LIMIT, VERDICT_MIN
from tb.traffic import Packet

FULL_RATE_CYCLES = 200000
WARMUP = 32
TAIL = 24
BLOCK = 2000

# a packet is stored once its verdict is taken, 5 cycles after acceptance
STORE_DELAY = 6

# batch shapes: all four operations on one group and queue, both enqueues and both releases on one queue, spread
SHAPES = (("one_counter", 0.35), ("same_queue", 0.45), ("spread", 0.20))

# buffer level targets as a share of NUM_CELLS, one per phase
LEVELS = (0.02, 0.1, 0.25, 0.45, 0.7, 1.0, 1.3)
PHASE_CYCLES = (2000, 8000)
HOT_FLOWS = 4
IDLE = (None, None, None, None)
VRD_FIELDS = ("valid", "tag", "admit", "reason")
RSP_FIELDS = ("valid", "tag", "mark", "error")


def full_rate_config(env):
    """Lossy and lossless groups side by side, marking on every queue profile but one, PFC on every port."""
    regs = env.regs
    cells = regs.cells
    config = Config(regs)
    config.shared = cells // 2
    config.hdrm = cells // 8
    config.ewma_weight = 4
    for index, prof in enumerate(config.gprof):
        lossless = index % 2
        prof.update(reserve=16, alpha=(index * 3) % 8, lossless=lossless,
                    hdrm_limit=cells // 64 if lossless else 0, xon=32)
    for index, prof in enumerate(config.qprof):
        prof.update(reserve=16, alpha=(index * 5 + 2) % 8, ecn=int(index != 7), ewma=index % 2,
                    curve=index % D["NUM_CURVES"])
    scale = max(1, cells // 4096)
    for index, curve in enumerate(config.curves):
        base = (16 << index) * scale
        curve["k"] = [base, 4 * base, 8 * base, 16 * base, 32 * base]
        curve["p"] = [0x0400, 0x1800, 0x4000, 0x9000]
        curve["slope"] = [slope(slope_term(2, 0)), slope(slope_term(1, 0)), slope(slope_term(3, 0), slope_term(1, 1)),
                          slope(slope_term(4, 0))]
    for port in range(regs.ports):
        config.gsel[port] = [prio % D["NUM_GPROF"] for prio in range(regs.prios)]
        config.qsel[port] = [(queue + port) % D["NUM_QPROF"] for queue in range(regs.prios)]
        config.pfc[port].update(enable=1, quanta=0x200 + port, refresh=150)
    assert config.obeys_rule()
    return config


class Stored:
    """Admitted cells of one flow (group and queue), oldest packet first, as [cells left, edge stored, ect]."""

    __slots__ = ("group", "queue", "packets", "cells", "slots")

    def __init__(self, group, queue):
        self.group = group
        self.queue = queue
        self.packets = deque()
        self.cells = 0
        self.slots = {}


class Pool:
    """Flows that hold cells, with constant-time add, remove and random pick."""

    def __init__(self):
        self.items = []

    def add(self, stored):
        stored.slots[id(self)] = len(self.items)
        self.items.append(stored)

    def remove(self, stored):
        slot = stored.slots.pop(id(self))
        last = self.items.pop()
        if last is not stored:
            self.items[slot] = last
            last.slots[id(self)] = slot

    def pick(self, rng, edge, tries):
        """A flow whose oldest packet is stored by this edge, or None after some random tries."""
        items = self.items
        for _ in range(tries if items else 0):
            stored = items[rng.randrange(len(items))]
            if stored.packets[0][1] <= edge:
                return stored
        return None


class FullRate:
    """Takes over the clock loop of the environment: the model runs ahead in blocks, and each cycle only
    writes the planned requests and records the outputs, which are compared with the model once per block."""

    def __init__(self, env, cycles, config):
        self.env = env
        self.cycles = cycles
        self.rng = env.rng
        self.model = env.model
        self.ports = env.ports
        self.prios = env.prios
        self.cells = env.cells
        self.pfc_mask = env.pfc_ready_driven

        # raw simulator calls, every request field and output here is at most 32 bits wide
        dut = env.dut
        lanes = [("enq0_", ENQ_FIELDS), ("enq1_", ENQ_FIELDS), ("rel0_", REL_FIELDS), ("rel1_", REL_FIELDS)]
        self.field_writers = [[getattr(dut, prefix + name)._handle.set_signal_val_int for name in names]
                              for prefix, names in lanes]
        self.valid_writers = [getattr(dut, prefix + "valid")._handle.set_signal_val_int for prefix, _ in lanes]
        self.ready_readers = [getattr(dut, prefix + "ready")._handle.get_signal_val_long for prefix, _ in lanes]
        self.valid = [0, 0, 0, 0]
        self.written = [None, None, None, None]
        self.output_readers = []
        for prefix, names in (("vrd0_", VRD_FIELDS), ("vrd1_", VRD_FIELDS), ("rsp0_", RSP_FIELDS),
                              ("rsp1_", RSP_FIELDS)):
            self.output_readers += [getattr(dut, prefix + name)._handle.get_signal_val_long for name in names]
        self.read_pfc_valid = dut.pfc_valid._handle.get_signal_val_long
        self.read_pfc_classes = dut.pfc_class_en._handle.get_signal_val_long if len(dut.pfc_class_en) <= 32 \
            else env.read_pfc_classes
        self.classes_mask = (1 << len(dut.pfc_class_en)) - 1
        self.read_pfc_quanta = env.read_pfc_quanta

        groups = env.regs.groups()
        self.lossless = {group: config.group_profile(*group)["lossless"] for group in groups}
        self.groups = groups
        self.queues = groups
        self.flows = {}
        self.filled = Pool()
        self.filled_by_queue = {}
        self.stored_cells = 0
        self.hot = []
        self.level = 0
        self.phase_end = 0

        # plan: requests per edge, expected outputs per lane, expected PFC per edge
        self.batches = deque()
        self.expected = [deque(), deque(), deque(), deque()]
        self.pfc_expected = {}
        self.rows = []
        self.start = None
        self.window = None
        self.last = None
        self.planned = None
        self.finished = False
        self.broken = False
        self.counts = {"batches": 0, "one_counter": 0, "same_queue": 0, "spread": 0, "one_flow": 0, "fallback": 0,
                       "enqueues": 0, "admits": 0, "drops": 0, "lossless_enqueues": 0, "releases": 0,
                       "marks": 0, "release_errors": 0, "pfc_cycles": 0, "ready_low": 0}
        self.latency = {"vrd": [1 << 30, 0], "rsp": [1 << 30, 0]}
        self.wall = {"plan": 0.0, "compare": 0.0}

    # takeover of the environment's clock loop

    def install(self):
        env = self.env
        env._retire = self.retire
        env._drive = self.drive
        env._sample = self.sample

    def hand_back(self, edge):
        env = self.env
        for name in ("_retire", "_drive", "_sample"):
            delattr(env, name)
        for lane in env.enq + env.rel:
            lane.valid_driven = 0
            lane.written = None
            lane.accept = None
        for lane in env.vrd + env.rsp:
            lane.take = None
            lane.held = None
        self.finished = True
        env._retire(edge)

    def retire(self, edge):
        if self.start is None:
            self.start = edge
            self.window = (edge + 1 + WARMUP, edge + WARMUP + self.cycles)
            self.last = self.window[1] + TAIL
            self.planned = edge - 1
            self.plan(edge)
        if edge > self.last:
            self.compare()
            self.finish_checks()
            self.hand_back(edge)
            return
        if (edge - self.start) % BLOCK == 0:
            self.compare()
        if self.planned < edge + 1:
            self.plan(edge + 1)

    def drive(self):
        batch = self.batches.popleft() if self.batches else IDLE
        valid = self.valid
        written = self.written
        for index in range(4):
            values = batch[index]
            flag = 0
            if values is not None:
                flag = 1
                last = written[index]
                if last is None:
                    for write, value in zip(self.field_writers[index], values):
                        write(0, value)
                else:
                    for write, value, old in zip(self.field_writers[index], values, last):
                        if value != old:
                            write(0, value)
                written[index] = values
            if flag != valid[index]:
                self.valid_writers[index](0, flag)
                valid[index] = flag

    def sample(self):
        # installed between the drive and the sample of an idle cycle, which has nothing to record
        if self.start is None:
            return
        edge = self.env.edge
        readies = [read() for read in self.ready_readers]
        if not all(readies):
            self.counts["ready_low"] += 1
            if self.counts["ready_low"] <= 20:
                self.env.sb.error("cycle %d: request readies %s fell although every output is ready" % (edge, readies))
            if any(valid and not ready for valid, ready in zip(self.valid, readies)):
                # the plan assumed this request is taken, so nothing after it can be compared
                self.env.sb.error("cycle %d: a planned request was not accepted, the run stops here" % edge)
                self.broken = True
        row = [read() for read in self.output_readers]
        row.append(edge)
        row.append(self.read_pfc_valid())
        classes = self.read_pfc_classes()
        row.append(classes)
        row.append(self.read_pfc_quanta() if classes or self.pfc_expected[edge][1] else None)
        self.rows.append(row)

    # traffic

    def new_phase(self, edge):
        rng = self.rng
        self.level = int(rng.choice(LEVELS) * self.cells)
        self.phase_end = edge + rng.randrange(*PHASE_CYCLES)
        lossless = [group for group in self.groups if self.lossless[group]]
        lossy = [group for group in self.groups if not self.lossless[group]]
        # one lossless and one lossy flow at least, and some flows share their queue
        hot_groups = [rng.choice(lossless), rng.choice(lossy)] + [rng.choice(self.groups) for _ in range(HOT_FLOWS - 2)]
        hot_queues = [rng.choice(self.queues) for _ in range(HOT_FLOWS - 1)]
        hot_queues.append(hot_queues[0])
        self.hot = list(zip(hot_groups, hot_queues))

    def length(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.4:
            return rng.randrange(1, 5)
        if draw < 0.8:
            return rng.randrange(1, 64)
        return rng.randrange(48, 64)

    def enqueue(self, group, queue):
        tag = self.env.next_tag()
        return EnqOp(group[0], group[1], queue[0], queue[1], self.length(), tag), int(self.rng.random() < 0.7)

    def store(self, op, ect, edge):
        group, queue = (op.in_port, op.prio), (op.out_port, op.queue)
        stored = self.flows.get((group, queue))
        if stored is None:
            stored = self.flows[(group, queue)] = Stored(group, queue)
        if not stored.packets:
            self.filled.add(stored)
            self.filled_by_queue.setdefault(queue, Pool()).add(stored)
        stored.packets.append([op.length, edge + STORE_DELAY, ect])
        stored.cells += op.length
        self.stored_cells += op.length

    @staticmethod
    def releasable(stored, edge):
        return stored is not None and stored.packets and stored.packets[0][1] <= edge

    def take(self, stored, edge):
        """One release from the oldest stored cells of a flow: a few cells below the level, up to 63 above it."""
        rng = self.rng
        want = rng.randrange(1, 4) if self.stored_cells < self.level else rng.randrange(32, 64)
        packets = stored.packets
        ect = packets[0][2]
        length = 0
        while packets and packets[0][1] <= edge and length < want:
            packet = packets[0]
            part = min(packet[0], want - length)
            packet[0] -= part
            length += part
            if packet[0] == 0:
                packets.popleft()
        if not packets:
            self.filled.remove(stored)
            self.filled_by_queue[stored.queue].remove(stored)
        stored.cells -= length
        self.stored_cells -= length
        tag = self.env.next_tag()
        return RelOp(stored.group[0], stored.group[1], stored.queue[0], stored.queue[1], length, ect, tag)

    def any_flow(self, edge, queue=None):
        """A flow with cells to release, of the given queue when it has one."""
        rng = self.rng
        if queue is not None and queue in self.filled_by_queue:
            stored = self.filled_by_queue[queue].pick(rng, edge, 4)
            if stored is not None:
                return stored
        if rng.random() < 0.7:
            stored = self.flows.get(rng.choice(self.hot))
            if self.releasable(stored, edge):
                return stored
        stored = self.filled.pick(rng, edge, 8)
        if stored is not None:
            return stored
        candidates = [stored for stored in self.filled.items if stored.packets[0][1] <= edge]
        return rng.choice(candidates) if candidates else None

    def releases(self, edge, shape, flow):
        rng = self.rng
        ops = []
        if shape == "one_counter":
            stored = self.flows.get(flow)
            first = stored if stored is not None and self.releasable(stored, edge) else self.any_flow(edge, flow[1])
        elif shape == "same_queue":
            first = self.any_flow(edge, rng.choice(self.hot)[1])
        else:
            first = self.any_flow(edge)
        for lane in (0, 1):
            stored = first
            if lane == 1 and (shape == "spread" or stored is None or not self.releasable(stored, edge)):
                stored = self.any_flow(edge, None if shape == "spread" else first.queue if first else None)
            if stored is None:
                # nothing admitted is old enough, so a release of the spare group answers COUNT
                self.counts["fallback"] += 1
                spare = (self.ports - 1, self.prios - 1)
                ops.append(RelOp(spare[0], spare[1], 0, 0, 1, 0, self.env.next_tag()))
                continue
            ops.append(self.take(stored, edge))
        return ops

    def batch(self, edge):
        """Two enqueues and, after the warm-up, two releases for one edge."""
        rng = self.rng
        if edge >= self.phase_end:
            self.new_phase(edge)
        draw = rng.random()
        for shape, share in SHAPES:
            if draw < share:
                break
            draw -= share
        flow = rng.choice(self.hot)
        if shape == "one_counter":
            enq = [self.enqueue(*flow), self.enqueue(*flow)]
        elif shape == "same_queue":
            queue = flow[1]
            enq = [self.enqueue(rng.choice(self.hot)[0], queue), self.enqueue(rng.choice(self.groups), queue)]
        else:
            enq = [self.enqueue(rng.choice(self.groups), rng.choice(self.queues)) for _ in (0, 1)]
        rel = self.releases(edge, shape, flow) if edge >= self.window[0] else [None, None]
        self.counts[shape] += 1
        return enq, rel

    # model, ahead of the simulation

    def plan(self, first):
        started = time.perf_counter()
        model = self.model
        sb = self.env.sb
        counts = self.counts
        expected = self.expected
        outcomes = sb.outcomes
        last = min(first + BLOCK - 1, self.last)
        for edge in range(first, last + 1):
            if self.window[0] - WARMUP <= edge <= self.window[1]:
                enq, rel = self.batch(edge)
                counts["batches"] += 1
            else:
                enq, rel = [None, None], [None, None]
            enq_ops = (enq[0][0] if enq[0] else None, enq[1][0] if enq[1] else None)
            verdicts, responses = model.step(edge, enq=enq_ops, rel=tuple(rel), pfc_ready=self.pfc_mask)
            ops = enq_ops + tuple(rel)
            if None not in ops and len({(op.in_port, op.prio, op.out_port, op.queue) for op in ops}) == 1:
                counts["one_flow"] += 1
            values = [None, None, None, None]
            for lane in (0, 1):
                if enq[lane] is not None:
                    op, ect = enq[lane]
                    verdict = verdicts[lane]
                    values[lane] = (op.in_port, op.prio, op.out_port, op.queue, op.length, op.tag)
                    expected[lane].append((verdict.tag, verdict.admit, verdict.reason, edge))
                    key = ("vrd", verdict.reason)
                    outcomes[key] = outcomes.get(key, 0) + 1
                    counts["enqueues"] += 1
                    counts["lossless_enqueues"] += self.lossless.get((op.in_port, op.prio), 0)
                    if verdict.admit:
                        counts["admits"] += 1
                        self.store(op, ect, edge)
                    else:
                        counts["drops"] += 1
                    if verdict.reason in ERROR_REASONS:
                        sb.last_error_edge = edge
                op = rel[lane]
                if op is not None:
                    response = responses[lane]
                    values[2 + lane] = (op.in_port, op.prio, op.out_port, op.queue, op.length, op.ect, op.tag)
                    expected[2 + lane].append((response.tag, response.mark, response.error, edge))
                    key = ("rsp", response.error, response.mark)
                    outcomes[key] = outcomes.get(key, 0) + 1
                    counts["releases"] += 1
                    counts["marks"] += response.mark
                    if response.error:
                        counts["release_errors"] += 1
                        sb.last_error_edge = edge
            # the environment drove the first edge, idle
            if edge > self.start:
                self.batches.append(values)
            valid_mask, class_mask, quanta = 0, 0, 0
            for port in range(self.ports):
                valid, classes, port_quanta = model.pfc_presented(port)
                if valid:
                    valid_mask |= 1 << port
                    class_mask |= classes << (8 * port)
                    for prio, value in enumerate(port_quanta):
                        quanta |= value << (128 * port + 16 * prio)
            self.pfc_expected[edge] = (valid_mask, class_mask, quanta)
        self.planned = last
        self.wall["plan"] += time.perf_counter() - started

    # checks, once per block

    def compare(self):
        started = time.perf_counter()
        sb = self.env.sb
        latency = self.latency
        names = ("vrd", "vrd", "rsp", "rsp")
        minimum = (VERDICT_MIN, VERDICT_MIN, RESPONSE_MIN, RESPONSE_MIN)
        for row in self.rows:
            edge = row[16]
            take = edge + 1
            for lane in range(4):
                base = 4 * lane
                if not row[base]:
                    continue
                queue = self.expected[lane]
                seen = (row[base + 1], row[base + 2], row[base + 3])
                name = "%s%d" % (names[lane], lane % 2)
                if not queue:
                    sb.error("%s: unexpected output %s at edge %d" % (name, seen, take))
                    continue
                want = queue.popleft()
                sb.checked[names[lane]] += 1
                if seen != want[:3]:
                    sb.error("%s at edge %d: expected %s, seen %s, for the request accepted at edge %d"
                             % (name, take, want[:3], seen, want[3]))
                cycles = take - want[3]
                bounds = latency[names[lane]]
                bounds[0] = min(bounds[0], cycles)
                bounds[1] = max(bounds[1], cycles)
                if cycles < minimum[lane]:
                    sb.error("%s tag %#x taken %d cycles after acceptance, earliest is %d"
                             % (name, want[0], cycles, minimum[lane]))
            want_valid, want_classes, want_quanta = self.pfc_expected.pop(edge)
            quanta = row[19] if row[19] is not None else want_quanta
            classes = row[18] & self.classes_mask
            if (row[17], classes, quanta) != (want_valid, want_classes, want_quanta):
                sb.error("PFC in cycle %d: expected valid %#x classes %#x quanta %#x, seen valid %#x classes %#x "
                         "quanta %#x" % (edge, want_valid, want_classes, want_quanta, row[17], classes, quanta))
            self.counts["pfc_cycles"] += 1 if want_valid else 0
            sb.checked["pfc"] += 1
        self.rows = []
        self.wall["compare"] += time.perf_counter() - started

    def finish_checks(self):
        sb = self.env.sb
        for lane, queue in enumerate(self.expected):
            if queue:
                sb.error("%s%d: %d outputs never came, the first for the request accepted at edge %d"
                         % ("vrd" if lane < 2 else "rsp", lane % 2, len(queue), queue[0][3]))

    def packets(self):
        """Cells still stored, one Packet per partly released packet, for the environment's buffer."""
        for stored in self.filled.items:
            for cells, _, ect in stored.packets:
                yield Packet(stored.group[0], stored.group[1], stored.queue[0], stored.queue[1], cells, ect, 0)


async def full_rate(env, cycles=FULL_RATE_CYCLES):
    """Both enqueue and both release lanes valid and every output ready in every cycle of the window."""
    config = full_rate_config(env)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    await env.drain()

    started = time.perf_counter()
    cpu = time.process_time()
    fast = FullRate(env, cycles, config)
    fast.install()
    await env.until(lambda: fast.finished or fast.broken, cycles + WARMUP + TAIL + 100, "the full-rate window")
    wall = time.perf_counter() - started
    cpu = time.process_time() - cpu
    if fast.broken:
        env.finish()

    counts = fast.counts
    accepted = counts["enqueues"] + counts["releases"]
    window = fast.window[1] - fast.window[0] + 1
    env.log.info("full rate: %d cycles in %.1f s wall and %.1f s of CPU time (%.0f cycles/s), model and traffic "
                 "%.1f s, compare %.1f s", fast.last - fast.start, wall, cpu, (fast.last - fast.start) / wall,
                 fast.wall["plan"], fast.wall["compare"])
    env.log.info("full rate: %s", counts)
    env.log.info("latency: verdict %d..%d, response %d..%d cycles", *(fast.latency["vrd"] + fast.latency["rsp"]))
    print("full rate: %d cycles of 2 + 2 requests in %.1f s wall, %.1f s CPU; %s" % (window, wall, cpu, counts))
    env.check(counts["releases"] == 2 * window, "%d releases in a window of %d cycles" % (counts["releases"], window))
    env.check(counts["enqueues"] == 2 * (window + WARMUP),
              "%d enqueues in %d cycles" % (counts["enqueues"], window + WARMUP))
    env.check(accepted == 4 * window + 2 * WARMUP, "%d requests accepted" % accepted)
    env.check(counts["fallback"] == 0, "%d releases found no admitted cells" % counts["fallback"])
    env.check(counts["release_errors"] == 0, "%d releases of admitted cells answered with an error"
              % counts["release_errors"])
    for name in ("one_counter", "same_queue", "drops", "admits", "marks", "lossless_enqueues", "pfc_cycles"):
        env.check(counts[name] > 0, "the window had no %s" % name.replace("_", " "))
    env.check(counts["one_counter"] + counts["same_queue"] > window // 2,
              "same-queue pairs in only %d of %d batches" % (counts["one_counter"] + counts["same_queue"], window))
    env.check(counts["one_flow"] > 0, "no batch had all four requests on one group and queue")
    env.check(window >= FULL_RATE_CYCLES, "a window of %d cycles, the target needs %d" % (window, FULL_RATE_CYCLES))

    verdict_range, response_range = fast.latency["vrd"], fast.latency["rsp"]
    env.check(verdict_range[1] <= VERDICT_LIMIT,
              "request to verdict took up to %d cycles, limit %d" % (verdict_range[1], VERDICT_LIMIT))
    env.check(verdict_range == [VERDICT_MIN, VERDICT_MIN] and response_range == [RESPONSE_MIN, RESPONSE_MIN],
              "verdicts came %d to %d and responses %d to %d cycles after their requests with every output "
              "ready, the specification gives %d and %d"
              % tuple(verdict_range + response_range + [VERDICT_MIN, RESPONSE_MIN]))

    for packet in fast.packets():
        env.buffer.store(packet)
    await scenarios.finish_random(env)


@cocotb.test()
async def full_rate_collisions(dut):
    await scenarios.run(dut, full_rate, cycles=int(os.environ.get("BV_FULL_RATE_CYCLES", FULL_RATE_CYCLES)))


def test_full_rate():
    runner.run("default", "test_top_full_rate", "full_rate_collisions", 901)
