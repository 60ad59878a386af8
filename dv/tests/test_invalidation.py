"""Invalidation fence and the host procedures of the translation rules"""

import cocotb
import numpy as np
import pytest
from helpers_ext import (
    FenceCheck,
    Migration,
    MigrationQueue,
    final_check,
    fence_counters,
    frame_span,
    head_dim_for_build,
    kv_reads_of_frame,
    plane_lines,
    poison_frame,
    service_until,
    start_bench,
)

from sk_tb.bench import CONTROL_READ_ID, KV_READ_IDS, RECORD_WRITE_ID, figure
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    LINE_BYTES,
    RING_CTRL_ABORT,
    BlockEntry,
    CopyDescriptor,
    InvalidateDescriptor,
    KvSequence,
    SlotConfig,
    Status,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

DESCRIPTOR_DELAY = 400
WALK_HOLD_LIMIT = 3000
SLOW_KV_DELAY = 600


def invalidate(bench, sequence=None):
    return InvalidateDescriptor(tag=bench.host.take_tag(), sequence=sequence)


def invalidate_label(sequence):
    return "invalidate all" if sequence is None else f"invalidate sequence {sequence}"


async def wait_record(bench, job, timeout_cycles=200_000):
    await service_until(bench, lambda: job.record is not None, timeout_cycles=timeout_cycles, what=f"the record of {job.label}")


def rewrite_block(bench, seq, block, frame, rng):
    """Write fresh K and V rows of one block into a frame, and take them into the host view."""
    first = block * seq.page
    last = min(first + seq.page, seq.length)
    shape = (last - first, seq.config.head_dim)
    seq.k_bits[first:last] = to_bf16_bits(rng.standard_normal(shape))
    seq.v_bits[first:last] = to_bf16_bits(rng.standard_normal(shape))
    for plane, rows in ((0, seq.k_bits), (1, seq.v_bits)):
        bench.host.memory.write(bench.host.pages.plane_address(frame, plane), rows[first:last].tobytes())


@cocotb.test()
async def invalidations_under_load(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(201)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=64)
    await bench.program_slot(0, config)
    seqs = [bench.host.new_sequence(number, config) for number in (1, 2)]
    for seq in seqs:
        bench.host.fill_random(seq, 320, rng)
    checks = []
    problems = []

    # Measure an idle fence
    idle = await bench.submit(2, invalidate(bench, 1), label="invalidate sequence 1 on an idle engine")
    await wait_record(bench, idle)
    idle_last, idle_max = await fence_counters(bench)
    idle_check = FenceCheck(bench, idle)
    problems += idle_check.problems
    if idle_last > idle_check.window:
        problems.append(f"FENCE_LAST {idle_last} exceeds the {idle_check.window} cycles from descriptor beat to record write")
    figure(bench.log, f"fence latency on an idle engine: FENCE_LAST {idle_last} cycles (FENCE_MAX {idle_max}), descriptor beat to record write {idle_check.window} cycles")

    # Start 64-row jobs that translate ahead
    for queue, seq in enumerate(seqs):
        await bench.submit(queue, bench.attention(seq, 0, rng, qtok=8, start=0, end=seq.length, qpos0=seq.length - 8), label=f"64-row chunk of sequence {seq.sequence}")
        await bench.submit(queue, bench.attention(seq, 0, rng, qtok=4, start=100, end=320, qpos0=310), label=f"32-row chunk of sequence {seq.sequence}")

    # Invalidate one at a time under load
    lasts = []
    for number, sequence in enumerate((1, None, 2, 99)):
        await env.cycles(400)
        job = await bench.submit(2, invalidate(bench, sequence), label=f"{invalidate_label(sequence)} under load ({number})")
        await wait_record(bench, job)
        last, largest = await fence_counters(bench)
        check = FenceCheck(bench, job)
        problems += check.problems
        busy = len([txn for txn in bench.env.mem.r0.log + bench.env.mem.r1.log if txn.id in KV_READ_IDS and txn.issue_cycle <= check.start < (txn.done_cycle or 1 << 62)])
        bench.log.info("%s: FENCE_LAST %d, FENCE_MAX %d, window %d, record cycles %d, %d KV bursts open at its start", job.label, last, largest, check.window, job.record.cycles, busy)
        if last > check.window:
            problems.append(f"{job.label}: FENCE_LAST {last} exceeds the {check.window} cycles from descriptor beat to record write")
        lasts.append(last)
        checks.append((check, busy))
        if largest < max(lasts + [idle_last]):
            problems.append(f"FENCE_MAX {largest} below an earlier FENCE_LAST {max(lasts)}")
    await bench.wait()
    loaded = [check.window for check, busy in checks if busy]
    figure(
        bench.log,
        f"fence latency under load (D={config.head_dim} G=8 P=64, 64-row jobs on two rings): FENCE_LAST {min(lasts)} to {max(lasts)} cycles, "
        f"descriptor beat to record write {min(loaded or [0])} to {max(loaded or [0])} cycles with bursts open",
    )
    final_check(bench, problems, "invalidations under load")
    await env.finish()


@cocotb.test()
async def migrations_with_held_translations(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(202)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=64)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(3, config)
    bench.host.fill_random(seq, 384, rng)
    other = bench.host.new_sequence(4, config)
    bench.host.fill_random(other, 256, rng)

    # Start a long job and the other context
    long_job = await bench.submit(0, bench.attention(seq, 0, rng, qtok=8, start=0, end=384, qpos0=376), label="64-row job over six 64-token blocks")
    await bench.submit(1, bench.attention(other, 0, rng, qtok=8, start=0, end=256, qpos0=248), label="64-row job of the other sequence")
    await bench.wait_dispatched(long_job)
    first_block = frame_span(bench, seq.entries[0].page)
    await service_until(bench, lambda: bench.reads_of(first_block[0], 64, ids=KV_READ_IDS), what="the first KV read of the long job")
    await env.cycles(200)

    # Move blocks ahead and behind
    moves = [Migration(bench, seq, block, 2, every=block == 5) for block in (4, 3, 5, 0)]
    queue = MigrationQueue(moves)
    await service_until(bench, lambda: queue.done, step=queue.step, what="the migrations")
    after = await bench.submit(0, bench.attention(seq, 0, rng), label="decode after the moves")
    await bench.wait()

    # Check the old and new frames
    problems = queue.problems()
    for move in moves:
        new_reads = kv_reads_of_frame(bench, move.new, after=after.submitted)
        if not new_reads:
            problems.append(f"{after.label} never read frame {move.new} of block {move.block}")
        before = len(kv_reads_of_frame(bench, move.old, after=long_job.submitted))
        moved = len([txn for txn in kv_reads_of_frame(bench, move.new, after=long_job.submitted) if txn.issue_cycle < after.submitted])
        bench.log.info("block %d: the long job read %d bursts from the old frame and %d from the new one", move.block, before, moved)
    windows = [move.fence.window for move in moves]
    figure(bench.log, f"fence latency with translations held ahead (D={config.head_dim} G=8 P=64, 64 rows): descriptor beat to record write {min(windows)} to {max(windows)} cycles")
    final_check(bench, problems, "migrations under a job holding translations")
    await env.finish()


@cocotb.test()
async def changed_entry_seen_by_next_job(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(203)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(5, config)
    bench.host.fill_random(seq, 150, rng)
    background = bench.host.new_sequence(6, config)
    bench.host.fill_random(background, 400, rng)

    # Keep the other ring busy for the whole test
    for number in range(3):
        await bench.submit(1, bench.attention(background, 0, rng, qtok=4, start=0, end=400, qpos0=390 + number), label=f"background job {number}")

    problems = []
    for number, (block, sequence) in enumerate(((2, 5), (5, None), (9, 5))):
        warm = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"job {number} before the change")
        await wait_record(bench, warm)

        # Remap the block to new rows
        old = seq.entries[block].page
        new = bench.host.pages.alloc()
        rewrite_block(bench, seq, block, new, rng)
        seq.entries[block].page = new
        bench.host.write_entry(seq, block)
        job = await bench.submit(2, invalidate(bench, sequence), label=f"{invalidate_label(sequence)} after remapping block {block}")
        await wait_record(bench, job)
        check = FenceCheck(bench, job)
        poison_frame(bench, old)
        nxt = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"job {number} after the change of block {block}")
        await wait_record(bench, nxt)
        problems += check.problems + check.check_frames(bench, [old])
        if not kv_reads_of_frame(bench, new, after=nxt.submitted):
            problems.append(f"{nxt.label} never read the new frame {new}")
    await bench.wait()
    final_check(bench, problems, "changed entries")
    await env.finish()


class WalkHold:
    """Hold condition for a block-table line read: wait for a record write after the invalidation's descriptor arrives.

    The hold ends after WALK_HOLD_LIMIT cycles in any case, because a line read
    issued ahead of the descriptor read on the same ID blocks that descriptor.
    """

    def __init__(self, bench, descriptor_address, started):
        self.bench = bench
        self.address = descriptor_address
        self.started = started
        self.arrival = None
        self.scanned = 0

    def __call__(self, cycle):
        if self.arrival is None:
            reads = [txn for txn in self.bench.reads_of(self.address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= self.started and txn.done_cycle is not None]
            if not reads:
                return cycle < self.started + WALK_HOLD_LIMIT
            self.arrival = min(txn.done_cycle for txn in reads)
        if cycle > self.arrival + WALK_HOLD_LIMIT:
            return False
        writes = self.bench.env.mem.w.log
        for txn in writes[self.scanned :]:
            if txn.id == RECORD_WRITE_ID and txn.issue_cycle > self.arrival:
                return False
        self.scanned = len(writes)
        return True


@cocotb.test()
async def invalidation_meets_walk(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(204)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    problems = []

    for number, sequence_id in enumerate((7, 8)):
        every = number == 1
        seq = bench.host.new_sequence(sequence_id, config)
        bench.host.fill_random(seq, 100, rng)
        block = 3
        old = seq.entries[block].page

        # Copy the block and point the entry at the copy
        new = bench.host.pages.alloc()
        copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=old, dst_page=new, k_lines=plane_lines(seq), v_lines=plane_lines(seq))
        await wait_record(bench, await bench.submit(1, copy, label=f"copy of block {block} of sequence {sequence_id}"))
        seq.entries[block].page = new
        bench.host.write_entry(seq, block)

        # Slow the invalidation's descriptor read, and hold the line until a record follows it
        started = env.cycle
        slot_address = bench.host.rings[1] + DESCRIPTOR_BYTES * bench.host.tails[1]
        slow_descriptor = env.mem.add_delay(slot_address, DESCRIPTOR_BYTES, DESCRIPTOR_DELAY, write=False)
        held_line = env.mem.add_delay(seq.bt_addr, LINE_BYTES, 0, write=False, hold=WalkHold(bench, slot_address, started))

        # Announce a cold job and the invalidation back to back
        walker = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=100, qpos0=98), label=f"cold job of sequence {sequence_id}")
        target = None if every else sequence_id
        job = await bench.submit(1, invalidate(bench, target), label=f"{invalidate_label(target)} behind the cold job")
        await wait_record(bench, job)
        check = FenceCheck(bench, job)
        poison_frame(bench, old)
        await wait_record(bench, walker)
        env.mem.delays.remove(slow_descriptor)
        env.mem.delays.remove(held_line)
        later = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=100, qpos0=98), label=f"job of sequence {sequence_id} after the invalidation")
        await wait_record(bench, later)

        # Require a line read in flight from before the descriptor arrived until after the record write
        walks = [txn for txn in bench.reads_of(seq.bt_addr, LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= started]
        met = [txn for txn in walks if txn.issue_cycle < check.start and txn.first_cycle is not None and txn.first_cycle > check.record_issue]
        again = [txn for txn in walks if txn.issue_cycle > check.start]
        bench.log.info(
            "%s: descriptor beat at cycle %d, record write at cycle %d, line reads %s, %d of them issued after the descriptor",
            job.label,
            check.start,
            check.record_issue,
            [str(txn) for txn in walks],
            len(again),
        )
        if not met:
            problems.append(f"no line read of sequence {sequence_id} was in flight from before the descriptor of {job.label} (cycle {check.start}) until its record write (cycle {check.record_issue}), so the case was not produced")
        problems += check.problems + check.check_frames(bench, [old])
    await bench.wait()
    final_check(bench, problems, "invalidation during a walk")
    await env.finish()


@cocotb.test()
async def abort_during_fence(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(205)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    victim = bench.host.new_sequence(9, config)
    bench.host.fill_random(victim, 320, rng)
    bystander = bench.host.new_sequence(10, config)
    bench.host.fill_random(bystander, 256, rng)
    problems = []

    for round_number, aborted_queue in enumerate((0, 2)):
        # Slow down the victim's reads
        spans = [frame_span(bench, entry.page) for entry in victim.entries]
        delays = [env.mem.add_delay(start, end - start, SLOW_KV_DELAY, write=False) for start, end in spans]
        doomed = []
        for number in range(3):
            job = await bench.submit(0, bench.attention(victim, 0, rng), label=f"round {round_number}: ring 0 decode {number}")
            doomed.append(job)
        other = await bench.submit(1, bench.attention(bystander, 0, rng), label=f"round {round_number}: decode of the other sequence")
        await bench.wait_dispatched(doomed[0])
        await service_until(bench, lambda: kv_reads_of_frame(bench, victim.entries[10].page), what="the victim's KV reads")

        # Abort during the fence of a migration
        move = Migration(bench, victim, 16 + round_number, 2)
        await move.start()
        await service_until(bench, lambda: move.step == "copy" and move.copy.record is not None, what="the copy record")
        await move.advance()
        queued = []
        if aborted_queue == 2:
            queued.append(await bench.submit(2, invalidate(bench, 10), label=f"round {round_number}: invalidation queued behind the fence"))
            spare = bench.host.pages.alloc()
            copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=bystander.entries[0].page, dst_page=spare, k_lines=4, v_lines=4)
            queued.append(await bench.submit(2, copy, label=f"round {round_number}: copy queued behind the fence"))
        await bench.wait_dispatched(move.invalidate, timeout_cycles=50_000)
        if move.invalidate.record is not None:
            problems.append(f"round {round_number}: {move.invalidate.label} completed before the abort, the fence was not under way")
        for job in doomed + queued:
            job.allowed = {Status.ABORTED}
        await bench.host.set_ring_control(aborted_queue, RING_CTRL_ABORT)
        bench.log.info("round %d: ring %d aborted at cycle %d during %s", round_number, aborted_queue, env.cycle, move.invalidate.label)
        await service_until(bench, lambda: move.done, step=move.advance, what="the migration")
        for delay in delays:
            env.mem.delays.remove(delay)
        await bench.wait()
        problems += move.problems()
        if move.invalidate.record.status != Status.SUCCESS:
            problems.append(f"{move.invalidate.label} completed {move.invalidate.record.status_name} after the abort of ring {aborted_queue}")
        if other.record.status != Status.SUCCESS:
            problems.append(f"{other.label} completed {other.record.status_name}")
        statuses = [job.record.status_name for job in doomed + queued]
        bench.log.info("round %d: statuses of the aborted ring's descriptors %s", round_number, statuses)
    final_check(bench, problems, "abort during a fence")
    await env.finish()


@cocotb.test()
async def sequence_reuse_and_table_move(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(206)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    problems = []
    bystander = bench.host.new_sequence(20, config)
    bench.host.fill_random(bystander, 400, rng)
    for number in range(3):
        await bench.submit(1, bench.attention(bystander, 0, rng, start=number * 16), label=f"bystander decode {number}")

    # Reuse the ID with a new table
    old = bench.host.new_sequence(11, config)
    bench.host.fill_random(old, 200, rng)
    for number in range(2):
        await bench.submit(0, bench.attention(old, 0, rng, start=number), label=f"sequence 11, first table, job {number}")
    await bench.wait(jobs=[job for job in bench.jobs.values() if job.queue == 0])
    job = await bench.submit(2, invalidate(bench, 11), label="invalidate sequence 11 before its ID is reused")
    await wait_record(bench, job)
    check = FenceCheck(bench, job)
    freed = [entry.page for entry in old.entries]
    for frame in freed:
        poison_frame(bench, frame)
    reused = bench.host.new_sequence(11, config)
    bench.host.fill_random(reused, 180, rng)
    for number in range(2):
        await bench.submit(0, bench.attention(reused, 0, rng, start=number * 3), label=f"sequence 11, second table, job {number}")
    await bench.wait(jobs=[job for job in bench.jobs.values() if job.queue == 0])
    problems += check.problems + check.check_frames(bench, freed)

    # Rewrite the table in place
    first = bench.host.new_sequence(12, config, layer=3, kv_head=1)
    bench.host.fill_random(first, 250, rng)
    await wait_record(bench, await bench.submit(0, bench.attention(first, 0, rng), label="sequence 12 before its table is rewritten"))
    second = KvSequence(12, 3, 1, config, first.bt_addr, first.max_blocks)
    bench.host.memory.write(first.bt_addr, bytes(first.max_blocks * ENTRY_BYTES))
    bench.host.fill_random(second, 100, rng)
    job = await bench.submit(2, invalidate(bench, 12), label="invalidate sequence 12 after its table was rewritten")
    await wait_record(bench, job)
    check = FenceCheck(bench, job)
    freed = [entry.page for entry in first.entries]
    for frame in freed:
        poison_frame(bench, frame)
    await bench.submit(0, bench.attention(second, 0, rng), label="sequence 12 over its new table")
    beyond = await bench.submit(0, bench.host.attention_job(second, 0, bench.query(rng, 0, 1), 0, 200, 199), label="sequence 12 past its new end")
    bench.expect_status(beyond, Status.INVALID_TRANSLATION)
    await bench.wait(jobs=[job for job in bench.jobs.values() if job.queue == 0])
    problems += check.problems + check.check_frames(bench, freed)

    # Move a block table
    moved = bench.host.new_sequence(13, config)
    bench.host.fill_random(moved, 200, rng)
    await wait_record(bench, await bench.submit(0, bench.attention(moved, 0, rng), label="sequence 13 on its first table"))
    old_table = moved.bt_addr
    moved.bt_addr = bench.host.buffers.alloc(moved.max_blocks * ENTRY_BYTES)
    bench.host.memory.write(moved.bt_addr, bench.host.memory.read(old_table, moved.max_blocks * ENTRY_BYTES))
    job = await bench.submit(2, invalidate(bench, 13), label="invalidate sequence 13 after its table moved")
    await wait_record(bench, job)
    check = FenceCheck(bench, job)

    # Point the old table at poison
    trap = bench.host.pages.alloc()
    poison_frame(bench, trap)
    for block in range(len(moved.entries)):
        bench.host.memory.write_u64(old_table + ENTRY_BYTES * block, BlockEntry(True, trap, config.format).encode())
    await bench.submit(0, bench.attention(moved, 0, rng, qtok=2, start=5, end=200, qpos0=198), label="sequence 13 on its moved table")
    await bench.wait()
    problems += check.problems + check.check_frames(bench, [trap])
    final_check(bench, problems, "sequence reuse and table move")
    await env.finish()


@cocotb.test()
async def copy_on_write_prefix(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(207)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)

    # Share a 40-token prefix
    parent = bench.host.new_sequence(14, config)
    bench.host.fill_random(parent, 40, rng)
    child = bench.host.new_sequence(15, config)
    child.k_bits = parent.k_bits.copy()
    child.v_bits = parent.v_bits.copy()
    child.entries = [BlockEntry(True, entry.page, entry.format) for entry in parent.entries]
    for block in range(len(child.entries)):
        bench.host.write_entry(child, block)
    await bench.submit(0, bench.attention(parent, 0, rng, qtok=2, start=0, end=40, qpos0=38), label="parent over the shared prefix")
    await bench.submit(1, bench.attention(child, 0, rng, qtok=2, start=0, end=40, qpos0=38), label="child over the shared prefix")
    await bench.wait()

    # Copy the shared page for the child
    block = 2
    shared = child.entries[block].page
    private = bench.host.pages.alloc()
    copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=shared, dst_page=private, k_lines=plane_lines(child), v_lines=plane_lines(child))
    await wait_record(bench, await bench.submit(2, copy, label="copy of the shared tail page for the child"))
    child.entries[block].page = private
    bench.host.write_entry(child, block)
    job = await wait_invalidation(bench, 2, child.sequence, "invalidate the child before its append")

    # Append on both and read back
    await bench.submit(0, bench.appending(parent, 0, rng, 3), label="parent appends 3 rows")
    await bench.submit(1, bench.appending(child, 0, rng, 5), label="child appends 5 rows")
    await bench.wait()
    await bench.submit(0, bench.attention(parent, 0, rng, qtok=2, start=0, end=parent.length, qpos0=parent.length - 2), label="parent after the appends")
    await bench.submit(1, bench.attention(child, 0, rng, qtok=2, start=0, end=child.length, qpos0=child.length - 2), label="child after the appends")
    await bench.wait()
    final_check(bench, FenceCheck(bench, job).problems, "copy-on-write")
    await env.finish()


async def wait_invalidation(bench, queue, sequence, label):
    job = await bench.submit(queue, invalidate(bench, sequence), label=label)
    await wait_record(bench, job)
    return job


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_invalidation(config, case):
    run_cocotb("test_invalidation", config, testcase=case)
