import math
import random
from collections import deque

from .env import Env, reader

# 100 Gb/s at 333 MHz
BYTES_PER_CYCLE = 37.5
WIRE_OVERHEAD = 20
CELL_BYTES = 256
MIN_FRAME = 64
MAX_FRAME = 9216
PFC_FRAME = 64
QUANTUM_BITS = 512


def wire_cycles(size):
    return (size + WIRE_OVERHEAD) / BYTES_PER_CYCLE


def frame_cells(size):
    return -(-size // CELL_BYTES)


def quanta_cycles(quanta):
    return math.ceil(quanta * QUANTUM_BITS / 8 / BYTES_PER_CYCLE)


# minimum frames put the most cells on the wire per cycle, one cell each
PEAK_CELLS_PER_CYCLE = frame_cells(MIN_FRAME) / wire_cycles(MIN_FRAME)
MAX_FRAME_CYCLES = math.ceil(wire_cycles(MAX_FRAME))
PFC_FRAME_CYCLES = math.ceil(wire_cycles(PFC_FRAME))


def frame_size(rng):
    draw = rng.random()
    if draw < 0.5:
        return MIN_FRAME
    if draw < 0.7:
        return rng.randrange(MIN_FRAME + 1, 1519)
    if draw < 0.9:
        return rng.randrange(1519, 4097)
    return MAX_FRAME


class Take:
    __slots__ = ("edge", "port", "classes", "quanta")

    def __init__(self, edge, port, classes, quanta):
        self.edge = edge
        self.port = port
        self.classes = classes
        self.quanta = quanta

    def __repr__(self):
        return "take(edge %d, port %d, classes %#04x, quanta %s)" % (
            self.edge, self.port, self.classes, [hex(q) for q in self.quanta])


class PfcStream:
    """Ready of one port's request stream, as the MAC transmitter leaves room for pause frames."""

    OPEN, HOLD, RANDOM = range(3)

    def __init__(self, rng):
        self.rng = rng
        self.mode = self.OPEN
        self.stall_probability = 0.0
        self.busy_until = 0
        self.stalls = 0
        self.longest = 0
        self.first_ready = None

    def set_mode(self, mode):
        self.mode = mode
        self.first_ready = None

    def ready(self, cycle):
        if self.mode == self.HOLD:
            return 0
        if cycle < self.busy_until:
            return 0
        # a pause frame goes out between data frames, so the first idle cycle is always ready
        if self.mode == self.RANDOM and cycle > self.busy_until and self.rng.random() < self.stall_probability:
            length = math.ceil(wire_cycles(frame_size(self.rng)))
            self.busy_until = cycle + length
            self.stalls += 1
            self.longest = max(self.longest, length)
            return 0
        if self.first_ready is None:
            self.first_ready = cycle
        return 1

    def taken(self, edge):
        self.busy_until = edge + PFC_FRAME_CYCLES


class PauseTimer:
    """Pause state of one priority at the link partner, which acts on a frame a fixed delay after the take."""

    def __init__(self, delay):
        self.delay = delay
        self.events = deque()
        self.until = 0

    def receive(self, edge, quanta):
        self.events.append((edge + self.delay, quanta))

    def paused(self, cycle):
        events = self.events
        while events and events[0][0] <= cycle:
            start, quanta = events.popleft()
            self.until = start + quanta_cycles(quanta)
        return cycle < self.until


class Mac:
    """MACs of every port: PFC request streams with whole-frame stalls, and the pause state of each partner."""

    def __init__(self, env, rng, delay=0):
        self.env = env
        self.ports = env.ports
        self.streams = [PfcStream(rng) for _ in range(env.ports)]
        self.pause = {(port, prio): PauseTimer(delay) for port in range(env.ports) for prio in range(8)}
        self.takes = []
        self.trace = None
        self.driven = None
        dut = env.dut
        self.read_valid = reader(dut.pfc_valid)
        self.read_classes = reader(dut.pfc_class_en)
        self.read_quanta = reader(dut.pfc_quanta)

    def open(self, port=None):
        self._mode(port, PfcStream.OPEN)

    def hold(self, port=None):
        self._mode(port, PfcStream.HOLD)

    def stall_at_random(self, probability, port=None):
        for stream in self._streams(port):
            stream.stall_probability = probability
        self._mode(port, PfcStream.RANDOM)

    def _streams(self, port):
        return self.streams if port is None else [self.streams[port]]

    def _mode(self, port, mode):
        for stream in self._streams(port):
            stream.set_mode(mode)

    def start_trace(self):
        self.trace = []

    def paused(self, port, prio, cycle):
        return self.pause[(port, prio)].paused(cycle)

    def ready_mask(self, cycle):
        mask = 0
        for port, stream in enumerate(self.streams):
            if stream.ready(cycle):
                mask |= 1 << port
        return mask

    def presented(self):
        """(valid, classes, quanta per port and priority) as presented now."""
        valid = self.read_valid()
        if not valid:
            return 0, 0, None
        classes = self.read_classes()
        quanta = self.read_quanta()
        return valid, classes, quanta

    def observe(self, cycle, mask):
        if self.trace is not None:
            valid, classes, quanta = self.presented()
            entry = (valid, classes, quanta)
            if not self.trace or self.trace[-1][1:] != entry:
                self.trace.append((cycle,) + entry)
            taken = valid & mask
        else:
            taken = self.read_valid() & mask
            if taken:
                classes = self.read_classes()
                quanta = self.read_quanta()
        if not taken:
            return
        edge = cycle + 1
        for port in range(self.ports):
            if not taken >> port & 1:
                continue
            port_classes = (classes >> (8 * port)) & 0xFF
            port_quanta = [(quanta >> (16 * (8 * port + prio))) & 0xFFFF for prio in range(8)]
            self.takes.append(Take(edge, port, port_classes, port_quanta))
            self.streams[port].taken(edge)
            for prio in range(8):
                if port_classes >> prio & 1:
                    self.pause[(port, prio)].receive(edge, port_quanta[prio])

    def port_trace(self, port, since=0):
        """(cycle, valid, classes, quanta list) of one port in cycle since and at every change after it."""
        rows = []
        for cycle, valid, classes, quanta in self.trace:
            row = ((valid >> port) & 1, (classes >> (8 * port)) & 0xFF,
                   [0] * 8 if quanta is None else [(quanta >> (16 * (8 * port + prio))) & 0xFFFF for prio in range(8)])
            if cycle <= since:
                rows = [(since,) + row]
            elif not rows or rows[-1][1:] != row:
                rows.append((cycle,) + row)
        return rows


class MacEnv(Env):
    """The environment with pfc_ready driven by the MAC model, and hooks for per-cycle work of a test."""

    def __init__(self, dut, seed=None, delay=0):
        super().__init__(dut, seed)
        self.mac = Mac(self, random.Random(self.seed + 3), delay)
        self.drive_hooks = []
        self.retire_hooks = []
        self.sample_hooks = []

    def _retire(self, edge):
        super()._retire(edge)
        for hook in self.retire_hooks:
            hook(edge)

    def _drive(self):
        edge = self.edge
        for hook in self.drive_hooks:
            hook(edge)
        # keep the base class from driving pfc_ready, then drive the MAC's own mask
        self.pfc_probability = 1.0
        self.pfc_ready_driven = (1 << self.ports) - 1
        super()._drive()
        mac = self.mac
        mask = mac.ready_mask(edge)
        if mask != mac.driven:
            self.write_pfc_ready(mask)
            mac.driven = mask
        self.pfc_ready_driven = mask
        self.pfc_ready_edge = mask

    def _sample(self):
        super()._sample()
        if self.rst_driven:
            self.mac.observe(self.edge, self.pfc_ready_edge)
            for hook in self.sample_hooks:
                hook(self.edge)


async def run(dut, scenario, seed=None, delay=0, **options):
    env = MacEnv(dut, seed, delay)
    await env.start()
    await scenario(env, **options)
    env.finish()
    return env
