import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from filelock import FileLock

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
if str(ROOT / "dv") not in sys.path:
    sys.path.insert(0, str(ROOT / "dv"))

from tb.runner import PUBLIC_ARGS, make_options, public_config, waiver_config  # noqa: E402

TOPLEVEL = "bv_sched_arb"
BUILD_ROOT = Path(os.environ.get("BV_UNIT_BUILD_ROOT", ROOT / "build" / "unit_sched_arb"))
SOURCES = [
    ROOT / "rtl" / "common" / "bv_clk_gate.v",
    ROOT / "rtl" / "common" / "bv_fifo.v",
    ROOT / "rtl" / "bv_sched_rr.v",
    ROOT / "rtl" / "bv_sched_pick.v",
    ROOT / "rtl" / "bv_sched_encode.v",
    ROOT / "rtl" / "bv_sched_deficit.v",
    ROOT / "rtl" / "bv_sched_arb.v",
    ROOT / "dv" / "bv_sched" / "sva" / "bv_sched_arb_checker.sv",
]
BUILD_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "+1364-2005ext+v",
    "+1800-2017ext+sv",
]

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

# queues per port, seed, cycles
RUNS = [(8, 41, 6000), (4, 42, 6000)]

NUM_NODES = 4
OUT_DEPTH = 32
DEFICIT_W = 22
DEFICIT_LOW = -(1 << (DEFICIT_W - 1))
QUANTUM_W = 20
# a refill is added only to a deficit of zero or less, so no deficit passes the largest quantum
DEFICIT_HIGH = (1 << QUANTUM_W) - 1
NODE_W = 2
LEN_W = 14


# reference model of one port

def first_after(members, ptr, size):
    for step in range(1, size + 1):
        index = (ptr + step) % size
        if index in members:
            return index
    return None


def level_pick(eligible, strict, deficit, quantum, ptr):
    """(member, refill, dwrr) of one level, eligible being a set of member indices."""
    size = len(strict)
    strict_members = [i for i in eligible if strict[i]]
    if strict_members:
        return max(strict_members), False, False
    positive = {i for i in eligible if deficit[i] > 0}
    if positive:
        return first_after(positive, ptr, size), False, True
    boost = {i for i in eligible if deficit[i] + quantum[i] > 0}
    if boost:
        return first_after(boost, ptr, size), True, True
    return first_after(eligible, ptr, size), True, True


def saturate(value):
    assert value <= DEFICIT_HIGH, "deficit %d above the largest quantum" % value
    return max(value, DEFICIT_LOW)


class PortModel:
    def __init__(self, prios):
        self.prios = prios
        self.reset()

    def reset(self):
        self.queue_deficit = [0] * self.prios
        self.node_deficit = [0] * NUM_NODES
        self.queue_ptr = [self.prios - 1] * NUM_NODES
        self.node_ptr = NUM_NODES - 1
        self.grant_valid = False
        self.grant_queue = 0
        self.outstanding = deque()

    def cycle(self, cfg, nonempty, paused, conform, grant_ready, rpt_valid, rpt_len):
        """Outputs of the cycle, then the state after its closing edge."""
        eligible = [nonempty[q] and not paused[q] and conform[q] for q in range(self.prios)]
        node_of = cfg["queue_node"]
        node_eligible = {n for n in range(NUM_NODES) if any(eligible[q] and node_of[q] == n for q in range(self.prios))}
        node_empty = [not any(nonempty[q] and node_of[q] == n for q in range(self.prios)) for n in range(NUM_NODES)]
        can_pick = cfg["enable"] and (not self.grant_valid or grant_ready) and \
            len(self.outstanding) < OUT_DEPTH and bool(node_eligible)

        out = {"pick_valid": can_pick, "pick_queue": None}
        node_gain = [0] * NUM_NODES
        queue_gain = [0] * self.prios
        if can_pick:
            node, node_refill, node_dwrr = level_pick(node_eligible, cfg["node_strict"], self.node_deficit,
                                                      cfg["node_quantum"], self.node_ptr)
            members = {q for q in range(self.prios) if eligible[q] and node_of[q] == node}
            queue, queue_refill, queue_dwrr = level_pick(members, cfg["queue_strict"], self.queue_deficit,
                                                         cfg["queue_quantum"], self.queue_ptr[node])
            out["pick_queue"] = queue
            out["refill"] = node_refill or queue_refill
            if node_refill:
                for n in node_eligible:
                    node_gain[n] = cfg["node_quantum"][n]
            if queue_refill:
                for q in members:
                    queue_gain[q] = cfg["queue_quantum"][q]

        # report intake
        out["err_empty"] = rpt_valid and not self.outstanding
        out["err_zero"] = rpt_valid and bool(self.outstanding) and rpt_len == 0
        out["charge_valid"] = rpt_valid and bool(self.outstanding) and rpt_len != 0
        out["charge_queue"] = self.outstanding[0] if out["charge_valid"] else None
        queue_charge = [0] * self.prios
        node_charge = [0] * NUM_NODES
        if out["charge_valid"]:
            head = self.outstanding[0]
            queue_charge[head] = rpt_len
            node_charge[node_of[head]] = rpt_len

        # state at the edge
        for q in range(self.prios):
            if not cfg["queue_strict"][q]:
                total = self.queue_deficit[q] + queue_gain[q] - queue_charge[q]
                value = saturate(total)
                out["saturated"] = out.get("saturated", False) or value != total
                self.queue_deficit[q] = 0 if (not nonempty[q] and value > 0) else value
        for n in range(NUM_NODES):
            if not cfg["node_strict"][n]:
                total = self.node_deficit[n] + node_gain[n] - node_charge[n]
                value = saturate(total)
                out["saturated"] = out.get("saturated", False) or value != total
                self.node_deficit[n] = 0 if (node_empty[n] and value > 0) else value
        if rpt_valid and self.outstanding:
            self.outstanding.popleft()
        if can_pick:
            if node_dwrr:
                self.node_ptr = node
            if queue_dwrr:
                self.queue_ptr[node] = queue
            self.grant_valid = True
            self.grant_queue = queue
            self.outstanding.append(queue)
        elif self.grant_valid and grant_ready:
            self.grant_valid = False
        return out


# cocotb bench

def random_config(rng, prios):
    def quantum():
        # the register block refuses quanta below the largest length; deficits deposited near the floor
        # reach the fallback pick and deficits that stay negative after a refill
        if rng.random() < 0.3:
            return rng.randrange(16383, 20480)
        return rng.randrange(16383, 1 << QUANTUM_W)

    return {
        "enable": rng.random() < 0.9,
        "node_strict": [rng.random() < 0.25 for _ in range(NUM_NODES)],
        "node_quantum": [quantum() for _ in range(NUM_NODES)],
        "queue_strict": [rng.random() < 0.25 for _ in range(prios)],
        "queue_node": [rng.randrange(NUM_NODES) for _ in range(prios)],
        "queue_quantum": [quantum() for _ in range(prios)],
    }


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack_signed(word, width, count):
    values = []
    for index in range(count):
        value = (word >> (index * width)) & ((1 << width) - 1)
        values.append(value - (1 << width) if value >> (width - 1) else value)
    return values


def drive_config(dut, cfg):
    dut.cfg_enable.value = int(cfg["enable"])
    dut.cfg_node_strict.value = pack(cfg["node_strict"], 1)
    dut.cfg_node_quantum.value = pack(cfg["node_quantum"], QUANTUM_W)
    dut.cfg_queue_strict.value = pack(cfg["queue_strict"], 1)
    dut.cfg_queue_node.value = pack(cfg["queue_node"], NODE_W)
    dut.cfg_queue_quantum.value = pack(cfg["queue_quantum"], QUANTUM_W)


def check(observed, expected, what, cycle):
    assert observed == expected, "cycle %d: %s is %r, the model gives %r" % (cycle, what, observed, expected)


@cocotb.test()
async def bench(dut):
    prios = int(os.environ["BV_NUM_PRIOS"])
    cycles = int(os.environ["BV_CYCLES"])
    rng = random.Random(int(os.environ["BV_SEED"]))
    model = PortModel(prios)
    counts = [0] * prios
    paused = [False] * prios
    conform = [True] * prios
    cfg = random_config(rng, prios)
    cfg["enable"] = True
    seen = {"picks": 0, "refills": 0, "strict": 0, "full": 0, "err_empty": 0, "err_zero": 0, "charges": 0,
            "saturations": 0}

    # a falling reset edge, since flops behind a clock gate see no clock during reset
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 3, unit="ns").start())
    drive_config(dut, cfg)
    for name in ("backlog_nonempty", "pause_paused", "grant_ready", "rpt_valid", "rpt_len"):
        getattr(dut, name).value = 0
    dut.shaper_conform.value = (1 << prios) - 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # phases of report lag: reports keep up, reports stall so the list fills, reports catch up
    report_rate = 0.5
    for cycle in range(cycles):
        await FallingEdge(dut.clk)

        if cycle == cycles // 2:
            # reset under traffic
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            model.reset()
            counts = [0] * prios

        if cycle % 400 == 0:
            report_rate = rng.choice([0.0, 0.3, 0.5, 0.9])
        if rng.random() < 0.01:
            cfg = random_config(rng, prios)
            drive_config(dut, cfg)

        # deficits near the ends of their reachable range, written into the flops and the model alike
        if rng.random() < 0.02:
            value = rng.choice([DEFICIT_HIGH - rng.randrange(20000), DEFICIT_LOW + rng.randrange(20000)])
            if rng.random() < 0.5:
                index = rng.randrange(prios)
                dut.g_queue[index].deficit.value = value & ((1 << DEFICIT_W) - 1)
                model.queue_deficit[index] = value
            else:
                index = rng.randrange(NUM_NODES)
                dut.g_node[index].deficit.value = value & ((1 << DEFICIT_W) - 1)
                model.node_deficit[index] = value

        for q in range(prios):
            if rng.random() < 0.15:
                counts[q] += rng.randrange(1, 4)
            if rng.random() < 0.03:
                paused[q] = not paused[q]
            if rng.random() < 0.05:
                conform[q] = rng.random() < 0.8
        nonempty = [c > 0 for c in counts]
        grant_ready = rng.random() < 0.6
        rpt_valid = rng.random() < report_rate
        rpt_len = 0 if rng.random() < 0.05 else rng.randrange(1, 1 << LEN_W)

        dut.backlog_nonempty.value = pack(nonempty, 1)
        dut.pause_paused.value = pack(paused, 1)
        dut.shaper_conform.value = pack(conform, 1)
        dut.grant_ready.value = int(grant_ready)
        dut.rpt_valid.value = int(rpt_valid)
        dut.rpt_len.value = rpt_len

        await ReadOnly()
        grant_valid, grant_queue = model.grant_valid, model.grant_queue
        queue_deficit, node_deficit = list(model.queue_deficit), list(model.node_deficit)
        outstanding = len(model.outstanding)
        expected = model.cycle(cfg, nonempty, paused, conform, grant_ready, rpt_valid, rpt_len)

        check(bool(dut.arb_grant_valid.value), grant_valid, "grant valid", cycle)
        if grant_valid:
            check(int(dut.arb_grant_queue.value), grant_queue, "grant queue", cycle)
        check(int(dut.arb_outstanding.value), outstanding, "outstanding count", cycle)
        check(unpack_signed(int(dut.arb_queue_deficit.value), DEFICIT_W, prios), queue_deficit,
              "queue deficits", cycle)
        check(unpack_signed(int(dut.arb_node_deficit.value), DEFICIT_W, NUM_NODES), node_deficit,
              "node deficits", cycle)
        check(bool(dut.arb_pick_valid.value), expected["pick_valid"], "pick valid", cycle)
        if expected["pick_valid"]:
            check(int(dut.arb_pick_queue.value), expected["pick_queue"], "pick queue", cycle)
            counts[expected["pick_queue"]] -= 1
            seen["picks"] += 1
        check(bool(dut.arb_charge_valid.value), expected["charge_valid"], "charge valid", cycle)
        if expected["charge_valid"]:
            check(int(dut.arb_charge_queue.value), expected["charge_queue"], "charge queue", cycle)
            check(int(dut.arb_charge_len.value), rpt_len, "charge length", cycle)
            seen["charges"] += 1
        check(bool(dut.arb_err_rpt_empty.value), expected["err_empty"], "empty report error", cycle)
        check(bool(dut.arb_err_rpt_zero.value), expected["err_zero"], "zero report error", cycle)
        seen["refills"] += expected.get("refill", False)
        seen["saturations"] += expected.get("saturated", False)
        seen["err_empty"] += expected["err_empty"]
        seen["err_zero"] += expected["err_zero"]
        seen["full"] += outstanding == OUT_DEPTH
        seen["strict"] += expected["pick_valid"] and cfg["queue_strict"][expected["pick_queue"]]

    # the run must have reached every case it claims to check
    dut._log.info("seen %s", seen)
    for name, total in seen.items():
        assert total > 0, "no %s in %d cycles" % (name, cycles)


# pytest side

def build(prios):
    build_dir = BUILD_ROOT / ("prios%d" % prios)
    build_dir.mkdir(parents=True, exist_ok=True)
    sources = [waiver_config(), public_config(TOPLEVEL, "public_sched_arb.vlt")] + SOURCES
    runner = get_runner("verilator")
    with FileLock(str(build_dir) + ".lock"), make_options():
        runner.build(
            sources=sources,
            includes=[ROOT / "rtl" / "include"],
            hdl_toplevel=TOPLEVEL,
            parameters={"NUM_PRIOS": prios},
            build_args=BUILD_ARGS + PUBLIC_ARGS,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            log_file=build_dir / "build.log",
        )
    return runner, build_dir


@pytest.mark.parametrize("prios,seed,cycles", RUNS, ids=["prios%d" % run[0] for run in RUNS])
def test_sched_arb(prios, seed, cycles):
    runner, build_dir = build(prios)
    log = build_dir / "sim.log"
    results = runner.test(
        test_module="test_sched_arb",
        hdl_toplevel=TOPLEVEL,
        testcase="bench",
        seed=seed,
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"BV_NUM_PRIOS": str(prios), "BV_SEED": str(seed), "BV_CYCLES": str(cycles),
                   "PYTHONPATH": os.pathsep.join([str(Path(__file__).parent), str(ROOT / "dv")])},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
        results_xml=str(build_dir / "results.xml"),
        log_file=log,
    )
    total, failed = get_results(results)
    assert total == 1, "expected one cocotb test, ran %d" % total
    assert failed == 0, "see %s" % log
