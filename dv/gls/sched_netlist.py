import json
import random

import cocotb

import gate_level
import test_sched_random as random_test
from gate_level import write_result
from sched_env import CLOCK_PS, RELEASE_EDGES, SchedEnv

READIES = ("enq0_ready", "enq1_ready", "rpt_ready", "rxpfc_ready")
# outputs that stay low while nothing is offered
QUIET = ("grant_valid", "pready", "irq")
CONTROL = READIES + QUIET + ("pslverr",)

CYCLES = 6000


# start from X

def idle(dut):
    for name in ("enq0_valid", "enq0_port", "enq0_queue", "enq1_valid", "enq1_port", "enq1_queue", "rpt_valid",
                 "rpt_len", "rxpfc_valid", "rxpfc_class_en", "rxpfc_time", "psel", "penable", "pwrite", "paddr",
                 "pwdata", "pstrb", "pprot"):
        getattr(dut, name).value = 0
    dut.grant_ready.value = (1 << len(dut.grant_ready)) - 1


@cocotb.test()
async def from_x(dut):
    await gate_level.from_x(dut, "clk_core", "rst_core_n", CLOCK_PS, idle, CONTROL, READIES, QUIET, RELEASE_EDGES,
                            ready_exact=True)


# traffic on the netlist

class GateSchedEnv(SchedEnv):
    """The scheduler's environment with the checks of known values that a netlist needs."""

    def __init__(self, dut):
        super().__init__(dut)
        self.control = [(name, getattr(dut, name)) for name in CONTROL]
        self.checked_cycles = 0
        self.stall_cycles = 0

    def _sample(self):
        # the environment's fast readers return X as 0, so every output it reads is checked here first
        dut = self.dut
        self.checked_cycles += 1
        for name, handle in self.control:
            if not handle.value.is_resolvable:
                self.error("%s is %s" % (name, handle.value))
        valid = dut.grant_valid.value
        if valid.is_resolvable and int(valid):
            queues = str(dut.grant_queue.value)
            for port in range(self.ports):
                if int(valid) >> port & 1:
                    field = queues[len(queues) - 3 * port - 3:len(queues) - 3 * port]
                    if any(bit not in "01" for bit in field):
                        self.error("grant_queue of port %d is %s while its grant_valid is high" % (port, field))
            if int(valid) & ~self.ready_driven:
                self.stall_cycles += 1
        access = self.apb_current
        pready = dut.pready.value
        if access is not None and not access.write and self.apb_state == 2 and pready.is_resolvable \
                and int(pready) and not dut.prdata.value.is_resolvable:
            self.error("prdata is %s at the end of a read of %#06x" % (dut.prdata.value, access.address))
        super()._sample()


async def exchange(env, rng):
    env.length = random_test.packet_length
    await random_test.configure(env, rng)

    # every grant stream starts stalled half of the time, and segments may change that
    for port in range(env.ports):
        env.take_prob[port] = 0.5
    start = env.cycle
    reset_done = False
    while env.cycle - start < CYCLES:
        await random_test.segment(env, rng)
        await env.run(rng.randint(random_test.SEGMENT // 2, random_test.SEGMENT))
        if not reset_done and env.cycle - start >= CYCLES // 2:
            reset_done = True
            await random_test.reset_under_traffic(env, rng)

    await random_test.drain(env)
    return reset_done


@cocotb.test()
async def traffic(dut):
    env = GateSchedEnv(dut)
    rng = random.Random(env.seed)
    await env.start()
    reset_done = await exchange(env, rng)

    result = {
        "cycles": env.cycle,
        "checked_cycles": env.checked_cycles,
        "notices": len(env.notices_sent),
        "grants_taken": sum(len(records) for records in env.taken),
        "stall_cycles": env.stall_cycles,
        "reports": sum(len(records) for records in env.reports_sent),
        "pfc_frames": sum(len(frames) for frames in env.pfc_sent),
        "grant_cycles_compared": env.grants_compared,
        "reads_compared": env.reads_compared,
        "writes_compared": env.writes_compared,
        "reset_under_traffic": reset_done,
        "errors": len(env.errors),
    }
    write_result("traffic", result)
    env.log.info("netlist traffic: %s", json.dumps(result))
    for name in ("grants_taken", "stall_cycles", "reports", "reads_compared", "writes_compared"):
        env.expect(result[name] > 0, "no %s in the run" % name.replace("_", " "))
    env.expect(reset_done, "the reset under traffic did not run")
    env.finish()
