import json
import os
from pathlib import Path

import pytest
from filelock import FileLock

from power import run as power

OUT = Path(power.ROOT) / "build" / "pwr"


def session():
    return os.environ.get("PYTEST_XDIST_TESTRUNUID") or str(os.getpid())


def flop_table(build):
    """Flop table of one build, made once per pytest run and shared by its workers."""
    out = OUT / build
    out.mkdir(parents=True, exist_ok=True)
    cache = out / "table.json"
    with FileLock(str(out / "table.lock")):
        if cache.exists():
            data = json.loads(cache.read_text())
            if data["session"] == session():
                return Path(data["table_file"])
            cache.unlink()
        _, table_file = power.flop_table(build, out)
        cache.write_text(json.dumps({"session": session(), "table_file": str(table_file)}))
        return table_file


def measured(build):
    """Gated run of one build, made once per pytest run and shared by its workers."""
    out = OUT / build
    out.mkdir(parents=True, exist_ok=True)
    cache = out / "measured.json"
    with FileLock(str(out / "measure.lock")):
        if cache.exists():
            data = json.loads(cache.read_text())
            if data["session"] == session():
                return data
            cache.unlink()
        table_file = flop_table(build)
        simulator, build_dir = power.build(build, out)
        gated = power.simulate(simulator, build_dir, build, out, table_file, False, **power.DEFAULTS)
        power.record(build, gated)
        data = {"session": session(), "gated": gated, "table_file": str(table_file)}
        cache.write_text(json.dumps(data))
        return data


@pytest.mark.parametrize("build", ["default", "min", "max"])
def test_enabled_fraction(build):
    gated = measured(build)["gated"]
    print("build %s" % build)
    power.print_result(gated)
    failures = power.check(gated)
    assert not failures, "; ".join(failures)


# the forced run goes first, so that it can run beside the gated run of test_enabled_fraction[default]
def test_cg_force():
    out = OUT / "default"
    table_file = flop_table("default")
    simulator, build_dir = power.build("default", out)
    forced = power.simulate(simulator, build_dir, "default", out, table_file, True, **power.DEFAULTS)
    gated = measured("default")["gated"]
    assert forced["cg_force"] == 1 and gated["cg_force"] == 0
    difference = power.compare(gated, forced)
    assert difference is None, difference
    print("outputs equal in all %d cycles with CG_FORCE set and clear" % gated["edges"])
