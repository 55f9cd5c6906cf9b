import cocotb
import pytest

from tb import runner, scenarios
from tb.scenarios import base_config
from tb.strict import BackgroundReads, IrqWrites, StrictEnv

REFRESH = 40


def lossy(port, prio):
    # a different pair of lossy priorities on each port, so every priority index is lossless somewhere
    return (prio + port) % 4 == 3


def ports_config(env):
    config = base_config(env)
    cells = env.cells
    config.shared = 2048
    config.hdrm = cells // 8
    config.gprof[1].update(lossless=1, alpha=0, hdrm_limit=512, xon=8)
    config.gprof[2].update(lossless=1, alpha=2, hdrm_limit=256, xon=64)
    config.gprof[3].update(lossless=0, alpha=1)
    for port in range(env.ports):
        for prio in range(env.prios):
            config.gsel[port][prio] = 0 if lossy(port, prio) else 1 + (prio + port) % 2
        # every port refreshes at one interval, so timers taken at one edge expire together
        refresh = 0 if port % 4 == 3 else REFRESH
        config.pfc[port].update(enable=1, quanta=0x100 * (port + 1) + port, refresh=refresh)
    assert config.obeys_rule()
    return config


class Watch:
    """Counts edges where several groups change XOFF together and where refreshes of several groups fall due."""

    def __init__(self, env):
        self.env = env
        model = env.model
        self.state = list(model._xoff_state)
        self.pending = list(model._pending)
        self.together = 0
        self.ports_together = 0
        self.largest = 0
        self.refresh_together = 0
        self.changes = 0
        env.retire_hooks.append(self.retire)

    def retire(self, edge):
        model = self.env.model
        if self.env.rst_at_edge == 0:
            return
        state = model._xoff_state
        pending = model._pending
        changed = [group for group, (old, new) in enumerate(zip(self.state, state)) if old != new]
        refreshed = [group for group in range(len(state))
                     if pending[group] and not self.pending[group] and state[group] and group not in changed]
        self.changes += len(changed)
        if len(changed) >= 3:
            self.together += 1
        ports = {group // self.env.prios for group in changed}
        if len(ports) >= 2:
            self.ports_together += 1
        self.largest = max(self.largest, len(changed))
        if len(refreshed) >= 3:
            self.refresh_together += 1
        self.state = list(state)
        self.pending = list(pending)


def lossless_groups(env, config):
    return [(port, prio) for port in range(env.ports) for prio in range(env.prios)
            if config.gprof[config.gsel[port][prio]]["lossless"]]


async def pfc_ports(env, rounds=8):
    rng = env.rng
    config = ports_config(env)
    await env.apply(config)
    watch = Watch(env)
    statistics = [address for address, name, _ in env.regs.statistics() if name in ("g_xoff_cycles", "q_drops")]
    reads = BackgroundReads(env, statistics)
    irq_writes = IrqWrites(env)
    irq_writes.on = True
    env.traffic.malformed = 0.0
    env.traffic.hot = 0.6
    env.set_ready(vrd=0.9, rsp=0.9)
    moves = 0

    frame_stalls = env.mac.ready_mask
    toggling = {"probability": 0.5}

    def toggling_mask(cycle):
        # ready of each port drawn anew in every cycle, without the MAC's whole-frame stalls
        mask = 0
        for port in range(env.ports):
            if rng.random() < toggling["probability"]:
                mask |= 1 << port
        return mask

    for round_index in range(rounds):
        # fill: many groups on every port cross the falling thresholds together
        env.mac.stall_at_random(0.02 + 0.1 * round_index)
        # every other round, the readies toggle cycle by cycle instead
        env.mac.ready_mask = toggling_mask if round_index % 2 else frame_stalls
        toggling["probability"] = 0.3 + 0.1 * round_index
        env.traffic.groups = lossless_groups(env, config)
        env.set_traffic(enq=1.0, rel=0.1)
        reads.on = True
        await env.cycles(250)

        # hold: refresh timers run down while some streams stall and one is held
        held = rng.randrange(env.ports)
        env.mac.hold(held)
        env.set_traffic(enq=0.0, rel=0.0)
        await env.cycles(2 * REFRESH + rng.randrange(10))
        env.mac.stall_at_random(0.3, held)

        reads.on = False

        # commits in XOFF: priorities moved between lossy and lossless, ports disabled, quanta and refresh changed
        moved = config.copy()
        in_xoff = [group for group in lossless_groups(env, config) if env.model.counter("g_xoff", group)]
        for port, prio in rng.sample(in_xoff, min(len(in_xoff), 6)):
            moved.gsel[port][prio] = 3 if round_index % 2 == 0 else 0
            moves += 1
        moved.gprof[2]["lossless"] = round_index % 2
        for port in rng.sample(range(env.ports), min(2, env.ports - 1)):
            moved.pfc[port]["enable"] = 0
        for port in range(env.ports):
            moved.pfc[port]["quanta"] = rng.randrange(0x10000)
            moved.pfc[port]["refresh"] = rng.choice((0, 1, 2, REFRESH))
        env.set_traffic(enq=0.5, rel=0.2)
        await env.apply(moved)
        await env.cycles(120)
        await env.apply(config)
        await env.cycles(60)

        # drain: the thresholds rise for every group at once and many return to XON together
        env.set_traffic(enq=0.0, rel=1.0)
        await env.cycles(400)

    env.mac.ready_mask = frame_stalls
    env.traffic.groups = None
    irq_writes.on = False
    summary = ("pfc ports: %d XOFF changes, %d edges with 3 or more together (largest %d), %d with changes on 2 "
               "or more ports, %d edges with 3 or more refreshes due, %d priorities moved in XOFF, %d takes, "
               "%d statistics reads in XOFF, longest %d cycles, %d interrupt writes, irq high in %d cycles"
               % (watch.changes, watch.together, watch.largest, watch.ports_together, watch.refresh_together,
                  moves, len(env.mac.takes), reads.count, reads.longest, irq_writes.count, env.irq_high))
    env.log.info(summary)
    print(summary)
    env.check(watch.together >= 5, "only %d edges with 3 or more XOFF changes" % watch.together)
    env.check(env.ports == 1 or watch.ports_together >= 5, "only %d edges with XOFF changes on 2 or more ports" % watch.ports_together)
    env.check(watch.refresh_together >= 3, "only %d edges with 3 or more refreshes due" % watch.refresh_together)
    env.check(env.irq_high > 100, "irq high in only %d cycles" % env.irq_high)
    env.check(moves >= rounds, "only %d priorities moved while in XOFF" % moves)
    env.mac.open()
    await scenarios.finish_random(env)


@cocotb.test()
async def pfc_ports_test(dut):
    env = StrictEnv(dut)
    await env.start()
    await pfc_ports(env)
    env.finish()


@pytest.mark.parametrize("build, seed", [("max", 2301), ("min", 2302)])
def test_pfc_ports(build, seed):
    runner.run(build, "test_top_pfc_ports", "pfc_ports_test", seed)
