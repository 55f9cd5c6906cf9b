import random
import time

import pytest

from . import bv_regs as regs
from .bv_model import (
    ADDRESS_PRIOS,
    COUNTER_LAG,
    WORD_BYTES,
    BvModel,
    EnqOp,
    RelOp,
    Verdict,
    lfsr_step,
    threshold,
)

ADMIT = regs.RSN_ADMIT
THRESH = regs.RSN_DROP_THRESH
POOL = regs.RSN_DROP_POOL
HDRM = regs.RSN_DROP_HDRM
MALFORMED = regs.RSN_MALFORMED


# addresses

def gprof(index, offset):
    return regs.REG_GPROF_BASE + regs.PROF_STRIDE * index + offset


def qprof(index, offset):
    return regs.REG_QPROF_BASE + regs.PROF_STRIDE * index + offset


def curve_k(curve, k):
    return regs.REG_CURVE_BASE + regs.CURVE_STRIDE * curve + regs.CURVE_K0 + WORD_BYTES * k


def curve_p(curve, i):
    return regs.REG_CURVE_BASE + regs.CURVE_STRIDE * curve + regs.CURVE_P0 + WORD_BYTES * i


def curve_slope(curve, i):
    return regs.REG_CURVE_BASE + regs.CURVE_STRIDE * curve + regs.CURVE_SLOPE0 + WORD_BYTES * i


def gsel(port):
    return regs.REG_GSEL_BASE + regs.SEL_STRIDE * port


def qsel(port):
    return regs.REG_QSEL_BASE + regs.SEL_STRIDE * port


def pfc(port, offset):
    return regs.REG_PFC_BASE + regs.PFC_STRIDE * port + offset


def gcnt(port, prio, offset):
    return regs.REG_GCNT_BASE + regs.CNT_STRIDE * (ADDRESS_PRIOS * port + prio) + offset


def qcnt(port, queue, offset):
    return regs.REG_QCNT_BASE + regs.CNT_STRIDE * (ADDRESS_PRIOS * port + queue) + offset


def qstat(port, queue, offset):
    return regs.REG_QSTAT_BASE + regs.STAT_STRIDE * (ADDRESS_PRIOS * port + queue) + offset


def gstat(port, prio, offset):
    return regs.REG_GSTAT_BASE + regs.STAT_STRIDE * (ADDRESS_PRIOS * port + prio) + offset


# field values

def gctrl(alpha=regs.ALPHA_ONE, lossless=0):
    return (alpha << regs.PROF_ALPHA_LSB) | (lossless << regs.GPROF_LOSSLESS_BIT)


def qctrl(alpha=regs.ALPHA_ONE, ecn=0, ewma=0, curve=0):
    return (
        (alpha << regs.PROF_ALPHA_LSB)
        | (ecn << regs.QPROF_ECN_EN_BIT)
        | (ewma << regs.QPROF_EWMA_EN_BIT)
        | (curve << regs.QPROF_CURVE_LSB)
    )


def term(shift, right=0):
    return (1 << regs.SLOPE_EN_BIT) | (right << regs.SLOPE_RIGHT_BIT) | shift


def slope(first=0, second=0):
    return first | (second << regs.SLOPE_TERM1_LSB)


def enq(length, group=(0, 0), queue=(0, 0), tag=0):
    return EnqOp(group[0], group[1], queue[0], queue[1], length, tag)


def rel(length, group=(0, 0), queue=(0, 0), ect=0, tag=0):
    return RelOp(group[0], group[1], queue[0], queue[1], length, ect, tag)


class Bench:
    def __init__(self, **build):
        self.model = BvModel(**build)
        self.edge = 0

    def step(self, enq=(None, None), rel=(None, None), ready=0):
        result = self.model.step(self.edge, enq, rel, ready)
        self.edge += 1
        return result

    def idle(self, count=1, ready=0):
        for _ in range(count):
            self.step(ready=ready)

    def settle(self):
        self.idle(COUNTER_LAG + 2)

    def write(self, address, data, strb=0xF):
        error = self.model.apb_write(self.edge, address, data, strb)
        self.step()
        return error

    def read(self, address):
        value = self.model.apb_read(self.edge, address)
        self.step()
        return value

    def commit(self):
        return self.write(regs.REG_COMMIT, 1 << regs.COMMIT_BIT)

    def configure(self, settings):
        for address, value in settings:
            assert self.write(address, value) == 0
        self.commit()
        self.settle()

    def enq(self, op):
        verdicts, _ = self.step(enq=(op, None))
        return verdicts[0]

    def rel(self, op):
        _, responses = self.step(rel=(op, None))
        return responses[0]

    def count(self, name, index=None):
        return self.model.counter(name, index)


def reasons(verdicts):
    return [v.reason for v in verdicts]


# registers

def test_reset_values_and_build():
    bench = Bench()
    # BUILD = ports | prios << 4 | CNT_W << 8 | (NUM_CELLS / 256) << 16
    assert bench.read(regs.REG_ID) == (0x42560100, 0)
    assert bench.read(regs.REG_BUILD) == (0x00400F84, 0)
    assert bench.read(regs.REG_SHARED_POOL_SIZE) == (16384, 0)
    assert bench.read(regs.REG_HDRM_POOL_SIZE) == (0, 0)
    assert bench.read(gprof(3, regs.GPROF_CTRL)) == (0x4, 0)
    assert bench.read(qprof(7, regs.QPROF_CTRL)) == (0x4, 0)
    assert bench.read(pfc(3, regs.PFC_QUANTA)) == (0xFFFF, 0)
    assert bench.read(regs.REG_COMMIT) == (0, 0)
    assert Bench(num_ports=1, num_prios=4, num_cells=4096).read(regs.REG_BUILD) == (0x00100D41, 0)
    assert Bench(num_ports=8, num_prios=8, num_cells=65536).read(regs.REG_BUILD) == (0x01001188, 0)


def test_register_errors():
    bench = Bench(num_ports=4, num_prios=4)
    # unaligned, unlisted and out-of-build addresses answer pslverr
    assert bench.read(regs.REG_SHARED_POOL_SIZE + 2) == (0, 1)
    assert bench.read(0x0030) == (0, 1)
    assert bench.read(qprof(0, 0x8)) == (0, 1)
    assert bench.read(regs.REG_CURVE_BASE + 0x34) == (0, 1)
    assert bench.read(gsel(4)) == (0, 1)
    assert bench.read(pfc(4, regs.PFC_CTRL)) == (0, 1)
    assert bench.read(gcnt(4, 0, regs.GCNT_RESERVE_USE)) == (0, 1)
    assert bench.read(gcnt(0, 4, regs.GCNT_RESERVE_USE)) == (0, 1)
    assert bench.read(qstat(0, 5, regs.QSTAT_DROPS)) == (0, 1)
    assert bench.read(regs.REG_PORT_TOTAL_BASE + regs.PORT_TOTAL_STRIDE * 4) == (0, 1)
    # writes to read-only registers answer pslverr and change nothing
    assert bench.write(regs.REG_ID, 0) == 1
    assert bench.write(gcnt(0, 0, regs.GCNT_SHARED_USE), 5) == 1
    assert bench.write(regs.REG_SHARED_USE_IN, 5) == 1
    assert bench.read(regs.REG_ID) == (0x42560100, 0)
    assert bench.write(gsel(4), 1) == 1
    assert bench.write(regs.REG_SHARED_POOL_SIZE + 1, 1) == 1
    assert bench.read(regs.REG_SHARED_POOL_SIZE) == (16384, 0)


def test_field_masks_and_strobes():
    bench = Bench(num_ports=4, num_prios=4)
    # a count field keeps its low CNT_W = 15 bits
    bench.write(regs.REG_SHARED_POOL_SIZE, 0xFFFFFFFF)
    assert bench.read(regs.REG_SHARED_POOL_SIZE) == (0x7FFF, 0)
    bench.write(regs.REG_EWMA_WEIGHT, 0xFF)
    assert bench.read(regs.REG_EWMA_WEIGHT) == (0xF, 0)
    # select fields of priorities 4 to 7 read as zero in a 4-priority build
    bench.write(gsel(1), 0xFFFFFFFF)
    assert bench.read(gsel(1)) == (0x7777, 0)
    bench.write(qprof(2, regs.QPROF_CTRL), 0xFFFFFFFF)
    assert bench.read(qprof(2, regs.QPROF_CTRL)) == (0x30307, 0)
    bench.write(curve_slope(1, 2), 0xFFFFFFFF)
    assert bench.read(curve_slope(1, 2)) == (0x3F3F, 0)
    # only byte lane 1 is written
    bench.write(pfc(0, regs.PFC_QUANTA), 0x12345678, strb=0b0010)
    assert bench.read(pfc(0, regs.PFC_QUANTA)) == (0x56FF, 0)
    # a commit with byte lane 0 off commits nothing
    bench.write(regs.REG_SHARED_POOL_SIZE, 10)
    bench.write(regs.REG_COMMIT, 1, strb=0b1110)
    bench.settle()
    assert bench.enq(enq(20)).reason == ADMIT


def test_threshold_clamps():
    # T = F >> (4 - a) below one, min(F << (a - 4), 2^CNT_W - 1) above
    assert threshold(100, 0, 0x7FFF) == 6
    assert threshold(100, 3, 0x7FFF) == 50
    assert threshold(100, 4, 0x7FFF) == 100
    assert threshold(100, 5, 0x7FFF) == 200
    assert threshold(16384, 7, 0x7FFF) == 0x7FFF
    assert threshold(0, 7, 0x7FFF) == 0


# lossy admission

def test_lossy_charges_and_counter_lag():
    bench = Bench()
    bench.configure([
        (gprof(0, regs.GPROF_RESERVE), 10),
        (qprof(0, regs.QPROF_RESERVE), 4),
    ])
    start = bench.edge
    # a = min(15, 10) = 10, r = 5, b = min(15, 4) = 4, e = 11
    assert bench.enq(enq(15, group=(0, 0), queue=(1, 0))).reason == ADMIT
    model = bench.model
    for _ in range(COUNTER_LAG - 1):
        bench.idle()
        assert bench.count("g_res", (0, 0)) == 0
    # counters include batch n from edge n + 4
    assert model.apb_read(start + COUNTER_LAG, gcnt(0, 0, regs.GCNT_RESERVE_USE)) == (10, 0)
    assert model.apb_read(start + COUNTER_LAG, regs.REG_SHARED_USE_IN) == (5, 0)
    bench.idle()
    assert bench.edge == start + COUNTER_LAG + 1
    assert bench.count("g_res", (0, 0)) == 10
    assert bench.count("g_sh", (0, 0)) == 5
    assert bench.count("g_hr", (0, 0)) == 0
    assert bench.count("q_res", (1, 0)) == 4
    assert bench.count("q_sh", (1, 0)) == 11
    assert bench.count("in_total", 0) == 15
    assert bench.count("out_total", 1) == 15
    assert bench.count("out_total", 0) == 0
    assert bench.count("sh_use_in") == 5
    assert bench.count("sh_use_out") == 11
    assert bench.count("hdrm_use") == 0
    assert bench.read(qcnt(1, 0, regs.QCNT_SHARED_USE)) == (11, 0)
    assert bench.read(regs.REG_PORT_TOTAL_BASE + regs.PORT_TOTAL_STRIDE + WORD_BYTES) == (15, 0)


def test_drop_thresh():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 64),
        (qprof(0, regs.QPROF_CTRL), qctrl(alpha=2)),
    ])
    # TQ = 64 >> 2 = 16, QS + e = 16 fits
    assert bench.enq(enq(16)).reason == ADMIT
    # next batch: TQ still 16 from the use left by batch n - 1, QS + e = 17
    verdict = bench.enq(enq(1, tag=0xBEEF))
    assert (verdict.tag, verdict.admit, verdict.reason) == (0xBEEF, 0, THRESH)
    bench.settle()
    assert bench.count("q_sh", (0, 0)) == 16
    assert bench.model.stat("q_drops", (0, 0)) == 1
    assert bench.read(qstat(0, 0, regs.QSTAT_DROPS)) == (1, 0)
    assert bench.read(qstat(0, 0, regs.QSTAT_DROPS)) == (0, 0)
    assert bench.model.stat("q_drops", (0, 0)) == 1
    assert bench.model.irq_status() == 0


def test_drop_pool():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 20),
        (qprof(0, regs.QPROF_RESERVE), 63),
    ])
    # the queue reserve takes every cell (e = 0), the group has no reserve
    assert bench.enq(enq(15)).reason == ADMIT
    bench.settle()
    # r = 6 > F = 20 - 15 = 5
    assert bench.enq(enq(6)).reason == POOL
    assert bench.enq(enq(5)).reason == ADMIT
    bench.settle()
    assert bench.count("sh_use_in") == 20
    assert bench.count("q_res", (0, 0)) == 20
    assert bench.count("sh_use_out") == 0
    assert bench.model.stat("q_drops", (0, 0)) == 1


def test_malformed_enqueue():
    bench = Bench(num_ports=4, num_prios=4)
    ops = [
        enq(0),
        enq(64),                       # six bits keep 0
        enq(4, group=(4, 0)),
        enq(4, group=(0, 4)),
        enq(4, queue=(7, 0)),
        enq(4, queue=(0, 5)),
    ]
    for op in ops:
        verdict = bench.enq(op)
        assert (verdict.admit, verdict.reason) == (0, MALFORMED)
    bench.settle()
    assert bench.model.errors("malformed") == len(ops)
    assert bench.count("sh_use_in") == 0
    assert bench.count("in_total", 0) == 0
    assert bench.model.stat("q_drops", (0, 0)) == 0
    assert bench.model.irq_status() == 1 << regs.IRQ_MALFORMED_BIT
    assert bench.read(regs.REG_MALFORMED_COUNT) == (len(ops), 0)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (0, 0)


def test_release_errors():
    bench = Bench(num_ports=4, num_prios=4)
    bench.configure([
        (curve_k(0, 0), 0),
        (curve_p(0, 0), 0xFFFF),
        (qprof(0, regs.QPROF_CTRL), qctrl(ecn=1)),
    ])
    assert bench.enq(enq(10, group=(0, 0), queue=(0, 0))).reason == ADMIT
    assert bench.enq(enq(10, group=(0, 1), queue=(0, 1))).reason == ADMIT
    bench.settle()
    model = bench.model
    for op in (rel(0, ect=1), rel(3, group=(4, 0), ect=1), rel(3, queue=(0, 4), ect=1)):
        response = bench.rel(op)
        assert (response.mark, response.error) == (0, regs.RERR_MALFORMED)
    # more than the group holds, then more than the queue holds
    response = bench.rel(rel(11, ect=1, tag=7))
    assert (response.tag, response.mark, response.error) == (7, 0, regs.RERR_COUNT)
    response = bench.rel(rel(11, group=(0, 0), queue=(0, 1), ect=1))
    assert (response.mark, response.error) == (0, regs.RERR_COUNT)
    # an error changes nothing and leaves the lane word alone
    assert model.lfsr == [regs.LFSR_SEED_0, regs.LFSR_SEED_1]
    bench.settle()
    assert bench.count("g_res", (0, 0)) == 0
    assert bench.count("q_sh", (0, 0)) == 10
    assert model.errors("malformed") == 3
    assert model.errors("rel_err") == 2
    assert model.stat("q_marks", (0, 0)) == 0
    assert model.irq_status() == (1 << regs.IRQ_MALFORMED_BIT) | (1 << regs.IRQ_REL_ERR_BIT)
    assert bench.read(regs.REG_REL_ERR_COUNT) == (2, 0)
    # a correct release of the same cells
    response = bench.rel(rel(10, ect=1))
    assert (response.mark, response.error) == (1, regs.RERR_NONE)


# ordering model

def test_enqueue_lane1_sees_lane0():
    bench = Bench()
    bench.configure([(gprof(0, regs.GPROF_RESERVE), 10)])
    # lane 0 takes 8 reserve cells, lane 1 gets a = 2 and r = 6
    verdicts, _ = bench.step(enq=(enq(8), enq(8)))
    assert reasons(verdicts) == [ADMIT, ADMIT]
    bench.settle()
    assert bench.count("g_res", (0, 0)) == 10
    assert bench.count("g_sh", (0, 0)) == 6
    assert bench.count("in_total", 0) == 16


def test_enqueue_lane1_pool_check_is_exact():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 20),
        (qprof(0, regs.QPROF_RESERVE), 63),
    ])
    # lane 0 leaves F = 5, so lane 1 with r = 6 drops and r = 5 fits
    verdicts, _ = bench.step(enq=(enq(15), enq(6, group=(1, 0))))
    assert reasons(verdicts) == [ADMIT, POOL]
    verdicts, _ = bench.step(enq=(enq(6, group=(2, 0)), enq(5, group=(1, 0))))
    assert reasons(verdicts) == [POOL, ADMIT]
    # a dropped lane 0 charges nothing, so lane 1 sees the full pool
    bench.settle()
    bench.step(rel=(rel(15), None))
    bench.step(rel=(rel(5, group=(1, 0)), None))
    bench.settle()
    verdicts, _ = bench.step(enq=(enq(21), enq(20)))
    assert reasons(verdicts) == [POOL, ADMIT]


def test_release_lane1_sees_lane0():
    bench = Bench()
    bench.configure([])
    assert bench.enq(enq(10)).reason == ADMIT
    bench.settle()
    # 6 + 6 > 10: lane 1 counts against the 4 left by lane 0
    _, responses = bench.step(rel=(rel(6), rel(6)))
    assert [r.error for r in responses] == [regs.RERR_NONE, regs.RERR_COUNT]
    _, responses = bench.step(rel=(rel(2), rel(2)))
    assert [r.error for r in responses] == [regs.RERR_NONE, regs.RERR_NONE]
    bench.settle()
    assert bench.count("q_sh", (0, 0)) == 0
    assert bench.count("in_total", 0) == 0
    assert bench.model.errors("rel_err") == 1


def test_enqueue_and_release_of_one_batch_are_independent():
    bench = Bench()
    bench.configure([(gprof(0, regs.GPROF_RESERVE), 10)])
    assert bench.enq(enq(10)).reason == ADMIT
    bench.settle()
    # the enqueue sees GR = 10 and goes to shared, the release sees GS = 0 and
    # returns reserve, so both apply and leave GR = 0 and GS = 5
    verdicts, responses = bench.step(enq=(enq(5), None), rel=(rel(10), None))
    assert verdicts[0].reason == ADMIT
    assert responses[0].error == regs.RERR_NONE
    bench.settle()
    assert bench.count("g_res", (0, 0)) == 0
    assert bench.count("g_sh", (0, 0)) == 5
    # a release cannot see a packet admitted in its own batch
    verdicts, responses = bench.step(enq=(enq(20, group=(1, 1)), None), rel=(rel(20, group=(1, 1)), None))
    assert verdicts[0].reason == ADMIT
    assert responses[0].error == regs.RERR_COUNT


def test_release_frees_cells_for_next_batch_only():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 20),
        (qprof(0, regs.QPROF_RESERVE), 63),
    ])
    assert bench.enq(enq(20)).reason == ADMIT
    bench.settle()
    verdicts, responses = bench.step(enq=(enq(5, group=(1, 0)), None), rel=(rel(20), None))
    assert verdicts[0].reason == POOL
    assert responses[0].error == regs.RERR_NONE
    assert bench.enq(enq(5, group=(1, 0))).reason == ADMIT


def test_threshold_lag_of_two_batches():
    bench = Bench()
    bench.configure([(regs.REG_SHARED_POOL_SIZE, 100)])
    # n: TQ = 100 - 0, pool 100
    assert bench.enq(enq(40, queue=(0, 0))).reason == ADMIT
    # n + 1: TQ still uses the use before batch n, pool 60
    assert bench.enq(enq(50, queue=(0, 1))).reason == ADMIT
    # n + 2: TQ = 100 - 40 = 60 ignores batch n + 1, the pool F = 10 does not
    assert bench.enq(enq(55, queue=(0, 2))).reason == POOL
    # n + 3: TQ = 100 - 90 = 10
    assert bench.enq(enq(55, queue=(0, 3))).reason == THRESH
    # a commit at the batch edge: TQ = 200 - 90 = 110, F = 110
    bench.model.apb_write(bench.edge, regs.REG_SHARED_POOL_SIZE, 200, 0xF)
    bench.step()
    bench.model.apb_write(bench.edge, regs.REG_COMMIT, 1, 0xF)
    assert bench.enq(enq(63, queue=(0, 4))).reason == ADMIT


def test_commit_is_seen_by_batch_of_its_edge():
    bench = Bench()
    bench.configure([])
    # a written but uncommitted pool size is read back but not used
    bench.write(regs.REG_SHARED_POOL_SIZE, 8)
    assert bench.read(regs.REG_SHARED_POOL_SIZE) == (8, 0)
    assert bench.enq(enq(10, group=(1, 0), queue=(1, 0))).reason == ADMIT
    bench.settle()
    bench.model.apb_write(bench.edge, regs.REG_COMMIT, 1, 0xF)
    # F = 8 -. 10 = 0, TQ = 0
    assert bench.enq(enq(1)).reason == THRESH


def test_shrunk_sizes_clamp_to_zero():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 100),
        (gprof(0, regs.GPROF_RESERVE), 10),
        (qprof(1, regs.QPROF_RESERVE), 63),
        (qsel(1), 1),
    ])
    assert bench.enq(enq(60, group=(0, 0), queue=(0, 0))).reason == ADMIT
    bench.settle()
    assert bench.count("sh_use_in") == 50
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 40),
        (gprof(0, regs.GPROF_RESERVE), 4),
    ])
    # reserve 4 -. GR 10 = 0 gives a = 0, and F = 40 -. 50 = 0 gives TQ = 0
    assert bench.enq(enq(1, group=(0, 0), queue=(0, 1))).reason == THRESH
    # e = 0 passes the threshold, r = 1 > F = 0
    assert bench.enq(enq(1, group=(0, 0), queue=(1, 0))).reason == POOL
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 100),
        (regs.REG_HDRM_POOL_SIZE, 20),
        (gprof(0, regs.GPROF_CTRL), gctrl(lossless=1)),
        (gprof(0, regs.GPROF_HDRM_LIMIT), 20),
    ])
    # TG = 100 - 50 = 50 -. GS 50 = 0, so every cell goes to headroom
    assert bench.enq(enq(3, queue=(1, 0))).reason == ADMIT
    bench.settle()
    assert bench.count("g_res", (0, 0)) == 10
    assert bench.count("g_sh", (0, 0)) == 50
    assert bench.count("g_hr", (0, 0)) == 3


# lossless accounting

def lossless_bench():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 64),
        (regs.REG_HDRM_POOL_SIZE, 32),
        (gprof(1, regs.GPROF_RESERVE), 4),
        (gprof(1, regs.GPROF_CTRL), gctrl(alpha=0, lossless=1)),
        (gprof(1, regs.GPROF_HDRM_LIMIT), 16),
        (qprof(1, regs.QPROF_RESERVE), 3),
        (gsel(0), 1),
        (qsel(0), 1),
    ])
    return bench


def test_lossless_split_into_reserve_shared_and_headroom():
    bench = lossless_bench()
    # a = 4, r = 16, TG = 64 >> 4 = 4, s = min(16, 4, 64) = 4, h = 12 <= 16 and <= 32
    # queue: b = 3, e = 17 with no egress check
    assert bench.enq(enq(20)).reason == ADMIT
    bench.settle()
    assert [bench.count(n, (0, 0)) for n in ("g_res", "g_sh", "g_hr", "q_res", "q_sh")] == [4, 4, 12, 3, 17]
    assert [bench.count(n) for n in ("sh_use_in", "hdrm_use", "sh_use_out")] == [4, 12, 17]
    assert bench.count("in_total", 0) == 20


def test_release_return_order_and_partly_from_headroom():
    bench = lossless_bench()
    assert bench.enq(enq(20)).reason == ADMIT
    bench.settle()
    # 5 cells: gh = 5 of GH 12, qs = 5 of QS 17
    assert bench.rel(rel(5)).error == regs.RERR_NONE
    bench.settle()
    assert [bench.count(n, (0, 0)) for n in ("g_res", "g_sh", "g_hr", "q_res", "q_sh")] == [4, 4, 7, 3, 12]
    # 10 cells: gh = 7, gs = 3, gr = 0 and qs = 10
    assert bench.rel(rel(10)).error == regs.RERR_NONE
    bench.settle()
    assert [bench.count(n, (0, 0)) for n in ("g_res", "g_sh", "g_hr", "q_res", "q_sh")] == [4, 1, 0, 3, 2]
    assert [bench.count(n) for n in ("sh_use_in", "hdrm_use", "sh_use_out")] == [1, 0, 2]
    # 5 cells: gs = 1, gr = 4 and qs = 2, qr = 3
    assert bench.rel(rel(5)).error == regs.RERR_NONE
    bench.settle()
    assert [bench.count(n, (0, 0)) for n in ("g_res", "g_sh", "g_hr", "q_res", "q_sh")] == [0, 0, 0, 0, 0]
    assert [bench.count(n) for n in ("sh_use_in", "hdrm_use", "sh_use_out")] == [0, 0, 0]


def test_drop_hdrm_by_group_limit_and_by_pool():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 64),
        (regs.REG_HDRM_POOL_SIZE, 16),
        (gprof(1, regs.GPROF_CTRL), gctrl(alpha=0, lossless=1)),
        (gprof(1, regs.GPROF_HDRM_LIMIT), 8),
        (gprof(2, regs.GPROF_CTRL), gctrl(alpha=0, lossless=1)),
        (gprof(2, regs.GPROF_HDRM_LIMIT), 50),
        (gsel(0), 0x21),
    ])
    # TG = 4: s = 4, h = 16 > limit 8
    verdict = bench.enq(enq(20, group=(0, 0), queue=(2, 3)))
    assert (verdict.admit, verdict.reason) == (0, HDRM)
    # s = 4, h = 8 fits the limit and FH = 16
    assert bench.enq(enq(12)).reason == ADMIT
    bench.settle()
    # TG = 60 >> 4 = 3 -. GS 4 = 0, so h = 1 and GH 9 > 8
    assert bench.enq(enq(1)).reason == HDRM
    # group (0, 1) with limit 50: TG = 3, s = 3, h = 9 > FH = 16 - 8 = 8
    assert bench.enq(enq(12, group=(0, 1))).reason == HDRM
    assert bench.enq(enq(11, group=(0, 1))).reason == ADMIT
    bench.settle()
    model = bench.model
    assert [bench.count(n, (0, 1)) for n in ("g_res", "g_sh", "g_hr")] == [0, 3, 8]
    assert bench.count("hdrm_use") == 16
    assert model.errors("hdrm_ovf") == 3
    assert model.stat("g_hdrm_ovf", (0, 0)) == 2
    assert model.stat("g_hdrm_ovf", (0, 1)) == 1
    assert model.stat("q_drops", (2, 3)) == 1
    assert model.stat("q_drops", (0, 0)) == 2
    assert model.irq_status() == 1 << regs.IRQ_HDRM_OVF_BIT
    assert bench.read(gstat(0, 0, regs.GSTAT_HDRM_OVF)) == (2, 0)
    assert bench.read(regs.REG_HDRM_OVF_COUNT) == (3, 0)
    assert bench.read(regs.REG_HDRM_OVF_COUNT) == (0, 0)


def test_lossless_headroom_pool_exact_between_lanes():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 16),
        (regs.REG_HDRM_POOL_SIZE, 10),
        (gprof(1, regs.GPROF_CTRL), gctrl(alpha=0, lossless=1)),
        (gprof(1, regs.GPROF_HDRM_LIMIT), 40),
        (gsel(0), 0x11),
    ])
    # TG = 1: lane 0 s = 1, h = 6, lane 1 s = 1, h = 5 > FH = 4
    verdicts, _ = bench.step(enq=(enq(7), enq(6, group=(0, 1))))
    assert reasons(verdicts) == [ADMIT, HDRM]
    verdicts, _ = bench.step(enq=(enq(5, group=(0, 1)), None))
    assert verdicts[0].reason == ADMIT


# marking

def test_lfsr_sequence_of_each_lane():
    # 16 Galois steps with 0xB400 from the seeds 0xACE1 and 0x5EED
    words = {0: [0xACE1, 0xEB62, 0x330D, 0x8777], 1: [0x5EED, 0xFF3C, 0xAFED, 0x2BD4]}
    word = regs.LFSR_SEED_0
    for _ in range(16):
        word = lfsr_step(word)
    assert word == words[0][1]
    for lane in (0, 1):
        for boundary, expected in ((0, 1), (-1, 0)):
            bench = Bench()
            settings = [(curve_k(0, k), 0x7FFF) for k in range(1, 5)]
            settings += [(qprof(0, regs.QPROF_CTRL), qctrl(ecn=1))]
            bench.configure(settings)
            assert bench.enq(enq(40)).reason == ADMIT
            bench.settle()
            assert bench.model.lfsr[lane] == words[lane][0]
            for index in range(3):
                # p = word marks, p = word - 1 does not, and the lane leaps either way
                bench.write(curve_p(0, 0), words[lane][index] + boundary)
                bench.commit()
                ops = [None, None]
                ops[lane] = rel(1, ect=1)
                _, responses = bench.step(rel=tuple(ops))
                assert responses[lane].mark == expected
                assert bench.model.lfsr[lane] == words[lane][index + 1]
                assert bench.model.lfsr[1 - lane] == words[1 - lane][0]


def test_release_without_ect_or_ecn_does_not_compare():
    bench = Bench()
    bench.configure([(curve_p(0, 0), 0xFFFF), (qsel(0), 0x10), (qprof(1, regs.QPROF_CTRL), qctrl(ecn=1))])
    assert bench.enq(enq(10)).reason == ADMIT
    assert bench.enq(enq(10, queue=(0, 1))).reason == ADMIT
    bench.settle()
    assert bench.rel(rel(1, ect=0, queue=(0, 1))).mark == 0
    assert bench.rel(rel(1, ect=1, queue=(0, 0))).mark == 0
    assert bench.model.lfsr == [regs.LFSR_SEED_0, regs.LFSR_SEED_1]
    assert bench.rel(rel(1, ect=1, queue=(0, 1))).mark == 1


def test_curve_probability_segments_and_saturation():
    bench = Bench()
    bench.configure([
        (curve_k(1, 0), 10), (curve_k(1, 1), 20), (curve_k(1, 2), 20),
        (curve_k(1, 3), 40), (curve_k(1, 4), 50),
        (curve_p(1, 0), 0x1000), (curve_p(1, 1), 0x2000),
        (curve_p(1, 2), 0x3000), (curve_p(1, 3), 0xFFF0),
        (curve_slope(1, 0), slope(term(4), term(1, right=1))),
        (curve_slope(1, 2), slope(term(15, right=1))),
        (curve_slope(1, 3), slope(term(15))),
    ])
    model = bench.model
    assert model.probability(1, 9) == 0
    # x = 5: (5 << 4) + (5 >> 1) = 82
    assert model.probability(1, 15) == 0x1000 + 82
    # K1 = K2 = 20: the zero-width segment 1 is never chosen
    assert model.probability(1, 20) == 0x3000
    # 5 >> 15 = 0
    assert model.probability(1, 25) == 0x3000
    # 0xFFF0 + (1 << 15) saturates
    assert model.probability(1, 41) == 0xFFFF
    assert model.probability(1, 40) == 0xFFF0
    assert model.probability(1, 50) == 0xFFFF


def test_slope_decides_mark_at_lfsr_word():
    # K0 = 0, P0 = 0xACE1 - 82, slope (x << 4) + (x >> 1): depth 5 gives p = 0xACE1
    for depth, expected in ((5, 1), (4, 0)):
        bench = Bench()
        settings = [(curve_k(0, k), 0x7FFF) for k in range(1, 5)]
        settings += [
            (curve_p(0, 0), 0xACE1 - 82),
            (curve_slope(0, 0), slope(term(4), term(1, right=1))),
            (qprof(0, regs.QPROF_CTRL), qctrl(ecn=1)),
        ]
        bench.configure(settings)
        assert bench.enq(enq(depth)).reason == ADMIT
        bench.settle()
        assert bench.rel(rel(1, ect=1)).mark == expected


def test_curve_step_with_k0_equal_k4():
    bench = Bench()
    bench.configure([(curve_k(0, k), 10) for k in range(5)] + [(qprof(0, regs.QPROF_CTRL), qctrl(ecn=1))])
    assert bench.enq(enq(10)).reason == ADMIT
    bench.settle()
    # D = 10 >= K4 gives 0xFFFF, D = 9 < K0 gives 0
    assert bench.rel(rel(1, ect=1)).mark == 1
    bench.settle()
    marks = [bench.rel(rel(1, ect=1)).mark for _ in range(9)]
    assert marks == [0] * 9
    assert bench.model.stat("q_marks", (0, 0)) == 1


@pytest.mark.parametrize("probability, expected", [(0, 0), (0xFFFF, 1)])
def test_probability_zero_and_full(probability, expected):
    bench = Bench()
    settings = [(curve_k(0, k), 0x7FFF) for k in range(1, 5)]
    settings += [(curve_p(0, 0), probability), (qprof(0, regs.QPROF_CTRL), qctrl(ecn=1))]
    bench.configure(settings)
    for _ in range(4):
        assert bench.enq(enq(50)).reason == ADMIT
    bench.settle()
    for _ in range(100):
        _, responses = bench.step(rel=(rel(1, ect=1), rel(1, ect=1)))
        assert [r.mark for r in responses] == [expected, expected]
    bench.settle()
    assert bench.model.stat("q_marks", (0, 0)) == 200 * expected
    assert bench.read(qstat(0, 0, regs.QSTAT_MARKS)) == (200 * expected, 0)


def test_two_releases_of_one_queue_use_depth_at_batch_start():
    bench = Bench()
    bench.configure([(curve_k(0, k), 10) for k in range(5)] + [(qprof(0, regs.QPROF_CTRL), qctrl(ecn=1))])
    assert bench.enq(enq(10)).reason == ADMIT
    bench.settle()
    # both see D = 10 although lane 0 leaves 9
    _, responses = bench.step(rel=(rel(1, ect=1), rel(1, ect=1)))
    assert [r.mark for r in responses] == [1, 1]


def test_ewma_updates_and_weight_change():
    bench = Bench()
    bench.configure([
        (regs.REG_EWMA_WEIGHT, 2),
        (qprof(0, regs.QPROF_CTRL), qctrl(ewma=1)),
    ])
    model = bench.model

    def ewma():
        bench.settle()
        return bench.count("q_ewma", (0, 0))

    assert bench.enq(enq(30)).reason == ADMIT
    assert ewma() == 0
    # A = 0 + ((20 - 0) << 8)
    bench.rel(rel(10))
    assert ewma() == 5120
    # A = 5120 + ((12 - 5) << 8)
    bench.rel(rel(8))
    assert ewma() == 6912
    # w = 4: A = 6912 + ((10 - 6) << 6)
    bench.configure([(regs.REG_EWMA_WEIGHT, 4)])
    bench.rel(rel(2))
    assert ewma() == 7168
    # w = 15 acts as 10: A = 7168 + (9 - 7)
    bench.configure([(regs.REG_EWMA_WEIGHT, 15)])
    bench.rel(rel(1))
    assert ewma() == 7170
    # Dend follows all four operations: 9 - 1 + 5 = 13, A = 7170 + 6
    bench.step(enq=(enq(5), None), rel=(rel(1), None))
    assert ewma() == 7176
    # two releases of the queue update once: Dend = 11, A = 7176 + 4
    bench.step(rel=(rel(1), rel(1)))
    assert ewma() == 7180
    # an enqueue alone and a failed release do not update
    bench.enq(enq(1))
    bench.rel(rel(60))
    assert ewma() == 7180
    # w = 0: A = 7180 + ((11 - 7) << 10), the fraction 12 stays
    bench.configure([(regs.REG_EWMA_WEIGHT, 0)])
    bench.rel(rel(1))
    assert ewma() == 11 * 1024 + 12
    # w = 1 with a negative difference: A = 11276 + ((1 - 11) << 9)
    bench.configure([(regs.REG_EWMA_WEIGHT, 1)])
    bench.rel(rel(10))
    assert ewma() == 11276 - 5120
    assert bench.read(qcnt(0, 0, regs.QCNT_EWMA)) == (6156, 0)
    assert model.exact("q_ewma", (0, 0)) == 6156


def test_ewma_depth_drives_marking():
    bench = Bench()
    bench.configure([
        (regs.REG_EWMA_WEIGHT, 0),
        (qprof(0, regs.QPROF_CTRL), qctrl(ecn=1, ewma=1)),
    ] + [(curve_k(0, k), 5) for k in range(5)])
    assert bench.enq(enq(10)).reason == ADMIT
    bench.settle()
    # A = 0 before the first release, so D = 0 < 5 although QR + QS = 10
    assert bench.rel(rel(1, ect=1)).mark == 0
    # w = 0 gives A = 9 << 10, so D = 9 while the queue holds 1 after this release
    assert bench.rel(rel(8, ect=1)).mark == 1
    assert bench.rel(rel(1, ect=1)).mark == 0


# PFC

def pfc_bench(xon=10, refresh=0, quanta=0x1234):
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 100),
        (gprof(1, regs.GPROF_CTRL), gctrl(alpha=3, lossless=1)),
        (gprof(1, regs.GPROF_XON_OFFSET), xon),
        (gsel(0), 1),
        (pfc(0, regs.PFC_CTRL), 1),
        (pfc(0, regs.PFC_QUANTA), quanta),
        (pfc(0, regs.PFC_REFRESH), refresh),
    ])
    return bench


def presented(bench, port=0):
    return bench.model.pfc_presented(port)


def raise_xoff(bench):
    """Enqueue 40 cells at batch n and return n; X is set from cycle n + 5."""
    start = bench.edge
    # TG = 100 >> 1 = 50, so all 40 cells are shared
    assert bench.enq(enq(40)).reason == ADMIT
    return start


def test_xoff_set_and_timing():
    bench = pfc_bench()
    start = raise_xoff(bench)
    model = bench.model
    # cycle n + 4: GS = 40 >= TG = 60 >> 1 = 30
    bench.idle(COUNTER_LAG - 1)
    assert bench.count("g_sh", (0, 0)) == 0
    bench.idle()
    assert bench.edge - 1 == start + COUNTER_LAG
    assert bench.count("g_sh", (0, 0)) == 40
    assert bench.count("g_xoff", (0, 0)) == 0
    assert presented(bench) == (0, 0, [0] * 8)
    # a read completing at this edge returns X of its last access cycle, still clear
    assert model.apb_read(bench.edge, gcnt(0, 0, regs.GCNT_STATE)) == (0, 0)
    bench.idle()
    assert bench.count("g_xoff", (0, 0)) == 1
    assert model.apb_read(bench.edge, gcnt(0, 0, regs.GCNT_STATE)) == (1, 0)
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    # stalled: stays pending
    bench.idle(5)
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    # taken at the next edge with ready
    bench.idle(ready=0b0001)
    assert presented(bench) == (0, 0, [0] * 8)
    assert bench.count("g_xoff", (0, 0)) == 1
    # X counts from cycle n + 5; this read completes at edge n + 12
    bench.idle(COUNTER_LAG)
    read_edge = bench.edge
    assert bench.read(gstat(0, 0, regs.GSTAT_XOFF_CYCLES)) == (read_edge - (start + 5), 0)
    assert bench.read(gstat(0, 0, regs.GSTAT_XOFF_CYCLES)) == (1, 0)
    assert model.stat("g_xoff_cycles", (0, 0)) == bench.edge - (start + 5)


def test_xoff_clear_with_xon_offset():
    bench = pfc_bench(xon=10)
    raise_xoff(bench)
    bench.settle()
    bench.idle(ready=1)
    assert bench.count("g_xoff", (0, 0)) == 1
    # GS = 30, TG = 70 >> 1 = 35: no set, 30 < 35 - 10 fails, X holds
    bench.rel(rel(10))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 1
    assert presented(bench)[0] == 0
    # GS = 20, TG = 40: 20 < 30 clears, and the XON is pending with quanta 0
    bench.rel(rel(10))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 0
    assert presented(bench) == (1, 1, [0] * 8)


def test_xoff_empty_group_with_threshold_at_offset():
    bench = pfc_bench(xon=47)
    raise_xoff(bench)
    bench.settle()
    # GS = 5, TG = 95 >> 1 = 47, TG -. 47 = 0: GS < 0 never holds, X stays
    bench.rel(rel(35))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 1
    # an empty group clears whatever the offset
    bench.rel(rel(5))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 0
    # the same with the offset above TG
    bench.configure([(gprof(1, regs.GPROF_XON_OFFSET), 1000)])
    raise_xoff(bench)
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 1
    bench.rel(rel(39))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 1
    bench.rel(rel(1))
    bench.settle()
    assert bench.count("g_xoff", (0, 0)) == 0


def test_headroom_use_sets_xoff():
    bench = Bench()
    bench.configure([
        (regs.REG_SHARED_POOL_SIZE, 1000),
        (regs.REG_HDRM_POOL_SIZE, 100),
        (gprof(1, regs.GPROF_CTRL), gctrl(alpha=0, lossless=1)),
        (gprof(1, regs.GPROF_HDRM_LIMIT), 100),
        (gsel(2), 1 << 12),
        (pfc(2, regs.PFC_CTRL), 1),
    ])
    # lossy traffic over 16 queues leaves F = 1000 - 990 = 10
    for index in range(16):
        length = 63 if index < 15 else 45
        assert bench.enq(enq(length, queue=(index % 4, index // 4))).reason == ADMIT
    bench.settle()
    assert bench.count("sh_use_in") == 990
    # group (2, 3): TG = 10 >> 4 = 0, so s = 0 and h = 5
    assert bench.enq(enq(5, group=(2, 3))).reason == ADMIT
    bench.settle()
    assert bench.count("g_sh", (2, 3)) == 0
    assert bench.count("g_hr", (2, 3)) == 5
    # GH > 0 sets XOFF with GS = 0
    assert bench.count("g_xoff", (2, 3)) == 1
    assert presented(bench, 2) == (1, 1 << 3, [0, 0, 0, 0xFFFF, 0, 0, 0, 0])
    assert presented(bench, 0) == (0, 0, [0] * 8)
    bench.rel(rel(5, group=(2, 3)))
    bench.settle()
    assert bench.count("g_xoff", (2, 3)) == 0
    assert presented(bench, 2) == (1, 1 << 3, [0] * 8)


def test_leaving_eligibility_clears_xoff_at_once():
    bench = pfc_bench()
    raise_xoff(bench)
    bench.settle()
    bench.idle(ready=1)
    model = bench.model
    bench.write(pfc(0, regs.PFC_CTRL), 0)
    # commit at edge c: xoff of cycle c is 0, X falls at edge c + 1
    commit_edge = bench.edge
    model.apb_write(commit_edge, regs.REG_COMMIT, 1, 0xF)
    bench.step()
    assert bench.count("g_xoff", (0, 0)) == 1
    bench.step()
    assert bench.count("g_xoff", (0, 0)) == 0
    assert presented(bench) == (1, 1, [0] * 8)


def test_change_during_stall_replaces_pending_state():
    bench = pfc_bench()
    raise_xoff(bench)
    bench.settle()
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    # the stream stalls while X falls, so the pending XOFF becomes an XON
    bench.configure([(pfc(0, regs.PFC_CTRL), 0)])
    assert bench.count("g_xoff", (0, 0)) == 0
    assert presented(bench) == (1, 1, [0] * 8)
    bench.idle(ready=1)
    assert presented(bench) == (0, 0, [0] * 8)


def test_take_meeting_a_change_stays_pending():
    bench = pfc_bench()
    raise_xoff(bench)
    bench.settle()
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    # commit at edge c: xoff(c) = 0 while X(c) = 1, and the take at edge c + 1
    # keeps the priority pending with the new state
    bench.write(pfc(0, regs.PFC_CTRL), 0)
    bench.model.apb_write(bench.edge, regs.REG_COMMIT, 1, 0xF)
    bench.step()
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    bench.step(ready=1)
    assert presented(bench) == (1, 1, [0] * 8)
    bench.step(ready=1)
    assert presented(bench) == (0, 0, [0] * 8)


def test_refresh_expiry_and_stall():
    bench = pfc_bench(refresh=3)
    raise_xoff(bench)
    bench.settle()
    assert presented(bench)[0] == 1
    # take at edge k + 1 loads R = 3, and the expiry at edge k + 4 raises the
    # request again although the stream has stalled since the take
    bench.step(ready=1)
    valid = []
    for _ in range(3):
        bench.step(ready=0)
        valid.append(presented(bench)[0])
    assert valid == [0, 0, 1]
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    assert bench.model._timer[0] == 0
    # stalled after the expiry: stays pending, the timer stays at 0
    for _ in range(10):
        bench.step(ready=0)
        assert presented(bench)[0] == 1
    bench.step(ready=1)
    assert presented(bench)[0] == 0
    assert bench.model._timer[0] == 3
    # with a refresh interval of 0 the request is sent once
    bench = pfc_bench(refresh=0)
    raise_xoff(bench)
    bench.settle()
    bench.step(ready=1)
    for _ in range(20):
        bench.step(ready=1)
        assert presented(bench)[0] == 0


def test_take_and_expiry_meeting():
    bench = pfc_bench(refresh=3)
    model = bench.model
    raise_xoff(bench)
    bench.settle()
    bench.write(pfc(0, regs.PFC_CTRL), 0)
    # take at edge a: R = 3
    bench.step(ready=1)
    assert model._timer[0] == 3 and presented(bench)[0] == 0
    # commit at a + 1: X falls at a + 2 after R counted 2 and 1
    model.apb_write(bench.edge, regs.REG_COMMIT, 1, 0xF)
    bench.step()
    bench.step()
    assert bench.count("g_xoff", (0, 0)) == 0 and model._timer[0] == 1
    assert presented(bench) == (1, 1, [0] * 8)
    # the XON is taken and R holds 1 while X is clear
    model.apb_write(bench.edge, pfc(0, regs.PFC_CTRL), 1, 0xF)
    bench.step(ready=1)
    assert presented(bench)[0] == 0 and model._timer[0] == 1
    model.apb_write(bench.edge, regs.REG_COMMIT, 1, 0xF)
    bench.step()
    bench.step()
    assert bench.count("g_xoff", (0, 0)) == 1 and model._timer[0] == 1
    assert presented(bench) == (1, 1, [0x1234] + [0] * 7)
    # a take at the edge where R = 1 reloads and raises no new request
    bench.step(ready=1)
    assert model._timer[0] == 3
    assert presented(bench)[0] == 0
    bench.step(ready=1)
    assert model._timer[0] == 2 and presented(bench)[0] == 0


def test_expiry_without_take_when_ready_is_low():
    bench = pfc_bench(refresh=3)
    model = bench.model
    raise_xoff(bench)
    bench.settle()
    bench.step(ready=1)
    bench.step()
    bench.step()
    assert model._timer[0] == 1
    bench.step()
    assert model._timer[0] == 0 and presented(bench)[0] == 1


# statistics, interrupts and reset

def test_irq_status_enable_and_clear_meeting_event():
    bench = Bench()
    bench.configure([(regs.REG_SHARED_POOL_SIZE, 64)])
    model = bench.model
    start = bench.edge
    assert bench.enq(enq(0)).reason == MALFORMED
    bench.idle(COUNTER_LAG)
    assert model.irq_status() == 1 << regs.IRQ_MALFORMED_BIT
    assert model.irq() == 0
    bench.write(regs.REG_IRQ_ENABLE, 1 << regs.IRQ_MALFORMED_BIT)
    assert model.irq() == 1
    assert bench.read(regs.REG_IRQ_STATUS) == (1 << regs.IRQ_MALFORMED_BIT, 0)
    bench.write(regs.REG_IRQ_STATUS, 1 << regs.IRQ_MALFORMED_BIT)
    assert model.irq_status() == 0 and model.irq() == 0
    # a clear that meets an event of the same bit leaves it set
    start = bench.edge
    assert bench.enq(enq(0)).reason == MALFORMED
    bench.idle(COUNTER_LAG - 1)
    model.apb_write(start + COUNTER_LAG, regs.REG_IRQ_STATUS, 0xFFFFFFFF, 0xF)
    bench.step()
    assert model.irq_status() == 1 << regs.IRQ_MALFORMED_BIT
    # a read of a statistic that meets an event leaves it for the next read
    start = bench.edge
    bench.enq(enq(0))
    bench.idle(COUNTER_LAG - 1)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (2, 0)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (1, 0)
    assert model.errors("malformed") == 3


def test_bus_value_of_read_to_clear():
    bench = Bench()
    bench.configure([])
    model = bench.model
    first = bench.edge
    for _ in range(3):
        bench.enq(enq(0))
    # an access from its setup phase in the first batch's cycle + 4 to its completing edge at + 6 sees one or
    # two events counted
    bench.idle(COUNTER_LAG - 1)
    start = first + COUNTER_LAG + 1
    assert bench.edge == first + 6
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 0, start) is False
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 3, start) is False
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 2, start) is True
    bench.settle()
    assert bench.read(regs.REG_MALFORMED_COUNT) == (1, 0)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (0, 0)
    # without a setup edge the longest access is taken, which reaches back before any of them was counted
    for _ in range(3):
        bench.enq(enq(0))
    bench.idle(COUNTER_LAG)
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 0) is True
    bench.step()
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 4) is False
    assert model.rc_accept(bench.edge, regs.REG_MALFORMED_COUNT, 3) is True


def test_preset_and_saturation():
    bench = Bench()
    bench.configure([(regs.REG_SHARED_POOL_SIZE, 0)])
    model = bench.model
    stat_max = (1 << regs.STAT_W) - 1
    # four malformed requests of one batch carry the counter past the limit
    model.preset("malformed", None, stat_max - 2)
    assert model.unread("malformed") == stat_max - 2
    bench.step(enq=(enq(0), enq(0)), rel=(rel(0), rel(0)))
    bench.settle()
    assert model.unread("malformed") == stat_max
    assert bench.read(regs.REG_MALFORMED_COUNT) == (stat_max, 0)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (0, 0)
    bench.step(enq=(enq(0), enq(0)))
    bench.settle()
    assert bench.read(regs.REG_MALFORMED_COUNT) == (2, 0)
    # the reads add up to the total, less the two events the saturated read dropped
    assert model.errors("malformed") == stat_max + 2
    # with no shared pool every lossy packet is DROP_THRESH: two below, at and past the limit
    drops = qstat(0, 0, regs.QSTAT_DROPS)
    for headroom, value in ((3, stat_max - 1), (2, stat_max), (1, stat_max)):
        model.preset("q_drops", (0, 0), stat_max - headroom)
        assert bench.step(enq=(enq(1), enq(1)))[0] == [
            Verdict(0, 0, THRESH), Verdict(0, 0, THRESH)]
        bench.settle()
        assert bench.read(drops) == (value, 0)
        assert bench.read(drops) == (0, 0)
    # events still in flight at the preset are counted on top of it
    bench.step(enq=(enq(1), enq(1)))
    model.preset("q_drops", (0, 0), 5)
    bench.settle()
    assert model.unread("q_drops", (0, 0)) == 7
    # a bus value of STAT_MAX after the events are counted takes all of them
    model.preset("q_drops", (0, 0), stat_max)
    bench.step(enq=(enq(1), None))
    bench.settle()
    assert model.rc_accept(bench.edge, drops, stat_max, bench.edge - 2) is True
    assert model.unread("q_drops", (0, 0)) == 0
    bench.step(enq=(enq(1), None))
    bench.settle()
    assert model.rc_accept(bench.edge, drops, 2, bench.edge - 2) is False
    assert model.rc_accept(bench.edge, drops, 1, bench.edge - 2) is True
    with pytest.raises(ValueError):
        model.preset("rel_err", None, stat_max + 1)


def test_saturated_read_under_traffic():
    bench = Bench()
    bench.configure([(regs.REG_SHARED_POOL_SIZE, 0)])
    model = bench.model
    stat_max = (1 << regs.STAT_W) - 1
    index = (0, 0)
    drops = qstat(0, 0, regs.QSTAT_DROPS)
    both = (enq(1), enq(1))
    # two drops a batch from edge first on, so cycle first + 4 + k counts 2k + 2 of them
    model.preset("q_drops", index, stat_max - 4)
    first = bench.edge
    for _ in range(8):
        bench.step(enq=both)

    # saturated read from its setup phase in cycle first + 6 to cycle + 7, which count 2 and 4 past the limit
    assert model.rc_accept(bench.edge, drops, stat_max - 1, first + 7) is False
    assert model.rc_accept(bench.edge, drops, stat_max, first + 7) is True
    bench.step(enq=both)
    assert model.unread_range("q_drops", index) == (2, 4)
    with pytest.raises(ValueError):
        model.unread("q_drops", index)

    # the read right behind it, over cycles first + 8 and + 9, takes what the first left and what came since
    bench.step(enq=both)
    for value in (1, 7):
        assert model.rc_accept(bench.edge, drops, value, first + 9) is False
    assert model.rc_accept(bench.edge, drops, 4, first + 9) is True

    # after a drain the read closes the range: 10 means the first read cut at first + 6 and the second at + 8
    bench.settle()
    assert model.counted("q_drops", index) == stat_max + 16
    assert model.unread_range("q_drops", index) == (8, 10)
    for value in (7, 11):
        assert model.rc_accept(bench.edge, drops, value, bench.edge - 2) is False
    assert model.rc_accept(bench.edge, drops, 10, bench.edge - 2) is True
    bench.step()
    assert model.unread("q_drops", index) == 0
    assert bench.read(drops) == (0, 0)
    # the reads add up to every event but the 2 past the limit at the first cut
    assert model.stat("q_drops", index) == stat_max + 4 + 10


def test_xoff_cycles_preset_and_saturation():
    bench = pfc_bench()
    model = bench.model
    stat_max = (1 << regs.STAT_W) - 1
    index = (0, 0)
    cycles = gstat(0, 0, regs.GSTAT_XOFF_CYCLES)
    model.preset("g_xoff_cycles", index, stat_max - 3)
    assert model.unread("g_xoff_cycles", index) == stat_max - 3
    start = raise_xoff(bench)
    bench.idle(COUNTER_LAG + 1)
    assert model.unread("g_xoff_cycles", index) == stat_max - 2

    # X is set from cycle start + 5, so cycles start + 8 and + 9 count 1 and 2 past the limit
    bench.idle(4)
    assert bench.edge == start + 10
    assert model.unread("g_xoff_cycles", index) == stat_max
    assert model.rc_accept(bench.edge, cycles, stat_max, start + 9) is True
    bench.idle()
    assert model.unread_range("g_xoff_cycles", index) == (1, 2)
    bench.idle()
    for value in (0, 4):
        assert model.rc_accept(bench.edge, cycles, value, start + 11) is False
    assert model.rc_accept(bench.edge, cycles, 2, start + 11) is True

    # release the cells, so X clears, and read with the count still
    bench.rel(rel(40))
    bench.settle()
    assert bench.count("g_xoff", index) == 0
    end = bench.edge
    bench.idle(4)
    through = model.counted("g_xoff_cycles", index)
    assert model.unread_range("g_xoff_cycles", index) == (through - (stat_max + 4), through - (stat_max + 3))
    value = through - (stat_max + 3)
    assert model.rc_accept(bench.edge, cycles, value, end + 1) is True
    bench.step()
    assert bench.read(cycles) == (0, 0)
    assert model.stat("g_xoff_cycles", index) == stat_max + 2 + value
    # a run that has ended counts only up to its last cycle
    assert model.counted("g_xoff_cycles", index) == through


def test_reset_clears_everything():
    bench = pfc_bench(refresh=5)
    model = bench.model
    raise_xoff(bench)
    bench.configure([(qprof(0, regs.QPROF_CTRL), qctrl(ecn=1, ewma=1)), (curve_p(0, 0), 0xFFFF)])
    bench.step(rel=(rel(1, ect=1), rel(1, ect=1)))
    bench.enq(enq(0))
    bench.settle()
    assert model.lfsr != [regs.LFSR_SEED_0, regs.LFSR_SEED_1]
    assert bench.count("g_xoff", (0, 0)) == 1
    model.reset()
    bench.edge += 20
    assert bench.read(regs.REG_SHARED_POOL_SIZE) == (16384, 0)
    assert bench.read(gsel(0)) == (0, 0)
    assert bench.read(regs.REG_MALFORMED_COUNT) == (0, 0)
    assert model.lfsr == [regs.LFSR_SEED_0, regs.LFSR_SEED_1]
    assert presented(bench) == (0, 0, [0] * 8)
    assert bench.count("g_xoff", (0, 0)) == 0
    assert bench.count("q_ewma", (0, 0)) == 0
    assert model.stat("g_xoff_cycles", (0, 0)) == 0
    assert model.stat("q_marks", (0, 0)) == 0
    # a release of a packet admitted before the reset finds empty counters
    assert bench.rel(rel(1)).error == regs.RERR_COUNT


# whole-model checks

def random_config(bench, rng):
    cells = bench.model.num_cells
    small = max(cells // 1024, 1)
    settings = [
        (regs.REG_SHARED_POOL_SIZE, rng.randrange(cells // 4, cells // 2)),
        (regs.REG_HDRM_POOL_SIZE, rng.randrange(0, cells // 4)),
        (regs.REG_EWMA_WEIGHT, rng.randrange(16)),
    ]
    for index in range(regs.NUM_GPROF):
        settings += [
            (gprof(index, regs.GPROF_RESERVE), rng.randrange(0, 2 * small + 1)),
            (gprof(index, regs.GPROF_CTRL), gctrl(rng.randrange(8), rng.randrange(2))),
            (gprof(index, regs.GPROF_HDRM_LIMIT), rng.randrange(0, cells // 8)),
            (gprof(index, regs.GPROF_XON_OFFSET), rng.randrange(0, cells // 8)),
        ]
    for index in range(regs.NUM_QPROF):
        settings += [
            (qprof(index, regs.QPROF_RESERVE), rng.randrange(0, 2 * small + 1)),
            (qprof(index, regs.QPROF_CTRL), qctrl(rng.randrange(8), rng.randrange(2), rng.randrange(2), rng.randrange(4))),
        ]
    for curve in range(regs.NUM_CURVES):
        knees = sorted(rng.randrange(0, cells // 8) for _ in range(5))
        for k in range(5):
            settings.append((curve_k(curve, k), knees[k]))
        for i in range(4):
            settings.append((curve_p(curve, i), rng.randrange(0x10000)))
            settings.append((curve_slope(curve, i), rng.randrange(0x4000) & 0x3F3F))
    for port in range(bench.model.num_ports):
        settings += [
            (gsel(port), rng.randrange(1 << 32)),
            (qsel(port), rng.randrange(1 << 32)),
            (pfc(port, regs.PFC_CTRL), rng.randrange(2)),
            (pfc(port, regs.PFC_QUANTA), rng.randrange(0x10000)),
            (pfc(port, regs.PFC_REFRESH), rng.choice([0, 1, 2, 5, 17])),
        ]
    return settings


def check_pfc_against_equations(model, previous, ready):
    """Recompute X, P and R of every group from the equations, cycle by cycle."""
    cfg = model._cfg
    visible = model._visible
    free = max(cfg.shared_pool - model.counter("sh_use_in"), 0)
    state = {}
    for group in range(model.num_groups):
        port = group // model.num_prios
        x, p, r, xoff = previous[group]
        take = p and (ready >> port) & 1
        expire = x and r == 1 and not take
        p_next = int(bool((p and not take) or xoff != x or expire))
        if take and x:
            r_next = previous["refresh"][port]
        elif x and r > 0:
            r_next = r - 1
        else:
            r_next = r
        x_next = xoff
        gs, gh = visible[1][group], visible[2][group]
        tg = threshold(free, cfg.g_alpha[group], model.count_max)
        set_ = gh > 0 or (gs > 0 and gs >= tg)
        clear = gh == 0 and (gs == 0 or gs < max(tg - cfg.g_xon[group], 0))
        xoff_next = int(bool(cfg.eligible[group] and (set_ or (x_next and not clear))))
        assert (model._xoff_state[group], model._pending[group], model._timer[group]) == (x_next, p_next, r_next)
        assert model._xoff_next[group] == xoff_next
        state[group] = (x_next, p_next, r_next, xoff_next)
    state["refresh"] = list(cfg.refresh)
    return state


@pytest.mark.parametrize("seed, build", [
    (1, (4, 8, 16384)),
    (2, (4, 8, 16384)),
    (11, (1, 4, 4096)),
    (4, (8, 8, 65536)),
    (5, (2, 2, 32)),
])
def test_random_traffic_invariants(seed, build):
    rng = random.Random(seed)
    bench = Bench(num_ports=build[0], num_prios=build[1], num_cells=build[2])
    model = bench.model
    ports, prios = build[0], build[1]
    live = []
    history = []
    writes = []
    previous = None
    admitted = released = 0
    reasons_seen = set()
    xoff_seen = False

    def place():
        if rng.random() < 0.02:
            return rng.randrange(8), rng.randrange(8)
        return rng.randrange(ports), rng.randrange(prios)

    for edge in range(4000):
        if edge % 1000 == 0:
            writes = random_config(bench, rng) + [(regs.REG_COMMIT, 1)]
        if writes:
            address, value = writes.pop(0)
            assert model.apb_write(bench.edge, address, value, 0xF) == 0
        enqs = tuple(
            enq(rng.randrange(1, 64), place(), place()) if rng.random() < 0.9 else None
            for _ in range(2)
        )
        rels = []
        for _ in range(2):
            # congested and draining phases
            if live and rng.random() < (0.2 if edge // 250 % 2 else 0.97):
                op = live.pop(rng.randrange(len(live)))
                rels.append(rel(op.length, (op.in_port, op.prio), (op.out_port, op.queue), ect=1))
            else:
                rels.append(None)
        ready = rng.randrange(1 << ports)
        if previous is None:
            previous = {g: (model._xoff_state[g], model._pending[g], model._timer[g], model._xoff_next[g])
                        for g in range(model.num_groups)}
            previous["refresh"] = list(model._cfg.refresh)
        verdicts, responses = bench.step(enqs, tuple(rels), ready)
        previous = check_pfc_against_equations(model, previous, ready)
        xoff_seen = xoff_seen or any(model._xoff_state)
        for op, verdict in zip(enqs, verdicts):
            if op is None:
                assert verdict is None
                continue
            reasons_seen.add(verdict.reason)
            malformed = max(op.in_port, op.out_port) >= ports or max(op.prio, op.queue) >= prios
            assert (verdict.reason == MALFORMED) == malformed
            if verdict.admit:
                live.append(op)
                admitted += op.length
        for op, response in zip(rels, responses):
            if op is not None:
                assert response.error == regs.RERR_NONE
                released += op.length

        # accounting identities of the exact state
        groups = model.num_groups
        assert min(model.gr + model.gs + model.gh + model.qr + model.qs) >= 0
        assert sum(model.gs) == model.pool[0]
        assert sum(model.qs) == model.pool[1]
        assert sum(model.gh) == model.pool[2]
        assert sum(model.gr) + sum(model.gs) + sum(model.gh) == admitted - released
        assert sum(model.qr) + sum(model.qs) == admitted - released
        for port in range(model.num_ports):
            span = range(port * model.num_prios, (port + 1) * model.num_prios)
            assert model.in_total[port] == sum(model.gr[g] + model.gs[g] + model.gh[g] for g in span)
            assert model.out_total[port] == sum(model.qr[q] + model.qs[q] for q in span)
        assert all(model.ewma[q] < (model.count_max + 1) << regs.EWMA_FRAC for q in range(groups))

        # visible counters are the exact ones of four batches earlier
        history.append((list(model.gs), list(model.gh), list(model.qs), list(model.ewma), list(model.pool)))
        if len(history) > COUNTER_LAG:
            gs, gh, qs, ewma, pool = history[-1 - COUNTER_LAG]
            assert model._visible[1] == gs
            assert model._visible[2] == gh
            assert model._visible[4] == qs
            assert model._visible[8] == ewma
            assert model._visible[7] == pool

    assert {ADMIT, THRESH, POOL} <= reasons_seen
    if ports < ADDRESS_PRIOS or prios < ADDRESS_PRIOS:
        assert MALFORMED in reasons_seen
    assert xoff_seen
    assert sum(model._stats["q_marks"].total) > 0


def test_rate_of_two_by_two_batches():
    rng = random.Random(7)
    model = BvModel()
    model.apb_write(0, qprof(0, regs.QPROF_CTRL), qctrl(ecn=1, ewma=1), 0xF)
    model.apb_write(0, regs.REG_COMMIT, 1, 0xF)
    live = []
    ops = [
        enq(rng.randrange(1, 64), (rng.randrange(4), rng.randrange(8)), (rng.randrange(4), rng.randrange(8)), tag=i)
        for i in range(4096)
    ]
    started = time.perf_counter()
    for edge in range(200000):
        enqs = (ops[(2 * edge) & 4095], ops[(2 * edge + 1) & 4095])
        rels = [None, None]
        for lane in (0, 1):
            if live:
                op = live.pop()
                rels[lane] = rel(op.length, (op.in_port, op.prio), (op.out_port, op.queue), ect=1)
        verdicts, _ = model.step(edge, enqs, tuple(rels), edge & 15)
        for op, verdict in zip(enqs, verdicts):
            if verdict.admit:
                live.append(op)
    elapsed = time.perf_counter() - started
    assert elapsed < 120
