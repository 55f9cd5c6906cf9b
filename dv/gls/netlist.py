import json
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tb import mac, scenarios
from tb.config import Config
from tb.env import CLOCK_PS
from tb.regmap import D, RegMap

# outputs that must never be X or Z once reset is released
READIES = ("enq0_ready", "enq1_ready", "rel0_ready", "rel1_ready")
VALIDS = ("vrd0_valid", "vrd1_valid", "rsp0_valid", "rsp1_valid", "pfc_valid")
CONTROL = READIES + VALIDS + ("pready", "pslverr", "irq")

# payloads that must be known while their valid is high
PAYLOADS = {
    "vrd0_valid": ("vrd0_tag", "vrd0_admit", "vrd0_reason"),
    "vrd1_valid": ("vrd1_tag", "vrd1_admit", "vrd1_reason"),
    "rsp0_valid": ("rsp0_tag", "rsp0_mark", "rsp0_error"),
    "rsp1_valid": ("rsp1_tag", "rsp1_mark", "rsp1_error"),
    "pfc_valid": ("pfc_class_en", "pfc_quanta"),
}

RESET_CYCLES = 8
AFTER_READY = 200

# lossless group (0, 3) with alpha 1/16, so 40 then 20 cells cross the threshold of 940 free cells
GROUP = (0, 3)
QUEUE = (0, 0)
QUANTA = 0x1234
RANDOM_CYCLES = 1500


def known(handle):
    return handle.value.is_resolvable


def unknown_outputs(dut, names):
    return [name for name in names if not known(getattr(dut, name))]


def write_result(name, values):
    path = os.environ.get("BV_GLS_OUT")
    if path:
        Path(path, name + ".json").write_text(json.dumps(values, indent=2) + "\n")


# start from X

def state_bits():
    """Values of every flop and latch state net of the netlist, as the probe module gathers them."""
    probe = cocotb.tops["bv_gls_probe"]
    text = str(probe.state.value)
    names = [tuple(entry) for entry in json.loads(Path(os.environ["BV_GLS_STATE"]).read_text())]
    if len(text) != len(names):
        raise AssertionError("probe has %d state bits, the netlist %d" % (len(text), len(names)))
    # the probe vector is declared [N-1:0], so its string starts with the last bit
    return dict(zip(reversed(names), text))


@cocotb.test()
async def from_x(dut):
    errors = []
    regs = RegMap(int(os.environ["BV_NUM_PORTS"]), int(os.environ["BV_NUM_PRIOS"]), int(os.environ["BV_NUM_CELLS"]))
    ready_limit = regs.num_stat + 8

    # nothing driven and no clock edge yet, so every flop and latch must still be X
    start = state_bits()
    defined = sorted(name for (name, _), bit in start.items() if bit not in "xX")
    if defined:
        errors.append("%d of %d state bits not X at time 0, first %s" % (len(defined), len(start), defined[:5]))

    # inputs known, reset asserted, then the clock
    for name in ("enq0_valid", "enq1_valid", "rel0_valid", "rel1_valid", "psel", "penable", "pwrite"):
        getattr(dut, name).value = 0
    for prefix in ("enq0_", "enq1_", "rel0_", "rel1_"):
        for field in ("in_port", "prio", "out_port", "queue", "len", "tag"):
            getattr(dut, prefix + field).value = 0
    dut.rel0_ect.value = 0
    dut.rel1_ect.value = 0
    for name in ("vrd0_ready", "vrd1_ready", "rsp0_ready", "rsp1_ready"):
        getattr(dut, name).value = 1
    dut.pfc_ready.value = (1 << regs.ports) - 1
    for name in ("paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, name).value = 0
    dut.rst_core_n.value = 0
    Clock(dut.clk_core, CLOCK_PS, unit="ps").start(start_high=False)

    # reset held with the clock running
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk_core)
        await ReadOnly()
        high = [name for name in READIES + VALIDS + ("pready",) if not known(getattr(dut, name))
                or int(getattr(dut, name).value)]
        if high:
            errors.append("cycle %d of reset: %s not low" % (cycle, ", ".join(high)))
    await FallingEdge(dut.clk_core)
    dut.rst_core_n.value = 1

    # every control output known from the release on
    ready_cycle = {}
    cycle = 0
    first_unknown = None
    while cycle < ready_limit + AFTER_READY:
        await ReadOnly()
        bad = unknown_outputs(dut, CONTROL)
        if bad and first_unknown is None:
            first_unknown = (cycle, bad)
        if bad:
            errors.append("cycle %d after release: %s not known" % (cycle, ", ".join(bad)))
        for name in READIES:
            if name not in ready_cycle and known(getattr(dut, name)) and int(getattr(dut, name).value):
                ready_cycle[name] = cycle
        valids = [name for name in VALIDS if known(getattr(dut, name)) and int(getattr(dut, name).value)]
        if valids:
            errors.append("cycle %d after release: %s high with no request offered" % (cycle, ", ".join(valids)))
        await FallingEdge(dut.clk_core)
        cycle += 1

    # cycle 0 is the falling edge where rst_core_n rises, so cycle n is n edges after the release
    first_ready = min(ready_cycle.values()) if ready_cycle else None
    for name in READIES:
        if name not in ready_cycle:
            errors.append("%s never rose within %d cycles of the release" % (name, cycle))
        elif ready_cycle[name] > ready_limit:
            errors.append("%s rose %d cycles after the release, the specification's limit is %d"
                          % (name, ready_cycle[name], ready_limit))
    end = state_bits()
    still_x = {}
    still_x_kinds = {}
    for (name, kind), bit in end.items():
        if bit in "xXzZ":
            scope = name.split(".", 1)[0] if "." in name.split("/", 1)[0] else "(top)"
            still_x[scope] = still_x.get(scope, 0) + 1
            still_x_kinds[kind] = still_x_kinds.get(kind, 0) + 1
    result = {
        "state_bits": len(start),
        "state_bits_x_at_start": len(start) - len(defined),
        "reset_cycles": RESET_CYCLES,
        "checked_cycles": cycle,
        "first_ready_cycle": first_ready,
        "ready_cycle": ready_cycle,
        "ready_limit": ready_limit,
        "first_unknown": first_unknown,
        "state_bits_x_at_end": sum(still_x.values()),
        "state_bits_x_at_end_by_scope": still_x,
        "state_bits_x_at_end_by_cell": still_x_kinds,
        "errors": errors,
    }
    write_result("from_x", result)
    cocotb.log.info("from X: %s", json.dumps(result))
    if errors:
        raise AssertionError("%d check(s) failed, first: %s" % (len(errors), "; ".join(errors[:6])))


# traffic on the netlist

class Watch:
    """Per-cycle checks that the scoreboard cannot make on a netlist: known outputs and the lanes used."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.control = [(name, getattr(dut, name)) for name in CONTROL]
        self.payloads = {name: [(field, getattr(dut, field)) for field in fields] for name, fields in PAYLOADS.items()}
        self.prdata = dut.prdata
        self.accepts = {"enq0": 0, "enq1": 0, "rel0": 0, "rel1": 0}
        self.takes = {"vrd0": 0, "vrd1": 0, "rsp0": 0, "rsp1": 0}
        self.cycles = 0
        env.sample_hooks.append(self.sample)
        env.retire_hooks.append(self.retire)

    def sample(self, cycle):
        env = self.env
        self.cycles += 1
        for name, handle in self.control:
            value = handle.value
            if not value.is_resolvable:
                env.sb.error("cycle %d: %s is %s" % (cycle, name, value))
                continue
            if int(value) and name in self.payloads:
                for field, payload in self.payloads[name]:
                    if not payload.value.is_resolvable:
                        env.sb.error("cycle %d: %s is %s while %s is high" % (cycle, field, payload.value, name))
        txn = env.apb.current
        if txn is not None and not txn.write and env.apb.completed is txn and not self.prdata.value.is_resolvable:
            env.sb.error("cycle %d: prdata is %s at the end of a read" % (cycle, self.prdata.value))

    def retire(self, edge):
        for lane in self.env.enq + self.env.rel:
            if lane.accept is not None:
                self.accepts["%s%d" % (lane.kind, lane.lane)] += 1
        for lane in self.env.vrd + self.env.rsp:
            if lane.take is not None:
                self.takes["%s%d" % (lane.kind, lane.lane)] += 1


def pfc_config(env):
    config = Config(env.regs)
    config.shared = 1000
    config.hdrm = 200
    config.gprof[1].update(alpha=0, lossless=1, hdrm_limit=200, xon=10)
    config.gsel[GROUP[0]][GROUP[1]] = 1
    config.pfc[GROUP[0]].update(enable=1, quanta=QUANTA, refresh=0)
    return config


def takes_since(env, edge):
    return [take for take in env.mac.takes if take.edge > edge and take.port == GROUP[0]]


def xoff_take(take):
    return take.classes >> GROUP[1] & 1 and take.quanta[GROUP[1]] == QUANTA


def xon_take(take):
    return take.classes >> GROUP[1] & 1 and take.quanta[GROUP[1]] == 0


async def exchange(env):
    watch = Watch(env)

    # configuration commit and read-back
    config = pfc_config(env)
    commit = await env.apply(config)
    env.check(commit is not None and commit.done and not commit.pslverr, "configuration commit did not complete")
    readback = [D["REG_SHARED_POOL_SIZE"], D["REG_HDRM_POOL_SIZE"], env.regs.gprof(1, "CTRL"),
                env.regs.gprof(1, "XON_OFFSET"), env.regs.gsel(GROUP[0]), env.regs.pfc(GROUP[0], "CTRL"),
                env.regs.pfc(GROUP[0], "QUANTA")]
    for address in readback:
        await env.read(address)

    # one enqueue on each lane takes the group over its threshold
    mark = env.edge
    first = await env.send(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 40, lane=0)
    second = await env.send(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 20, lane=1)
    await env.until(lambda: env.model.counter("g_xoff", GROUP) == 1, 20, "XOFF in the model")
    await env.until(lambda: any(xoff_take(take) for take in takes_since(env, mark)), 200, "the XOFF take")
    state = await env.read(env.regs.gcnt(GROUP[0], GROUP[1], "STATE"))
    env.check(state.data >> D["GSTATE_XOFF_BIT"] & 1, "GCNT_STATE.XOFF clear while the group is in XOFF")

    # both releases at one edge, then XON
    releases = env.batch(rel=[first.packet, second.packet])
    await env.done(releases)
    await env.until(lambda: any(xon_take(take) for take in takes_since(env, mark)), 200, "the XON take")
    takes = takes_since(env, mark)
    env.check(len(takes) == 2 and xoff_take(takes[0]) and xon_take(takes[1]),
              "PFC takes on port %d: %s, expected one XOFF then one XON" % (GROUP[0], takes))
    await scenarios.check_empty(env, "after the PFC exchange")

    # random traffic on a random configuration, both lanes of each kind at once
    await scenarios.random_traffic(env, cycles=RANDOM_CYCLES, lossless=True, pfc=True, checkpoint=1000,
                                   phase=300)

    for name, count in list(watch.accepts.items()) + list(watch.takes.items()):
        env.check(count > 0, "no transfer on %s" % name)
    result = {
        "cycles": env.edge,
        "accepts": watch.accepts,
        "takes": watch.takes,
        "pfc_takes": len(env.mac.takes),
        "checked": env.sb.checked,
        "errors": len(env.sb.errors),
    }
    write_result("traffic", result)
    env.log.info("netlist traffic: %s", json.dumps(result))


@cocotb.test()
async def traffic(dut):
    await mac.run(dut, exchange)
