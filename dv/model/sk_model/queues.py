"""Descriptor rings, dispatch and expected records."""

from dataclasses import dataclass, field

from .engine import Engine
from .spec import ADDRESS_MASK, DESCRIPTOR_BYTES, RECORD_BYTES, RING_COUNT, Record, Status


def effective_size(size_log2):
    """Ring size field as the engine uses it: 0 acts as 1, above 16 as 16."""
    return min(max(size_log2, 1), 16)


@dataclass
class Ring:
    base: int = 0
    size_log2: int = 4
    head: int = 0
    tail: int = 0
    weight: int = 1
    paused: bool = False
    drain_tail: int | None = None

    @property
    def entries(self):
        return 1 << effective_size(self.size_log2)

    @property
    def pending(self):
        return (self.tail - self.head) % self.entries

    def address(self, index):
        return (self.base + DESCRIPTOR_BYTES * (index % self.entries)) & ADDRESS_MASK


@dataclass
class Expectation:
    """Expected outcome of one descriptor; alternatives are keyed by status."""

    queue: int
    ring_index: int
    tag: int
    results: dict = field(default_factory=dict)
    observed: Record | None = None

    @property
    def key(self):
        return (self.queue, self.ring_index, self.tag)

    @property
    def statuses(self):
        codes = set()
        for result in self.results.values():
            codes |= set(result.statuses)
        return codes

    def result_for(self, status):
        for result in self.results.values():
            if status in result.statuses:
                return result
        return None

    def check(self, record):
        """Problems of an observed record, empty when it matches."""
        result = self.result_for(record.status)
        if result is None:
            names = ", ".join(Status(code).name.lower() for code in sorted(self.statuses))
            return [f"status {record.status}, expected one of {names}"]
        return result.check_record(record)

    def widen(self, result):
        for status in result.statuses:
            self.results.setdefault(status, result)


class QueueModel:
    """The four descriptor rings in front of an engine model.

    Descriptors run in a serial dispatch order: ring order within a ring and
    weighted round-robin between rings. Records may arrive in any order, so
    expectations are matched by queue, ring index and tag.
    """

    def __init__(self, memory, state=None, engine=None):
        self.engine = engine if engine is not None else Engine(memory, state)
        self.memory = self.engine.memory
        self.rings = [Ring() for _ in range(RING_COUNT)]
        self.expectations = {}
        self.order = []
        self.drained = set()
        self.turn = 0
        self.credit = 0
        self.unmatched = []
        self.lost = set()

    # Host actions

    def setup_ring(self, queue, base, size_log2=4, weight=1):
        self.rings[queue] = Ring(base=base, size_log2=size_log2, weight=weight)

    def doorbell(self, queue, tail):
        # Use TAIL modulo the ring size, as ring indices wrap at 2^SIZE
        self.rings[queue].tail = tail % self.rings[queue].entries

    def place(self, queue, descriptor):
        """Write a descriptor at the tail and announce it; returns its ring index."""
        ring = self.rings[queue]
        if ring.pending == ring.entries - 1:
            raise ValueError(f"ring {queue} already holds {ring.pending} announced descriptors")
        raw = descriptor if isinstance(descriptor, (bytes, bytearray)) else descriptor.encode()
        index = ring.tail
        self.memory.write(ring.address(index), raw)
        ring.tail = (ring.tail + 1) % ring.entries
        return index

    def pause(self, queue, paused=True):
        self.rings[queue].paused = paused

    def commit(self, slot, config):
        return self.engine.commit(slot, config)

    def drain(self, queue):
        """Drain request: descriptors up to the current tail complete, then the ring pauses.

        The drain finishes in run(). A ring that is paused when the drain is
        requested dispatches nothing, so its drain waits until PAUSE is cleared.
        """
        ring = self.rings[queue]
        ring.drain_tail = ring.tail
        self._end_drain(queue)

    def draining(self, queue):
        return self.rings[queue].drain_tail is not None

    def _end_drain(self, queue):
        ring = self.rings[queue]
        if ring.drain_tail is not None and ring.head == ring.drain_tail:
            ring.drain_tail = None
            ring.paused = True
            self.drained.add(queue)

    def abort(self, queue):
        """Abort request: undispatched descriptors up to the tail complete aborted.

        Jobs already modelled whose records were not observed yet may have been
        running, so they may also complete aborted.
        """
        ring = self.rings[queue]
        for expectation in self.expectations.values():
            if expectation.queue == queue and expectation.observed is None:
                expectation.widen(self.engine.aborted(self._raw(ring, expectation.ring_index), queue, expectation.ring_index))
        while ring.head != ring.tail:
            index = ring.head
            raw = self.memory.read(ring.address(index), DESCRIPTOR_BYTES)
            self._expect(queue, index, self.engine.aborted(raw, queue, index))
            ring.head = (index + 1) % ring.entries

    def _raw(self, ring, index):
        return self.memory.read(ring.address(index), DESCRIPTOR_BYTES)

    # Dispatch

    def eligible(self, queue):
        ring = self.rings[queue]
        stop = ring.tail if ring.drain_tail is None else ring.drain_tail
        return ring.head != stop and not ring.paused

    def run(self, limit=None):
        """Dispatch every eligible descriptor; returns the results in dispatch order."""
        results = []
        while limit is None or len(results) < limit:
            queue = self._next_queue()
            if queue is None:
                break
            results.append(self._dispatch(queue))
        return results

    def _next_queue(self):
        if not any(self.eligible(queue) for queue in range(RING_COUNT)):
            return None
        weight = max(self.rings[self.turn].weight, 1)
        if self.eligible(self.turn) and self.credit < weight:
            self.credit += 1
            return self.turn
        for step in range(1, RING_COUNT + 1):
            queue = (self.turn + step) % RING_COUNT
            if self.eligible(queue):
                self.turn = queue
                self.credit = 1
                return queue
        return None

    def _dispatch(self, queue):
        ring = self.rings[queue]
        index = ring.head
        result = self.engine.run(self._raw(ring, index), queue=queue, ring_index=index)
        ring.head = (index + 1) % ring.entries
        self.order.append(result.key)
        self._expect(queue, index, result)
        self._end_drain(queue)
        return result

    def _expect(self, queue, index, result):
        key = (queue, index, result.record.tag)
        expectation = self.expectations.get(key)
        if expectation is not None and expectation.observed is None:
            raise ValueError(f"ring {queue} index {index} tag {result.record.tag} expected twice")
        expectation = Expectation(queue, index, result.record.tag)
        expectation.widen(result)
        self.expectations[key] = expectation

    def unreadable(self, queue, index):
        """A descriptor read that returns an error completes with bus error and tag 0."""
        result = self.engine.unreadable(queue, index)
        self._expect(queue, index, result)
        ring = self.rings[queue]
        ring.head = (index + 1) % ring.entries
        return result

    # Records

    def observe(self, record, lost=False):
        """Match one observed record, taken from the W beat when lost; returns a list of problems, empty when it matches."""
        expectation = self.expectations.get(record.key)
        if expectation is None:
            self.unmatched.append(record)
            return [f"unexpected {record}"]
        if expectation.observed is not None:
            return [f"{record} completed twice"]
        expectation.observed = record
        if lost:
            self.lost.add(record.key)
        return [f"{record}: {problem}" for problem in expectation.check(record)]

    def missing(self):
        return [expectation for expectation in self.expectations.values() if expectation.observed is None]

    def failing(self, expectation):
        """True when the record raises ERROR: a status other than success, or a lost record write."""
        return expectation.key in self.lost or Status.SUCCESS not in expectation.statuses

    def totals(self):
        """Records and failed records the counters must show once every record is written."""
        done = len(self.expectations)
        failed = sum(1 for expectation in self.expectations.values() if self.failing(expectation))
        return done, failed

    def error_candidates(self):
        """(status, queue, tag) of every record that may be the last failing one, for ERR_INFO and ERR_TAG.

        A lost record gives status 8 (record lost); its own status goes in ERR_INFO [23:16].
        """
        candidates = set()
        for expectation in self.expectations.values():
            if expectation.key in self.lost:
                candidates.add((int(Status.RECORD_LOST), expectation.queue, expectation.tag))
                continue
            for status in expectation.statuses - {Status.SUCCESS}:
                candidates.add((int(status), expectation.queue, expectation.tag))
        return candidates

    def irq_status(self):
        """IRQ_STATUS bits that must be set once every record is written."""
        bits = 0
        if self.expectations:
            bits |= 1
        if any(self.failing(expectation) for expectation in self.expectations.values()):
            bits |= 2
        for queue in self.drained:
            bits |= 1 << (4 + queue)
        return bits


def read_records(memory, base, size_log2, first, count):
    """Records from completion ring index first onwards."""
    entries = 1 << effective_size(size_log2)
    records = []
    for step in range(count):
        address = (base + RECORD_BYTES * ((first + step) % entries)) & ADDRESS_MASK
        records.append(Record.decode(memory.read(address, RECORD_BYTES)))
    return records


def completion_ring_full(tail, head, size_log2):
    entries = 1 << effective_size(size_log2)
    return (tail + 1) % entries == head % entries

