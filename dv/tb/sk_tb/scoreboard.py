"""Job scoreboard."""

import logging
from dataclasses import dataclass, field

import numpy as np


def compare_bits(name, got, expected, max_report=8):
    """Bit-exact comparison of two arrays of one dtype; return error lines."""
    got = np.asarray(got)
    expected = np.asarray(expected)
    if got.shape != expected.shape:
        return [f"{name}: shape {got.shape}, expected {expected.shape}"]
    unsigned = np.dtype(f"u{got.dtype.itemsize}")
    got_bits = got.view(unsigned)
    expected_bits = np.ascontiguousarray(expected).astype(expected.dtype).view(unsigned)
    differ = np.argwhere(got_bits != expected_bits)
    if differ.size == 0:
        return []
    width = 2 * got.dtype.itemsize
    lines = [f"{name}: {len(differ)} of {got.size} elements differ"]
    for index in differ[:max_report]:
        place = tuple(int(i) for i in index)
        lines.append(f"  {name}{list(place)}: 0x{int(got_bits[place]):0{width}x}, expected 0x{int(expected_bits[place]):0{width}x}")
    return lines


@dataclass
class Expectation:
    tag: int
    queue: int | None = None
    ring_index: int | None = None
    status: int | None = 0
    check: object = None
    info: dict = field(default_factory=dict)


class Scoreboard:
    """Every expected job completes exactly once, with the expected status and results."""

    def __init__(self, name="scoreboard"):
        self.name = name
        self.log = logging.getLogger(f"sk_tb.{name}")
        self.log.setLevel(logging.INFO)
        self.expected = {}
        self.completed = {}
        self.errors = []
        self.passed = 0

    @staticmethod
    def _key(queue, ring_index, tag):
        return (queue, ring_index, tag)

    def expect(self, tag, queue=None, ring_index=None, status=0, check=None, **info):
        """Register a job. check(record) returns error lines; status None accepts any status."""
        key = self._key(queue, ring_index, tag)
        if key in self.expected:
            raise ValueError(f"job {key} expected twice")
        self.expected[key] = Expectation(tag, queue, ring_index, status, check, info)
        return key

    def _match(self, record):
        candidates = (
            self._key(record.queue, record.ring_index, record.tag),
            self._key(record.queue, None, record.tag),
            self._key(None, None, record.tag),
        )
        for key in candidates:
            if key in self.expected:
                return key
        return None

    def observe(self, record):
        """Check one completion record against its expectation."""
        key = self._match(record)
        if key is None:
            self.error(f"unexpected {record}")
            return
        if key in self.completed:
            self.error(f"completed twice: {record} after {self.completed[key]}")
            return
        self.completed[key] = record
        expectation = self.expected[key]
        problems = []
        if expectation.status is not None and record.status != expectation.status:
            problems.append(f"status {record.status_name}, expected {int(expectation.status)}")
        if expectation.check is not None:
            problems.extend(expectation.check(record) or [])
        if problems:
            self.error(f"{record}: " + "; ".join(problems[:1]), problems[1:])
        else:
            self.passed += 1

    def observe_all(self, records):
        for record in records:
            self.observe(record)

    def error(self, message, details=()):
        self.log.error("%s", message)
        for line in details:
            self.log.error("%s", line)
        self.errors.append(message)

    def missing(self):
        return [key for key in self.expected if key not in self.completed]

    def report(self):
        lines = [f"{self.name}: {self.passed} jobs matched, {len(self.errors)} errors, {len(self.missing())} missing"]
        lines.extend(f"  missing tag {key[2]} (queue {key[0]}, index {key[1]})" for key in self.missing()[:8])
        return lines

    def check(self, allow_missing=False):
        """Raise if any error was seen or, unless allowed, any expected job did not complete."""
        for line in self.report():
            self.log.info("%s", line)
        if self.errors or (self.missing() and not allow_missing):
            raise AssertionError("\n".join(self.report() + self.errors[:8]))
