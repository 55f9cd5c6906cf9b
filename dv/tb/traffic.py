from collections import deque
from dataclasses import dataclass


@dataclass
class Packet:
    in_port: int
    prio: int
    out_port: int
    queue: int
    length: int
    ect: int
    tag: int

    @property
    def group(self):
        return (self.in_port, self.prio)

    @property
    def queue_id(self):
        return (self.out_port, self.queue)


class Traffic:
    """Random enqueue fields with a few hot queues, mixed lengths and a small share of malformed requests."""

    def __init__(self, rng, ports, prios, malformed=0.01, ect=0.5, hot=0.4, hot_queues=2):
        self.rng = rng
        self.ports = ports
        self.prios = prios
        self.malformed = malformed
        self.ect = ect
        self.hot = hot
        self.hot_queues = [(rng.randrange(ports), rng.randrange(prios)) for _ in range(hot_queues)]
        self.groups = None
        self.spare = None

    def keep_spare(self):
        """Keep one group out of random traffic, so that releases charged to it always answer COUNT."""
        self.spare = (self.ports - 1, self.prios - 1)
        self.groups = [(p, i) for p in range(self.ports) for i in range(self.prios) if (p, i) != self.spare]

    def length(self):
        draw = self.rng.random()
        if draw < 0.4:
            return self.rng.randrange(1, 5)
        if draw < 0.8:
            return self.rng.randrange(1, 64)
        return self.rng.randrange(48, 64)

    def fields(self):
        """(in_port, prio, out_port, queue, length, ect) of the next packet."""
        rng = self.rng
        if self.groups:
            in_port, prio = rng.choice(self.groups)
        else:
            in_port, prio = rng.randrange(self.ports), rng.randrange(self.prios)
        if self.hot_queues and rng.random() < self.hot:
            out_port, queue = rng.choice(self.hot_queues)
        else:
            out_port, queue = rng.randrange(self.ports), rng.randrange(self.prios)
        length = self.length()
        if rng.random() < self.malformed:
            kind = rng.randrange(3)
            if kind == 0:
                length = 0
            elif kind == 1 and self.ports < 8:
                if rng.random() < 0.5:
                    in_port = rng.randrange(self.ports, 8)
                else:
                    out_port = rng.randrange(self.ports, 8)
            elif kind == 2 and self.prios < 8:
                if rng.random() < 0.5:
                    prio = rng.randrange(self.prios, 8)
                else:
                    queue = rng.randrange(self.prios, 8)
            else:
                length = 0
        return in_port, prio, out_port, queue, length, int(rng.random() < self.ect)

    def malformed_release(self):
        in_port, prio, out_port, queue, length, ect = self.fields()
        if self.ports < 8 and self.rng.random() < 0.5:
            out_port = self.rng.randrange(self.ports, 8)
        else:
            length = 0
        return Packet(in_port, prio, out_port, queue, length, ect, -1)


class Buffer:
    """Packets the engine admitted, kept per egress queue and released oldest first by a random scheduler."""

    def __init__(self, rng):
        self.rng = rng
        self.queues = {}
        self.active = []
        self.cells = 0
        self.packets = 0
        self.stale = []

    def store(self, packet):
        key = packet.queue_id
        fifo = self.queues.get(key)
        if fifo is None:
            fifo = self.queues[key] = deque()
        if not fifo:
            self.active.append(key)
        fifo.append(packet)
        self.cells += packet.length
        self.packets += 1

    def pick(self):
        if not self.active:
            return None
        index = self.rng.randrange(len(self.active))
        key = self.active[index]
        fifo = self.queues[key]
        packet = fifo.popleft()
        if not fifo:
            self.active[index] = self.active[-1]
            self.active.pop()
        self.cells -= packet.length
        self.packets -= 1
        return packet

    def unpick(self, packet):
        key = packet.queue_id
        fifo = self.queues.get(key)
        if fifo is None:
            fifo = self.queues[key] = deque()
        if not fifo:
            self.active.append(key)
        fifo.appendleft(packet)
        self.cells += packet.length
        self.packets += 1

    def take(self, packet):
        """Remove one given packet, for a directed release."""
        fifo = self.queues[packet.queue_id]
        fifo.remove(packet)
        if not fifo:
            self.active.remove(packet.queue_id)
        self.cells -= packet.length
        self.packets -= 1
        return packet

    def flush(self):
        """Move every stored packet to the stale list, as a reset flushes the real buffer."""
        for fifo in self.queues.values():
            self.stale.extend(fifo)
            fifo.clear()
        self.active = []
        self.cells = 0
        self.packets = 0

    def held(self):
        """Cells held per group and per queue."""
        groups, queues = {}, {}
        for fifo in self.queues.values():
            for packet in fifo:
                groups[packet.group] = groups.get(packet.group, 0) + packet.length
                queues[packet.queue_id] = queues.get(packet.queue_id, 0) + packet.length
        return groups, queues
