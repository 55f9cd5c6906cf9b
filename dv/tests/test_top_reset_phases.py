import cocotb
import pytest
from cocotb.triggers import Timer

from tb import runner, scenarios
from tb.config import random_config
from tb.regmap import D
from tb.scenarios import base_config
from tb.strict import IrqWrites, StrictEnv

# edges from a chosen event to the assertion of rst_core_n
OFFSETS = range(0, 5)


class ResetDriver:
    """Asserts rst_core_n in the cycle of a chosen edge and releases it after a hold."""

    def __init__(self, env):
        self.env = env
        self.assert_at = None
        self.release_at = None
        self.rates = None
        self.asserts = 0
        self.releases = 0
        env.drive_hooks.append(self.drive)

    def plan(self, edge, hold):
        self.assert_at = edge
        self.release_at = edge + hold
        return self.asserts + 1

    async def asserted(self, count, timeout):
        await self.env.until(lambda: self.asserts >= count, timeout, "reset assertion")

    async def released(self, count, timeout):
        await self.env.until(lambda: self.releases >= count, timeout, "reset release")

    def drive(self, edge):
        env = self.env
        if self.assert_at is not None and edge == self.assert_at:
            env.rst_request = 0
            self.assert_at = None
            self.asserts += 1
            # random releases would be replayed with stale cells, so they stop with the reset
            self.rates = (env.enq[0].rate, env.rel[0].rate)
            env.set_traffic(rel=0.0)
        elif self.release_at is not None and edge == self.release_at and self.assert_at is None:
            env.rst_request = 1
            self.release_at = None
            self.releases += 1


async def reset_now(env, driver, hold, during=None, offset=0):
    """Reset offset edges from now, then wait for the engine to be ready and check the readiness time."""
    start = env.edge + 1 + offset
    count = driver.plan(start, hold)
    await driver.asserted(count, offset + 10)
    if during is not None:
        during()
    await driver.released(count, hold + 10)
    release = env.release_edge
    await env.wait_ready()
    ready = env.ready_edge
    limit = env.regs.num_stat + 8
    env.check(ready - release <= limit, "ready %d cycles after release, limit %d" % (ready - release, limit))
    return release, ready


def lossless_config(env):
    config = base_config(env)
    config.shared = env.cells // 4
    config.hdrm = env.cells // 8
    config.gprof[1].update(lossless=1, alpha=0, hdrm_limit=env.cells // 16, xon=4)
    config.qprof[1].update(ecn=1, ewma=1, curve=1)
    config.curves[1] = dict(k=[4, 8, 16, 32, 64], p=[0x800, 0x2000, 0x6000, 0xA000], slope=[0x22] * 4)
    for port in range(env.ports):
        config.gsel[port][1] = 1
        config.gsel[port][2] = 1
        config.qsel[port][1] = 1
        config.pfc[port].update(enable=1, quanta=0x1234 + port, refresh=30)
    assert config.obeys_rule()
    return config


async def after_reset(env, config, label):
    """Traffic again on the given configuration, then every packet out and the statistics totals."""
    await env.apply(config)
    env.set_traffic(enq=0.7, rel=0.6)
    await env.cycles(150)
    await scenarios.drain_traffic(env)
    env.set_ready(vrd=1.0, rsp=1.0)
    await scenarios.check_empty(env, label)


async def reset_phases(env):
    rng = env.rng
    driver = ResetDriver(env)
    env.set_ready(vrd=0.8, rsp=0.8)
    env.mac.stall_at_random(0.05)
    config = lossless_config(env)
    results = []
    irq_writes = IrqWrites(env)
    irq_writes.on = True
    env.traffic.malformed = 0.01

    # reset in full traffic, held for 1 to 5 cycles
    for hold in (1, 2, 5):
        await env.apply(random_config(rng, env.regs, lossless=True, pfc=True))
        env.set_traffic(enq=1.0, rel=1.0)
        await env.cycles(rng.randrange(100, 400))
        release, ready = await reset_now(env, driver, hold)
        results.append(("traffic", hold, ready - release))
        await after_reset(env, config, "after a reset in traffic")

    # reset in XOFF: groups of both lossless priorities above the threshold
    await env.apply(config)
    env.traffic.groups = [(port, prio) for port in range(env.ports) for prio in (1, 2)]
    env.set_traffic(enq=1.0, rel=0.0)
    many = min(6, len(env.traffic.groups) - 1)
    await env.until(lambda: sum(env.model.counter("g_xoff", group) for group in env.traffic.groups) >= many, 3000,
                    "groups in XOFF")
    await env.cycles(rng.randrange(1, 40))
    xoff = sum(env.model.counter("g_xoff", group) for group in env.traffic.groups)
    release, ready = await reset_now(env, driver, 3)
    results.append(("xoff", xoff, ready - release))
    env.traffic.groups = None
    await env.cycles(40)
    presented = [env.model.pfc_presented(port)[0] for port in range(env.ports)]
    env.check(not any(presented), "model: PFC request pending after the reset: %s" % presented)
    await after_reset(env, config, "after a reset in XOFF")

    irq_writes.on = False
    env.traffic.malformed = 0.0
    await env.until(lambda: env.apb.idle(), 100, "the last interrupt write")

    # reset at each edge around a commit: the master holds the access over the reset
    for offset in OFFSETS:
        other = config.copy()
        other.shared = config.shared // 2
        for address, value in other.registers().items():
            if env.written.get(address) != value:
                env.submit(True, address, value)
                env.written[address] = value
        env.set_traffic(enq=0.5, rel=0.5)
        await env.until(lambda: env.apb.idle(), 500, "shadow writes")
        commit = env.access(True, D["REG_COMMIT"], 1, 0xF, idle=0)
        release, ready = await reset_now(env, driver, 2, offset=offset)
        await env.until(lambda: commit.done, 50, "the commit held over the reset")
        env.check(commit.edge - ready <= 9, "commit held over the reset completed at edge %d, ready in cycle %d"
                  % (commit.edge, ready))
        results.append(("commit", offset, commit.edge - ready if commit.start_edge < release else None))
        await after_reset(env, config, "after a reset during a commit")

    # reset at each edge of a statistics read, which takes wait states
    for offset in OFFSETS:
        env.set_traffic(enq=0.5, rel=0.5)
        await env.cycles(50)
        address = env.regs.gstat(0, 1, "XOFF_CYCLES") if offset % 2 else D["REG_MALFORMED_COUNT"]
        read = env.access(False, address, idle=0)
        release, ready = await reset_now(env, driver, 2, offset=offset)
        await env.until(lambda: read.done, 50, "the statistics read held over the reset")
        env.check(read.edge - ready <= 9, "statistics read held over the reset completed at edge %d, ready in cycle %d"
                  % (read.edge, ready))
        results.append(("statistic", offset, read.edge - ready))
        await after_reset(env, config, "after a reset during a statistics read")

    # a second reset before the engine is ready, and an access and requests waiting through both
    held = []

    def during():
        held.append(env.access(False, D["REG_SHARED_POOL_SIZE"], idle=0))
        held.append(env.enqueue(0, 1, 0, 1, 9, lane=0))
        held.append(env.enqueue(0, 2, 0, 0, 3, lane=1))

    count = driver.plan(env.edge + 1, 4)
    await driver.asserted(count, 10)
    during()
    await driver.released(count, 10)
    # a second assertion in the middle of the bank sweep, and a third one cycle after its release
    count = driver.plan(env.edge + env.regs.num_stat // 2 + 2, 2)
    await driver.asserted(count, env.regs.num_stat + 10)
    env.check(env.ready_edge is None, "the second assertion came after the engine was ready")
    await driver.released(count, 10)
    count = driver.plan(env.edge + 1, 1)
    await driver.asserted(count, 10)
    await driver.released(count, 10)
    release = env.release_edge
    await env.wait_ready()
    ready = env.ready_edge
    env.check(ready - release <= env.regs.num_stat + 8, "ready %d cycles after the last release" % (ready - release))
    access, lane0, lane1 = held
    await env.until(lambda: access.done, 50, "the access held over two resets")
    await env.done([lane0, lane1])
    env.check(access.data == env.cells & env.regs.cnt_mask, "SHARED_POOL_SIZE read %#x after reset" % access.data)
    env.check(lane0.accept_edge == ready + 1 and lane1.accept_edge == ready + 1,
              "requests held over the resets accepted at edges %s and %s, ready in cycle %d"
              % (lane0.accept_edge, lane1.accept_edge, ready))
    results.append(("double", None, ready - release))
    env.set_traffic(enq=0.0, rel=0.0)
    await scenarios.release_all(env, [lane0, lane1])

    # accesses set up soon after the release, and at every other edge around the end of the bank sweep
    near_ready = range(env.regs.num_stat - 4, env.regs.num_stat + 14, 2)
    for offset in sorted(set(range(0, 20, 3)) | set(near_ready)):
        count = driver.plan(env.edge + 1, 2)
        await driver.released(count, 20)
        release = env.release_edge
        await env.until(lambda: env.edge >= release + offset, offset + 2, "the access offset")
        address = (D["REG_SHARED_POOL_SIZE"], D["REG_IRQ_ENABLE"], D["REG_ID"], D["REG_MALFORMED_COUNT"],
                   env.regs.gcnt(0, 1, "SHARED_USE"), 0x0024)[offset % 6]
        write = env.access(True, D["REG_IRQ_ENABLE"], 0x5, 0xF, idle=0) if offset % 2 else None
        read = env.access(False, address, idle=0)
        await env.wait_ready()
        ready = env.ready_edge
        await env.until(lambda: read.done, 60, "an access started after the release")
        first = max(ready, read.start_edge)
        env.check(read.edge - first <= 9 + (2 if write is not None else 0),
                  "access %#06x set up at edge %d completed at edge %d, ready in cycle %d"
                  % (address, read.start_edge, read.edge, ready))
        results.append(("after release", offset, read.start_edge - release, read.edge - ready))
    env.access(True, D["REG_IRQ_ENABLE"], 0, 0xF)

    await glitches(env, config, results)

    env.log.info("reset phases: %s", results)
    print("reset phases:", results)
    await after_reset(env, config, "end")
    await scenarios.quiesce(env)


class Glitch:
    """A pulse on rst_core_n inside the low phase of the clock, with no rising edge under it."""

    def __init__(self, env):
        self.env = env
        self.edges = None
        self.shape = None
        env.drive_hooks.append(self.drive)

    def arm(self, delay, width):
        self.edges = []
        self.shape = (delay, width)

    def drive(self, edge):
        edges = self.edges
        if edges is None:
            return
        env = self.env
        if not edges:
            edges.append(edge)
            cocotb.start_soon(self.pulse())
        elif len(edges) == 1:
            # the engine is in reset from the next rising edge on, so the environment counts it from here
            env.rst_driven = 0
            edges.append(edge)
        elif len(edges) == 2:
            env.rst_request = 1
            edges.append(edge)
            self.edges = None

    async def pulse(self):
        delay, width = self.shape
        await Timer(delay, unit="ps")
        self.env.dut.rst_core_n.value = 0
        await Timer(width, unit="ps")
        self.env.dut.rst_core_n.value = 1


async def glitches(env, config, results):
    glitch = Glitch(env)
    enable = D["REG_IRQ_ENABLE"]
    for delay, width in ((300, 200), (300, 600), (200, 1100)):
        await env.apply(config)
        env.access(True, enable, 0x7)
        env.set_traffic(enq=0.8, rel=0.3)
        env.traffic.malformed = 0.05
        await env.cycles(200)
        env.set_traffic(enq=0.0, rel=0.0)
        env.traffic.malformed = 0.0
        env.set_ready(vrd=1.0, rsp=1.0)
        await env.until(lambda: env.lanes_idle() and env.sb.pending() == 0 and env.apb.idle(), 500, "idle lanes")
        await env.cycles(10)
        irq = env.model.irq()
        glitch.arm(delay, width)
        await env.until(lambda: glitch.edges is None, 10, "the glitch")
        await env.wait_ready()
        results.append(("glitch", width, irq, env.ready_edge - env.release_edge))
        values = await env.sweep()
        env.conservation(values, "after a reset glitch")
        held = sum(value for key, value in values.items() if key[0] != "q_ewma")
        env.check(held == 0, "counters hold %d after a reset glitch" % held)
        env.set_ready(vrd=0.8, rsp=0.8)


@cocotb.test()
async def reset_phases_test(dut):
    env = StrictEnv(dut)
    await env.start()
    await reset_phases(env)
    env.finish()


@pytest.mark.parametrize("build, seed", [("min", 2201), ("max", 2202)])
def test_reset_phases(build, seed):
    runner.run(build, "test_top_reset_phases", "reset_phases_test", seed)
