from collections import deque

import bv_regs as regs
from bv_model import EnqOp, RelOp

LEN_MAX = (1 << regs.LEN_W) - 1
TAG_MASK = (1 << regs.TAG_W) - 1
FIELD_MAX = (1 << regs.PORT_W) - 1

# batch shapes: all four ops on one group and queue, both enqueues on one
# group, both on one queue, enqueue and release lane 0 on one flow, or spread
SHAPES = ("quad", "group", "queue", "cross", "spread")


class Profile:
    def __init__(self, enq_rate=1.0, rel_rate=1.0, malformed=0.02, over=0.05, shapes=(30, 25, 15, 10, 20)):
        self.enq_rate = enq_rate
        self.rel_rate = rel_rate
        self.malformed = malformed
        self.over = over
        self.shapes = shapes


class Traffic:
    """Operations for the S0 lanes and the packets they leave in the buffer.

    Admitted packets are kept per flow (group, queue) in arrival order with
    their cells not yet returned. A release is taken from the front of a flow
    when generated, so release lane 1 sees what lane 0 took, and is put back
    if the model answers it with an error.
    """

    def __init__(self, rng, build):
        self.rng = rng
        self.ports = build.NUM_PORTS
        self.prios = build.NUM_PRIOS
        self.groups = build.NUM_GROUPS
        self.flows = {}
        self.flow_cells = {}
        self.active = []
        self.group_cells = [0] * self.groups
        self.queue_cells = [0] * self.groups
        self.total = 0
        self.tag = 0
        self.target = 0
        self.hot_groups = [0]
        self.hot_queues = [0]
        self.shapes = {shape: 0 for shape in SHAPES}
        self.mismatches = []

    # phases

    def new_phase(self, target):
        rng = self.rng
        self.target = target
        self.hot_groups = rng.sample(range(self.groups), min(self.groups, rng.randint(1, 3)))
        self.hot_queues = rng.sample(range(self.groups), min(self.groups, rng.randint(1, 3)))

    def flush(self):
        """Forget every packet, as the buffer does when the engine is reset."""
        stale = [(flow, list(packets)) for flow, packets in self.flows.items() if packets]
        self.flows.clear()
        self.flow_cells.clear()
        self.active.clear()
        self.group_cells = [0] * self.groups
        self.queue_cells = [0] * self.groups
        self.total = 0
        return stale

    # choices

    def next_tag(self):
        self.tag = (self.tag + 1) & TAG_MASK
        return self.tag

    def pick_group(self):
        if self.rng.random() < 0.8:
            return self.rng.choice(self.hot_groups)
        return self.rng.randrange(self.groups)

    def pick_queue(self):
        if self.rng.random() < 0.8:
            return self.rng.choice(self.hot_queues)
        return self.rng.randrange(self.groups)

    def pick_active(self):
        active = self.active
        while active:
            slot = self.rng.randrange(len(active))
            flow = active[slot]
            if self.flow_cells.get(flow, 0):
                return flow
            active[slot] = active[-1]
            active.pop()
        return None

    def random_length(self):
        pick = self.rng.random()
        if pick < 0.2:
            return 1
        if pick < 0.5:
            return self.rng.randint(2, 8)
        if pick < 0.8:
            return self.rng.randint(9, 40)
        return self.rng.randint(41, LEN_MAX)

    def split(self, index):
        return divmod(index, self.prios)

    def malformed_fields(self):
        """Port, priority, port, queue and length with one field out of the build."""
        rng = self.rng
        in_port, prio = self.split(rng.randrange(self.groups))
        out_port, queue = self.split(rng.randrange(self.groups))
        length = rng.randint(1, LEN_MAX)
        kinds = ["length"]
        if self.ports <= FIELD_MAX:
            kinds += ["in_port", "out_port"]
        if self.prios <= FIELD_MAX:
            kinds += ["prio", "queue"]
        kind = rng.choice(kinds)
        if kind == "length":
            length = 0
        elif kind == "in_port":
            in_port = rng.randint(self.ports, FIELD_MAX)
        elif kind == "out_port":
            out_port = rng.randint(self.ports, FIELD_MAX)
        elif kind == "prio":
            prio = rng.randint(self.prios, FIELD_MAX)
        else:
            queue = rng.randint(self.prios, FIELD_MAX)
        return in_port, prio, out_port, queue, length

    # operations

    def enqueue(self, group, queue, profile):
        if self.rng.random() < profile.malformed:
            return EnqOp(*self.malformed_fields(), self.next_tag())
        in_port, prio = self.split(group)
        out_port, out_queue = self.split(queue)
        return EnqOp(in_port, prio, out_port, out_queue, self.random_length(), self.next_tag())

    def take(self, flow, length):
        """Remove length cells from the front of a flow, returning what to put back."""
        packets = self.flows[flow]
        taken = []
        left = length
        while left:
            front = packets[0]
            part = min(front[0], left)
            front[0] -= part
            left -= part
            taken.append((front, part))
            if front[0] == 0:
                packets.popleft()
        group, queue = flow
        self.flow_cells[flow] -= length
        self.group_cells[group] -= length
        self.queue_cells[queue] -= length
        self.total -= length
        return taken

    def put_back(self, flow, taken):
        packets = self.flows.setdefault(flow, deque())
        for front, part in reversed(taken):
            if front[0] == 0:
                packets.appendleft(front)
            front[0] += part
        self.add_cells(flow, sum(part for _, part in taken))

    def add_cells(self, flow, length):
        group, queue = flow
        if not self.flow_cells.get(flow, 0):
            self.active.append(flow)
        self.flow_cells[flow] = self.flow_cells.get(flow, 0) + length
        self.group_cells[group] += length
        self.queue_cells[queue] += length
        self.total += length

    def release_op(self, group, queue, length):
        in_port, prio = self.split(group)
        out_port, out_queue = self.split(queue)
        return RelOp(in_port, prio, out_port, out_queue, length, self.rng.getrandbits(1), self.next_tag())

    def over_release(self, group, queue):
        """(op, None) for a release of more cells than its group or queue holds, or None if none is found."""
        rng = self.rng
        candidates = [(group, queue), (group, rng.randrange(self.groups)),
                      (rng.randrange(self.groups), queue),
                      (rng.randrange(self.groups), rng.randrange(self.groups))]
        for candidate_group, candidate_queue in candidates:
            low = min(self.group_cells[candidate_group], self.queue_cells[candidate_queue])
            if low < LEN_MAX:
                length = rng.randint(low + 1, min(LEN_MAX, low + 4))
                return self.release_op(candidate_group, candidate_queue, length), None
        return None

    def release(self, flow, profile):
        """One release and its bookkeeping: (op, (flow, taken)) or (op, None) when an error is meant."""
        rng = self.rng
        pick = rng.random()
        if pick < profile.malformed:
            fields = self.malformed_fields()
            return RelOp(*fields, rng.getrandbits(1), self.next_tag()), None
        if pick < profile.malformed + profile.over:
            group, queue = flow if flow else (self.pick_group(), self.pick_queue())
            over = self.over_release(group, queue)
            if over:
                return over
        if not flow or not self.flow_cells.get(flow, 0):
            flow = self.pick_active()
        if flow is None:
            over = self.over_release(self.pick_group(), self.pick_queue())
            if over:
                return over
            return RelOp(*self.malformed_fields(), rng.getrandbits(1), self.next_tag()), None
        front = self.flows[flow][0][0]
        cells = self.flow_cells[flow]
        pick = rng.random()
        if self.total > self.target:
            if pick < 0.8:
                length = front
            elif pick < 0.9:
                length = min(cells, LEN_MAX)
            else:
                length = rng.randint(1, front)
        elif pick < 0.7:
            length = rng.randint(1, min(3, front))
        elif pick < 0.9:
            length = front
        else:
            length = min(cells, LEN_MAX)
        taken = self.take(flow, length)
        return self.release_op(*flow, length), (flow, taken)

    def batch(self, profile):
        """Two enqueues and two releases (each lane may be empty) and the release bookkeeping."""
        rng = self.rng
        shape = rng.choices(SHAPES, profile.shapes)[0]
        self.shapes[shape] += 1
        group = self.pick_group()
        queue = self.pick_queue()
        flow = (group, queue)
        if shape == "quad":
            enq_flows = (flow, flow)
            rel_flows = (flow, flow)
        elif shape == "group":
            enq_flows = (flow, (group, self.pick_queue()))
            rel_flows = (flow, None)
        elif shape == "queue":
            other = self.pick_group()
            enq_flows = (flow, (other, queue))
            rel_flows = ((other, queue), flow)
        elif shape == "cross":
            enq_flows = (flow, (self.pick_group(), self.pick_queue()))
            rel_flows = (flow, None)
        else:
            enq_flows = ((group, queue), (self.pick_group(), self.pick_queue()))
            rel_flows = (None, None)

        enq = [None, None]
        for lane in (0, 1):
            if rng.random() < profile.enq_rate:
                enq[lane] = self.enqueue(*enq_flows[lane], profile)
        rel = [None, None]
        books = [None, None]
        for lane in (0, 1):
            if rng.random() < profile.rel_rate:
                rel[lane], books[lane] = self.release(rel_flows[lane], profile)
        return enq, rel, books, shape

    def retire(self, enq, verdicts, rel, responses, books):
        """Apply the model's answers to the packet lists."""
        for lane in (1, 0):
            if rel[lane] is None:
                continue
            expect_ok = books[lane] is not None
            ok = responses[lane].error == regs.RERR_NONE
            if expect_ok and not ok:
                self.mismatches.append(("release refused", rel[lane], responses[lane]))
                self.put_back(*books[lane])
            elif ok and not expect_ok:
                self.mismatches.append(("release accepted", rel[lane], responses[lane]))
        for lane in (0, 1):
            op = enq[lane]
            if op is None or not verdicts[lane].admit:
                continue
            flow = (op.in_port * self.prios + op.prio, op.out_port * self.prios + op.queue)
            self.flows.setdefault(flow, deque()).append([op.length])
            self.add_cells(flow, op.length)
