import cocotb
import pytest

from tb import runner, scenarios


@cocotb.test()
async def random_lossy(dut):
    await scenarios.run(dut, scenarios.random_traffic, cycles=8000)


@cocotb.test()
async def random_commits(dut):
    await scenarios.run(dut, scenarios.random_traffic, cycles=12000, lossless=True, pfc=True, commits=4)


@cocotb.test()
async def reset_under_load(dut):
    await scenarios.run(dut, scenarios.reset_under_load)


@pytest.mark.parametrize("build, seed", [("default", 101), ("min", 102), ("max", 103)])
def test_random_lossy(build, seed):
    runner.run(build, "test_top_random", "random_lossy", seed)


@pytest.mark.parametrize("build, seed", [("default", 201), ("max", 202)])
def test_random_commits(build, seed):
    runner.run(build, "test_top_random", "random_commits", seed)


@pytest.mark.parametrize("build, seed", [("default", 301), ("min", 302)])
def test_reset_under_load(build, seed):
    runner.run(build, "test_top_random", "reset_under_load", seed)
