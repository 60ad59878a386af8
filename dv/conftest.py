"""Known issues: tests listed in dv/known_issues.txt are expected to fail."""

from pathlib import Path

import pytest

KNOWN_ISSUES = Path(__file__).with_name("known_issues.txt")


def _known_issues():
    issues = {}
    if not KNOWN_ISSUES.is_file():
        return issues
    for line in KNOWN_ISSUES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        node, _, reason = line.partition("|")
        issues[node.strip()] = reason.strip() or "listed as a known issue"
    return issues


def pytest_collection_modifyitems(config, items):
    issues = _known_issues()
    seen = set()
    for item in items:
        reason = issues.get(item.nodeid)
        if reason is None:
            continue
        seen.add(item.nodeid)
        # A known issue stays in the run and is reported, but does not fail the suite
        item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))
    for node in sorted(set(issues) - seen):
        print(f"known issues: {node} is listed but was not collected")
