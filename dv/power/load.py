"""Offered-load run of bv_top with the enabled-flop monitor attached, started by run.py."""

import hashlib
import json
import os

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from monitor import EnableMonitor
from tb import scenarios
from tb.config import random_config
from tb.env import Env, reader
from tb.regmap import D

OUTPUTS = (
    "enq0_ready", "enq1_ready", "rel0_ready", "rel1_ready",
    "vrd0_valid", "vrd0_tag", "vrd0_admit", "vrd0_reason",
    "vrd1_valid", "vrd1_tag", "vrd1_admit", "vrd1_reason",
    "rsp0_valid", "rsp0_tag", "rsp0_mark", "rsp0_error",
    "rsp1_valid", "rsp1_tag", "rsp1_mark", "rsp1_error",
    "pfc_valid", "pfc_class_en", "pfc_quanta",
    "prdata", "pready", "pslverr", "irq",
)

SCOPES = {
    "bv_ecn": ["u_ecn"],
    "bv_stat": ["u_stat"],
    "bv_ecn and bv_stat": ["u_ecn", "u_stat"],
    "bv_ecn, bv_stat and bv_pwr": ["u_ecn", "u_stat", "u_pwr"],
    "bv_commit": ["u_commit"],
    "bv_lanes": ["u_lanes"],
}


async def trace(dut, digest):
    """Hash of every output in every cycle, to compare runs that must behave alike."""
    reads = [reader(getattr(dut, name)) for name in OUTPUTS]
    falling = FallingEdge(dut.clk_core)
    read_only = ReadOnly()
    while True:
        await falling
        await read_only
        digest.update(repr([read() for read in reads]).encode())


def requests(before, after, cycles):
    """Accepted requests in the window, from the model outcomes the scoreboard counts."""
    counts = {"enqueues": 0, "releases": 0, "drops": 0, "marks": 0}
    for key, value in after.items():
        value -= before.get(key, 0)
        if key[0] == "vrd":
            counts["enqueues"] += value
            if key[1] in (D["RSN_DROP_THRESH"], D["RSN_DROP_POOL"], D["RSN_DROP_HDRM"]):
                counts["drops"] += value
        else:
            counts["releases"] += value
            counts["marks"] += value if key[2] else 0
    counts["per_lane_and_cycle"] = (counts["enqueues"] + counts["releases"]) / (4.0 * cycles)
    return counts


@cocotb.test()
async def offered_load(dut):
    load = float(os.environ.get("BV_POWER_LOAD", "0.1"))
    cycles = int(os.environ.get("BV_POWER_CYCLES", "20000"))
    warmup = int(os.environ.get("BV_POWER_WARMUP", "2000"))
    stat_every = int(os.environ.get("BV_POWER_STAT_EVERY", "1000"))
    force = int(os.environ.get("BV_CG_FORCE", "0"))
    out = os.environ.get("BV_POWER_OUT", "power.json")

    digest = hashlib.sha256()
    cocotb.start_soon(trace(dut, digest))
    env = Env(dut)
    await env.start()
    await env.write(D["REG_CTRL"], force << D["CTRL_CG_FORCE_BIT"])
    await env.apply(random_config(env.rng, env.regs, lossless=True, ecn=True, pfc=True))
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    env.set_traffic(enq=load, rel=load)
    await env.cycles(warmup)

    monitor = EnableMonitor(dut, os.environ["BV_POWER_TABLE"])
    monitor.start()
    before = dict(env.sb.outcomes)
    statistics = [address for address, _, _ in env.regs.statistics()]
    end = env.edge + cycles
    while env.edge < end:
        env.submit(False, statistics[env.rng.randrange(len(statistics))])
        await env.cycles(min(stat_every, end - env.edge))
    monitor.stop()

    # every other unit on its own, so a newly gated unit is reported without a change here
    scopes = dict(SCOPES)
    named = [units for units in SCOPES.values() if len(units) == 1]
    for unit in monitor.units:
        if [unit] not in named:
            scopes[unit] = [unit]
    scopes["bv_top"] = list(monitor.units)
    result = {
        "load": load,
        "cycles": cycles,
        "cg_force": force,
        "units": {unit: {"always_on": on, "gated": gated}
                  for unit, on, gated in zip(monitor.units, monitor.always_on, monitor.gated)},
        "scopes": monitor.report(scopes),
        "requests": requests(before, env.sb.outcomes, cycles),
    }
    monitor.write_cycles(os.path.splitext(out)[0] + ".csv")

    await scenarios.drain_traffic(env)
    await env.cycles(16)
    result["trace"] = digest.hexdigest()
    result["edges"] = env.edge

    # a run with a mismatch writes no result
    env.finish()
    with open(out, "w") as handle:
        json.dump(result, handle, indent=1)
