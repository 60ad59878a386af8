"""Known issues and test distribution"""

from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")
DURATIONS = Path(__file__).with_name("durations.txt")

# Unit files whose items share one build, so they must run on one worker
SHARED_BUILD_FILES = ("dv/units/arith/test_arith.py", "dv/units/ctrl/test_ctrl.py")

# Guess for an item with no recorded time
UNKNOWN_SECONDS = 5.0


FAILURE_TEXT = pytest.StashKey[str]()


def read_known_issues(path=KNOWN_ISSUES):
    """Map each listed pytest node id to its reason and the text its failure must contain, if any."""
    issues = {}
    if not path.is_file():
        return issues
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        node, reason, text = (fields + ["", ""])[:3]
        issues[node] = (reason or "listed as a known issue", text)
    return issues


def read_durations(path=DURATIONS):
    """Map each pytest node id to its recorded run time in seconds."""
    durations = {}
    if not path.is_file():
        return durations
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            seconds, node = line.split(None, 1)
            durations[node.strip()] = float(seconds)
    return durations


def scope(nodeid):
    """Work unit of an item: one unit build, or the item alone.

    A unit testbench file builds once per parameter set, named by its id up to the first
    dash, and the items of one build must share a worker because the build is not locked.
    """
    path, _, rest = nodeid.partition("::")
    if not path.startswith("dv/units/"):
        return nodeid
    if path in SHARED_BUILD_FILES or "[" not in rest:
        return path
    return f"{path}::{rest.split('[', 1)[1].rstrip(']').split('-', 1)[0]}"


def pytest_xdist_make_scheduler(config, log):
    """Hand out the work units in collection order, which puts the longest first.

    pytest-xdist 3.8 cannot group by mark under pytest 9, which names items differently.
    """
    from xdist.scheduler import LoadScopeScheduling

    class UnitBuildScheduling(LoadScopeScheduling):
        def _split_scope(self, nodeid):
            return scope(nodeid)

    # Keep the order of the sorted collection, because xdist would put the largest units first
    config.option.loadscopereorder = False
    return UnitBuildScheduling(config, log)


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    issues = read_known_issues()
    for item in items:
        # Expect listed failures strictly, so that a fixed case fails the run until it is delisted
        if item.nodeid in issues:
            reason, text = issues[item.nodeid]
            item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=True))
            if text:
                item.stash[FAILURE_TEXT] = text

    # Start the longest work units first, so that no long one is left for the end
    durations = read_durations()
    totals = {}
    for item in items:
        key = scope(item.nodeid)
        totals[key] = totals.get(key, 0.0) + durations.get(item.nodeid, UNKNOWN_SECONDS)
    order = {item.nodeid: index for index, item in enumerate(items)}
    items.sort(key=lambda item: (-totals[scope(item.nodeid)], scope(item.nodeid), order[item.nodeid]))


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    text = item.stash.get(FAILURE_TEXT, "")

    # Count a listed case as a known failure only when it fails the listed way
    if text and report.when == "call" and report.skipped and hasattr(report, "wasxfail"):
        if text not in str(report.longrepr):
            del report.wasxfail
            report.outcome = "failed"
            report.longrepr = f"known issue listed with the failure text '{text}', which this failure does not contain:\n{report.longrepr}"
