"""Known issues and test distribution"""

from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")
TOP_TESTS = Path(__file__).with_name("tests")

# Cases that run longest go out to the workers first
LONG_CASES = (
    "test_targets.py::test_targets[default-accuracy_against_fp64]",
    "test_migration.py::test_migration[default-migration_target]",
    "test_targets.py::test_targets[default-utilization_target]",
    "test_migration.py::test_migration[small-migration_target]",
    "test_targets.py::test_targets[default-utilization_head_dim_64]",
    "test_decode.py::test_decode[default-decode_long_context]",
)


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


def rank(item):
    """Sort key: long cases first, then unit testbench files, which run whole on one worker, then the rest."""
    name = item.nodeid.split("/")[-1]
    if name in LONG_CASES:
        return (0, LONG_CASES.index(name))
    if item.nodeid.startswith("dv/units/"):
        return (1, 0)
    if TOP_TESTS in Path(item.path).parents and item.get_closest_marker("sim"):
        return (2, 0)
    return (3, 0)


def pytest_xdist_make_scheduler(config, log):
    """Send each unit testbench file to one worker, because its build is not shared, and every other item alone.

    pytest-xdist 3.8 cannot group by mark under pytest 9, which names items differently.
    """
    from xdist.scheduler import LoadScopeScheduling

    class UnitFileScheduling(LoadScopeScheduling):
        def _split_scope(self, nodeid):
            path = nodeid.split("::", 1)[0]
            return path if path.startswith("dv/units/") else nodeid

    return UnitFileScheduling(config, log)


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
    items.sort(key=rank)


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
