import os

import cocotb
import pytest

from model import EnqOp

from tb import mac, runner, scenarios
from tb.config import random_config
from tb.env import Ticket
from tb.regmap import D
from tb.scoreboard import OutputLatency
from tb.traffic import Packet

LENGTH_MAX = 63
EDGE_PROFILE = D["NUM_GPROF"] - 1
READY_STREAK = 4


class Edge:
    """Two groups and two queues that only directed requests use, so their counts are known exactly.

    Every cell of them sits in a reserve, so each enqueue is admitted. Releases are sized at, one below and one
    above what the group or the queue holds, alone, in pairs of one batch, and beside an enqueue of the same batch.
    """

    def __init__(self, env, groups, queues):
        self.env = env
        self.groups = groups
        self.queues = queues
        self.group_cells = {group: 0 for group in groups}
        self.queue_cells = {queue: 0 for queue in queues}
        self.reserve = env.config.group_reserve(*groups[0])
        self.outcomes = {}

    def expect_release(self, lengths, pairs):
        """Errors the specification gives for releases of one batch, lane 1 after lane 0's return."""
        group_cells = dict(self.group_cells)
        queue_cells = dict(self.queue_cells)
        errors = []
        for length, (group, queue) in zip(lengths, pairs):
            if length > group_cells[group] or length > queue_cells[queue]:
                errors.append(D["RERR_COUNT"])
                continue
            group_cells[group] -= length
            queue_cells[queue] -= length
            errors.append(D["RERR_NONE"])
        return errors, group_cells, queue_cells

    def sizes(self, group, queue):
        rng = self.env.rng
        held = self.group_cells[group]
        queued = self.queue_cells[queue]
        low = min(held, queued)
        choices = [held, held + 1, queued, queued + 1, low, low + 1, low - 1, rng.randrange(1, LENGTH_MAX + 1)]
        return min(max(rng.choice(choices), 1), LENGTH_MAX)

    def pair(self):
        rng = self.env.rng
        return rng.choice(self.groups), rng.choice(self.queues)

    async def fill(self):
        rng = self.env.rng
        tickets = []
        for _ in range(rng.randrange(1, 6)):
            group, queue = self.pair()
            room = self.reserve - max(self.group_cells[group], self.queue_cells[queue])
            room -= sum(t.op.length for t in tickets if (t.op.in_port, t.op.prio) == group
                        or (t.op.out_port, t.op.queue) == queue)
            if room <= 0:
                continue
            length = rng.randrange(1, min(room, LENGTH_MAX) + 1)
            tickets.append(self.env.enqueue(group[0], group[1], queue[0], queue[1], length, lane=rng.randrange(2),
                                            ect=rng.randrange(2)))
        await self.env.done(tickets)
        for ticket in tickets:
            self.admitted(ticket)

    def admitted(self, ticket):
        op = ticket.op
        if not ticket.admitted:
            self.env.sb.error("edge enqueue %s inside its reserves gets %s from the model" % (op, ticket.expected))
            return
        self.group_cells[(op.in_port, op.prio)] += op.length
        self.queue_cells[(op.out_port, op.queue)] += op.length

    def release_ticket(self, length, group, queue, lane):
        packet = Packet(group[0], group[1], queue[0], queue[1], length, self.env.rng.randrange(2), -1)
        return self.env.release(packet, lane=lane, from_buffer=False)

    def check(self, tickets, errors, group_cells, queue_cells, label):
        for ticket, error in zip(tickets, errors):
            expected = ticket.expected
            key = (label, error)
            self.outcomes[key] = self.outcomes.get(key, 0) + 1
            if expected is None or expected.error != error:
                self.env.sb.error("%s release %s: the model gives %s, the specification error %d"
                                  % (label, ticket.op, expected, error))
        self.group_cells = group_cells
        self.queue_cells = queue_cells

    async def grouped(self, tickets):
        """Offer requests that must share one batch, with the outputs ready until they are accepted.

        A request ready falls only under output backpressure, so with every output ready from a cycle in which
        every request ready is high, no lane of the batch can be refused alone.
        """
        env = self.env
        saved = ([lane.probability for lane in env.vrd], [lane.probability for lane in env.rsp])
        env.set_ready(vrd=1.0, rsp=1.0)
        streak = [0]

        def settled():
            streak[0] = streak[0] + 1 if all(lane.ready_now for lane in env.enq + env.rel) else 0
            return streak[0] >= READY_STREAK

        # the waiter is polled once per cycle, and a ready can still fall in the cycles after backpressure ends
        await env.until(settled, 500, "every request ready")
        for ticket in tickets:
            ticket.group = tickets
            env.lane_of(ticket).directed.append(ticket)
        await env.until(lambda: all(ticket.accept_edge is not None for ticket in tickets), 500,
                        "a batch of directed requests")
        for lane, probability in zip(env.vrd, saved[0]):
            lane.probability = probability
        for lane, probability in zip(env.rsp, saved[1]):
            lane.probability = probability
        await env.done(tickets)

    async def single(self):
        group, queue = self.pair()
        length = self.sizes(group, queue)
        errors, group_cells, queue_cells = self.expect_release([length], [(group, queue)])
        ticket = self.release_ticket(length, group, queue, self.env.rng.randrange(2))
        await self.env.done(ticket)
        self.check([ticket], errors, group_cells, queue_cells, "single")

    async def both_lanes(self):
        """Two releases of one batch on a shared group or queue, lane 1 counted after lane 0's return."""
        rng = self.env.rng
        first = self.pair()
        second = (first[0], rng.choice(self.queues)) if rng.random() < 0.5 else (rng.choice(self.groups), first[1])
        length0 = self.sizes(*first)
        held = min(self.group_cells[second[0]], self.queue_cells[second[1]])
        shared = first[0] == second[0] or first[1] == second[1]
        left = held - length0 if shared else held
        length1 = min(max(rng.choice((left, left + 1, left - 1, rng.randrange(1, LENGTH_MAX + 1))), 1), LENGTH_MAX)
        errors, group_cells, queue_cells = self.expect_release([length0, length1], [first, second])
        packets = [Packet(pair[0][0], pair[0][1], pair[1][0], pair[1][1], length, rng.randrange(2), -1)
                   for pair, length in ((first, length0), (second, length1))]
        tickets = [self.env._release_ticket(packet, True) for packet in packets]
        for lane, ticket in enumerate(tickets):
            ticket.lane = lane
        await self.grouped(tickets)
        self.check(tickets, errors, group_cells, queue_cells, "pair")

    async def beside_enqueue(self):
        """A release one cell over the count, in the batch of an enqueue that would cover it: neither sees the other."""
        rng = self.env.rng
        env = self.env
        group, queue = self.pair()
        room = self.reserve - max(self.group_cells[group], self.queue_cells[queue])
        if room <= 0:
            return
        enqueue_length = rng.randrange(1, min(room, LENGTH_MAX) + 1)
        length = min(min(self.group_cells[group], self.queue_cells[queue]) + 1, LENGTH_MAX)
        errors, group_cells, queue_cells = self.expect_release([length], [(group, queue)])
        op = EnqOp(group[0], group[1], queue[0], queue[1], enqueue_length, env.next_tag())
        enqueue = Ticket("enq", op, Packet(group[0], group[1], queue[0], queue[1], enqueue_length, 1, op.tag), True)
        enqueue.lane = rng.randrange(2)
        release = env._release_ticket(Packet(group[0], group[1], queue[0], queue[1], length, 1, -1), True)
        release.lane = rng.randrange(2)
        await self.grouped([enqueue, release])
        self.check([release], errors, group_cells, queue_cells, "beside enqueue")
        self.admitted(enqueue)

    async def empty(self):
        """Release every edge cell, in pieces that fit both counts."""
        env = self.env
        while any(self.group_cells.values()):
            group = next(g for g in self.groups if self.group_cells[g])
            queue = next(q for q in self.queues if self.queue_cells[q])
            length = min(self.group_cells[group], self.queue_cells[queue], LENGTH_MAX)
            errors, group_cells, queue_cells = self.expect_release([length], [(group, queue)])
            ticket = self.release_ticket(length, group, queue, env.rng.randrange(2))
            await env.done(ticket)
            self.check([ticket], errors, group_cells, queue_cells, "empty")


def over_config(env, edge_groups, edge_queues):
    config = random_config(env.rng, env.regs, lossless=True, ecn=True, pfc=True)
    cells = env.cells
    groups = env.ports * env.prios
    config.shared = cells // 2
    config.hdrm = cells // 8
    for prof in config.gprof + config.qprof:
        prof["reserve"] = min(prof["reserve"], cells // (16 * groups))
    for prof in config.gprof:
        prof["hdrm_limit"] = min(prof["hdrm_limit"], config.hdrm)
    for port, prio in env.regs.groups():
        config.gsel[port][prio] %= EDGE_PROFILE
        config.qsel[port][prio] %= EDGE_PROFILE
    config.gprof[EDGE_PROFILE].update(reserve=cells // 16, lossless=0)
    config.qprof[EDGE_PROFILE].update(reserve=cells // 16)
    for port, prio in edge_groups:
        config.gsel[port][prio] = EDGE_PROFILE
    for port, queue in edge_queues:
        config.qsel[port][queue] = EDGE_PROFILE
    assert config.obeys_rule()
    return config


async def over_release(env, cycles):
    rng = env.rng
    regs = env.regs
    last = regs.prios - 1
    # the spare group of the testbench is the last one, the edge groups and queues sit just below it
    edge_groups = [(0, last - 1), (0, last - 2)]
    edge_queues = [(0, last - 1), (0, last)]
    await env.apply(over_config(env, edge_groups, edge_queues))
    env.traffic.keep_spare()
    env.traffic.groups = [g for g in env.traffic.groups if g not in edge_groups]
    env.traffic.hot_queues = [q for q in env.traffic.hot_queues if q not in edge_queues]
    env.count_errors = 0.1
    env.malformed_releases = 0.02
    edge = Edge(env, edge_groups, edge_queues)
    latency = OutputLatency(env)

    def enqueue_source(lane):
        while True:
            ticket = env._random_enqueue(lane)
            if (ticket.op.out_port, ticket.op.queue) not in edge_queues:
                return ticket

    def release_source(lane):
        # an edge packet stored by the testbench is left to the directed releases, which track its cells
        for _ in range(4):
            ticket = env._random_release(lane)
            if ticket is None or ticket.packet.tag < 0 or ticket.packet.group not in edge_groups:
                return ticket
        return None

    for lane in env.enq:
        lane.source = enqueue_source
    for lane in env.rel:
        lane.source = release_source

    start = env.edge
    next_phase = start
    actions = (edge.fill, edge.single, edge.single, edge.both_lanes, edge.both_lanes, edge.beside_enqueue)
    while env.edge < start + cycles:
        if env.edge >= next_phase:
            env.set_traffic(enq=rng.choice((1.0, 1.0, 0.5)), rel=rng.choice((1.0, 1.0, 0.7)))
            env.set_ready(vrd=rng.choice((1.0, 0.9, 0.5, 0.1)), rsp=rng.choice((1.0, 0.9, 0.5, 0.1)))
            stream = rng.randrange(3)
            if stream == 0:
                env.mac.open()
            elif stream == 1:
                env.mac.stall_at_random(rng.choice((0.05, 0.5)))
            else:
                env.mac.hold()
            next_phase = env.edge + rng.randrange(200, 1500)
        await rng.choice(actions)()
        if rng.random() < 0.02:
            await env.sweep()

    await edge.empty()
    # edge packets still stored by the testbench were returned above in other pieces
    for queue in edge_queues:
        fifo = env.buffer.queues.get(queue)
        while fifo:
            env.buffer.take(fifo[0])
    summary = "over-release: %s in %d cycles; %d outputs taken with an empty, ready lane, %d of them late" % (
        ", ".join("%s %s %d" % (label, "COUNT" if error else "NONE", count)
                  for (label, error), count in sorted(edge.outcomes.items())), env.edge - start,
        latency.strict, latency.late)
    env.log.info(summary)
    print(summary)
    for label in ("single", "pair", "beside enqueue"):
        env.check(edge.outcomes.get((label, D["RERR_COUNT"]), 0) > 0, "no %s release answered COUNT" % label)
    env.check(latency.strict > 0, "no output was taken from an empty, ready lane")
    env.set_ready(vrd=1.0, rsp=1.0)
    env.mac.open()
    await scenarios.finish_random(env)


# the all-minimum build runs about three times as many cycles in the same time
CYCLES = {"min": 60000, "default": 20000}


@cocotb.test()
async def over_release_traffic(dut):
    await mac.run(dut, over_release, cycles=CYCLES[os.environ["BV_BUILD"]])


@pytest.mark.parametrize("build, seed", [("min", 1401), ("default", 1402)])
def test_over_release(build, seed):
    runner.run(build, "test_top_over_release", "over_release_traffic", seed)
