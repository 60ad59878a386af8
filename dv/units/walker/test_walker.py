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
        self.miss_cycles = []
        self.hooks = []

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
        # The counter pulses are registered, so they tell the L1 decision of the cycle before
        if int(self.dut.stat_btc_miss.value):
            self.miss_cycles.append(self.cycle - 1)
        for hook in self.hooks:
            hook(self.cycle)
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


@cocotb.test()
async def stale_line_bus_error(dut):
    """A line read that fails while an invalidation makes its walk stale still answers bus error."""
    bench = Bench(dut)
    await bench.start()
    bench.memory.latency = lambda: 24
    outcomes = {}
    cases = [(False, 5), (False, 9), (True, 0)]
    for number, (all_entries, seq) in enumerate(cases):
        line = 20 + number
        bench.write_line(0x40000, line, line_words(line))
        fetch_key = table_key(8 * line + 1)
        append_key = table_key(8 * line + 6)
        line_addr = fetch_key.line_addr

        # Fail only the first read of the line
        bench.model.errors.add(line_addr)
        walk = await walk_started(bench, bench.fetch, fetch_key)
        bench.model.errors.discard(line_addr)
        bench.append.lookup(append_key, bench.cycle)

        # Apply the invalidation while the failing read is in flight
        invalidation = bench.fence.invalidate(seq=seq, all_entries=all_entries, job=number, at=walk.accepted + 6)
        await bench.settle()
        assert 0 <= invalidation.taken < walk.returned, f"case {number}: invalidation not taken while the read was in flight"
        answers = [bench.answers_for(fetch_key)[0], bench.answers_for(append_key)[0]]
        line_reads = [read for read in bench.model.reads if read.addr == line_addr]
        outcomes[number] = (len(line_reads), [answer.bus_error for answer in answers])
        assert walk.error, f"case {number}: first line read did not fail"
        assert all(answer.bus_error for answer in answers), f"case {number}: stale walk hid its bus error: {answers}"
        assert len(line_reads) == 1, f"case {number}: failed walk read again ({len(line_reads)} reads)"
        assert invalidation.done - invalidation.taken <= 6, f"case {number}: fence waited for an error answer"

        # The next lookup walks again and gets the entry
        again = await lookup_and_wait(bench, bench.fetch, fetch_key)
        assert again.valid and entry_page(again.entry) == 1000 * line + 1, f"case {number}: line not read again"
        await bench.settle()
    dut._log.info("stale walks with a failed read: %s", outcomes)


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


# Counterexample scenarios of the fence models


def probe_pipeline(bench):
    """Record the L0 cycle of every lookup and the cycle and page of every RAM install."""
    walker = bench.dut.u_walker
    bench.l0_lookups = []
    bench.installs = []

    # L1 and the install bypass are registered from L0 and from the install, one cycle later
    def probe(cycle):
        if int(walker.l1_valid.value) and int(walker.l1_kind.value) == 0:
            lookup = int(walker.l1_lookup.value)
            bench.l0_lookups.append((cycle - 1, (lookup >> 108) & 0xFFFF, (lookup >> 64) & ((1 << 28) - 1)))
        if int(walker.bypass_valid.value):
            bench.installs.append((cycle - 1, (int(walker.bypass_word.value) >> 2) & 0xFFFFFFFF))

    bench.hooks.append(probe)


def l0_cycle(bench, key, after):
    cycles = [cycle for cycle, seq, block in bench.l0_lookups if seq == key.seq and block == key.block and cycle > after]
    assert cycles, f"no L0 cycle seen for {key}"
    return cycles[0]


async def answer_on(bench, client, key, limit=2000):
    """Offer a lookup on one client and return its answer, not that of another client."""
    before = len([a for a in bench.answers_for(key) if a.client == client.prefix])
    client.lookup(key, bench.cycle)
    for _ in range(limit):
        await bench.step()
        answers = [a for a in bench.answers_for(key) if a.client == client.prefix]
        if len(answers) > before:
            return answers[-1]
    raise AssertionError(f"no answer for {key} on {client.prefix}")


async def walk_started(bench, client, key):
    """Offer a lookup that misses and return the line read of its walk."""
    reads = len(bench.model.reads)
    client.lookup(key, bench.cycle + 1)
    while len(bench.model.reads) == reads:
        await bench.step()
    return bench.model.reads[-1]


@cocotb.test()
async def t2_miss_in_fill_cycle(dut):
    """T2: a lookup that misses in L1 in the cycle its line is committed is answered, never lost."""
    bench = Bench(dut)
    await bench.start()
    probe_pipeline(bench)
    bench.memory.latency = lambda: 12
    outcomes = {}
    for number, offset in enumerate(range(-5, 4)):
        line = number
        bench.write_line(0x40000, line, line_words(line))
        first = table_key(8 * line)
        second = table_key(8 * line + 1)
        walk = await walk_started(bench, bench.fetch, first)

        # The second lookup enters L0 at offset cycles from the cycle before the commit
        bench.append.lookup(second, walk.due + offset - 2)
        await bench.settle()
        answer = bench.answers_for(second)[0]
        l1 = l0_cycle(bench, second, walk.accepted) + 1
        line_reads = [read for read in bench.model.reads if read.addr == first.line_addr]

        # Expected from the rules: merge before the commit, replay in the commit cycle, hit after it
        assert answer.valid and entry_page(answer.entry) == 1000 * line + 1, f"offset {offset}: wrong answer"
        if l1 < walk.returned:
            outcome = "merged"
            assert l1 in bench.miss_cycles and len(line_reads) == 1, f"offset {offset}: lookup did not merge"
        elif l1 == walk.returned:
            outcome = "missed in the fill cycle"
            assert l1 in bench.miss_cycles, f"offset {offset}: no miss in the fill cycle"
            replays = [read for read in line_reads if read.accepted > l1]
            assert len(replays) == 1 and answer.answered > replays[0].returned, (
                f"offset {offset}: a miss in the fill cycle was not answered by one more walk")
        else:
            outcome = "hit"
            assert l1 not in bench.miss_cycles and len(line_reads) == 1, f"offset {offset}: lookup missed after the fill"
        assert answer.answered - answer.accepted <= 40, f"offset {offset}: answer took {answer.answered - answer.accepted} cycles"
        outcomes[offset] = outcome
    dut._log.info("T2 outcomes by offset: %s", outcomes)
    assert "missed in the fill cycle" in outcomes.values(), "no lookup missed in the fill cycle"


@cocotb.test()
async def t3_lookup_meets_fill_write(dut):
    """T3: a translation held over an invalidation is asked again while the new line fills, and gets the new page."""
    bench = Bench(dut)
    await bench.start()
    probe_pipeline(bench)
    bench.memory.latency = lambda: 10
    bench.fetch.hold = None
    covered = set()
    for number, offset in enumerate(range(-3, 12)):
        key = table_key(0, seq=40 + number, bt_addr=0x80000 + 0x1000 * number)
        old_page, new_page = 60000 + number, 70000 + number

        # Requester A holds block 0 at the old page
        bench.model.write(bench.cycle, key.bt_addr, 0, encode_entry(1, old_page))
        held = await answer_on(bench, bench.fetch, key)
        assert entry_page(held.entry) == old_page

        # The host rewrites the entry and invalidates, then B walks
        bench.model.write(bench.cycle, key.bt_addr, 0, encode_entry(1, new_page))
        invalidation = bench.fence.invalidate(seq=key.seq, job=number % 8, at=bench.cycle)
        while invalidation.taken < 0:
            await bench.step()
        await bench.run(3)
        walk = await walk_started(bench, bench.append, key)

        # A releases its old translation and enters L0 at offset cycles from the commit
        while bench.cycle < walk.due + offset - 2:
            await bench.step()
        bench.fetch.release_now(held, bench.cycle)
        again = await answer_on(bench, bench.fetch, key)
        bench.fetch.release_now(again, bench.cycle)
        await bench.settle()
        l0 = l0_cycle(bench, key, walk.accepted + 1)
        installed = [cycle for cycle, page in bench.installs if page == new_page]
        if l0 == walk.returned:
            covered.add("commit")
        if l0 in installed:
            covered.add("install")

        # Expected from the rules: only the new page in the new epoch, and the fence waits for A
        assert entry_page(again.entry) == new_page, f"offset {offset}: A was handed page {entry_page(again.entry)}"
        assert again.epoch == bench.fence.epoch, f"offset {offset}: A counted in the old epoch"
        assert invalidation.done > held.released, f"offset {offset}: fence completed while A held the old page"
    dut._log.info("T3: A entered L0 in the commit cycle and in an install cycle: %s", sorted(covered))
    assert covered == {"commit", "install"}, f"sweep missed the fill cycles, covered only {sorted(covered)}"


@cocotb.test()
async def t6_walk_across_allocation(dut):
    """T6: a lookup merged into a walk that read the line before the host allocated its block walks once more."""
    bench = Bench(dut)
    await bench.start()
    probe_pipeline(bench)
    bench.memory.latency = lambda: 20
    merged = 0
    reads_by_offset = {}
    for number, offset in enumerate(range(2, 26, 3)):
        line = 10 + number
        bench.write_line(0x40000, line, line_words(line, valid_mask=0b00000001))
        start_key, grown_key, missing_key = (table_key(8 * line + index) for index in range(3))
        walk = await walk_started(bench, bench.fetch, start_key)

        # The host allocates block 1 after the walk sampled the line, then both lookups come
        await bench.step()
        bench.model.write(bench.cycle, 0x40000, grown_key.block, encode_entry(1, 5000 + number))
        bench.append.lookup(grown_key, walk.accepted + offset)
        bench.append.lookup(missing_key, walk.accepted + offset)
        await bench.settle()
        line_reads = [read for read in bench.model.reads if read.addr == start_key.line_addr]
        grown = bench.answers_for(grown_key)[0]
        missing = bench.answers_for(missing_key)[0]

        # Expected from the rules: each answer waits for at most one walk issued after its lookup
        assert grown.valid and entry_page(grown.entry) == 5000 + number, f"offset {offset}: grown block not seen"
        assert missing.invalid, f"offset {offset}: unallocated block not answered invalid"
        for lookup in [grown, missing]:
            later = [read for read in line_reads if lookup.accepted < read.accepted and read.returned <= lookup.answered]
            assert later, f"offset {offset}: {lookup.key} answered without a walk after its lookup"
            chained = [(a, b) for a in later for b in later if a.returned < b.accepted]
            assert not chained, f"offset {offset}: {lookup.key} waited for two walks one after the other"
        if l0_cycle(bench, grown_key, walk.accepted) + 1 < walk.returned:
            merged += 1
        reads_by_offset[offset] = len(line_reads)
    dut._log.info("T6: %d of %d lookups merged into the earlier walk, line reads by offset %s", merged,
                  len(range(2, 26, 3)), reads_by_offset)
    assert 0 < merged < len(range(2, 26, 3)), "sweep did not cover both a merged and a separate walk"


@cocotb.test()
async def set_refilled_in_consecutive_cycles(dut):
    """Two entries of one line installed into one set in consecutive cycles leave the way RAMs
    showing one entry in two ways while L1 is empty. The cache holds it once, and both entries hit."""
    entries = int(dut.BTC_ENTRIES.value)
    if entries != 16:
        dut._log.info("refill: two entries of one line share a set only with 4 sets, skipped at %d entries",
                      entries)
        return
    bench = Bench(dut)
    await bench.start()
    walker = dut.u_walker
    idle_matches = []

    # Record the cycles in which the ways match twice with nothing in L1
    def probe(cycle):
        if not int(walker.l1_valid.value) and bin(int(walker.way_match.value)).count("1") > 1:
            idle_matches.append((cycle, int(walker.way_match.value)))

    bench.hooks.append(probe)

    # Sequence 4 holds blocks 0 and 4, sequences 8, 12 and 16 block 0, all in set 0
    owner = Key(4, 0, 0, 0, 0x10000)
    owner_block4 = Key(4, 0, 0, 4, 0x10000)
    bench.write_line(owner.bt_addr, 0, line_words(0, valid_mask=0b00010001, version=4))
    others = [Key(seq, 0, 0, 0, 0x10000 * (seq // 4)) for seq in (8, 12, 16)]
    for key in others:
        bench.write_line(key.bt_addr, 0, line_words(0, valid_mask=0b00000001, version=key.seq))

    # Install both entries of the owner, then fill the set and evict its block 0
    answer = await lookup_and_wait(bench, bench.fetch, owner)
    assert answer.valid and entry_page(answer.entry) == 400
    await bench.settle()
    for key in others:
        answer = await lookup_and_wait(bench, bench.fetch, key)
        assert answer.valid and entry_page(answer.entry) == 100 * key.seq
        await bench.settle()
    reads = len(bench.model.reads)
    dut._log.info("refill: set 0 filled by three sequences after %d line reads", reads)

    # Walk the owner's line again, so both its entries are installed back to back
    answer = await lookup_and_wait(bench, bench.fetch, owner)
    assert answer.valid and entry_page(answer.entry) == 400
    await bench.settle()
    assert len(bench.model.reads) == reads + 1, "evicted entry was not walked again"
    dut._log.info("refill: cycles with two matching ways and L1 empty: %s", idle_matches)
    assert idle_matches, "stimulus did not leave two ways matching with L1 empty"

    # Both entries hit once each
    hits = bench.hits
    for key, page in [(owner, 400), (owner_block4, 404)]:
        answer = await lookup_and_wait(bench, bench.append, key)
        assert answer.valid and entry_page(answer.entry) == page, f"block {key.block}: wrong page"
    await bench.settle()
    assert bench.hits == hits + 2 and len(bench.model.reads) == reads + 1, "refilled entries did not hit"
    dut._log.info("refill: blocks 0 and 4 hit after the refill, %d line reads in all", len(bench.model.reads))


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
    checkers = [rtl / "checkers" / "sk_reset_chk.sv", rtl / "checkers" / "sk_bt_walker_chk.sv",
                rtl / "checkers" / "sk_bt_walker_prop_chk.sv", rtl / "checkers" / "sk_kv_fetch_chk.sv",
                rtl / "checkers" / "sk_bind_mem.sv"]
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
