"""Recorded run times of the test items"""

import sys
from pathlib import Path
from xml.etree import ElementTree

HEADER = """\
# Run time in seconds of each item of make test, as recorded by make durations from the
# report of the last run. The test distribution starts the longest items first.
"""


def node_id(case):
    """pytest node id of a junit test case, for module-level test functions."""
    path = case.get("classname").replace(".", "/") + ".py"
    return f"{path}::{case.get('name')}"


def main(report, table):
    table = Path(table)

    # Keep the entries of items that the report does not hold
    durations = {}
    if table.is_file():
        for line in table.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                seconds, node = line.split(None, 1)
                durations[node.strip()] = float(seconds)
    before = len(durations)

    # Take every item's time from the report
    cases = list(ElementTree.parse(report).getroot().iter("testcase"))
    if not cases:
        raise SystemExit(f"durations: {report} holds no test case")
    for case in cases:
        durations[node_id(case)] = float(case.get("time") or 0)

    lines = [f"{seconds:8.1f} {node}" for node, seconds in sorted(durations.items(), key=lambda entry: (-entry[1], entry[0]))]
    table.write_text(HEADER + "\n".join(lines) + "\n")
    print(f"durations: {len(cases)} items from {report}, {len(durations) - before} new, {sum(durations.values()):.0f} s in all")


if __name__ == "__main__":
    main(*sys.argv[1:3])
