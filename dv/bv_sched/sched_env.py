import logging
import os
import random
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from sched_model import (
    ERR_ENQ_OVERFLOW as ENQ_OVERFLOW, ERR_ENQ_RANGE as ENQ_RANGE, ERR_RPT_EMPTY as RPT_EMPTY,
    ERR_RPT_ZERO as RPT_ZERO, LEN_MAX, NODE_CFG, NODE_DEFICIT, NODE_QUANTUM, OUT_DEPTH, PFC_CLASSES,
    PORT_CTRL as CTRL, PORT_OUTSTANDING as OUTSTANDING, PORT_OVERHEAD as OVERHEAD, PORT_PAUSE_CLEAR as PAUSE_CLEAR,
    PORT_PAUSE_INCR as PAUSE_INCR, QUANTUM_MAX, QUANTUM_MIN, QUEUE_BURST, QUEUE_CFG, QUEUE_COUNT, QUEUE_DEFICIT,
    QUEUE_PAUSE, QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, REG_BUILD as BUILD,
    REG_ERR_ENABLE as ERR_ENABLE, REG_ERR_STATUS as ERR_STATUS, REG_ID as ID, SchedModel, node_addr as node_reg,
    port_addr as port_reg, queue_addr as queue_reg)
from tb.env import Waiting, reader, writer

CLOCK_PS = 3000
LEN_W = 14
RELEASE_EDGES = 3
APB_LIMIT = 8
DEFICIT_W = 22
TOKEN_W = 38


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Access:
    __slots__ = ("write", "address", "data", "strb", "pslverr", "expected", "cycles", "start", "edge", "done",
                 "across_reset")

    def __init__(self, write, address, data=0, strb=0xF):
        self.write = write
        self.address = address
        self.data = data
        self.strb = strb
        self.pslverr = None
        self.expected = None
        self.cycles = 0
        self.start = None
        self.edge = None
        self.done = False
        self.across_reset = False


class SchedEnv(Waiting):
    """Buffer, MACs, APB master and scoreboard around one bv_sched_top, all run from one clock coroutine."""

    def __init__(self, dut, seed=None, check=True):
        self.dut = dut
        self.log = logging.getLogger("bv.sched")
        self.log.setLevel(logging.INFO)
        self.build = os.environ.get("BV_BUILD", "default")
        self.ports = int(os.environ.get("BV_NUM_PORTS", "4"))
        self.prios = int(os.environ.get("BV_NUM_PRIOS", "8"))
        self.cells = int(os.environ.get("BV_NUM_CELLS", "16384"))
        if seed is None:
            seed = int(os.environ.get("BV_SEED", "1"))
        self.seed = seed
        self.rng = random.Random(seed)
        self.check = check
        self.model = None
        if check:
            self.model = SchedModel(self.ports, self.prios, self.cells)
        self.cycle = 0
        ports = range(self.ports)

        # stimulus knobs
        self.notice_rate = 1.0
        self.take_prob = [1.0 for _ in ports]
        self.pace = [None for _ in ports]
        self.latency = [(1, 64) for _ in ports]
        self.rpt_override = [None for _ in ports]
        self.apb_gap = 0.0
        # skip quiet cycles without a wake-up, see _quiet_until
        self.coast = False

        # records
        self.taken = [[] for _ in ports]
        self.presented = [[] for _ in ports]
        self.pfc_sent = [[] for _ in ports]
        self.notices_sent = []
        self.reports_sent = [[] for _ in ports]
        self.errors = []
        self.grants_compared = 0
        self.reads_compared = 0
        self.writes_compared = 0
        self.max_errors = int(os.environ.get("BV_MAX_ERRORS", "50"))
        self.history = deque(maxlen=48)

        # buffer and MAC state
        self.notices = deque()
        self.lane_notice = [None, None]
        self.lengths = [[deque() for _ in range(8)] for _ in ports]
        self.counts = [[0] * 8 for _ in ports]
        self.reports = [deque() for _ in ports]
        self.last_due = [0 for _ in ports]
        self.frames = [deque() for _ in ports]
        self.credit = [0.0 for _ in ports]
        self.shadow = {}

        # pins
        self.write_enq = [(writer(getattr(dut, "enq%d_valid" % lane)), writer(getattr(dut, "enq%d_port" % lane)),
                           writer(getattr(dut, "enq%d_queue" % lane))) for lane in (0, 1)]
        self.read_enq_ready = [reader(getattr(dut, "enq%d_ready" % lane)) for lane in (0, 1)]
        self.read_grant_valid = reader(dut.grant_valid)
        self.read_grant_queue = reader(dut.grant_queue)
        self.write_grant_ready = writer(dut.grant_ready)
        self.write_rpt_valid = writer(dut.rpt_valid)
        self.write_rpt_len = writer(dut.rpt_len)
        self.read_rpt_ready = reader(dut.rpt_ready)
        self.write_pfc_valid = writer(dut.rxpfc_valid)
        self.write_pfc_class = writer(dut.rxpfc_class_en)
        self.write_pfc_time = writer(dut.rxpfc_time)
        self.read_pfc_ready = reader(dut.rxpfc_ready)
        self.read_irq = reader(dut.irq)
        self.read_pready = reader(dut.pready)
        self.read_pslverr = reader(dut.pslverr)
        self.read_prdata = reader(dut.prdata)
        self.all_ports = (1 << self.ports) - 1

        # driven values
        self.driven = {}
        self.enq_driven = [None, None]
        self.ready_driven = 0
        self.rpt_driven = 0
        self.rpt_lengths = {}
        self.pfc_driven = 0
        self.pfc_frames = {}

        # apb
        self.apb_queue = deque()
        self.apb_state = 0
        self.apb_current = None
        self.apb_completed = None

        # reset and timing
        self.rst_driven = 0
        self.rst_request = None
        self.rst_prev = 0
        self.release_cycle = None
        self.live = False
        self.live_cycle = None
        self.waiters = []
        self.stopped = False
        self.loop = None
        self.first_live = None

        # transfers of the coming edge, found in the read-only phase
        self.next_enq = []
        self.next_take = 0
        self.next_rpt = {}
        self.next_pfc = {}
        self.grant_prev = 0
        self.grant_queue_prev = 0
        self.model_grant = 0

    # errors

    def error(self, text):
        if not self.errors:
            self.log.error("first mismatch in cycle %d, the edges before it:\n  %s", self.cycle,
                           "\n  ".join(str(entry) for entry in self.history))
        if len(self.errors) < 1000:
            self.errors.append("cycle %d: %s" % (self.cycle, text))
        if len(self.errors) >= self.max_errors and not self.stopped:
            self.stopped = True
            for _, event, _, _ in self.waiters:
                event.set()
            self.waiters = []

    def expect(self, condition, text):
        if not condition:
            self.error(text)
        return bool(condition)

    # stimulus

    def length(self, port, queue, rng):
        return 64

    def notify(self, port, queue, count=1, length=None, at=None):
        """Packets stored in a queue, each notice not taken before edge at."""
        for _ in range(count):
            size = length if length is not None else self.length(port, queue, self.rng)
            self.notices.append((port, queue, size, at or 0))

    def notify_raw(self, lane_port, lane_queue, at=None):
        """A notice with any fields, not taken before edge at; it carries no packet."""
        self.notices.append((lane_port & 7, lane_queue & 7, None, at or 0))

    def report_raw(self, port, length, at=None):
        """A report that belongs to no taken grant, at the next free cycle of the port's stream or not before edge at."""
        self.reports[port].append((at or self.cycle + 1, length, True))

    def send_pfc(self, port, class_en, times, at=None):
        """One frame at the next free cycle of the port's stream, or not before edge at."""
        if isinstance(times, int):
            times = [times] * PFC_CLASSES
        times = [int(value) & 0xFFFF for value in times] + [0] * (PFC_CLASSES - len(times))
        self.frames[port].append((class_en & 0xFF, times[:PFC_CLASSES], at or 0))

    def idle(self):
        """No notice, report or frame waiting to be sent and no APB access pending."""
        return not self.notices and self.lane_notice == [None, None] and not any(self.reports) \
            and not any(self.frames) and self.apb_current is None and not self.apb_queue

    # waiting

    def now(self):
        return self.cycle

    async def run(self, cycles):
        target = self.cycle + cycles
        await self.until(lambda: self.cycle >= target, cycles + 1, "%d cycles" % cycles)

    async def drain(self, timeout=5000):
        await self.until(self.idle, timeout, "notices, reports, frames and accesses to drain")

    # apb

    def submit(self, write, address, data=0, strb=0xF):
        access = Access(write, address & 0xFFFF, data & 0xFFFFFFFF, strb & 0xF)
        self.apb_queue.append(access)
        return access

    async def write(self, addr, data, strb=0xF):
        access = self.submit(True, addr, data, strb)
        await self.until(lambda: access.done, 400, "APB write %#06x" % addr)
        if access.pslverr == 0:
            self.shadow[addr] = self._merged(addr, data, strb)
        return access.pslverr

    async def read(self, addr):
        access = self.submit(False, addr)
        await self.until(lambda: access.done, 400, "APB read %#06x" % addr)
        return access.data, access.pslverr

    def _merged(self, addr, data, strb):
        old = self.shadow.get(addr, 0)
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
        return (data & mask) | (old & ~mask)

    async def enable_port(self, port, on=True):
        return await self.write(port_reg(port, CTRL), int(bool(on)))

    async def set_queue(self, port, queue, strict=None, node=None, quantum=None, shape=None, rate=None, burst=None):
        """Write the given fields of one queue; returns the pslverr of every write made."""
        answers = []
        if strict is not None or node is not None:
            address = queue_reg(port, queue, QUEUE_CFG)
            old = self.shadow.get(address, 0)
            value = (int(bool(strict)) if strict is not None else old & 1) | \
                ((node & 3) << 4 if node is not None else old & 0x30)
            answers.append(await self.write(address, value))
        for offset, value in ((QUEUE_QUANTUM, quantum), (QUEUE_SHAPE, shape), (QUEUE_RATE, rate),
                              (QUEUE_BURST, burst)):
            if value is not None:
                answers.append(await self.write(queue_reg(port, queue, offset), int(value)))
        return answers

    async def set_node(self, port, node, strict=None, quantum=None):
        answers = []
        if strict is not None:
            answers.append(await self.write(node_reg(port, node, NODE_CFG), int(bool(strict))))
        if quantum is not None:
            answers.append(await self.write(node_reg(port, node, NODE_QUANTUM), quantum))
        return answers

    # reset

    async def reset(self, cycles=3, first=None):
        """Reset under whatever runs; first() is called in the cycle the readies must rise, before it is driven."""
        self.first_live = first
        self.rst_request = 0
        await self.until(lambda: self.rst_driven == 0, 10, "reset assertion")
        await self.run(cycles)
        self.rst_request = 1
        await self.until(lambda: self.rst_driven == 1, 10, "reset release")
        await self.until(lambda: self.live, 40, "readies after reset")

    def _flush(self):
        self.notices.clear()
        self.lane_notice = [None, None]
        for port in range(self.ports):
            self.reports[port].clear()
            self.frames[port].clear()
            self.last_due[port] = 0
            self.credit[port] = 0.0
            for queue in self.lengths[port]:
                queue.clear()
            self.counts[port] = [0] * 8
        self.shadow = {}
        self.next_enq = []
        self.next_take = 0
        self.next_rpt = {}
        self.next_pfc = {}
        self.grant_prev = 0
        if self.apb_current is not None:
            self.apb_current.across_reset = True
            self.apb_current.cycles = 0
            self.apb_current.expected = None

    # start and finish

    async def start(self):
        dut = self.dut
        dut.rst_core_n.value = 1
        for name in ("enq0_valid", "enq0_port", "enq0_queue", "enq1_valid", "enq1_port", "enq1_queue",
                     "grant_ready", "rpt_valid", "rpt_len", "rxpfc_valid", "rxpfc_class_en", "rxpfc_time",
                     "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0
        Clock(dut.clk_core, CLOCK_PS, unit="ps").start(start_high=False)
        # reset falls before the first edge, as at power-on
        await Timer(CLOCK_PS // 6, unit="ps")
        dut.rst_core_n.value = 0
        self.loop = cocotb.start_soon(self._loop())
        await self.run(3)
        self.rst_request = 1
        await self.until(lambda: self.rst_driven == 1, 10, "reset release")
        await self.until(lambda: self.live, 40, "readies after reset")

    def finish(self):
        self.log.info("compared %d cycles with a grant, %d reads, %d writes; %d errors",
                      self.grants_compared, self.reads_compared, self.writes_compared, len(self.errors))
        if self.errors:
            Path("scoreboard_errors.txt").write_text("\n".join(self.errors) + "\n")
            raise AssertionError("%d check(s) failed, first ones:\n  %s"
                                 % (len(self.errors), "\n  ".join(self.errors[:12])))
        if self.check:
            assert self.grants_compared > 0, "the scoreboard compared no grant"

    # test-only access to the model and the flops

    def _handle(self, path):
        handle = self.dut
        for part in path.split("."):
            if "[" in part:
                name, index = part[:-1].split("[")
                handle = getattr(handle, name)[int(index)]
            else:
                handle = getattr(handle, part)
        return handle

    def deposit(self, path, value, width):
        handle = self._handle(path)
        handle.value = value & ((1 << width) - 1)

    def peek(self, path, width):
        return signed(int(self._handle(path).value), width)

    def set_deficit(self, port, queue, value):
        self.deposit("g_port[%d].u_arb.g_queue[%d].deficit" % (port, queue), value, DEFICIT_W)
        if self.model is not None:
            self.model.ports[port].queue_deficit[queue] = value

    def set_node_deficit(self, port, node, value):
        self.deposit("g_port[%d].u_arb.g_node[%d].deficit" % (port, node), value, DEFICIT_W)
        if self.model is not None:
            self.model.ports[port].node_deficit[node] = value

    def set_tokens(self, port, queue, value):
        """Tokens of one queue in the shaper, its checker and the model; never above the queue's burst."""
        index = port * self.prios + queue
        self.deposit("u_shaper.g_queue[%d].tokens" % index, value, TOKEN_W)
        self.deposit("u_shaper.u_bv_sched_shaper_checker.g_queue[%d].tokens_expected" % index, value, TOKEN_W)
        if self.model is not None:
            self.model.ports[port].tokens[queue] = value

    # clock loop

    async def _loop(self):
        falling = FallingEdge(self.dut.clk_core)
        read_only = ReadOnly()
        await RisingEdge(self.dut.clk_core)
        while True:
            await falling
            self.cycle += 1
            try:
                self._retire()
            except Exception as exc:
                self.error("model or bench raised %r" % exc)
                raise
            self._wake()
            self._drive()
            await read_only
            try:
                self._sample()
            except Exception as exc:
                self.error("model or bench raised %r" % exc)
                raise
            wake = self._quiet_until()
            if wake is not None:
                now = get_sim_time("ps")
                await First(self.dut.grant_valid.value_change, Timer(CLOCK_PS * (wake - self.cycle) - CLOCK_PS // 4,
                                                                     unit="ps"))
                # a grant rises at the edge that starts its cycle, and the timer ends after the edge of cycle wake
                self.cycle += int(get_sim_time("ps") - now) // CLOCK_PS

    def _quiet_until(self):
        """In coast mode, the cycle up to which nothing is driven or transferred, if it is at least two ahead.

        Only a rising grant_valid can end a quiet stretch early. Waiters are
        checked in cycles with traffic and one cycle before their deadline, so
        run() still returns in its cycle.
        """
        if not self.coast or self.model is not None or not self.live or self.stopped:
            return None
        if self.grant_prev or self.next_enq or self.next_rpt or self.next_pfc or self.notices \
                or self.lane_notice != [None, None] or self.enq_driven != [None, None] or self.rpt_driven \
                or self.pfc_driven or any(self.frames) or self.apb_current is not None or self.apb_queue \
                or self.apb_completed is not None or self.driven.get("psel", 1) \
                or self.rst_request is not None or self.first_live is not None:
            return None
        if self.ready_driven != self.all_ports or any(pace is not None for pace in self.pace) \
                or any(prob < 1.0 for prob in self.take_prob):
            return None
        wake = [reports[0][0] - 1 for reports in self.reports if reports]
        wake += [deadline - 1 for _, _, deadline, _ in self.waiters]
        if not wake:
            return None
        wake = min(wake)
        return wake if wake >= self.cycle + 2 else None

    def _retire(self):
        """Apply the transfers of the edge that starts this cycle to the records and the model."""
        cycle = self.cycle
        if not self.live:
            return
        model = self.model

        write = None
        access = self.apb_completed
        if access is not None:
            self.apb_completed = None
            self.apb_current = None
            self.apb_state = 0
            access.edge = cycle
            if access.write:
                write = (access.address, access.data, access.strb)

        enq = self.next_enq
        for port, queue, _, _ in enq:
            self.notices_sent.append((cycle, port, queue))
        take = self.next_take
        taken_ports = []
        for port in range(self.ports):
            if take >> port & 1:
                taken_ports.append(port)
                queue = self.grant_queue_prev >> (3 * port) & 7
                lengths = self.lengths[port][queue]
                if lengths:
                    size = lengths.popleft()
                else:
                    self.error("port %d took a grant of queue %d, which holds no packet in the buffer" % (port, queue))
                    size = 64
                self.taken[port].append((cycle, queue, size))
                low, high = self.latency[port]
                due = max(cycle + self.rng.randint(low, high), self.last_due[port] + 1)
                self.last_due[port] = due
                self.reports[port].append((due, size, False))
        rpt = self.next_rpt
        for port, size in rpt.items():
            self.reports_sent[port].append((cycle, size))
        pfc = self.next_pfc
        for port, frame in pfc.items():
            self.pfc_sent[port].append((cycle, frame[0], frame[1]))

        if enq or take or rpt or pfc or write:
            self.history.append((cycle, enq, taken_ports, rpt, pfc, write))
        if model is not None:
            answer = model.edge(enq=[(port, queue) for port, queue, _, _ in enq], take=taken_ports,
                                rpt=dict(rpt) if rpt else None, pfc=dict(pfc) if pfc else None, write=write)
            if write is not None:
                self.writes_compared += 1
                if not access.across_reset or answer is not None:
                    self.expect(answer == access.pslverr, "APB write %#06x data %#010x strb %#x: pslverr %s, model %s"
                                % (access.address, access.data, access.strb, access.pslverr, answer))
        if access is not None:
            access.done = True

    def _drive(self):
        rng = self.rng
        cycle = self.cycle
        if self.rst_request is not None and self.rst_request != self.rst_driven:
            self.dut.rst_core_n.value = self.rst_request
            self.rst_driven = self.rst_request
            if self.rst_driven:
                self.release_cycle = cycle
            else:
                self.live = False
                self.live_cycle = None
                self._flush()
                if self.model is not None:
                    self.model.reset()
        self.rst_request = None
        if self.first_live is not None and self.release_cycle is not None \
                and cycle == self.release_cycle + RELEASE_EDGES:
            action, self.first_live = self.first_live, None
            action()

        # notices, lane 0 first
        for lane in (0, 1):
            notice = self.lane_notice[lane]
            if notice is None and self.notices and self.notices[0][3] <= cycle + 1 \
                    and (self.notice_rate >= 1.0 or rng.random() < self.notice_rate):
                notice = self.notices.popleft()
                self.lane_notice[lane] = notice
            driven = (notice[0], notice[1]) if notice is not None else None
            if driven != self.enq_driven[lane]:
                valid, port, queue = self.write_enq[lane]
                if driven is None:
                    valid(0)
                else:
                    port(driven[0])
                    queue(driven[1])
                    valid(1)
                self.enq_driven[lane] = driven

        # grant readies
        ready = 0
        for port in range(self.ports):
            pace = self.pace[port]
            if pace is not None:
                self.credit[port] = min(self.credit[port] + pace, pace)
                if self.credit[port] < 0:
                    continue
            prob = self.take_prob[port]
            if prob >= 1.0 or (prob > 0.0 and rng.random() < prob):
                ready |= 1 << port
        if ready != self.ready_driven:
            self.write_grant_ready(ready)
            self.ready_driven = ready

        # reports
        valid = 0
        lengths = 0
        self.rpt_lengths = {}
        for port in range(self.ports):
            reports = self.reports[port]
            if reports and reports[0][0] <= cycle + 1:
                _, size, raw = reports[0]
                override = self.rpt_override[port]
                if override is not None and not raw:
                    size = override(size)
                valid |= 1 << port
                lengths |= (size & LEN_MAX) << (LEN_W * port)
                self.rpt_lengths[port] = size & LEN_MAX
        if valid != self.rpt_driven or (valid and lengths != self.driven.get("rpt_len")):
            if valid and lengths != self.driven.get("rpt_len"):
                self.write_rpt_len(lengths)
                self.driven["rpt_len"] = lengths
            self.write_rpt_valid(valid)
            self.rpt_driven = valid

        # pfc frames
        valid = 0
        classes = 0
        times = 0
        self.pfc_frames = {}
        for port in range(self.ports):
            if self.frames[port] and self.frames[port][0][2] <= cycle + 1:
                class_en, frame_times, _ = self.frames[port][0]
                valid |= 1 << port
                classes |= class_en << (8 * port)
                for index, value in enumerate(frame_times):
                    times |= value << (16 * (8 * port + index))
                self.pfc_frames[port] = (class_en, list(frame_times))
        if valid:
            if classes != self.driven.get("pfc_class"):
                self.write_pfc_class(classes)
                self.driven["pfc_class"] = classes
            if times != self.driven.get("pfc_time"):
                self.write_pfc_time(times)
                self.driven["pfc_time"] = times
        if valid != self.pfc_driven:
            self.write_pfc_valid(valid)
            self.pfc_driven = valid

        self._drive_apb(rng, cycle)

    def _drive_apb(self, rng, cycle):
        dut = self.dut
        if self.apb_state == 0:
            if self.apb_queue and not (self.apb_gap and rng.random() < self.apb_gap):
                access = self.apb_current = self.apb_queue.popleft()
                access.start = cycle
                access.across_reset = not self.live
                dut.psel.value = 1
                dut.penable.value = 0
                dut.pwrite.value = int(access.write)
                dut.paddr.value = access.address
                dut.pwdata.value = access.data if access.write else rng.getrandbits(32)
                dut.pstrb.value = access.strb if access.write else 0
                dut.pprot.value = rng.randrange(8)
                self.apb_state = 1
            elif self.driven.get("psel", 1):
                dut.psel.value = 0
                dut.penable.value = 0
                self.driven["psel"] = 0
            return
        self.driven["psel"] = 1
        if self.apb_state == 1:
            dut.penable.value = 1
            self.apb_state = 2

    def _sample(self):
        cycle = self.cycle
        model = self.model
        enq_ready = (self.read_enq_ready[0](), self.read_enq_ready[1]())
        rpt_ready = self.read_rpt_ready()
        pfc_ready = self.read_pfc_ready()
        grant_valid = self.read_grant_valid()
        irq = self.read_irq()
        pready = self.read_pready()
        all_ports = self.all_ports
        readies_high = enq_ready == (1, 1) and rpt_ready == all_ports and pfc_ready == all_ports

        if self.rst_driven == 0 or not self.live:
            self.next_enq = []
            self.next_take = 0
            self.next_rpt = {}
            self.next_pfc = {}
            self.grant_prev = 0
            if self.rst_driven == 0:
                if enq_ready != (0, 0) or rpt_ready or pfc_ready or grant_valid or pready:
                    self.error("in reset: enq readies %s, rpt_ready %#x, rxpfc_ready %#x, grant_valid %#x, pready %d"
                               % (enq_ready, rpt_ready, pfc_ready, grant_valid, pready))
                return
            if not readies_high:
                if grant_valid or pready:
                    self.error("before the readies rise: grant_valid %#x, pready %d" % (grant_valid, pready))
                if enq_ready != (0, 0) or rpt_ready or pfc_ready:
                    self.error("readies rise apart: enq %s, rpt %#x, rxpfc %#x" % (enq_ready, rpt_ready, pfc_ready))
                if self.release_cycle is not None and cycle - self.release_cycle > RELEASE_EDGES:
                    self.error("readies still low %d edges after reset release" % (cycle - self.release_cycle))
                return
            self.live = True
            self.live_cycle = cycle
            if self.release_cycle is not None:
                self.expect(cycle - self.release_cycle == RELEASE_EDGES,
                            "readies rose at edge %d after reset release, the specification gives %d"
                            % (cycle - self.release_cycle, RELEASE_EDGES))
            # the edge that raises the readies is the first one the released logic sees
            if model is not None:
                model.edge()
        elif not readies_high:
            self.error("readies low outside reset: enq %s, rpt %#x, rxpfc %#x" % (enq_ready, rpt_ready, pfc_ready))

        grant_queue = self.read_grant_queue() if grant_valid else self.grant_queue_prev

        # new grants
        fresh = grant_valid & ~(self.grant_prev & ~self.next_take)
        if fresh:
            for port in range(self.ports):
                if fresh >> port & 1:
                    queue = grant_queue >> (3 * port) & 7
                    self.presented[port].append((cycle, queue))
                    self.counts[port][queue] -= 1

        # scoreboard
        if model is not None and not self.stopped:
            expected_valid = 0
            for port, valid in enumerate(model.grant_valid):
                if valid:
                    expected_valid |= 1 << port
            if grant_valid != expected_valid:
                ports = [port for port in range(self.ports) if (grant_valid ^ expected_valid) >> port & 1]
                self.error("grant_valid %#x, model %#x; %s" % (grant_valid, expected_valid,
                                                              "; ".join(self.describe(port) for port in ports)))
            if grant_valid:
                self.grants_compared += 1
                for port in range(self.ports):
                    if grant_valid >> port & 1 & (expected_valid >> port):
                        queue = grant_queue >> (3 * port) & 7
                        if queue != model.grant_queue[port]:
                            self.error("port %d grant_queue %d, model %d" % (port, queue, model.grant_queue[port]))
            if irq != int(model.irq):
                self.error("irq %d, model %d" % (irq, int(model.irq)))

        # apb
        access = self.apb_current
        self.apb_completed = None
        if access is not None and self.apb_state == 2:
            access.cycles += 1
            if access.cycles == 1 and not access.write and model is not None:
                access.expected = model.read(access.address)
            if pready:
                access.pslverr = self.read_pslverr()
                if not access.write:
                    access.data = self.read_prdata()
                self._check_access(access)
                self.apb_completed = access
            elif access.cycles > APB_LIMIT:
                self.error("APB access %#06x without pready for %d cycles" % (access.address, access.cycles))
                self.apb_completed = access
        elif pready:
            self.error("pready high outside an access phase")

        # transfers at the coming edge
        enq = []
        counts = {}
        for lane in (0, 1):
            notice = self.lane_notice[lane]
            if notice is not None and enq_ready[lane]:
                port, queue, size, _ = notice
                enq.append(notice)
                self.lane_notice[lane] = None
                if port < self.ports and queue < self.prios:
                    key = (port, queue)
                    held = counts.get(key)
                    if held is None:
                        held = model.count(port, queue) if model is not None else self.counts[port][queue]
                    if held < self.cells:
                        self.counts[port][queue] += 1
                        if size is not None:
                            self.lengths[port][queue].append(size)
                    counts[key] = held + 1
        self.next_enq = enq
        self.next_take = grant_valid & self.ready_driven
        self.grant_prev = grant_valid
        self.grant_queue_prev = grant_queue
        rpt = {}
        if self.rpt_driven:
            for port, size in self.rpt_lengths.items():
                if rpt_ready >> port & 1:
                    rpt[port] = size
                    self.reports[port].popleft()
        self.next_rpt = rpt
        pfc = {}
        if self.pfc_driven:
            for port, frame in self.pfc_frames.items():
                if pfc_ready >> port & 1:
                    pfc[port] = frame
                    self.frames[port].popleft()
        self.next_pfc = pfc
        for port in range(self.ports):
            if self.next_take >> port & 1 and self.pace[port] is not None:
                size = self.lengths[port][grant_queue >> (3 * port) & 7]
                self.credit[port] -= (size[0] if size else 64) + 20

    def describe(self, port):
        """The model's view of one port, for a mismatch message."""
        model = self.model
        queues = range(self.prios)
        return "port %d model: outstanding %d, counts %s, timers %s, tokens %s, eligible %s" % (
            port, model.outstanding(port), [model.count(port, q) for q in queues],
            [model.timer(port, q) for q in queues], [model.tokens(port, q) >> 16 for q in queues],
            "".join(str(int(model.eligible(port, q))) for q in queues))

    def _check_access(self, access):
        if self.apb_state == 2 and access.cycles != 2 and not access.across_reset:
            self.error("APB access %#06x: pready in access cycle %d, the specification gives 2"
                       % (access.address, access.cycles))
        if access.write or access.expected is None:
            return
        data, pslverr = access.expected
        self.reads_compared += 1
        if (access.data, access.pslverr) != (data & 0xFFFFFFFF, pslverr):
            self.error("APB read %#06x: data %#010x pslverr %d, model %#010x pslverr %d"
                       % (access.address, access.data, access.pslverr, data & 0xFFFFFFFF, pslverr))


async def started(dut, ports=None):
    """A started environment with the pause timers of the ports given (every port by default) cleared."""
    env = SchedEnv(dut)
    await env.start()
    for port in range(env.ports) if ports is None else ports:
        await env.write(port_reg(port, PAUSE_CLEAR), 0xFF)
    return env


async def apply(env, writes):
    """Back-to-back writes; every one must be accepted. Returns the edge of the last."""
    accesses = [env.submit(True, address, data) for address, data in writes]
    await env.until(lambda: accesses[-1].done, 6 * len(accesses) + 20, "%d register writes" % len(accesses))
    refused = ["%#06x" % access.address for access in accesses if access.pslverr != 0]
    assert not refused, "writes refused: %s" % ", ".join(refused)
    return accesses[-1].edge


async def expect_read(env, address, value, label):
    data, pslverr = await env.read(address)
    env.expect((data, pslverr) == (value & 0xFFFFFFFF, 0), "%s: read %#06x gave %#x pslverr %d, the specification "
               "gives %#x" % (label, address, data, pslverr, value & 0xFFFFFFFF))
