import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D, RC, RO, RW
from tb.scenarios import base_config
from tb.strict import run
from test_top_apb import unlisted

FULL = 0xFFFFFFFF


async def accesses_done(env, txns, label):
    if txns:
        await env.until(lambda: all(txn.done for txn in txns), 40 * len(txns) + 200, label)


def pick_idle(rng):
    return rng.choice((0, 0, 0, 1, 2, 5))


# apb protocol

def config_for_apb(env):
    config = base_config(env)
    config.shared = env.cells // 2
    config.gprof[1].update(reserve=64)
    config.qprof[1].update(reserve=64, ecn=1)
    config.curves[0] = dict(k=[8, 16, 32, 64, 128], p=[0x1000, 0x4000, 0x8000, 0xC000], slope=[0x21] * 4)
    for port in range(env.ports):
        config.gsel[port][0] = 1
        config.qsel[port][0] = 1
    assert config.obeys_rule()
    return config


def error_addresses(env, rng):
    regs = env.regs
    rows = unlisted(env) + regs.out_of_build() + [0xFFFF, 0xFFFE, 0x8001, 0x0002]
    registers = [address for address, _, _ in regs.all_registers()]
    for _ in range(24):
        rows.append(rng.choice(registers) + rng.randrange(1, 4))
    # a register address with one more address bit set, which may alias it in a short decode
    for _ in range(48):
        rows.append(rng.choice(registers) | (1 << rng.randrange(2, 16)))
    return rows


def random_accesses(env, count, pprots):
    """Reads of every kind, writes to read-only and unlisted addresses, and shadow writes that are put back."""
    rng = env.rng
    regs = env.regs
    rows = regs.all_registers()
    errors = error_addresses(env, rng)
    plan = []
    for index in range(count):
        draw = rng.random()
        idle = pick_idle(rng)
        pprot = pprots[index % len(pprots)]
        if draw < 0.35:
            address, _, _ = rng.choice(rows)
            plan.append((False, address, 0, 0, idle, pprot))
        elif draw < 0.5:
            address = rng.choice(errors)
            write = rng.random() < 0.5
            plan.append((write, address, rng.getrandbits(32), rng.randrange(16), idle, pprot))
        elif draw < 0.65:
            read_only = [row for row in rows if row[2] in (RO, RC)]
            address, _, _ = rng.choice(read_only)
            plan.append((True, address, rng.getrandbits(32), rng.randrange(16), idle, pprot))
        elif draw < 0.8:
            address, _, _ = rng.choice([row for row in rows if row[2] == RW and row[0] >= D["REG_SHARED_POOL_SIZE"]])
            plan.append((True, address, rng.getrandbits(32), rng.randrange(16), idle, pprot))
            plan.append((False, address, 0, 0, pick_idle(rng), rng.randrange(8)))
            plan.append((True, address, env.written[address], 0xF, pick_idle(rng), rng.randrange(8)))
        elif draw < 0.9:
            address = rng.choice((D["REG_CTRL"], D["REG_IRQ_ENABLE"], D["REG_IRQ_STATUS"], D["REG_ID"],
                                  D["REG_BUILD"]))
            plan.append((True, address, rng.getrandbits(32), rng.randrange(16), idle, pprot))
            plan.append((False, address, 0, 0, pick_idle(rng), rng.randrange(8)))
        else:
            # the shadow set equals the active one here, so a commit changes nothing
            plan.append((True, D["REG_COMMIT"], rng.getrandbits(32), rng.randrange(16), idle, pprot))
    return plan


async def commit_strobes(env):
    """COMMIT follows pstrb: only a write with byte lane 0 and bit 0 set copies the shadow set."""
    config = env.config
    shared = D["REG_SHARED_POOL_SIZE"]
    seen = {}
    for strobe in range(16):
        for data in (1, 0xFFFFFF01, 0xFFFFFFFE):
            txns = [env.access(True, shared, 0, 0xF, idle=strobe & 1, pprot=strobe & 7),
                    env.access(True, D["REG_COMMIT"], data, strobe, idle=0, pprot=(strobe + 3) & 7)]
            await accesses_done(env, txns, "a commit with strobe %#x" % strobe)
            probe = await env.send(0, 1, 0, 1, 1)
            committed = probe.expected is not None and probe.expected.admit == 0
            want = bool(strobe & 1 and data & 1)
            env.check(committed == want, "model: COMMIT data %#x strobe %#x %s the shadow set"
                      % (data, strobe, "copied" if committed else "did not copy"))
            seen[(strobe, data)] = committed
            txns = [env.access(True, shared, config.shared, 0xF, idle=0),
                    env.access(True, D["REG_COMMIT"], 1, 0xF, idle=0)]
            await accesses_done(env, txns, "the pool size put back")
            if probe.admitted:
                await env.done(env.release(probe))
    return seen


async def status_strobes(env):
    """W1C and IRQ_ENABLE follow pstrb, and irq follows both in every cycle."""
    status = D["REG_IRQ_STATUS"]
    enable = D["REG_IRQ_ENABLE"]
    for strobe in range(16):
        malformed = env.enqueue(0, 0, 0, 0, 0)
        await env.done(malformed)
        await env.cycles(6)
        txns = [env.access(True, enable, env.rng.getrandbits(32), strobe, idle=0, pprot=strobe & 7),
                env.access(False, status, idle=0),
                env.access(True, status, FULL, strobe, idle=strobe % 3),
                env.access(False, status, idle=0),
                env.access(False, enable, idle=1),
                env.access(True, enable, 0x7, 0xF, idle=0),
                env.access(True, status, FULL, 0xF, idle=0)]
        await accesses_done(env, txns, "IRQ_STATUS strobe %#x" % strobe)


async def apb_protocol(env, count=900):
    rng = env.rng
    config = config_for_apb(env)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0)

    # directed strobes with the engine idle
    await commit_strobes(env)
    await status_strobes(env)

    # random accesses of every kind under traffic, with noise on the bus while psel is low
    env.traffic.keep_spare()
    env.traffic.malformed = 0.02
    env.count_errors = 0.01
    env.set_ready(vrd=0.7, rsp=0.7)
    env.set_traffic(enq=0.6, rel=0.6)
    env.apb.noise = True
    pprots = list(range(8))
    txns = []
    for write, address, data, strobe, idle, pprot in random_accesses(env, count, pprots):
        txns.append(env.access(write, address, data, strobe, idle, pprot))
    await accesses_done(env, txns, "random accesses")

    # back-to-back bursts with psel held, statistics reads among them for wait states
    statistics = [address for address, _, _ in env.regs.statistics()]
    live = [address for address, _, _ in env.regs.live_counters()]
    for burst in range(20):
        txns = []
        for _ in range(rng.randrange(4, 16)):
            draw = rng.random()
            if draw < 0.4:
                address = rng.choice(statistics)
            elif draw < 0.7:
                address = rng.choice(live)
            else:
                address = rng.choice((D["REG_IRQ_STATUS"], D["REG_ID"], D["REG_SHARED_POOL_SIZE"], 0x0024))
            txns.append(env.access(False, address, idle=0, pprot=rng.randrange(8)))
            if rng.random() < 0.2:
                txns.append(env.access(True, rng.choice(statistics), FULL, rng.randrange(16), idle=0))
        await accesses_done(env, txns, "burst %d" % burst)

    # one register read again and again with psel held, so each read meets the clear of the one before
    counters = [D["REG_MALFORMED_COUNT"], D["REG_REL_ERR_COUNT"], D["REG_IRQ_STATUS"]] + \
        [env.regs.qstat(0, queue, "DROPS") for queue in range(env.prios)]
    for address in counters:
        txns = [env.access(False, address, idle=0, pprot=index & 7) for index in range(12)]
        txns.append(env.access(True, D["REG_COMMIT"], 1, 0xF, idle=0))
        txns.append(env.access(True, D["REG_COMMIT"], 1, 0xF, idle=0))
        await accesses_done(env, txns, "repeated reads of %#06x" % address)
    env.apb.noise = False
    summary = "apb protocol: %d accesses, %d back to back with psel held, %d wait cycles, %d IRQ_STATUS reads" % (
        env.apb.setups, env.apb.back_to_back, env.apb.waits, env.status_reads)
    env.log.info(summary)
    print(summary)
    env.check(env.apb.back_to_back > 200, "only %d back-to-back accesses" % env.apb.back_to_back)
    env.check(env.apb.waits > 0, "no access took a wait state")
    await scenarios.finish_random(env)


# interrupts

SOURCES = ("hdrm_ovf", "rel_err", "malformed")


def config_for_irq(env):
    config = base_config(env)
    # a group threshold of one cell and no headroom, so a lossless packet of 2 or more cells is DROP_HDRM
    config.shared = 16
    config.hdrm = 0
    config.gprof[1].update(lossless=1, alpha=0, hdrm_limit=0)
    config.gsel[0][1] = 1
    assert config.obeys_rule()
    return config


class TimedAccess:
    """Submits an access a set number of edges after a request is accepted."""

    def __init__(self, env):
        self.env = env
        self.plans = []
        env.retire_hooks.append(self.retire)

    def arm(self, ticket, offset, txn_args):
        entry = [ticket, offset, txn_args, None]
        self.plans.append(entry)
        return entry

    def retire(self, edge):
        for entry in self.plans:
            ticket, offset, args, txn = entry
            if txn is None and ticket.accept_edge is not None and edge == ticket.accept_edge + offset:
                entry[3] = self.env.access(*args)
        self.plans = [entry for entry in self.plans if entry[3] is None]


def error_request(env, source, lane):
    if source == "hdrm_ovf":
        return env.enqueue(0, 1, 0, 2, env.rng.randrange(2, 64), lane=lane)
    if source == "malformed":
        if env.rng.random() < 0.5:
            return env.enqueue(0, env.rng.randrange(4), 0, 0, 0, lane=lane)
        return env.release_fields(0, 0, 0, 0, 0, lane=lane)
    return env.release_fields(0, 3, 0, 3, env.rng.randrange(1, 64), lane=lane)


ERROR_COUNTERS = (("REG_HDRM_OVF_COUNT", "hdrm_ovf"), ("REG_REL_ERR_COUNT", "rel_err"),
                  ("REG_MALFORMED_COUNT", "malformed"))


async def error_batches(env, rounds=24):
    """Up to four errors in one batch, counters read back to back against them, and exact after 8 idle cycles."""
    rng = env.rng
    counters = [D[name] for name, _ in ERROR_COUNTERS]
    for round_index in range(rounds):
        await env.until(env.lanes_idle, 100, "idle lanes")
        tickets = []
        for lane in (0, 1):
            kind = rng.choice(("hdrm_ovf", "malformed", None))
            if kind is not None:
                tickets.append(error_request(env, kind, lane) if kind == "hdrm_ovf"
                               else env.enqueue(0, rng.randrange(4), 0, 0, 0, lane=lane))
            kind = rng.choice(("rel_err", "malformed", None))
            if kind == "rel_err":
                tickets.append(env.release_fields(0, 3, 0, 3, rng.randrange(1, 64), lane=lane))
            elif kind == "malformed":
                tickets.append(env.release_fields(0, 0, 0, 0, 0, lane=lane))
        for ticket in tickets:
            ticket.group = tickets
        if round_index % 3 == 0:
            # reads that complete around the edge where the events are counted
            for _ in range(4):
                env.access(False, rng.choice(counters), idle=rng.randrange(2))
        await env.done(tickets)
        await accesses_done(env, list(env.apb.queue), "error counter reads")
    await env.until(lambda: env.apb.idle(), 100, "the last read")
    await env.cycles(8)
    for name, model_name in ERROR_COUNTERS:
        address = D[name]
        before = env.sb.rc_sum.get(address, 0)
        txn = await env.read(address)
        want = env.model.errors(model_name) - before
        env.check(txn.data == want, "%s read %d after 8 idle cycles, %d events not yet read" % (name, txn.data, want))


async def irq_sources(env):
    rng = env.rng
    config = config_for_irq(env)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0)
    status = D["REG_IRQ_STATUS"]
    enable = D["REG_IRQ_ENABLE"]
    timer = TimedAccess(env)
    races = {source: 0 for source in SOURCES}
    raced_with_set = {source: 0 for source in SOURCES}

    for round_index in range(6):
        for source in SOURCES:
            bit = 1 << D["IRQ_%s_BIT" % source.upper()]
            for offset in range(0, 9):
                # the enable changes now and then while a bit is set
                if rng.random() < 0.5:
                    env.access(True, enable, rng.randrange(8), rng.choice((0xF, 0x1, 0xE)), idle=rng.randrange(3))
                if round_index % 2:
                    # the bit is set by an earlier event when the write meets the next one
                    await env.done(error_request(env, source, rng.randrange(2)))
                    await env.cycles(6)
                ticket = error_request(env, source, rng.randrange(2))
                clear = bit | (rng.randrange(8) if rng.random() < 0.3 else 0)
                entry = timer.arm(ticket, offset, (True, status, clear, 0xF, 0, rng.randrange(8)))
                await env.done(ticket)
                expected = ticket.expected
                if ticket.kind == "enq":
                    want = D["RSN_MALFORMED"] if source == "malformed" else D["RSN_DROP_HDRM"]
                    scenarios.expect_outcome(env, ticket, reason=want, label="irq source %s" % source)
                else:
                    want = D["RERR_MALFORMED"] if source == "malformed" else D["RERR_COUNT"]
                    scenarios.expect_outcome(env, ticket, error=want, label="irq source %s" % source)
                await env.until(lambda: entry[3] is not None and entry[3].done, 60, "the timed W1C write")
                write = entry[3]
                if expected is not None and write.edge == ticket.accept_edge + 4:
                    races[source] += 1
                    if round_index % 2:
                        raced_with_set[source] += 1
                txns = [env.access(False, status, idle=rng.randrange(2)),
                        env.access(False, enable, idle=0)]
                if round_index % 2 == 0:
                    txns.append(env.access(True, status, FULL, 0xF, idle=rng.randrange(3)))
                await accesses_done(env, txns, "status read")
                await env.cycles(rng.randrange(0, 4))

    # events on every source at once, with the enable walked through every value
    for value in range(8):
        txns = [env.access(True, enable, value, 0xF, idle=0)]
        tickets = [error_request(env, source, lane) for lane, source in enumerate(("hdrm_ovf", "rel_err"))]
        tickets.append(error_request(env, "malformed", 0))
        await env.done(tickets)
        await env.cycles(8)
        txns.append(env.access(False, status, idle=0))
        txns.append(env.access(True, status, rng.randrange(8), 0xF, idle=rng.randrange(4)))
        txns.append(env.access(False, status, idle=0))
        await accesses_done(env, txns, "enable walk")

    await error_batches(env)

    summary = "irq: W1C races at n + 4 per source %s, %d of them with the bit already set, %d cycles checked, " \
              "irq high in %d, %d IRQ_STATUS reads" % (races, sum(raced_with_set.values()), env.irq_checked,
                                                      env.irq_high, env.status_reads)
    env.log.info(summary)
    print(summary)
    for source in SOURCES:
        env.check(races[source] >= 3, "only %d W1C writes of %s met its event" % (races[source], source))
    env.check(env.irq_high > 100, "irq high in only %d cycles" % env.irq_high)
    await env.drain()
    await scenarios.quiesce(env)


@cocotb.test()
async def apb_protocol_test(dut):
    await run(dut, apb_protocol)


@cocotb.test()
async def irq_sources_test(dut):
    await run(dut, irq_sources)


@pytest.mark.parametrize("build, seed", [("min", 2101), ("default", 2102), ("max", 2103)])
def test_apb_protocol(build, seed):
    runner.run(build, "test_top_apb_protocol", "apb_protocol_test", seed)


@pytest.mark.parametrize("build, seed", [("min", 2111), ("default", 2112)])
def test_irq_sources(build, seed):
    runner.run(build, "test_top_apb_protocol", "irq_sources_test", seed)
