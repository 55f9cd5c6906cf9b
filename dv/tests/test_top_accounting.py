import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D
from tb.scenarios import base_config, expect_counters, expect_outcome, release_all

ADMIT = D["RSN_ADMIT"]
DROP_THRESH = D["RSN_DROP_THRESH"]
DROP_POOL = D["RSN_DROP_POOL"]
DROP_HDRM = D["RSN_DROP_HDRM"]
MALFORMED = D["RSN_MALFORMED"]
NONE = D["RERR_NONE"]
REL_MALFORMED = D["RERR_MALFORMED"]
COUNT = D["RERR_COUNT"]


def counts(**values):
    """Counter expectations written as name_port_prio=value, for example g_sh_0_1=10."""
    table = {}
    for key, value in values.items():
        parts = key.split("_")
        if parts[-1].isdigit() and parts[-2].isdigit():
            table[("_".join(parts[:-2]), (int(parts[-2]), int(parts[-1])))] = value
        elif parts[-1].isdigit():
            table[("_".join(parts[:-1]), int(parts[-1]))] = value
        else:
            table[(key, None)] = value
    return table


async def both_views(env):
    """Reserve, shared and release splits of one group and one queue with different reserves."""
    config = base_config(env)
    config.shared = 1000
    config.gprof[1]["reserve"] = 10
    config.qprof[1]["reserve"] = 30
    config.gsel[0][0] = 1
    config.qsel[1][0] = 1
    await env.apply(config)

    first = await env.send(0, 0, 1, 0, 20)
    expect_outcome(env, first, ADMIT, label="first packet")
    await expect_counters(env, counts(g_res_0_0=10, g_sh_0_0=10, g_hr_0_0=0, q_res_1_0=20, q_sh_1_0=0,
                                      in_total_0=20, out_total_1=20, sh_use_in=10, sh_use_out=0),
                          "first packet")
    second = await env.send(0, 0, 1, 0, 20)
    expect_outcome(env, second, ADMIT, label="second packet")
    await expect_counters(env, counts(g_res_0_0=10, g_sh_0_0=30, q_res_1_0=30, q_sh_1_0=10,
                                      in_total_0=40, out_total_1=40, sh_use_in=30, sh_use_out=10),
                          "second packet")

    # returns come out of shared before reserve in both views
    await env.done(env.release(first))
    await expect_counters(env, counts(g_res_0_0=10, g_sh_0_0=10, q_res_1_0=20, q_sh_1_0=0,
                                      sh_use_in=10, sh_use_out=0, in_total_0=20), "first release")
    await env.done(env.release(second))
    await expect_counters(env, counts(g_res_0_0=0, g_sh_0_0=0, q_res_1_0=0, q_sh_1_0=0,
                                      sh_use_in=0, in_total_0=0, out_total_1=0), "second release")

    # lane 1 sees the charges of lane 0
    pair = env.batch(enq=[(0, 0, 1, 0, 8), (0, 0, 1, 0, 8)])
    await env.done(pair)
    env.check(pair[0].accept_edge == pair[1].accept_edge, "the two enqueues were not accepted together")
    await expect_counters(env, counts(g_res_0_0=10, g_sh_0_0=6, q_res_1_0=16, q_sh_1_0=0, sh_use_in=6),
                          "two enqueues in one batch")

    # an enqueue and a release of one batch do not see each other
    mixed = env.batch(enq=[(0, 0, 1, 0, 5)], rel=[pair[0]])
    await env.done(mixed)
    await expect_counters(env, counts(g_res_0_0=8, g_sh_0_0=5, q_res_1_0=13, q_sh_1_0=0, sh_use_in=5,
                                      in_total_0=13, out_total_1=13), "enqueue and release in one batch")
    await release_all(env, [pair[1], mixed[0]])
    await scenarios.check_empty(env)


async def four_operations(env):
    """Two enqueues and two releases of one batch, all on one group and one queue."""
    config = base_config(env)
    config.shared = 1000
    config.gprof[1]["reserve"] = 16
    config.qprof[1]["reserve"] = 24
    config.gsel[0][0] = 1
    config.qsel[1][0] = 1
    await env.apply(config)

    first = await env.send(0, 0, 1, 0, 20)
    second = await env.send(0, 0, 1, 0, 30)
    await expect_counters(env, counts(g_res_0_0=16, g_sh_0_0=34, q_res_1_0=24, q_sh_1_0=26,
                                      sh_use_in=34, sh_use_out=26), "before the batch")

    batch = env.batch(enq=[(0, 0, 1, 0, 10), (0, 0, 1, 0, 7)], rel=[first, second])
    await env.done(batch)
    env.check(len({ticket.accept_edge for ticket in batch}) == 1, "the four operations were not accepted together")
    for ticket in batch[:2]:
        expect_outcome(env, ticket, ADMIT, label="enqueue in the four-operation batch")
    for ticket in batch[2:]:
        expect_outcome(env, ticket, error=NONE, label="release in the four-operation batch")
    await expect_counters(env, counts(g_res_0_0=0, g_sh_0_0=17, g_hr_0_0=0, q_res_1_0=0, q_sh_1_0=17,
                                      sh_use_in=17, sh_use_out=17, in_total_0=17, out_total_1=17),
                          "after the four-operation batch")
    await release_all(env, batch[:2])
    await scenarios.check_empty(env)


async def pool_exact(env):
    """Lane 1 gets only what lane 0 left in the pool, and a release frees cells for the next batch only."""
    config = base_config(env)
    config.shared = 100
    config.qprof[0]["reserve"] = 63
    config.qprof[0]["alpha"] = 7
    await env.apply(config)

    # distinct queues keep every charge inside a queue reserve, so only the pool decides
    big = await env.send(0, 0, 0, 0, 63)
    filler = await env.send(0, 1, 0, 1, 27)
    await expect_counters(env, counts(sh_use_in=90, q_res_0_0=63, q_sh_0_0=0), "pool filled to 90")

    pair = env.batch(enq=[(0, 2, 0, 2, 10), (0, 3, 0, 3, 1)])
    await env.done(pair)
    expect_outcome(env, pair[0], ADMIT, label="lane 0 takes the last 10 cells")
    expect_outcome(env, pair[1], DROP_POOL, label="lane 1 finds the pool empty")

    freed = env.batch(enq=[(0, 4, 0, 4, 5)], rel=[big])
    after = env.enqueue(0, 5, 0, 5, 5)
    await env.done(freed + [after])
    env.check(after.accept_edge == freed[0].accept_edge + 1, "the second enqueue was not in the next batch")
    expect_outcome(env, freed[0], DROP_POOL, label="enqueue in the batch of the release")
    expect_outcome(env, after, ADMIT, label="enqueue in the batch after the release")
    await release_all(env, [filler, pair[0], after])
    await scenarios.check_empty(env)


async def threshold_lag(env):
    """Thresholds of batch n use the shared use up to batch n - 2, the pool check the exact use."""
    config = base_config(env)
    config.shared = 200
    config.qprof[0]["alpha"] = 5
    await env.apply(config)

    kept = [await env.send(0, 0, 1, 1, 63), await env.send(0, 0, 1, 1, 37)]
    await expect_counters(env, counts(q_sh_1_1=100, sh_use_in=100), "queue filled to 100")

    tickets = [env.enqueue(0, 1, 1, 0, 63), env.enqueue(0, 2, 1, 1, 20), env.enqueue(0, 3, 1, 1, 10)]
    await env.done(tickets)
    edges = [ticket.accept_edge for ticket in tickets]
    env.check(edges == list(range(edges[0], edges[0] + 3)), "the three enqueues were not in consecutive batches")
    expect_outcome(env, tickets[0], ADMIT, label="batch n - 1")
    expect_outcome(env, tickets[1], ADMIT, label="batch n, threshold without batch n - 1")
    expect_outcome(env, tickets[2], DROP_THRESH, label="batch n + 1, threshold with batch n - 1")
    await release_all(env, kept + tickets[:2])

    # both lanes of a batch use the same threshold
    kept = [await env.send(0, 0, 1, 1, 63), await env.send(0, 0, 1, 1, 37)]
    pair = env.batch(enq=[(0, 1, 1, 0, 63), (0, 2, 1, 1, 20)])
    await env.done(pair)
    expect_outcome(env, pair[0], ADMIT, label="lane 0")
    expect_outcome(env, pair[1], ADMIT, label="lane 1 with the threshold of its batch")
    await release_all(env, kept + pair)
    await scenarios.check_empty(env)


async def reasons_and_errors(env):
    """Every verdict reason and release error, with the error counters, statistics and interrupt bits."""
    config = base_config(env)
    config.shared = 30
    config.hdrm = 50
    config.qprof[2]["alpha"] = 0
    config.qprof[3]["alpha"] = 7
    config.qsel[0][0] = 2
    config.qsel[0][1] = 3
    config.qsel[0][2] = 3
    for profile, limit in ((4, 0), (5, 100), (6, 100)):
        config.gprof[profile].update(lossless=1, alpha=0, hdrm_limit=limit)
    env.check(env.prios >= 4, "needs four priorities")
    config.gsel[0][1] = 4
    config.gsel[0][2] = 5
    config.gsel[0][3] = 6
    await env.apply(config)
    ports = env.ports
    last = ports - 1

    thresh = await env.send(0, 0, 0, 0, 20)
    expect_outcome(env, thresh, DROP_THRESH, label="threshold of 30 >> 4")
    pool = await env.send(0, 0, 0, 1, 63)
    expect_outcome(env, pool, DROP_POOL, label="63 cells against a pool of 30")
    admitted = await env.send(0, 0, 0, 1, 20)
    expect_outcome(env, admitted, ADMIT, label="20 cells within threshold and pool")
    limit = await env.send(0, 1, last, 2, 20)
    expect_outcome(env, limit, DROP_HDRM, label="headroom limit 0")
    headroom = await env.send(0, 3, last, 2, 20)
    expect_outcome(env, headroom, ADMIT, label="lossless packet into headroom")

    # the headroom pool of 50 now holds 20, so 40 more cells overflow it
    pool_full = await env.send(0, 2, last, 2, 40)
    expect_outcome(env, pool_full, DROP_HDRM, label="headroom pool overflow")

    malformed = [await env.send(0, 0, 0, 0, 0)]
    if ports < 8:
        malformed.append(await env.send(ports, 0, 0, 0, 4))
        malformed.append(await env.send(0, 0, 7, 0, 4))
    if env.prios < 8:
        malformed.append(await env.send(0, env.prios, 0, 0, 4))
        malformed.append(await env.send(0, 0, 0, 7, 4))
    for ticket in malformed:
        expect_outcome(env, ticket, MALFORMED, label="malformed enqueue")

    # release errors: length 0, a port outside the build, more than the group holds, more than the queue holds
    other = await env.send(0, 0, 0, 2, 5)
    bad = [env.release_fields(0, 0, 0, 1, 0)]
    if ports < 8:
        bad.append(env.release_fields(0, 0, ports, 1, 4))
    if env.prios < 8:
        bad.append(env.release_fields(0, env.prios, 0, 1, 4))
    await env.done(bad)
    for ticket in bad:
        expect_outcome(env, ticket, error=REL_MALFORMED, label="malformed release")
    group_short = await env.done(env.release_fields(0, 0, 0, 1, 26))
    queue_short = await env.done(env.release_fields(0, 0, 0, 1, 22))
    expect_outcome(env, group_short[0], error=COUNT, label="more than the group holds")
    expect_outcome(env, queue_short[0], error=COUNT, label="more than the queue holds")
    good = await release_all(env, [admitted, other, headroom])
    for ticket in good:
        expect_outcome(env, ticket, error=NONE, label="release")

    # counters, statistics and interrupt status, read once nothing is in flight
    await env.cycles(16)
    expected = {
        D["REG_HDRM_OVF_COUNT"]: 2,
        D["REG_REL_ERR_COUNT"]: 2,
        D["REG_MALFORMED_COUNT"]: len(malformed) + len(bad),
        env.regs.qstat(0, 0, "DROPS"): 1,
        env.regs.qstat(0, 1, "DROPS"): 1,
        env.regs.qstat(last, 2, "DROPS"): 2,
        env.regs.gstat(0, 1, "HDRM_OVF"): 1,
        env.regs.gstat(0, 2, "HDRM_OVF"): 1,
    }
    for address, value in expected.items():
        txn = await env.read(address)
        env.check(txn.data == value, "statistic %#06x read %d, expected %d" % (address, txn.data, value))
        txn = await env.read(address)
        env.check(txn.data == 0, "statistic %#06x read %d after a read, expected 0" % (address, txn.data))
    status = await env.read(D["REG_IRQ_STATUS"])
    all_bits = (1 << D["IRQ_HDRM_OVF_BIT"]) | (1 << D["IRQ_REL_ERR_BIT"]) | (1 << D["IRQ_MALFORMED_BIT"])
    env.check(status.data == all_bits, "IRQ_STATUS read %#x, expected %#x" % (status.data, all_bits))
    env.check(int(env.dut.irq.value) == 0, "irq high with IRQ_ENABLE clear")
    await env.write(D["REG_IRQ_ENABLE"], 1 << D["IRQ_REL_ERR_BIT"])
    await env.cycles(1)
    env.check(int(env.dut.irq.value) == 1, "irq low with REL_ERR enabled and set")
    await env.write(D["REG_IRQ_STATUS"], 1 << D["IRQ_REL_ERR_BIT"])
    await env.cycles(1)
    env.check(int(env.dut.irq.value) == 0, "irq high after REL_ERR was cleared")
    status = await env.read(D["REG_IRQ_STATUS"])
    env.check(status.data == all_bits & ~(1 << D["IRQ_REL_ERR_BIT"]), "IRQ_STATUS read %#x after W1C" % status.data)
    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


async def commit_same_edge(env):
    """A commit completing at the edge that accepts both enqueue lanes applies to both."""
    config = base_config(env)
    config.shared = 0
    await env.apply(config)

    stream = []
    for index in range(48):
        for lane in (0, 1):
            port = (index + lane) % env.ports
            stream.append(env.enqueue(port, lane, (port + 1) % env.ports, index % env.prios, 1, lane=lane))
    await env.cycles(6)
    grow = config.copy()
    grow.shared = 1000
    commit = await env.apply(grow)
    await env.done(stream)
    edge = commit.edge
    at_commit = [ticket for ticket in stream if ticket.accept_edge == edge]
    before = [ticket for ticket in stream if ticket.accept_edge == edge - 1]
    env.check(len(at_commit) == 2 and len(before) == 2,
              "the stream did not cover the commit edge with both lanes (%d, %d)" % (len(before), len(at_commit)))
    for ticket in at_commit:
        expect_outcome(env, ticket, ADMIT, label="enqueue at the commit edge")
    for ticket in before:
        expect_outcome(env, ticket, DROP_THRESH, label="enqueue one edge before the commit")
    env.log.info("commit completed at edge %d, stream edges %d to %d", edge, stream[0].accept_edge,
                 stream[-1].accept_edge)

    # a shadow write alone changes nothing the engine uses
    await env.write(D["REG_SHARED_POOL_SIZE"], 0)
    env.written[D["REG_SHARED_POOL_SIZE"]] = 0
    shadow = await env.send(0, 0, 1, 0, 1)
    expect_outcome(env, shadow, ADMIT, label="enqueue after a shadow write without commit")
    await release_all(env, [ticket for ticket in stream + [shadow] if ticket.admitted])
    await scenarios.check_empty(env)


async def alpha_lowered(env):
    """Alpha cut below the current occupancy of a queue: drops until the queue drains under it."""
    config = base_config(env)
    config.shared = 2000
    config.qprof[1]["alpha"] = 7
    config.qsel[0][0] = 1
    await env.apply(config)

    packets = [await env.send(1, prio, 0, 0, 60) for prio in range(5)]
    await expect_counters(env, counts(q_sh_0_0=300, sh_use_in=300, sh_use_out=300), "queue at 300")
    lower = config.copy()
    lower.qprof[1]["alpha"] = 0
    await env.apply(lower)

    dropped = await env.send(1, 5, 0, 0, 10)
    expect_outcome(env, dropped, DROP_THRESH, label="threshold 1700 >> 4 under an occupancy of 300")
    await release_all(env, packets[:3])
    await expect_counters(env, counts(q_sh_0_0=120, sh_use_in=120), "queue at 120")
    dropped = await env.send(1, 5, 0, 0, 10)
    expect_outcome(env, dropped, DROP_THRESH, label="threshold 1880 >> 4 under an occupancy of 130")
    await release_all(env, packets[3:4])
    admitted = await env.send(1, 5, 0, 0, 10)
    expect_outcome(env, admitted, ADMIT, label="threshold 1940 >> 4 over an occupancy of 70")
    await release_all(env, packets[4:] + [admitted])
    await scenarios.check_empty(env)


async def headroom_release(env):
    """A packet that sat partly in headroom, released before a later packet of the same group."""
    config = base_config(env)
    config.shared = 160
    config.hdrm = 200
    config.gprof[2].update(lossless=1, alpha=0, reserve=5, hdrm_limit=100)
    config.gsel[0][1] = 2
    await env.apply(config)

    first = await env.send(0, 1, 1, 1, 30)
    expect_outcome(env, first, ADMIT, label="30 cells over reserve and threshold")
    await expect_counters(env, counts(g_res_0_1=5, g_sh_0_1=10, g_hr_0_1=15, q_sh_1_1=30, sh_use_in=10,
                                      hdrm_use=15, sh_use_out=30), "packet across reserve, shared and headroom")
    second = await env.send(0, 1, 1, 1, 8)
    expect_outcome(env, second, ADMIT, label="8 cells into headroom")
    await expect_counters(env, counts(g_res_0_1=5, g_sh_0_1=10, g_hr_0_1=23, hdrm_use=23), "second packet")

    # the first release takes all headroom first, whichever packet charged it
    await env.done(env.release(first))
    await expect_counters(env, counts(g_res_0_1=5, g_sh_0_1=3, g_hr_0_1=0, q_sh_1_1=8, sh_use_in=3,
                                      hdrm_use=0), "release of the packet that sat in headroom")
    await env.done(env.release(second))
    await scenarios.check_empty(env)


async def reserve_beside_threshold(env):
    """A queue under its reserve is admitted while its neighbour sits at its threshold."""
    config = base_config(env)
    config.shared = 320
    config.qprof[1]["reserve"] = 50
    config.qsel[2][1] = 1
    config.gprof[1]["reserve"] = 64
    config.gsel[3][0] = 1
    await env.apply(config)

    held = [await env.send(0, prio, 2, 0, length) for prio, length in ((0, 63), (1, 63), (2, 34))]
    await expect_counters(env, counts(q_sh_2_0=160, sh_use_in=160), "queue A at its threshold of 160")
    over = await env.send(0, 3, 2, 0, 1)
    expect_outcome(env, over, DROP_THRESH, label="queue A one cell over its threshold")
    reserved = await env.send(3, 0, 2, 1, 40)
    expect_outcome(env, reserved, ADMIT, label="queue B inside its reserve, group inside its reserve")
    shared = await env.send(0, 5, 2, 1, 10)
    expect_outcome(env, shared, ADMIT, label="queue B inside its reserve, group charged to shared")
    over = await env.send(0, 3, 2, 0, 1)
    expect_outcome(env, over, DROP_THRESH, label="queue A still over its threshold")
    await expect_counters(env, counts(q_res_2_1=50, q_sh_2_1=0, q_sh_2_0=160, sh_use_in=170, g_res_3_0=40),
                          "both queues")
    await release_all(env, held + [reserved, shared])
    await scenarios.check_empty(env)


async def pool_and_reserve_cut(env):
    """Shared pool cut below its use, and reserves cut with cells in them, conservation checked after each."""
    config = base_config(env)
    config.shared = 1000
    config.qprof[0]["alpha"] = 7
    config.qprof[1]["reserve"] = 20
    config.qsel[3][3] = 1
    config.gprof[1]["reserve"] = 63
    config.gsel[3][7] = 1
    await env.apply(config)

    held = [await env.send(0, prio % env.prios, 1, prio % env.prios, 63 if prio < 7 else 59) for prio in range(8)]
    await expect_counters(env, counts(sh_use_in=500), "pool use 500")
    cut = config.copy()
    cut.shared = 200
    await env.apply(cut)
    await expect_counters(env, counts(sh_use_in=500), "pool cut to 200 under a use of 500")

    dropped = await env.send(0, 0, 1, 0, 10)
    expect_outcome(env, dropped, DROP_THRESH, label="no free pool gives a zero threshold")
    pooled = await env.send(0, 1, 3, 3, 10)
    expect_outcome(env, pooled, DROP_POOL, label="queue reserve but no free pool")
    reserved = await env.send(3, 7, 3, 3, 10)
    expect_outcome(env, reserved, ADMIT, label="group and queue reserve")
    await expect_counters(env, counts(sh_use_in=500, g_res_3_7=10, q_res_3_3=10), "after the pool cut")
    await release_all(env, held[:4])
    await expect_counters(env, counts(sh_use_in=248), "pool use 248 over a size of 200")
    dropped = await env.send(0, 0, 1, 0, 10)
    expect_outcome(env, dropped, DROP_THRESH, label="still no free pool")
    await release_all(env, held[4:6])
    admitted = await env.send(0, 0, 1, 0, 10)
    expect_outcome(env, admitted, ADMIT, label="pool use 122 under a size of 200")
    await expect_counters(env, {}, "pool back under its size")
    await release_all(env, held[6:] + [reserved, admitted])

    # reserve cut with cells in it, in both views
    config = cut.copy()
    config.shared = 1000
    config.gprof[2]["reserve"] = 100
    config.gsel[2][2] = 2
    config.qprof[3]["reserve"] = 100
    config.qsel[0][7 % env.prios] = 3
    await env.apply(config)
    queue = 7 % env.prios
    held = [await env.send(2, 2, 0, queue, 50), await env.send(2, 2, 0, queue, 50)]
    await expect_counters(env, counts(**{"g_res_2_2": 100, "g_sh_2_2": 0,
                                         "q_res_0_%d" % queue: 100, "q_sh_0_%d" % queue: 0}),
                          "reserves full")
    cut = config.copy()
    cut.gprof[2]["reserve"] = 20
    cut.qprof[3]["reserve"] = 20
    await env.apply(cut)
    extra = await env.send(2, 2, 0, queue, 10)
    expect_outcome(env, extra, ADMIT, label="packet past a cut reserve")
    await expect_counters(env, counts(**{"g_res_2_2": 100, "g_sh_2_2": 10,
                                         "q_res_0_%d" % queue: 100, "q_sh_0_%d" % queue: 10}),
                          "reserve use over the cut reserve")
    await release_all(env, held[:1])
    await expect_counters(env, counts(**{"g_res_2_2": 60, "g_sh_2_2": 0,
                                         "q_res_0_%d" % queue: 60, "q_sh_0_%d" % queue: 0}),
                          "release after the reserve cut")
    again = await env.send(2, 2, 0, queue, 10)
    expect_outcome(env, again, ADMIT, label="packet while reserve use is still over the cut reserve")
    await expect_counters(env, counts(**{"g_res_2_2": 60, "g_sh_2_2": 10}), "no reserve charged over the cut")
    await release_all(env, held[1:] + [extra, again])
    await scenarios.check_empty(env)


async def headroom_beside_lossy(env):
    """Headroom of three lossless groups in one queue leaves the lossy limit of another queue alone."""
    config = base_config(env)
    config.shared = 400
    config.hdrm = 3000
    config.gprof[3].update(lossless=1, alpha=0, hdrm_limit=2000)
    for port in range(3):
        config.gsel[port][3] = 3
    await env.apply(config)

    held = []
    for _ in range(6):
        for port in range(3):
            held.append(await env.send(port, 3, 3, 3, 63))
    for ticket in held:
        expect_outcome(env, ticket, ADMIT, label="lossless packet")
    model = env.model
    shared_use = model.exact("sh_use_in")
    hdrm_use = model.exact("hdrm_use")
    env.log.info("three lossless groups hold %d shared and %d headroom cells", shared_use, hdrm_use)
    env.check(all(model.exact("g_hr", (port, 3)) > 0 for port in range(3)), "a lossless group has no headroom cells")
    env.check(shared_use + hdrm_use + 63 > 400, "the lossy packet would fit even with headroom counted")
    lossy = await env.send(0, 1, 2, 1, 63)
    expect_outcome(env, lossy, ADMIT, label="lossy packet beside headroom use")
    await expect_counters(env, {}, "headroom beside lossy")
    await release_all(env, held + [lossy])
    await scenarios.check_empty(env)


async def headroom_limit_lowered(env):
    """A lossless packet that needs no headroom is admitted although its group is over a lowered limit."""
    config = base_config(env)
    config.shared = 800
    config.hdrm = 500
    config.gprof[4].update(lossless=1, alpha=0, hdrm_limit=100)
    config.gsel[1][2] = 4
    await env.apply(config)

    held = [await env.send(1, 2, 0, 0, 63), await env.send(1, 2, 0, 0, 63)]
    await expect_counters(env, counts(g_sh_1_2=50, g_hr_1_2=76), "group in headroom")
    lowered = config.copy()
    lowered.gprof[4]["hdrm_limit"] = 10
    await env.apply(lowered)
    dropped = await env.send(1, 2, 0, 0, 20)
    expect_outcome(env, dropped, DROP_HDRM, label="packet needing headroom over the lowered limit")
    raised = lowered.copy()
    raised.gprof[4]["alpha"] = 7
    await env.apply(raised)
    admitted = await env.send(1, 2, 0, 0, 20)
    expect_outcome(env, admitted, ADMIT, label="packet that fits under the group threshold")
    await expect_counters(env, counts(g_sh_1_2=70, g_hr_1_2=76), "no headroom charged")
    await release_all(env, held + [admitted])
    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


async def reserve_over_threshold(env):
    """A lossy packet that fits in its queue reserve is admitted although the queue's shared use is over its threshold."""
    config = base_config(env)
    config.shared = 1000
    config.qprof[5]["alpha"] = 7
    config.qsel[3][5] = 5
    await env.apply(config)

    held = [await env.send(0, prio, 3, 5, 63 if prio < 4 else 48) for prio in range(5)]
    await expect_counters(env, counts(q_sh_3_5=300, q_res_3_5=0, sh_use_in=300), "queue shared use 300")
    grown = config.copy()
    grown.qprof[5].update(reserve=40, alpha=0)
    await env.apply(grown)
    inside = await env.send(1, 0, 3, 5, 30)
    expect_outcome(env, inside, ADMIT, label="30 cells inside a reserve of 40")
    across = await env.send(1, 1, 3, 5, 20)
    expect_outcome(env, across, DROP_THRESH, label="10 cells past the reserve over the threshold")
    rest = await env.send(1, 2, 3, 5, 10)
    expect_outcome(env, rest, ADMIT, label="the last 10 reserve cells")
    await expect_counters(env, counts(q_res_3_5=40, q_sh_3_5=300), "reserve filled beside shared use")
    await release_all(env, held + [inside, rest])
    await scenarios.check_empty(env)


SCENARIOS = {
    "both_views": both_views,
    "four_operations": four_operations,
    "pool_exact": pool_exact,
    "threshold_lag": threshold_lag,
    "reasons_and_errors": reasons_and_errors,
    "commit_same_edge": commit_same_edge,
    "alpha_lowered": alpha_lowered,
    "headroom_release": headroom_release,
    "reserve_beside_threshold": reserve_beside_threshold,
    "pool_and_reserve_cut": pool_and_reserve_cut,
    "headroom_beside_lossy": headroom_beside_lossy,
    "headroom_limit_lowered": headroom_limit_lowered,
    "reserve_over_threshold": reserve_over_threshold,
}


def _cocotb_test(name, scenario):
    async def test(dut):
        await scenarios.run(dut, scenario)

    test.__name__ = test.__qualname__ = name
    return cocotb.test()(test)


for _name, _scenario in SCENARIOS.items():
    globals()["directed_" + _name] = _cocotb_test("directed_" + _name, _scenario)

CASES = [(name, "default") for name in SCENARIOS] + [("reasons_and_errors", "min")]


@pytest.mark.parametrize("name, build", CASES)
def test_directed(name, build):
    runner.run(build, "test_top_accounting", "directed_" + name, 500 + sorted(SCENARIOS).index(name))
