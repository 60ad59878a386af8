"""Invalidation fences under load"""

import os

import cocotb
import numpy as np
import pytest
from helpers_ext import (
    FenceCheck,
    Migration,
    MigrationQueue,
    fence_counters,
    final_check,
    frame_span,
    head_dim_for_build,
    kv_reads_of_frame,
    plane_lines,
    poison_frame,
    poll_until,
    service_until,
    start_bench,
    traffic,
)
from sk_model import codec

from sk_tb.axi_mem import WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, KV_READ_IDS, figure, targets_apply
from sk_tb.env import streaming_read_config
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    IRQ_DRAINED_SHIFT,
    LINE_BYTES,
    REG_CTRL,
    REG_IRQ_STATUS,
    RING_CTRL_DRAIN,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    PageFormat,
    SlotConfig,
    Status,
    bf16_bits_to_f64,
    to_e4m3_bits,
)
from sk_tb.runner import DEFAULT_BUILD, plusarg_int, run_cocotb, sim_cases

SLOW_WRITES = 1500
HELD_WRITES = 1200
LINE_DELAY = 400
STALE_OFFSETS = (0, 1, 2, 6, 20)
SLOW_KV = 300
OVERLAP_DELAY = 800
TARGET_RING = 2
TARGET_CONCURRENT = 4
TARGET_STRIDES = (4, 2)
SHORT_CONTEXT = 160
FULL_CONTEXT = 1024


def invalidate(bench, sequence=None):
    return InvalidateDescriptor(tag=bench.host.take_tag(), sequence=sequence)


def invalidate_label(sequence):
    return "invalidate all" if sequence is None else f"invalidate sequence {sequence}"


async def wait_jobs(bench, jobs, what="the records", timeout_cycles=400_000):
    await service_until(bench, lambda: all(job.record is not None for job in jobs), timeout_cycles=timeout_cycles, what=what)


def phase(bench, text):
    print(f"phase: {text} (cycle {bench.env.cycle})", flush=True)
    bench.log.info("phase: %s", text)


def copy_block(bench, seq, block, target):
    lines = plane_lines(seq)
    return CopyDescriptor(tag=bench.host.take_tag(), src_page=seq.entries[block].page, dst_page=target, k_lines=lines, v_lines=lines)


def frame_after(bench, frame, bound, label):
    """Transactions on a freed frame that end at or after the record issue of the invalidation that freed it."""
    start, end = frame_span(bench, frame)
    return [f"{txn} touches frame {frame} ({label}) at or after cycle {bound}" for txn in traffic(bench, start, end) if txn.done_cycle is None or txn.done_cycle >= bound]


def write_block(bench, seq, block, frame, k_rows, v_rows):
    """Write the K and V rows of one block into the planes of a frame."""
    for plane, rows in ((0, k_rows), (1, v_rows)):
        bench.host.memory.write(bench.host.pages.plane_address(frame, plane), np.ascontiguousarray(rows).tobytes())


def block_rows(seq, block):
    first = block * seq.page
    return seq.k_bits[first : first + seq.page], seq.v_bits[first : first + seq.page]


def same_outputs(bench, reference, other, rows, head_dim):
    out_ref, lse_ref = bench.host.job_outputs(reference.descriptor, rows, head_dim)
    out, lse = bench.host.job_outputs(other.descriptor, rows, head_dim)
    if np.array_equal(out_ref, out) and np.array_equal(lse_ref.view(np.uint32), lse.view(np.uint32)):
        return []
    return [f"{other.label}: outputs differ from {reference.label}"]


@cocotb.test()
async def invalidations_back_to_back(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(501)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    seqs = [bench.host.new_sequence(number, config) for number in (1, 2, 3, 4)]
    for seq in seqs:
        bench.host.fill_random(seq, 256, rng)
    stale = stale_rewrites(bench)
    problems = []
    fences = []
    largest = 0

    for round_number in range(2):
        # Retire a table whose ID is reused below, and copy blocks of three sequences
        phase(bench, f"round {round_number}: retire a table and copy three blocks")
        reused = 60 + round_number
        retired = bench.host.new_sequence(reused, config)
        bench.host.fill_random(retired, 100, rng)
        waits = [await bench.submit(2, bench.attention(retired, 0, rng, qtok=2, start=0, end=retired.length, qpos0=retired.length - 2), label=f"round {round_number}: sequence {reused} on its first table")]
        moved = []
        for seq in (seqs[round_number], seqs[(round_number + 1) % 4], seqs[(round_number + 2) % 4]):
            block = int(rng.integers(0, len(seq.entries)))
            target = bench.host.pages.alloc()
            waits.append(await bench.submit(2 + len(moved) % 2, copy_block(bench, seq, block, target), label=f"round {round_number}: copy of sequence {seq.sequence} block {block}"))
            moved.append((seq, block, seq.entries[block].page, target))
        await wait_jobs(bench, waits, "the copies and the retired table")
        fresh = bench.host.new_sequence(reused, config)
        bench.host.fill_random(fresh, 100, rng)

        # Load rings 0 and 1, with slow KV reads in the middle round so that the fences overlap
        phase(bench, f"round {round_number}: load on rings 0 and 1")
        delays = []
        if round_number == 1:
            for seq in seqs:
                for entry in seq.entries:
                    start, end = frame_span(bench, entry.page)
                    delays.append(env.mem.add_delay(start, end - start, OVERLAP_DELAY, write=False))
        load = []
        for number, seq in enumerate(seqs):
            start = int(rng.integers(0, 64))
            load.append(await bench.submit(number // 2, bench.attention(seq, 0, rng, qtok=2, start=start, end=seq.length, qpos0=seq.length - 2), label=f"round {round_number}: sequence {seq.sequence} job"))
        await bench.wait_dispatched(load[0])
        await env.cycles(int(rng.integers(200, 800)))

        # Rewrite the entries, then queue invalidations on two rings and a job behind one of them
        phase(bench, f"round {round_number}: {len(moved)} entries rewritten, invalidations back to back")
        for seq, block, _, target in moved:
            seq.entries[block].page = target
            bench.host.write_entry(seq, block)
        targets = [moved[0][0].sequence, None, reused, moved[1][0].sequence, "job", 99, moved[2][0].sequence, None]
        batch = []
        behind = None
        for number, sequence in enumerate(targets):
            queue = 2 + number % 2
            if sequence == "job":
                behind = await bench.submit(queue, bench.attention(fresh, 0, rng, qtok=2, start=0, end=fresh.length, qpos0=fresh.length - 2), label=f"round {round_number}: sequence {reused} on its new table")
                continue
            batch.append((sequence, await bench.submit(queue, invalidate(bench, sequence), label=f"round {round_number}: {invalidate_label(sequence)} ({number})")))
        await wait_jobs(bench, [job for _, job in batch] + [behind], "the invalidations")
        for delay in delays:
            env.mem.delays.remove(delay)
        last, most = await fence_counters(bench)

        # Check each fence, then free the old frames after the first fence that covers them
        checks = {job.label: FenceCheck(bench, job) for _, job in batch}
        for check in checks.values():
            problems += check.problems
            fences.append(check.window)
        frees = [(seq.sequence, old, f"sequence {seq.sequence} block {block}") for seq, block, old, _ in moved]
        frees += [(reused, entry.page, f"first table of sequence {reused}") for entry in retired.entries]
        for sequence, old, label in frees:
            bound = min(checks[job.label].record_issue for target, job in batch if target in (None, sequence))
            problems += frame_after(bench, old, bound, label)
            poison_frame(bench, old)
        order = [job.label for _, job in sorted(batch, key=lambda pair: pair[1].seen_cycle)]
        bench.log.info("round %d: records seen in order %s", round_number, order)

        # Check the fence counters against the windows of the batch
        if last > max(checks[label].window for label in checks):
            problems.append(f"round {round_number}: FENCE_LAST {last} exceeds every window of the batch")
        if most < max(last, largest):
            problems.append(f"round {round_number}: FENCE_MAX {most} below FENCE_LAST {last} or an earlier FENCE_MAX {largest}")
        largest = most
        busy = [job.label for job in load if job.record is None or job.seen_cycle > min(check.start for check in checks.values())]
        phase(bench, f"round {round_number}: FENCE_LAST {last}, FENCE_MAX {most}, {len(busy)} load jobs open at the first descriptor, {behind.label} {behind.record.status_name}")
        if not busy:
            problems.append(f"round {round_number}: every load job had completed before the invalidations arrived, so the case was not produced")

    # Read every sequence back over its new frames
    phase(bench, "read back every sequence")
    for number, seq in enumerate(seqs):
        await bench.submit(number % 2, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back sequence {seq.sequence}")
    await bench.wait()
    phase(bench, f"{len(stale.answered)} line reads returned the entry from before a rewrite")
    figure(bench.log, f"fence latency with seven invalidations queued on two rings under load: descriptor beat to record write {min(fences)} to {max(fences)} cycles")
    final_check(bench, problems, "invalidations back to back")
    await env.finish()


@cocotb.test()
async def job_right_behind_invalidation(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(511)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=1, page=16)
    await bench.program_slot(0, config)
    background = bench.host.new_sequence(90, config)
    bench.host.fill_random(background, 600, rng)
    problems = []

    for round_number, (every, loaded) in enumerate(((False, False), (True, False), (False, True), (True, True))):
        # Cache a long table, then give its ID a new table with other data
        sequence = 80 + round_number
        retired = bench.host.new_sequence(sequence, config)
        bench.host.fill_random(retired, 512, rng)
        await wait_jobs(bench, [await bench.submit(0, bench.attention(retired, 0, rng), label=f"round {round_number}: sequence {sequence} on its first table")])
        fresh = bench.host.new_sequence(sequence, config)
        bench.host.fill_random(fresh, 512, rng)
        if loaded:
            await bench.submit(1, bench.attention(background, 0, rng, qtok=8, start=0, end=background.length, qpos0=background.length - 8), label=f"round {round_number}: background job")
            await env.cycles(int(rng.integers(100, 400)))

        # Announce the invalidation and the job behind it with one doorbell
        target = None if every else sequence
        label = invalidate_label(target)
        phase(bench, f"round {round_number}: {label} and a job on the new table behind it{' under load' if loaded else ''}")
        fence = bench.place(0, invalidate(bench, target), label=f"round {round_number}: {label}")
        behind = await bench.submit(0, bench.attention(fresh, 0, rng, qtok=1, start=0, end=fresh.length, qpos0=fresh.length - 1), label=f"round {round_number}: sequence {sequence} on its new table, right behind {label}")
        await wait_jobs(bench, [fence, behind])
        check = FenceCheck(bench, fence)
        problems += check.problems
        for entry in retired.entries:
            problems += frame_after(bench, entry.page, check.record_issue, f"first table of sequence {sequence}")
            poison_frame(bench, entry.page)
        phase(bench, f"round {round_number}: {behind.label} {behind.record.status_name}")
    await bench.wait()
    final_check(bench, problems, "job right behind an invalidation")
    await env.finish()


@cocotb.test()
async def drain_with_fences_open(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(514)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    seqs = [bench.host.new_sequence(number, config) for number in (120, 121)]
    for seq in seqs:
        bench.host.fill_random(seq, 160, rng)
    problems = []
    bit = 1 << (IRQ_DRAINED_SHIFT + 2)

    for round_number in range(2):
        # Copy a block of each sequence, then load both with slow KV reads
        phase(bench, f"round {round_number}: slow jobs on rings 0 and 1, three invalidations on ring 2 and a drain")
        moved = []
        for seq in seqs:
            block = int(rng.integers(0, len(seq.entries)))
            target = bench.host.pages.alloc()
            copy = await bench.submit(3, copy_block(bench, seq, block, target), label=f"round {round_number}: copy of sequence {seq.sequence} block {block}")
            moved.append((seq, block, seq.entries[block].page, target, copy))
        await wait_jobs(bench, [copy for *_, copy in moved])
        delays = []
        for number, seq in enumerate(seqs):
            for entry in seq.entries:
                start, end = frame_span(bench, entry.page)
                delays.append(env.mem.add_delay(start, end - start, OVERLAP_DELAY, write=False))
            await bench.submit(number, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {round_number}: slow job of sequence {seq.sequence}")
        await env.cycles(int(rng.integers(300, 900)))

        # Rewrite, announce the invalidations together and request the drain at once
        for seq, block, _, target, _ in moved:
            seq.entries[block].page = target
            bench.host.write_entry(seq, block)
        targets = (seqs[0].sequence, None, seqs[1].sequence) if round_number == 0 else (None, seqs[1].sequence, seqs[0].sequence)
        fences = [bench.place(2, invalidate(bench, sequence), label=f"round {round_number}: {invalidate_label(sequence)} before the drain") for sequence in targets]
        await bench.host.doorbell(2)
        await bench.host.set_ring_control(2, RING_CTRL_DRAIN)
        deadline = env.cycle + 200_000
        while not await env.apb.read(REG_IRQ_STATUS) & bit:
            assert env.cycle < deadline, f"round {round_number}: DRAINED[2] not raised"
            await env.cycles(4)
        drained = env.cycle
        await wait_jobs(bench, fences)
        await bench.wait()
        for delay in delays:
            env.mem.delays.remove(delay)

        # Check the drain against the record writes, then the fences and the old frames
        checks = [FenceCheck(bench, fence) for fence in fences]
        last = max(check.record_done for check in checks)
        phase(bench, f"round {round_number}: DRAINED[2] seen at cycle {drained}, last invalidation record B at {last}, windows {[check.window for check in checks]}")
        if drained < max(check.record_issue for check in checks):
            problems.append(f"round {round_number}: DRAINED[2] seen at cycle {drained}, before the record write of an invalidation announced before the drain")
        for check in checks:
            problems += check.problems
        for seq, block, old, _, _ in moved:
            bound = min(check.record_issue for check, sequence in zip(checks, targets) if sequence in (None, seq.sequence))
            problems += frame_after(bench, old, bound, f"sequence {seq.sequence} block {block}")
            poison_frame(bench, old)
        await bench.host.set_ring_control(2, 0)

    # Read both sequences back
    for number, seq in enumerate(seqs):
        await bench.submit(number, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back sequence {seq.sequence}")
    await bench.wait()
    final_check(bench, problems, "drain with fences open")
    await env.finish()


@cocotb.test()
async def invalidation_across_lookahead(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(502)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(10, config)
    bench.host.fill_random(seq, 640, rng)
    other = bench.host.new_sequence(11, config)
    bench.host.fill_random(other, 400, rng)

    # Queue overlapping jobs whose ranges meet inside pages
    phase(bench, "queue six overlapping jobs of one sequence")
    jobs = []
    for number in range(6):
        start = 96 * number + 5
        end = min(start + 160, seq.length)
        jobs.append(await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=start, end=end, qpos0=end - 2), label=f"job {number} over [{start}, {end})"))
    await bench.submit(1, bench.attention(other, 0, rng, qtok=4, start=0, end=other.length, qpos0=other.length - 4), label="job of the other sequence")
    await bench.wait_dispatched(jobs[0])
    await poll_until(bench, lambda: kv_reads_of_frame(bench, seq.entries[0].page), what="the first KV read")

    # Move blocks ahead of the fetch, at the job boundaries and inside the ranges, with slow walks
    stale = stale_rewrites(bench)
    env.mem.add_delay(seq.bt_addr, seq.max_blocks * ENTRY_BYTES, LINE_DELAY, write=False)
    problems = []
    moves = []
    for number, block in enumerate((6, 12, 11, 18, 24, 30, 36)):
        await env.cycles(int(rng.integers(0, 250)))
        move = Migration(bench, seq, block, 2 + number % 2, every=number % 3 == 2)
        await move.start()
        await service_until(bench, lambda: move.done, step=move.advance, what=f"the move of block {block}")
        open_jobs = [job.label for job in jobs if job.record is None]
        phase(bench, f"block {block} moved from frame {move.old} to {move.new}, {len(open_jobs)} jobs still open")
        moves.append(move)
        problems += move.problems()
    await bench.wait()
    after = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label="job after the moves")
    await bench.wait()
    for move in moves:
        if not kv_reads_of_frame(bench, move.new, after=after.submitted):
            problems.append(f"{after.label} never read the new frame {move.new} of block {move.block}")
    phase(bench, f"{len(stale.answered)} line reads returned the entry from before a rewrite")
    windows = [move.fence.window for move in moves]
    figure(bench.log, f"fence latency with the fetch ahead across job boundaries: descriptor beat to record write {min(windows)} to {max(windows)} cycles")
    final_check(bench, problems, "invalidation across the lookahead")
    await env.finish()


async def release_later(env, cycles):
    await env.cycles(cycles)
    env.mem.release_writes()


@cocotb.test()
async def invalidation_under_slow_appends(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(503)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)
    problems = []

    for round_number, (how, every) in enumerate((("slow responses", False), ("held data", True), ("held responses", False))):
        seq = bench.host.new_sequence(20 + round_number, config)
        bench.host.fill_random(seq, 40, rng)

        # Copy block 0 ahead of the job
        target = bench.host.pages.alloc()
        copy = await bench.submit(1, copy_block(bench, seq, 0, target), label=f"round {round_number}: copy of block 0")
        await wait_jobs(bench, [copy])
        old = seq.entries[0].page

        # Append 16 rows across blocks 2 and 3 with slow writes
        phase(bench, f"round {round_number}: append across a page boundary with {how}")
        descriptor = bench.appending(seq, 0, rng, 16, qtok=2)
        delays = []
        if how == "slow responses":
            for block in (2, 3):
                start, end = frame_span(bench, seq.entries[block].page)
                delays.append(env.mem.add_delay(start, end - start, SLOW_WRITES, read=False, write=True))
        else:
            env.mem.hold_writes({APPEND_WRITE_ID}, data=how == "held data", responses=how == "held responses")
        job = await bench.submit(0, descriptor, label=f"round {round_number}: append of 16 rows with {how}")
        await poll_until(bench, lambda: [txn for txn in env.mem.w.log if txn.id == APPEND_WRITE_ID and txn.issue_cycle >= job.submitted], what="the first append write")
        await env.cycles(int(rng.integers(0, 40)))

        # Move block 0 and invalidate while the rows are outstanding
        seq.entries[0].page = target
        bench.host.write_entry(seq, 0)
        if how != "slow responses":
            cocotb.start_soon(release_later(env, HELD_WRITES))
        sequence = None if every else seq.sequence
        fence = await bench.submit(1, invalidate(bench, sequence), label=f"round {round_number}: {invalidate_label(sequence)} during the appends")
        await wait_jobs(bench, [job, fence])
        for delay in delays:
            env.mem.delays.remove(delay)
        check = FenceCheck(bench, fence)
        appends = bench.append_writes(seq, 40, 16)
        open_at_start = [txn for txn in appends if txn.issue_cycle <= check.start and (txn.done_cycle is None or txn.done_cycle > check.start)]
        bench.log.info("round %d: descriptor beat %d, record write %d, %d append bursts open at the descriptor, last append B at %s", round_number, check.start, check.record_issue, len(open_at_start), max((txn.done_cycle or 0) for txn in appends))
        if not open_at_start:
            problems.append(f"round {round_number}: no append write was open when the invalidation arrived, so the case was not produced")
        problems += check.problems + frame_after(bench, old, check.record_issue, f"block 0 of sequence {seq.sequence}")
        poison_frame(bench, old)

        # Read the sequence back with its rows and its moved block
        reader = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {round_number}: read back")
        await wait_jobs(bench, [reader])
    await bench.wait()
    final_check(bench, problems, "invalidation under slow appends")
    await env.finish()


@cocotb.test()
async def fence_with_many_bursts_open(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(509)
    config = SlotConfig(head_dim=head_dim_for_build(256), group=4, page=16)
    await bench.program_slot(0, config)
    problems = []

    for round_number, every in enumerate((True, False)):
        phase(bench, f"round {round_number}: two appending jobs with slow reads and slow write responses")
        seqs = []
        jobs = []
        delays = []
        for number in range(2):
            seq = bench.host.new_sequence(70 + 2 * round_number + number, config)
            bench.host.fill_random(seq, 60 + number, rng)
            descriptor = bench.appending(seq, 0, rng, 16, qtok=4)
            for entry in seq.entries:
                start, end = frame_span(bench, entry.page)
                delays.append(env.mem.add_delay(start, end - start, SLOW_WRITES, read=False, write=True))
                delays.append(env.mem.add_delay(start, end - start, SLOW_KV * 2, read=True, write=False))
            seqs.append(seq)
            jobs.append(await bench.submit(number, descriptor, label=f"round {round_number}: sequence {seq.sequence} appends 16 rows"))
        appends = lambda: [txn for txn in env.mem.w.log if txn.id == APPEND_WRITE_ID and txn.issue_cycle >= jobs[0].submitted]
        await poll_until(bench, lambda: len(appends()) >= 4, what="the append writes")
        await env.cycles(int(rng.integers(0, 60)))

        # Invalidate with every append write and many reads open
        sequence = None if every else seqs[1].sequence
        fence = await bench.submit(2, invalidate(bench, sequence), label=f"round {round_number}: {invalidate_label(sequence)} with bursts open")
        await wait_jobs(bench, jobs + [fence])
        for delay in delays:
            env.mem.delays.remove(delay)
        check = FenceCheck(bench, fence)
        opened = [txn for port in env.mem.ports for txn in port.log if txn.issue_cycle <= check.start and (txn.done_cycle is None or txn.done_cycle > check.start)]
        writes = [txn for txn in opened if txn.id == APPEND_WRITE_ID]
        phase(bench, f"round {round_number}: {len(opened)} bursts open at the descriptor beat, {len(writes)} of them append writes, record at {check.record_issue}")
        if not writes:
            problems.append(f"round {round_number}: no append write was open when the invalidation arrived, so the case was not produced")
        problems += check.problems

        # Read the rows back
        readers = [await bench.submit(number, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {round_number}: read back sequence {seq.sequence}") for number, seq in enumerate(seqs)]
        await wait_jobs(bench, readers)
    await bench.wait()
    final_check(bench, problems, "fence with many bursts open")
    await env.finish()


class StaleLines:
    """Answers chosen block-table line reads with the line as it stood when they were issued.

    A memory may return the data of a read issued before another master's
    write to the same line, so a walk in flight across a host rewrite can
    bring back the old entry.
    """

    def __init__(self, env):
        self.env = env
        self.lines = {}
        self.answered = []
        self.read_beat = env.memory.read_beat
        env.memory.read_beat = self.beat

    def mark(self, address):
        """Take a snapshot for every read of the line that has not returned data yet."""
        base = address & ~(LINE_BYTES - 1)
        marked = 0
        for txn in self.env.mem.r0.transactions(base, base + LINE_BYTES, ids={CONTROL_READ_ID}):
            if txn.first_cycle is None:
                self.lines.setdefault((id(txn), base), self.read_beat(base))
                marked += 1
        return marked

    def beat(self, address):
        burst = self.env.mem.r0._active
        if burst is not None and burst.txn.id == CONTROL_READ_ID:
            data = self.lines.get((id(burst.txn), address & ~(LINE_BYTES - 1)))
            if data is not None:
                self.answered.append(burst.txn)
                return data
        return self.read_beat(address)

    def close(self):
        self.env.memory.read_beat = self.read_beat


def stale_rewrites(bench):
    """Let every line read in flight across a host rewrite of an entry return the old line."""
    stale = StaleLines(bench.env)
    write_entry = bench.host.write_entry

    def rewrite(seq, block):
        stale.mark(seq.bt_addr + ENTRY_BYTES * block)
        write_entry(seq, block)

    bench.host.write_entry = rewrite
    return stale


class AfterLine:
    """Hold condition that keeps a read back until offset cycles after a given read has returned."""

    def __init__(self, txn, offset):
        self.txn = txn
        self.offset = offset

    def __call__(self, cycle):
        return self.txn.done_cycle is None or cycle < self.txn.done_cycle + self.offset


@cocotb.test()
async def stale_walk_cut_by_invalidation(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(504)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    lines = LINE_BYTES // ENTRY_BYTES
    problems = []
    gaps = []

    for number, offset in enumerate(STALE_OFFSETS):
        seq = bench.host.new_sequence(30 + number, config)
        bench.host.fill_random(seq, lines * config.page, rng)
        block = 3 + number % 4
        target = bench.host.pages.alloc()
        await wait_jobs(bench, [await bench.submit(2, copy_block(bench, seq, block, target), label=f"offset {offset}: copy of block {block}")])
        old = seq.entries[block].page

        # Start a cold walk of the line and let it fall behind
        stale = StaleLines(env)
        started = env.cycle
        slow_line = env.mem.add_delay(seq.bt_addr, LINE_BYTES, LINE_DELAY, write=False)
        walker = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"offset {offset}: cold job")
        joiner = await bench.submit(2, bench.attention(seq, 0, rng, qtok=1, start=config.page + 3, end=seq.length, qpos0=seq.length - 1), label=f"offset {offset}: second cold job on the same line")
        walks = lambda: [txn for txn in bench.reads_of(seq.bt_addr, LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= started]
        await poll_until(bench, walks, every=1, what="the line read")

        # Rewrite the entry under the walk, then invalidate right behind the line data
        marked = stale.mark(seq.bt_addr)
        seq.entries[block].page = target
        bench.host.write_entry(seq, block)
        sequence = None if number % 3 == 2 else seq.sequence
        slot_address = bench.host.rings[1] + DESCRIPTOR_BYTES * bench.host.tails[1]
        held = env.mem.add_delay(slot_address, DESCRIPTOR_BYTES, 0, write=False, hold=AfterLine(walks()[0], offset))
        fence = await bench.submit(1, invalidate(bench, sequence), label=f"offset {offset}: {invalidate_label(sequence)} after a stale walk")
        await wait_jobs(bench, [walker, joiner, fence])
        env.mem.delays.remove(slow_line)
        env.mem.delays.remove(held)
        stale.close()
        check = FenceCheck(bench, fence)
        line_done = walks()[0].done_cycle
        gaps.append(check.start - line_done)
        phase(bench, f"offset {offset}: {marked} line reads marked, {len(stale.answered)} answered stale, line data at {line_done}, descriptor beat at {check.start}, record at {check.record_issue}")
        if not stale.answered:
            problems.append(f"offset {offset}: no line read returned the old entry, so the case was not produced")
        problems += check.problems + frame_after(bench, old, check.record_issue, f"block {block} of sequence {seq.sequence}")
        poison_frame(bench, old)

        # Read the whole line again after the fence
        reader = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"offset {offset}: job after the fence")
        await wait_jobs(bench, [reader])
        if not kv_reads_of_frame(bench, target, after=reader.submitted):
            problems.append(f"{reader.label} never read the new frame {target} of block {block}")
    bench.log.info("descriptor beat minus line data, by offset: %s", dict(zip(STALE_OFFSETS, gaps)))
    await bench.wait()
    final_check(bench, problems, "stale walk cut by an invalidation")
    await env.finish()


@cocotb.test()
async def growth_under_stale_walk(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(513)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    stale = stale_rewrites(bench)
    problems = []

    for number, gap in enumerate((0, 60, 200)):
        seq = bench.host.new_sequence(110 + number, config)
        bench.host.fill_random(seq, 6 * config.page, rng)

        # Walk line 0 slowly while blocks 6 and 7 are still invalid
        started = env.cycle
        slow_line = env.mem.add_delay(seq.bt_addr, LINE_BYTES, 2 * LINE_DELAY, write=False)
        first = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {number}: cold job over blocks 0 to 5")
        walks = lambda: [txn for txn in bench.reads_of(seq.bt_addr, LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= started]
        await poll_until(bench, walks, every=1, what="the line read")

        # Grow the sequence into block 6 under the walk, then announce a job that needs it
        answered = len(stale.answered)
        bench.host.fill_random(seq, config.page, rng)
        await env.cycles(gap)
        second = await bench.submit(1, bench.attention(seq, 0, rng, qtok=2, start=5 * config.page, end=seq.length, qpos0=seq.length - 2), label=f"round {number}: job over blocks 5 and 6, {gap} cycles after the growth")
        await wait_jobs(bench, [first, second])
        env.mem.delays.remove(slow_line)
        reads = walks()
        phase(bench, f"round {number}: {len(reads)} line reads, {len(stale.answered) - answered} answered with the line from before the growth, {second.label} {second.record.status_name}")
    await bench.wait()
    final_check(bench, problems, "growth under a stale walk")
    await env.finish()


@cocotb.test()
async def walk_error_behind_invalidation(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(512)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    lines = LINE_BYTES // ENTRY_BYTES
    problems = []

    for number, (offset, whom) in enumerate(((0, "same"), (1, "other"), (2, "all"), (4, "same"))):
        seq = bench.host.new_sequence(100 + number, config)
        bench.host.fill_random(seq, lines * config.page, rng)

        # Fail the next read of the line and slow it down
        started = env.cycle
        slow_line = env.mem.add_delay(seq.bt_addr, LINE_BYTES, LINE_DELAY, write=False)
        error = env.mem.inject_error(seq.bt_addr, LINE_BYTES, write=False, ids={CONTROL_READ_ID}, bursts=1)
        walker = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {number}: cold job whose line read fails")
        walker.allowed = {Status.BUS_ERROR}
        walks = lambda: [txn for txn in bench.reads_of(seq.bt_addr, LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= started]
        await poll_until(bench, walks, every=1, what="the line read")

        # Let the invalidation's descriptor beat follow the error response
        sequence = {"same": seq.sequence, "other": 999, "all": None}[whom]
        slot_address = bench.host.rings[1] + DESCRIPTOR_BYTES * bench.host.tails[1]
        held = env.mem.add_delay(slot_address, DESCRIPTOR_BYTES, 0, write=False, hold=AfterLine(walks()[0], offset))
        fence = await bench.submit(1, invalidate(bench, sequence), label=f"round {number}: {invalidate_label(sequence)} {offset} cycles behind the error")
        await wait_jobs(bench, [walker, fence])
        env.mem.delays.remove(slow_line)
        env.mem.delays.remove(held)
        env.mem.remove_error(error)
        check = FenceCheck(bench, fence)
        problems += check.problems
        failed = walks()[0]
        phase(bench, f"round {number}: line data at {failed.done_cycle} with response {failed.resp}, descriptor beat at {check.start}, {walker.label} {walker.record.status_name}")
        if failed.resp == 0:
            problems.append(f"round {number}: the first line read did not fail, so the case was not produced")
        elif walker.record.status != Status.BUS_ERROR:
            problems.append(f"{walker.label}: {walker.record.status_name}, but its line read returned SLVERR, which makes it a bus error")

        # Walk the line again
        reader = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"round {number}: job after the error")
        await wait_jobs(bench, [reader])
    await bench.wait()
    final_check(bench, problems, "walk error behind an invalidation")
    await env.finish()


@cocotb.test()
async def sequence_fence_across_heads(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(508)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    contexts = [(5, 0, 0), (5, 0, 1), (5, 3, 0), (5, 3, 1), (5, 6, 2), (6, 3, 1), (7, 0, 0)]
    tables = []
    for sequence, layer, kv_head in contexts:
        seq = bench.host.new_sequence(sequence, config, layer=layer, kv_head=kv_head)
        bench.host.fill_random(seq, 128, rng)
        tables.append(seq)
    stale = stale_rewrites(bench)
    problems = []

    def decode(seq):
        return bench.attention(seq, 0, rng, qtok=2, start=int(rng.integers(0, 40)), end=seq.length, qpos0=seq.length - 2)

    # Warm the cache with every table
    phase(bench, "warm every table")
    for number, seq in enumerate(tables):
        await bench.submit(number % 2, decode(seq), label=f"warm job of sequence {seq.sequence} layer {seq.layer} head {seq.kv_head}")
    await bench.wait()

    for round_number, (target, every) in enumerate(((5, False), (5, True), (6, False))):
        # Copy one block of every table, then load every table again
        phase(bench, f"round {round_number}: copy a block of every table, then load them")
        copies = []
        moved = []
        for number, seq in enumerate(tables):
            block = int(rng.integers(0, len(seq.entries)))
            frame = bench.host.pages.alloc()
            copies.append(await bench.submit(2 + number % 2, copy_block(bench, seq, block, frame), label=f"round {round_number}: copy of sequence {seq.sequence} layer {seq.layer} head {seq.kv_head} block {block}"))
            moved.append((seq, block, frame))
        await wait_jobs(bench, copies, "the copies")
        load = [await bench.submit(number % 2, decode(seq), label=f"round {round_number}: sequence {seq.sequence} layer {seq.layer} head {seq.kv_head}") for number, seq in enumerate(tables)]
        await bench.wait_dispatched(load[0])
        await env.cycles(int(rng.integers(50, 400)))

        # Point the entries of the target sequence at their copies and invalidate
        freed = []
        for seq, block, frame in moved:
            if every or seq.sequence == target:
                freed.append((seq, block, seq.entries[block].page))
                seq.entries[block].page = frame
                bench.host.write_entry(seq, block)
        sequence = None if every else target
        fence = await bench.submit(2, invalidate(bench, sequence), label=f"round {round_number}: {invalidate_label(sequence)} under load")
        await wait_jobs(bench, [fence])
        check = FenceCheck(bench, fence)
        problems += check.problems
        for seq, block, old in freed:
            problems += frame_after(bench, old, check.record_issue, f"sequence {seq.sequence} layer {seq.layer} head {seq.kv_head} block {block}")
            poison_frame(bench, old)
        open_jobs = len([job for job in load if job.record is None])
        phase(bench, f"round {round_number}: {len(freed)} entries moved, fence record at {check.record_issue}, {open_jobs} load jobs still open")
        await bench.wait()

    # Read every table back
    phase(bench, "read every table back")
    for number, seq in enumerate(tables):
        await bench.submit(number % 2, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back sequence {seq.sequence} layer {seq.layer} head {seq.kv_head}")
    await bench.wait()
    phase(bench, f"{len(stale.answered)} line reads returned the entry from before a rewrite")
    final_check(bench, problems, "sequence fence across layers and heads")
    await env.finish()


@cocotb.test()
async def format_remap_between_jobs(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(505)
    head_dim = head_dim_for_build(128)
    bf16 = SlotConfig(head_dim=head_dim, group=4, page=16)
    fp8 = SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True)
    await bench.program_slot(0, bf16)
    await bench.program_slot(1, fp8)
    seq = bench.host.new_sequence(40, bf16)
    bench.host.fill_random(seq, 96, rng)
    background = bench.host.new_sequence(41, bf16)
    bench.host.fill_random(background, 200, rng)
    blocks = (1, 4)
    query = bench.query(rng, 0, 2)
    problems = []
    reference = None

    async def whole(label):
        descriptor = bench.host.attention_job(seq, 0, query, 0, seq.length, seq.length - 2)
        return await bench.submit(0, descriptor, label=label)

    async def remap(label, frames, entries, sequence):
        """Point the blocks at new frames, invalidate and wait, then free the old frames."""
        olds = []
        for block, frame, entry in zip(blocks, frames, entries):
            olds.append(seq.entries[block].page)
            seq.entries[block].page = frame
            seq.entries[block].format, seq.entries[block].k_lines, seq.entries[block].v_lines = entry
            bench.host.write_entry(seq, block)
        await bench.submit(1, bench.attention(background, 0, rng, qtok=4, start=0, end=background.length, qpos0=background.length - 4), label=f"background job beside {label}")
        fence = await bench.submit(2, invalidate(bench, sequence), label=f"{invalidate_label(sequence)} after {label}")
        await wait_jobs(bench, [fence])
        check = FenceCheck(bench, fence)
        found = list(check.problems)
        for old in olds:
            found += frame_after(bench, old, check.record_issue, label)
            poison_frame(bench, old)
        return found

    # Start from BF16 pages
    phase(bench, "BF16 pages")
    reference = await whole("job over BF16 pages")
    await wait_jobs(bench, [reference])
    original = [block_rows(seq, block) for block in blocks]

    # Compress the blocks with the engine and take the results into use
    phase(bench, "BF16 to compressed")
    commands = []
    frames = []
    for block in blocks:
        frame = bench.host.pages.alloc()
        descriptor = CompressDescriptor(tag=bench.host.take_tag(), slot=0, generation=bench.host.generations[0], src_page=seq.entries[block].page, dst_page=frame)
        commands.append(await bench.submit(0, descriptor, label=f"compress of block {block}"))
        frames.append(frame)
    await wait_jobs(bench, commands)
    entries = [(command.record.result_format, command.record.k_lines, command.record.v_lines) for command in commands]
    if any(entry[0] != PageFormat.COMPRESSED for entry in entries):
        problems.append(f"compress commands reported {entries}, so the blocks stayed raw")
    problems += await remap("BF16 to compressed", frames, [(fmt, k, v) if fmt == PageFormat.COMPRESSED else (fmt, 0, 0) for fmt, k, v in entries], seq.sequence)
    compressed = await whole("job over compressed pages")
    await wait_jobs(bench, [compressed])
    for frame in frames:
        if not kv_reads_of_frame(bench, frame, after=compressed.submitted):
            problems.append(f"{compressed.label} never read the compressed frame {frame}")

    # Quantize the blocks to FP8 in new frames
    phase(bench, "compressed to FP8")
    frames = [bench.host.pages.alloc() for _ in blocks]
    fp8_rows = []
    for block, frame, (k_rows, v_rows) in zip(blocks, frames, original):
        rows = (to_e4m3_bits(bf16_bits_to_f64(k_rows)), to_e4m3_bits(bf16_bits_to_f64(v_rows)))
        write_block(bench, seq, block, frame, *rows)
        fp8_rows.append(rows)
    problems += await remap("compressed to FP8", frames, [(PageFormat.FP8, 0, 0)] * len(blocks), None)
    mismatch = await whole("BF16 job over FP8 pages")
    bench.expect_status(mismatch, Status.FORMAT_MISMATCH)
    outside = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=0, end=16, qpos0=15), label="BF16 job over block 0 alone")
    fp8_jobs = []
    for block in blocks:
        first = block * seq.page
        descriptor = bench.host.attention_job(seq, 1, bench.query(rng, 1, 2), first, first + seq.page, first + seq.page - 2)
        fp8_jobs.append(await bench.submit(3, descriptor, label=f"FP8 job over block {block}"))
    await wait_jobs(bench, [mismatch, outside, *fp8_jobs])

    # Go back to BF16 in new frames
    phase(bench, "FP8 back to BF16")
    frames = [bench.host.pages.alloc() for _ in blocks]
    for block, frame, rows in zip(blocks, frames, original):
        write_block(bench, seq, block, frame, *rows)
    problems += await remap("FP8 back to BF16", frames, [(PageFormat.BF16, 0, 0)] * len(blocks), seq.sequence)
    restored = await whole("job over BF16 pages again")
    await bench.wait()

    # Compare the runs over the same data
    rows = bf16.group * 2
    problems += same_outputs(bench, reference, compressed, rows, head_dim) + same_outputs(bench, reference, restored, rows, head_dim)
    final_check(bench, problems, "format remap between jobs")
    await env.finish()


def frame_reads(bench, frame, after, ports=None):
    start, end = frame_span(bench, frame)
    return [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS, ports=ports) if txn.issue_cycle >= after]


async def remap_round(bench, rng, config, number, kind, distance, source):
    """Change one entry of a sequence while a long job reads it, by the host procedure; return the problems and the outcome."""
    env = bench.env
    seq = bench.host.new_sequence(50 + number, config)
    bench.host.fill_random(seq, 384, rng)
    if source.startswith("compressed"):
        for block in range(len(seq.entries)):
            k_rows, v_rows = block_rows(seq, block)
            bench.host.set_compressed(seq, block, *codec.encode_planes(np.stack([k_rows.ravel(), v_rows.ravel()])))

    # Slow both planes, or only K so that the V plane runs ahead
    delays = []
    skew = source.endswith("slow K")
    for entry in seq.entries:
        start, end = frame_span(bench, entry.page)
        delays.append(env.mem.add_delay(start, end - start, 3 * SLOW_KV if skew else SLOW_KV, write=False, port="r0" if skew else None))

    # Start a long job, then find the block its fetch has reached
    job = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=0, end=seq.length, qpos0=seq.length - 1), label=f"round {number}: long job over {source} pages")
    job.allowed = {"moved": set(), "invalid": {Status.INVALID_TRANSLATION}}.get(kind, {Status.FORMAT_MISMATCH})
    reach = int(rng.integers(1, 3))
    await poll_until(bench, lambda: kv_reads_of_frame(bench, seq.entries[reach].page, after=job.submitted), every=4, what=f"the reads of block {reach}")
    ports = (env.mem.r0,) if skew else None
    reached = max(block for block, entry in enumerate(seq.entries) if frame_reads(bench, entry.page, job.submitted, ports))
    block = min(reached + distance, len(seq.entries) - 1)

    # Put the block in another format in a new frame, move its compressed planes as they are or one line longer, or free it
    k_rows, v_rows = block_rows(seq, block)
    current = seq.entries[block]
    old = current.page
    frame = old if kind == "invalid" else bench.host.pages.alloc()
    if kind == "compressed":
        k_stream, v_stream = codec.encode_planes(np.stack([k_rows.ravel(), v_rows.ravel()]))
        bench.host.memory.write(bench.host.pages.plane_address(frame, 0), k_stream)
        bench.host.memory.write(bench.host.pages.plane_address(frame, 1), v_stream)
        entry = (PageFormat.COMPRESSED, len(k_stream) // LINE_BYTES, len(v_stream) // LINE_BYTES)
    elif kind == "FP8":
        write_block(bench, seq, block, frame, to_e4m3_bits(bf16_bits_to_f64(k_rows)), to_e4m3_bits(bf16_bits_to_f64(v_rows)))
        entry = (PageFormat.FP8, 0, 0)
    elif kind == "invalid":
        current.valid = False
        entry = (current.format, current.k_lines, current.v_lines)
    else:
        extra = int(kind == "longer")
        for plane, lines in ((0, current.k_lines), (1, current.v_lines)):
            stream = bench.host.memory.read(bench.host.pages.plane_address(current.page, plane), lines * LINE_BYTES)
            bench.host.memory.write(bench.host.pages.plane_address(frame, plane), stream + bytes(extra * LINE_BYTES))
        entry = (PageFormat.COMPRESSED, current.k_lines + extra, current.v_lines + extra)
    partly = frame_reads(bench, old, job.submitted, ports)
    current.page = frame
    current.format, current.k_lines, current.v_lines = entry
    bench.host.write_entry(seq, block)
    sequence = seq.sequence if number % 2 == 0 else None
    fence = await bench.submit(1, invalidate(bench, sequence), label=f"round {number}: {invalidate_label(sequence)} after block {block} went {kind}")
    phase(bench, f"round {number}: block {block} went {kind} with the fetch at block {reached}, {len(partly)} bursts of it already issued")
    await wait_jobs(bench, [job, fence])
    for delay in delays:
        env.mem.delays.remove(delay)
    check = FenceCheck(bench, fence)
    problems = check.problems + frame_after(bench, old, check.record_issue, f"block {block} of round {number}")
    poison_frame(bench, old)
    phase(bench, f"round {number}: {job.label} {job.record.status_name}, fence record at {check.record_issue}")

    # Run the sequence once more over its new entry
    after = await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=0, end=seq.length, qpos0=seq.length - 1), label=f"round {number}: job after the change")
    await wait_jobs(bench, [after])
    return problems, f"{kind} at distance {distance} over {source} pages: {job.record.status_name}, then {after.record.status_name}"


async def remap_rounds(dut, seed, rounds, what):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(seed)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=64)
    await bench.program_slot(0, config)
    problems = []
    outcomes = []
    for number, (kind, distance, source) in enumerate(rounds):
        found, outcome = await remap_round(bench, rng, config, number, kind, distance, source)
        problems += found
        outcomes.append(outcome)
    bench.log.info("outcomes: %s", outcomes)
    await bench.wait()
    final_check(bench, problems, what)
    await env.finish()


@cocotb.test()
async def format_remap_during_job(dut):
    # Rounds: new format, blocks ahead of the fetch, source pages
    rounds = (
        ("FP8", 3, "raw"),
        ("compressed", 0, "raw"),
        ("longer", 0, "compressed"),
        ("moved", 0, "compressed with slow K"),
    )
    await remap_rounds(dut, 506, rounds, "format remap during a job")


@cocotb.test()
async def entry_freed_during_job(dut):
    rounds = (("invalid", 3, "raw"), ("invalid", 0, "raw"), ("invalid", 0, "compressed"))
    await remap_rounds(dut, 510, rounds, "entry freed during a job")


def log_marks(bench):
    return [len(port.log) for port in (bench.env.mem.r0, bench.env.mem.r1)]


async def decode_run(bench, seqs, queries, label, migrations=()):
    """Eight decodes on two rings, announced before ENABLE, with migrations on a third ring."""
    await bench.env.apb.write(REG_CTRL, 0)
    jobs = []
    for number, (seq, q_bits) in enumerate(zip(seqs, queries)):
        descriptor = bench.host.attention_job(seq, 0, q_bits, 0, seq.length, seq.length - 1)
        jobs.append(await bench.submit(number % 2, descriptor, label=f"{label}: decode of sequence {seq.sequence}"))
    queue = MigrationQueue(list(migrations), TARGET_CONCURRENT)
    await queue.step()
    first = log_marks(bench)
    started = bench.env.cycle
    await bench.env.apb.write(REG_CTRL, CTRL_ENABLE)
    await service_until(bench, lambda: queue.done and all(job.record for job in jobs), step=queue.step, timeout_cycles=2_000_000, what=f"the end of the {label} run")
    figures = [port.utilisation(start) for port, start in zip((bench.env.mem.r0, bench.env.mem.r1), first)]
    decodes_done = max(job.seen_cycle for job in jobs)
    late = [move for move in queue.finished if move.invalidate.seen_cycle > decodes_done]
    phase(bench, f"{label}: decodes done after {decodes_done - started} cycles, {len(queue.finished)} migrations, {len(late)} of them finished after the last decode")
    return jobs, figures, queue, late, decodes_done - started


@cocotb.test()
async def migration_in_decode_target_run(dut):
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    writes = WritePortConfig(b_latency=16, b_latency_jitter=48)
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=streaming_read_config(), write_config=writes, enable=False)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(507)
    context = plusarg_int("sk_fence_context", SHORT_CONTEXT)
    seqs = []
    for number in range(8):
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, context, rng)
        seqs.append(seq)
    queries = [bench.query(rng, 0, 1) for _ in seqs]
    stale = stale_rewrites(bench)
    shape = f"decode D={config.head_dim} G=8 P=16, {context:,}-token contexts, 8 sequences on 2 rings"

    # Run without migration
    phase(bench, "run without migration")
    plain, plain_figures, _, _, plain_span = await decode_run(bench, seqs, queries, "without migration")
    figure(bench.log, f"read port utilization without migration, {shape}: r0 {100 * plain_figures[0]:.1f}%, r1 {100 * plain_figures[1]:.1f}%, decodes done after {plain_span} cycles")
    problems = []

    # Run with one page in four, then one in two, moved
    for stride in TARGET_STRIDES:
        phase(bench, f"run with one page in {stride} migrated")
        blocks = len(seqs[0].entries)
        moves = [Migration(bench, seq, block, TARGET_RING, every=(block // stride) % 5 == 4) for block in range(stride - 1, blocks, stride) for seq in seqs]
        moved, figures, queue, late, span = await decode_run(bench, seqs, queries, f"one page in {stride}", moves)
        windows = [move.fence.window for move in moves]
        figure(
            bench.log,
            f"read port utilization with one page in {stride} migrated ({len(moves)} migrations on a third ring, {len(late)} finished after the last decode), {shape}: "
            f"r0 {100 * figures[0]:.1f}%, r1 {100 * figures[1]:.1f}%, decodes done after {span} cycles",
        )
        figure(bench.log, f"fence latency with one page in {stride} migrated: descriptor beat to record write {min(windows)} to {max(windows)} cycles, mean {np.mean(windows):.0f}")
        for before, after in zip(plain, moved):
            problems += same_outputs(bench, before, after, config.group, config.head_dim)
        problems += queue.problems()
    phase(bench, f"{len(stale.answered)} line reads returned the entry from before a rewrite")
    if not targets_apply(bench.build):
        bench.log.info("this build runs a %d-token context and reports its figures only", context)
    final_check(bench, problems, "migration in the decode target run")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_fence_load(config, case):
    run_cocotb("test_fence_load", config, testcase=case)


# Collect the full-context migration run only for make regress
if os.environ.get("SK_REGRESS_SEEDS"):

    @pytest.mark.sim
    def test_fence_load_regress():
        run_cocotb("test_fence_load", DEFAULT_BUILD, testcase="migration_in_decode_target_run", plusargs=[f"+sk_fence_context={FULL_CONTEXT}"])
