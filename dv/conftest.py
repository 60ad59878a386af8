"""Known issues and test distribution"""

from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")
TOP_TESTS = Path(__file__).with_name("tests")
UNIT_TESTS = Path(__file__).with_name("units")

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
    """Sort key: long cases first, then the other top-level cases, then unit and model tests."""
    name = item.nodeid.split("/")[-1]
    if name in LONG_CASES:
        return (0, LONG_CASES.index(name))
    if TOP_TESTS in Path(item.path).parents and item.get_closest_marker("sim"):
        return (1, 0)
    return (2, 0)


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(config, items):
    issues = read_known_issues()
    for item in items:
        # Keep each unit testbench file on one worker, because its build is not shared
        if UNIT_TESTS in Path(item.path).parents:
            item.add_marker(pytest.mark.xdist_group(str(Path(item.path).relative_to(UNIT_TESTS))))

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
