import cocotb
import pytest

from tb import runner, scenarios
from tb.scenarios import base_config

PROB_MAX = 0xFFFF
ROUNDS = 3

# one lossy group and one marked queue that every build has
GROUP = (0, 1)
QUEUE = (0, 2)
QUEUE_PROFILE = 1
CURVE = 2


async def mark_boundary(env):
    """A compared release is marked when its lane's word is at most p: p set to the word, one below and one above."""
    config = base_config(env)
    # flat curve, p = P0 from depth 0 up to the top of the count range
    top = env.regs.cnt_mask
    config.curves[CURVE] = dict(k=[0, top, top, top, top], p=[0] * 4, slope=[0] * 4)
    config.qprof[QUEUE_PROFILE].update(alpha=7, ecn=1, ewma=0, curve=CURVE)
    config.qsel[QUEUE[0]][QUEUE[1]] = QUEUE_PROFILE
    await env.apply(config)

    cases = [(offset, lane) for lane in (0, 1) for _ in range(ROUNDS) for offset in (0, -1, 1)]
    packets = [env.enqueue(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], 1, ect=1) for _ in cases]
    await env.done(packets)
    for ticket in packets:
        env.check(ticket.admitted, "fill packet %s not admitted" % ticket.op)

    for (offset, lane), packet in zip(cases, packets):
        # the word the lane will compare, from the model, which steps it 16 times per compared release
        word = int(env.model.lfsr[lane])
        probability = min(max(word + offset, 0), PROB_MAX)
        config.curves[CURVE]["p"][0] = probability
        await env.apply(config)
        release = env.release(packet, lane=lane)
        await env.done(release)
        want = 1 if word <= probability else 0
        seen = None if release.seen is None else release.seen[1]
        env.check(seen == want, "lane %d word %#06x against p %#06x: mark %s, expected %d"
                  % (lane, word, probability, seen, want))

    await scenarios.check_empty(env)
    await scenarios.quiesce(env)


@cocotb.test()
async def boundary(dut):
    await scenarios.run(dut, mark_boundary)


@pytest.mark.parametrize("build, seed", [("default", 901), ("min", 902)])
def test_mark_boundary(build, seed):
    runner.run(build, "test_top_mark_boundary", "boundary", seed)
