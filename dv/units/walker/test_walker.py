# Block-table walker unit tests

import os
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
REPOSITORY = HERE.parents[2]
CYCLE_LIMIT = 200000
ENTRIES_PER_LINE = 8
LINE_BYTES = 64
FORMAT_BF16 = 0

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    return Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim")).resolve()


# Block-table entries


def encode_entry(valid, page, fmt=FORMAT_BF16, k_lines=0, v_lines=0):
    return (
        (int(valid) & 1)
        | (fmt & 3) << 1
        | (page & 0xFFFFFFFF) << 8
        | (k_lines & 0xFFF) << 40
        | (v_lines & 0xFFF) << 52
    )


def entry_valid(word):
    return word & 1


def entry_page(word):
    return (word >> 8) & 0xFFFFFFFF


@dataclass(frozen=True)
class Key:
    seq: int
    layer: int
    head: int
    block: int
    bt_addr: int

    @property
    def line_addr(self):
        return self.bt_addr + LINE_BYTES * (self.block // ENTRIES_PER_LINE)

    @property
    def index(self):
        return self.block % ENTRIES_PER_LINE


@dataclass
class Lookup:
    client: str
    key: Key
    accepted: int
    answered: int = -1
    valid: bool = False
    invalid: bool = False
    bus_error: bool = False
    entry: int = 0
    epoch: int = 0
    ordinal: int = 0
    released: int = -1


@dataclass
class LineRead:
    addr: int
    accepted: int
    words: list
    error: bool
    returned: int = -1


@dataclass
class Invalidation:
    all: bool
    seq: int
    job: int
    offered: int
    taken: int = -1
    done: int = -1


# Independent protocol model


class ProtocolModel:
    """Block tables with their history, and the fence rules every answer must meet."""

    def __init__(self, log):
        self.log = log
        self.history = {}
        self.reads = []
        self.invalidations = []
        self.flips = []
        self.answers = []
        self.errors = set()

    # Host side

    def write(self, cycle, bt_addr, block, word):
        address = bt_addr + 8 * block
        self.history.setdefault(address, [(0, 0)]).append((cycle, word))

    def word_at(self, address):
        return self.history.get(address, [(0, 0)])[-1][1]

    def read_line(self, line_addr):
        return [self.word_at(line_addr + 8 * index) for index in range(ENTRIES_PER_LINE)]

    def held_between(self, address, word, first, last):
        """True when the entry held word at some cycle in [first, last]."""
        versions = self.history.get(address, [(0, 0)])
        for number, (start, value) in enumerate(versions):
            end = versions[number + 1][0] - 1 if number + 1 < len(versions) else last
            if value == word and start <= last and end >= first:
                return True
        return False

    # Epoch ordinals

    def ordinal_now(self):
        return len(self.flips)

    def ordinal_of(self, epoch_bit):
        """An answer decided before the latest flip can only be one epoch old."""
        now = self.ordinal_now()
        return now if now % 2 == epoch_bit else now - 1

    def taken_before(self, ordinal):
        """Request cycle of the invalidation that opened this epoch ordinal."""
        if ordinal == 0:
            return 0
        return self.invalidations[ordinal - 1].taken

    # Checks

    def check_answer(self, lookup):
        key = lookup.key
        address = key.bt_addr + 8 * key.block
        assert sum([lookup.valid, lookup.invalid, lookup.bus_error]) == 1, "answer kind ambiguous"
        if lookup.bus_error:
            erred = [
                read
                for read in self.reads
                if read.addr == key.line_addr and read.error and lookup.accepted <= read.returned <= lookup.answered
            ]
            assert erred, f"bus error for {key} without a failed line read"
            return
        if lookup.invalid:
            later = [
                read
                for read in self.reads
                if read.addr == key.line_addr
                and not read.error
                and read.accepted > lookup.accepted
                and 0 <= read.returned <= lookup.answered
                and not entry_valid(read.words[key.index])
            ]
            assert later, f"invalid answer for {key} without a walk issued after the lookup"
            return
        assert entry_valid(lookup.entry), f"valid answer carries an invalid entry for {key}"
        lookup.ordinal = self.ordinal_of(lookup.epoch)
        newest = self.invalidations[lookup.ordinal].done if lookup.ordinal < len(self.invalidations) else -1
        assert newest < 0, (
            f"answer for {key} of epoch {lookup.ordinal} delivered after invalidation "
            f"{lookup.ordinal + 1} completed"
        )
        first = self.taken_before(lookup.ordinal)
        assert self.held_between(address, lookup.entry, first, lookup.answered), (
            f"answer for {key} at cycle {lookup.answered} (epoch {lookup.ordinal}) is "
            f"page {entry_page(lookup.entry)}, which the table did not hold after cycle {first}"
        )

    def check_done(self, cycle, job):
        pending = [inv for inv in self.invalidations if inv.taken >= 0 and inv.done < 0]
        assert pending, f"invalidation done at cycle {cycle} without a request"
        current = pending[0]
        number = self.invalidations.index(current) + 1
        assert job == current.job, f"done job {job}, expected {current.job}"
        assert len(self.flips) >= number, "invalidation completed before its epoch flipped"
        older = [a for a in self.answers if a.valid and a.ordinal < number]
        for answer in older:
            assert 0 <= answer.released < cycle - 1, (
                f"invalidation {number} done at cycle {cycle} while the translation of "
                f"{answer.key} (epoch {answer.ordinal}) is still held"
            )
        current.done = cycle

    def check_flip(self, cycle):
        self.flips.append(cycle)
        number = len(self.flips)
        assert number <= len(self.invalidations), f"epoch flipped at cycle {cycle} without an invalidation"
        taken = self.invalidations[number - 1].taken
        assert 0 <= taken < cycle <= taken + 3, f"epoch flip at cycle {cycle} not tied to the request at {taken}"

    def fence_deadline(self, invalidation, outstanding):
        """Latest cycle the fence may complete: shortly after the last release it waits for."""
        number = self.invalidations.index(invalidation) + 1
        if len(self.flips) < number:
            return None
        if any(lookup.accepted <= self.flips[number - 1] for lookup in outstanding):
            return None
        older = [a for a in self.answers if a.valid and a.ordinal < number]
        releases = [a.released for a in older if a.released >= 0]
        if any(a.released < 0 for a in older):
            return None
        return max(releases + [invalidation.taken + 2]) + 4


# Agents


class Client:
    """Drives one translation client, collects answers in order and releases them."""

    def __init__(self, bench, prefix):
        self.bench = bench
        self.dut = bench.dut
        self.prefix = prefix
        self.queue = []
        self.outstanding = []
        self.hold = 0
        self.releases = []

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def lookup(self, key, at=0):
        self.queue.append((key, at))

    def idle(self):
        return not self.queue and not self.outstanding and not self.releases

    def tick(self, cycle):
        model = self.bench.model

        # Collect the answer of the oldest lookup
        if int(self.signal("rsp_valid").value):
            assert self.outstanding, f"{self.prefix}: answer without a lookup"
            lookup = self.outstanding.pop(0)
            lookup.answered = cycle
            lookup.invalid = bool(int(self.signal("rsp_invalid").value))
            lookup.bus_error = bool(int(self.signal("rsp_bus_error").value))
            lookup.valid = not (lookup.invalid or lookup.bus_error)
            lookup.entry = int(self.signal("rsp_entry").value)
            lookup.epoch = int(self.signal("rsp_epoch").value)
            model.check_answer(lookup)
            model.answers.append(lookup)
            if lookup.valid:
                hold = self.hold() if callable(self.hold) else self.hold
                if hold is not None:
                    self.releases.append((cycle + hold, lookup))

        # Release one held translation per cycle
        self.signal("release_valid").value = 0
        due = [item for item in self.releases if item[0] <= cycle]
        if due:
            item = min(due, key=lambda pair: pair[0])
            self.releases.remove(item)
            self.release_now(item[1], cycle)

        # Offer the next lookup, held until taken
        if self.queue and self.queue[0][1] <= cycle:
            key = self.queue[0][0]
            self.signal("req_valid").value = 1
            self.signal("req_seq").value = key.seq
            self.signal("req_layer").value = key.layer
            self.signal("req_kv_head").value = key.head
            self.signal("req_block").value = key.block
            self.signal("req_bt_addr").value = key.bt_addr
            if int(self.signal("req_ready").value):
                self.queue.pop(0)
                self.outstanding.append(Lookup(self.prefix, key, cycle))
                self.bench.accepted[(self.prefix, key)] = cycle
        else:
            self.signal("req_valid").value = 0

    def release_now(self, lookup, cycle):
        self.signal("release_valid").value = 1
        self.signal("release_epoch").value = lookup.epoch
        lookup.released = cycle

    def release_all(self, cycle):
        for item in list(self.releases):
            self.releases.remove(item)
            self.releases.append((cycle, item[1]))


class LineMemory:
    """Serves block-table line reads in order, sampling the table when a read is accepted."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.latency = lambda: 8
        self.ready = lambda: True
        self.pending = []

    def outstanding(self):
        return len(self.pending)

    def tick(self, cycle):
        dut = self.dut
        model = self.bench.model

        # Return the oldest line when it is due
        dut.line_rsp_valid.value = 0
        if self.pending and self.pending[0].due <= cycle:
            read = self.pending[0]
            data = 0
            for index, word in enumerate(read.words):
                data |= word << (64 * index)
            dut.line_rsp_valid.value = 1
            dut.line_rsp_data.value = data
            dut.line_rsp_last.value = 1
            dut.line_rsp_error.value = int(read.error)
            if int(dut.line_rsp_ready.value):
                read.returned = cycle
                self.pending.pop(0)

        # Accept a read request
        ready = self.ready()
        dut.line_req_ready.value = int(ready)
        if ready and int(dut.line_req_valid.value):
            addr = int(dut.line_req_addr.value)
            assert addr % LINE_BYTES == 0, "line read not aligned"
            assert int(dut.line_req_beats.value) == 1, "line read longer than one beat"
            read = LineRead(addr, cycle, model.read_line(addr), addr in model.errors)
            read.due = cycle + self.latency()
            model.reads.append(read)
            self.pending.append(read)


class Fence:
    """Offers invalidations and watches the epoch and completions."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.queue = []
        self.epoch = 0

    def invalidate(self, seq=0, all_entries=False, job=0, at=0):
        invalidation = Invalidation(all_entries, seq, job, at)
        self.queue.append(invalidation)
        return invalidation

    def tick(self, cycle):
        dut = self.dut
        model = self.bench.model

        epoch = int(dut.fetch_epoch.value)
        assert epoch == int(dut.append_epoch.value), "clients see different epochs"
        if epoch != self.epoch:
            self.epoch = epoch
            model.check_flip(cycle)
        if int(dut.inval_done_valid.value):
            model.check_done(cycle, int(dut.inval_done_job.value))
            self.bench.fence_cycles.append(int(dut.stat_fence_cycles.value))
            assert int(dut.stat_fence_done.value), "fence_done missing with done_valid"
        else:
            assert not int(dut.stat_fence_done.value), "fence_done without done_valid"
        for invalidation in model.invalidations:
            if invalidation.taken >= 0 and invalidation.done < 0:
                outstanding = self.bench.fetch.outstanding + self.bench.append.outstanding
                deadline = model.fence_deadline(invalidation, outstanding)
                assert deadline is None or cycle <= deadline, (
                    f"invalidation requested at cycle {invalidation.taken} did not complete by {deadline}"
                )

        dut.inval_req_valid.value = 0
        if self.queue and self.queue[0].offered <= cycle:
            invalidation = self.queue[0]
            dut.inval_req_valid.value = 1
            dut.inval_req_all.value = int(invalidation.all)
            dut.inval_req_seq.value = invalidation.seq
            dut.inval_req_job.value = invalidation.job
            if int(dut.inval_req_ready.value):
                invalidation.taken = cycle
                model.invalidations.append(invalidation)
                self.queue.pop(0)

    def idle(self):
        return not self.queue and all(inv.done >= 0 for inv in self.bench.model.invalidations)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.model = ProtocolModel(dut._log)
        self.fetch = Client(self, "fetch")
        self.append = Client(self, "append")
        self.memory = LineMemory(self)
        self.fence = Fence(self)
        self.hits = 0
        self.misses = 0
        self.accepted = {}
        self.fence_cycles = []

    async def start(self):
        dut = self.dut
        for name in [
            "fetch_req_valid",
            "fetch_release_valid",
            "append_req_valid",
            "append_release_valid",
            "inval_req_valid",
            "line_req_ready",
            "line_rsp_valid",
            "line_rsp_last",
            "line_rsp_error",
        ]:
            getattr(dut, name).value = 0
        for name in ["fetch", "append"]:
            for field_name in ["req_seq", "req_layer", "req_kv_head", "req_block", "req_bt_addr", "release_epoch"]:
                getattr(dut, f"{name}_{field_name}").value = 0
        dut.inval_req_all.value = 0
        dut.inval_req_seq.value = 0
        dut.inval_req_job.value = 0
        dut.line_rsp_data.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        assert int(dut.fetch_rsp_valid.value) == 0 and int(dut.line_req_valid.value) == 0
        dut.rst_n.value = 1

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"
        self.hits += int(self.dut.stat_btc_hit.value)
        self.misses += int(self.dut.stat_btc_miss.value)
        self.memory.tick(self.cycle)
        self.fence.tick(self.cycle)
        self.fetch.tick(self.cycle)
        self.append.tick(self.cycle)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, limit=5000):
        """Run until every lookup is answered, every release sent and every fence done."""
        for _ in range(limit):
            if self.fetch.idle() and self.append.idle() and self.fence.idle() and not self.memory.pending:
                await self.run(4)
                return
            await self.step()
        raise AssertionError(f"walker did not settle within {limit} cycles")

    def write_line(self, seq_table, line, words):
        for index, word in enumerate(words):
            self.model.write(self.cycle, seq_table, line * ENTRIES_PER_LINE + index, word)

    def answers_for(self, key):
        return [a for a in self.model.answers if a.key == key]


def table_key(block, seq=5, layer=1, head=2, bt_addr=0x40000):
    return Key(seq, layer, head, block, bt_addr)


def line_words(line, valid_mask=0xFF, version=0):
    return [
        encode_entry((valid_mask >> index) & 1, 1000 * line + 100 * version + index, FORMAT_BF16)
        for index in range(ENTRIES_PER_LINE)
    ]


async def lookup_and_wait(bench, client, key, limit=2000):
    before = len(bench.answers_for(key))
    client.lookup(key, bench.cycle)
    for _ in range(limit):
        await bench.step()
        if len(bench.answers_for(key)) > before:
            return bench.answers_for(key)[-1]
    raise AssertionError(f"no answer for {key}")


# Directed tests


@cocotb.test()
async def merge_on_line(dut):
    """Eight lookups of one line while its walk is in flight make one read."""
    bench = Bench(dut)
    await bench.start()
    bench.memory.latency = lambda: 30
    bench.write_line(0x40000, 2, line_words(2))
    for index in range(4):
        bench.fetch.lookup(table_key(16 + index), bench.cycle + index)
        bench.append.lookup(table_key(20 + index), bench.cycle + index)
    await bench.settle()
    dut._log.info("merge: %d reads, %d misses", len(bench.model.reads), bench.misses)
    assert len(bench.model.reads) == 1, f"{len(bench.model.reads)} line reads for one line"
    assert bench.misses == 8 and bench.hits == 0
    for block in range(16, 24):
        answer = bench.answers_for(table_key(block))[0]
        assert answer.valid and entry_page(answer.entry) == 2000 + block - 16

    # Every entry is cached now
    for block in range(16, 24):
        bench.fetch.lookup(table_key(block))
    await bench.settle()
    assert len(bench.model.reads) == 1 and bench.hits == 8, "cached line read again"


@cocotb.test()
async def fill_valid_only(dut):
    """A walk installs only the valid entries of its line."""
    bench = Bench(dut)
    await bench.start()
    bench.write_line(0x40000, 0, line_words(0, valid_mask=0b00101111))
    answer = await lookup_and_wait(bench, bench.fetch, table_key(0))
    assert answer.valid and len(bench.model.reads) == 1
    for block in [1, 2, 3, 5]:
        bench.fetch.lookup(table_key(block))
    await bench.settle()
    assert len(bench.model.reads) == 1 and bench.hits == 4, "valid entries of the walked line not cached"
    for block in [4, 6]:
        answer = await lookup_and_wait(bench, bench.fetch, table_key(block))
        assert answer.invalid, f"block {block} should be answered invalid"
    await bench.settle()
    dut._log.info("fill: %d reads, %d hits, %d misses", len(bench.model.reads), bench.hits, bench.misses)
    assert len(bench.model.reads) == 3, "an invalid entry was cached or walked twice from its own walk"


@cocotb.test()
async def rewalk_on_invalid(dut):
    """A lookup merged into an earlier walk walks once more before it is answered invalid."""
    bench = Bench(dut)
    await bench.start()
    bench.memory.latency = lambda: 20
    bench.write_line(0x40000, 0, line_words(0, valid_mask=0b00111111))
    bench.fetch.lookup(table_key(0))
    while not bench.model.reads:
        await bench.step()
    await bench.run(2)
    bench.fetch.lookup(table_key(6), bench.cycle)
    bench.fetch.lookup(table_key(7), bench.cycle)
    await bench.run(3)

    # The host allocates block 6 after the first read sampled the line
    bench.model.write(bench.cycle, 0x40000, 6, encode_entry(1, 4242))
    await bench.settle()
    grown = bench.answers_for(table_key(6))[0]
    missing = bench.answers_for(table_key(7))[0]
    dut._log.info("rewalk: %d reads, block 6 page %d, block 7 invalid %d", len(bench.model.reads),
                  entry_page(grown.entry), missing.invalid)
    assert grown.valid and entry_page(grown.entry) == 4242, "grown entry not seen by the second walk"
    assert missing.invalid, "unallocated entry not answered invalid"
    assert len(bench.model.reads) == 2, "expected exactly one more walk"


@cocotb.test()
async def four_walks(dut):
    """Four walks run at once and a fifth line waits for a free walk."""
    bench = Bench(dut)
    await bench.start()
    bench.memory.latency = lambda: 60
    for line in range(5):
        bench.write_line(0x40000, line, line_words(line))
        bench.fetch.lookup(table_key(8 * line + 1), bench.cycle + line)
    most = 0
    first_return = None
    for _ in range(400):
        await bench.step()
        most = max(most, bench.memory.outstanding())
        if first_return is None and any(read.returned >= 0 for read in bench.model.reads):
            first_return = min(read.returned for read in bench.model.reads if read.returned >= 0)
    await bench.settle()
    fifth = bench.model.reads[4]
    dut._log.info("walks: at most %d in flight, fifth read at %d, first return at %d", most, fifth.accepted,
                  first_return)
    assert most == 4, f"{most} walks in flight, expected 4"
    assert fifth.accepted > first_return, "fifth walk started before a walk finished"
    assert all(bench.model.reads[i].accepted < first_return for i in range(4)), "first four walks not overlapped"
    for line in range(5):
        answer = bench.answers_for(table_key(8 * line + 1))[0]
        assert answer.valid and entry_page(answer.entry) == 1000 * line + 1


@cocotb.test()
async def release_counting(dut):
    """The fence waits for every translation handed out before it, and only for those."""
    bench = Bench(dut)
    await bench.start()
    bench.fetch.hold = None
    bench.append.hold = None
    bench.write_line(0x40000, 0, line_words(0))
    held = []
    for block in range(3):
        held.append(await lookup_and_wait(bench, bench.fetch if block < 2 else bench.append, table_key(block)))
    invalidation = bench.fence.invalidate(all_entries=True, job=3, at=bench.cycle)
    await bench.run(5)

    # A translation handed out after the flip does not hold the fence
    later = await lookup_and_wait(bench, bench.fetch, table_key(4))
    await bench.run(40)
    assert invalidation.done < 0, "fence completed with translations held"
    bench.fetch.release_now(held[0], bench.cycle)
    await bench.step()
    bench.fetch.release_now(held[1], bench.cycle)
    await bench.step()
    dut.fetch_release_valid.value = 0
    await bench.run(20)
    assert invalidation.done < 0, "fence completed with one translation held"
    bench.append.release_now(held[2], bench.cycle)
    released = bench.cycle
    await bench.step()
    dut.append_release_valid.value = 0
    await bench.run(10)
    dut._log.info("fence: released at %d, done at %d, fence_cycles %s", released, invalidation.done,
                  bench.fence_cycles)
    assert released < invalidation.done <= released + 4, "fence did not complete after the last release"
    assert bench.fence_cycles == [invalidation.done - invalidation.taken], "fence_cycles wrong"

    # The second fence waits for the translation of the first epoch after it
    second = bench.fence.invalidate(seq=5, job=4, at=bench.cycle)
    await bench.run(30)
    assert second.done < 0, "second fence ignored a held translation"
    bench.fetch.release_now(later, bench.cycle)
    await bench.step()
    dut.fetch_release_valid.value = 0
    await bench.run(10)
    assert second.done > 0, "second fence did not complete"


@cocotb.test()
async def line_bus_error(dut):
    """A failed line read answers bus error and leaves nothing counted."""
    bench = Bench(dut)
    await bench.start()
    bench.model.errors.add(0x40000 + 3 * LINE_BYTES)
    bench.write_line(0x40000, 3, line_words(3))
    bench.fetch.lookup(table_key(24))
    bench.append.lookup(table_key(25))
    await bench.settle()
    answers = [bench.answers_for(table_key(24))[0], bench.answers_for(table_key(25))[0]]
    assert all(answer.bus_error for answer in answers), "bus error not reported"
    invalidation = bench.fence.invalidate(all_entries=True, at=bench.cycle)
    await bench.settle()
    assert invalidation.done - invalidation.taken <= 6, "fence waited for an error answer"


# Invalidation at every cycle offset


@cocotb.test()
async def inval_against_hit(dut):
    """An invalidation at each offset around a hit never lets a newer epoch see the old entry."""
    bench = Bench(dut)
    await bench.start()
    bench.fetch.hold = 12
    outcomes = {}
    for number, offset in enumerate(range(-4, 10)):
        line = number
        key = table_key(8 * line + 3)
        bench.write_line(0x40000, line, line_words(line))
        first = await lookup_and_wait(bench, bench.fetch, key)
        hits = bench.hits
        cached = await lookup_and_wait(bench, bench.fetch, key)
        assert bench.hits == hits + 1 and cached.entry == first.entry, "entry not cached"
        await bench.settle()

        # The host rewrites the entry, then the lookup and the invalidation meet
        changed = encode_entry(1, 50000 + number)
        bench.model.write(bench.cycle, 0x40000, key.block, changed)
        await bench.run(5)
        start = bench.cycle + 6
        bench.fetch.lookup(key, start)
        invalidation = bench.fence.invalidate(seq=5, job=number % 8, at=start + offset)
        await bench.settle()
        assert bench.accepted[("fetch", key)] == start, "lookup not taken in its cycle"
        assert invalidation.taken == start + offset, "invalidation not taken in its cycle"
        answer = bench.answers_for(key)[-1]
        outcomes[offset] = "old" if answer.entry == first.entry else "new"

        # After the fence the old entry is gone
        after = await lookup_and_wait(bench, bench.fetch, key)
        assert after.entry == changed, f"offset {offset}: stale entry after the fence"
        await bench.settle()
    dut._log.info("hit offsets: %s", outcomes)
    assert "old" in outcomes.values() and "new" in outcomes.values(), "sweep did not straddle the hit decision"


@cocotb.test()
async def inval_against_fill(dut):
    """An invalidation at each offset around a line return and its fill never installs old entries."""
    bench = Bench(dut)
    await bench.start()
    bench.fetch.hold = 12
    bench.memory.latency = lambda: 12
    outcomes = {}
    for number, offset in enumerate(range(-8, 16)):
        line = number
        key = table_key(8 * line + 3)
        bench.write_line(0x40000, line, line_words(line))
        reads = len(bench.model.reads)
        bench.fetch.lookup(key, bench.cycle + 1)
        while len(bench.model.reads) == reads:
            await bench.step()
        walk = bench.model.reads[-1]

        # The whole line changes after the walk sampled it
        await bench.step()
        bench.write_line(0x40000, line, line_words(line, version=5))
        invalidation = bench.fence.invalidate(seq=5, job=number % 8, at=walk.due + offset)
        await bench.settle()
        assert invalidation.taken == walk.due + offset, "invalidation not taken in its cycle"
        answer = bench.answers_for(key)[0]
        outcomes[offset] = "old" if entry_page(answer.entry) == 1000 * line + 3 else "new"

        # Every entry of the line must come back new
        for index in range(ENTRIES_PER_LINE):
            after = await lookup_and_wait(bench, bench.fetch, table_key(8 * line + index))
            assert entry_page(after.entry) == 1000 * line + 500 + index, (
                f"offset {offset}: entry {index} stale after the fence"
            )
        await bench.settle()
    dut._log.info("fill offsets: %s", outcomes)
    assert "old" in outcomes.values() and "new" in outcomes.values(), "sweep did not straddle the fill"


# Random traffic


@cocotb.test()
async def random_traffic(dut):
    """Random lookups, table changes, invalidations, releases and line errors against the model."""
    seed = int(os.environ.get("SK_SEED", "11"))
    rng = random.Random(seed)
    bench = Bench(dut)
    await bench.start()
    bench.memory.latency = lambda: rng.randint(2, 40)
    bench.memory.ready = lambda: rng.random() < 0.8
    bench.fetch.hold = lambda: rng.choice([0, 1, 5, 20, 60])
    bench.append.hold = lambda: rng.choice([0, 3, 30])
    tables = {}
    for seq in range(3):
        for head in range(2):
            bt_addr = 0x100000 + 0x1000 * (2 * seq + head)
            tables[(seq, head)] = bt_addr
            for line in range(4):
                mask = rng.randrange(256) | 1
                words = [
                    encode_entry((mask >> i) & 1, 10000 * seq + 1000 * head + 10 * line + i)
                    for i in range(ENTRIES_PER_LINE)
                ]
                for index, word in enumerate(words):
                    bench.model.write(0, bt_addr, 8 * line + index, word)
    bench.model.errors.add(tables[(2, 1)] + 3 * LINE_BYTES)
    version = 1
    for round_number in range(60):
        for _ in range(rng.randint(1, 6)):
            seq, head = rng.randrange(3), rng.randrange(2)
            key = Key(seq, 0, head, rng.randrange(32), tables[(seq, head)])
            client = bench.fetch if rng.random() < 0.6 else bench.append
            client.lookup(key, bench.cycle + rng.randint(0, 10))
        if rng.random() < 0.3:
            # Grow: allocate an invalid entry without invalidating
            seq, head = rng.randrange(3), rng.randrange(2)
            block = rng.randrange(32)
            address = tables[(seq, head)] + 8 * block
            if not entry_valid(bench.model.word_at(address)):
                bench.model.write(bench.cycle, tables[(seq, head)], block, encode_entry(1, 90000 + version))
                version += 1
        if rng.random() < 0.25 and not bench.fence.queue:
            # Change a valid entry, then fence it
            seq, head = rng.randrange(3), rng.randrange(2)
            block = rng.randrange(32)
            bench.model.write(bench.cycle, tables[(seq, head)], block, encode_entry(1, 70000 + version))
            version += 1
            bench.fence.invalidate(seq=seq, all_entries=rng.random() < 0.2, job=round_number % 8,
                                   at=bench.cycle + rng.randint(0, 30))
        await bench.run(rng.randint(0, 40))
        if round_number % 10 == 9:
            dut._log.info("random round %d: %d answers, %d reads, %d fences", round_number + 1,
                          len(bench.model.answers), len(bench.model.reads), len(bench.model.invalidations))
    await bench.settle(20000)
    kinds = {
        "valid": sum(a.valid for a in bench.model.answers),
        "invalid": sum(a.invalid for a in bench.model.answers),
        "bus_error": sum(a.bus_error for a in bench.model.answers),
    }
    dut._log.info("random: %s, hits %d, misses %d, fences %d", kinds, bench.hits, bench.misses,
                  len(bench.model.invalidations))
    assert bench.hits + bench.misses == len(bench.model.answers), "hit and miss pulses lost"
    assert all(kinds.values()), "random traffic missed an answer kind"

    # A final fence with nothing held completes at once
    final = bench.fence.invalidate(all_entries=True, job=7, at=bench.cycle)
    await bench.settle()
    assert final.done - final.taken <= 6, "counts left over after every release"


# Pytest entry


def walker_sources(rtl):
    shared = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    lists = []
    for name in ["common/common.f", "ram/ram.f", "ram/sim/sim.f"]:
        folder = (rtl / name).parent
        lists += [folder / line.strip() for line in (rtl / name).read_text().split() if line.strip()]
    units = []
    for name in ["walker/walker.f", "fetch/fetch.f"]:
        units += [rtl / line.strip()[len("rtl/"):] for line in (rtl / name).read_text().split() if line.strip()]
    checkers = [rtl / "checkers" / "sk_bt_walker_chk.sv",
                rtl / "checkers" / "sk_kv_fetch_chk.sv", rtl / "checkers" / "sk_bind_mem.sv"]
    return [str(path) for path in shared + lists + units + checkers]


@pytest.mark.parametrize("entries", [256, 16])
def test_walker(entries):
    rtl = rtl_root()
    build_dir = build_root() / "walker" / f"e{entries}"
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=walker_sources(rtl) + [str(HERE / "sk_bt_walker_tb.sv")],
        hdl_toplevel="sk_bt_walker_tb",
        parameters={"BTC_ENTRIES": entries},
        build_dir=build_dir,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            # The record field named queue clashes only with a C++ word, Verilator renames it
            "-Wno-SYMRSVDWORD",
            str(REPOSITORY / "scripts" / "lint_waivers.vlt"),
        ],
    )
    runner.test(
        test_module="test_walker",
        hdl_toplevel="sk_bt_walker_tb",
        hdl_toplevel_lang="verilog",
        seed=7,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
