import cocotb
import pytest

from model import EnqOp, RelOp

from tb import mac, runner, scenarios
from tb.env import Ticket
from tb.regmap import D
from tb.scenarios import base_config
from tb.scoreboard import ReadWindow
from tb.traffic import Packet

# most events that reach one statistic in a cycle
EVENT_RATE = 2
# builds with more entries take one gap only, as every gap costs num_stat reads
SWEEP_ALL_GAPS = 16
BURST_CYCLES = 20000
BURST_HOT = 0.15

# one group per role, every build has priorities 0 to 3 on port 0
MARKED = (0, 0)
OVERFLOW = (0, 2)
PAUSED = (0, 3)
DROP_QUEUE = (0, 1)
# holds nothing, so every release charged to it answers COUNT
EMPTY = (0, 1)
DROP_RESERVE = 32


def half_range(num_stat):
    """H of the accumulator width rule in the marking and statistics units: ACC_W = clog2(r * P + 1) + 1."""
    period = num_stat + (num_stat + 1) // 2
    width = (EVENT_RATE * period).bit_length() + 1
    return 1 << (width - 1)


def flush_config(env):
    """Queue 0 marks every release, group 2 overflows its zero headroom limit, group 3 sits in XOFF."""
    config = base_config(env)
    config.shared = 0
    config.hdrm = 16
    config.gprof[0].update(reserve=env.cells // 4, lossless=0)
    config.gprof[1].update(reserve=0, lossless=1, alpha=0, hdrm_limit=0)
    config.gprof[2].update(reserve=0, lossless=1, alpha=0, hdrm_limit=8)
    config.gprof[3].update(reserve=0, lossless=0)
    config.qprof[0].update(reserve=env.cells // 2, ecn=1, curve=0)
    # packets up to the reserve fail only the pool check, longer ones the queue threshold
    config.qprof[1].update(reserve=DROP_RESERVE)
    config.curves[0] = dict(k=[0] * 5, p=[0] * 4, slope=[0] * 4)
    for port in range(env.ports):
        config.gsel[port] = [3] * env.prios
        config.qsel[port] = [1] * env.prios
    config.gsel[MARKED[0]][MARKED[1]] = 0
    config.gsel[OVERFLOW[0]][OVERFLOW[1]] = 1
    config.gsel[PAUSED[0]][PAUSED[1]] = 2
    config.qsel[MARKED[0]][MARKED[1]] = 0
    config.pfc[PAUSED[0]].update(enable=1, quanta=0x40, refresh=0)
    assert config.obeys_rule()
    return config


class Sources:
    """Request sources of the four lanes, switched between marking and overflow traffic."""

    def __init__(self, env):
        self.env = env
        self.mode = None
        self.rng = env.rng
        self.saved = [lane.source for lane in env.rel]
        for lane in env.enq:
            lane.source = self.enqueue

    def errors(self, on):
        """COUNT and MALFORMED releases on both release lanes, or the testbench's own releases."""
        for lane, saved in zip(self.env.rel, self.saved):
            lane.source = self.release if on else saved

    def release(self, lane):
        rng = self.rng
        length = 0 if rng.random() < 0.3 else rng.randrange(1, 64)
        fields = (EMPTY[0], EMPTY[1], rng.randrange(self.env.ports), rng.randrange(self.env.prios), length,
                  rng.randrange(2))
        op = RelOp(*fields, self.env.next_tag())
        return Ticket("rel", op, Packet(*fields, -1), False)

    def enqueue(self, lane):
        if self.mode == "mark":
            fields = (MARKED[0], MARKED[1], MARKED[0], MARKED[1], 1, 1)
        elif self.mode == "drops" and self.rng.random() < 0.7:
            # lossy, with no shared pool: DROP_POOL within the queue reserve, DROP_THRESH past it
            fields = (EMPTY[0], EMPTY[1], DROP_QUEUE[0], DROP_QUEUE[1], self.rng.randrange(1, 64), 0)
        elif self.mode == "errors" and self.rng.random() < 0.5:
            fields = (OVERFLOW[0], OVERFLOW[1], DROP_QUEUE[0], DROP_QUEUE[1], 0, 0)
        else:
            fields = (OVERFLOW[0], OVERFLOW[1], DROP_QUEUE[0], DROP_QUEUE[1], self.rng.randrange(1, 64), 0)
        op = EnqOp(*fields[:5], self.env.next_tag())
        return Ticket("enq", op, Packet(*fields, op.tag), False)


async def sweep_entry(env, address, rate, label):
    """Reads of one entry at gaps that walk its flush through every offset from the read, traffic running."""
    num_stat = env.regs.num_stat
    earliest = -(-half_range(num_stat) // rate)
    # an even gap moves the flush pointer by an odd number of entries from one read to the next, so the
    # reads of one gap meet every position of the pointer in num_stat reads
    gaps = [gap for gap in range(earliest, earliest + num_stat + 4) if gap % 2 == 0]
    if num_stat > SWEEP_ALL_GAPS:
        # one gap from the middle of the round, where a flush falls on the cycle before the read once per
        # num_stat reads
        gaps = [gaps[len(gaps) // 2]]
    reads = [env.submit(False, address)]
    await env.until(lambda: reads[0].done, 50, "first read of %s" % label)
    target = env.edge
    for gap in gaps:
        for _ in range(num_stat):
            target += gap
            await env.until(lambda: env.edge >= target, gap + 2, "gap before a read")
            reads.append(env.submit(False, address))
    await env.until(lambda: reads[-1].done, 50, "last read of %s" % label)
    env.log.info("%s: %d reads at gaps %d to %d, %d returned events", label, len(reads), gaps[0], gaps[-1],
                 sum(1 for txn in reads if txn.data))
    return reads


async def flush_phases(env, part):
    regs = env.regs
    config = flush_config(env)
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0)
    env.check_ready_high = True
    env.mac.open()

    # one cell in headroom keeps group 3 in XOFF for the whole test
    held = await env.send(PAUSED[0], PAUSED[1], DROP_QUEUE[0], DROP_QUEUE[1], 1)
    env.check(held.admitted, "headroom packet of group %s not admitted" % (PAUSED,))
    # kept out of the buffer, so the random releases below never return it
    env.buffer.take(held.packet)
    await env.cycles(8)
    env.check(env.model.counter("g_xoff", PAUSED) == 1, "group %s not in XOFF with a cell in headroom" % (PAUSED,))

    targets = {
        regs.qstat(MARKED[0], MARKED[1], "MARKS"): ("q_marks", MARKED),
        regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"): ("q_drops", DROP_QUEUE),
        regs.gstat(OVERFLOW[0], OVERFLOW[1], "HDRM_OVF"): ("g_hdrm_ovf", OVERFLOW),
        regs.gstat(PAUSED[0], PAUSED[1], "XOFF_CYCLES"): ("g_xoff_cycles", PAUSED),
        D["REG_HDRM_OVF_COUNT"]: ("hdrm_ovf", None),
        D["REG_REL_ERR_COUNT"]: ("rel_err", None),
        D["REG_MALFORMED_COUNT"]: ("malformed", None),
    }
    if part == "burst":
        targets = {address: (name, index) for address, name, index in regs.statistics()}
    window = ReadWindow(env, targets)
    sources = Sources(env)

    if part == "marks":
        # two marks per cycle: every admitted cell of queue 0 is released with ect set at the next chance
        sources.mode = "mark"
        env.set_traffic(enq=1.0, rel=1.0)
        await env.cycles(40)
        before = env.model.stat("q_marks", MARKED)
        start = env.edge
        await sweep_entry(env, regs.qstat(MARKED[0], MARKED[1], "MARKS"), EVENT_RATE, "Q_MARKS%s" % (MARKED,))
        marks = env.model.stat("q_marks", MARKED) - before
        env.check(marks >= 1.9 * (env.edge - start), "only %d marks in %d cycles" % (marks, env.edge - start))
        env.set_traffic(enq=0.0)
        await env.until(lambda: env.buffer.packets == 0 and env.lanes_idle() and env.sb.pending() == 0, 2000,
                        "marked packets to drain")
        env.set_traffic(rel=0.0)
    elif part == "burst":
        # statistics reads back to back, each issued as soon as the last one completes, so the flush pointer
        # waits behind an APB read in every fourth cycle while three entries fill at full rate. The hot entries
        # are read seldom enough to reach their flush level between reads.
        sources.mode = "overflow"
        env.set_traffic(enq=1.0)
        hot = [regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"), regs.gstat(OVERFLOW[0], OVERFLOW[1], "HDRM_OVF"),
               regs.gstat(PAUSED[0], PAUSED[1], "XOFF_CYCLES"), D["REG_HDRM_OVF_COUNT"]]
        cold = [address for address in targets if address not in hot]
        end = env.edge + BURST_CYCLES
        while env.edge < end:
            while len(env.apb.queue) < 2:
                env.submit(False, env.rng.choice(hot) if env.rng.random() < BURST_HOT else env.rng.choice(cold))
            await env.cycles(2)
        env.set_traffic(enq=0.0)
    elif part == "drops":
        # two drops per cycle on one queue, of all three reasons
        sources.mode = "drops"
        env.set_traffic(enq=1.0)
        await env.cycles(20)
        await sweep_entry(env, regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"), EVENT_RATE,
                          "Q_DROPS%s" % (DROP_QUEUE,))
        env.set_traffic(enq=0.0)
        reasons = {key[1] for key in env.sb.outcomes if key[0] == "vrd"}
        for name in ("RSN_DROP_THRESH", "RSN_DROP_POOL", "RSN_DROP_HDRM"):
            env.check(D[name] in reasons, "no verdict %s in the drop sweep" % name)
    elif part == "errors":
        # every error kind on all four lanes in bursts, with the interrupt enabled and cleared at random
        sources.mode = "errors"
        env.check_irq_every_cycle()
        await env.write(D["REG_IRQ_ENABLE"], (1 << D["IRQ_W"]) - 1)
        bursts = env.rng
        end = env.edge + 20000
        while env.edge < end:
            on = bursts.random() < 0.6
            sources.errors(on)
            env.set_traffic(enq=1.0 if on else 0.0, rel=1.0 if on else 0.0)
            stop = env.edge + bursts.randrange(10, 300)
            while env.edge < stop:
                choice = bursts.random()
                if choice < 0.4:
                    env.submit(True, D["REG_IRQ_STATUS"], bursts.randrange(1 << D["IRQ_W"]))
                elif choice < 0.6:
                    env.submit(False, D["REG_IRQ_STATUS"])
                elif choice < 0.7:
                    env.submit(True, D["REG_IRQ_ENABLE"], bursts.randrange(1 << D["IRQ_W"]))
                else:
                    address = bursts.choice((D["REG_REL_ERR_COUNT"], D["REG_MALFORMED_COUNT"],
                                             D["REG_HDRM_OVF_COUNT"]))
                    env.submit(False, address)
                await env.cycles(bursts.choice((1, 2, 3, 5, 8, 20)))
        sources.errors(False)
        env.set_traffic(enq=0.0, rel=0.0)
        await env.drain()
        summary = "interrupt pin: %d cycles compared, %d high, %d rises, %d falls" % (
            env.irq_checked, env.irq_high, env.irq_rises, env.irq_falls)
        env.log.info(summary)
        print(summary)
        env.check(env.irq_rises > 10 and env.irq_falls > 10, "the interrupt pin rose %d and fell %d times only"
                  % (env.irq_rises, env.irq_falls))
    else:
        # two overflows per cycle, each counted in Q_DROPS, G_HDRM_OVF and HDRM_OVF_COUNT
        sources.mode = "overflow"
        env.set_traffic(enq=1.0)
        await env.cycles(20)
        await sweep_entry(env, regs.qstat(DROP_QUEUE[0], DROP_QUEUE[1], "DROPS"), EVENT_RATE,
                          "Q_DROPS%s" % (DROP_QUEUE,))
        # the larger builds stop at one entry, for time
        if regs.num_stat <= SWEEP_ALL_GAPS:
            for address in (regs.gstat(OVERFLOW[0], OVERFLOW[1], "HDRM_OVF"), D["REG_HDRM_OVF_COUNT"]):
                await sweep_entry(env, address, EVENT_RATE, "%s%s" % targets[address])
            # one XOFF cycle per cycle
            await sweep_entry(env, regs.gstat(PAUSED[0], PAUSED[1], "XOFF_CYCLES"), 1,
                              "G_XOFF_CYCLES%s" % (PAUSED,))
        env.set_traffic(enq=0.0)

    await env.drain()
    env.check_ready_high = False
    env.buffer.store(held.packet)
    summary = "statistics flush (%s): %d watched reads, %d with events" % (part, window.reads, window.nonzero)
    env.log.info(summary)
    print(summary)
    env.check(window.reads > 0, "no watched read completed")
    await scenarios.finish_random(env)


@cocotb.test()
async def stat_flush_overflow(dut):
    await mac.run(dut, flush_phases, part="overflow")


@cocotb.test()
async def stat_flush_marks(dut):
    await mac.run(dut, flush_phases, part="marks")


@cocotb.test()
async def stat_flush_burst(dut):
    await mac.run(dut, flush_phases, part="burst")


@cocotb.test()
async def stat_flush_drops(dut):
    await mac.run(dut, flush_phases, part="drops")


@cocotb.test()
async def stat_flush_errors(dut):
    await mac.run(dut, flush_phases, part="errors")


@pytest.mark.parametrize("part, build, seed", [
    ("overflow", "min", 1101), ("marks", "min", 1102), ("errors", "min", 1103), ("overflow", "default", 1104),
    ("drops", "min", 1105), ("burst", "min", 1106)])
def test_stat_flush(part, build, seed):
    runner.run(build, "test_top_stat_flush", "stat_flush_" + part, seed)
