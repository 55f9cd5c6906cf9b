import random
import time

import pytest

try:
    from .sched_model import (
        DEFICIT_BOUND, DEFICIT_MIN, LEN_MAX, QUANTUM_MAX, TOKEN_BOUND, BoundError, CFG_STRICT_BIT, ERR_ENQ_OVERFLOW, ERR_ENQ_RANGE, ERR_RPT_EMPTY, ERR_RPT_ZERO,
        NODE_CFG, NODE_DEFICIT, NODE_QUANTUM, PORT_CTRL, PORT_OUTSTANDING, PORT_OVERHEAD, PORT_PAUSE_CLEAR,
        PORT_PAUSE_INCR, QUEUE_BURST, QUEUE_CFG, QUEUE_CFG_NODE_LSB, QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_PAUSE,
        QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, REG_BUILD, REG_ERR_ENABLE,
        REG_ERR_STATUS, REG_ID, TOKEN_MIN, SchedModel, node_addr, port_addr, queue_addr, floor_deficit,
    )
except ImportError:
    from sched_model import (
        DEFICIT_BOUND, DEFICIT_MIN, LEN_MAX, QUANTUM_MAX, TOKEN_BOUND, BoundError, CFG_STRICT_BIT, ERR_ENQ_OVERFLOW, ERR_ENQ_RANGE, ERR_RPT_EMPTY, ERR_RPT_ZERO,
        NODE_CFG, NODE_DEFICIT, NODE_QUANTUM, PORT_CTRL, PORT_OUTSTANDING, PORT_OVERHEAD, PORT_PAUSE_CLEAR,
        PORT_PAUSE_INCR, QUEUE_BURST, QUEUE_CFG, QUEUE_CFG_NODE_LSB, QUEUE_COUNT, QUEUE_DEFICIT, QUEUE_PAUSE,
        QUEUE_QUANTUM, QUEUE_RATE, QUEUE_SHAPE, QUEUE_TOKENS, QUEUE_TOKENS_FRAC, REG_BUILD, REG_ERR_ENABLE,
        REG_ERR_STATUS, REG_ID, TOKEN_MIN, SchedModel, node_addr, port_addr, queue_addr, floor_deficit,
    )


class Bench:
    def __init__(self, ports=4, prios=8, cells=16384):
        self.model = SchedModel(ports, prios, cells)

    def step(self, **kwargs):
        return self.model.edge(**kwargs)

    def idle(self, count=1):
        for _ in range(count):
            self.model.edge()

    def write(self, address, data, strb=0xF, **kwargs):
        return self.model.edge(write=(address, data, strb), **kwargs)

    def read(self, address):
        return self.model.read(address)

    def start(self, port=0, settings=()):
        for address, value in settings:
            assert self.write(address, value) is False
        assert self.write(port_addr(port, PORT_PAUSE_CLEAR), 0xFF) is False
        assert self.write(port_addr(port, PORT_CTRL), 1) is False

    def grant(self, port=0):
        return self.model.grant_queue[port] if self.model.grant_valid[port] else None

    def take(self, port=0, **kwargs):
        """Takes the presented grant of port at this edge, returns the grant presented after it."""
        self.model.edge(take=(port,), **kwargs)
        return self.grant(port)


def queue_cfg(strict=0, node=0):
    return strict << CFG_STRICT_BIT | node << QUEUE_CFG_NODE_LSB


# registers

def test_reset_values_and_build():
    bench = Bench()
    # BUILD = ports | prios << 4 | CNT_W << 8 | (NUM_CELLS / 256) << 16
    assert bench.read(REG_ID) == (0x42530100, False)
    assert bench.read(REG_BUILD) == (0x00400F84, False)
    assert Bench(1, 4, 4096).read(REG_BUILD) == (0x00100D41, False)
    assert Bench(8, 8, 65536).read(REG_BUILD) == (0x01001188, False)
    assert bench.read(REG_ERR_STATUS) == (0, False)
    assert bench.read(REG_ERR_ENABLE) == (0, False)
    assert bench.read(port_addr(3, PORT_CTRL)) == (0, False)
    assert bench.read(port_addr(3, PORT_PAUSE_INCR)) == (0x9600, False)
    assert bench.read(port_addr(3, PORT_OVERHEAD)) == (20, False)
    assert bench.read(port_addr(3, PORT_PAUSE_CLEAR)) == (0, False)
    assert bench.read(port_addr(3, PORT_OUTSTANDING)) == (0, False)
    assert bench.read(node_addr(3, 3, NODE_CFG)) == (0, False)
    assert bench.read(node_addr(3, 3, NODE_QUANTUM)) == (16384, False)
    assert bench.read(node_addr(3, 3, NODE_DEFICIT)) == (0, False)
    for offset, value in (
        (QUEUE_CFG, 0), (QUEUE_QUANTUM, 16384), (QUEUE_SHAPE, 0), (QUEUE_RATE, 0),
        (QUEUE_BURST, 0), (QUEUE_COUNT, 0), (QUEUE_DEFICIT, 0), (QUEUE_TOKENS, 0),
        (QUEUE_TOKENS_FRAC, 0), (QUEUE_PAUSE, 0xFFFF),
    ):
        assert bench.read(queue_addr(3, 7, offset)) == (value, False)
    assert bench.model.grant_valid == [False] * 4
    assert bench.model.irq is False


def test_reset_returns_to_reset_state():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 1, QUEUE_QUANTUM), 20000)])
    bench.step(enq=[(0, 1), (5, 0)], pfc={1: (0x01, [3] * 8)})
    bench.step()
    assert bench.grant() == 1
    bench.model.reset()
    # every register at its reset value, timers back at 0xFFFF, pointers at the top
    assert bench.read(queue_addr(0, 1, QUEUE_QUANTUM)) == (16384, False)
    assert bench.read(port_addr(0, PORT_CTRL)) == (0, False)
    assert bench.model.status == 0 and bench.model.outstanding(0) == 0
    assert bench.model.count(0, 1) == 0 and bench.model.deficit(0, 1) == 0
    assert bench.model.timer(1, 0) == 0xFFFF and bench.model.timer(0, 5) == 0xFFFF
    assert bench.grant() is None
    assert bench.model.ports[0].node_ptr == 3 and bench.model.ports[0].queue_ptr == [7] * 4


def test_access_errors():
    bench = Bench(ports=2, prios=4)
    # unaligned, unlisted, and port or queue outside the build
    assert bench.read(REG_BUILD + 1) == (0, True)
    assert bench.read(0x0008) == (0, True)
    assert bench.read(port_addr(0, 0x14)) == (0, True)
    assert bench.read(node_addr(0, 0, 0xC)) == (0, True)
    assert bench.read(queue_addr(0, 0, 0x28)) == (0, True)
    assert bench.read(0x0300) == (0, True)
    assert bench.read(port_addr(2, PORT_CTRL)) == (0, True)
    assert bench.read(node_addr(2, 0, NODE_CFG)) == (0, True)
    assert bench.read(queue_addr(2, 0, QUEUE_CFG)) == (0, True)
    assert bench.read(queue_addr(0, 4, QUEUE_CFG)) == (0, True)
    assert bench.read(queue_addr(1, 3, QUEUE_PAUSE)) == (0xFFFF, False)
    assert bench.write(port_addr(0, PORT_OVERHEAD) + 2, 7) is True
    assert bench.write(queue_addr(0, 4, QUEUE_QUANTUM), 20000) is True
    assert bench.write(port_addr(2, PORT_CTRL), 1) is True
    assert bench.read(port_addr(0, PORT_OVERHEAD)) == (20, False)

    # writes to read-only registers
    for address in (
        REG_ID, REG_BUILD, port_addr(1, PORT_OUTSTANDING), node_addr(1, 2, NODE_DEFICIT),
        queue_addr(1, 3, QUEUE_COUNT), queue_addr(1, 3, QUEUE_DEFICIT), queue_addr(1, 3, QUEUE_TOKENS),
        queue_addr(1, 3, QUEUE_TOKENS_FRAC), queue_addr(1, 3, QUEUE_PAUSE),
    ):
        assert bench.write(address, 0x5) is True
    assert bench.read(queue_addr(1, 3, QUEUE_COUNT)) == (0, False)
    assert bench.read(REG_ID) == (0x42530100, False)

    # quantum range 16383 to 1048575, checked on the merged 32-bit value
    address = queue_addr(1, 2, QUEUE_QUANTUM)
    assert bench.write(address, 16382) is True
    assert bench.read(address) == (16384, False)
    assert bench.write(address, 16383) is False
    assert bench.read(address) == (16383, False)
    assert bench.write(address, 1048575) is False
    assert bench.write(address, 1048576) is True
    assert bench.write(address, 0x01000000 | 20000) is True
    assert bench.read(address) == (1048575, False)
    assert bench.write(node_addr(1, 2, NODE_QUANTUM), 0) is True
    assert bench.read(node_addr(1, 2, NODE_QUANTUM)) == (16384, False)
    # lane 0 alone: 0x4000 | 0x78 from pwdata 0x12345678
    assert bench.write(node_addr(1, 2, NODE_QUANTUM), 0x12345678, strb=0x1) is False
    assert bench.read(node_addr(1, 2, NODE_QUANTUM)) == (0x4078, False)
    # lane 2 alone: 0x104078 is above 1048575
    assert bench.write(node_addr(1, 2, NODE_QUANTUM), 0x00100000, strb=0x4) is True
    assert bench.read(node_addr(1, 2, NODE_QUANTUM)) == (0x4078, False)


def test_byte_strobes_and_field_masks():
    bench = Bench()
    overhead = port_addr(1, PORT_OVERHEAD)
    # lane 1 alone leaves [7:0] at 20
    assert bench.write(overhead, 0xAABBCC33, strb=0x2) is False
    assert bench.read(overhead) == (20, False)
    assert bench.write(overhead, 0xAABBCC33, strb=0x1) is False
    assert bench.read(overhead) == (0x33, False)
    rate = queue_addr(2, 5, QUEUE_RATE)
    assert bench.write(rate, 0xFFABCDEF, strb=0x4) is False
    assert bench.read(rate) == (0xAB0000, False)
    assert bench.write(rate, 0xFFABCDEF, strb=0x9) is False
    assert bench.read(rate) == (0xAB00EF, False)
    # [19:0] of a burst, [15:0] of PAUSE_INCR, [0] of CTRL, [0] and [5:4] of QUEUE_CFG
    assert bench.write(queue_addr(2, 5, QUEUE_BURST), 0xFFFFFFFF) is False
    assert bench.read(queue_addr(2, 5, QUEUE_BURST)) == (0xFFFFF, False)
    assert bench.write(port_addr(2, PORT_PAUSE_INCR), 0x12345678) is False
    assert bench.read(port_addr(2, PORT_PAUSE_INCR)) == (0x5678, False)
    assert bench.write(queue_addr(2, 5, QUEUE_CFG), 0xFFFFFFFF) is False
    assert bench.read(queue_addr(2, 5, QUEUE_CFG)) == (0x31, False)
    assert bench.write(node_addr(2, 1, NODE_CFG), 0xFFFFFFFF) is False
    assert bench.read(node_addr(2, 1, NODE_CFG)) == (1, False)
    assert bench.write(REG_ERR_ENABLE, 0xFFFFFFFF) is False
    assert bench.read(REG_ERR_ENABLE) == (0xF, False)
    assert bench.write(port_addr(2, PORT_CTRL), 0xFFFFFFFE) is False
    assert bench.read(port_addr(2, PORT_CTRL)) == (0, False)


def test_locked_registers_while_enabled():
    bench = Bench()
    assert bench.write(port_addr(0, PORT_CTRL), 1) is False
    # QUEUE_CFG and NODE_CFG of an enabled port answer pslverr and hold
    assert bench.write(queue_addr(0, 3, QUEUE_CFG), queue_cfg(1, 2)) is True
    assert bench.write(node_addr(0, 1, NODE_CFG), 1) is True
    assert bench.read(queue_addr(0, 3, QUEUE_CFG)) == (0, False)
    assert bench.read(node_addr(0, 1, NODE_CFG)) == (0, False)
    # other registers of the port stay writable, and port 1 is disabled
    assert bench.write(queue_addr(0, 3, QUEUE_QUANTUM), 30000) is False
    assert bench.write(queue_addr(1, 3, QUEUE_CFG), queue_cfg(1, 2)) is False
    assert bench.read(queue_addr(1, 3, QUEUE_CFG)) == (0x21, False)
    # the lock reads CTRL held before the completing edge
    assert bench.write(port_addr(0, PORT_CTRL), 0) is False
    assert bench.write(node_addr(0, 1, NODE_CFG), 1) is False
    assert bench.read(node_addr(0, 1, NODE_CFG)) == (1, False)


def test_error_status_w1c_and_irq():
    bench = Bench()
    bench.step(enq=[(4, 0)])
    assert bench.read(REG_ERR_STATUS) == (ERR_ENQ_RANGE, False)
    assert bench.model.irq is False
    # irq follows ERR_ENABLE in the cycle of the write
    bench.write(REG_ERR_ENABLE, ERR_ENQ_RANGE)
    assert bench.model.irq is True
    # a clear at the edge of a new error of the same bit leaves it set
    assert bench.write(REG_ERR_STATUS, ERR_ENQ_RANGE, enq=[(0, 7), (7, 7)]) is False
    assert bench.model.status == ERR_ENQ_RANGE and bench.model.irq is True
    # lanes without a strobe clear nothing
    assert bench.write(REG_ERR_STATUS, 0xF, strb=0xE) is False
    assert bench.model.status == ERR_ENQ_RANGE
    assert bench.write(REG_ERR_STATUS, 0xF) is False
    assert bench.model.status == 0 and bench.model.irq is False
    # an error with its enable clear raises no irq
    bench.step(rpt={2: 100})
    assert bench.model.status == ERR_RPT_EMPTY and bench.model.irq is False
    bench.write(REG_ERR_ENABLE, ERR_RPT_EMPTY)
    assert bench.model.irq is True
    # a read of a W1C register changes nothing
    assert bench.read(REG_ERR_STATUS) == (ERR_RPT_EMPTY, False)
    assert bench.model.status == ERR_RPT_EMPTY


# pick rules

def test_queue_level_strict_then_dwrr_from_reset_pointer():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 2, QUEUE_CFG), queue_cfg(1)), (queue_addr(0, 6, QUEUE_CFG), queue_cfg(1))])
    bench.step(enq=[(0, 2), (0, 6)])
    # strict highest index first
    bench.step(enq=[(0, 7), (0, 0)])
    assert bench.grant() == 6
    assert bench.take() == 2
    # strict picks left the pointer at 7, so the refill pick goes to queue 0, the first after 7
    assert bench.take() == 0
    assert bench.model.deficit(0, 0) == 16384 and bench.model.deficit(0, 7) == 16384
    assert bench.model.deficit(0, 2) == 0 and bench.model.deficit(0, 6) == 0
    # queue 7 has a positive deficit, no refill; queue 0 was empty, so it forfeits 16384
    assert bench.take() == 7
    assert bench.model.deficit(0, 0) == 0 and bench.model.deficit(0, 7) == 16384
    assert bench.take() is None
    assert bench.model.deficit(0, 7) == 0
    # node 0 refilled once at the first pick, then forfeited when all its queues were empty
    assert bench.model.node_deficit(0, 0) == 0
    assert bench.model.outstanding(0) == 4


def test_node_level_strict_and_pointer():
    bench = Bench()
    bench.start(settings=[
        (node_addr(0, 2, NODE_CFG), 1),
        (queue_addr(0, 5, QUEUE_CFG), queue_cfg(node=2)),
        (queue_addr(0, 1, QUEUE_CFG), queue_cfg(node=1)),
        (queue_addr(0, 3, QUEUE_CFG), queue_cfg(node=3)),
    ])
    bench.step(enq=[(0, 1), (0, 5)])
    bench.step(enq=[(0, 3), (0, 5)])
    # node 2 is strict, picked while eligible, and gains no refill
    assert bench.grant() == 5
    assert bench.take() == 5
    assert bench.model.node_deficit(0, 2) == 0
    # node pointer still 3, so the refill pick goes to node 1, the first after 3 of {1, 3}
    assert bench.take() == 1
    assert bench.model.node_deficit(0, 1) == 16384 and bench.model.node_deficit(0, 3) == 16384
    assert bench.take() == 3
    # node 1 empty since the last edge, forfeits
    assert bench.model.node_deficit(0, 1) == 0 and bench.model.node_deficit(0, 3) == 16384


def test_refill_skips_member_without_credit():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 1, QUEUE_QUANTUM), 16383)])
    bench.model.ports[0].queue_deficit[1] = -16383
    bench.model.ports[0].queue_deficit[3] = -10000
    bench.step(enq=[(0, 1), (0, 3)])
    # refill: queue 1 first after pointer 7 has -16383 + 16383, not above zero, queue 3 has 6384
    bench.step()
    assert bench.grant() == 3
    assert bench.model.deficit(0, 1) == 0 and bench.model.deficit(0, 3) == 6384
    # queue 1 alone: refill to 16383; queue 3 empty forfeits 6384
    assert bench.take() == 1
    assert bench.model.deficit(0, 1) == 16383 and bench.model.deficit(0, 3) == 0


def test_refill_fallback_to_first_after_pointer():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 1, QUEUE_QUANTUM), 16383)])
    bench.model.ports[0].queue_deficit[1] = -16383
    bench.model.ports[0].queue_deficit[3] = -20000
    bench.step(enq=[(0, 1), (0, 3)])
    # no member is above zero after its quantum, so the first eligible after pointer 7 is picked, refill kept
    bench.step()
    assert bench.grant() == 1
    assert bench.model.deficit(0, 1) == 0 and bench.model.deficit(0, 3) == -3616
    # pointer now 1: the next refill pick is queue 3 with -3616 + 16384
    assert bench.take() == 3
    assert bench.model.deficit(0, 3) == 12768


def test_pick_uses_quantum_held_before_the_edge():
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 4)])
    # the refill at the completing edge adds the old quantum
    assert bench.write(queue_addr(0, 4, QUEUE_QUANTUM), 50000) is False
    assert bench.grant() == 4 and bench.model.deficit(0, 4) == 16384


def test_disable_at_the_pick_edge_and_latency():
    bench = Bench()
    bench.start()
    # a notice at edge t gives a grant in cycle t + 1
    bench.step(enq=[(0, 2), (0, 2)])
    assert bench.grant() is None and bench.model.eligible(0, 2)
    # the pick of the cycle ending at the write that clears ENABLE is made
    bench.write(port_addr(0, PORT_CTRL), 0)
    assert bench.grant() == 2
    # disabled, the taken grant clears and no new pick is made
    assert bench.take() is None
    assert bench.model.count(0, 2) == 1 and bench.model.eligible(0, 2)


def test_grant_holds_until_taken():
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 0), (0, 1)])
    bench.step()
    assert bench.grant() == 0
    bench.idle(3)
    assert bench.grant() == 0 and bench.model.count(0, 1) == 1
    # a taken grant and a pick at one edge load the new pick
    assert bench.take() == 1
    assert bench.model.outstanding(0) == 2


# deficits

def test_charge_and_strict_members():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 6, QUEUE_CFG), queue_cfg(1))])
    bench.step(enq=[(0, 6), (0, 0)])
    bench.step(enq=[(0, 0)])
    assert bench.grant() == 6
    assert bench.model.node_deficit(0, 0) == 16384
    # report of queue 6: the strict queue holds 0, node 0 is charged 1500
    assert bench.take(rpt={0: 1500}) == 0
    assert bench.model.deficit(0, 6) == 0 and bench.model.node_deficit(0, 0) == 14884
    assert bench.model.deficit(0, 0) == 16384
    # report of queue 0: 16384 - 9000 on the queue, 14884 - 9000 on the node
    assert bench.take(rpt={0: 9000}) == 0
    assert bench.model.deficit(0, 0) == 7384 and bench.model.node_deficit(0, 0) == 5884


def test_refill_and_charge_of_one_deficit():
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 3), (0, 3)])
    bench.step()
    assert bench.grant() == 3 and bench.model.deficit(0, 3) == 16384
    # second grant by rule 2, no refill
    assert bench.take() == 3
    assert bench.model.deficit(0, 3) == 16384 and bench.model.count(0, 3) == 0
    bench.step(enq=[(0, 3)], rpt={0: 16484})
    assert bench.model.deficit(0, 3) == -100
    # refill and charge at one edge: -100 + 16384 - 2000
    bench.step(take=(0,), rpt={0: 2000})
    assert bench.grant() == 3 and bench.model.deficit(0, 3) == 14284


def test_deficit_floor_and_no_upper_limit():
    assert floor_deficit(DEFICIT_MIN - 1) == -2097152 and floor_deficit(DEFICIT_MIN) == -2097152
    assert floor_deficit(1 << 21) == 1 << 21
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 1), (0, 1)])
    bench.step()
    assert bench.grant() == 1
    state = bench.model.ports[0]
    state.queue_deficit[1] = -2097152 + 100
    state.node_deficit[0] = -2097152 + 300
    # charge of 200 holds the queue at -2^21 and brings the node to -2097052
    bench.step(rpt={0: 200})
    assert bench.model.deficit(0, 1) == -2097152 and bench.model.node_deficit(0, 0) == -2097052
    assert bench.read(queue_addr(0, 1, QUEUE_DEFICIT)) == (0xFFE00000, False)
    assert bench.read(node_addr(0, 0, NODE_DEFICIT)) == (0xFFE00064, False)


def test_deficit_upper_end_from_zero():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 3, QUEUE_QUANTUM), QUANTUM_MAX),
                          (node_addr(0, 0, NODE_QUANTUM), QUANTUM_MAX)])
    bench.step(enq=[(0, 3), (0, 3)])
    # one refill from zero at both levels, the grant held so the queue stays backlogged
    bench.step()
    assert bench.grant() == 3
    assert bench.read(queue_addr(0, 3, QUEUE_DEFICIT)) == (0xFFFFF, False)
    assert bench.read(node_addr(0, 0, NODE_DEFICIT)) == (0xFFFFF, False)
    # the second pick is by rule 2 and adds nothing
    assert bench.take() == 3
    assert bench.model.deficit(0, 3) == DEFICIT_BOUND and bench.model.node_deficit(0, 0) == DEFICIT_BOUND


@pytest.mark.parametrize("level", ["queue", "node"])
def test_deficit_above_bound_raises(level):
    bench = Bench()
    bench.start()
    state = bench.model.ports[0]
    # a quantum past the field, preset because no write can set it
    if level == "queue":
        state.queue_quantum[2] = QUANTUM_MAX + 1
    else:
        state.node_quantum[0] = QUANTUM_MAX + 1
    bench.step(enq=[(0, 2)])
    with pytest.raises(BoundError, match="deficit 1048576"):
        bench.step()


def test_deficit_floor_from_strict_grants_reported_as_dwrr():
    bench = Bench()
    bench.start()
    model = bench.model
    cfg = queue_addr(0, 5, QUEUE_CFG)
    seen = []
    for round_index in range(6):
        # strict picks pay nothing at the queue
        bench.write(port_addr(0, PORT_CTRL), 0)
        bench.write(cfg, queue_cfg(strict=1))
        for _ in range(16):
            bench.step(enq=[(0, 5), (0, 5)])
        bench.write(port_addr(0, PORT_CTRL), 1)
        while model.outstanding(0) < 32:
            bench.step(take=(0,) if bench.grant() is not None else ())
        assert model.deficit(0, 5) == (seen[-1] if seen else 0)
        bench.write(port_addr(0, PORT_CTRL), 0, take=(0,))
        bench.write(cfg, queue_cfg(strict=0))
        for _ in range(32):
            bench.step(rpt={0: 16383})
        assert model.outstanding(0) == 0
        seen.append(model.deficit(0, 5))
    assert seen == [-524256, -1048512, -1572768, -2097024, -2097152, -2097152]
    assert bench.read(queue_addr(0, 5, QUEUE_DEFICIT)) == (0xFFE00000, False)
    # the node was refilled at its picks and charged at the reports, so it stays in range
    assert -524256 <= model.node_deficit(0, 0) <= 16384

    # served again through refills: two picks by rule 4, then one by rule 3
    bench.write(queue_addr(0, 5, QUEUE_QUANTUM), QUANTUM_MAX)
    bench.write(port_addr(0, PORT_CTRL), 1)
    expected = -2097152
    for step in range(3):
        bench.step(enq=[(0, 5)])
        bench.step()
        assert bench.grant() == 5
        expected += QUANTUM_MAX
        assert model.deficit(0, 5) == expected
        bench.step(take=(0,), rpt={0: 1000})
        expected = 0 if expected - 1000 > 0 else expected - 1000
        assert model.deficit(0, 5) == expected
    assert expected == 0


def test_node_deficit_floor_by_moving_a_queue():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 2, QUEUE_CFG), queue_cfg(strict=1, node=1))])
    model = bench.model
    seen = []
    for _ in range(5):
        bench.write(port_addr(0, PORT_CTRL), 0)
        bench.write(queue_addr(0, 2, QUEUE_CFG), queue_cfg(strict=1, node=1))
        for _ in range(16):
            bench.step(enq=[(0, 2), (0, 2)])
        bench.write(port_addr(0, PORT_CTRL), 1)
        while model.outstanding(0) < 32:
            bench.step(take=(0,) if bench.grant() is not None else ())
        bench.write(port_addr(0, PORT_CTRL), 0, take=(0,))
        # node 3 is charged for grants that node 1 picked
        bench.write(queue_addr(0, 2, QUEUE_CFG), queue_cfg(strict=1, node=3))
        for _ in range(32):
            bench.step(rpt={0: 16383})
        seen.append(model.node_deficit(0, 3))
    assert seen == [-524256, -1048512, -1572768, -2097024, -2097152]
    assert 0 <= model.node_deficit(0, 1) <= 16384 and model.deficit(0, 2) == 0


def test_node_deficit_floor_by_strict_node_made_dwrr():
    bench = Bench()
    bench.start()
    model = bench.model
    seen = []
    for _ in range(5):
        bench.write(port_addr(0, PORT_CTRL), 0)
        bench.write(node_addr(0, 2, NODE_CFG), 1)
        bench.write(queue_addr(0, 7, QUEUE_CFG), queue_cfg(node=2))
        for _ in range(16):
            bench.step(enq=[(0, 7), (0, 7)])
        bench.write(port_addr(0, PORT_CTRL), 1)
        while model.outstanding(0) < 32:
            bench.step(take=(0,) if bench.grant() is not None else ())
        bench.write(port_addr(0, PORT_CTRL), 0, take=(0,))
        bench.write(node_addr(0, 2, NODE_CFG), 0)
        for _ in range(32):
            bench.step(rpt={0: 16383})
        seen.append(model.node_deficit(0, 2))
    assert seen == [-524256, -1048512, -1572768, -2097024, -2097152]
    assert bench.read(node_addr(0, 2, NODE_DEFICIT)) == (0xFFE00000, False)


def test_forfeit_only_of_positive_deficit_of_empty_member():
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 5)])
    bench.step()
    assert bench.grant() == 5 and bench.model.deficit(0, 5) == 16384
    # queue 5 empty: its positive deficit is lost at the next edge
    bench.step()
    assert bench.model.deficit(0, 5) == 0 and bench.model.node_deficit(0, 0) == 0
    # a charge of an empty member goes negative and is kept
    bench.step(take=(0,), rpt={0: 700})
    assert bench.model.deficit(0, 5) == -700 and bench.model.node_deficit(0, 0) == -700
    bench.idle(2)
    assert bench.model.deficit(0, 5) == -700


# reports and the outstanding list

def test_zero_and_empty_reports():
    bench = Bench()
    bench.start(settings=shaped(0, 2, 0, 0))
    bench.step(enq=[(0, 2), (0, 2)])
    bench.step()
    assert bench.grant() == 2 and bench.model.outstanding(0) == 1
    # zero length pops the head and charges nothing, not even the overhead
    bench.step(rpt={0: 0})
    assert bench.model.outstanding(0) == 0 and bench.model.status == ERR_RPT_ZERO
    assert bench.model.tokens(0, 2) == 0
    assert bench.model.deficit(0, 2) == 16384 and bench.model.node_deficit(0, 0) == 16384
    # nothing outstanding: ignored, and only RPT_EMPTY is set even for length zero
    bench.write(REG_ERR_STATUS, 0xF)
    bench.step(rpt={0: 0, 1: 900})
    assert bench.model.status == ERR_RPT_EMPTY
    assert bench.read(port_addr(0, PORT_OUTSTANDING)) == (0, False)
    assert bench.model.deficit(0, 2) == 16384


def test_no_pick_at_32_outstanding():
    bench = Bench()
    for _ in range(20):
        bench.step(enq=[(0, 0), (0, 0)])
    bench.start()
    grants = 0
    while bench.model.outstanding(0) < 32:
        bench.step(take=(0,))
        grants += 1
    assert grants == 32 and bench.grant() == 0
    # 32 outstanding: the taken grant is not replaced
    bench.step(take=(0,))
    assert bench.grant() is None and bench.model.count(0, 0) == 8
    # the pick sees the count before a report of the same edge
    bench.step(rpt={0: 100})
    assert bench.grant() is None and bench.model.outstanding(0) == 31
    bench.step()
    assert bench.grant() == 0 and bench.model.outstanding(0) == 32
    bench.step(take=(0,), rpt={0: 100})
    assert bench.grant() is None and bench.model.outstanding(0) == 31
    assert bench.read(port_addr(0, PORT_OUTSTANDING)) == (31, False)


# counts

def test_two_notices_and_a_pick_at_one_edge():
    bench = Bench()
    bench.start()
    bench.step(enq=[(0, 3)])
    # 1 + 2 - 1
    bench.step(enq=[(0, 3), (0, 3)])
    assert bench.grant() == 3 and bench.model.count(0, 3) == 2
    assert bench.read(queue_addr(0, 3, QUEUE_COUNT)) == (2, False)


def test_count_overflow_and_range():
    bench = Bench(ports=2, prios=4, cells=4096)
    for _ in range(2047):
        bench.step(enq=[(1, 2), (1, 2)])
    bench.step(enq=[(1, 2)])
    assert bench.model.count(1, 2) == 4095 and bench.model.status == 0
    # lane 0 reaches 4096, lane 1 is checked after it and overflows
    bench.step(enq=[(1, 2), (1, 2)])
    assert bench.model.count(1, 2) == 4096 and bench.model.status == ERR_ENQ_OVERFLOW
    # a pick at the edge of an overflowing notice still takes one
    bench.start(port=1)
    bench.step(enq=[(1, 2)])
    assert bench.grant(1) == 2 and bench.model.count(1, 2) == 4095
    # port 2, queue 4 and the raw value 7 are outside this build
    bench.write(REG_ERR_STATUS, 0xF)
    bench.step(enq=[(2, 0), (0, 4)])
    bench.step(enq=[(7, 7)])
    assert bench.model.status == ERR_ENQ_RANGE
    assert [bench.model.count(0, q) for q in range(4)] == [0, 0, 0, 0]


# shaping

def shaped(port, queue, rate, burst):
    return [
        (queue_addr(port, queue, QUEUE_RATE), rate),
        (queue_addr(port, queue, QUEUE_BURST), burst),
        (queue_addr(port, queue, QUEUE_SHAPE), 1),
    ]


def test_token_refill_capped_at_burst():
    bench = Bench()
    for address, value in shaped(0, 0, 0x8000, 2):
        bench.write(address, value)
    # shaping on at the third write; 0.5 byte a cycle up to 2 bytes
    assert bench.model.tokens(0, 0) == 0
    bench.idle(3)
    assert bench.model.tokens(0, 0) == 0x18000
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS)) == (1, False)
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS_FRAC)) == (0x8000, False)
    bench.idle(1)
    assert bench.model.tokens(0, 0) == 0x20000
    bench.idle(1)
    assert bench.model.tokens(0, 0) == 0x20000


def test_token_charge_and_conformance():
    bench = Bench()
    bench.start(settings=shaped(0, 0, 0x8000, 2))
    bench.step(enq=[(0, 0), (0, 0)])
    bench.step()
    assert bench.grant() == 0
    # refill to the cap of 2 bytes first, then (100 + 20) bytes charged: 2 - 120 = -118
    bench.idle(2)
    bench.step(take=(0,), rpt={0: 100})
    assert bench.grant() == 0
    assert bench.model.tokens(0, 0) == -118 << 16
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS)) == (0xFFFFFF8A, False)
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS_FRAC)) == (0, False)
    # below zero the queue does not conform until 236 refills of 0.5 byte
    bench.step(take=(0,), enq=[(0, 0)])
    assert bench.grant() is None and not bench.model.eligible(0, 0)
    bench.idle(234)
    assert bench.model.tokens(0, 0) == -0x8000 and not bench.model.eligible(0, 0)
    assert bench.grant() is None
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS)) == (0xFFFFFFFF, False)
    assert bench.read(queue_addr(0, 0, QUEUE_TOKENS_FRAC)) == (0x8000, False)
    bench.idle(1)
    assert bench.model.tokens(0, 0) == 0 and bench.model.eligible(0, 0)
    bench.step()
    assert bench.grant() == 0
    # OVERHEAD held before the edge is 0, so a report of 300 charges 300 after a refill to 1.5 bytes
    bench.write(port_addr(0, PORT_OVERHEAD), 0)
    bench.step(rpt={0: 300})
    assert bench.model.tokens(0, 0) == (3 << 15) - (300 << 16)


def test_token_saturation_and_burst_lowered():
    bench = Bench()
    bench.start(settings=shaped(0, 1, 0, 0))
    bench.step(enq=[(0, 1)])
    bench.step()
    assert bench.grant() == 1
    # preset next to the bottom: a charge of 120 bytes saturates at -2^37
    bench.model.ports[0].tokens[1] = TOKEN_MIN + 5
    bench.step(rpt={0: 100})
    assert bench.model.tokens(0, 1) == -(1 << 37)
    assert bench.read(queue_addr(0, 1, QUEUE_TOKENS)) == (0xFFE00000, False)
    # a burst lowered below the tokens drops them at the edge after the write
    for address, value in shaped(1, 2, 0x10000, 10):
        bench.write(address, value)
    bench.idle(12)
    assert bench.model.tokens(1, 2) == 10 << 16
    bench.write(queue_addr(1, 2, QUEUE_BURST), 4)
    assert bench.model.tokens(1, 2) == 10 << 16
    bench.idle(1)
    assert bench.model.tokens(1, 2) == 4 << 16


def test_shaping_off_holds_still_and_conforms():
    bench = Bench()
    bench.start(settings=[(queue_addr(0, 4, QUEUE_RATE), 0x10000), (queue_addr(0, 4, QUEUE_BURST), 100)])
    bench.model.ports[0].tokens[4] = -(50 << 16)
    bench.step(enq=[(0, 4)])
    # shaping off: eligible with negative tokens, no refill and no charge
    assert bench.model.eligible(0, 4)
    bench.step()
    assert bench.grant() == 4
    bench.step(take=(0,), rpt={0: 1000})
    assert bench.model.tokens(0, 4) == -(50 << 16)
    # shaping on: refill from the held value, ineligible below zero
    bench.write(queue_addr(0, 4, QUEUE_SHAPE), 1)
    bench.step(enq=[(0, 4)])
    assert bench.model.tokens(0, 4) == -(49 << 16) and not bench.model.eligible(0, 4)


def test_token_upper_end_at_largest_burst():
    bench = Bench()
    for address, value in shaped(0, 6, 0xFFFFFF, 0xFFFFF):
        bench.write(address, value)
    # 4095 refills are below the cap and the 4096th reaches it
    bench.idle(4095)
    assert bench.model.tokens(0, 6) == 4095 * 0xFFFFFF
    bench.idle(1)
    assert bench.model.tokens(0, 6) == TOKEN_BOUND
    bench.idle(3)
    assert bench.read(queue_addr(0, 6, QUEUE_TOKENS)) == (0xFFFFF, False)
    assert bench.read(queue_addr(0, 6, QUEUE_TOKENS_FRAC)) == (0, False)


def test_tokens_above_bound_raise():
    bench = Bench()
    for address, value in shaped(0, 1, 0x10000, 0xFFFFF):
        bench.write(address, value)
    # a burst past the field, preset because no write can set it
    bench.model.ports[0].burst[1] = 1 << 20
    bench.model.ports[0].tokens[1] = TOKEN_BOUND
    with pytest.raises(BoundError, match="tokens"):
        bench.step()


def test_token_floor_from_grants_picked_with_shaping_off():
    bench = Bench()
    bench.start(settings=[(port_addr(0, PORT_OVERHEAD), 255)])
    model = bench.model
    shape = queue_addr(0, 4, QUEUE_SHAPE)
    seen = []
    for _ in range(5):
        bench.write(shape, 0)
        for _ in range(16):
            bench.step(enq=[(0, 4), (0, 4)], take=(0,) if bench.grant() is not None else ())
        while model.outstanding(0) < 32:
            bench.step(take=(0,) if bench.grant() is not None else ())
        bench.write(shape, 1, take=(0,))
        for _ in range(32):
            bench.step(rpt={0: 16383})
        seen.append(model.tokens(0, 4))
    # rate and burst zero, so every report takes 16,638 bytes
    assert seen == [max(-532416 * k, -(1 << 21)) << 16 for k in range(1, 6)]
    assert seen[-1] == TOKEN_MIN
    assert bench.read(queue_addr(0, 4, QUEUE_TOKENS)) == (0xFFE00000, False)
    assert bench.read(queue_addr(0, 4, QUEUE_TOKENS_FRAC)) == (0, False)


def test_bounds_hold_under_legal_random_stimulus():
    rng = random.Random(11)
    bench = Bench(ports=2, prios=8, cells=64)
    model = bench.model
    for port in range(2):
        bench.start(port)
    highest = lowest = tokens = 0
    for _ in range(8000):
        port = rng.randrange(2)
        write = None
        roll = rng.random()
        if roll < 0.02:
            write = (queue_addr(port, rng.randrange(8), QUEUE_QUANTUM), rng.choice((16383, 100000, QUANTUM_MAX)))
        elif roll < 0.03:
            write = (node_addr(port, rng.randrange(4), NODE_QUANTUM), rng.choice((16383, QUANTUM_MAX)))
        elif roll < 0.04:
            write = (queue_addr(port, rng.randrange(8), QUEUE_SHAPE), rng.randrange(2))
        elif roll < 0.05:
            write = (queue_addr(port, rng.randrange(8), QUEUE_BURST), rng.choice((0, 3000, 0xFFFFF)))
        elif roll < 0.06:
            write = (queue_addr(port, rng.randrange(8), QUEUE_RATE), rng.choice((0x8000, 0x258000, 0xFFFFFF)))
        elif roll < 0.08:
            write = (port_addr(port, PORT_CTRL), rng.randrange(2))
        elif roll < 0.10:
            write = (queue_addr(port, rng.randrange(8), QUEUE_CFG), queue_cfg(rng.randrange(2), rng.randrange(4)))
        elif roll < 0.11:
            write = (node_addr(port, rng.randrange(4), NODE_CFG), rng.randrange(2))
        enq = [(rng.randrange(2), rng.randrange(8)) for _ in range(rng.randrange(3))]
        take = [index for index in range(2) if model.grant_valid[index] and rng.random() < 0.8]
        rpt = {index: rng.randint(1, 16383) for index in range(2) if model.outstanding(index) > rng.randrange(40)}
        bench.step(enq=enq, take=take, rpt=rpt, write=write + (0xF,) if write else None)
        for state in model.ports:
            highest = max(highest, *state.queue_deficit, *state.node_deficit)
            lowest = min(lowest, *state.queue_deficit, *state.node_deficit)
            tokens = max(tokens, *state.tokens)
    assert QUANTUM_MAX - LEN_MAX <= highest <= DEFICIT_BOUND and DEFICIT_MIN <= lowest
    assert 0 < tokens <= TOKEN_BOUND


# pause

def test_pause_ticks_from_reset():
    bench = Bench()
    timers = []
    for _ in range(7):
        bench.step()
        timers.append(bench.read(queue_addr(2, 6, QUEUE_PAUSE))[0])
    # 0x9600 a cycle carries out at edges 2, 4, 6 and 7
    assert timers == [0xFFFF, 0xFFFE, 0xFFFE, 0xFFFD, 0xFFFD, 0xFFFC, 0xFFFB]

    # a sum of exactly 0xFFFF has no carry: 0x9600 + 0x69FF, then 0xFFFF + 0x69FF carries
    bench = Bench()
    bench.write(port_addr(0, PORT_PAUSE_INCR), 0x69FF)
    bench.step()
    assert bench.model.timer(0, 0) == 0xFFFF
    bench.step()
    assert bench.model.timer(0, 0) == 0xFFFE


def test_pause_frame_clear_and_tick():
    bench = Bench()
    bench.write(port_addr(0, PORT_PAUSE_INCR), 0xFFFF)
    # the write edge still added 0x9600, and from there 0xFFFF carries at every edge
    bench.step(pfc={0: (0b101, [5, 0, 7, 0, 0, 0, 0, 0])})
    assert [bench.model.timer(0, c) for c in range(4)] == [5, 0xFFFE, 7, 0xFFFE]
    bench.step()
    assert [bench.model.timer(0, c) for c in range(4)] == [4, 0xFFFD, 6, 0xFFFD]
    # a frame wins over a clear and over a tick, a clear over a tick
    bench.write(port_addr(0, PORT_PAUSE_CLEAR), 0b111, pfc={0: (0b001, [9] * 8)})
    assert [bench.model.timer(0, c) for c in range(4)] == [9, 0, 0, 0xFFFC]
    # clear through lane 0 only
    bench.write(port_addr(0, PORT_PAUSE_CLEAR), 0xFF00, strb=0x2)
    assert bench.model.timer(0, 3) == 0xFFFB
    # port 1 kept 0x9600 and ticked at edges 2 and 4
    assert bench.model.timer(1, 3) == 0xFFFD


def test_pause_time_zero_resumes_next_cycle():
    bench = Bench()
    bench.write(port_addr(0, PORT_CTRL), 1)
    bench.step(enq=[(0, 1)])
    assert not bench.model.eligible(0, 1)
    bench.step(pfc={0: (0b10, [0, 0, 0, 0, 0, 0, 0, 0])})
    assert bench.model.timer(0, 1) == 0 and bench.model.eligible(0, 1) and bench.grant() is None
    bench.step()
    assert bench.grant() == 1


def test_pause_accumulator_idle_while_timers_zero():
    bench = Bench()
    # the write completes at edge 1, whose add uses 0x9600
    bench.write(port_addr(0, PORT_PAUSE_INCR), 0x8000)
    bench.step()
    assert bench.model.timer(0, 0) == 0xFFFE
    # accumulator 0x1600, then 0x9600 at the clearing edge, and held while every timer is zero
    bench.write(port_addr(0, PORT_PAUSE_CLEAR), 0xFF)
    bench.idle(6)
    bench.step(pfc={0: (0b1, [3] * 8)})
    assert bench.model.timer(0, 0) == 3
    timers = []
    for _ in range(3):
        bench.step()
        timers.append(bench.model.timer(0, 0))
    assert timers == [2, 2, 1]


def test_pause_classes_outside_build_ignored():
    bench = Bench(ports=1, prios=4, cells=4096)
    bench.write(port_addr(0, PORT_PAUSE_CLEAR), 0xFF)
    bench.step(pfc={0: (0xF0, [1] * 8)})
    assert [bench.model.timer(0, c) for c in range(4)] == [0, 0, 0, 0]
    assert bench.model.ports[0].accumulator == 0x9600


# scenario

def test_two_node_scenario():
    bench = Bench()
    bench.start(settings=[
        (queue_addr(0, 6, QUEUE_CFG), queue_cfg(node=1)),
        (queue_addr(0, 1, QUEUE_QUANTUM), 20000),
    ])
    model = bench.model

    def deficits():
        return (
            model.node_deficit(0, 0), model.node_deficit(0, 1),
            model.deficit(0, 1), model.deficit(0, 4), model.deficit(0, 6),
        )

    grants = []

    def edge(enq=(), length=None):
        presented = bench.grant() is not None
        bench.step(
            enq=enq,
            take=(0,) if presented else (),
            rpt={0: length} if presented and length is not None else None,
        )
        grants.append(bench.grant())

    # node 0 holds queues 1 and 4, node 1 holds queue 6, every grant is reported at its take
    edge([(0, 1), (0, 4)])
    edge([(0, 1), (0, 6)])
    # refill at both levels: node 0 16384, queue 1 20000, queue 4 16384
    assert deficits() == (16384, 0, 20000, 16384, 0)
    edge([(0, 4), (0, 6)], 10000)
    edge(length=10000)
    # node 0 charged twice, queues 1 and 4 once
    assert deficits() == (-3616, 0, 10000, 6384, 0)
    edge(length=10000)
    # node refill picks node 1 first after pointer 0; queue 1 empty, charged to zero
    assert deficits() == (2768, 16384, 0, 6384, 16384)
    edge(length=10000)
    edge(length=10000)
    edge(length=10000)
    assert deficits() == (-7232, -3616, 0, -3616, -3616)
    assert model.outstanding(0) == 0
    edge()
    edge()
    edge()
    edge()

    edge([(0, 4), (0, 6)])
    edge([(0, 4), (0, 6)])
    assert deficits() == (9152, 12768, 0, 12768, -3616)
    edge(length=16000)
    edge(length=16000)
    edge(length=16000)
    edge(length=16000)
    assert deficits() == (-6464, -19232, 0, -2848, -19232)
    # node 1 has -19232 + 16384 and is passed over for node 0
    edge([(0, 6), (0, 4)])
    edge()
    assert deficits() == (9920, -2848, 0, 13536, -19232)
    # queue 6 has no credit after its refill, rule 4 picks it; queue 4 and node 0 forfeit
    edge(length=1000)
    assert deficits() == (0, 13536, 0, 0, -2848)
    edge(length=1000)
    assert deficits() == (0, 0, 0, 0, -3848)

    assert grants == [
        None, 1, 4, 1, 6, 4, 6, None, None, None, None, None,
        None, 4, 6, 6, 4, None, None, 4, 6, None,
    ]


def test_busy_ports_speed():
    bench = Bench()
    for port in range(4):
        bench.start(port, settings=shaped(port, 2, 0x80000, 4000))
    start = time.perf_counter()
    for cycle in range(4000):
        enq = [(cycle % 4, cycle % 8), ((cycle + 1) % 4, (cycle * 3) % 8)]
        take = [port for port in range(4) if bench.model.grant_valid[port]]
        rpt = {port: 64 + cycle % 1400 for port in range(4) if bench.model.outstanding(port) > 4}
        bench.step(enq=enq, take=take, rpt=rpt)
    elapsed = time.perf_counter() - start
    assert sum(bench.model.outstanding(port) for port in range(4)) > 0
    assert elapsed < 1.0
