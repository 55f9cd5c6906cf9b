import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config

STAT_W = D["STAT_W"]
STAT_MAX = (1 << STAT_W) - 1
# most events per cycle of one counter
MALFORMED_RATE = 4
LANE_RATE = 2

# every build has priorities 0 to 3 on port 0
OVERFLOW = (0, 2)
DROP_QUEUE = (0, 1)
# holds nothing, so every release charged to it answers COUNT
EMPTY = (0, 1)

# (counts below the limit at the deposit, events driven): below, at, and just past the limit, then a long run
SHORT_CASES = ((6, 4), (4, 4), (3, 13))
AFTER_CLEAR = 3
# an XOFF run lasts a few cycles past the release of its cell, so its cases start from a measured run
XOFF_FIRST = 40
XOFF_LONG = 300
# back-to-back reads in each burst under traffic, and the cycles of traffic per counter
BURST = 4
TRAFFIC_CYCLES = 160


def saturation_config(env):
    """Group 2 is lossless with a one-cell group threshold and no headroom, so a packet of 2 or more cells is
    DROP_HDRM."""
    config = base_config(env)
    config.shared = 16
    config.hdrm = 0
    config.gprof[1].update(lossless=1, alpha=0, hdrm_limit=0)
    config.gsel[OVERFLOW[0]][OVERFLOW[1]] = 1
    assert config.obeys_rule()
    return config


def half_range(num_stat):
    """H of the accumulator width rule in the statistics unit, with two events per cycle."""
    period = num_stat + (num_stat + 1) // 2
    return 1 << (LANE_RATE * period).bit_length()


def generate_item(scope, name, index):
    try:
        return getattr(scope, name)[index]
    except (AttributeError, IndexError, TypeError):
        return getattr(scope, "%s[%d]" % (name, index))


class Counter:
    """A 32-bit register under a counter, with its clock gate and the checker history that follows it.

    A deposit changes the register at a gated edge, which the power and bank checkers would report, so the
    history registers they compare against get the same value in the same cycle.
    """

    def __init__(self, env, name, index, address, label):
        self.env = env
        self.name = name
        self.index = index
        self.address = address
        self.label = label
        dut = env.dut
        regs = env.regs
        if index is None:
            unit = getattr(dut.u_csr, {"hdrm_ovf": "u_hovf_count", "rel_err": "u_relerr_count",
                                       "malformed": "u_malformed_count"}[name])
            self.register = unit.q
            self.gate = unit.u_gate.en
            self.history = [(unit.u_pwr_reg_checker.state_prev, 0)]
        else:
            # queue drops, queue marks, group XOFF cycles and group overflows, one block of entries each
            queues = groups = regs.ports * regs.prios
            position = index[0] * regs.prios + index[1]
            entry = {"q_drops": 0, "q_marks": queues, "g_xoff_cycles": 2 * queues,
                     "g_hdrm_ovf": 2 * queues + groups}[name] + position
            word = generate_item(dut.u_stat.u_bank.g_flops, "g_word", entry)
            checker = dut.u_stat.u_bv_stat_checker.g_bank_flops
            self.register = word.word_q
            self.gate = word.u_gate.en
            self.history = [(generate_item(checker, "g_word", entry).word_prev, 0),
                            (checker.u_pwr_word_checker.state_prev, entry * STAT_W)]
        self.deposits = 0

    def deposit(self, value):
        env = self.env
        if int(self.gate.value):
            env.sb.error("%s: clock gate enabled in cycle %d, where the deposit was to go" % (self.label, env.edge))
        self.register.value = value
        for handle, lsb in self.history:
            if lsb == 0 and len(handle) == STAT_W:
                handle.value = value
            else:
                old = int(handle.value)
                handle.value = (old & ~(STAT_MAX << lsb)) | (value << lsb)
        env.model.preset(self.name, self.index, value)
        self.deposits += 1

    def held(self):
        return int(self.register.value)


def malformed_events(env, count):
    tickets = []
    for number in range(count):
        lane = number % 2
        if number % MALFORMED_RATE < 2:
            tickets.append(env.enqueue(0, env.rng.randrange(4), 0, 0, 0, lane=lane))
        else:
            tickets.append(env.release_fields(0, 0, 0, 0, 0, lane=lane))
    return tickets


def overflow_events(env, count):
    return [env.enqueue(OVERFLOW[0], OVERFLOW[1], DROP_QUEUE[0], DROP_QUEUE[1], env.rng.randrange(2, 64),
                        lane=number % 2) for number in range(count)]


def count_error_events(env, count):
    return [env.release_fields(EMPTY[0], EMPTY[1], 0, env.rng.randrange(env.prios), env.rng.randrange(1, 64),
                               ect=env.rng.randrange(2), lane=number % 2) for number in range(count)]


# events, reason, release error and most events per cycle
SOURCES = {
    "hdrm_ovf": (overflow_events, D["RSN_DROP_HDRM"], None, LANE_RATE),
    "q_drops": (overflow_events, D["RSN_DROP_HDRM"], None, LANE_RATE),
    "g_hdrm_ovf": (overflow_events, D["RSN_DROP_HDRM"], None, LANE_RATE),
    "rel_err": (count_error_events, None, D["RERR_COUNT"], LANE_RATE),
    "malformed": (malformed_events, None, None, MALFORMED_RATE),
}


async def hold_xoff(env, cycles):
    """One cell on the overflow group sets its XOFF, held until the given cycles are counted."""
    model = env.model
    ticket = env.enqueue(OVERFLOW[0], OVERFLOW[1], DROP_QUEUE[0], DROP_QUEUE[1], 1)
    await env.done(ticket)
    scenarios.expect_outcome(env, ticket, reason=D["RSN_ADMIT"], label="XOFF hold")
    await env.until(lambda: model.counter("g_xoff", OVERFLOW), timeout=50, what="XOFF on %s" % (OVERFLOW,))
    start = model.counted("g_xoff_cycles", OVERFLOW)
    await env.until(lambda: model.counted("g_xoff_cycles", OVERFLOW) - start >= cycles, timeout=cycles + 50,
                    what="%d XOFF cycles" % cycles)
    await env.done(env.release(ticket))
    await env.until(lambda: not model.counter("g_xoff", OVERFLOW), timeout=50, what="XOFF to clear")


async def read_exact(env, counter, label):
    """A read with the engine drained, which returns every event so far."""
    expected = env.model.unread(counter.name, counter.index)
    txn = await env.read(counter.address)
    env.check(not txn.pslverr, "%s %s: read answered pslverr" % (counter.label, label))
    env.check(txn.data == expected, "%s %s: read %#x, the model gives %#x" % (counter.label, label, txn.data,
                                                                             expected))
    return txn.data


async def drive(env, counter, count):
    """Events of the counter back to back on every lane that carries them, then a drain."""
    before = env.model.counted(counter.name, counter.index)
    if counter.name == "g_xoff_cycles":
        await hold_xoff(env, count)
        await env.drain()
        return env.model.counted(counter.name, counter.index) - before
    source, reason, error, rate = SOURCES[counter.name]
    tickets = source(env, count)
    await env.done(tickets, timeout=200 + 2 * count)
    per_edge = {}
    for ticket in tickets:
        scenarios.expect_outcome(env, ticket, reason=reason, error=error, label=counter.label)
        per_edge[ticket.accept_edge] = per_edge.get(ticket.accept_edge, 0) + 1
    await env.drain()
    busiest = max(per_edge.values())
    if count >= rate:
        env.check(busiest == rate, "%s: at most %d of %d events in one batch, %d wanted"
                  % (counter.label, busiest, count, rate))
    return env.model.counted(counter.name, counter.index) - before


async def deposit(env, counter, value):
    """Deposit with the engine idle and check that the register still holds the value a round of flushes later."""
    await env.drain()
    # a round of flushes first, so that no count is left in the accumulator under the word
    await env.cycles(env.regs.num_stat + 8)
    counter.deposit(value)
    await env.cycles(env.regs.num_stat + 8)
    held = counter.held()
    env.check(held == value, "%s: deposited %#x, the register holds %#x" % (counter.label, value, held))


async def saturate(env, counter, long_run):
    await env.drain()
    await read_exact(env, counter, "before the deposit")
    xoff = counter.name == "g_xoff_cycles"
    cases = list(SHORT_CASES) + [(5, long_run)]
    if xoff:
        # the shortest run is only known once seen, so the first one below the limit sets the others
        cases = [(XOFF_FIRST, 1), None, None, (5, long_run)]
    for number, case in enumerate(cases):
        if case is None:
            case = (shortest, 1) if number == 1 else (max(shortest - 3, 1), 1)
        headroom, events = case
        label = "from %d below the limit with %d events" % (headroom, events)
        await deposit(env, counter, STAT_MAX - headroom)
        counted = await drive(env, counter, events)
        if xoff:
            env.check(counted >= events, "%s %s: the model counted %d cycles" % (counter.label, label, counted))
            if number == 0:
                shortest = counted
            label = "from %d below the limit with %d cycles" % (headroom, counted)
        else:
            env.check(counted == events, "%s %s: the model counted %d events" % (counter.label, label, counted))
        unread = env.model.unread(counter.name, counter.index)
        env.check(unread == min(STAT_MAX - headroom + counted, STAT_MAX),
                  "model: %s %s gives %#x unread" % (counter.label, label, unread))
        value = await read_exact(env, counter, label)
        again = await read_exact(env, counter, label + ", read again")
        env.log.info("%s %s: read %#x, then %#x", counter.label, label, value, again)
    counted = await drive(env, counter, AFTER_CLEAR)
    if not xoff:
        env.check(counted == AFTER_CLEAR, "%s: the model counted %d events" % (counter.label, counted))
    value = await read_exact(env, counter, "after the clear")
    env.check(value == counted, "%s: %d events after the clear read %d" % (counter.label, counted, value))


class Cycles:
    """The model's unread range and counted events in every cycle, for the reads of one counter under traffic."""

    def __init__(self, env, counter):
        self.env = env
        self.counter = counter
        self.unread = {}
        self.counted = {}
        self.running = True
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        env = self.env
        counter = self.counter
        while self.running:
            self.unread[env.edge] = env.model.unread_range(counter.name, counter.index)
            self.counted[env.edge] = env.model.counted(counter.name, counter.index)
            await env.cycles(1)

    def stop(self):
        self.running = False

    def check(self, txn, label):
        """The value of a completed read must be what the model gives for one of the cycles of its access."""
        env = self.env
        # from the setup phase, the cycle before the setup edge, to the cycle before the completing edge
        cycles = range(txn.start_edge - 1, txn.edge)
        missing = [cycle for cycle in cycles if cycle not in self.unread]
        if missing or not cycles:
            env.sb.error("%s %s: no model range for cycles %s of the access" % (self.counter.label, label, missing))
            return
        low = min(self.unread[cycle][0] for cycle in cycles)
        high = max(self.unread[cycle][1] for cycle in cycles)
        env.check(not txn.pslverr, "%s %s: read answered pslverr" % (self.counter.label, label))
        env.check(low <= txn.data <= high, "%s %s over edges %d to %d: read %#x, the model gives %#x to %#x"
                  % (self.counter.label, label, txn.start_edge, txn.edge, txn.data, low, high))


def start_events(env, counter, cycles):
    """Events of the counter at full rate for about the given cycles, and a coroutine that waits for them."""
    if counter.name == "g_xoff_cycles":
        task = cocotb.start_soon(hold_xoff(env, cycles))

        async def finish():
            await task
        return finish()
    source, reason, error, rate = SOURCES[counter.name]
    tickets = source(env, rate * cycles)

    async def finish():
        await env.done(tickets, timeout=200 + 2 * len(tickets))
        for ticket in tickets:
            scenarios.expect_outcome(env, ticket, reason=reason, error=error, label=counter.label)
    return finish()


async def read_under_traffic(env, counter):
    """Saturated reads, each in a burst of back-to-back reads, while events of the counter keep coming.

    Events counted after the cycle at which a read cuts go to the next read, so only those counted past the
    limit before the cut of a saturated read are lost.
    """
    model = env.model
    headroom = 5
    await deposit(env, counter, STAT_MAX - headroom)
    base = model.counted(counter.name, counter.index)
    cycles = Cycles(env, counter)
    finish = start_events(env, counter, TRAFFIC_CYCLES)
    await env.until(lambda: model.unread_range(counter.name, counter.index)[0] == STAT_MAX, timeout=60,
                    what="%s to saturate" % counter.label)

    txns = []
    for burst in range(2):
        reads = [env.submit(False, counter.address) for _ in range(BURST)]
        await env.until(lambda: reads[-1].done, 20 * BURST, "reads of %s" % counter.label)
        txns += reads
        await env.cycles(10)
    await finish
    await env.drain()
    last = await env.read(counter.address)
    cycles.stop()

    for number, txn in enumerate(txns + [last]):
        cycles.check(txn, "read %d under traffic" % number)
    env.check(txns[0].data == STAT_MAX, "%s: first read under traffic %#x, the limit wanted"
              % (counter.label, txns[0].data))
    for number, txn in enumerate(txns):
        moving = cycles.counted.get(txn.edge - 1, 0) > cycles.counted.get(txn.start_edge - 1, 0)
        env.check(moving, "%s read %d: no event counted during the access, so nothing met the read"
                  % (counter.label, number))

    # reads add up to every event less those past the limit at the cut of the first read
    events = model.counted(counter.name, counter.index) - base
    read = sum(txn.data for txn in txns + [last])
    first = txns[0]
    earliest = cycles.counted[first.start_edge - 1] - base + STAT_MAX - headroom - STAT_MAX
    latest = cycles.counted[first.edge - 1] - base + STAT_MAX - headroom - STAT_MAX
    lost = STAT_MAX - headroom + events - read
    env.check(earliest <= lost <= latest, "%s: %d events past the limit lost, the first read's cut gives %d to %d"
              % (counter.label, lost, earliest, latest))
    env.log.info("%s under traffic: reads %s, %d events, %d lost", counter.label,
                 ["%#x" % txn.data for txn in txns + [last]], events, lost)
    await read_exact(env, counter, "after the reads under traffic")


async def saturation(env, part):
    regs = env.regs
    config = saturation_config(env)
    if part == "xoff":
        config.pfc[OVERFLOW[0]].update(enable=1, quanta=0x40, refresh=0)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0)
    env.check_ready_high = True
    env.check_irq_every_cycle()
    await env.write(D["REG_IRQ_ENABLE"], (1 << D["IRQ_W"]) - 1)

    if part == "errors":
        counters = [Counter(env, "hdrm_ovf", None, D["REG_HDRM_OVF_COUNT"], "HDRM_OVF_COUNT"),
                    Counter(env, "rel_err", None, D["REG_REL_ERR_COUNT"], "REL_ERR_COUNT"),
                    Counter(env, "malformed", None, D["REG_MALFORMED_COUNT"], "MALFORMED_COUNT")]
        # a few hundred cycles at the highest rate
        runs = {"hdrm_ovf": 400, "rel_err": 400, "malformed": 800}
    elif part == "traffic":
        counters = [Counter(env, "malformed", None, D["REG_MALFORMED_COUNT"], "MALFORMED_COUNT"),
                    Counter(env, "q_drops", DROP_QUEUE, regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"),
                            "Q_DROPS%s" % (DROP_QUEUE,))]
        runs = None
    elif part == "xoff":
        counters = [Counter(env, "g_xoff_cycles", OVERFLOW, regs.gstat(OVERFLOW[0], OVERFLOW[1], "XOFF_CYCLES"),
                            "G_XOFF_CYCLES%s" % (OVERFLOW,))]
        runs = {"g_xoff_cycles": XOFF_LONG}
    else:
        counters = [Counter(env, "q_drops", DROP_QUEUE, regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"),
                            "Q_DROPS%s" % (DROP_QUEUE,)),
                    Counter(env, "g_hdrm_ovf", OVERFLOW, regs.gstat(OVERFLOW[0], OVERFLOW[1], "HDRM_OVF"),
                            "G_HDRM_OVF%s" % (OVERFLOW,))]
        # enough for four flushes of the accumulator, the first of them past the limit
        flushes = 4 * half_range(regs.num_stat) + 7
        runs = {"q_drops": flushes, "g_hdrm_ovf": flushes}

    for counter in counters:
        if runs is not None:
            await saturate(env, counter, runs[counter.name])
        if part in ("traffic", "xoff"):
            await read_under_traffic(env, counter)
        env.log.info("%s: %d deposits", counter.label, counter.deposits)

    env.check_ready_high = False
    await scenarios.finish_random(env)


@cocotb.test()
async def saturation_errors(dut):
    await scenarios.run(dut, saturation, part="errors")


@cocotb.test()
async def saturation_statistics(dut):
    await scenarios.run(dut, saturation, part="statistics")


@cocotb.test()
async def saturation_traffic(dut):
    await scenarios.run(dut, saturation, part="traffic")


@cocotb.test()
async def saturation_xoff(dut):
    await scenarios.run(dut, saturation, part="xoff")


# No max runs. The max build keeps the statistics bank in an array, not in word registers with a clock gate
# and a checker history each, so Counter has no register to deposit into there.
@pytest.mark.parametrize("part, build, seed", [
    ("errors", "min", 2601), ("statistics", "min", 2602), ("errors", "default", 2603),
    ("statistics", "default", 2604), ("traffic", "min", 2605), ("xoff", "min", 2606),
    ("traffic", "default", 2607), ("xoff", "default", 2608)])
def test_saturation(part, build, seed):
    runner.run(build, "test_top_saturation", "saturation_" + part, seed)
