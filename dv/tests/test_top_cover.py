import cocotb
import pytest

from tb import runner, scenarios
from tb.regmap import D

COMMIT = 1 << D["COMMIT_BIT"]


async def commits_two_apart(env):
    """New curves and weight committed twice in a row with no idle cycle, under marking traffic."""
    await scenarios.random_traffic(env, cycles=1500, final=False)
    await env.until(env.apb.idle, 2000, "the statistic reads to finish")
    env.apb.gap = 0.0
    for round_ in range(4):
        changed = env.config.copy()
        changed.curves = changed.curves[1:] + changed.curves[:1]
        changed.ewma_weight = (changed.ewma_weight + 5) % 16
        await env.apply(changed, commit=False)
        first = env.submit(True, D["REG_COMMIT"], COMMIT)
        second = env.submit(True, D["REG_COMMIT"], COMMIT)
        await env.until(lambda: second.done, 100, "the two commits")
        env.check(not first.pslverr and not second.pslverr, "a commit answered pslverr")
        env.check(second.edge - first.edge == 2,
                  "round %d: commits completed at edges %d and %d, not two apart" % (round_, first.edge, second.edge))
        await env.cycles(300)
    await scenarios.finish_random(env)


SCENARIOS = {
    "commits_two_apart": commits_two_apart,
}


def _cocotb_test(name, scenario):
    async def test(dut):
        await scenarios.run(dut, scenario)

    test.__name__ = test.__qualname__ = name
    return cocotb.test()(test)


for _name, _scenario in SCENARIOS.items():
    globals()["directed_" + _name] = _cocotb_test("directed_" + _name, _scenario)


@pytest.mark.parametrize("name", sorted(SCENARIOS))
def test_directed(name):
    runner.run("default", "test_top_cover", "directed_" + name, 900 + sorted(SCENARIOS).index(name))
