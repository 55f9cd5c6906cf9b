import json
import os

import cocotb
import pytest

from model.bv_model import threshold
from tb import mac, runner, scenarios
from tb.config import mutate_config, random_config
from tb.env import Transaction
from tb.regmap import D

# the all-minimum build runs about three times faster
CYCLES = {"default": 24000, "min": 40000}
PHASE = 400
CHECKPOINT = 5000
HEAVY_COMMITS = 2
LIGHT_COMMIT_GAP = (200, 1200)

# CG_FORCE writes: gap to the next write, share of short gaps, share of writes that flip the bit
WRITE_GAP = (1, 200)
SHORT_GAP = (1, 4)
SHORT_SHARE = 0.3
FLIP_SHARE = 0.75
NO_LANE0_SHARE = 0.08

# now and then a burst of flips, one per bus access, so the bit changes every other edge
BURST_SHARE = 0.05
BURST = (4, 16)

# share of predicted XOFF crossings that get a write of their own
TARGET_SHARE = 0.25

MIN_CHANGES = 50
MIN_STATE_SHARE = 0.1

# counters include batch n from edge n + 4, and X follows one edge later
LANDING = 4
XOFF_LEAD = LANDING + 1

READY_CHOICES = (0.2, 0.5, 0.8, 1.0, 1.0)

# phases with every output ready, checked once the FIFOs have drained
OPEN_SHARE = 0.25
SETTLE = 64
LATENCY = {"vrd": 5, "rsp": 7}
STALL_CHOICES = (0.0, 0.01, 0.05, 0.2)
HOLD_SHARE = 0.15

SUMMARY = "cg_toggle.json"
SEEDS = (("default", 1501), ("default", 1502), ("min", 1503))

CTRL = D["REG_CTRL"]
CG_FORCE = 1 << D["CTRL_CG_FORCE_BIT"]
COMMIT = D["REG_COMMIT"]


def bit(data):
    return 1 if data & CG_FORCE else 0


class CgToggle:
    """Writes CTRL.CG_FORCE at random edges, around commits and at predicted XOFF crossings, and keeps its own
    record of the bit from the writes that completed."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.force = 0
        self.mine = []
        self.next_write = env.edge + 1
        self.latency = 1
        self.cycles = [0, 0]
        self.writes = 0
        self.lane0_off = 0
        self.reads = 0
        self.changes = []
        self.back_to_back = 0
        self.bursts = 0
        self.last_write = None
        self.commits_queued = []
        self.commits = []
        self.around_commit = 0
        self.targets = {}
        self.targeted = 0
        self.missed = 0
        self.restore_gap = None
        self.groups = env.regs.groups()
        self.xoff = [0] * len(self.groups)
        self.predicted = [0] * len(self.groups)
        self.xoff_edges = set()
        self.active = True
        env.drive_hooks.append(self.drive)
        env.retire_hooks.append(self.retire)

    # bus access

    def _insert(self, txn):
        # ahead of everything but the accesses of this class already queued, so they keep their order
        queue = self.env.apb.queue
        mine = {id(other) for other in self.mine}
        index = 0
        while index < len(queue) and id(queue[index]) in mine:
            index += 1
        queue.insert(index, txn)
        self.mine.append(txn)

    def ctrl_write(self, flip=None, lane0=True):
        rng = self.rng
        if flip is None:
            flip = rng.random() < FLIP_SHARE
        value = self.intended() ^ int(flip)
        # reserved bits are written at random and must read back as zero
        data = (rng.getrandbits(32) & ~CG_FORCE) | (CG_FORCE if value else 0)
        strb = rng.randrange(16) | 1
        if not lane0:
            strb &= ~1
            self.lane0_off += 1
        txn = Transaction(True, CTRL, data, strb)
        self.writes += 1
        return txn

    def intended(self):
        """The bit as the writes of this class already on the bus or queued will leave it."""
        value = self.force
        mine = {id(other) for other in self.mine}
        apb = self.env.apb
        for txn in ([apb.current] if apb.current is not None else []) + list(apb.queue):
            if id(txn) in mine and txn.write and txn.strb & 1 and not txn.done:
                value = bit(txn.data)
        return value

    def ctrl_read(self):
        txn = Transaction(False, CTRL)
        self.reads += 1
        self._insert(txn)

    def commit_submitted(self):
        """Called by the environment on either side of every COMMIT it queues: maybe a CTRL write right there."""
        if not self.active or self.rng.random() >= 0.5:
            return
        txn = self.ctrl_write(flip=True)
        self.env.apb.queue.append(txn)
        self.mine.append(txn)
        self.around_commit += 1

    # per cycle

    def drive(self, edge):
        apb = self.env.apb
        if self.restore_gap is not None:
            apb.gap = self.restore_gap
            self.restore_gap = None
        if not self.active:
            return
        if edge >= self.next_write:
            if self.rng.random() < BURST_SHARE:
                for _ in range(self.rng.randint(*BURST)):
                    self._insert(self.ctrl_write(flip=True))
                self.bursts += 1
            else:
                self._insert(self.ctrl_write(lane0=self.rng.random() >= NO_LANE0_SHARE))
            low, high = SHORT_GAP if self.rng.random() < SHORT_SHARE else WRITE_GAP
            self.next_write = edge + self.rng.randint(low, high)
        target = self.targets.pop(edge, None)
        if target is not None:
            if apb.state == apb.IDLE and not apb.queue:
                self._insert(self.ctrl_write(flip=True))
                self.restore_gap = apb.gap
                apb.gap = 0.0
                self.targeted += 1
            else:
                self.missed += 1

    def retire(self, edge):
        env = self.env
        # one access completes per edge, so at most one of these
        for txn in [txn for txn in self.mine if txn.done]:
            self.mine.remove(txn)
            if txn.pslverr:
                env.sb.error("CTRL %s at edge %d answered pslverr" % ("write" if txn.write else "read", txn.edge))
                continue
            if not txn.write:
                if bit(txn.data) != self.force:
                    env.sb.error("CTRL read at edge %d shows CG_FORCE %d, the completed writes leave %d"
                                 % (txn.edge, bit(txn.data), self.force))
                continue
            self.latency = txn.edge - txn.start_edge
            if self.last_write is not None and txn.start_edge == self.last_write + 1:
                self.back_to_back += 1
            self.last_write = txn.edge
            if txn.strb & 1 and bit(txn.data) != self.force:
                self.changes.append(txn.edge)
                self.force = bit(txn.data)
        if self.active:
            self.cycles[self.force] += 1
        self._watch_xoff(edge)

    def _watch_xoff(self, edge):
        model = self.env.model
        for index, group in enumerate(self.groups):
            state = model.counter("g_xoff", group)
            if state != self.xoff[index]:
                self.xoff_edges.add(edge)
                self.xoff[index] = state
        if not self.active:
            return

        # the state equation on the counts the engine shows XOFF_LEAD edges from now, with the last applied set
        config = self.env.config
        free = max(config.shared - model.exact("sh_use_in"), 0)
        count_max = self.env.regs.cnt_mask
        crossing = False
        for index, (port, prio) in enumerate(self.groups):
            profile = config.group_profile(port, prio)
            state = self.predicted[index]
            if not (profile["lossless"] and config.pfc[port]["enable"]):
                following = 0
            else:
                shared = model.exact("g_sh", (port, prio))
                headroom = model.exact("g_hr", (port, prio))
                level = threshold(free, profile["alpha"], count_max)
                raise_xoff = headroom > 0 or (shared > 0 and shared >= level)
                clear_xoff = headroom == 0 and (shared == 0 or shared < max(level - profile["xon"], 0))
                following = 1 if (raise_xoff or (state and not clear_xoff)) else 0
            if following != state:
                crossing = True
            self.predicted[index] = following
        if crossing and self.rng.random() < TARGET_SHARE:
            # complete the write one edge before, at, or one edge after the crossing
            offset = self.rng.choice((-1, 0, 0, 1))
            start = edge + XOFF_LEAD + offset - 1 - self.latency
            if start >= edge:
                self.targets.setdefault(start, True)

    # results

    def summary(self):
        changes = self.changes
        commits = self.commits
        takes = {take.edge for take in self.env.mac.takes}

        def near(edges, distance):
            return sum(1 for change in changes if any(change + step in edges for step in range(-distance, distance + 1)))

        def near_commit(distance):
            count = 0
            for change in changes:
                if any(abs(change - commit) <= distance for commit in commits):
                    count += 1
            return count

        total = self.cycles[0] + self.cycles[1]
        return {
            "cycles": total,
            "cycles_set": self.cycles[1],
            "cycles_clear": self.cycles[0],
            "writes": self.writes,
            "changes": len(changes),
            "writes_lane0_off": self.lane0_off,
            "back_to_back": self.back_to_back,
            "bursts": self.bursts,
            "ctrl_reads": self.reads,
            "write_cycles": self.latency,
            "commits": len(commits),
            "writes_around_commits": self.around_commit,
            "changes_within_3_of_commit": near_commit(3),
            "xoff_changes": len(self.xoff_edges),
            "targeted_writes": self.targeted,
            "targets_missed": self.missed,
            "changes_at_xoff_change": near(self.xoff_edges, 0),
            "changes_within_1_of_xoff_change": near(self.xoff_edges, 1),
            "pfc_takes": len(self.env.mac.takes),
            "changes_at_pfc_take": near(takes, 0),
        }


class ToggleEnv(mac.MacEnv):
    """The MAC environment, with a CTRL write offered around every COMMIT it queues."""

    toggle = None

    def submit(self, write, address, data=0, strb=0xF):
        is_commit = write and address == COMMIT and self.toggle is not None
        if is_commit:
            self.toggle.commit_submitted()
        txn = super().submit(write, address, data, strb)
        if is_commit:
            self.toggle.commits_queued.append(txn)
            self.toggle.commit_submitted()
        return txn


def keep_lossless(config):
    """Port 0 keeps PFC and its group 0 a lossless profile, so every set can cross."""
    config.pfc[0]["enable"] = 1
    config.group_profile(0, 0)["lossless"] = 1
    return config


def light_change(rng, env):
    """Fields that the configuration rule leaves free, drawn again: profiles, curves, weight and PFC."""
    old = env.config
    fresh = random_config(rng, env.regs, lossless=True, ecn=True, pfc=True)
    new = old.copy()
    for _ in range(rng.randint(1, 4)):
        kind = rng.randrange(5)
        if kind == 0:
            index = rng.randrange(len(new.gprof))
            new.gprof[index].update({key: value for key, value in fresh.gprof[index].items() if key != "reserve"})
        elif kind == 1:
            index = rng.randrange(len(new.qprof))
            new.qprof[index].update({key: value for key, value in fresh.qprof[index].items() if key != "reserve"})
        elif kind == 2:
            index = rng.randrange(len(new.curves))
            new.curves[index] = fresh.curves[index]
        elif kind == 3:
            port = rng.randrange(env.ports)
            new.pfc[port] = fresh.pfc[port]
        else:
            new.ewma_weight = fresh.ewma_weight
    keep_lossless(new)
    assert new.obeys_rule()
    return new


class OpenOutputs:
    """Phases with every output ready, in which every request ready must stay high and every verdict and
    response must come at the latency of the specification."""

    def __init__(self, env):
        self.env = env
        self.settle_at = None
        self.marks = None
        self.phases = 0
        self.checked = {kind: 0 for kind in LATENCY}
        env.retire_hooks.append(self.retire)

    def open(self):
        self.settle_at = self.env.edge + SETTLE

    def close(self):
        env = self.env
        if self.marks is not None:
            for kind, expected in LATENCY.items():
                values = env.sb.latency[kind][self.marks[kind]:]
                self.checked[kind] += len(values)
                wrong = sorted(set(value for value in values if value != expected))
                if wrong:
                    env.sb.error("%s latency %s with every output ready since edge %d, the specification gives %d"
                                 % (kind, wrong, self.settle_at - SETTLE, expected))
        env.check_ready_high = False
        self.settle_at = None
        self.marks = None

    def retire(self, edge):
        if self.settle_at is not None and self.marks is None and edge >= self.settle_at:
            self.marks = {kind: len(self.env.sb.latency[kind]) for kind in LATENCY}
            self.env.check_ready_high = True
            self.phases += 1


def set_phase(env, rng, outputs):
    enq, rel = scenarios.PHASES[rng.randrange(len(scenarios.PHASES))]
    env.set_traffic(enq=enq, rel=rel)
    outputs.close()
    if rng.random() < OPEN_SHARE:
        for lane in env.vrd + env.rsp:
            lane.probability = 1.0
        outputs.open()
    else:
        for lane in env.vrd + env.rsp:
            lane.probability = rng.choice(READY_CHOICES)
    env.mac.stall_at_random(rng.choice(STALL_CHOICES))
    if rng.random() < HOLD_SHARE:
        env.mac.hold(rng.randrange(env.ports))


async def cg_toggle(env, cycles):
    rng = env.rng
    regs = env.regs
    config = keep_lossless(random_config(rng, regs, lossless=True, ecn=True, pfc=True))
    await env.apply(config)
    traffic = env.traffic
    traffic.keep_spare()
    # group 0 of port 0 stays lossless, so it gets a share of the traffic that lets it cross
    traffic.groups = traffic.groups + [(0, 0)] * max(1, len(traffic.groups) // 4)
    env.count_errors = 0.01
    env.malformed_releases = 0.01
    env.apb.gap = 0.3
    await env.write(D["REG_IRQ_ENABLE"], (1 << D["IRQ_W"]) - 1)

    toggle = CgToggle(env, rng)
    env.toggle = toggle
    outputs = OpenOutputs(env)
    statistics = [address for address, _, _ in regs.statistics()]
    start = env.edge
    end = start + cycles
    next_phase = start
    next_checkpoint = start + CHECKPOINT
    heavy_every = cycles // (HEAVY_COMMITS + 1)
    next_heavy = start + heavy_every
    next_light = start + rng.randint(*LIGHT_COMMIT_GAP)
    heavy = 0
    while env.edge < end:
        if env.edge >= next_phase:
            set_phase(env, rng, outputs)
            next_phase = env.edge + PHASE
        if env.edge >= next_checkpoint:
            await env.sweep()
            next_checkpoint = env.edge + CHECKPOINT
        if env.edge >= next_heavy:
            new = keep_lossless(mutate_config(rng, env.config, lossless=True, pfc=True))
            await scenarios.commit_under_traffic(env, new)
            heavy += 1
            next_heavy = env.edge + heavy_every
        elif env.edge >= next_light:
            await env.apply(light_change(rng, env))
            next_light = env.edge + rng.randint(*LIGHT_COMMIT_GAP)
        draw = rng.random()
        if draw < 0.5:
            env.submit(False, statistics[rng.randrange(len(statistics))])
        elif draw < 0.6:
            toggle.ctrl_read()
        elif draw < 0.63:
            env.submit(True, D["REG_IRQ_STATUS"], (1 << D["IRQ_W"]) - 1)
        elif draw < 0.68:
            env.submit(False, D["REG_IRQ_STATUS"])
        await env.cycles(25)

    outputs.close()
    env.mac.open()
    await scenarios.finish_random(env)
    toggle.active = False
    await env.until(lambda: not toggle.mine, 400, "the last CTRL accesses")
    toggle.ctrl_read()
    await env.until(lambda: not toggle.mine, 100, "the final CTRL read")

    toggle.commits = [txn.edge for txn in toggle.commits_queued if txn.edge is not None]
    result = toggle.summary()
    result.update(build=env.build, seed=env.seed, resizing_commits=heavy, open_phases=outputs.phases,
                  open_verdicts=outputs.checked["vrd"], open_responses=outputs.checked["rsp"])
    env.log.info("CG_FORCE toggle: %s", result)
    with open(SUMMARY, "w") as handle:
        json.dump(result, handle, indent=1, sort_keys=True)

    total = result["cycles"]
    env.check(result["changes"] >= MIN_CHANGES,
              "only %d writes changed CG_FORCE, at least %d needed" % (result["changes"], MIN_CHANGES))
    for state in ("set", "clear"):
        env.check(result["cycles_" + state] >= MIN_STATE_SHARE * total,
                  "CG_FORCE %s in %d of %d cycles" % (state, result["cycles_" + state], total))
    env.check(result["back_to_back"] > 0, "no CTRL write followed another one on the bus")
    env.check(result["changes_within_3_of_commit"] > 0, "no CG_FORCE change within 3 edges of a commit")
    env.check(result["changes_at_xoff_change"] > 0, "no CG_FORCE change at an edge where an XOFF state changes")
    env.check(result["open_verdicts"] > 0 and result["open_responses"] > 0,
              "no verdict or response in a phase with every output ready")


async def run_toggle(dut):
    env = ToggleEnv(dut)
    await env.start()
    await cg_toggle(env, int(os.environ.get("BV_CG_TOGGLE_CYCLES", CYCLES[env.build])))
    env.finish()


def _cocotb_test(name):
    async def test(dut):
        await run_toggle(dut)

    test.__name__ = test.__qualname__ = name
    return cocotb.test()(test)


for _build, _seed in SEEDS:
    globals()["cg_toggle_%d" % _seed] = _cocotb_test("cg_toggle_%d" % _seed)


@pytest.mark.parametrize("build, seed", SEEDS)
def test_cg_toggle(build, seed):
    testcase = "cg_toggle_%d" % seed
    summary = runner.BUILD_ROOT / build / "run" / ("test_top_cg_toggle.%s" % testcase) / SUMMARY
    if summary.exists():
        summary.unlink()
    runner.run(build, "test_top_cg_toggle", testcase, seed)
    assert summary.exists(), "the run wrote no %s" % summary
    result = json.loads(summary.read_text())
    print("build %s seed %d: %d cycles, CG_FORCE set in %d and clear in %d, %d writes of which %d changed it, "
          "%d back to back, %d within 3 edges of a commit, %d at an XOFF change"
          % (build, seed, result["cycles"], result["cycles_set"], result["cycles_clear"], result["writes"],
             result["changes"], result["back_to_back"], result["changes_within_3_of_commit"],
             result["changes_at_xoff_change"]))
    assert result["changes"] >= MIN_CHANGES
    assert min(result["cycles_set"], result["cycles_clear"]) >= MIN_STATE_SHARE * result["cycles"]
