"""Job shapes and field limits"""

import dataclasses
import os

import cocotb
import numpy as np
import pytest
from helpers_ext import WIDEST, Migration, TrackedBench, final_check, head_dim_for_build, service_until, start_bench

from sk_tb.axi_mem import ReadPortConfig
from sk_tb.bench import KV_READ_IDS, POISON, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    REG_CRING_TAIL,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_JOBS_DONE,
    RING_COUNT,
    RING_BASE_HI,
    RING_BASE_LO,
    RING_HEAD,
    RING_SIZE,
    BlockEntry,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    frame_shift_for,
    ring_register,
    to_bf16_bits,
)
from sk_tb.runner import case_builds, cocotb_tests, named_build, run_cocotb

TOP_POSITION = 0xFFFF_FFFF
LOW_ALIAS = 0xF8 * 16
TOP_ADDRESS = 1 << 64
FIELD_SEQUENCE = 0xFFFF
FIELD_LAYER = 0xFF
FIELD_KV_HEAD = 0xFF
FIELD_TAG = 0xFFFF
LARGEST_RING_LOG2 = 16
LARGEST_RING = 1 << LARGEST_RING_LOG2
LONG_TOKENS = 4096
LONGEST_TOKENS = 16384
REGRESS_ONLY = ("longest_context", "largest_rings_wrap")

# Answer reads within two cycles, so that thousands of short descriptors pass quickly
FAST_READS = ReadPortConfig(latency=2)


def progress(text):
    print(f"shape: {text}", flush=True)


async def submit_all(bench, jobs, rng, max_gap=0):
    """Submit (queue, descriptor, label) triples in order, with random gaps from rng."""
    submitted = []
    for queue, descriptor, label in jobs:
        submitted.append(await bench.submit(queue, descriptor, label=label))
        if max_gap:
            await bench.env.cycles(int(rng.integers(0, max_gap)))
        await bench.collect()
    return submitted


def job_at(bench, seq, slot, rng, qtok, start, end, qpos0, tag=None):
    q_bits = bench.query(rng, slot, qtok)
    return bench.host.attention_job(seq, slot, q_bits, start, end, qpos0, tag=tag)


# Sixty-four rows at the widest head dimension


@cocotb.test()
async def sixty_four_rows_across_pages(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(601)
    head_dim = head_dim_for_build(256)
    slots = {
        0: SlotConfig(head_dim=head_dim, group=16, page=64, causal=True),
        1: SlotConfig(head_dim=head_dim, group=16, page=64, window=70),
        2: SlotConfig(head_dim=head_dim, group=16, page=64, causal=True, window=65),
        3: SlotConfig(head_dim=head_dim, group=1, page=64, causal=True),
        4: SlotConfig(head_dim=head_dim, group=1, page=64, window=30),
        5: SlotConfig(head_dim=head_dim, group=1, page=64, causal=True, window=37),
    }
    for slot, config in slots.items():
        await bench.program_slot(slot, config)

    # Fill one context of 300 tokens and poison the rest of its last page
    seq = bench.host.new_sequence(1, slots[0])
    bench.host.fill_random(seq, 300, rng)
    bench.poison_rows(seq, 300, 320)

    # Straddle the page edges at 64, 128, 192 and 256 with query tokens and window edges
    shapes = [
        (0, 4, 64, 160, 126),
        (0, 4, 32, 64, 61),
        (0, 4, 128, 192, 126),
        (1, 4, 40, 140, 130),
        (2, 4, 100, 200, 190),
        (2, 4, 180, 300, 255),
        (3, 16, 64, 160, 120),
        (3, 16, 40, 140, 56),
        (3, 16, 70, 140, 60),
        (4, 16, 100, 200, 150),
        (4, 16, 200, 300, 280),
        (5, 16, 64, 200, 180),
        (5, 16, 50, 130, 100),
        (5, 16, 200, 300, 220),
    ]
    jobs = []
    for number, (slot, qtok, start, end, qpos0) in enumerate(shapes):
        config = slots[slot]
        label = f"G={config.group} x {qtok} causal={int(config.causal)} W={config.window} over [{start}, {end}) from {qpos0}"
        jobs.append((number % 3, job_at(bench, seq, slot, rng, qtok, start, end, qpos0), label))
    order = rng.permutation(len(jobs))
    progress(f"{len(jobs)} jobs of 64 and 16 rows at D={head_dim} on 64-token pages")
    await submit_all(bench, [jobs[index] for index in order], rng, max_gap=300)

    # Append across a page edge, then read the rows back, all on ring 3
    grown = bench.host.new_sequence(2, slots[3])
    bench.host.fill_random(grown, 184, rng)
    append_single = bench.appending(grown, 3, rng, 16, qtok=16)
    await bench.submit(3, append_single, label="G=1 x 16 appends 184 to 199, causal")
    await bench.submit(3, job_at(bench, grown, 2, rng, 4, 128, 200, 196), label="G=16 x 4 over [128, 200) after the append, window 65")
    grouped = bench.host.new_sequence(3, slots[0])
    bench.host.fill_random(grouped, 120, rng)
    append_grouped = bench.appending(grouped, 0, rng, 16, qtok=4, start=64)
    await bench.submit(3, append_grouped, label="G=16 x 4 over [64, 136) appends 120 to 135, causal")
    await bench.submit(3, job_at(bench, grouped, 3, rng, 16, 0, 136, 120), label="G=1 x 16 over [0, 136) after the append")
    progress("four append and follow-up jobs announced on ring 3")

    await bench.wait()
    progress(f"{len(bench.jobs)} records by cycle {env.cycle}")
    final_check(bench, [], "sixty-four rows across pages")
    await env.finish()


# Odd group sizes and row counts


@cocotb.test()
async def odd_groups_and_row_counts(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(611)
    head_dim = head_dim_for_build(256)
    slots = {
        0: SlotConfig(head_dim=head_dim, group=7, page=32, causal=True),
        1: SlotConfig(head_dim=head_dim, group=13, page=16, causal=True, window=1),
        2: SlotConfig(head_dim=head_dim, group=3, page=64, window=20),
        3: SlotConfig(head_dim=head_dim, group=15, page=32),
        4: SlotConfig(head_dim=head_dim, group=5, page=16, causal=True, window=7),
        5: SlotConfig(head_dim=head_dim, group=4, page=16, causal=True),
    }
    for slot, config in slots.items():
        await bench.program_slot(slot, config)
    sequences = {}
    for page in (16, 32, 64):
        slot = next(slot for slot, config in slots.items() if config.page == page)
        sequences[page] = bench.host.new_sequence(20 + page, slots[slot])
        bench.host.fill_random(sequences[page], 140, rng)
        bench.poison_rows(sequences[page], 140, -(-140 // page) * page)

    # Run 63, 52, 48, 60 and 60 rows, with query tokens and window edges across page edges
    shapes = [
        (0, 9, 40, 80, 60),
        (0, 1, 100, 140, 139),
        (1, 4, 40, 56, 46),
        (1, 4, 56, 72, 62),
        (2, 16, 100, 140, 120),
        (2, 5, 30, 70, 60),
        (3, 4, 60, 100, 95),
        (4, 12, 30, 60, 42),
        (4, 12, 110, 140, 125),
    ]
    jobs = []
    for number, (slot, qtok, start, end, qpos0) in enumerate(shapes):
        config = slots[slot]
        label = f"G={config.group} x {qtok} causal={int(config.causal)} W={config.window} P={config.page} over [{start}, {end}) from {qpos0}"
        jobs.append((number % 4, job_at(bench, sequences[config.page], slot, rng, qtok, start, end, qpos0), label))
    progress(f"{len(jobs)} jobs with groups of 3, 5, 7, 13 and 15")
    await submit_all(bench, jobs, rng, max_gap=200)

    # Append with a range of the new rows alone, then 16 rows across a page edge from 64 rows
    grown = bench.host.new_sequence(30, slots[5])
    bench.host.fill_random(grown, 40, rng)
    only_new = bench.appending(grown, 1, rng, 5, qtok=4, start=40)
    await bench.submit(0, only_new, label="G=13 x 4 window 1 over [40, 45), the five rows it appends")
    full = bench.appending(grown, 5, rng, 16, qtok=16, start=20)
    await bench.submit(0, full, label="G=4 x 16 over [20, 61) appends 45 to 60")
    await bench.submit(0, job_at(bench, grown, 4, rng, 12, 30, 61, 49), label="G=5 x 12 reads the appended rows")
    await bench.wait()
    progress(f"{len(bench.jobs)} records by cycle {env.cycle}")
    final_check(bench, [], "odd groups and row counts")
    await env.finish()


# Range edges at every row of a page


@cocotb.test()
async def range_edges_within_a_page(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(602)
    head_dim = head_dim_for_build(64)
    pages = (16, 32, 64)
    plain = {}
    causal = {}
    for number, page in enumerate(pages):
        plain[page] = number
        causal[page] = 4 + number
        await bench.program_slot(plain[page], SlotConfig(head_dim=head_dim, group=4, page=page))
        await bench.program_slot(causal[page], SlotConfig(head_dim=head_dim, group=2, page=page, causal=True))

    for number, page in enumerate(pages):
        seq = bench.host.new_sequence(10 + number, bench.host.slots[plain[page]])
        bench.host.fill_random(seq, 4 * page, rng)
        jobs = []

        # Move the start over every row of a page, and the end over every row (P=16) or every other row (P=64)
        if page != 32:
            for start in range(page, 2 * page):
                jobs.append((start % 4, job_at(bench, seq, plain[page], rng, 1, start, 3 * page - 1, 3 * page - 2), f"P={page} [{start}, {3 * page - 1})"))
            for end in range(2 * page + 1, 3 * page + 1, 1 if page == 16 else 2):
                jobs.append((end % 4, job_at(bench, seq, plain[page], rng, 1, page + 1, end, end - 1), f"P={page} [{page + 1}, {end})"))

        # Read single tokens on both sides of each page edge, seen and masked by a causal query
        for edge in (page, 2 * page, 3 * page):
            for position in (edge - 1, edge):
                jobs.append((0, job_at(bench, seq, plain[page], rng, 1, position, position + 1, position), f"P={page} single token {position}"))
                jobs.append((1, job_at(bench, seq, causal[page], rng, 2, position, position + 1, position - 1), f"P={page} single token {position}, causal from {position - 1}"))
                jobs.append((2, job_at(bench, seq, causal[page], rng, 2, position, position + 1, position), f"P={page} single token {position}, causal from {position}"))
        progress(f"P={page}: {len(jobs)} jobs with range edges at every row")
        await submit_all(bench, jobs, rng, max_gap=40 if page == 16 else 0)
    await bench.wait()
    progress(f"{len(bench.jobs)} records by cycle {env.cycle}")
    final_check(bench, [], "range edges within a page")
    await env.finish()


# Long contexts


async def run_long_context(dut, tokens, head_dim, seed, group, qtok):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(seed)
    await bench.program_slot(0, SlotConfig(head_dim=head_dim, group=group, page=64, causal=True))
    await bench.program_slot(1, SlotConfig(head_dim=head_dim, group=1, page=64, window=tokens // 3))
    seq = bench.host.new_sequence(1, bench.host.slots[0], max_tokens=tokens)
    bench.host.fill_random(seq, tokens, rng)
    progress(f"context of {tokens} tokens at D={head_dim} in {len(seq.entries)} pages")

    # Read the whole context, causal from its last two tokens and with a window
    first = await bench.submit(0, job_at(bench, seq, 0, rng, 2, 0, tokens, tokens - 2), label=f"G={group} x 2 causal over [0, {tokens})")
    second = await bench.submit(1, job_at(bench, seq, 1, rng, qtok, 0, tokens, tokens - qtok), label=f"G=1 x {qtok} window {tokens // 3} over [0, {tokens})")
    await bench.wait(timeout_cycles=100 * tokens + 200_000)
    for job in (first, second):
        write = max(bench.writes_of(job.descriptor.lse_addr, 4), key=lambda txn: txn.issue_cycle)
        progress(f"{job.label}: {job.record.status_name.lower()}, record cycles {job.record.cycles}, last LSE write at cycle {write.issue_cycle}")
    kv_beats = sum(txn.length for txn in bench.reads_of(0, TOP_ADDRESS, ids=KV_READ_IDS))
    progress(f"{kv_beats} KV beats by cycle {env.cycle}")
    final_check(bench, [], f"context of {tokens} tokens")
    await env.finish()


@cocotb.test()
async def long_context(dut):
    await run_long_context(dut, LONG_TOKENS, 64, 603, group=2, qtok=4)


@cocotb.test()
async def longest_context(dut):
    await run_long_context(dut, LONGEST_TOKENS, head_dim_for_build(128), 604, group=8, qtok=16)


# Token positions at the top of the 32-bit fields


class SparseContext:
    """Pages of one context at any logical blocks, with its block table at any address."""

    def __init__(self, bench, sequence, config, bt_addr, layer=0, kv_head=0):
        self.bench = bench
        self.sequence = sequence
        self.layer = layer
        self.kv_head = kv_head
        self.config = config
        self.bt_addr = bt_addr
        self.frames = {}

    def fill(self, first, last, rng):
        """Map and fill every block that holds a position of [first, last)."""
        host = self.bench.host
        page = self.config.page
        for block in range(first // page, (last - 1) // page + 1):
            if block in self.frames:
                continue
            frame = host.pages.alloc()
            self.frames[block] = frame
            host.memory.write_u64(self.bt_addr + ENTRY_BYTES * block, BlockEntry(True, frame, self.config.format).encode())
            for plane in (0, 1):
                rows = to_bf16_bits(rng.standard_normal((page, self.config.head_dim)))
                host.memory.write_array(host.pages.plane_address(frame, plane), rows)

    def poison(self, position):
        """Write NaN and infinity patterns into one row of both planes."""
        host = self.bench.host
        frame = self.frames[position // self.config.page]
        offset = (position % self.config.page) * self.config.head_dim * 2
        for plane in (0, 1):
            host.memory.write_array(host.pages.plane_address(frame, plane) + offset, np.resize(POISON, self.config.head_dim))


async def start_top_positions(dut, seed):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(seed)
    head_dim = head_dim_for_build(128)
    slots = {
        0: SlotConfig(head_dim=head_dim, group=4, page=16),
        1: SlotConfig(head_dim=head_dim, group=4, page=16, causal=True),
        2: SlotConfig(head_dim=head_dim, group=1, page=64, window=TOP_POSITION),
        3: SlotConfig(head_dim=head_dim, group=4, page=64, causal=True, window=40),
        4: SlotConfig(head_dim=head_dim, group=1, page=64, causal=True),
    }
    for slot, config in slots.items():
        await bench.program_slot(slot, config)

    # Map blocks near 2^32 / P, their table entries past a carry into address bit 32, and poison token 2^32 - 1
    short = SparseContext(bench, 0x0101, slots[0], bt_addr=0x2_C000_0000)
    wide = SparseContext(bench, 0x0102, slots[2], bt_addr=0x4_F000_0000)
    short.fill(TOP_POSITION - 300, TOP_POSITION + 1, rng)
    short.fill(LOW_ALIAS, LOW_ALIAS + 8 * 16, rng)
    wide.fill(TOP_POSITION - 400, TOP_POSITION + 1, rng)
    short.poison(TOP_POSITION)
    wide.poison(TOP_POSITION)
    progress(f"blocks 0x{min(short.frames):x} to 0x{max(short.frames):x} of P=16 and 0x{min(wide.frames):x} to 0x{max(wide.frames):x} of P=64 mapped")
    return env, bench, rng, short, wide


async def append_and_read(bench, wide, rng, end):
    """Append 16 rows that end at end - 1 on ring 0, then read them back behind it."""
    head_dim = wide.config.head_dim
    new_k = to_bf16_bits(rng.standard_normal((16, head_dim)))
    new_v = to_bf16_bits(rng.standard_normal((16, head_dim)))
    for position in range(end - 16, end):
        wide.poison(position)
    descriptor = bench.host.attention_job(wide, 4, bench.query(rng, 4, 16), end - 200, end, end - 16, new_k, new_v)
    append = await bench.submit(0, descriptor, label=f"P=64 appends 0x{end - 16:x} to 0x{end - 1:x}")
    bench.expect_status(append, Status.SUCCESS)
    await bench.submit(0, job_at(bench, wide, 4, rng, 16, end - 40, end, end - 16), label=f"P=64 reads the rows appended below 0x{end:x}")
    return new_k, new_v


@cocotb.test()
async def positions_near_the_top_of_the_field(dut):
    env, bench, rng, short, wide = await start_top_positions(dut, 605)

    # End the ranges where the last block starts, with query and window sums past 2^32
    top = TOP_POSITION
    last16 = TOP_POSITION + 1 - 16
    last64 = TOP_POSITION + 1 - 64
    jobs = [
        (0, job_at(bench, short, 0, rng, 1, last16 - 40, last16, last16 - 1), "P=16 40 tokens below the last block"),
        (1, job_at(bench, short, 0, rng, 1, LOW_ALIAS, LOW_ALIAS + 128, LOW_ALIAS + 127), "P=16 blocks 0xf8 to 0xff"),
        (2, job_at(bench, short, 0, rng, 16, last16 - 1, last16, last16 - 16), "P=16 single token 2^32 - 17"),
        (3, job_at(bench, short, 0, rng, 16, top, top, top), "P=16 empty range at 2^32 - 1"),
        (0, job_at(bench, short, 1, rng, 16, last16 - 100, last16, top - 8), "P=16 causal, query positions 2^32 - 9 to 2^32 + 6"),
        (1, job_at(bench, short, 1, rng, 16, last16 - 100, last16, last16 - 10), "P=16 causal, query positions from 2^32 - 26"),
        (2, job_at(bench, short, 0, rng, 1, LOW_ALIAS + 3, LOW_ALIAS + 126, LOW_ALIAS), "P=16 blocks 0xf8 to 0xff again"),
        (3, job_at(bench, wide, 2, rng, 16, last64 - 200, last64, top - 16), "P=64 window 2^32 - 1, query positions to 2^32 - 2"),
        (0, job_at(bench, wide, 2, rng, 16, last64 - 200, last64, top - 5), "P=64 window 2^32 - 1, query positions to 2^32 + 9"),
        (1, job_at(bench, wide, 3, rng, 16, last64 - 200, last64, last64 - 30), "P=64 causal window 40 from 2^32 - 94"),
        (2, job_at(bench, wide, 3, rng, 16, last64 - 200, last64, top - 3), "P=64 causal window 40, query positions past 2^32"),
    ]
    await submit_all(bench, jobs, rng, max_gap=200)
    await bench.wait()
    progress(f"{len(jobs)} jobs below the last blocks by cycle {env.cycle}")

    # Append just below the last block, then reject an append past 2^32 and a reversed range
    await append_and_read(bench, wide, rng, last64)
    new_k, new_v = (to_bf16_bits(rng.standard_normal((16, wide.config.head_dim))) for _ in range(2))
    beyond = bench.host.attention_job(wide, 4, bench.query(rng, 4, 16), top - 200, top, top - 15, new_k, new_v)
    beyond_job = await bench.submit(1, beyond, label="P=64 appends 2^32 - 16 to 2^32 - 1, one past the end")
    bench.expect_status(beyond_job, Status.BAD_DESCRIPTOR)
    reversed_job = await bench.submit(2, job_at(bench, wide, 4, rng, 1, top, top - 1, top - 1), label="P=64 start 2^32 - 1 above end 2^32 - 2")
    bench.expect_status(reversed_job, Status.BAD_DESCRIPTOR)
    await bench.wait()
    progress(f"appends and rejected descriptors done by cycle {env.cycle}")
    final_check(bench, [], "positions near the top of the field")
    await env.finish()


@cocotb.test()
async def last_block_of_the_field(dut):
    env, bench, rng, short, wide = await start_top_positions(dut, 606)

    # Read the blocks that hold token 2^32 - 1, whose end is 2^32
    top = TOP_POSITION
    jobs = [
        (0, job_at(bench, short, 0, rng, 1, top - 10, top, top - 1), "P=16 [2^32 - 11, 2^32 - 1)"),
        (1, job_at(bench, short, 0, rng, 16, top - 1, top, top - 16), "P=16 single token 2^32 - 2"),
        (2, job_at(bench, short, 1, rng, 16, top - 100, top, top - 8), "P=16 causal over [2^32 - 101, 2^32 - 1), query positions past 2^32"),
        (3, job_at(bench, wide, 2, rng, 16, top - 300, top, top - 5), "P=64 window 2^32 - 1 over [2^32 - 301, 2^32 - 1)"),
    ]
    await submit_all(bench, jobs, rng, max_gap=200)
    await bench.wait()
    progress(f"{len(jobs)} jobs in the last blocks by cycle {env.cycle}")
    await append_and_read(bench, wide, rng, top)
    await bench.wait()
    progress(f"append of the rows up to 2^32 - 2 done by cycle {env.cycle}")
    final_check(bench, [], "last block of the field")
    await env.finish()


# Sequence, layer, KV head and tag at their field maxima


@cocotb.test()
async def fields_at_their_maxima(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(606)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(7, config)

    # Build contexts that differ only in the top bit of a field, so that they share every cache set
    keys = [
        (FIELD_SEQUENCE, FIELD_LAYER, FIELD_KV_HEAD),
        (FIELD_SEQUENCE >> 1, FIELD_LAYER, FIELD_KV_HEAD),
        (FIELD_SEQUENCE, FIELD_LAYER >> 1, FIELD_KV_HEAD),
        (FIELD_SEQUENCE, FIELD_LAYER, FIELD_KV_HEAD >> 1),
        (FIELD_SEQUENCE >> 1, FIELD_LAYER >> 1, FIELD_KV_HEAD >> 1),
    ]
    contexts = []
    for sequence, layer, kv_head in keys:
        seq = bench.host.new_sequence(sequence, config, layer=layer, kv_head=kv_head, max_tokens=256)
        bench.host.fill_random(seq, 200, rng)
        contexts.append(seq)
    progress(f"{len(contexts)} contexts keyed {[f'{s:04x}/{l:02x}/{k:02x}' for s, l, k in keys]}")

    # Interleave the contexts, with the largest and smallest tags
    tags = [FIELD_TAG, 0, FIELD_TAG - 1, 1]
    jobs = []
    for turn in range(4):
        for number, seq in enumerate(contexts):
            start = int(rng.integers(0, 100))
            tag = tags[(turn + number) % len(tags)]
            descriptor = job_at(bench, seq, 7, rng, 1, start, 200, 199, tag=tag)
            jobs.append((3 - number % 2, descriptor, f"context {seq.sequence:04x}/{seq.layer:02x}/{seq.kv_head:02x} turn {turn} tag 0x{tag:04x}"))
    await submit_all(bench, jobs, rng, max_gap=150)
    await bench.wait()
    progress(f"{len(jobs)} interleaved jobs done by cycle {env.cycle}")

    # Move block 0 of the top context and invalidate sequence 0xffff, then read every context again
    migration = Migration(bench, contexts[0], 0, queue=3)
    await migration.start()
    await service_until(bench, lambda: migration.done, step=migration.advance, what="the migration of block 0")
    progress(f"block 0 of sequence 0xffff moved from frame {migration.old} to {migration.new} by cycle {env.cycle}")
    jobs = [(3, job_at(bench, seq, 7, rng, 1, 0, 200, 199, tag=FIELD_TAG), f"context {seq.sequence:04x}/{seq.layer:02x}/{seq.kv_head:02x} after the move") for seq in contexts]
    await submit_all(bench, jobs, rng, max_gap=100)

    # Fail a job with the largest tag on ring 3
    broken = bench.host.new_sequence(FIELD_SEQUENCE, config, layer=0x80, kv_head=FIELD_KV_HEAD, max_tokens=64)
    bench.host.fill_random(broken, 48, rng)
    broken.entries[2].valid = False
    bench.host.write_entry(broken, 2)
    failing = await bench.submit(3, job_at(bench, broken, 7, rng, 1, 0, 48, 47, tag=FIELD_TAG), label="tag 0xffff through an invalid entry")
    bench.expect_status(failing, Status.INVALID_TRANSLATION)
    await bench.wait()

    # Check that ERR_INFO and ERR_TAG name the failed record
    problems = list(migration.problems())
    info = await env.apb.read(REG_ERR_INFO)
    tag = await env.apb.read(REG_ERR_TAG)
    expected_info = int(Status.INVALID_TRANSLATION) | (3 << 8)
    expected_tag = FIELD_TAG | (failing.index << 16)
    if info != expected_info or tag != expected_tag:
        problems.append(f"ERR_INFO 0x{info:x} and ERR_TAG 0x{tag:x} after {failing.record}, expected 0x{expected_info:x} and 0x{expected_tag:x}")
    progress(f"ERR_INFO 0x{info:x}, ERR_TAG 0x{tag:x} by cycle {env.cycle}")
    final_check(bench, problems, "fields at their maxima")
    await env.finish()


# Addresses at the top of the 64-bit space


def relocated(bench, descriptor, **addresses):
    """The descriptor with some of its buffers moved, their contents copied."""
    config = bench.host.slots[descriptor.slot]
    rows = config.group * descriptor.qtok
    sizes = {"q_addr": 2 * rows * config.head_dim, "new_addr": 4 * descriptor.new_rows * config.head_dim}
    for name, address in addresses.items():
        if name in sizes:
            bench.host.memory.write(address, bench.host.memory.read(getattr(descriptor, name), sizes[name]))
    return dataclasses.replace(descriptor, **addresses)


async def move_ring(bench, queue, base):
    """Point an empty ring at a new base."""
    await bench.env.apb.write(ring_register(queue, RING_BASE_LO), base & 0xFFFFFFFF)
    await bench.env.apb.write(ring_register(queue, RING_BASE_HI), base >> 32)
    bench.host.rings[queue] = base


@cocotb.test()
async def addresses_at_the_top(dut):
    env = await TopEnv(dut).start()
    frame_shift = frame_shift_for([WIDEST])
    kv_base = TOP_ADDRESS - (1 << (32 + frame_shift))
    bench = TrackedBench(env, frame_shift=frame_shift, kv_base=kv_base, buffer_base=TOP_ADDRESS - (1 << 32), buffer_size=1 << 28)
    await bench.setup()
    rng = np.random.default_rng(607)
    head_dim = head_dim_for_build(256)
    config = SlotConfig(head_dim=head_dim, group=8, page=64, causal=True)
    await bench.program_slot(0, config)

    # Give a context frame 0xffffffff as its last page, so that its V plane ends at 2^64
    bench.host.pages.free_frames = [TOP_POSITION, TOP_POSITION - 4, TOP_POSITION - 3, TOP_POSITION - 2, TOP_POSITION - 1]
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 5 * 64 - 6, rng)
    bench.poison_rows(seq, seq.length, 5 * 64)
    progress(f"KV_BASE 0x{kv_base:x}, frames {[hex(entry.page) for entry in seq.entries]}")
    jobs = [
        (0, job_at(bench, seq, 0, rng, 4, 0, seq.length, seq.length - 4), "whole context, last page in frame 0xffffffff"),
        (1, job_at(bench, seq, 0, rng, 1, seq.length - 1, seq.length, seq.length - 1), "last token of frame 0xffffffff"),
    ]
    await submit_all(bench, jobs, rng)
    grow = bench.appending(seq, 0, rng, 6, qtok=6)
    await bench.submit(1, grow, label="append the last six rows of frame 0xffffffff")
    await bench.wait()
    progress(f"frame 0xffffffff read and written by cycle {env.cycle}")

    # Move ring 0 so that its last entry ends at 2^64
    await move_ring(bench, 0, TOP_ADDRESS - 16 * DESCRIPTOR_BYTES)
    progress(f"ring 0 moved to 0x{bench.host.rings[0]:x} at index {bench.host.tails[0]}")

    # Fill a context in low frames for the jobs that follow, 16 rows each
    bench.host.pages.free_frames = list(range(0xFFFF_8000, 0xFFFF_8010))
    context = bench.host.new_sequence(2, config, max_tokens=128)
    bench.host.fill_random(context, 100, rng)
    rows = config.group * 2
    rows_bytes = rows * head_dim * 2
    top_jobs = [
        ("LSE ends at 2^64", job_at(bench, context, 0, rng, 2, 36, 100, 90), {"lse_addr": TOP_ADDRESS - 4 * rows, "out_addr": TOP_ADDRESS - 2 * rows_bytes}),
        ("output rows end at 2^64", job_at(bench, context, 0, rng, 2, 10, 70, 60), {"out_addr": TOP_ADDRESS - rows_bytes}),
        ("Q rows end at 2^64", job_at(bench, context, 0, rng, 2, 40, 64, 56), {"q_addr": TOP_ADDRESS - rows_bytes, "out_addr": TOP_ADDRESS - 2 * rows_bytes}),
    ]
    grow = bench.appending(context, 0, rng, 16, qtok=2, start=64)
    top_jobs.append(("new rows end at 2^64", grow, {"new_addr": TOP_ADDRESS - 4 * 16 * head_dim, "out_addr": TOP_ADDRESS - 2 * rows_bytes}))

    # Run one job at a time with one buffer ending at 2^64, with invalidations between them to carry ring 0 over its top entry
    async def run_at_top(label, descriptor, addresses, fillers=2):
        for _ in range(fillers):
            filler_job = await bench.submit(0, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=0x7000), label="invalidation of an unused sequence")

        # Wait for the fillers first, because the buffers moved to the top overlap the top entries of ring 0
        await bench.wait(jobs=[filler_job])
        job = await bench.submit(0, relocated(bench, descriptor, **addresses), label=label)
        await bench.wait(jobs=[job])
        progress(f"{label}: index {job.index} of ring 0, {job.record.status_name.lower()} by cycle {env.cycle}")

    for label, descriptor, addresses in top_jobs:
        await run_at_top(label, descriptor, addresses)

    await run_at_top("descriptor in the top entry of ring 0", job_at(bench, context, 0, rng, 2, 90, 116, 114), {})
    await run_at_top("first descriptor after the wrap of ring 0", job_at(bench, context, 0, rng, 2, 0, 116, 114), {}, fillers=1)

    # Move ring 0 down again once it is empty, then give a context a table line that ends at 2^64
    await bench.wait()
    await move_ring(bench, 0, bench.host.buffers.alloc(16 * DESCRIPTOR_BYTES))
    table = bench.host.new_sequence(3, config, max_tokens=128)
    table.bt_addr = TOP_ADDRESS - 64
    bench.host.memory.write(table.bt_addr, bytes(64))
    bench.host.fill_random(table, 128, rng)
    await run_at_top("block table ends at 2^64", job_at(bench, table, 0, rng, 2, 50, 128, 126), {}, fillers=1)
    await bench.wait()
    final_check(bench, [], "addresses at the top")
    await env.finish()


@cocotb.test()
async def frame_shift_at_its_maximum(dut):
    env = await TopEnv(dut).start()
    bench = TrackedBench(env, frame_shift=63, kv_base=0, frame_count=2)
    bench.host.pages.free_frames = [1, 0]
    await bench.setup()
    rng = np.random.default_rng(612)
    config = SlotConfig(head_dim=head_dim_for_build(256), group=8, page=64, causal=True)
    await bench.program_slot(0, config)

    # Place frames 0 and 1 at 0 and 2^63, each V plane 2^62 above its K plane
    seq = bench.host.new_sequence(1, config, max_tokens=128)
    bench.host.fill_random(seq, 112, rng)
    planes = [hex(bench.host.pages.plane_address(entry.page, plane)) for entry in seq.entries for plane in (0, 1)]
    progress(f"FRAME_SHIFT 63, planes at {planes}")
    jobs = [
        (0, job_at(bench, seq, 0, rng, 2, 0, 112, 110), "whole context over both frames"),
        (1, job_at(bench, seq, 0, rng, 8, 60, 70, 62), "tokens 60 to 69 across the frame edge"),
    ]
    await submit_all(bench, jobs, rng)
    grow = bench.appending(seq, 0, rng, 16, qtok=4, start=64)
    await bench.submit(2, grow, label="append 112 to 127 into frame 1")
    await bench.wait()
    progress(f"{len(bench.jobs)} records by cycle {env.cycle}")
    final_check(bench, [], "frame shift at its maximum")
    await env.finish()


# Smallest rings


@cocotb.test()
async def smallest_rings(dut):
    env = await TopEnv(dut).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([WIDEST]))
    await bench.setup(ring_log2=1, cring_log2=1)
    rng = np.random.default_rng(608)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)

    # Write SIZE 0 to ring 1, which acts as 1
    await env.apb.write(ring_register(1, RING_SIZE), 0)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 60, rng)
    progress("four rings of two entries (ring 1 with SIZE 0) and a completion ring of two")

    # Interleave attention and invalidation on every ring, each ring wrapping many times
    rounds = 12
    jobs = []
    for turn in range(rounds):
        for queue in range(RING_COUNT):
            if rng.random() < 0.25:
                descriptor = InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence if rng.random() < 0.5 else None)
                label = f"ring {queue} turn {turn} invalidation"
            else:
                start = int(rng.integers(0, 50))
                descriptor = job_at(bench, seq, 0, rng, 1, start, 60, 59)
                label = f"ring {queue} turn {turn} attention over [{start}, 60)"
            jobs.append((queue, descriptor, label))
    submitted = await submit_all(bench, jobs, rng, max_gap=60)
    await bench.wait()

    # Check that ring indices alternate and that CRING_TAIL has come round to the host index
    problems = []
    for queue in range(RING_COUNT):
        indices = [job.index for job in submitted if job.queue == queue]
        records = [job.record.ring_index for job in submitted if job.queue == queue]
        if indices != [number % 2 for number in range(len(indices))] or records != indices:
            problems.append(f"ring {queue}: indices {indices}, record ring indices {records}")
        head = await env.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF
        if head != bench.host.tails[queue]:
            problems.append(f"ring {queue}: HEAD {head} after every record, TAIL {bench.host.tails[queue]}")
    tail = await env.apb.read(REG_CRING_TAIL) & 0xFFFF
    if tail != bench.host.cring_head:
        problems.append(f"CRING_TAIL {tail}, host index {bench.host.cring_head}")
    done = await env.apb.read(REG_JOBS_DONE)
    if done != len(submitted):
        problems.append(f"JOBS_DONE {done} after {len(submitted)} descriptors")
    progress(f"{len(submitted)} descriptors through rings of two by cycle {env.cycle}, {len(bench.host.records)} records")
    final_check(bench, problems, "smallest rings")
    await env.finish()


# Largest rings


async def start_largest(dut):
    env = await TopEnv(dut, read_config=FAST_READS).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([WIDEST]))
    await bench.setup(ring_log2=LARGEST_RING_LOG2, cring_log2=LARGEST_RING_LOG2)
    bench.log.setLevel("WARNING")
    bench.host.log.setLevel("WARNING")
    return env, bench


async def take_records(bench, count, timeout_cycles, every=2_000):
    """Poll CRING_TAIL until count records have been read, without a pass over every job per record."""
    deadline = bench.env.cycle + timeout_cycles
    reported = 0
    while len(bench.host.records) < count:
        assert bench.env.cycle < deadline, f"{len(bench.host.records)} of {count} records after {timeout_cycles} cycles ({bench.env.describe()})"
        await bench.env.cycles(every)
        await bench.collect()
        if len(bench.host.records) >= reported + 8192:
            reported = len(bench.host.records)
            progress(f"{reported} of {count} records by cycle {bench.env.cycle}")


def filler(bench, number, rng):
    """A short descriptor: mostly unknown opcodes, some invalidations."""
    tag = ((number >> 16) << 15 | (number & 0x7FFF)) & 0xFFFF
    if rng.random() < 0.1:
        return InvalidateDescriptor(tag=tag)
    return raw_descriptor(0x80 | int(rng.integers(0, 0x7F)), tag)


async def pour(bench, queue, count, rng, first, jobs):
    """Place count short descriptors, ring the doorbell every 4,096 and take records as they come."""
    host = bench.host
    placed = 0
    while placed < count:
        await host.refresh_head(queue)
        room = host.ring_size[queue] - 1 - host.announced(queue)
        if room == 0:
            await bench.env.cycles(500)
            await bench.collect()
            continue
        step = min(room, count - placed, 4096)
        for _ in range(step):
            number = first + placed
            jobs.append(bench.place(queue, filler(bench, number, rng), label=f"filler {number}"))
            placed += 1
        await host.doorbell(queue)
        await bench.collect()


@cocotb.test()
async def largest_rings(dut):
    env, bench = await start_largest(dut)
    rng = np.random.default_rng(609)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 40, rng)

    # Write SIZE 31 to ring 1, which acts as 16
    await env.apb.write(ring_register(1, RING_SIZE), 31)
    progress("rings 0 and 1 of 65,536 entries (ring 1 with SIZE 31), completion ring of 65,536")

    # Fill both rings far past the smaller sizes, an attention job last
    jobs = []
    for queue in (0, 1):
        await pour(bench, queue, 600, rng, queue * 1000, jobs)
        jobs.append(await bench.submit(queue, job_at(bench, seq, 0, rng, 1, 0, 40, 39), label=f"ring {queue} attention at index 600"))
    await bench.wait(timeout_cycles=200_000)
    problems = []
    for queue in (0, 1):
        head = await env.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF
        if head != 601:
            problems.append(f"ring {queue}: HEAD {head} after 601 descriptors")
    tail = await env.apb.read(REG_CRING_TAIL) & 0xFFFF
    if tail != len(jobs):
        problems.append(f"CRING_TAIL {tail} after {len(jobs)} records")
    progress(f"{len(jobs)} descriptors by cycle {env.cycle}, CRING_TAIL {tail}")
    final_check(bench, problems, "largest rings")
    await env.finish()


@cocotb.test()
async def largest_rings_wrap(dut):
    env, bench = await start_largest(dut)
    rng = np.random.default_rng(610)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 40, rng)
    jobs = []
    total = LARGEST_RING + 300
    placed = 0
    while placed < total:
        count = min(8192, total - placed)
        await pour(bench, 0, count, rng, placed, jobs)
        placed += count
        jobs.append(await bench.submit(0, job_at(bench, seq, 0, rng, 1, 0, 40, 39), label=f"attention after {placed} fillers"))
        progress(f"{len(jobs)} descriptors announced by cycle {env.cycle}, {len(bench.host.records)} records")
    await take_records(bench, len(jobs), timeout_cycles=20 * total + 200_000)
    await bench.wait(timeout_cycles=10_000)
    tail = await env.apb.read(REG_CRING_TAIL) & 0xFFFF
    problems = []
    if tail != len(jobs) % LARGEST_RING:
        problems.append(f"CRING_TAIL {tail} after {len(jobs)} records")
    progress(f"{len(jobs)} descriptors through rings of 65,536 by cycle {env.cycle}, CRING_TAIL {tail}")
    final_check(bench, problems, "largest rings with a wrap")
    await env.finish()


def shape_cases(regress):
    names = [name for name in cocotb_tests(__file__) if (name in REGRESS_ONLY) == regress]
    builds = os.environ.get("SK_REGRESS_BUILDS", "default small").split() if regress else case_builds()
    return [pytest.param(named_build(build), name, id=f"{build}-{name}") for build in builds for name in names]


@pytest.mark.sim
@pytest.mark.parametrize("config, case", shape_cases(regress=False))
def test_shape_limits(config, case):
    run_cocotb("test_shape_limits", config, testcase=case)


# Collect the long cases only for make regress
if int(os.environ.get("SK_REGRESS_SEEDS", "0")):

    @pytest.mark.sim
    @pytest.mark.parametrize("config, case", shape_cases(regress=True))
    def test_shape_limits_regress(config, case):
        run_cocotb("test_shape_limits", config, testcase=case)
