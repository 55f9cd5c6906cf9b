import os

import cocotb
import pytest

from tb import runner, scenarios
from tb.config import slope, slope_term
from tb.regmap import D
from tb.scenarios import base_config

PROB_MAX = 0xFFFF
SHIFT_MAX = 15
WEIGHT_LIMIT = 10
FRACTION = 10

# the marked queue, fed from one lossy group of every build
GROUP = (0, 1)
QUEUE = (0, 2)
QUEUE_PROFILE = 3
GROUP_PROFILE = 1


def term_value(code, offset):
    if not code >> D["SLOPE_EN_BIT"] & 1:
        return 0
    shift = code & ((1 << D["SLOPE_SHIFT_W"]) - 1)
    if code >> D["SLOPE_RIGHT_BIT"] & 1:
        return offset >> shift
    return offset << shift


def rise(code, offset):
    """Slope of the marking curve in the interface specification: the sum of both terms at full width."""
    term_mask = (1 << D["SLOPE_TERM_W"]) - 1
    return term_value(code & term_mask, offset) + term_value(code >> D["SLOPE_TERM1_LSB"] & term_mask, offset)


def probability(curve, depth):
    k, p, slopes = curve["k"], curve["p"], curve["slope"]
    if depth < k[0]:
        return 0
    if depth >= k[4]:
        return PROB_MAX
    segment = max(i for i in range(4) if k[i] <= depth)
    return min(p[segment] + rise(slopes[segment], depth - k[segment]), PROB_MAX)


def random_term(rng):
    """A slope term, off or shifting by 0, 15 or anything between, in either direction."""
    if rng.random() < 0.2:
        return 0
    shift = rng.choice((0, SHIFT_MAX, rng.randrange(SHIFT_MAX + 1)))
    return slope_term(shift, rng.randrange(2))


def extreme(rng, low, high):
    return rng.choice((low, high, low + 1 if low < high else low, high - 1 if high > low else high,
                       rng.randrange(low, high + 1)))


def boundary_curve(rng, depth, word, top, unsorted=False):
    """Knees around the depth at their extremes, and a start value that puts p at the lane's word, one below or
    one above, where the slope allows it."""
    form = rng.choice(("inside", "inside", "inside", "below", "above"))
    if form == "below" and depth < top:
        k0 = extreme(rng, depth + 1, top)
        knees = sorted([k0] + [extreme(rng, k0, top) for _ in range(4)])
    elif form == "above":
        k4 = extreme(rng, 0, depth) if rng.random() < 0.7 else 0
        knees = sorted([extreme(rng, 0, k4) for _ in range(4)] + [k4])
    else:
        segment = rng.randrange(4)
        start = extreme(rng, 0, depth)
        # knees at or below the start (zero-width segments included), the rest above the depth
        below = sorted(extreme(rng, 0, start) for _ in range(segment))
        above = sorted(extreme(rng, depth + 1, top) for _ in range(4 - segment)) if depth < top else [top] * (4 - segment)
        knees = below + [start] + above
    if unsorted:
        # the specification defines the segment for any order of the knees: the largest i with K_i <= D.
        # Mostly K0 stays at or below the depth and K4 above it, so that a segment is selected.
        rng.shuffle(knees)
        low = [index for index, knee in enumerate(knees) if knee <= depth]
        high = [index for index, knee in enumerate(knees) if knee > depth]
        if low and high and rng.random() < 0.8:
            first = knees.pop(rng.choice(low))
            high = [index for index, knee in enumerate(knees) if knee > depth]
            last = knees.pop(rng.choice(high))
            knees = [first] + knees + [last]
    starts = [extreme(rng, 0, PROB_MAX) for _ in range(4)]
    if not knees[0] <= depth < knees[4]:
        return dict(k=knees, p=starts, slope=[slope(random_term(rng), random_term(rng)) for _ in range(4)])
    segment = max(i for i in range(4) if knees[i] <= depth)
    # a few draws of the slope, for one whose rise leaves room for the start value below the word
    for _ in range(4):
        slopes = [slope(random_term(rng), random_term(rng)) for _ in range(4)]
        wanted = word + rng.choice((-1, 0, 1)) - rise(slopes[segment], depth - knees[segment])
        if 0 <= wanted <= PROB_MAX:
            starts[segment] = wanted
            break
    curve = dict(k=knees, p=starts, slope=slopes)
    return curve


async def extremes(env, releases, unsorted=False):
    rng = env.rng
    regs = env.regs
    top = regs.cnt_mask
    config = base_config(env)
    # half the buffer in the group's and the queue's reserve, so the lossy threshold leaves most of it usable
    config.shared = env.cells // 2
    config.gsel[GROUP[0]][GROUP[1]] = GROUP_PROFILE
    config.gprof[GROUP_PROFILE].update(reserve=env.cells // 2)
    config.qsel[QUEUE[0]][QUEUE[1]] = QUEUE_PROFILE
    config.qprof[QUEUE_PROFILE].update(reserve=env.cells // 2, alpha=7, ecn=1, ewma=0, curve=0)
    assert config.obeys_rule()
    await env.apply(config)
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)

    # the lossy threshold of alpha 8 on the queue's shared part still admits at seven eighths of the buffer
    deepest = env.cells * 7 // 8
    held = []
    compared = {"instantaneous": 0, "ewma": 0}
    marks = 0
    boundary = 0
    depths = set()
    done = 0
    while done < releases:
        # a new depth: from one cell to nearly the whole buffer
        target = rng.choice((1, 2, rng.randrange(3, 200), rng.randrange(200, deepest), deepest))
        held_cells = sum(ticket.op.length for ticket in held)
        lengths = []
        while held_cells + sum(lengths) < target:
            lengths.append(min(63, target - held_cells - sum(lengths)) if rng.random() < 0.7 else rng.randrange(1, 64))
        tickets = [env.enqueue(GROUP[0], GROUP[1], QUEUE[0], QUEUE[1], length, lane=index % 2, ect=rng.random() < 0.9)
                   for index, length in enumerate(lengths)]
        await env.done(tickets, timeout=200 + 2 * len(tickets))
        held += [ticket for ticket in tickets if ticket.admitted]
        env.check(all(ticket.admitted for ticket in tickets), "a fill packet of queue %s was dropped" % (QUEUE,))

        for _ in range(rng.randrange(1, 12)):
            if not held or done >= releases:
                break
            mode = "ewma" if rng.random() < 0.4 else "instantaneous"
            lane = rng.randrange(2)
            model = env.model
            if mode == "ewma":
                depth = model.exact("q_ewma", QUEUE) >> FRACTION
            else:
                depth = model.exact("q_res", QUEUE) + model.exact("q_sh", QUEUE)
            word = model.lfsr[lane]
            curve_index = rng.randrange(D["NUM_CURVES"])
            curve = boundary_curve(rng, depth, word, top, unsorted)
            config.curves[curve_index] = curve
            config.qprof[QUEUE_PROFILE].update(curve=curve_index, ewma=int(mode == "ewma"),
                                               ecn=int(rng.random() < 0.95))
            config.ewma_weight = rng.choice((0, 1, WEIGHT_LIMIT - 1, WEIGHT_LIMIT, WEIGHT_LIMIT + 1, 15,
                                            rng.randrange(16)))
            await env.apply(config)

            # a lone release, or both lanes in one batch on the same queue
            pair = len(held) >= 2 and rng.random() < 0.25
            chosen = [held.pop(rng.randrange(len(held)))]
            if pair:
                chosen.append(held.pop(rng.randrange(len(held))))
                tickets = env.batch(rel=[ticket.packet for ticket in chosen])
                mine = tickets[lane]
            else:
                mine = env.release(chosen[0], lane=lane)
                tickets = [mine]
            await env.done(tickets)
            done += len(tickets)

            expected = mine.expected
            is_compared = mine.packet.ect and config.qprof[QUEUE_PROFILE]["ecn"]
            if expected is None or expected.error:
                env.sb.error("release %s of a held packet gets %s from the model" % (mine.op, expected))
                continue
            if is_compared:
                compared[mode] += 1
                p = probability(curve, depth)
                boundary += abs(p - word) <= 1
                want = int(word <= p)
                marks += want
                depths.add(depth)
                if expected.mark != want:
                    env.sb.error("model marks %d for lane %d word %#06x, depth %d (%s) on curve %s, the "
                                 "specification gives p %#06x and mark %d" % (expected.mark, lane, word, depth, mode,
                                                                             curve, p, want))
            elif expected.mark:
                env.sb.error("model marks a release that is not compared: %s" % (mine.op,))

        if rng.random() < 0.2:
            await env.read(regs.qcnt(QUEUE[0], QUEUE[1], "EWMA"))

    summary = ("ECN extremes: %d releases, %d compared on instantaneous depth and %d on EWMA depth, %d marked, "
               "%d with p within one of the lane's word, %d distinct depths"
               % (done, compared["instantaneous"], compared["ewma"], marks, boundary, len(depths)))
    env.log.info(summary)
    print(summary)
    env.check(boundary >= done // 4, "only %d of %d releases compared at the lane's word" % (boundary, done))
    env.check(min(compared.values()) > 0, "a depth mode was never compared: %s" % compared)
    await scenarios.finish_random(env)


# the all-minimum build runs about three times as many cycles in the same time
RELEASES = {"min": 3000, "default": 1000, "max": 600}


@cocotb.test()
async def ecn_extremes(dut):
    await scenarios.run(dut, extremes, releases=RELEASES[os.environ["BV_BUILD"]])


@cocotb.test()
async def ecn_unsorted(dut):
    await scenarios.run(dut, extremes, releases=RELEASES[os.environ["BV_BUILD"]], unsorted=True)


@pytest.mark.parametrize("build, seed", [("min", 1301), ("default", 1302), ("max", 1303)])
def test_ecn_extremes(build, seed):
    runner.run(build, "test_top_ecn_extremes", "ecn_extremes", seed)


def test_ecn_unsorted():
    runner.run("min", "test_top_ecn_extremes", "ecn_unsorted", 1304)
