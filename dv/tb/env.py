import logging
import os
from functools import partial
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

from model import BvModel, EnqOp, RelOp

from .config import Config
from .regmap import D, RegMap
from .scoreboard import Scoreboard
from .traffic import Buffer, Packet, Traffic

CLOCK_PS = 3000
APB_LIMIT = 8
ENQ_FIELDS = ("in_port", "prio", "out_port", "queue", "len", "tag")
REL_FIELDS = ("in_port", "prio", "out_port", "queue", "len", "ect", "tag")


def reader(handle):
    """Fast read of a signal narrower than 32 bits, through the raw simulator object."""
    if len(handle) < 32:
        return handle._handle.get_signal_val_long
    return lambda: int(handle.value)


def writer(handle):
    """Immediate write, the same call cocotb makes when it trusts the simulator's inertial writes."""
    if len(handle) < 32:
        return partial(handle._handle.set_signal_val_int, 0)

    def write(value):
        handle.value = value

    return write


class Ticket:
    """One request offered on a lane, followed to its verdict or response."""

    __slots__ = ("kind", "lane", "op", "packet", "group", "directed", "accept_edge", "expected",
                 "seen", "out_edge", "done", "lost", "stale")

    def __init__(self, kind, op, packet, directed):
        self.kind = kind
        self.lane = None
        self.op = op
        self.packet = packet
        self.group = None
        self.directed = directed
        self.accept_edge = None
        self.expected = None
        self.seen = None
        self.out_edge = None
        self.done = False
        self.lost = False
        self.stale = False

    @property
    def admitted(self):
        return self.expected is not None and self.kind == "enq" and self.expected.admit == 1


class Transaction:
    __slots__ = ("write", "address", "data", "strb", "pslverr", "model", "start_edge", "edge", "done", "window")

    def __init__(self, write, address, data=0, strb=0xF):
        self.write = write
        self.address = address
        self.data = data
        self.strb = strb
        self.pslverr = None
        self.model = None
        self.start_edge = None
        self.edge = None
        self.done = False
        self.window = None


class RequestLane:
    def __init__(self, env, kind, lane):
        self.env = env
        self.kind = kind
        self.lane = lane
        prefix = "%s%d_" % (kind, lane)
        dut = env.dut
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.write_valid = writer(self.valid)
        self.read_ready = reader(self.ready)
        names = ENQ_FIELDS if kind == "enq" else REL_FIELDS
        self.fields = [writer(getattr(dut, prefix + name)) for name in names]
        self.directed = deque()
        self.pending = None
        self.rate = 0.0
        self.source = None
        self.valid_driven = 0
        self.written = None
        self.values = None
        self.ready_now = 0
        self.accept = None

    def idle(self):
        return self.pending is None and not self.directed

    def choose(self, rng):
        ticket = self.pending
        if ticket is not None and not ticket.directed and self.rate <= 0.0:
            self.env.withdraw(ticket)
            self.pending = None
        if self.pending is None:
            if self.directed:
                self.pending = self.directed.popleft()
            elif self.source is not None and self.rate > 0.0 and rng.random() < self.rate:
                self.pending = self.source(self.lane)
                if self.pending is not None:
                    self.pending.lane = self.lane
                    return 1
        return None

    def drive(self, rng, fresh):
        ticket = self.pending
        if ticket is None:
            valid = 0
        elif ticket.directed:
            valid = 1
            if ticket.group is not None:
                for other in ticket.group:
                    if self.env.lane_of(other).pending is not other:
                        valid = 0
        elif fresh:
            valid = 1
        else:
            valid = 1 if rng.random() < self.rate else 0
        if ticket is not None and ticket is not self.written:
            op = ticket.op
            values = (op.in_port, op.prio, op.out_port, op.queue, op.length, op.tag) if self.kind == "enq" else \
                (op.in_port, op.prio, op.out_port, op.queue, op.length, op.ect, op.tag)
            # only the fields that changed, the others still hold their value
            last = self.values if self.written is not None else None
            if last is None:
                for write, value in zip(self.fields, values):
                    write(value)
            else:
                for write, value, old in zip(self.fields, values, last):
                    if value != old:
                        write(value)
            self.values = values
            self.written = ticket
        if valid != self.valid_driven:
            self.write_valid(valid)
            self.valid_driven = valid

    def sample(self):
        self.ready_now = self.read_ready()
        self.accept = self.pending if (self.valid_driven and self.ready_now) else None


class OutputLane:
    def __init__(self, env, kind, lane):
        prefix = "%s%d_" % (kind, lane)
        dut = env.dut
        self.env = env
        self.kind = kind
        self.lane = lane
        self.name = "%s%d" % (kind, lane)
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.read_valid = reader(self.valid)
        self.write_ready = writer(self.ready)
        names = ("tag", "admit", "reason") if kind == "vrd" else ("tag", "mark", "error")
        self.fields = [reader(getattr(dut, prefix + name)) for name in names]
        self.probability = 1.0
        self.ready_driven = None
        self.valid_now = 0
        self.held = None
        self.take = None

    def drive(self, rng):
        ready = 1 if self.probability >= 1.0 else int(rng.random() < self.probability)
        if ready != self.ready_driven:
            self.write_ready(ready)
            self.ready_driven = ready

    def sample(self, edge):
        valid = self.read_valid()
        payload = None
        if valid:
            tag, first, second = self.fields
            payload = (tag(), first(), second())
        if self.held is not None and payload != self.held:
            self.env.sb.error("%s dropped or changed an untaken output in cycle %d: held %s, now %s"
                              % (self.name, edge, self.held, payload))
        self.valid_now = valid
        self.take = payload if (valid and self.ready_driven) else None
        self.held = payload if (valid and not self.ready_driven) else None


class ApbDriver:
    IDLE, SETUP, ACCESS = range(3)

    def __init__(self, env):
        dut = env.dut
        self.env = env
        self.psel = dut.psel
        self.penable = dut.penable
        self.pwrite = dut.pwrite
        self.paddr = dut.paddr
        self.pwdata = dut.pwdata
        self.pstrb = dut.pstrb
        self.pprot = dut.pprot
        self.pready = dut.pready
        self.prdata = dut.prdata
        self.pslverr = dut.pslverr
        self.queue = deque()
        self.state = self.IDLE
        self.current = None
        self.completed = None
        self.gap = 0.0
        self.busy = True

    def idle(self):
        return self.state == self.IDLE and not self.queue

    def drive(self, rng, edge):
        if self.state == self.IDLE:
            if self.queue and not (self.gap and rng.random() < self.gap):
                txn = self.current = self.queue.popleft()
                txn.start_edge = edge + 1
                self.psel.value = 1
                self.penable.value = 0
                self.pwrite.value = int(txn.write)
                self.paddr.value = txn.address
                self.pwdata.value = txn.data if txn.write else rng.getrandbits(32)
                self.pstrb.value = txn.strb if txn.write else 0
                self.pprot.value = rng.randrange(8)
                self.state = self.SETUP
                self.busy = True
            elif self.busy:
                self.psel.value = 0
                self.penable.value = 0
                self.busy = False
            return
        self.busy = True
        if self.state == self.SETUP:
            self.penable.value = 1
            self.state = self.ACCESS

    def sample(self):
        self.completed = None
        if self.state == self.ACCESS and int(self.pready.value):
            txn = self.current
            txn.pslverr = int(self.pslverr.value)
            if not txn.write:
                txn.data = int(self.prdata.value)
            self.completed = txn

    def retire(self, edge):
        txn = self.completed
        if txn is None:
            return None
        txn.edge = edge
        self.current = None
        self.completed = None
        self.state = self.IDLE
        return txn


class Waiting:
    """Coroutines that wait on a condition of one per-cycle loop, each with a deadline in cycles.

    The class that takes it keeps waiters and stopped, counts cycles in now(), calls _wake() once a
    cycle and stops the run in finish().
    """

    async def until(self, predicate, timeout=20000, what="condition"):
        if predicate():
            return
        event = Event()
        self.waiters.append((predicate, event, self.now() + timeout, what))
        await event.wait()
        if self.stopped:
            self.finish()
        if not predicate():
            raise AssertionError("timed out after %d cycles waiting for %s" % (timeout, what))

    def _wake(self):
        if not self.waiters:
            return
        keep = []
        for entry in self.waiters:
            predicate, event, deadline, _ = entry
            if self.stopped or predicate() or self.now() >= deadline:
                event.set()
            else:
                keep.append(entry)
        self.waiters = keep


class Env(Waiting):
    """Drivers, monitors, buffer, scheduler and scoreboard around one bv_top, run from one clock coroutine."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.log = logging.getLogger("bv.env")
        logging.getLogger("bv").setLevel(logging.INFO)
        self.build = os.environ.get("BV_BUILD", "default")
        self.ports = int(os.environ.get("BV_NUM_PORTS", "4"))
        self.prios = int(os.environ.get("BV_NUM_PRIOS", "8"))
        self.cells = int(os.environ.get("BV_NUM_CELLS", "16384"))
        if seed is None:
            seed = int(os.environ.get("BV_SEED", "1"))
        self.seed = seed
        self.rng = random.Random(seed)
        self.regs = RegMap(self.ports, self.prios, self.cells)
        self.live_names = {address: (name, index) for address, name, index in self.regs.live_counters()}
        self.model = BvModel(self.ports, self.prios, self.cells)
        self.sb = Scoreboard(self)
        self.buffer = Buffer(random.Random(seed + 1))
        self.traffic = Traffic(random.Random(seed + 2), self.ports, self.prios)
        self.written = Config(self.regs).registers()
        self.config = Config(self.regs)

        self.enq = [RequestLane(self, "enq", lane) for lane in (0, 1)]
        self.rel = [RequestLane(self, "rel", lane) for lane in (0, 1)]
        self.vrd = [OutputLane(self, "vrd", lane) for lane in (0, 1)]
        self.rsp = [OutputLane(self, "rsp", lane) for lane in (0, 1)]
        self.apb = ApbDriver(self)
        self.read_pfc_valid = reader(dut.pfc_valid)
        self.read_pfc_classes = reader(dut.pfc_class_en)
        self.read_pfc_quanta = reader(dut.pfc_quanta)
        self.read_irq = reader(dut.irq)
        self.read_pready = reader(dut.pready)
        self.write_pfc_ready = writer(dut.pfc_ready)
        for lane in self.enq:
            lane.source = self._random_enqueue
        for lane in self.rel:
            lane.source = self._random_release
        self.count_errors = 0.0
        self.malformed_releases = 0.0

        self.pfc_probability = 1.0
        self.pfc_ready_driven = None
        self.pfc_ready_edge = 0
        self.tag = 0

        self.edge = 0
        self.rst_driven = 0
        self.rst_request = None
        self.rst_at_edge = 0
        self.in_reset = True
        self.release_edge = None
        self.ready_edge = None
        self.first_accept_edge = None
        self.check_ready_high = False
        self.irq_check = True
        self.irq_exact = False
        self.irq_checked = 0
        self.irq_high = 0
        self.irq_rises = 0
        self.irq_falls = 0
        self.irq_last = 0
        self.waiters = []
        self.in_flight = {}
        self.since_reset = None
        self.failures_before_stop = int(os.environ.get("BV_MAX_ERRORS", "200"))
        self.stopped = False
        self.loop = None

    # lanes and tags

    def lane_of(self, ticket):
        return (self.enq if ticket.kind == "enq" else self.rel)[ticket.lane]

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def _random_enqueue(self, lane):
        in_port, prio, out_port, queue, length, ect = self.traffic.fields()
        op = EnqOp(in_port, prio, out_port, queue, length, self.next_tag())
        return Ticket("enq", op, Packet(in_port, prio, out_port, queue, length, ect, op.tag), False)

    def _random_release(self, lane):
        rng = self.rng
        if self.malformed_releases and rng.random() < self.malformed_releases:
            packet = self.traffic.malformed_release()
            return self._release_ticket(packet, False)
        if self.count_errors and rng.random() < self.count_errors:
            packet = self._count_error_packet()
            if packet is not None:
                return self._release_ticket(packet, False)
        packet = self.buffer.pick()
        if packet is None:
            return None
        return self._release_ticket(packet, False)

    def _count_error_packet(self):
        """A release of the group kept out of random traffic, which holds nothing, so it must answer COUNT."""
        group = self.traffic.spare
        if group is None:
            return None
        rng = self.rng
        return Packet(group[0], group[1], rng.randrange(self.ports), rng.randrange(self.prios),
                      rng.randrange(1, 64), rng.randrange(2), -1)

    def withdraw(self, ticket):
        """A random request dropped before acceptance goes back where it came from."""
        if ticket.kind != "rel" or ticket.packet.tag < 0:
            return
        if ticket.stale:
            self.buffer.stale.append(ticket.packet)
        else:
            self.buffer.unpick(ticket.packet)

    def _release_ticket(self, packet, directed):
        op = RelOp(packet.in_port, packet.prio, packet.out_port, packet.queue, packet.length, packet.ect,
                   self.next_tag())
        return Ticket("rel", op, packet, directed)

    # traffic control

    def set_traffic(self, enq=None, rel=None):
        for lane in self.enq:
            if enq is not None:
                lane.rate = enq
        for lane in self.rel:
            if rel is not None:
                lane.rate = rel

    def set_ready(self, vrd=None, rsp=None, pfc=None):
        for lane in self.vrd:
            if vrd is not None:
                lane.probability = vrd
        for lane in self.rsp:
            if rsp is not None:
                lane.probability = rsp
        if pfc is not None:
            self.pfc_probability = pfc

    def enqueue(self, in_port, prio, out_port, queue, length, lane=0, ect=0):
        op = EnqOp(in_port, prio, out_port, queue, length, self.next_tag())
        ticket = Ticket("enq", op, Packet(in_port, prio, out_port, queue, length, ect, op.tag), True)
        ticket.lane = lane
        self.enq[lane].directed.append(ticket)
        return ticket

    def release(self, packet, lane=0, from_buffer=True):
        if isinstance(packet, Ticket):
            packet = packet.packet
        if from_buffer:
            self.buffer.take(packet)
        ticket = self._release_ticket(packet, True)
        ticket.lane = lane
        self.rel[lane].directed.append(ticket)
        return ticket

    def release_fields(self, in_port, prio, out_port, queue, length, ect=0, lane=0):
        return self.release(Packet(in_port, prio, out_port, queue, length, ect, -1), lane, from_buffer=False)

    def batch(self, enq=(), rel=()):
        """Offer up to two enqueues and two releases so that they are accepted at one edge."""
        tickets = []
        for lane, fields in enumerate(enq):
            if fields is not None:
                tickets.append(self.enqueue(*fields, lane=lane) if isinstance(fields, tuple)
                               else self.enqueue(**fields, lane=lane))
        for lane, packet in enumerate(rel):
            if packet is not None:
                tickets.append(self.release(packet, lane=lane))
        for ticket in tickets:
            if not self.lane_of(ticket).idle() and self.lane_of(ticket).directed[0] is not ticket:
                raise RuntimeError("a batch needs idle lanes")
            ticket.group = tickets
        return tickets

    # waiting

    def now(self):
        return self.edge

    async def cycles(self, count):
        target = self.edge + count
        await self.until(lambda: self.edge >= target, timeout=count + 1)

    async def done(self, tickets, timeout=2000):
        if isinstance(tickets, Ticket):
            tickets = [tickets]
        await self.until(lambda: all(ticket.done for ticket in tickets), timeout, "outputs of %d requests" % len(tickets))
        return tickets

    async def send(self, *args, **kwargs):
        ticket = self.enqueue(*args, **kwargs)
        await self.done(ticket)
        return ticket

    def lanes_idle(self):
        return all(lane.idle() for lane in self.enq + self.rel)

    async def drain(self, timeout=20000):
        await self.until(lambda: self.lanes_idle() and self.sb.pending() == 0 and self.apb.idle(),
                         timeout, "the engine to drain")
        await self.cycles(8)

    # apb

    def submit(self, write, address, data=0, strb=0xF):
        txn = Transaction(write, address, data, strb)
        self.apb.queue.append(txn)
        return txn

    async def write(self, address, data, strb=0xF):
        txn = self.submit(True, address, data, strb)
        await self.until(lambda: txn.done, 200, "APB write %#06x" % address)
        return txn

    async def read(self, address):
        txn = self.submit(False, address)
        await self.until(lambda: txn.done, 200, "APB read %#06x" % address)
        return txn

    async def apply(self, config, commit=True):
        """Write the registers that differ from what was last written, then commit."""
        values = config.registers()
        txns = []
        for address, value in values.items():
            if self.written.get(address) != value:
                txns.append(self.submit(True, address, value))
                self.written[address] = value
        self.config = config.copy()
        last = None
        if commit:
            last = self.submit(True, D["REG_COMMIT"], 1 << D["COMMIT_BIT"])
            txns.append(last)
        if txns:
            # the APB driver completes accesses in order, so the last one finishes the set
            await self.until(lambda: txns[-1].done, 200 + 10 * len(txns), "configuration writes")
        for txn in txns:
            if txn.pslverr:
                raise AssertionError("configuration write %#06x answered pslverr" % txn.address)
        return last

    async def sweep(self):
        """Read every live counter and return the values seen, each checked against the model."""
        txns = [(self.submit(False, address), name, index) for address, name, index in self.regs.live_counters()]
        await self.until(lambda: txns[-1][0].done, 20 * len(txns), "counter sweep")
        return {(name, index): txn.data for txn, name, index in txns}

    def conservation(self, values, label=""):
        """Cells counted in the ingress view, the egress view and the buffer must agree."""
        groups = self.regs.groups()
        ingress = sum(values[(name, g)] for g in groups for name in ("g_res", "g_sh", "g_hr"))
        egress = sum(values[(name, q)] for q in groups for name in ("q_res", "q_sh"))
        checks = [
            ("ingress view", ingress, "egress view", egress),
            ("ingress view", ingress, "ingress port totals", sum(values[("in_total", p)] for p in range(self.ports))),
            ("egress view", egress, "egress port totals", sum(values[("out_total", p)] for p in range(self.ports))),
            ("ingress view", ingress, "cells held in the buffer", self.buffer.cells),
            ("SHARED_USE_IN", values[("sh_use_in", None)], "sum of GS", sum(values[("g_sh", g)] for g in groups)),
            ("HDRM_POOL_USE", values[("hdrm_use", None)], "sum of GH", sum(values[("g_hr", g)] for g in groups)),
            ("SHARED_USE_OUT", values[("sh_use_out", None)], "sum of QS", sum(values[("q_sh", q)] for q in groups)),
        ]
        for port in range(self.ports):
            checks.append(("IN_PORT_TOTAL%d" % port, values[("in_total", port)], "its groups",
                           sum(values[(name, (port, i))] for i in range(self.prios) for name in ("g_res", "g_sh", "g_hr"))))
            checks.append(("OUT_PORT_TOTAL%d" % port, values[("out_total", port)], "its queues",
                           sum(values[(name, (port, i))] for i in range(self.prios) for name in ("q_res", "q_sh"))))
        for left, left_value, right, right_value in checks:
            if left_value != right_value:
                self.sb.error("conservation %s: %s = %d but %s = %d" % (label, left, left_value, right, right_value))
        for key, value in values.items():
            if value > self.cells and key[0] not in ("q_ewma",):
                self.sb.error("conservation %s: %s%s = %d exceeds NUM_CELLS" % (label, key[0], key[1], value))

    async def statistics(self):
        """Read every statistic and error counter once more and compare the read totals with the model."""
        txns = [self.submit(False, address) for address, _, _ in self.regs.statistics()]
        await self.until(lambda: txns[-1].done, 20 * len(txns), "statistics sweep")
        for address, name, index in self.regs.statistics():
            seen = self.sb.rc_sum.get(address, 0)
            expected = self.sb.statistic_total(address)
            if seen != expected:
                self.sb.error("%s%s: reads add up to %d, the model counted %d events"
                              % (name, "" if index is None else str(index), seen, expected))

    # reset

    async def reset(self, cycles=4, during=None):
        """Assert rst_core_n for some cycles, release it, and return without waiting for ready."""
        self.rst_request = 0
        await self.until(lambda: self.rst_driven == 0, 10, "reset assertion")
        if during is not None:
            during()
        await self.cycles(cycles)
        self.rst_request = 1
        await self.until(lambda: self.rst_driven == 1, 10, "reset release")

    async def wait_ready(self):
        limit = self.regs.num_stat + 8
        await self.until(lambda: self.ready_edge is not None, limit + 20, "ready after reset")

    # start and finish

    async def start(self):
        dut = self.dut
        dut.rst_core_n.value = 1
        for lane in self.enq + self.rel:
            lane.valid.value = 0
        for lane in self.vrd + self.rsp:
            lane.ready.value = 0
        dut.pfc_ready.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0
        Clock(dut.clk_core, CLOCK_PS, unit="ps").start(start_high=False)

        # a falling reset edge before the first clock edge, as at power-on, so the asynchronous resets act at once
        await Timer(CLOCK_PS // 6, unit="ps")
        dut.rst_core_n.value = 0
        self.loop = cocotb.start_soon(self._run())
        await self.cycles(4)
        self.rst_request = 1
        await self.until(lambda: self.rst_driven == 1, 10, "reset release")
        await self.wait_ready()

    def finish(self):
        sb = self.sb
        for name in ("vrd", "rsp"):
            values = sb.latency[name]
            if values:
                self.log.info("%s latency over %d outputs: min %d, max %d, mean %.2f", name, len(values),
                              min(values), max(values), sum(values) / len(values))
        self.log.info("checked %s; outcomes %s", sb.checked, sorted(sb.outcomes.items()))
        if sb.errors:
            Path("scoreboard_errors.txt").write_text("\n".join(sb.errors) + "\n")
            shown = "\n  ".join(sb.errors[:12])
            raise AssertionError("%d check(s) failed, first ones:\n  %s" % (len(sb.errors), shown))

    def check(self, condition, text):
        if not condition:
            self.sb.error(text)

    # interrupt pin

    def check_irq_every_cycle(self):
        """Compare irq with the model in every cycle from now on, reset included, and count from zero.

        The model sets a status bit in cycle n + 4 for an error of batch n, which the engine must match
        exactly, so this check replaces the one that waits for quiet cycles.
        """
        self.irq_exact = True
        self.irq_checked = 0
        self.irq_high = 0
        self.irq_rises = 0
        self.irq_falls = 0
        self.irq_last = 0

    def _check_irq(self, edge):
        irq = self.read_irq()
        held = self.rst_driven == 0
        model = self.model
        want = 0 if held else model.irq()
        self.irq_checked += 1
        self.irq_high += irq
        self.irq_rises += irq and not self.irq_last
        self.irq_falls += self.irq_last and not irq
        self.irq_last = irq
        if irq != want:
            self.sb.error("irq in cycle %d: expected %d, seen %d, %s" % (
                edge, want, irq, "rst_core_n low" if held else "model IRQ_STATUS %#x and IRQ_ENABLE %#x"
                % (model.irq_status(), model.irq_enable())))

    # clock loop

    async def _run(self):
        falling = FallingEdge(self.dut.clk_core)
        read_only = ReadOnly()
        # the clock's first write can itself be a falling edge, so count from the first rising one
        await RisingEdge(self.dut.clk_core)
        while True:
            await falling
            self.edge += 1
            self._retire(self.edge)
            self._wake()
            self._drive()
            await read_only
            self._sample()

    def _retire(self, edge):
        sb = self.sb
        if self.rst_at_edge == 0:
            if not self.in_reset:
                self._enter_reset()
            self.model.reset()
            return

        txn = self.apb.retire(edge)
        if txn is not None:
            if self.ready_edge is not None and txn.start_edge is not None and txn.start_edge > self.ready_edge \
                    and edge - txn.start_edge > APB_LIMIT:
                sb.error("APB access %#06x took %d cycles, limit %d" % (txn.address, edge - txn.start_edge, APB_LIMIT))
            sb.apb(edge, txn)
            txn.done = True

        enq = [lane.accept for lane in self.enq]
        rel = [lane.accept for lane in self.rel]
        for lane in self.enq + self.rel:
            if lane.accept is not None:
                lane.pending = None
                if self.first_accept_edge is None:
                    self.first_accept_edge = edge
        for ticket in enq + rel:
            if ticket is not None and ticket.group is not None:
                for other in ticket.group:
                    if other not in enq and other not in rel:
                        sb.error("batch split: %s accepted at edge %d without %s" % (ticket.op, edge, other.op))
        for ticket in enq:
            if ticket is not None:
                if self.since_reset is not None:
                    self.since_reset.append(ticket)
                group = (ticket.op.in_port, ticket.op.prio)
                self.in_flight[group] = self.in_flight.get(group, 0) + 1
        sb.batch(edge, enq, rel, self.pfc_ready_edge)

        for lane in self.vrd:
            if lane.take is not None:
                ticket = sb.output("vrd", lane.lane, edge, lane.take)
                if ticket is not None:
                    group = (ticket.op.in_port, ticket.op.prio)
                    self.in_flight[group] -= 1
                    if ticket.expected.admit:
                        self.buffer.store(ticket.packet)
        for lane in self.rsp:
            if lane.take is not None:
                sb.output("rsp", lane.lane, edge, lane.take)

        if len(sb.errors) >= self.failures_before_stop and not self.stopped:
            self.stopped = True
            for _, event, _, _ in self.waiters:
                event.set()
            self.waiters = []

    def _enter_reset(self):
        self.in_reset = True
        self.since_reset = []
        self.first_accept_edge = None
        self.ready_edge = None
        self.release_edge = None
        self.sb.reset()
        self.in_flight = {}
        self.buffer.flush()
        for lane in self.rel:
            if lane.pending is not None:
                lane.pending.stale = True
        for lane in self.vrd + self.rsp:
            lane.held = None
        self.written = Config(self.regs).registers()
        self.config = Config(self.regs)

    def _drive(self):
        rng = self.rng
        if self.rst_request is not None and self.rst_request != self.rst_driven:
            self.dut.rst_core_n.value = self.rst_request
            self.rst_driven = self.rst_request
            if self.rst_driven:
                self.release_edge = self.edge
        self.rst_request = None
        self.rst_at_edge = self.rst_driven

        fresh = [lane.choose(rng) for lane in self.enq + self.rel]
        for lane, new in zip(self.enq + self.rel, fresh):
            lane.drive(rng, new)
        for lane in self.vrd + self.rsp:
            lane.drive(rng)
        if self.pfc_probability >= 1.0:
            mask = (1 << self.ports) - 1
        else:
            mask = 0
            for port in range(self.ports):
                if rng.random() < self.pfc_probability:
                    mask |= 1 << port
        if mask != self.pfc_ready_driven:
            self.write_pfc_ready(mask)
            self.pfc_ready_driven = mask
        self.pfc_ready_edge = mask
        self.apb.drive(rng, self.edge)

    def _sample(self):
        edge = self.edge
        sb = self.sb
        for lane in self.enq + self.rel:
            lane.sample()
        for lane in self.vrd + self.rsp:
            if self.rst_driven == 0:
                lane.held = None
            lane.sample(edge)
        self.apb.sample()
        txn = self.apb.current
        if txn is not None and not txn.write and txn.address in self.live_names:
            # a live read may return the value of any cycle of its access
            if txn.window is None:
                txn.window = []
            txn.window.append(self.model.counter(*self.live_names[txn.address]))
        readies = (self.enq[0].ready_now, self.enq[1].ready_now, self.rel[0].ready_now, self.rel[1].ready_now)
        valids = sum(lane.valid_now for lane in self.vrd + self.rsp)
        if self.irq_exact:
            self._check_irq(edge)

        if self.rst_driven == 0:
            pfc_valid = self.read_pfc_valid()
            pready = self.read_pready()
            if any(readies) or valids or pfc_valid or pready:
                sb.error("cycle %d in reset: readies %s, output valids %d, pfc_valid %#x, pready %d"
                         % (edge, readies, valids, pfc_valid, pready))
            for lane in self.enq + self.rel:
                lane.accept = None
            for lane in self.vrd + self.rsp:
                lane.take = None
                lane.held = None
            self.apb.completed = None
            return

        if self.in_reset:
            if all(readies):
                self.in_reset = False
                self.ready_edge = edge
                limit = self.regs.num_stat + 8
                if self.release_edge is not None and edge - self.release_edge > limit:
                    sb.error("ready %d cycles after reset release, limit %d" % (edge - self.release_edge, limit))
            elif valids and not any(readies):
                sb.error("cycle %d: output valid before the engine is ready" % edge)
        elif self.check_ready_high and not all(readies):
            sb.error("cycle %d: request readies %s fell although every output is ready" % (edge, readies))

        pfc_valid = self.read_pfc_valid()
        pfc_classes = self.read_pfc_classes()
        pfc_quanta = self.read_pfc_quanta() if (pfc_classes or not edge & 7) else None
        sb.pfc(edge, pfc_valid, pfc_classes, pfc_quanta, self.ports)

        if self.irq_check and not self.irq_exact and sb.quiet(edge):
            irq = self.read_irq()
            if irq != self.model.irq():
                sb.error("irq in cycle %d: expected %d, seen %d" % (edge, self.model.irq(), irq))
