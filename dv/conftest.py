from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[1]
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"

# longest first, and the first four on different builds, so that two workers do not wait on one build; the
# all-maximum build is the longest to make, so its power run starts early
FIRST = (
    "dv/unit/commit/test_commit.py::test_commit[default-full_rate]",
    "dv/tests/test_top_full_rate.py::test_full_rate",
    "dv/tests/test_top_power.py::test_enabled_fraction[max]",
    "dv/unit/commit/test_commit.py::test_commit[min-full_rate]",
    "dv/tests/test_top_power.py::test_cg_force",
    "dv/tests/test_top_power.py::test_enabled_fraction[default]",
    "dv/tests/test_top_random.py::test_random_commits[max",
    "dv/unit/commit/test_commit.py::test_commit[max-mixed_lanes]",
    "dv/tests/test_top_pfc.py::test_incast",
    "dv/tests/test_top_power.py::test_enabled_fraction[min]",
    "dv/unit/commit/test_commit.py::test_commit[default-mixed_lanes]",
    "dv/tests/test_top_stat.py::test_statistics",
    "dv/tests/test_top_ecn.py::test_marking[",
    "dv/bv_sched/tests/test_sched_random.py::test_random[max",
    "dv/bv_sched/tests/test_sched_targets.py::test_dwrr_byte_shares",
    "dv/bv_sched/tests/test_sched_targets.py::test_shaped_wire_rate",
    "dv/bv_sched/tests/test_sched_targets.py::test_work_conservation",
)


def read_known_issues(path=KNOWN_ISSUES):
    """(node id or prefix, reason) of every line, node ids relative to the repository root."""
    entries = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        node, separator, reason = line.partition(" | ")
        if not separator or not node.strip() or not reason.strip():
            raise pytest.UsageError("%s line %d is not '<node id> | <reason>': %r" % (path.name, number, line))
        entries.append((node.strip(), reason.strip()))
    return entries


def node_id(item):
    """The item's node id with its file relative to the repository root, whatever the rootdir."""
    path = Path(item.path).resolve()
    try:
        path = path.relative_to(ROOT)
    except ValueError:
        return item.nodeid
    _, separator, rest = item.nodeid.partition("::")
    return path.as_posix() + separator + rest


def in_selection(config, node):
    """True when the command line collects the whole file of an entry."""
    target = ROOT / node.split("::", 1)[0]
    base = Path(config.invocation_params.dir)
    for argument in config.args:
        if "::" in argument:
            continue
        path = (base / argument).resolve()
        if path == target or path in target.parents:
            return True
    return False


STALE = pytest.StashKey[list]()


def pytest_configure(config):
    # hand out one test at a time, so the order below holds on every worker count
    if hasattr(config.option, "maxschedchunk") and config.option.maxschedchunk is None:
        config.option.maxschedchunk = 1


# before -k and --deselect, so an entry is matched against everything collected
@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    ids = [node_id(item) for item in items]
    stale = []
    for node, reason in read_known_issues():
        matched = False
        for item, name in zip(items, ids):
            if name.startswith(node):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
                matched = True
        if not matched and in_selection(config, node):
            stale.append(node)
    config.stash[STALE] = stale

    def rank(pair):
        for index, prefix in enumerate(FIRST):
            if pair[1].startswith(prefix):
                return index
        return len(FIRST)

    items[:] = [item for item, _ in sorted(zip(items, ids), key=rank)]
    # an xdist worker cannot fail the run, so it hands its list to the controller
    if hasattr(config, "workeroutput"):
        config.workeroutput["known_issues_stale"] = stale


@pytest.hookimpl(optionalhook=True)
def pytest_testnodedown(node, error):
    stale = node.config.stash.get(STALE, [])
    for entry in getattr(node, "workeroutput", {}).get("known_issues_stale", []):
        if entry not in stale:
            stale.append(entry)
    node.config.stash[STALE] = stale


def pytest_sessionfinish(session):
    if session.config.stash.get(STALE, None) and session.exitstatus == pytest.ExitCode.OK:
        session.exitstatus = pytest.ExitCode.TESTS_FAILED


def pytest_terminal_summary(terminalreporter, config):
    stale = config.stash.get(STALE, None)
    if stale:
        terminalreporter.write_line("%s lists tests that were not collected, which fails the run: %s"
                                    % (KNOWN_ISSUES.name, ", ".join(stale)), red=True)
