import json
import os

import cocotb

import gate_level
from gate_level import write_result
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

# lossless group (0, 3) with alpha 1/16, so 40 then 20 cells cross the threshold of 940 free cells
GROUP = (0, 3)
QUEUE = (0, 0)
QUANTA = 0x1234
RANDOM_CYCLES = 1500


def idle(dut):
    for name in ("enq0_valid", "enq1_valid", "rel0_valid", "rel1_valid", "psel", "penable", "pwrite"):
        getattr(dut, name).value = 0
    for prefix in ("enq0_", "enq1_", "rel0_", "rel1_"):
        for field in ("in_port", "prio", "out_port", "queue", "len", "tag"):
            getattr(dut, prefix + field).value = 0
    dut.rel0_ect.value = 0
    dut.rel1_ect.value = 0
    for name in ("vrd0_ready", "vrd1_ready", "rsp0_ready", "rsp1_ready"):
        getattr(dut, name).value = 1
    dut.pfc_ready.value = (1 << int(os.environ["BV_NUM_PORTS"])) - 1
    for name in ("paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, name).value = 0


@cocotb.test()
async def from_x(dut):
    regs = RegMap(int(os.environ["BV_NUM_PORTS"]), int(os.environ["BV_NUM_PRIOS"]), int(os.environ["BV_NUM_CELLS"]))
    await gate_level.from_x(dut, "clk_core", "rst_core_n", CLOCK_PS, idle, CONTROL, READIES, VALIDS,
                            regs.num_stat + 8)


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
