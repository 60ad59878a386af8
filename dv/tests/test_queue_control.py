"""Pause, drain, abort and disable of rings, and failed jobs with new rows"""

import cocotb
import numpy as np
import pytest
from helpers_ext import (
    FenceCheck,
    abort_statuses,
    final_check,
    frame_span,
    head_dim_for_build,
    poll_until,
    record_write,
    service_until,
    start_bench,
)

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, KV_READ_IDS, OUTPUT_WRITE_ID
from sk_tb.host import (
    CTRL_ENABLE,
    IRQ_COMPLETION,
    IRQ_DRAINED_SHIFT,
    IRQ_ERROR,
    RECORD_BYTES,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    CompletionRecord,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    ring_register,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

QUIET_CYCLES = 1500
ABORT_SLACK = 16
SLOW_KV = 500
HOLD_CYCLES = 2000


async def start_queue_bench(dut, seed):
    env, bench = await start_bench(dut)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    return env, bench, config, np.random.default_rng(seed)


def dispatched_by_q_read(bench, job):
    return bool(bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID}))


async def head(bench, queue):
    return await bench.env.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF


def step_rows(bench, seq, count, rng):
    """New rows for a step that may fail: pages reserved and rows poisoned, nothing taken into the host view."""
    shape = (count, seq.config.head_dim)
    rows = (to_bf16_bits(rng.standard_normal(shape)), to_bf16_bits(rng.standard_normal(shape)))
    bench.host.reserve(seq, count)
    bench.poison_rows(seq, seq.length, seq.length + count)
    return rows


def step_job(bench, seq, rows, rng, start=0):
    qpos0 = seq.length
    count = len(rows[0])
    return bench.host.attention_job(seq, 0, bench.query(rng, 0, count), start, qpos0 + count, qpos0, *rows)


@cocotb.test()
async def pause_ring(dut):
    env, bench, config, rng = await start_queue_bench(dut, 231)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 200, rng)
    problems = []

    # Pause ring 1 while the others run
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    status = await bench.host.ring_status(1)
    if not status & RING_STATUS_PAUSED or not status & RING_STATUS_EMPTY:
        problems.append(f"ring 1 STATUS 0x{status:x} after PAUSE on an empty ring")
    held = [await bench.submit(1, bench.attention(seq, 0, rng, start=number), label=f"paused ring job {number}") for number in range(3)]
    running = [await bench.submit(queue, bench.attention(seq, 0, rng, start=10 * queue + number), label=f"ring {queue} job {number}") for queue in (0, 2, 3) for number in range(2)]
    await bench.wait(jobs=running)
    await env.cycles(QUIET_CYCLES)
    await bench.collect()
    status = await bench.host.ring_status(1)
    if status & RING_STATUS_EMPTY or not status & RING_STATUS_PAUSED:
        problems.append(f"ring 1 STATUS 0x{status:x} with three descriptors held")
    if await head(bench, 1) != held[0].index:
        problems.append(f"ring 1 HEAD moved to {await head(bench, 1)} while paused")
    problems += [f"{job.label} started while its ring was paused" for job in held if dispatched_by_q_read(bench, job) or job.record]

    # Pause again with a job running
    await bench.host.set_ring_control(1, 0)
    await bench.wait_dispatched(held[0])
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    head_at_pause = await head(bench, 1)
    await service_until(bench, lambda: held[0].record is not None, what="the running job's record")
    await env.cycles(QUIET_CYCLES)
    await bench.collect()
    if await head(bench, 1) != head_at_pause:
        problems.append(f"ring 1 HEAD moved from {head_at_pause} to {await head(bench, 1)} after the second pause")
    waiting = [job for job in held if (job.index - head_at_pause) % bench.host.ring_size[1] < (bench.host.tails[1] - head_at_pause) % bench.host.ring_size[1]]
    problems += [f"{job.label} completed while the ring was paused again" for job in waiting if job.record]
    bench.log.info("%d of 3 jobs dispatched before the second pause", 3 - len(waiting))

    # Resume
    await bench.host.set_ring_control(1, 0)
    await bench.wait()
    status = await bench.host.ring_status(1)
    if status != RING_STATUS_EMPTY:
        problems.append(f"ring 1 STATUS 0x{status:x} after every job completed")
    final_check(bench, problems, "pause")
    await env.finish()


def records_before(bench, tail):
    """Keys of the records read so far and of those in the completion ring up to tail."""
    keys = {job.key for job in bench.jobs.values() if job.record is not None}
    index = bench.host.cring_head
    while index != tail:
        record = CompletionRecord.decode(bench.host.memory.read(bench.host.cring_base + RECORD_BYTES * index, RECORD_BYTES))
        keys.add((record.queue, record.ring_index, record.tag))
        index = (index + 1) % bench.host.cring_size
    return keys


async def wait_drained(bench, queue, timeout_cycles=200_000):
    """Poll IRQ_STATUS without clearing it until DRAINED[queue] is set, and return CRING_TAIL read right after."""
    bit = 1 << (IRQ_DRAINED_SHIFT + queue)
    deadline = bench.env.cycle + timeout_cycles
    while not await bench.env.apb.read(REG_IRQ_STATUS) & bit:
        assert bench.env.cycle < deadline, f"DRAINED[{queue}] not raised within {timeout_cycles} cycles"
        await bench.env.cycles(32)
    return await bench.env.apb.read(REG_CRING_TAIL) & 0xFFFF


@cocotb.test()
async def drain_ring(dut):
    env, bench, config, rng = await start_queue_bench(dut, 232)
    await env.apb.write(REG_IRQ_ENABLE, 0)
    seq = bench.host.new_sequence(2, config)
    bench.host.fill_random(seq, 200, rng)
    problems = []

    # Drain ring 2 with four descriptors
    before = [await bench.submit(2, bench.attention(seq, 0, rng, start=number), label=f"before the drain {number}") for number in range(4)]
    await bench.host.set_ring_control(2, RING_CTRL_DRAIN)
    status = await bench.host.ring_status(2)
    if not status & RING_STATUS_DRAINING:
        problems.append(f"ring 2 STATUS 0x{status:x} right after the drain request")
    after = [await bench.submit(2, bench.attention(seq, 0, rng, start=20 + number), label=f"after the drain {number}") for number in range(2)]
    await bench.submit(0, bench.attention(seq, 0, rng, start=40), label="ring 0 job during the drain")
    tail = await wait_drained(bench, 2)
    present = records_before(bench, tail)
    records = await bench.host.collect()
    bench.sync()
    missing = [job.label for job in before if job.key not in present]
    if missing:
        problems.append(f"DRAINED[2] raised with CRING_TAIL {tail} before the records of {missing}")
    status = await bench.host.ring_status(2)
    control = await env.apb.read(ring_register(2, RING_CTRL))
    if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED or control != RING_CTRL_PAUSE:
        problems.append(f"ring 2 STATUS 0x{status:x} and CTRL 0x{control:x} after the drain")
    await env.cycles(QUIET_CYCLES)
    await bench.host.collect()
    bench.sync()
    problems += [f"{job.label} ran before PAUSE was cleared" for job in after if job.record or dispatched_by_q_read(bench, job)]
    bench.log.info("drain: %d records at DRAINED, ring 2 STATUS 0x%x", len(records), status)

    # Drain a paused ring
    await bench.host.set_ring_control(3, RING_CTRL_PAUSE)
    paused = [await bench.submit(3, bench.attention(seq, 0, rng, start=60 + number), label=f"paused ring 3 job {number}") for number in range(2)]
    await bench.host.set_ring_control(3, RING_CTRL_PAUSE | RING_CTRL_DRAIN)
    await env.cycles(QUIET_CYCLES)
    await bench.host.collect()
    bench.sync()
    status = await bench.host.ring_status(3)
    if not status & RING_STATUS_DRAINING or any(job.record for job in paused):
        problems.append(f"ring 3 STATUS 0x{status:x}: the drain of a paused ring did not wait for PAUSE to clear")
    if await env.apb.read(REG_IRQ_STATUS) & (1 << (IRQ_DRAINED_SHIFT + 3)):
        problems.append("DRAINED[3] raised while ring 3 was still paused")
    await bench.host.set_ring_control(3, 0)
    tail = await wait_drained(bench, 3)
    present = records_before(bench, tail)
    await bench.host.collect()
    bench.sync()
    problems += [f"{job.label} had no record at DRAINED[3]" for job in paused if job.key not in present]
    status = await bench.host.ring_status(3)
    if not status & RING_STATUS_PAUSED:
        problems.append(f"ring 3 STATUS 0x{status:x} after its drain")

    # Resume both rings and clear DRAINED
    await env.apb.write(REG_IRQ_STATUS, 0x3 << (IRQ_DRAINED_SHIFT + 2))
    irq_status = await env.apb.read(REG_IRQ_STATUS)
    if irq_status & (0x3 << (IRQ_DRAINED_SHIFT + 2)):
        problems.append(f"IRQ_STATUS 0x{irq_status:x} after clearing DRAINED[2] and DRAINED[3]")
    await bench.host.set_ring_control(2, 0)
    await bench.host.set_ring_control(3, 0)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    await bench.wait()
    final_check(bench, problems, "drain")
    await env.finish()


@cocotb.test()
async def pause_and_drain_with_bursts_in_flight(dut):
    env, bench, config, rng = await start_queue_bench(dut, 237)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    queue = 1
    problems = []

    for control, name in ((RING_CTRL_PAUSE, "pause"), (RING_CTRL_DRAIN, "drain")):
        seq = bench.host.new_sequence(60 + control, config)
        bench.host.fill_random(seq, 300, rng)
        frames = [entry.page for entry in seq.entries]

        # Queue a long job and two more behind it
        streaming = await bench.submit(queue, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"{name}: streaming job")
        behind = [await bench.submit(queue, bench.attention(seq, 0, rng, start=number), label=f"{name}: job {number} behind it") for number in range(2)]

        # Request the pause or drain while a KV burst is out
        await poll_until(bench, lambda: any(kv_open(bench, frame) for frame in frames), every=2, what=f"a KV burst of the {name} job")
        await bench.host.set_ring_control(queue, control)
        requested = env.cycle
        bench.log.info("%s requested at cycle %d with a KV burst in flight", name, requested)

        if control == RING_CTRL_PAUSE:
            # Hold the head once the jobs already taken have finished
            await service_until(bench, lambda: streaming.record is not None, what="the streaming job's record")
            head_at_pause = await head(bench, queue)
            await env.cycles(QUIET_CYCLES)
            await bench.collect()
            if await head(bench, queue) != head_at_pause:
                problems.append(f"ring {queue} HEAD moved from {head_at_pause} while paused")
            waiting = [job for job in behind if (job.index - head_at_pause) % bench.host.ring_size[queue] < (bench.host.tails[queue] - head_at_pause) % bench.host.ring_size[queue]]
            problems += [f"{job.label} completed while its ring was paused" for job in waiting if job.record]
        else:
            # Every job announced before the drain must complete before DRAINED
            tail = await wait_drained(bench, queue)
            present = records_before(bench, tail)
            await bench.collect()
            problems += [f"{job.label} had no record at DRAINED[{queue}]" for job in [streaming] + behind if job.key not in present]
            status = await bench.host.ring_status(queue)
            if not status & RING_STATUS_PAUSED:
                problems.append(f"ring {queue} STATUS 0x{status:x} after its drain")
            await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))

        # Resume the ring
        await bench.host.set_ring_control(queue, 0)
        await bench.wait()
    final_check(bench, problems, "pause and drain with bursts in flight")
    await env.finish()


async def abort_round(bench, env, config, rng, victims, bystanders, abort):
    """Run victim jobs on ring 3 and bystander jobs on rings 0 and 1, and return the jobs and the abort cycle."""
    delays = []
    if abort:
        for seq in victims:
            for entry in seq.entries:
                start, end = frame_span(bench, entry.page)
                delays.append(env.mem.add_delay(start, end - start, SLOW_KV, write=False))
    doomed = [await bench.submit(3, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"{'abort' if abort else 'plain'} round: victim {seq.sequence}") for seq in victims]
    others = []
    for number, seq in enumerate(bystanders):
        others.append(await bench.submit(number % 2, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"{'abort' if abort else 'plain'} round: bystander {seq.sequence}"))
    abort_cycle = None
    late = []
    if abort:
        for job in doomed:
            job.allowed = {Status.ABORTED}
        frames = [entry.page for seq in victims for entry in seq.entries]
        await poll_until(bench, lambda: any(kv_open(bench, frame) for frame in frames), what="a victim KV burst in flight")
        await bench.host.set_ring_control(3, RING_CTRL_ABORT)
        abort_cycle = env.cycle
        status = await bench.host.ring_status(3)
        bench.log.info("ring 3 aborted at cycle %d, STATUS 0x%x", abort_cycle, status)
        late = [await bench.submit(3, bench.attention(bystanders[0], 0, rng, start=number), label=f"ring 3 job announced after the abort {number}") for number in range(2)]
    await bench.wait(jobs=doomed + others + late)
    for delay in delays:
        env.mem.delays.remove(delay)
    return doomed, others, late, abort_cycle


def kv_open(bench, frame):
    start, end = frame_span(bench, frame)
    return [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn.done_cycle is None]


@cocotb.test()
async def abort_with_bursts_in_flight(dut):
    env, bench, config, rng = await start_queue_bench(dut, 233)
    victims = [bench.host.new_sequence(10 + number, config) for number in range(4)]
    bystanders = [bench.host.new_sequence(20 + number, config) for number in range(3)]
    for seq in victims:
        bench.host.fill_random(seq, 200, rng)
    for seq in bystanders:
        bench.host.fill_random(seq, 300, rng)

    # Run without, then with the abort
    rng_state = rng.bit_generator.state
    _, plain_others, _, _ = await abort_round(bench, env, config, rng, victims, bystanders, abort=False)
    rng.bit_generator.state = rng_state
    doomed, others, late, abort_cycle = await abort_round(bench, env, config, rng, victims, bystanders, abort=True)

    problems = []
    for before, after in zip(plain_others, others):
        rows = config.group * 2
        if any(not np.array_equal(a, b) for a, b in zip(bench.host.job_outputs(before.descriptor, rows, config.head_dim), bench.host.job_outputs(after.descriptor, rows, config.head_dim))):
            problems.append(f"{after.label}: outputs differ from the run without the abort")
        if after.record.status != Status.SUCCESS:
            problems.append(f"{after.label}: {after.record.status_name}")
    problems += [f"{job.label}: {job.record.status_name}" for job in late if job.record.status != Status.SUCCESS]

    # Check each victim
    aborted = 0
    for seq, job in zip(victims, doomed):
        reads = []
        for entry in seq.entries:
            start, end = frame_span(bench, entry.page)
            reads += [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn.issue_cycle >= job.submitted]
        open_at_abort = [txn for txn in reads if txn.issue_cycle <= abort_cycle < txn.done_cycle]
        issued_after = [txn for txn in reads if txn.issue_cycle > abort_cycle + ABORT_SLACK]
        outputs = bench.writes_of(job.descriptor.out_addr, 2 * 64 * config.head_dim, ids={OUTPUT_WRITE_ID}) + bench.writes_of(job.descriptor.lse_addr, 4 * 64, ids={OUTPUT_WRITE_ID})
        record = record_write(bench, job)
        status = job.record.status
        aborted += status == Status.ABORTED
        allowed, since = abort_statuses(bench, job, abort_cycle)
        distance = "before its last write response" if since is None else f"{since} edges after its last write response"
        bench.log.info("%s: %s, %d KV bursts, %d open at the abort, %s", job.label, job.record.status_name, len(reads), len(open_at_abort), distance)
        if status not in allowed:
            problems.append(f"{job.label} was aborted {distance} and completed {job.record.status_name}, expected {' or '.join(Status(code).name for code in sorted(allowed))}")
        if open_at_abort and status != Status.ABORTED:
            problems.append(f"{job.label} had {len(open_at_abort)} bursts in flight at the abort and completed {job.record.status_name}")
        if not reads and not dispatched_by_q_read(bench, job) and status != Status.ABORTED:
            problems.append(f"{job.label} was never dispatched and completed {job.record.status_name}")
        if status == Status.ABORTED and issued_after:
            problems.append(f"{job.label} issued {len(issued_after)} KV bursts more than {ABORT_SLACK} cycles after the abort, first {issued_after[0]}")
        last = max([txn.done_cycle for txn in reads + outputs] or [0])
        if record.issue_cycle <= last:
            problems.append(f"{job.label}: record issued at cycle {record.issue_cycle}, before its last response at cycle {last}")
    if not aborted:
        problems.append("no victim completed aborted")
    status = await bench.host.ring_status(3)
    if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
        problems.append(f"ring 3 STATUS 0x{status:x} after the abort")
    bench.log.info("%d of %d victims aborted", aborted, len(doomed))
    final_check(bench, problems, "abort with bursts in flight")
    await env.finish()


def reuse_page(bench, seq, block, page):
    """Give a page to another sequence: write its rows there and point its entry at it."""
    spare = seq.entries[block].page
    seq.entries[block].page = page
    for position in range(block * seq.page, min(seq.length, (block + 1) * seq.page)):
        for plane, bits in ((0, seq.k_bits), (1, seq.v_bits)):
            bench.host.memory.write(seq.row_address(bench.host.pages, position, plane), bits[position].tobytes())
    bench.host.write_entry(seq, block)
    bench.host.pages.free(spare)


@cocotb.test()
async def abort_with_held_append(dut):
    env, bench, config, rng = await start_queue_bench(dut, 234)
    problems = []

    for number, hold in enumerate(("W data", "B response")):
        seq = bench.host.new_sequence(30 + number, config)
        bench.host.fill_random(seq, 40, rng)
        block = 2
        page = seq.entries[block].page
        rows = step_rows(bench, seq, 2, rng)
        descriptor = step_job(bench, seq, rows, rng)

        # Hold the append write, then abort its ring
        env.mem.hold_writes({APPEND_WRITE_ID}, data=hold == "W data", responses=hold == "B response")
        job = await bench.submit(3, descriptor, label=f"append with its {hold} held")
        job.allowed = {Status.ABORTED}
        start, end = frame_span(bench, page)
        await service_until(bench, lambda: bench.writes_of(start, end - start, ids={APPEND_WRITE_ID}), what="the append write address")
        await bench.host.set_ring_control(3, RING_CTRL_ABORT)
        aborted_at = env.cycle

        # Move the trusted rows and invalidate
        fresh = bench.host.pages.alloc()
        for position in range(block * seq.page, seq.length):
            for plane, bits in ((0, seq.k_bits), (1, seq.v_bits)):
                bench.host.memory.write(bench.host.pages.plane_address(fresh, plane) + (position % seq.page) * config.head_dim * 2, bits[position].tobytes())
        seq.entries[block].page = fresh
        bench.host.write_entry(seq, block)
        invalidation = await bench.submit(0, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence} with the {hold} held")
        await env.cycles(HOLD_CYCLES)
        await bench.collect()
        early = invalidation.record is not None
        if early:
            problems.append(f"{invalidation.label} completed while the append write was held")
        if job.record is not None:
            problems.append(f"{job.label} completed while its append write was held")

        # Reuse the page after the record
        other = bench.host.new_sequence(40 + number, config)
        bench.host.fill_random(other, 48, rng)
        if early:
            reuse_page(bench, other, block, page)
        env.mem.release_writes()
        await service_until(bench, lambda: invalidation.record is not None and job.record is not None, what="the records after the release")
        if not early:
            reuse_page(bench, other, block, page)

        # Check the status against the abort, which came before the append response
        allowed, since = abort_statuses(bench, job, aborted_at)
        if job.record.status not in allowed:
            problems.append(f"{job.label}: {job.record.status_name} after an abort at edge {aborted_at} with its append {hold} held, expected {' or '.join(Status(code).name for code in sorted(allowed))}")

        # Check the response order
        appends = bench.writes_of(start, end - start, ids={APPEND_WRITE_ID})
        fence = FenceCheck(bench, invalidation)
        problems += fence.problems
        last = max(txn.done_cycle for txn in appends)
        if fence.record_issue <= last:
            problems.append(f"{invalidation.label}: record issued at cycle {fence.record_issue}, the held append's response at cycle {last}")
        bench.log.info("%s: %s, append response at cycle %d, invalidation record at cycle %d", job.label, job.record.status_name, last, fence.record_issue)
        await bench.submit(1, bench.attention(other, 0, rng, qtok=2, start=0, end=48, qpos0=46), label=f"sequence {other.sequence} on the reused page")
        await bench.submit(1, bench.attention(seq, 0, rng, qtok=2, start=0, end=40, qpos0=38), label=f"sequence {seq.sequence} without the aborted rows")
        await bench.wait()
    final_check(bench, problems, "abort with a held append")
    await env.finish()


@cocotb.test()
async def failures_with_new_rows(dut):
    env, bench, config, rng = await start_queue_bench(dut, 235)
    bystander = bench.host.new_sequence(50, config)
    bench.host.fill_random(bystander, 200, rng)
    problems = []

    cases = ("bus error on a KV read", "bus error on the new-row read", "bus error on the append write", "invalid entry in the range", "invalid entry of the new row")
    for number, case in enumerate(cases):
        seq = bench.host.new_sequence(51 + number, config)
        bench.host.fill_random(seq, 120, rng)
        rows = step_rows(bench, seq, 2, rng)
        descriptor = step_job(bench, seq, rows, rng)

        # Break one thing the job needs
        injected = None
        expected = Status.BUS_ERROR
        append_page = seq.entries[seq.length // seq.page].page
        if case == "bus error on a KV read":
            injected = env.mem.inject_error(bench.host.pages.plane_address(seq.entries[5].page, 0), 64, write=False)
        elif case == "bus error on the new-row read":
            injected = env.mem.inject_error(descriptor.new_addr, 64, write=False)
        elif case == "bus error on the append write":
            start, end = frame_span(bench, append_page)
            injected = env.mem.inject_error(start, end - start, read=False)
        else:
            expected = Status.INVALID_TRANSLATION
            block = 3 if case == "invalid entry in the range" else seq.length // seq.page
            seq.entries[block].valid = False
            bench.host.write_entry(seq, block)

        # Run the step beside the other context
        other = await bench.submit(1, bench.attention(bystander, 0, rng, qtok=2, start=number, end=200, qpos0=190), label=f"bystander for the {case}")
        failing = await bench.submit(0, descriptor, label=f"step with a {case}")
        if expected == Status.INVALID_TRANSLATION:
            bench.expect_status(failing, expected)
        else:
            failing.allowed = {expected}
        await service_until(bench, lambda: failing.record is not None and other.record is not None, what=f"the records of the {case}")
        if failing.record.status != expected:
            problems.append(f"{failing.label}: {failing.record.status_name}, expected {expected.name}")
        if other.record.status != Status.SUCCESS:
            problems.append(f"{other.label}: {other.record.status_name}")

        # Repair, rerun and read back
        if injected is not None:
            env.mem.errors.remove(injected)
        for entry_block, entry in enumerate(seq.entries):
            if not entry.valid:
                entry.valid = True
                bench.host.write_entry(seq, entry_block)
        again = step_job(bench, seq, rows, rng)
        bench.host.record_append(seq, *rows)
        await bench.submit(0, again, label=f"the step again after the {case}")
        await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back after the {case}")
        await bench.wait()
    final_check(bench, problems, "failures with new rows")
    await env.finish()


@cocotb.test()
async def disable_lets_dispatched_jobs_finish(dut):
    env, bench, config, rng = await start_queue_bench(dut, 236)
    seq = bench.host.new_sequence(5, config)
    bench.host.fill_random(seq, 300, rng)
    jobs = [await bench.submit(number % 4, bench.attention(seq, 0, rng, start=number), label=f"job {number}") for number in range(12)]
    await bench.wait_dispatched(jobs[0])
    await env.apb.write(REG_CTRL, 0)
    heads = [await head(bench, queue) for queue in range(4)]
    dispatched = [job for job in jobs if await bench.dispatched(job)]

    # Let dispatched jobs finish while HEAD stays put
    await service_until(bench, lambda: all(job.record for job in dispatched), what="the records of the jobs dispatched before ENABLE was cleared")
    await env.cycles(QUIET_CYCLES)
    await bench.collect()
    later = [await head(bench, queue) for queue in range(4)]
    problems = []
    if later != heads:
        problems.append(f"HEAD moved from {heads} to {later} with ENABLE clear")
    problems += [f"{job.label} completed without being dispatched" for job in jobs if job not in dispatched and job.record is not None]
    problems += [f"{job.label} read its Q with ENABLE clear" for job in jobs if job not in dispatched and dispatched_by_q_read(bench, job)]
    if len(dispatched) == len(jobs):
        problems.append("every job was dispatched before ENABLE was cleared, so the case was not produced")
    bench.log.info("%d of %d jobs dispatched before ENABLE was cleared, HEAD %s", len(dispatched), len(jobs), heads)

    # Enable again
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    final_check(bench, problems, "disable")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_queue_control(config, case):
    run_cocotb("test_queue_control", config, testcase=case)
