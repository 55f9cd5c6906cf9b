import cocotb

from tb import runner, scenarios
from tb.scoreboard import RESPONSE_MIN, VERDICT_LIMIT, VERDICT_MIN


async def full_rate(env, cycles=3000):
    """Every output ready: two enqueues and two releases per edge, each answered at the specified latency."""
    env.set_ready(vrd=1.0, rsp=1.0, pfc=1.0)
    env.check_ready_high = True
    env.set_traffic(enq=1.0, rel=1.0)
    start = env.edge
    accepted = len(env.sb.latency["vrd"]) + env.sb.pending()
    await env.cycles(cycles)
    env.set_traffic(enq=0.0, rel=0.0)
    window = env.edge - start
    await env.drain()
    env.check_ready_high = False

    verdicts = env.sb.latency["vrd"]
    responses = env.sb.latency["rsp"]
    env.log.info("request to verdict: %d verdicts, min %d, max %d cycles (specification %d, limit %d)",
                 len(verdicts), min(verdicts), max(verdicts), VERDICT_MIN, VERDICT_LIMIT)
    env.log.info("request to response: %d responses, min %d, max %d cycles (specification %d)",
                 len(responses), min(responses), max(responses), RESPONSE_MIN)
    print("latency: verdict %d..%d cycles over %d, response %d..%d cycles over %d"
          % (min(verdicts), max(verdicts), len(verdicts), min(responses), max(responses), len(responses)))
    env.check(max(verdicts) <= VERDICT_LIMIT,
              "request to verdict took up to %d cycles, limit %d" % (max(verdicts), VERDICT_LIMIT))
    env.check(set(verdicts) == {VERDICT_MIN},
              "request to verdict with the output ready took %s cycles, the specification gives %d"
              % (sorted(set(verdicts)), VERDICT_MIN))
    env.check(set(responses) == {RESPONSE_MIN},
              "request to response with the output ready took %s cycles, the specification gives %d"
              % (sorted(set(responses)), RESPONSE_MIN))
    enqueues = len(verdicts) - accepted
    env.check(enqueues >= 2 * (window - 2),
              "%d enqueues accepted in %d cycles with every lane valid and every output ready"
              % (enqueues, window))
    await scenarios.finish_random(env)


@cocotb.test()
async def latency(dut):
    await scenarios.run(dut, full_rate)


def test_latency():
    runner.run("default", "test_top_latency", "latency", 401)
