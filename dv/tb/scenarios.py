from .config import Config, mutate_config, random_config, step_towards
from .env import Env
from .regmap import D


async def run(dut, scenario, seed=None, **options):
    """Start an environment, run one scenario coroutine on it and apply the end-of-test checks."""
    env = Env(dut, seed)
    await env.start()
    await scenario(env, **options)
    env.finish()
    return env


# helpers for directed scenarios

def base_config(env):
    return Config(env.regs)


async def expect_counters(env, expected, label=""):
    """Read the given live counters and compare them with values worked out from the specification."""
    values = await env.sweep()
    for key, value in expected.items():
        seen = values[key]
        if seen != value:
            env.sb.error("%s: %s%s read %d, the specification gives %d" % (label, key[0], key[1], seen, value))
    env.conservation(values, label)
    return values


def expect_outcome(env, ticket, reason=None, error=None, label=""):
    """Check that the model gives the outcome the scenario was built for."""
    expected = ticket.expected
    if expected is None:
        env.sb.error("%s: %s has no outcome" % (label, ticket.op))
        return
    if reason is not None and expected.reason != reason:
        env.sb.error("%s: %s gets reason %d from the model, the scenario needs %d"
                     % (label, ticket.op, expected.reason, reason))
    if error is not None and expected.error != error:
        env.sb.error("%s: %s gets error %d from the model, the scenario needs %d"
                     % (label, ticket.op, expected.error, error))


async def release_all(env, tickets=None):
    """Release the given admitted packets (or the whole buffer) one by one and wait for the responses."""
    if tickets is None:
        packets = []
        while env.buffer.packets:
            packets.append(env.buffer.pick())
        releases = [env.release(packet, from_buffer=False) for packet in packets]
    else:
        releases = [env.release(ticket) for ticket in tickets if ticket.admitted]
    await env.done(releases, timeout=200 + 4 * len(releases))
    return releases


async def check_empty(env, label="end"):
    """Every cell returned: all counters zero, and the views and pools agree."""
    values = await env.sweep()
    env.conservation(values, label)
    for key, value in values.items():
        if key[0] != "q_ewma" and value:
            env.sb.error("%s: %s%s reads %d after every packet was released" % (label, key[0], key[1], value))
    return values


async def quiesce(env):
    """Stop PFC so that no statistic moves, then read every statistic and compare the totals."""
    if any(port["enable"] for port in env.config.pfc):
        config = env.config.copy()
        for port in config.pfc:
            port["enable"] = 0
        await env.apply(config)
    await env.cycles(16)
    await env.statistics()


# random traffic

PHASES = [
    (1.0, 0.2),
    (1.0, 1.0),
    (0.6, 0.9),
    (0.3, 1.0),
    (1.0, 0.5),
    (0.1, 0.1),
]


async def commit_under_traffic(env, new, wait=3000):
    """Move to a new configuration in the shrink, wait, grow order that the configuration rule asks for."""
    old = env.config
    middle = step_towards(old, new)
    await env.apply(middle)
    model = env.model
    groups = env.regs.groups()

    def settled():
        if model.exact("sh_use_in") > middle.shared or model.exact("hdrm_use") > middle.hdrm:
            return False
        for port, prio in groups:
            if model.exact("g_res", (port, prio)) > middle.group_reserve(port, prio):
                return False
            if model.exact("q_res", (port, prio)) > middle.queue_reserve(port, prio):
                return False
        return True

    rates = (env.enq[0].rate, env.rel[0].rate)
    deadline = env.edge + wait
    await env.until(lambda: settled() or env.edge >= deadline, wait + 10, "live use under the shrunk limits")
    if not settled():
        env.set_traffic(enq=0.0, rel=1.0)
        await env.until(settled, 20000, "live use under the shrunk limits with enqueues paused")
    live_group = {g: model.exact("g_res", g) for g in groups}
    live_queue = {q: model.exact("q_res", q) for q in groups}
    if not new.obeys_rule(live_group, live_queue):
        env.sb.error("testbench: the grow commit would break the configuration rule")
    await env.apply(new)
    env.set_traffic(enq=rates[0], rel=rates[1])


async def drain_traffic(env, timeout=40000):
    """Stop enqueues and let the scheduler release every stored packet."""
    env.count_errors = 0.0
    env.malformed_releases = 0.0
    env.set_traffic(enq=0.0, rel=1.0)
    await env.until(lambda: env.buffer.packets == 0 and env.lanes_idle() and env.sb.pending() == 0,
                    timeout, "the buffer to empty")
    env.set_traffic(rel=0.0)
    await env.drain()


async def random_traffic(env, cycles=6000, lossless=False, pfc=False, commits=0, ready=0.7,
                         pfc_ready=0.6, checkpoint=2000, phase=400, final=True):
    """Random configuration and mixed traffic with backpressure, counters read at checkpoints."""
    rng = env.rng
    config = random_config(rng, env.regs, lossless=lossless, ecn=True, pfc=pfc)
    await env.apply(config)
    env.traffic.keep_spare()
    env.set_ready(vrd=ready, rsp=ready, pfc=pfc_ready)
    env.count_errors = 0.01
    env.malformed_releases = 0.01
    env.apb.gap = 0.3

    start = env.edge
    end = start + cycles
    next_phase = start
    next_checkpoint = start + checkpoint
    commit_every = cycles // (commits + 1) if commits else None
    next_commit = start + commit_every if commits else None
    statistics = [address for address, _, _ in env.regs.statistics()]
    while env.edge < end:
        if env.edge >= next_phase:
            enq_rate, rel_rate = PHASES[rng.randrange(len(PHASES))]
            env.set_traffic(enq=enq_rate, rel=rel_rate)
            next_phase = env.edge + phase
        if env.edge >= next_checkpoint:
            await env.sweep()
            next_checkpoint = env.edge + checkpoint
        if next_commit is not None and env.edge >= next_commit:
            await commit_under_traffic(env, mutate_config(rng, env.config, lossless=lossless, pfc=pfc))
            next_commit = env.edge + commit_every
        if rng.random() < 0.5:
            env.submit(False, statistics[rng.randrange(len(statistics))])
        await env.cycles(25)

    if final:
        await finish_random(env)


async def finish_random(env):
    await drain_traffic(env)
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    await check_empty(env)
    await quiesce(env)


# reset under load

async def reset_under_load(env, before=3000, after=3000, hold=5):
    """Reset in mid-traffic, then an access and requests in the first ready cycle and replays of old packets."""
    rng = env.rng
    config = random_config(rng, env.regs, lossless=False, ecn=True)
    await env.apply(config)
    env.traffic.keep_spare()
    env.set_ready(vrd=0.7, rsp=0.7, pfc=0.6)
    env.set_traffic(enq=1.0, rel=0.3)
    await env.cycles(before)

    # every lane valid through the reset, so its first ready edge accepts. The enqueues held over the
    # reset go to the spare group, so that no replay below can find cells to take.
    spare = env.traffic.spare
    env.traffic.groups = [spare]
    env.set_traffic(enq=1.0, rel=1.0)
    await env.until(lambda: all(lane.pending is not None and lane.pending.op.in_port == spare[0]
                                and lane.pending.op.prio == spare[1] for lane in env.enq), 200,
                    "enqueues of the spare group on both lanes")
    old_packets = env.buffer.packets
    held = []
    await env.reset(hold, during=lambda: held.append(env.submit(False, D["REG_SHARED_POOL_SIZE"])))
    access = held[0]
    await env.wait_ready()
    env.set_traffic(enq=0.0, rel=0.0)
    ready_edge = env.ready_edge
    await env.until(lambda: access.done, 50, "the APB access held over the reset")
    await env.cycles(2)
    env.log.info("reset: %d packets flushed, ready %d cycles after release, APB access done at edge %d, "
                 "first request accepted at edge %s, ready in cycle %d", old_packets,
                 ready_edge - env.release_edge, access.edge, env.first_accept_edge, ready_edge)
    first = [t for t in env.since_reset if t.accept_edge == ready_edge + 1]
    env.check(len(first) == 2, "%d of 2 enqueue lanes accepted in the first ready cycle" % len(first))
    env.check(env.first_accept_edge == ready_edge + 1,
              "first request accepted at edge %s, ready in cycle %d" % (env.first_accept_edge, ready_edge))
    env.check(access.edge - ready_edge <= 9,
              "APB access held over the reset completed at edge %d, ready in cycle %d" % (access.edge, ready_edge))
    env.check(access.data == env.cells & env.regs.cnt_mask,
              "SHARED_POOL_SIZE read %#x after reset, reset value %#x" % (access.data, env.cells))
    env.since_reset = None

    # replay the old packets: their groups are empty, so each answers COUNT
    # packets of the spare group itself, admitted in the last cycles before the reset, are not replayed
    stale = [packet for packet in env.buffer.stale if packet.group != spare]
    env.buffer.stale = []
    replays = [env.release(packet, lane=index % 2, from_buffer=False) for index, packet in enumerate(stale)]
    await env.done(replays, timeout=200 + 2 * len(replays))
    for ticket in replays:
        if ticket.expected is not None and ticket.expected.error != D["RERR_COUNT"]:
            env.sb.error("release of a packet admitted before reset (%s) gets error %d from the model, not COUNT"
                         % (ticket.op, ticket.expected.error))
    env.log.info("replayed %d packets admitted before reset", len(replays))
    env.check(len(replays) > 0, "no packet admitted before the reset to replay")
    await env.drain()
    values = await env.sweep()
    env.conservation(values, "after reset")
    await drain_traffic(env)
    await check_empty(env, "after the replays")
    env.traffic.keep_spare()

    # traffic again, on the configuration from before the reset
    await env.apply(config)
    env.set_ready(vrd=0.7, rsp=0.7, pfc=0.6)
    env.count_errors = 0.01
    env.malformed_releases = 0.01
    env.set_traffic(enq=0.7, rel=0.7)
    await env.cycles(after)
    await finish_random(env)
