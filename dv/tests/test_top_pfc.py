import math
import random
from collections import deque

import cocotb
import pytest

from tb import mac, runner, scenarios
from tb.mac import (MAX_FRAME, MAX_FRAME_CYCLES, PEAK_CELLS_PER_CYCLE, PFC_FRAME_CYCLES, frame_cells,
                    frame_size, quanta_cycles, wire_cycles)
from tb.regmap import D
from tb.scenarios import base_config, release_all

# counters include batch n from edge n + 4
LANDING = 4
XOFF_BOUND = 4

# incast: ports 0 to 2 send on a lossless priority to one queue of port 3
INCAST_PRIO = 3
INCAST_PORTS = (0, 1, 2)
INCAST_QUEUE = (3, 3)
PAUSE_DELAY = 100
INCAST_CYCLES = 20000
STALL_PROBABILITY = 0.02
INCAST_QUANTA = 0x0400
INCAST_REFRESH = 600

# Headroom rule. After the counter update of a crossing lands, the XOFF is presented within
# XOFF_BOUND cycles, waits at most one maximum frame and one pause frame on a stalled stream,
# and stops the partner PAUSE_DELAY cycles after it is taken. The batches of the LANDING cycles
# before the landing are already charged, and a frame can wait up to 2 cycles for an enqueue lane.
# Every cycle of that window can bring minimum frames at line rate, plus one maximum frame
# that was already on the wire.
PAUSE_WINDOW = LANDING + XOFF_BOUND + MAX_FRAME_CYCLES + PFC_FRAME_CYCLES + PAUSE_DELAY + 2
HEADROOM = math.ceil(PAUSE_WINDOW * PEAK_CELLS_PER_CYCLE) + frame_cells(MAX_FRAME)

QUANTA = 0x1234
GROUP = (0, 3)
QUEUE = (1, 0)


def threshold(free, alpha, count_max):
    if alpha < D["ALPHA_ONE"]:
        return free >> (D["ALPHA_ONE"] - alpha)
    return min(free << (alpha - D["ALPHA_ONE"]), count_max)


class XoffLatency:
    """Works out from the counters when each watched group must enter XOFF, and times its presentation."""

    def __init__(self, env, config, groups):
        self.env = env
        self.groups = groups
        self.profiles = [config.group_profile(port, prio) for port, prio in groups]
        self.shared = config.shared
        self.count_max = env.regs.cnt_mask
        self.rows = deque()
        self.state = [0] * len(groups)
        self.crossing = [None] * len(groups)
        self.latencies = []
        self.peak_headroom = [0] * len(groups)
        self.active = True
        env.retire_hooks.append(self.retire)
        env.sample_hooks.append(self.sample)

    def retire(self, edge):
        if not self.active:
            return
        model = self.env.model
        free = max(self.shared - model.exact("sh_use_in"), 0)
        row = []
        for index, group in enumerate(self.groups):
            shared = model.exact("g_sh", group)
            headroom = model.exact("g_hr", group)
            self.peak_headroom[index] = max(self.peak_headroom[index], headroom)
            profile = self.profiles[index]
            level = threshold(free, profile["alpha"], self.count_max)
            raise_xoff = headroom > 0 or (shared > 0 and shared >= level)
            clear_xoff = headroom == 0 and (shared == 0 or shared < max(level - profile["xon"], 0))
            row.append((raise_xoff, clear_xoff))
        self.rows.append((edge + LANDING, row))

        while self.rows and self.rows[0][0] <= edge:
            cycle, row = self.rows.popleft()
            for index, (raise_xoff, clear_xoff) in enumerate(row):
                state = self.state[index]
                modelled = model.counter("g_xoff", self.groups[index])
                if modelled != state:
                    self.env.sb.error("XOFF of group %s in cycle %d: the counters give %d, the model %d"
                                      % (self.groups[index], cycle, state, modelled))
                following = 1 if (raise_xoff or (state and not clear_xoff)) else 0
                if following and not state:
                    self.crossing[index] = cycle
                self.state[index] = following

    def sample(self, cycle):
        if not self.active or not any(landed is not None for landed in self.crossing):
            return
        valid, classes, quanta = self.env.mac.presented()
        for index, landed in enumerate(self.crossing):
            if landed is None:
                continue
            port, prio = self.groups[index]
            slot = 8 * port + prio
            if valid >> port & 1 and classes >> slot & 1 and (quanta >> (16 * slot)) & 0xFFFF:
                self.latencies.append(cycle - landed)
                self.crossing[index] = None
            elif cycle - landed > 40:
                self.env.sb.error("group %s crossed with the update landing at edge %d, no XOFF by cycle %d"
                                  % (self.groups[index], landed, cycle))
                self.crossing[index] = None


async def incast(env):
    rng = random.Random(env.seed + 10)
    env.log.info("incast: pause delay %d cycles, window %d cycles, headroom %d cells per group",
                 PAUSE_DELAY, PAUSE_WINDOW, HEADROOM)
    # the partner must not resume between refreshes
    assert quanta_cycles(INCAST_QUANTA) > INCAST_REFRESH + MAX_FRAME_CYCLES + PFC_FRAME_CYCLES + PAUSE_DELAY

    config = base_config(env)
    config.shared = 1500
    config.hdrm = len(INCAST_PORTS) * HEADROOM
    config.gprof[1].update(reserve=8, alpha=2, lossless=1, hdrm_limit=HEADROOM, xon=32)
    for port in INCAST_PORTS:
        config.gsel[port][INCAST_PRIO] = 1
    for port in range(env.ports):
        config.pfc[port].update(enable=1, quanta=INCAST_QUANTA, refresh=INCAST_REFRESH)
    assert config.obeys_rule()
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0)
    env.mac.stall_at_random(STALL_PROBABILITY)

    groups = [(port, INCAST_PRIO) for port in INCAST_PORTS]
    monitor = XoffLatency(env, config, groups)
    sizes = {}
    sent = []
    frames = deque()
    next_start = [0.0] * len(INCAST_PORTS)
    next_transmit = [0.0]
    paused_cycles = [0] * len(INCAST_PORTS)
    state = {"sending": True}

    def senders(cycle):
        if state["sending"]:
            for index, port in enumerate(INCAST_PORTS):
                if env.mac.paused(port, INCAST_PRIO, cycle):
                    paused_cycles[index] += 1
                    continue
                if cycle < next_start[index]:
                    continue
                size = frame_size(rng)
                next_start[index] = max(next_start[index], cycle) + wire_cycles(size)
                frames.append((port, size))
        for lane in env.enq:
            if frames and lane.idle():
                port, size = frames.popleft()
                ticket = env.enqueue(port, INCAST_PRIO, INCAST_QUEUE[0], INCAST_QUEUE[1], frame_cells(size),
                                     lane=lane.lane)
                sizes[id(ticket.packet)] = size
                sent.append(ticket)

    def transmitter(cycle):
        if cycle < next_transmit[0]:
            return
        fifo = env.buffer.queues.get(INCAST_QUEUE)
        if not fifo:
            return
        for lane in env.rel:
            if lane.idle():
                packet = fifo[0]
                env.release(packet, lane=lane.lane)
                next_transmit[0] = max(next_transmit[0], cycle) + wire_cycles(sizes.pop(id(packet)))
                return

    env.drive_hooks += [senders, transmitter]
    start = env.edge
    await env.cycles(INCAST_CYCLES)
    state["sending"] = False
    await env.until(lambda: not frames and env.lanes_idle() and env.sb.pending() == 0
                    and not env.buffer.packets, 40000, "the egress port to drain the incast")
    await env.cycles(40)
    monitor.active = False
    window = env.edge - start

    dropped = [t for t in sent if t.expected is None or t.expected.admit != 1 or t.seen is None or t.seen[1] != 1]
    takes = [take for take in env.mac.takes if take.port in INCAST_PORTS]
    xoff_takes = [take for take in takes if take.classes >> INCAST_PRIO & 1 and take.quanta[INCAST_PRIO]]
    cells = sum(t.op.length for t in sent)
    latencies = monitor.latencies
    stalls = [stream.stalls for stream in env.mac.streams]
    longest = max(stream.longest for stream in env.mac.streams)
    worst = max(latencies) if latencies else None
    summary = ("incast: %d frames, %d cells in %d cycles, %d lossless drops, %d crossings, XOFF latency worst %s, "
               "mean %.2f cycles, %d pause takes (%d XOFF), headroom peak %s of %d cells per group, "
               "paused cycles %s, stream stalls %s, longest %d cycles"
               % (len(sent), cells, window, len(dropped), len(latencies), worst,
                  sum(latencies) / max(1, len(latencies)), len(takes), len(xoff_takes),
                  monitor.peak_headroom, HEADROOM, paused_cycles, stalls, longest))
    env.log.info(summary)
    print(summary)

    env.check(not dropped, "%d lossless frames dropped, first %s" % (
        len(dropped), [(t.op, t.expected, t.seen) for t in dropped[:3]]))
    env.check(len(latencies) >= 10, "only %d XOFF crossings in the incast" % len(latencies))
    env.check(worst is not None and worst <= XOFF_BOUND,
              "XOFF presented up to %s cycles after the crossing landed, bound %d" % (worst, XOFF_BOUND))
    unpresented = [(group, landed) for group, landed in zip(groups, monitor.crossing) if landed is not None]
    env.check(not unpresented, "crossings (group, landing edge) with no XOFF presented by the end: %s" % unpresented)
    env.check(longest >= MAX_FRAME_CYCLES, "no stall of a maximum frame, longest %d cycles" % longest)
    env.check(max(monitor.peak_headroom) > 0, "the incast never reached headroom")

    env.drive_hooks.remove(senders)
    env.drive_hooks.remove(transmitter)
    env.mac.open()
    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


# directed cases, all on group (0, 3) of a lossless profile with alpha 1/16 and 1000 shared cells

def pfc_config(env, refresh=0, xon=10, shared=1000):
    config = base_config(env)
    config.shared = shared
    config.hdrm = 200
    config.gprof[1].update(alpha=0, lossless=1, hdrm_limit=200, xon=xon)
    config.gsel[GROUP[0]][GROUP[1]] = 1
    config.pfc[GROUP[0]].update(enable=1, quanta=QUANTA, refresh=refresh)
    return config


def send(env, length, group=GROUP, queue=QUEUE):
    return env.send(group[0], group[1], queue[0], queue[1], length)


def takes_since(env, edge, port=GROUP[0]):
    return [take for take in env.mac.takes if take.edge > edge and take.port == port]


def xoff_take(take, prio=GROUP[1]):
    return take.classes >> prio & 1 and take.quanta[prio] == QUANTA


def xon_take(take, prio=GROUP[1]):
    return take.classes >> prio & 1 and take.quanta[prio] == 0


async def wait_take(env, since, kind, what):
    await env.until(lambda: any(kind(take) for take in takes_since(env, since)), 200, what)
    return [take for take in takes_since(env, since) if kind(take)][0]


async def read_state(env, group=GROUP):
    txn = await env.read(env.regs.gcnt(group[0], group[1], "STATE"))
    return txn.data >> D["GSTATE_XOFF_BIT"] & 1


def xoff_of(env, group=GROUP):
    return env.model.counter("g_xoff", group)


async def into_xoff(env):
    """40 and 20 cells put 60 in shared, over the threshold of 58 that 940 free cells give."""
    first = await send(env, 40)
    second = await send(env, 20)
    await env.until(lambda: xoff_of(env) == 1, 20, "XOFF")
    return first, second


async def refresh_while_stalled(env):
    refresh = 40
    await env.apply(pfc_config(env, refresh=refresh))
    env.mac.start_trace()
    mark = env.edge
    await into_xoff(env)
    first = await wait_take(env, mark, xoff_take, "the first XOFF")
    env.mac.hold(GROUP[0])

    # the expiry raises the request REFRESH cycles after the take and it waits out the stall
    await env.cycles(refresh + 80)
    rows = env.mac.port_trace(GROUP[0], since=first.edge)
    expected = [(first.edge, 0, 0), (first.edge + refresh, 1, 1 << GROUP[1])]
    seen = [(row[0], row[1], row[2]) for row in rows]
    env.check(seen == expected, "stalled refresh: presented %s, expected %s" % (seen, expected))
    env.check(rows[-1][3][GROUP[1]] == QUANTA, "stalled refresh presents quanta %#x" % rows[-1][3][GROUP[1]])
    env.check(not takes_since(env, first.edge), "a request was taken while the stream was stalled")

    mark = env.edge
    env.mac.open(GROUP[0])
    second = await wait_take(env, mark - 1, xoff_take, "the refresh after the stall")
    opened = env.mac.streams[GROUP[0]].first_ready
    env.check(second.edge == opened + 1, "refresh taken at edge %d, stream ready from cycle %d" % (second.edge, opened))
    third = await wait_take(env, second.edge, xoff_take, "the next refresh")
    env.check(third.edge == second.edge + refresh + 1,
              "next refresh taken at edge %d, expected %d" % (third.edge, second.edge + refresh + 1))
    env.check(len(takes_since(env, first.edge)) == 2, "takes after the stall: %s" % takes_since(env, first.edge))

    await release_all(env)
    await wait_take(env, third.edge, xon_take, "the XON")
    await scenarios.check_empty(env)


async def change_during_stall(env):
    await env.apply(pfc_config(env))
    env.mac.start_trace()
    env.mac.hold(GROUP[0])

    # XOFF then XON while stalled: only the XON goes out
    mark = env.edge
    first, second = await into_xoff(env)
    await env.cycles(10)
    await env.done(env.release(second))
    await env.until(lambda: xoff_of(env) == 0, 20, "XON")
    await env.cycles(10)
    rows = env.mac.port_trace(GROUP[0], since=mark)
    shown = [(row[1], row[2], row[3][GROUP[1]]) for row in rows]
    expected = [(0, 0, 0), (1, 1 << GROUP[1], QUANTA), (1, 1 << GROUP[1], 0)]
    env.check(shown == expected, "XOFF then XON under a stall presented %s, expected %s" % (shown, expected))
    mark = env.edge
    env.mac.open(GROUP[0])
    await env.cycles(20)
    takes = takes_since(env, mark - 1)
    env.check(len(takes) == 1 and xon_take(takes[0]), "after XOFF then XON under a stall the MAC took %s" % takes)

    # XON then XOFF while stalled: only the XOFF goes out
    third = await send(env, 20)
    await wait_take(env, mark, xoff_take, "XOFF")
    env.mac.hold(GROUP[0])
    mark = env.edge
    await env.done(env.release(third))
    await env.until(lambda: xoff_of(env) == 0, 20, "XON")
    await env.cycles(5)
    fourth = await send(env, 20)
    await env.until(lambda: xoff_of(env) == 1, 20, "XOFF again")
    await env.cycles(10)
    rows = env.mac.port_trace(GROUP[0], since=mark)
    shown = [(row[1], row[2], row[3][GROUP[1]]) for row in rows]
    expected = [(0, 0, 0), (1, 1 << GROUP[1], 0), (1, 1 << GROUP[1], QUANTA)]
    env.check(shown == expected, "XON then XOFF under a stall presented %s, expected %s" % (shown, expected))
    mark = env.edge
    env.mac.open(GROUP[0])
    await env.cycles(20)
    takes = takes_since(env, mark - 1)
    env.check(len(takes) == 1 and xoff_take(takes[0]), "after XON then XOFF under a stall the MAC took %s" % takes)

    await release_all(env, [first, fourth])
    await env.until(lambda: xoff_of(env) == 0, 20, "XON")
    await scenarios.check_empty(env)


async def leave_xoff_by_commit(env, change):
    refresh = 200
    config = pfc_config(env, refresh=refresh)
    await env.apply(config)
    mark = env.edge
    held = await into_xoff(env)
    await wait_take(env, mark, xoff_take, "XOFF")

    other = config.copy()
    change(other)
    commit = await env.apply(other)
    await env.cycles(3 * refresh)
    takes = takes_since(env, commit.edge)
    # the commit edge starts the cycle without eligibility, so X falls at the next edge
    env.check(len(takes) == 1 and xon_take(takes[0]) and takes[0].edge == commit.edge + 2,
              "commit at edge %d: takes %s, expected one XON at edge %d" % (commit.edge, takes, commit.edge + 2))
    env.check(await read_state(env) == 0, "GCNT_STATE.XOFF still set after the commit")
    await release_all(env, held)
    await scenarios.check_empty(env)


async def commit_lossy(env):
    def change(config):
        config.gprof[1]["lossless"] = 0

    await leave_xoff_by_commit(env, change)


async def pfc_disabled(env):
    def change(config):
        config.pfc[GROUP[0]]["enable"] = 0

    await leave_xoff_by_commit(env, change)


async def empty_group(env):
    config = pfc_config(env, xon=50, shared=100)
    config.qprof[0]["alpha"] = 7
    await env.apply(config)
    env.mac.start_trace()

    # a lossy group takes the whole pool, so the empty lossless group sees a threshold of 0
    mark = env.edge
    fill = [await env.send(0, 0, 1, 1, 63), await env.send(0, 0, 1, 1, 37)]
    await env.cycles(64)
    env.check(await read_state(env) == 0, "empty group in XOFF with a threshold of 0")
    env.check(not any(row[1] for row in env.mac.port_trace(GROUP[0], since=mark)),
              "PFC request from an empty group with a threshold of 0")

    # all 30 cells go to headroom, then XON once the group is empty again
    packet = await send(env, 30)
    await env.until(lambda: xoff_of(env) == 1, 20, "XOFF on headroom use")
    await release_all(env, [packet] + fill)
    await wait_take(env, mark, xon_take, "XON from an empty group")

    # 6 shared and 24 headroom cells, then 2 shared cells stay under a level of 0
    mark = env.edge
    packet = await send(env, 30)
    await env.until(lambda: xoff_of(env) == 1, 20, "XOFF")
    env.buffer.take(packet.packet)
    await env.done(env.release_fields(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 28))
    await env.cycles(32)
    env.check(await read_state(env) == 1, "group with 2 shared cells and an XON level of 0 left XOFF")
    await env.done(env.release_fields(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 2))
    await env.cycles(8)
    env.check(await read_state(env) == 0, "empty group with a threshold below its XON offset stays in XOFF")
    xon = await wait_take(env, mark, xon_take, "XON from the emptied group")
    await env.cycles(100)
    late = [row for row in env.mac.port_trace(GROUP[0], since=xon.edge) if row[1]]
    env.check(not late, "PFC request after the empty group left XOFF: %s" % late[:2])
    await scenarios.check_empty(env)


async def reset_in_xoff(env):
    config = pfc_config(env, refresh=50)
    await env.apply(config)
    mark = env.edge
    await into_xoff(env)
    await wait_take(env, mark, xoff_take, "XOFF")
    env.mac.hold(GROUP[0])
    await env.cycles(60)
    env.check(env.model.pfc_presented(GROUP[0])[0] == 1, "no refresh pending before the reset")

    held = []

    def during():
        held.append(env.submit(False, env.regs.pfc(GROUP[0], "CTRL")))
        held.append(env.enqueue(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 5, lane=0))
        held.append(env.enqueue(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 7, lane=1))

    env.mac.start_trace()
    await env.reset(6, during=during)
    release = env.release_edge
    await env.wait_ready()
    ready = env.ready_edge
    access, lane0, lane1 = held
    await env.until(lambda: access.done, 50, "the APB access held over the reset")
    await env.done([lane0, lane1])
    env.check(lane0.accept_edge == ready + 1 and lane1.accept_edge == ready + 1,
              "requests held over the reset accepted at edges %s and %s, ready in cycle %d"
              % (lane0.accept_edge, lane1.accept_edge, ready))
    env.check(access.edge - ready <= 9, "APB access held over the reset completed at edge %d, ready in cycle %d"
              % (access.edge, ready))
    env.check(access.data == 0 and not access.pslverr, "PFC_CTRL read %#x after reset" % access.data)
    env.check(await read_state(env) == 0, "GCNT_STATE.XOFF set after reset")
    env.mac.open(GROUP[0])
    await env.cycles(30)
    late = [row for row in env.mac.port_trace(GROUP[0], since=release) if row[1]]
    env.check(not late, "PFC request after the reset: %s" % late[:2])

    # the group crosses again from zero once the configuration is back
    await env.apply(config)
    mark = env.edge
    again = await into_xoff(env)
    await wait_take(env, mark, xoff_take, "XOFF after reset")
    await release_all(env, [lane0, lane1] + list(again))
    await env.until(lambda: xoff_of(env) == 0, 20, "XON")
    await scenarios.check_empty(env)


SCENARIOS = {
    "refresh_while_stalled": refresh_while_stalled,
    "change_during_stall": change_during_stall,
    "commit_lossy": commit_lossy,
    "pfc_disabled": pfc_disabled,
    "empty_group": empty_group,
    "reset_in_xoff": reset_in_xoff,
}


@cocotb.test()
async def pfc_incast(dut):
    await mac.run(dut, incast, delay=PAUSE_DELAY)


def _cocotb_test(name, scenario):
    async def test(dut):
        await mac.run(dut, scenario)

    test.__name__ = test.__qualname__ = name
    return cocotb.test()(test)


for _name, _scenario in SCENARIOS.items():
    globals()["directed_" + _name] = _cocotb_test("directed_" + _name, _scenario)


def test_incast():
    runner.run("default", "test_top_pfc", "pfc_incast", 601)


@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_directed(name):
    runner.run("default", "test_top_pfc", "directed_" + name, 610 + sorted(SCENARIOS).index(name))
