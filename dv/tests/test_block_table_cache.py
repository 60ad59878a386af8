"""Block-table walker corners"""

import cocotb
import numpy as np
import pytest
from helpers_ext import FenceCheck, final_check, head_dim_for_build, poll_until, start_bench

from sk_tb.axi_mem import ReadPortConfig
from sk_tb.bench import CONTROL_READ_ID
from sk_tb.host import DESCRIPTOR_BYTES, ENTRY_BYTES, LINE_BYTES, REG_BTC_HITS, REG_BTC_MISSES, REG_PARAMS, InvalidateDescriptor, SlotConfig, Status
from sk_tb.runner import run_cocotb, sim_cases

ENTRIES_PER_LINE = LINE_BYTES // ENTRY_BYTES
LINE_DELAY = 300
REWALK_GAPS = (40, 80, 120)
FILL_OFFSETS = range(0, 16, 2)
WAYS = 4

# Sequences 64 apart share the set of block 0 at every cache size, and so do blocks 0 and 4 of the
# first one on a build with four sets
SET_SEQUENCES = (5, 69, 133, 197)
PAIRED_BLOCK = 4
SHORT_READS = ReadPortConfig(latency=24, latency_jitter=8)


async def start_walker_bench(dut, seed):
    env, bench = await start_bench(dut)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    return env, bench, config, np.random.default_rng(seed)


def line_reads(bench, seq, line, after=0, lines=1):
    """Block-table line reads of seq from line on, issued at or after cycle after."""
    start = seq.bt_addr + LINE_BYTES * line
    return [txn for txn in bench.reads_of(start, LINE_BYTES * lines, ids={CONTROL_READ_ID}) if txn.issue_cycle >= after]


def most_in_flight(reads):
    """Largest number of reads that were issued and not yet done at one cycle."""
    events = sorted([(txn.issue_cycle, 1) for txn in reads] + [(txn.done_cycle, -1) for txn in reads if txn.done_cycle is not None])
    count = peak = 0
    for _, step in events:
        count += step
        peak = max(peak, count)
    return peak


class AfterLine:
    """Hold condition that keeps a read back until offset cycles after a line read of seq has returned."""

    def __init__(self, bench, seq, started, offset):
        self.bench = bench
        self.seq = seq
        self.started = started
        self.offset = offset
        self.release = None

    def __call__(self, cycle):
        if self.release is None:
            done = [txn.done_cycle for txn in line_reads(self.bench, self.seq, 0, self.started) if txn.done_cycle is not None]
            if not done:
                return True
            self.release = min(done) + self.offset
        return cycle < self.release


@cocotb.test()
async def four_walks_in_flight(dut):
    env, bench, config, rng = await start_walker_bench(dut, 241)
    sequences = [bench.host.new_sequence(70 + number, config) for number in range(2)]
    boundary = ENTRIES_PER_LINE * config.page
    for seq in sequences:
        bench.host.fill_random(seq, 2 * boundary, rng)
    problems = []

    # Slow the first two lines of both tables
    for seq in sequences:
        env.mem.add_delay(seq.bt_addr, 2 * LINE_BYTES, LINE_DELAY, write=False)

    # Start two cold jobs, each across a line boundary of its own table
    started = env.cycle
    for queue, seq in enumerate(sequences):
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=boundary - 8, end=boundary + 8)
        await bench.submit(queue, descriptor, label=f"cold job of sequence {seq.sequence} across lines 0 and 1")
    await bench.wait()
    env.mem.clear_delays()

    # Require four line reads in flight at once
    reads = [txn for seq in sequences for txn in line_reads(bench, seq, 0, started, lines=2)]
    peak = most_in_flight(reads)
    bench.log.info("%d line reads, at most %d in flight at once", len(reads), peak)
    if peak < 4:
        problems.append(f"at most {peak} line reads were in flight at once, so four walks were not produced")

    # Read the same ranges again from the cache
    for queue, seq in enumerate(sequences):
        await bench.submit(queue, bench.attention(seq, 0, rng, qtok=2, start=0, end=2 * boundary), label=f"warm job of sequence {seq.sequence}")
    await bench.wait()
    final_check(bench, problems, "four walks")
    await env.finish()


@cocotb.test()
async def rewalk_of_invalid_entry(dut):
    env, bench, config, rng = await start_walker_bench(dut, 242)
    boundary = ENTRIES_PER_LINE * config.page
    invalid_block = ENTRIES_PER_LINE + 1
    rewalks = 0
    problems = []

    for number, gap in enumerate(REWALK_GAPS):
        seq = bench.host.new_sequence(80 + number, config)
        bench.host.fill_random(seq, boundary + 4 * config.page, rng)
        seq.entries[invalid_block].valid = False
        bench.host.write_entry(seq, invalid_block)

        # Start a walk of line 1 and hold its read in flight
        delay = env.mem.add_delay(seq.bt_addr + LINE_BYTES, LINE_BYTES, LINE_DELAY, write=False)
        started = env.cycle
        first = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=boundary, end=boundary + config.page), label=f"walk of line 1 of sequence {seq.sequence}")

        # Look up the invalid entry of the same line after the read has left
        await env.cycles(gap)
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=boundary, end=(invalid_block + 1) * config.page)
        second = await bench.submit(1, descriptor, label=f"lookup of invalid block {invalid_block} {gap} cycles later")
        bench.expect_status(second, Status.INVALID_TRANSLATION)
        await bench.wait(jobs=[first, second])
        env.mem.delays.remove(delay)

        # Count a line read issued after an earlier one of the same line returned
        reads = line_reads(bench, seq, 1, started)
        again = [txn for txn in reads if any(other.done_cycle is not None and other.done_cycle < txn.issue_cycle for other in reads)]
        rewalks += bool(again)
        bench.log.info("gap %d: %s and %s, %d reads of line 1, %d issued after an earlier one returned", gap, first.record.status_name, second.record.status_name, len(reads), len(again))

    if not rewalks:
        problems.append("no line was read again after an invalid answer, so the re-walk was not produced")

    # Make the entry valid and read it
    seq.entries[invalid_block].valid = True
    bench.host.write_entry(seq, invalid_block)
    await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length), label=f"job of sequence {seq.sequence} after the entry was made valid")
    await bench.wait()
    final_check(bench, problems, "re-walk of an invalid entry")
    await env.finish()


@cocotb.test()
async def fill_cut_by_invalidation(dut):
    env, bench, config, rng = await start_walker_bench(dut, 243)
    line_tokens = ENTRIES_PER_LINE * config.page
    problems = []

    # Warm one line, whose hits later compete with the install
    warm = bench.host.new_sequence(89, config)
    bench.host.fill_random(warm, line_tokens, rng)
    await bench.submit(2, bench.attention(warm, 0, rng, qtok=1, start=0, end=line_tokens), label="warm-up job")
    await bench.wait()

    for number, offset in enumerate(FILL_OFFSETS):
        seq = bench.host.new_sequence(90 + number, config)
        bench.host.fill_random(seq, line_tokens, rng)

        # Walk a full line while another job waits for hits
        started = env.cycle
        line_delay = env.mem.add_delay(seq.bt_addr, LINE_BYTES, LINE_DELAY, write=False)
        cold = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=0, end=line_tokens), label=f"cold job of sequence {seq.sequence}")
        hits = await bench.submit(2, bench.attention(warm, 0, rng, qtok=1, start=0, end=line_tokens), label=f"warm job beside sequence {seq.sequence}")
        await poll_until(bench, lambda: line_reads(bench, seq, 0, started), what=f"the line read of sequence {seq.sequence}")

        # Let the invalidation's descriptor return offset cycles after the line
        slot_address = bench.host.rings[1] + DESCRIPTOR_BYTES * bench.host.tails[1]
        held = env.mem.add_delay(slot_address, DESCRIPTOR_BYTES, 0, write=False, hold=AfterLine(bench, seq, started, offset))
        invalidation = await bench.submit(1, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidation {offset} cycles after the line of sequence {seq.sequence}")
        await bench.wait(jobs=[cold, hits, invalidation])
        env.mem.delays.remove(line_delay)
        env.mem.delays.remove(held)

        # Check the fence
        check = FenceCheck(bench, invalidation)
        problems += check.problems
        line_done = min(txn.done_cycle for txn in line_reads(bench, seq, 0, started))
        bench.log.info("offset %d: line returned at cycle %d, descriptor at cycle %d, record issued at cycle %d", offset, line_done, check.start, check.record_issue)

    # Walk the last line again after its invalidation
    await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=line_tokens), label=f"job of sequence {seq.sequence} after the invalidation")
    await bench.wait()
    final_check(bench, problems, "fill cut by an invalidation")
    await env.finish()


class CachePlacement:
    """Block-table cache contents by the placement rule: a free way first, else the set's round-robin victim."""

    def __init__(self, entries):
        self.sets = entries // WAYS
        self.ways = [[None] * WAYS for _ in range(self.sets)]
        self.victim = [0] * self.sets

    def set_of(self, seq, block):
        return (block ^ seq.layer ^ seq.kv_head ^ seq.sequence) & (self.sets - 1)

    def holds(self, seq, block):
        return (seq.sequence, seq.layer, seq.kv_head, block) in self.ways[self.set_of(seq, block)]

    def install(self, seq, block):
        ways = self.ways[self.set_of(seq, block)]
        key = (seq.sequence, seq.layer, seq.kv_head, block)
        if key in ways:
            return
        if None in ways:
            ways[ways.index(None)] = key
            return
        index = self.set_of(seq, block)
        ways[self.victim[index]] = key
        self.victim[index] = (self.victim[index] + 1) % WAYS

    def lookup(self, seq, block):
        """True on a hit. A miss installs the valid entries of the block's line in entry order."""
        if self.holds(seq, block):
            return True
        first = block - block % ENTRIES_PER_LINE
        for entry in range(first, min(first + ENTRIES_PER_LINE, len(seq.entries))):
            if seq.entries[entry].valid:
                self.install(seq, entry)
        return False


@cocotb.test()
async def reinstall_into_a_full_set(dut):
    env, bench = await start_bench(dut, read_config=SHORT_READS)
    rng = np.random.default_rng(244)
    config = SlotConfig(head_dim=64, group=1, page=16)
    await bench.program_slot(0, config)
    entries = 1 << ((await env.apb.read(REG_PARAMS) >> 24) & 0xF)
    placement = CachePlacement(entries)
    problems = []

    # Give the first sequence valid entries for blocks 0 and 4 only, and the others block 0 alone
    first = bench.host.new_sequence(SET_SEQUENCES[0], config)
    bench.host.fill_random(first, (PAIRED_BLOCK + 1) * config.page, rng)
    for block in range(1, PAIRED_BLOCK):
        first.entries[block].valid = False
        bench.host.write_entry(first, block)
    others = []
    for number in SET_SEQUENCES[1:]:
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, config.page, rng)
        others.append(seq)
    paired = placement.set_of(first, 0) == placement.set_of(first, PAIRED_BLOCK)
    bench.log.info("%d sets, block 0 of every sequence in set %d, block %d of sequence %d in set %d", placement.sets, placement.set_of(first, 0), PAIRED_BLOCK, first.sequence, placement.set_of(first, PAIRED_BLOCK))

    async def counts():
        return await env.apb.read(REG_BTC_HITS), await env.apb.read(REG_BTC_MISSES)

    async def phase(label, visits):
        """Run one single-block job per visit, each alone, and compare the counters and line reads with the placement rule."""
        before = await counts()
        started = env.cycle
        hits = sum(placement.lookup(seq, block) for seq, block in visits)
        for seq, block in visits:
            start = block * config.page
            descriptor = bench.attention(seq, 0, rng, qtok=1, start=start, end=start + config.page)
            job = await bench.submit(0, descriptor, label=f"{label}: block {block} of sequence {seq.sequence}")
            await bench.wait(jobs=[job])
            await bench.host.wait_idle()
        after = await counts()
        got = tuple((late - early) & 0xFFFFFFFF for early, late in zip(before, after))
        misses = len(visits) - hits
        reads = sum(len(line_reads(bench, seq, 0, started)) for seq in {seq.sequence: seq for seq, _ in visits}.values())
        print(f"{label}: {got[0]} hits, {got[1]} misses and {reads} line reads, expected {hits}, {misses} and {misses}", flush=True)
        if got != (hits, misses):
            problems.append(f"{label}: {got[0]} hits and {got[1]} misses, expected {hits} and {misses}")
        if reads != misses:
            problems.append(f"{label}: {reads} block-table line reads, expected {misses}")

    # Install both entries of the first sequence, then fill the set from three others
    await phase("first line", [(first, 0)])
    await phase("three more sequences", [(seq, 0) for seq in others])
    if paired and placement.holds(first, 0):
        problems.append(f"the placement rule keeps block 0 of sequence {first.sequence}, so the eviction was not produced")

    # Read the line again, which installs blocks 0 and 4 back to back into the full set
    await phase("first line again", [(first, 0)])
    await phase("both blocks of the first line", [(first, PAIRED_BLOCK), (first, 0)])
    await phase("the other sequences again", [(seq, 0) for seq in others[1:]] + [(others[0], 0)])
    final_check(bench, problems, "reinstall into a full set")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_block_table_cache(config, case):
    run_cocotb("test_block_table_cache", config, testcase=case)
