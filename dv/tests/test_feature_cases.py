"""Contexts, read bursts, block-table cache and decode rate at the ports"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, head_dim_for_build, start_bench
from sk_model import codec

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, COPY_READ_ID, KV_READ_IDS, OUTPUT_WRITE_ID, figure
from sk_tb.env import streaming_read_config
from sk_tb.host import (
    CTRL_ENABLE,
    ENTRY_BYTES,
    LINE_BYTES,
    REG_BTC_HITS,
    REG_BTC_MISSES,
    REG_CTRL,
    REG_PARAMS,
    CopyDescriptor,
    InvalidateDescriptor,
    SlotConfig,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

ENTRIES_PER_LINE = LINE_BYTES // ENTRY_BYTES
WAYS = 4
SLICE_ELEMENTS = 32

# Slow memory of the burst case: 400 to 600 cycles, so that eight bursts cannot cover the latency
SLOW_LATENCY = 400
SLOW_JITTER = 200

# Short read latency of the cache case, which runs many small jobs one after another
SHORT_LATENCY = 24
SHORT_JITTER = 8

# Decode rate window: the last pages of a long decode but the final ones, once the ROB has filled
RATE_TOKENS = 2048
RATE_WINDOW_PAGES = 48
RATE_MARGIN_PAGES = 8
RATE_TOLERANCE = 0.01

# Cases that need the default build
DEFAULT_ONLY = ("outstanding_kv_bursts", "page_decode_rate")


# Bus log


def job_frames(seq, start, end):
    return {seq.entries[block].page for block in range(start // seq.page, (end - 1) // seq.page + 1)}


def kv_reads(bench, frames, port=None):
    """KV bursts that read any of the frames, on one read port or both."""
    ports = [port] if port is not None else [bench.env.mem.r0, bench.env.mem.r1]
    size = 1 << bench.host.pages.frame_shift
    found = []
    for frame in sorted(frames):
        start = bench.host.pages.frame_address(frame)
        found += bench.reads_of(start, size, ids=KV_READ_IDS, ports=ports)
    return found


def output_writes(bench, job, rows, head_dim):
    descriptor = job.descriptor
    writes = bench.writes_of(descriptor.out_addr, 2 * rows * head_dim, ids={OUTPUT_WRITE_ID})
    return writes + bench.writes_of(descriptor.lse_addr, 4 * rows, ids={OUTPUT_WRITE_ID})


def peak_open(reads):
    """Largest number of bursts open at once, a burst counting from its AR handshake to its last R beat."""
    events = sorted([(txn.issue_cycle, 1) for txn in reads] + [(txn.done_cycle, -1) for txn in reads])
    count = peak = 0
    for _, step in events:
        count += step
        peak = max(peak, count)
    return peak


def overlapping_same_id(reads):
    """Pairs of bursts of one ID whose open times overlap."""
    pairs = []
    by_id = {}
    for txn in sorted(reads, key=lambda txn: txn.issue_cycle):
        earlier = by_id.get(txn.id)
        if earlier is not None and txn.issue_cycle <= earlier.done_cycle:
            pairs.append((earlier, txn))
        by_id[txn.id] = txn
    return pairs


def overtaking(reads):
    """Bursts whose first beat came before the first beat of a burst issued ahead of them."""
    ordered = sorted(reads, key=lambda txn: txn.issue_cycle)
    latest = -1
    count = 0
    for txn in ordered:
        if txn.first_cycle < latest:
            count += 1
        latest = max(latest, txn.first_cycle)
    return count


async def run_alone(bench, queue, descriptor, label):
    job = await bench.submit(queue, descriptor, label=label)
    await bench.wait(jobs=[job])
    await bench.host.wait_idle()
    return job


# Two resident contexts


@cocotb.test()
async def two_resident_contexts(dut):
    env, bench = await start_bench(dut, read_config=streaming_read_config(), enable=False)
    rng = np.random.default_rng(301)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=2, page=16)
    await bench.program_slot(0, config)
    rows = config.group
    problems = []

    # Queue two long decodes and a short one on one ring, then enable
    lengths = (("first", 256), ("second", 256), ("third", 64))
    jobs = {}
    for number, (name, tokens) in enumerate(lengths):
        seq = bench.host.new_sequence(20 + number, config)
        bench.host.fill_random(seq, tokens, rng)
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=0, end=tokens)
        jobs[name] = (await bench.submit(0, descriptor, label=f"{name} job, {tokens} tokens of sequence {seq.sequence}"), seq)
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()

    # Gather each job's Q read, KV bursts and output writes
    seen = {}
    for name, (job, seq) in jobs.items():
        reads = kv_reads(bench, job_frames(seq, job.descriptor.start, job.descriptor.end))
        writes = output_writes(bench, job, rows, config.head_dim)
        seen[name] = dict(
            query=bench.query_read(job).issue_cycle,
            first_kv=min(txn.issue_cycle for txn in reads),
            last_kv=max(txn.done_cycle for txn in reads),
            first_output=min(txn.valid_cycle for txn in writes),
        )
        bench.log.info("%s: Q read at %d, KV bursts from %d to %d, first output AW offered at %d", job.label, *seen[name].values())
    first, second, third = seen["first"], seen["second"], seen["third"]

    # Require the second job to load Q and start its fetch while the first still streams
    if second["query"] >= first["last_kv"]:
        problems.append(f"the second job read its Q at cycle {second['query']}, not before the first job's last KV beat at {first['last_kv']}")
    if second["first_kv"] >= first["first_output"]:
        problems.append(f"the second job's first KV burst at cycle {second['first_kv']} came after the first job's output AW at {first['first_output']}")

    # Hold the third job back until one of the two has streamed its last KV beat
    freed = min(first["last_kv"], second["last_kv"])
    if third["query"] <= freed:
        problems.append(f"the third job read its Q at cycle {third['query']}, while both contexts were held (earlier last KV beat at {freed})")
    bench.log.info("overlap: second Q read %d cycles before the first job's last KV beat, third Q read %d cycles after a context could free", first["last_kv"] - second["query"], third["query"] - freed)
    final_check(bench, problems, "two resident contexts")
    await env.finish()


# Outstanding KV bursts


@cocotb.test()
async def outstanding_kv_bursts(dut):
    reads = ReadPortConfig(latency=SLOW_LATENCY, latency_jitter=SLOW_JITTER)
    writes = WritePortConfig(b_latency=8)
    env, bench = await start_bench(dut, read_config=reads, write_config=writes, enable=False)
    rng = np.random.default_rng(302)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    max_bursts = (await env.apb.read(REG_PARAMS) >> 16) & 0xF
    problems = []

    # Queue a long decode on each of two rings and a copy beside them
    for number in range(2):
        seq = bench.host.new_sequence(40 + number, config)
        bench.host.fill_random(seq, 512, rng)
        await bench.submit(number, bench.attention(seq, 0, rng, qtok=1, start=0, end=seq.length), label=f"decode of sequence {seq.sequence}, 512 tokens")
    lines = config.plane_bytes() // LINE_BYTES
    copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=seq.entries[0].page, dst_page=bench.host.pages.alloc(), k_lines=lines, v_lines=lines)
    await bench.submit(2, copy, label="copy of one page")
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()

    # Check IDs, open bursts and reordering on each port
    allowed = {"r0": set(range(max_bursts)) | {CONTROL_READ_ID}, "r1": set(range(max_bursts)) | {COPY_READ_ID}}
    side = {"r0": CONTROL_READ_ID, "r1": COPY_READ_ID}
    for port in (env.mem.r0, env.mem.r1):
        kv = [txn for txn in port.log if txn.id in KV_READ_IDS]
        stray = sorted({txn.id for txn in port.log} - allowed[port.name])
        if stray:
            problems.append(f"{port.name}: AR IDs {stray} outside {sorted(allowed[port.name])}")
        unused = sorted(set(range(max_bursts)) - {txn.id for txn in kv})
        if unused:
            problems.append(f"{port.name}: KV IDs {unused} never used")
        peak = peak_open(kv)
        if peak != max_bursts:
            problems.append(f"{port.name}: at most {peak} KV bursts open at once, MAX_BURSTS is {max_bursts}")
        shared = overlapping_same_id(kv)
        if shared:
            problems.append(f"{port.name}: {len(shared)} KV bursts issued while a burst of the same ID was open, first {shared[0][1]}")
        side_peak = peak_open([txn for txn in port.log if txn.id == side[port.name]])
        if side_peak > 8:
            problems.append(f"{port.name}: {side_peak} reads of ID {side[port.name]} open at once, the side channel allows eight")
        passed = overtaking(kv)
        if not passed:
            problems.append(f"{port.name}: no KV burst returned ahead of an earlier one, so reordering was not produced")
        figure(bench.log, f"open KV bursts at {SLOW_LATENCY} to {SLOW_LATENCY + SLOW_JITTER} cycles of read latency: {port.name} peak {peak} of {max_bursts}, {len(kv)} bursts, {passed} returned ahead of an earlier burst")
    final_check(bench, problems, "outstanding KV bursts")
    await env.finish()


# Block-table cache


async def cache_counts(bench):
    return await bench.env.apb.read(REG_BTC_HITS), await bench.env.apb.read(REG_BTC_MISSES)


async def count_phase(bench, label, run, hits, misses, problems):
    """Run jobs and compare the change of BTC_HITS and BTC_MISSES with the expected counts."""
    before = await cache_counts(bench)
    await run()
    await bench.host.wait_idle()
    after = await cache_counts(bench)
    got = tuple((late - early) & 0xFFFFFFFF for early, late in zip(before, after))
    bench.log.info("%s: %d hits and %d misses, expected %d and %d", label, got[0], got[1], hits, misses)
    if got != (hits, misses):
        problems.append(f"{label}: {got[0]} hits and {got[1]} misses, expected {hits} and {misses}")


@cocotb.test()
async def block_table_cache_ways_and_entries(dut):
    env, bench = await start_bench(dut, read_config=ReadPortConfig(latency=SHORT_LATENCY, latency_jitter=SHORT_JITTER))
    rng = np.random.default_rng(303)
    config = SlotConfig(head_dim=64, group=1, page=16)
    await bench.program_slot(0, config)
    entries = 1 << ((await env.apb.read(REG_PARAMS) >> 24) & 0xF)
    sets = entries // WAYS
    problems = []

    # Fill every set with four blocks of one sequence, one line read per eight blocks
    whole = bench.host.new_sequence(0, config, max_tokens=entries * config.page)
    bench.host.fill_random(whole, entries * config.page, rng)
    tokens = whole.length

    async def fill():
        for line in range(entries // ENTRIES_PER_LINE):
            position = line * ENTRIES_PER_LINE * config.page
            await bench.submit(line % 4, bench.attention(whole, 0, rng, qtok=1, start=position, end=position + 1), label=f"single token of line {line}")
        await bench.wait()

    async def read_all():
        await run_alone(bench, 0, bench.attention(whole, 0, rng, qtok=1, start=0, end=tokens), label=f"decode over all {entries} blocks")

    await count_phase(bench, f"{entries // ENTRIES_PER_LINE} single-block jobs, one per line", fill, 0, entries // ENTRIES_PER_LINE, problems)
    await count_phase(bench, f"one job over {entries} blocks", read_all, entries, 0, problems)
    await run_alone(bench, 3, InvalidateDescriptor(tag=bench.host.take_tag()), label="invalidate all")

    # Give eight sequences one valid entry each, all in one set
    # The set index is the XOR of the low bits of block, layer, KV head and sequence, so sequences 64 apart
    # share a set at every cache size, and a table line with one valid entry installs that entry alone.
    keys = []
    for number in range(2 * WAYS):
        seq = bench.host.new_sequence(5 + number * 64, config)
        bench.host.fill_random(seq, config.page, rng)
        keys.append(seq)
    bench.log.info("sequences %s map block 0 to set %d of %d", [seq.sequence for seq in keys], keys[0].sequence % sets, sets)
    first, second = keys[:WAYS], keys[WAYS:]

    def visit(group):
        async def run():
            for seq in group:
                await run_alone(bench, 0, bench.attention(seq, 0, rng, qtok=1, start=0, end=3), label=f"block 0 of sequence {seq.sequence}")

        return run

    # Fill the four ways, then evict all four
    # Four evictions by a round-robin victim take every way once, wherever the victim starts.
    await count_phase(bench, "four keys of one set, cold", visit(first), 0, WAYS, problems)
    await count_phase(bench, "the same four keys again", visit(first), WAYS, 0, problems)
    await count_phase(bench, "four more keys of the set", visit(second), 0, WAYS, problems)
    await count_phase(bench, "the four newer keys again", visit(second), WAYS, 0, problems)
    await count_phase(bench, "the four older keys after eviction", visit(first), 0, WAYS, problems)
    final_check(bench, problems, "block-table cache ways and entries")
    await env.finish()


# Page decode rate


def compress_sequence(bench, seq):
    """Store every block of seq as the model encoder's compressed planes."""
    planes = np.stack([bench.host.read_plane(seq, block, plane).ravel() for block in range(len(seq.entries)) for plane in (0, 1)])
    streams = codec.encode_planes(planes)
    for block in range(len(seq.entries)):
        bench.host.set_compressed(seq, block, streams[2 * block], streams[2 * block + 1])


def decode_rate(bench, seq, port):
    """Elements per cycle and R beats per cycle on one port, between the first beats of two pages near the end.

    The port runs ahead of the decoder until the ROB is full, and from then on it
    takes beats only as fast as the decoder frees regions.
    """
    pages = {entry.page: block for block, entry in enumerate(seq.entries)}
    size = 1 << bench.host.pages.frame_shift
    first = {}
    for txn in kv_reads(bench, pages, port):
        block = pages[(txn.addr - bench.host.pages.kv_base) // size]
        first[block] = min(first.get(block, txn.first_cycle), txn.first_cycle)
    high = len(seq.entries) - RATE_MARGIN_PAGES
    low = high - RATE_WINDOW_PAGES
    cycles = first[high] - first[low]
    elements = (high - low) * seq.page * seq.config.head_dim
    beats = sum(txn.length for txn in kv_reads(bench, pages, port) if low <= pages[(txn.addr - bench.host.pages.kv_base) // size] < high)
    return elements / cycles, beats / cycles


@cocotb.test()
async def page_decode_rate(dut):
    # Answer bursts in AR order, so that no page waits behind a later one
    reads = ReadPortConfig(latency=0, in_order=True)
    writes = WritePortConfig(b_latency=2)
    env, bench = await start_bench(dut, read_config=reads, write_config=writes)
    rng = np.random.default_rng(304)
    head_dim = head_dim_for_build(128)
    # Give each job one row group, so that the arrays take a slice per cycle
    group = plusarg_int("sk_lanes", 512) // 64
    bf16 = SlotConfig(head_dim=head_dim, group=group, page=16)
    fp8 = SlotConfig(head_dim=head_dim, group=group, page=16, fp8=True, k_scale=0.25, v_scale=2.0)
    await bench.program_slot(0, bf16)
    await bench.program_slot(1, fp8)
    problems = []

    # Run one long decode of each format alone
    for number, (name, slot, config) in enumerate((("BF16", 0, bf16), ("FP8", 1, fp8), ("compressed", 0, bf16))):
        seq = bench.host.new_sequence(50 + number, config)
        bench.host.fill_random(seq, RATE_TOKENS, rng)
        if name == "compressed":
            compress_sequence(bench, seq)
        await run_alone(bench, 0, bench.attention(seq, slot, rng, qtok=1, start=0, end=seq.length), label=f"{name} decode over {seq.length} tokens, D={head_dim}, {group} rows")

        # Compare with 32 elements per cycle, allowing one more cycle per compressed plane
        steps = seq.page * head_dim // SLICE_ELEMENTS
        lowest = (1 - RATE_TOLERANCE) * SLICE_ELEMENTS * (steps / (steps + 1) if name == "compressed" else 1.0)
        highest = (1 + RATE_TOLERANCE) * SLICE_ELEMENTS
        for port in (env.mem.r0, env.mem.r1):
            rate, beat_rate = decode_rate(bench, seq, port)
            figure(bench.log, f"page decode rate, {name} D={head_dim} P={seq.page}, {port.name}: {rate:.2f} elements and {beat_rate:.3f} R beats per cycle (32 specified, {lowest:.2f} to {highest:.2f} accepted)")
            if not lowest <= rate <= highest:
                problems.append(f"{name} on {port.name}: {rate:.2f} elements per cycle, outside {lowest:.2f} to {highest:.2f} around the specified 32")
    final_check(bench, problems, "page decode rate")
    await env.finish()


def feature_cases():
    """Every case on every build, except those that need the default build."""
    return [case for case in sim_cases(__file__) if case.values[1] not in DEFAULT_ONLY or case.id.startswith("default-")]


@pytest.mark.sim
@pytest.mark.parametrize("config, case", feature_cases())
def test_feature_cases(config, case):
    run_cocotb("test_feature_cases", config, testcase=case)
