import numpy

OUT_DEPTH = 32
NUM_NODES = 4
TICK = 1 << 16
# preamble, start delimiter and minimum inter-frame gap
WIRE_EXTRA = 20
PORT_RATE = 37.5


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def per_edge(edges, end):
    """Number of events at each edge 0 to end."""
    edges = numpy.asarray(edges, dtype=numpy.int64)
    edges = edges[edges <= end]
    return numpy.bincount(edges, minlength=end + 1)[:end + 1]


class Timeline:
    """State of every port in every cycle up to end, rebuilt from the transfer records of the environment.

    Cycle t holds what the registers hold after edge t. A grant first presented
    in cycle c was loaded at edge c, so it was picked in cycle c - 1.
    """

    def __init__(self, env, end):
        ports, prios = env.ports, env.prios
        self.ports = ports
        self.prios = prios
        self.end = end
        size = end + 1

        delta = numpy.zeros((size, ports, prios), dtype=numpy.int32)
        notices = numpy.array([(c, p, q) for c, p, q in env.notices_sent if c <= end], dtype=numpy.int64)
        notices = notices.reshape(-1, 3)
        numpy.add.at(delta, (notices[:, 0], notices[:, 1], notices[:, 2]), 1)

        self.loads = numpy.zeros((size, ports), dtype=numpy.int32)
        self.valid = numpy.zeros((size, ports), dtype=bool)
        self.blocked = numpy.zeros((size, ports), dtype=bool)
        self.outstanding = numpy.zeros((size, ports), dtype=numpy.int32)
        self.mismatched = 0
        self.presented = []
        for port in range(ports):
            presented = numpy.array(env.presented[port], dtype=numpy.int64).reshape(-1, 2)
            presented = presented[presented[:, 0] <= end]
            self.presented.append(presented)
            numpy.add.at(delta, (presented[:, 0], port, presented[:, 1]), -1)
            loads = per_edge(presented[:, 0], end)
            self.loads[:, port] = loads

            # a grant presented from cycle c and taken at edge e is held in cycles c to e - 1, and
            # stops a pick in cycles c to e - 2 only
            taken = numpy.array([(c, q) for c, q, _ in env.taken[port]], dtype=numpy.int64).reshape(-1, 2)
            count = len(presented)
            takes = numpy.full(count, end + 2, dtype=numpy.int64)
            paired = min(count, len(taken))
            takes[:paired] = taken[:paired, 0]
            self.mismatched += int(numpy.count_nonzero(taken[:paired, 1] != presented[:paired, 1]))
            held = numpy.zeros(size + 2, dtype=numpy.int32)
            numpy.add.at(held, presented[:, 0], 1)
            numpy.add.at(held, numpy.minimum(takes, size + 1), -1)
            self.valid[:, port] = numpy.cumsum(held)[:size] > 0
            stop = numpy.zeros(size + 2, dtype=numpy.int32)
            numpy.add.at(stop, presented[:, 0], 1)
            numpy.add.at(stop, numpy.minimum(takes - 1, size + 1), -1)
            self.blocked[:, port] = numpy.cumsum(stop)[:size] > 0

            reports = per_edge([c for c, _ in env.reports_sent[port]], end)
            self.outstanding[:, port] = numpy.cumsum(loads) - numpy.cumsum(reports)

        self.counts = numpy.cumsum(delta, axis=0, dtype=numpy.int32)

    def eligible(self):
        """Ports with a queue of non-zero count, when neither pause nor shaping is in use."""
        return (self.counts > 0).any(axis=2)


def conservation(timeline, start, stop):
    """Per port over the picks of cycles start to stop - 1: cycles the rule allowed, allowed cycles with no
    grant loaded at the next edge, grants loaded when the rule allowed none, and how often each condition
    of the rule was the one that held a pick back."""
    span = slice(start, stop)
    eligible = timeline.eligible()[span]
    free = ~timeline.blocked[span]
    room = timeline.outstanding[span] < OUT_DEPTH
    allowed = free & room & eligible
    loaded = timeline.loads[start + 1:stop + 1] > 0
    return dict(
        allowed=allowed.sum(axis=0),
        missed=(allowed & ~loaded).sum(axis=0),
        unallowed=(~allowed & loaded).sum(axis=0),
        held_grant=(~free).sum(axis=0),
        full=(~room).sum(axis=0),
        empty=(~eligible).sum(axis=0),
    )


def strict_check(timeline, port, queue_node, queue_strict, node_strict, start, stop):
    """Every grant loaded at edges start + 1 to stop against rule 1 of the pick at both levels.

    Eligibility is a count above zero in the pick cycle. Returns the number of
    picks checked, the picks that broke the rule as (cycle, queue), and how many
    picks had a strict and a DWRR member eligible at the same level.
    """
    presented = timeline.presented[port]
    keep = (presented[:, 0] > start) & (presented[:, 0] <= stop)
    cycles, queues = presented[keep, 0], presented[keep, 1]
    picks = len(cycles)
    prios = timeline.prios
    queue_node = numpy.asarray(queue_node[:prios])
    queue_strict = numpy.asarray(queue_strict[:prios], dtype=bool)
    node_strict = numpy.asarray(node_strict, dtype=bool)
    eligible = timeline.counts[cycles - 1, port, :] > 0
    rows = numpy.arange(picks)

    node_eligible = numpy.stack([eligible[:, queue_node == node].any(axis=1) for node in range(NUM_NODES)], axis=1)
    strict_nodes = node_eligible & node_strict
    has_strict_node = strict_nodes.any(axis=1)
    top_node = NUM_NODES - 1 - numpy.argmax(strict_nodes[:, ::-1], axis=1)
    picked_node = queue_node[queues]
    bad_node = numpy.where(has_strict_node, picked_node != top_node,
                           node_strict[picked_node] | ~node_eligible[rows, picked_node])

    in_node = queue_node[None, :] == picked_node[:, None]
    strict_queues = eligible & in_node & queue_strict
    has_strict_queue = strict_queues.any(axis=1)
    top_queue = prios - 1 - numpy.argmax(strict_queues[:, ::-1], axis=1)
    bad_queue = numpy.where(has_strict_queue, queues != top_queue,
                            queue_strict[queues] | ~eligible[rows, queues])

    dwrr_nodes = (node_eligible & ~node_strict).any(axis=1)
    dwrr_queues = (eligible & in_node & ~queue_strict).any(axis=1)
    contested = int(numpy.count_nonzero((has_strict_node & dwrr_nodes) | (has_strict_queue & dwrr_queues)))
    bad = bad_node | bad_queue
    return picks, list(zip(cycles[bad].tolist(), queues[bad].tolist())), contested


def byte_shares(taken, queue_node, queue_quantum, node_quantum, queues, nodes):
    """Measured and quantum shares, in percent, of every queue in its node and every node in its port.

    taken holds (edge, queue, length) of the granted packets. Only the listed
    queues and nodes are counted, all of them DWRR and backlogged.
    """
    records = numpy.array(taken, dtype=numpy.int64).reshape(-1, 3)
    queue_bytes = numpy.bincount(records[:, 1], weights=records[:, 2], minlength=8)
    rows = []
    node_bytes = {}
    for node in nodes:
        members = [queue for queue in queues if queue_node[queue] == node]
        total = queue_bytes[members].sum()
        node_bytes[node] = total
        quantum = sum(queue_quantum[queue] for queue in members)
        for queue in members:
            rows.append(("queue", queue, 100.0 * queue_bytes[queue] / total, 100.0 * queue_quantum[queue] / quantum))
    port_total = sum(node_bytes.values())
    quantum = sum(node_quantum[node] for node in nodes)
    for node in nodes:
        rows.append(("node", node, 100.0 * node_bytes[node] / port_total, 100.0 * node_quantum[node] / quantum))
    return rows


def pause_window(time, incr):
    """Earliest and latest number of edges after the loading edge at which a timer loaded with time reaches
    zero, over every value the accumulator may hold at the load."""
    return ceil_div(time * TICK - (TICK - 1), incr), ceil_div(time * TICK, incr)


def pause_end(first_edge, time, segments):
    """Edge at which a timer of the given time reaches zero, with the accumulator at zero before first_edge
    and adding at every edge from it on. segments lists (last edge, increment), the last one open."""
    accumulator = 0
    ticks = 0
    edge = first_edge
    for last, incr in segments:
        while ticks < time and (last is None or edge <= last):
            accumulator += incr
            if accumulator >= TICK:
                accumulator -= TICK
                ticks += 1
                if ticks == time:
                    return edge
            edge += 1
    return None


def wire_rate(taken, queue, skip, overhead=WIRE_EXTRA):
    """Long-run wire bytes per cycle of one queue: the wire bytes of its grants from the one after skip to the
    last, over the cycles between their takes. Returns (rate, grants)."""
    records = numpy.array([(edge, length) for edge, q, length in taken if q == queue], dtype=numpy.int64)
    records = records.reshape(-1, 2)[skip:]
    if len(records) < 2:
        return None, len(records)
    wire = records[:-1, 1] + overhead
    return float(wire.sum()) / float(records[-1, 0] - records[0, 0]), len(records) - 1


def grant_rate(edges, start, stop):
    """Grants per cycle between the first and last take at edges start to stop."""
    edges = numpy.asarray(edges, dtype=numpy.int64)
    edges = edges[(edges >= start) & (edges <= stop)]
    if len(edges) < 2:
        return None, len(edges)
    return (len(edges) - 1) / float(edges[-1] - edges[0]), len(edges)


def shaped_rate(presented, taken, notices, reports, start, stop):
    """Wire bytes a cycle charged to the one active queue of a port, between picks made as its bucket crossed zero.

    presented holds the (cycle, queue) of the port's grants, taken their (edge,
    queue, length) in the same order, notices the edges of the notices to the
    queue and reports the (edge, length) of the port's reports. A pick in cycle
    k, with no pick in cycle k - 1 although the port could pick then and had
    backlog, finds the tokens below zero in cycle k - 1 and so between zero and
    one rate step in cycle k. Marks are such picks in cycles start to stop - 1.
    Between the first and the last mark the charged wire bytes equal the rate
    times the cycles to within one rate step. Returns (rate, reports counted,
    cycles, first mark, last mark).
    """
    loads = numpy.array([cycle for cycle, _ in presented], dtype=numpy.int64)
    takes = numpy.full(len(loads), numpy.iinfo(numpy.int64).max // 2, dtype=numpy.int64)
    paired = min(len(loads), len(taken))
    takes[:paired] = [edge for edge, _, _ in taken[:paired]]
    notices = numpy.sort(numpy.asarray(notices, dtype=numpy.int64))
    records = numpy.array(reports, dtype=numpy.int64).reshape(-1, 2)
    picks = loads - 1
    before = picks - 1

    # state in cycle k - 1 from the records
    loaded = numpy.searchsorted(loads, before, side="right")
    outstanding = loaded - numpy.searchsorted(records[:, 0], before, side="right")
    backlog = numpy.searchsorted(notices, before, side="right") - loaded
    # a grant presented from cycle c and taken at edge e stops a pick in cycles c to e - 2
    held = numpy.zeros(len(loads), dtype=bool)
    some = loaded > 0
    held[some] = takes[loaded[some] - 1] - 2 >= before[some]
    previous = numpy.concatenate(([-2], picks[:-1]))

    fresh = (previous < picks - 1) & ~held & (outstanding < OUT_DEPTH) & (backlog > 0)
    marks = picks[fresh & (picks >= start) & (picks < stop)]
    if len(marks) < 2:
        return None, 0, 0, None, None
    first, last = int(marks[0]), int(marks[-1])
    inside = (records[:, 0] > first) & (records[:, 0] <= last) & (records[:, 1] > 0)
    wire = float((records[inside, 1] + WIRE_EXTRA).sum())
    return wire / (last - first), int(inside.sum()), last - first, first, last
