"""Queue control, decode and bus errors in combination"""

import dataclasses

import cocotb
import numpy as np
import pytest
from helpers_ext import WIDEST, FenceCheck, TrackedBench, abort_statuses, descriptor_reads, final_check, frame_span, head_dim_for_build, poll_until, reads_while_disabled, record_write, service_until, start_bench
from sk_model import codec
from sk_model.engine import Access

from sk_tb.bench import CONTROL_READ_ID, COPY_READ_ID, COPY_WRITE_ID, KV_READ_IDS, RECORD_WRITE_ID, model_slot, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    IRQ_COMPLETION,
    IRQ_DRAINED_SHIFT,
    IRQ_ERROR,
    LINE_BYTES,
    RECORD_BYTES,
    REG_COUNTER_CLEAR,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_JOBS_DONE,
    REG_JOBS_FAILED,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    SLOT_COMMIT,
    CompletionRecord,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    frame_shift_for,
    ring_register,
    slot_register,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

RACE_RING = 2
RACE_SLOT = 1
RACE_TOKENS = 120
MARGIN = 4
QUIET_CYCLES = 2000
SLOW_KV = 400
SLOW_TAIL = 1200
FAST_BYTES = 4096
DECODE_TOKENS = 192
NEW_ROWS = 4
BROKEN_BLOCK = 2


def say(text):
    print(text, flush=True)


async def register(bench, address):
    return await bench.env.apb.read(address)


async def ring_head(bench, queue):
    return await register(bench, ring_register(queue, RING_HEAD)) & 0xFFFF


async def settle(bench, cycles=QUIET_CYCLES):
    """Let late or duplicate records arrive, then take them."""
    await bench.env.cycles(cycles)
    await bench.collect()


def frame_range(bench, frame):
    """Start and length of one frame."""
    start, end = frame_span(bench, frame)
    return start, end - start


def open_kv_reads(bench, frame):
    return [txn for txn in bench.reads_of(*frame_range(bench, frame), ids=KV_READ_IDS) if txn.done_cycle is None]


def require_status(problems, job, status):
    if job.record is None:
        problems.append(f"{job.label}: no record")
    elif job.record.status != status:
        problems.append(f"{job.label}: {job.record.status_name}, expected {status.name}")


def require_one_of(problems, job, statuses):
    if job.record is None:
        problems.append(f"{job.label}: no record")
    elif job.record.status not in statuses:
        problems.append(f"{job.label}: {job.record.status_name}, expected one of {[status.name for status in statuses]}")


def require_abort_status(problems, bench, job, edge):
    """Check a job of an aborted ring against the statuses the abort at edge allows."""
    allowed, since = abort_statuses(bench, job, edge)
    distance = "before its last write response" if since is None else f"{since} edges after its last write response"
    say(f"{job.label}: aborted at edge {edge} {distance}, completed {job.record.status_name.lower() if job.record else 'without a record'}")
    require_one_of(problems, job, {Status(code) for code in allowed})


# Slot commits against ring control


class SlotHistory:
    """The configurations one slot held, by generation, and the cycles of its commits."""

    def __init__(self, bench, slot, rng):
        self.bench = bench
        self.slot = slot
        self.rng = rng
        self.configs = {}
        self.commits = []
        self.sequences = {}

    def sequence(self, config):
        key = (config.head_dim, config.page)
        if key not in self.sequences:
            seq = self.bench.host.new_sequence(300 + len(self.sequences), config)
            self.bench.host.fill_random(seq, RACE_TOKENS, self.rng)
            self.sequences[key] = seq
        return self.sequences[key]

    async def commit(self, config):
        """Write the shadow copy and commit it, following the commit in the host and the model."""
        host = self.bench.host
        active = host.slots[self.slot]
        await host.program_slot(self.slot, config, commit=False)
        host.slots[self.slot] = active
        await self.bench.env.apb.write(slot_register(self.slot, SLOT_COMMIT), 1)
        generation = self.bench.engine.commit(self.slot, model_slot(config))
        host.slots[self.slot] = config
        host.generations[self.slot] = generation
        self.configs[generation] = config
        self.commits.append((self.bench.env.cycle, generation))
        return generation

    def descriptor(self, generation, qtok=1):
        """An attention descriptor naming one generation, shaped for that generation's configuration."""
        config = self.configs[generation]
        seq = self.sequence(config)
        host = self.bench.host
        active = host.slots[self.slot]
        host.slots[self.slot] = config
        try:
            start = int(self.rng.integers(0, seq.length // 2))
            q_bits = self.bench.query(self.rng, self.slot, qtok)
            return host.attention_job(seq, self.slot, q_bits, start, seq.length, seq.length - qtok, generation=generation)
        finally:
            host.slots[self.slot] = active

    async def submit(self, generation, label, racing=True, qtok=1):
        """Submit a job naming generation; the model runs it at that generation's configuration.

        A racing job may also fail with stale slot. A job that is not racing is run
        by the model against the slot as it stands, so call it only where dispatch
        is known to come after the last commit.
        """
        job = await self.bench.submit(RACE_RING, self.descriptor(generation, qtok), label=label, model=False)
        if not racing:
            self.bench.run_model(job)
            return job
        slots = self.bench.engine.state.slots
        saved = slots[self.slot]
        slots[self.slot] = dataclasses.replace(model_slot(self.configs[generation]), generation=generation)
        try:
            self.bench.run_model(job)
        finally:
            slots[self.slot] = saved
        self.bench.expect_status(job, Status.SUCCESS)
        job.allowed = {Status.STALE_SLOT}
        return job

    def stale_problems(self, jobs):
        """A job may fail with stale slot only when a commit fell between its doorbell and its record."""
        problems = []
        for job in jobs:
            if job.record is None or job.record.status != Status.STALE_SLOT:
                continue
            issued = record_write(self.bench, job).issue_cycle
            between = [generation for cycle, generation in self.commits if job.submitted - MARGIN <= cycle <= issued + MARGIN]
            if not between:
                problems.append(f"{job.label} failed with stale slot, but no commit fell between cycle {job.submitted} and its record at cycle {issued}")
        return problems


def race_configs(head_dim):
    return [
        SlotConfig(head_dim=head_dim, group=4, page=16),
        SlotConfig(head_dim=head_dim, group=8, page=32, causal=True),
        SlotConfig(head_dim=head_dim, group=2, page=16, window=24),
    ]


async def wait_drained(bench, queue, timeout_cycles=200_000):
    """Poll IRQ_STATUS until DRAINED[queue] is set, and return CRING_TAIL read right after."""
    bit = 1 << (IRQ_DRAINED_SHIFT + queue)
    deadline = bench.env.cycle + timeout_cycles
    while not await register(bench, REG_IRQ_STATUS) & bit:
        assert bench.env.cycle < deadline, f"DRAINED[{queue}] not raised within {timeout_cycles} cycles"
        await bench.env.cycles(32)
    return await register(bench, REG_CRING_TAIL) & 0xFFFF


@cocotb.test()
async def commits_against_abort_drain_and_pause(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(901)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    await bench.host.setup_ring(RACE_RING, 6)
    configs = race_configs(head_dim_for_build(128))
    history = SlotHistory(bench, RACE_SLOT, rng)
    for config in configs:
        history.sequence(config)
    problems = []
    racing = []

    # Commit while the ring is paused
    first = await history.commit(configs[0])
    history.configs[(first + 1) & 0xFFFF] = configs[1]
    await bench.host.set_ring_control(RACE_RING, RING_CTRL_PAUSE)
    held = []
    for number in range(6):
        descriptor = history.descriptor(first if number % 2 == 0 else first + 1, qtok=1 + number % 2)
        held.append(await bench.submit(RACE_RING, descriptor, label=f"paused: job {number} naming generation {descriptor.generation}", model=False))
    second = await history.commit(configs[1])
    for job in held:
        bench.run_model(job)
    await bench.host.set_ring_control(RACE_RING, 0)
    await bench.wait(jobs=held)
    for job in held:
        require_status(problems, job, Status.SUCCESS if job.descriptor.generation == second else Status.STALE_SLOT)
    say(f"commit under PAUSE: {sum(job.record.status == Status.STALE_SLOT for job in held)} stale, {sum(job.record.status == Status.SUCCESS for job in held)} run by cycle {env.cycle}")

    # Toggle PAUSE around commits while jobs dispatch
    generation = second
    for round_number in range(5):
        await bench.host.set_ring_control(RACE_RING, RING_CTRL_PAUSE)
        stale = [await history.submit(generation, f"toggle round {round_number}: held job {number}", racing=False) for number in range(2)]
        await env.cycles(int(rng.integers(0, 40)))
        generation = await history.commit(configs[(round_number + 2) % len(configs)])
        for job in stale:
            job.result = job.result.restated(Status.STALE_SLOT)
        racing += [await history.submit(generation, f"toggle round {round_number}: job {number}", qtok=1 + number % 3) for number in range(3)]
        await bench.host.set_ring_control(RACE_RING, 0)
        await env.cycles(int(rng.integers(0, 60)))
        await bench.collect()
    await bench.host.set_ring_control(RACE_RING, 0)
    await bench.wait()
    say(f"PAUSE toggles: {sum(job.record.status == Status.STALE_SLOT for job in racing)} of {len(racing)} racing jobs stale by cycle {env.cycle}")

    # Commit right after a drain request
    before = [await history.submit(generation, f"drain: job {number} before the request", qtok=1 + number % 2) for number in range(4)]
    racing += before
    head_before = bench.host.cring_head
    await bench.host.set_ring_control(RACE_RING, RING_CTRL_DRAIN)
    old = generation
    generation = await history.commit(configs[len(history.commits) % len(configs)])
    after = [await history.submit(generation, f"drain: job {number} after the request", racing=False) for number in range(2)]
    after.append(await history.submit(old, "drain: job after the request naming the old generation", racing=False))
    tail = await wait_drained(bench, RACE_RING)
    await bench.collect()
    written = (tail - head_before) % bench.host.cring_size
    for job in before:
        if job.record is None or (job.record.slot_index - head_before) % bench.host.cring_size >= written:
            problems.append(f"{job.label} had no record when DRAINED[{RACE_RING}] was raised")
    await settle(bench)
    problems += [f"{job.label} completed beyond the drain's recorded tail before PAUSE was cleared" for job in after if job.record is not None]
    status = await bench.host.ring_status(RACE_RING)
    if not status & RING_STATUS_PAUSED:
        problems.append(f"ring {RACE_RING} STATUS 0x{status:x} after the drain")
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + RACE_RING))
    await bench.host.set_ring_control(RACE_RING, 0)
    await bench.wait()
    for job in after:
        require_status(problems, job, Status.SUCCESS if job.descriptor.generation == generation else Status.STALE_SLOT)
    say(f"drain: {sum(job.record.status == Status.STALE_SLOT for job in before)} of {len(before)} jobs before the request stale by cycle {env.cycle}")

    # Pause, commit and abort with KV bursts in flight
    seqs = list(history.sequences.values())
    delays = [env.mem.add_delay(*frame_range(bench, entry.page), SLOW_KV, write=False) for seq in seqs for entry in seq.entries]
    victims = [await history.submit(generation, f"abort: job {number}", qtok=2) for number in range(6)]
    for job in victims:
        job.allowed = {Status.ABORTED}
    frames = [entry.page for seq in seqs for entry in seq.entries]
    await poll_until(bench, lambda: any(open_kv_reads(bench, frame) for frame in frames), every=4, what="a KV burst of the abort jobs")
    await bench.host.set_ring_control(RACE_RING, RING_CTRL_PAUSE)
    head_at_pause = await ring_head(bench, RACE_RING)
    old = generation
    generation = await history.commit(configs[len(history.commits) % len(configs)])
    await bench.host.set_ring_control(RACE_RING, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    aborted_at = env.cycle
    queued = [job for job in victims if (job.index - head_at_pause) % bench.host.ring_size[RACE_RING] < (bench.host.tails[RACE_RING] - head_at_pause) % bench.host.ring_size[RACE_RING]]
    for job in queued:
        job.result = job.result.restated(Status.ABORTED)
    late = [await history.submit(generation, f"abort: job {number} after the request", racing=False) for number in range(2)]
    late.append(await history.submit(old, "abort: job after the request naming the old generation", racing=False))
    await service_until(bench, lambda: all(job.record is not None for job in victims), what="the records of the aborted ring")
    for delay in delays:
        env.mem.delays.remove(delay)
    for job in victims:
        if job in queued:
            require_status(problems, job, Status.ABORTED)
        else:
            require_abort_status(problems, bench, job, aborted_at)
    problems += [f"{job.label} completed while its ring was paused" for job in late if job.record is not None]
    await bench.host.set_ring_control(RACE_RING, 0)
    await bench.wait()
    for job in late:
        require_status(problems, job, Status.SUCCESS if job.descriptor.generation == generation else Status.STALE_SLOT)
    status = await bench.host.ring_status(RACE_RING)
    if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
        problems.append(f"ring {RACE_RING} STATUS 0x{status:x} after the abort")
    say(f"abort: {len(queued)} of {len(victims)} jobs queued at the pause, {sum(job.record.status == Status.ABORTED for job in victims)} aborted by cycle {env.cycle}")

    await settle(bench)
    problems += history.stale_problems(racing)
    final_check(bench, problems, "commits against abort, drain and pause")
    await env.finish()


@cocotb.test()
async def abort_of_rejected_descriptors_with_engine_disabled(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(908)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(500, config)
    bench.host.fill_random(seq, 64, rng)
    lines = config.plane_bytes() // LINE_BYTES
    problems = []

    # Queue stale, rejected and valid descriptors with dispatch disabled
    await env.apb.write(REG_CTRL, 0)
    old = bench.host.generations[0]
    stale_descriptor = bench.attention(seq, 0, rng, qtok=1, start=0, end=seq.length)
    await bench.program_slot(0, config)
    descriptors = [
        ("stale attention", stale_descriptor),
        ("stale compress", CompressDescriptor(tag=bench.host.take_tag(), slot=0, generation=old, src_page=seq.entries[0].page, dst_page=bench.host.pages.alloc())),
        ("unknown opcode", raw_descriptor(0x41, bench.host.take_tag())),
        ("copy above half a frame", CopyDescriptor(tag=bench.host.take_tag(), src_page=seq.entries[1].page, dst_page=bench.host.pages.alloc(), k_lines=4095, v_lines=lines)),
        ("valid attention", bench.attention(seq, 0, rng, qtok=2, start=3, end=seq.length)),
        ("copy", CopyDescriptor(tag=bench.host.take_tag(), src_page=seq.entries[2].page, dst_page=bench.host.pages.alloc(), k_lines=lines, v_lines=lines)),
        ("invalidation", InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence)),
    ]
    queued = []
    for name, descriptor in descriptors:
        job = await bench.submit(1, descriptor, label=f"{name} queued with ENABLE clear")
        job.result = job.result.restated(Status.ABORTED)
        queued.append(job)
    await settle(bench)
    problems += [f"{job.label} completed with ENABLE clear before the abort" for job in queued if job.record is not None]
    say(f"{len(queued)} descriptors held with ENABLE clear by cycle {env.cycle}")

    # Abort with ENABLE still clear
    await bench.host.set_ring_control(1, RING_CTRL_ABORT)
    aborted_at = env.cycle
    later = [await bench.submit(1, bench.attention(seq, 0, rng, qtok=1, start=number, end=seq.length), label=f"job {number} announced after the abort") for number in range(2)]
    await service_until(bench, lambda: all(job.record is not None for job in queued), what="the aborted records with ENABLE clear")
    await settle(bench)
    for job in queued:
        require_status(problems, job, Status.ABORTED)
    problems += [f"{job.label} completed with ENABLE clear" for job in later if job.record is not None]
    status = await bench.host.ring_status(1)
    if status & RING_STATUS_ABORTING:
        problems.append(f"ring 1 STATUS 0x{status:x} after the abort")
    say(f"abort with ENABLE clear: {sum(job.record is not None and job.record.status == Status.ABORTED for job in queued)} of {len(queued)} aborted by cycle {env.cycle}")

    # Enable again
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    enabled_at = env.cycle
    await bench.wait()
    for job in later:
        require_status(problems, job, Status.SUCCESS)

    # Check that ENABLE clear held back every descriptor read the abort did not need
    problems += reads_while_disabled(bench, queued, aborted_at)
    problems += reads_while_disabled(bench, later, enabled_at)
    say(f"descriptor reads: queued ones from cycle {min((txn.valid_cycle for job in queued for txn in descriptor_reads(bench, job)), default=None)} after the abort at edge {aborted_at}, later ones from cycle {min((txn.valid_cycle for job in later for txn in descriptor_reads(bench, job)), default=None)} after ENABLE at edge {enabled_at}")
    final_check(bench, problems, "abort of rejected descriptors with the engine disabled")
    await env.finish()


@cocotb.test()
async def abort_of_paused_ring_with_drain_waiting(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(910)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(600, config)
    bench.host.fill_random(seq, 96, rng)
    drained = 1 << (IRQ_DRAINED_SHIFT + 3)
    problems = []

    # Queue jobs on a paused ring and request a drain
    await bench.host.set_ring_control(3, RING_CTRL_PAUSE)
    queued = [await bench.submit(3, bench.attention(seq, 0, rng, qtok=1, start=number, end=seq.length), label=f"job {number} on the paused ring") for number in range(3)]
    for job in queued:
        job.result = job.result.restated(Status.ABORTED)
    await bench.host.set_ring_control(3, RING_CTRL_PAUSE | RING_CTRL_DRAIN)
    await env.cycles(QUIET_CYCLES // 4)

    # Abort while the drain waits for PAUSE to clear
    await bench.host.set_ring_control(3, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    beyond = await bench.submit(3, bench.attention(seq, 0, rng, qtok=2, start=4, end=seq.length), label="job announced after the abort")
    deadline = env.cycle + 100_000
    while any(job.record is None for job in queued):
        assert env.cycle < deadline, "the aborted jobs did not complete on the paused ring"
        await take_records(bench)
        await env.cycles(64)
    await env.cycles(QUIET_CYCLES)
    await take_records(bench)
    irq_status = await register(bench, REG_IRQ_STATUS)
    status = await bench.host.ring_status(3)
    say(f"aborted with the drain waiting: IRQ_STATUS 0x{irq_status:x}, ring 3 STATUS 0x{status:x}")
    if irq_status & drained:
        problems.append(f"DRAINED[3] raised while PAUSE was still set (IRQ_STATUS 0x{irq_status:x})")
    if beyond.record is not None:
        problems.append(f"{beyond.label} completed while the ring was paused")

    # Clear PAUSE and let the drain end
    await bench.host.set_ring_control(3, 0)
    deadline = env.cycle + 100_000
    while not await register(bench, REG_IRQ_STATUS) & drained:
        assert env.cycle < deadline, "DRAINED[3] not raised after PAUSE was cleared"
        await env.cycles(32)
    await env.cycles(QUIET_CYCLES)
    await take_records(bench)
    status = await bench.host.ring_status(3)
    control = await register(bench, ring_register(3, RING_CTRL))
    say(f"drain ended: ring 3 STATUS 0x{status:x}, CTRL 0x{control:x}, job after the abort {beyond.record.status_name.lower() if beyond.record else 'held'}")
    if status & (RING_STATUS_DRAINING | RING_STATUS_ABORTING):
        problems.append(f"ring 3 STATUS 0x{status:x} after the drain")
    await env.apb.write(REG_IRQ_STATUS, drained)
    await bench.host.set_ring_control(3, 0)
    await bench.wait()
    for job in queued:
        require_status(problems, job, Status.ABORTED)
    require_status(problems, beyond, Status.SUCCESS)
    final_check(bench, problems, "abort of a paused ring with a drain waiting")
    await env.finish()


@cocotb.test()
async def abort_over_unreadable_descriptor(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(911)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(700, config)
    bench.host.fill_random(seq, 96, rng)
    problems = []

    # Place three descriptors on the paused ring, the middle one unreadable
    await bench.host.set_ring_control(2, RING_CTRL_PAUSE)
    jobs = [bench.place(2, bench.attention(seq, 0, rng, qtok=1, start=number, end=seq.length), label=f"descriptor {number} on the paused ring", model=number != 1) for number in range(3)]
    unreadable = jobs[1]
    del bench.jobs[unreadable.key]
    unreadable.record_tag = 0
    bench.jobs[unreadable.key] = unreadable
    unreadable.result = bench.engine.unreadable(2, unreadable.index)
    for job in (jobs[0], jobs[2]):
        job.result = job.result.restated(Status.ABORTED)
    address = bench.host.rings[2] + DESCRIPTOR_BYTES * unreadable.index
    error = env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, port="r0", ids={CONTROL_READ_ID})
    await bench.host.doorbell(2)
    await env.cycles(QUIET_CYCLES // 2)
    await take_records(bench)
    problems += [f"{job.label} completed while its ring was paused" for job in jobs if job.record is not None]

    # Abort, then announce more
    await bench.host.set_ring_control(2, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    await service_until(bench, lambda: all(job.record is not None for job in jobs), what="the records of the aborted ring")
    env.mem.remove_error(error)
    await bench.host.set_ring_control(2, 0)
    later = [await bench.submit(2, bench.attention(seq, 0, rng, qtok=2, start=number, end=seq.length), label=f"job {number} after the abort") for number in range(2)]
    await bench.wait()
    await settle(bench)
    for job in (jobs[0], jobs[2]):
        require_status(problems, job, Status.ABORTED)
    require_status(problems, unreadable, Status.BUS_ERROR)
    for job in later:
        require_status(problems, job, Status.SUCCESS)
    failed = [txn for txn in bench.reads_of(address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.error_beats]
    if not failed:
        problems.append("no read of the unreadable descriptor got an error, so the case was not produced")
    say(f"abort over an unreadable descriptor: {', '.join(f'{job.label} {job.record.status_name.lower()} tag {job.record.tag}' for job in jobs if job.record)}, {len(failed)} failed descriptor reads")
    final_check(bench, problems, "abort over an unreadable descriptor")
    await env.finish()


@cocotb.test()
async def compress_against_commit_and_abort(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(912)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    head_dim = head_dim_for_build(128)
    narrow = SlotConfig(head_dim=head_dim, group=4, page=16)
    wide = SlotConfig(head_dim=head_dim, group=4, page=32)
    sources = {}
    for config in (narrow, wide):
        seq = bench.host.new_sequence(800 + config.page, config)
        bench.host.fill_random(seq, 2 * config.page, rng)
        sources[config.page] = seq
    history = SlotHistory(bench, 2, rng)
    first = await history.commit(narrow)
    problems = []

    def compress(generation, page, block=0):
        return CompressDescriptor(tag=bench.host.take_tag(), slot=2, generation=generation, src_page=sources[page].entries[block].page, dst_page=bench.host.pages.alloc())

    # Commit under PAUSE with compresses naming both generations
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    held = [
        await bench.submit(1, compress(first, 16), label="compress naming the old generation", model=False),
        await bench.submit(1, compress(first + 1, 32), label="compress naming the new generation", model=False),
        await bench.submit(1, compress(first, 16, 1), label="second compress naming the old generation", model=False),
    ]
    second = await history.commit(wide)
    for job in held:
        bench.run_model(job)
    await bench.host.set_ring_control(1, 0)
    await bench.wait(jobs=held)
    for job in held:
        require_status(problems, job, Status.SUCCESS if job.descriptor.generation == second else Status.STALE_SLOT)
    say(f"compress under a commit: {', '.join(job.record.status_name.lower() for job in held)} by cycle {env.cycle}")

    # Abort compresses queued on a paused ring, one of them stale
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    queued = [await bench.submit(1, compress(generation, 32 if generation == second else 16, 1), label=f"compress naming generation {generation} on the paused ring") for generation in (second, second - 1, second)]
    third = await history.commit(wide)
    for job in queued:
        job.result = job.result.restated(Status.ABORTED)
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    await service_until(bench, lambda: all(job.record is not None for job in queued), what="the aborted compresses")
    await bench.host.set_ring_control(1, 0)
    last = await bench.submit(1, compress(third, 32), label="compress after the abort")
    await bench.wait()
    for job in queued:
        require_status(problems, job, Status.ABORTED)
    require_status(problems, last, Status.SUCCESS)
    say(f"aborted compresses: {', '.join(job.record.status_name.lower() for job in queued)}, then {last.record.status_name.lower()}")
    final_check(bench, problems, "compress against commit and abort")
    await env.finish()


@cocotb.test()
async def drain_requested_while_aborting(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(914)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    slow = bench.host.new_sequence(900, config)
    bench.host.fill_random(slow, 160, rng)
    quick = bench.host.new_sequence(901, config)
    bench.host.fill_random(quick, 48, rng)
    delays = [env.mem.add_delay(*frame_range(bench, entry.page), SLOW_KV, write=False) for entry in slow.entries]
    drained = 1 << (IRQ_DRAINED_SHIFT + 1)
    problems = []

    # Abort slow jobs, then request a drain while the ring is still aborting
    doomed = [await bench.submit(1, bench.attention(slow, 0, rng, qtok=2, start=8 * number, end=slow.length), label=f"slow job {number}") for number in range(3)]
    for job in doomed:
        job.allowed = {Status.ABORTED}
    await poll_until(bench, lambda: any(open_kv_reads(bench, entry.page) for entry in slow.entries), every=4, what="a slow KV burst")
    await bench.host.set_ring_control(1, RING_CTRL_ABORT)
    aborted_at = env.cycle
    inside = await bench.submit(1, bench.attention(quick, 0, rng, qtok=1, start=2, end=quick.length), label="job announced after the abort, before the drain")
    status = await bench.host.ring_status(1)
    await bench.host.set_ring_control(1, RING_CTRL_DRAIN)
    head_before = bench.host.cring_head
    outside = await bench.submit(1, bench.attention(quick, 0, rng, qtok=1, start=4, end=quick.length), label="job announced after the drain request")
    say(f"drain requested at cycle {env.cycle} with ring 1 STATUS 0x{status:x} after the abort")
    if not status & RING_STATUS_ABORTING:
        problems.append(f"ring 1 STATUS 0x{status:x} right after the abort, so the drain may not have met the abort")

    # Wait for the drain's end
    tail = await wait_drained(bench, 1)
    present = records_up_to(bench, tail)
    for delay in delays:
        env.mem.delays.remove(delay)
    problems += [f"{job.label} had no record when DRAINED[1] was raised" for job in doomed + [inside] if job.key not in present]
    await settle(bench)
    if outside.record is not None:
        problems.append(f"{outside.label} completed before PAUSE was cleared")
    status = await bench.host.ring_status(1)
    if not status & RING_STATUS_PAUSED or status & (RING_STATUS_DRAINING | RING_STATUS_ABORTING):
        problems.append(f"ring 1 STATUS 0x{status:x} after the drain")
    await env.apb.write(REG_IRQ_STATUS, drained)
    await bench.host.set_ring_control(1, 0)
    await bench.wait()
    for job in doomed:
        require_abort_status(problems, bench, job, aborted_at)
    require_status(problems, inside, Status.SUCCESS)
    require_status(problems, outside, Status.SUCCESS)
    say(f"records: {', '.join(f'{job.label} {job.record.status_name.lower()}' for job in doomed + [inside, outside])}, {(tail - head_before) % bench.host.cring_size} written before DRAINED")
    final_check(bench, problems, "drain requested while aborting")
    await env.finish()


# Decode errors against abort and invalidation


def compress_block(bench, seq, block, short_v=0):
    """Store one block as compressed planes, the V plane short by short_v lines."""
    rows = slice(block * seq.page, (block + 1) * seq.page)
    k_stream, v_stream = codec.encode_planes(np.stack([seq.k_bits[rows].ravel(), seq.v_bits[rows].ravel()]))
    bench.host.set_compressed(seq, block, k_stream, v_stream)
    entry = seq.entries[block]
    entry.v_lines -= short_v
    bench.host.write_entry(seq, block)
    return entry


async def decode_setup(dut, seed, cring_log2=6):
    env = await TopEnv(dut).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([WIDEST]))
    await bench.setup(cring_log2=cring_log2)
    rng = np.random.default_rng(seed)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=64)
    await bench.program_slot(0, config)
    broken = bench.host.new_sequence(100, config)
    bench.host.fill_random(broken, DECODE_TOKENS, rng)
    compress_block(bench, broken, 1)
    entry = compress_block(bench, broken, BROKEN_BLOCK, short_v=1)
    other = bench.host.new_sequence(101, config)
    bench.host.fill_random(other, DECODE_TOKENS, rng)
    compress_block(bench, other, 1)
    say(f"sequence {broken.sequence}: block {BROKEN_BLOCK} compressed, K {entry.k_lines} lines, V {entry.v_lines} lines, one short")
    return env, bench, rng, broken, other


async def broken_job(bench, rng, seq, queue, label, qtok=4, start=0):
    job = await bench.submit(queue, bench.attention(seq, 0, rng, qtok=qtok, start=start, end=seq.length), label=label)
    bench.expect_status(job, Status.DECODE_ERROR)
    return job


def plane_reads(bench, frame, plane, since):
    """KV reads of one plane of a frame issued since a cycle."""
    start = bench.host.pages.plane_address(frame, plane)
    half = 1 << (bench.host.pages.frame_shift - 1)
    return [txn for txn in bench.reads_of(start, half, ids=KV_READ_IDS) if txn.issue_cycle >= since]


def slow_tails(bench, frame, cycles):
    """Slow the reads of both planes of a frame past their first 4 KiB, so that a plane is read in part."""
    half = 1 << (bench.host.pages.frame_shift - 1)
    return [bench.env.mem.add_delay(bench.host.pages.plane_address(frame, plane) + FAST_BYTES, half - FAST_BYTES, cycles, write=False) for plane in (0, 1)]


@cocotb.test()
async def decode_error_against_abort_and_invalidation(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 902)
    entry = broken.entries[BROKEN_BLOCK]
    frame = entry.page
    problems = []

    for case in ("abort", "invalidation", "invalidation and abort", "invalidation of a rewritten entry"):
        abort = "abort" in case
        invalidate = "invalidation" in case
        rewrite = "rewritten" in case
        ring = 3 if abort else 0
        delays = slow_tails(bench, frame, SLOW_TAIL if rewrite else SLOW_KV)

        # Start the broken job beside the other context
        bystander = await bench.submit(1, bench.attention(other, 0, rng, qtok=4, start=0, end=other.length), label=f"{case}: other context")
        job = await broken_job(bench, rng, broken, ring, f"{case}: V plane of block {BROKEN_BLOCK} one line short")
        behind = await bench.submit(ring, bench.attention(other, 0, rng, qtok=2, start=5, end=other.length), label=f"{case}: job behind it")
        if abort:
            job.allowed = {Status.ABORTED}
            behind.allowed = {Status.ABORTED}
        if rewrite:
            job.allowed = {Status.FORMAT_MISMATCH}

        # Act once the V plane is read in part
        def partly_read():
            reads = plane_reads(bench, frame, 1, job.submitted)
            return any(txn.done_cycle is not None for txn in reads) and any(txn.done_cycle is None for txn in reads)

        await poll_until(bench, partly_read, every=2, what=f"{case}: the V plane of the compressed block read in part")
        done = len([txn for txn in plane_reads(bench, frame, 1, job.submitted) if txn.done_cycle is not None])
        say(f"{case}: V plane read in part at cycle {env.cycle}, {done} of its bursts done")
        fence = None
        if rewrite:
            entry.v_lines += 1
            bench.host.write_entry(broken, BROKEN_BLOCK)
        if invalidate:
            fence = await bench.submit(2, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=broken.sequence), label=f"{case}: invalidate sequence {broken.sequence}")
        if abort:
            await bench.host.set_ring_control(ring, RING_CTRL_ABORT)
            aborted_at = env.cycle
        await bench.wait(jobs=[job, behind, bystander] + ([fence] if fence else []))
        for delay in delays:
            env.mem.delays.remove(delay)
        await settle(bench)

        # Check the records
        if abort:
            require_one_of(problems, job, {Status.ABORTED, Status.DECODE_ERROR})
            require_abort_status(problems, bench, behind, aborted_at)
        elif rewrite:
            require_one_of(problems, job, {Status.DECODE_ERROR, Status.FORMAT_MISMATCH})
        else:
            require_status(problems, job, Status.DECODE_ERROR)
        require_status(problems, bystander, Status.SUCCESS)
        if fence is not None:
            require_status(problems, fence, Status.SUCCESS)
            check = FenceCheck(bench, fence)
            problems += check.problems
            bursts = ", ".join(f"0x{txn.addr:x}x{txn.length} {txn.issue_cycle}-{txn.done_cycle}" for txn in plane_reads(bench, frame, 1, job.submitted))
            say(f"{case}: V plane bursts {bursts}, invalidation descriptor at cycle {check.start}, its record at cycle {check.record_issue}")
        if abort:
            status = await bench.host.ring_status(ring)
            if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
                problems.append(f"{case}: ring {ring} STATUS 0x{status:x} after the abort")
        say(f"{case}: broken job {job.record.status_name.lower()}, job behind it {behind.record.status_name.lower()}, other context {bystander.record.status_name.lower()}")

    # Make the entry short again
    entry.v_lines -= 1
    bench.host.write_entry(broken, BROKEN_BLOCK)
    fence = await bench.submit(2, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=broken.sequence), label=f"invalidate sequence {broken.sequence} after making the entry short again")
    await bench.wait(jobs=[fence])

    # Run the broken job and the other context once more
    again = await broken_job(bench, rng, broken, 3, "broken job again after the aborts")
    more = await bench.submit(1, bench.attention(other, 0, rng, qtok=8, start=0, end=other.length), label="other context again")
    await bench.wait(jobs=[again, more])
    say(f"again: {again.record.status_name.lower()}, {more.record.status_name.lower()} by cycle {env.cycle}")
    final_check(bench, problems, "decode error against abort and invalidation")
    await env.finish()


@cocotb.test()
async def drain_abort_and_fence_on_busy_rings(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(905)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    slow = bench.host.new_sequence(400, config)
    bench.host.fill_random(slow, 160, rng)
    quick = bench.host.new_sequence(401, config)
    bench.host.fill_random(quick, 64, rng)
    delays = [env.mem.add_delay(*frame_range(bench, entry.page), SLOW_KV, write=False) for entry in slow.entries]
    problems = []

    # Slow jobs on ring 1
    running = [await bench.submit(1, bench.attention(slow, 0, rng, qtok=2, start=16 * number, end=slow.length), label=f"slow job {number} on ring 1") for number in range(3)]
    for job in running:
        job.allowed = {Status.ABORTED}
    await poll_until(bench, lambda: any(open_kv_reads(bench, entry.page) for entry in slow.entries), every=4, what="a slow KV burst")

    # An invalidation waiting on its fence, then an abort of its ring
    fence = await bench.submit(2, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=slow.sequence), label=f"invalidate sequence {slow.sequence} on ring 2")
    behind = await bench.submit(2, bench.attention(quick, 0, rng, qtok=2, start=0, end=quick.length), label="job behind the invalidation on ring 2")
    behind.allowed = {Status.ABORTED}
    await bench.wait_dispatched(fence)
    if fence.record is not None:
        problems.append(f"{fence.label} completed before the abort, so the case was not produced")
    await bench.host.set_ring_control(2, RING_CTRL_ABORT)
    fence_ring_aborted_at = env.cycle
    say(f"ring 2 aborted at cycle {env.cycle} with the invalidation dispatched and waiting")

    # Drain ring 1, announce one more, then abort it
    await bench.host.set_ring_control(1, RING_CTRL_DRAIN)
    beyond = await bench.submit(1, bench.attention(quick, 0, rng, qtok=1, start=3, end=quick.length), label="job announced on ring 1 after the drain request")
    beyond.result = beyond.result.restated(Status.ABORTED)
    await bench.host.set_ring_control(1, RING_CTRL_DRAIN | RING_CTRL_ABORT)
    slow_ring_aborted_at = env.cycle
    say(f"ring 1 drained and then aborted at cycle {env.cycle}")
    after = await bench.submit(1, bench.attention(quick, 0, rng, qtok=2, start=5, end=quick.length), label="job announced on ring 1 after the abort")
    await service_until(bench, lambda: all(job.record is not None for job in running + [fence, behind, beyond]), what="the records of both rings")
    for delay in delays:
        env.mem.delays.remove(delay)
    await settle(bench)

    # Check the drain's end and the held job
    irq_status = bench.host.irq_seen | await register(bench, REG_IRQ_STATUS)
    if not irq_status & (1 << (IRQ_DRAINED_SHIFT + 1)):
        problems.append(f"DRAINED[1] not raised after every descriptor up to the drain's tail completed (IRQ_STATUS 0x{irq_status:x})")
    status = await bench.host.ring_status(1)
    if not status & RING_STATUS_PAUSED or status & RING_STATUS_ABORTING:
        problems.append(f"ring 1 STATUS 0x{status:x} after the drain and the abort")
    if after.record is not None:
        problems.append(f"{after.label} completed before PAUSE was cleared")
    await bench.host.set_ring_control(1, 0)
    await bench.wait()
    require_status(problems, fence, Status.SUCCESS)
    problems += FenceCheck(bench, fence).problems
    require_status(problems, beyond, Status.ABORTED)
    require_status(problems, after, Status.SUCCESS)
    for job in running:
        require_abort_status(problems, bench, job, slow_ring_aborted_at)
    require_abort_status(problems, bench, behind, fence_ring_aborted_at)
    for queue in (1, 2):
        status = await bench.host.ring_status(queue)
        if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
            problems.append(f"ring {queue} STATUS 0x{status:x} at the end")
    statuses = ", ".join(f"{job.label} {job.record.status_name.lower()}" for job in running + [fence, behind, beyond, after])
    say(f"records: {statuses}")
    final_check(bench, problems, "drain, abort and fence on busy rings")
    await env.finish()


@cocotb.test()
async def finished_jobs_behind_full_completion_ring_against_abort(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 906, cring_log2=2)
    pages = bench.host.pages
    config = bench.host.slots[0]
    problems = []

    # Fill the completion ring without reading it
    fillers = [await bench.submit(0, bench.attention(other, 0, rng, qtok=1, start=number, end=other.length), label=f"filler {number}") for number in range(bench.host.cring_size - 1)]
    await poll_until(bench, lambda: len([txn for txn in env.mem.w.log if txn.id == RECORD_WRITE_ID and txn.done_cycle is not None]) >= len(fillers), what="the filler records")

    # Let a decode error, a failed copy and a success finish behind it, with little compute so that the smallest build finishes them early
    failing = await broken_job(bench, rng, broken, 3, "decode error behind the full completion ring", qtok=1, start=BROKEN_BLOCK * broken.page)
    lines = config.plane_bytes() // LINE_BYTES
    source = other.entries[0].page
    frame = pages.alloc()
    error = env.mem.inject_error(pages.plane_address(source, 0), LINE_BYTES, write=False, port="r1", ids={COPY_READ_ID}, bursts=1)
    copy = await bench.submit(3, CopyDescriptor(tag=bench.host.take_tag(), src_page=source, dst_page=frame, k_lines=lines, v_lines=lines), label="copy with a read error behind the full completion ring")
    failed_copy(copy, bench, frame)
    finished = await bench.submit(3, bench.attention(other, 0, rng, qtok=1, start=other.length - 20, end=other.length), label="success behind the full completion ring")
    waiting = [failing, copy, finished]

    def quiet():
        outputs = bench.writes_of(finished.descriptor.out_addr, 2 * config.group * config.head_dim)
        return outputs and all(txn.done_cycle is not None for port in env.mem.ports for txn in port.log) and error.hits > 0

    await poll_until(bench, quiet, every=16, what="every transaction of the waiting jobs")
    await env.cycles(QUIET_CYCLES)
    open_ones = [txn for port in env.mem.ports for txn in port.log if txn.done_cycle is None]
    if open_ones:
        problems.append(f"{len(open_ones)} transactions open before the abort, first {open_ones[0]}")
    await bench.host.set_ring_control(3, RING_CTRL_ABORT)
    aborted_at = env.cycle
    late = await bench.submit(3, bench.attention(other, 0, rng, qtok=1, start=11, end=other.length), label="job announced after the abort")
    say(f"ring 3 aborted at cycle {aborted_at} with {len(waiting)} finished jobs waiting for completion ring space")

    # Read the records
    await bench.wait()
    env.mem.remove_error(error)
    await settle(bench)
    require_status(problems, failing, Status.DECODE_ERROR)
    require_status(problems, copy, Status.BUS_ERROR)
    require_status(problems, finished, Status.SUCCESS)
    require_status(problems, late, Status.SUCCESS)
    say(f"records: {', '.join(f'{job.label} {job.record.status_name.lower()}' for job in waiting + [late])}")
    final_check(bench, problems, "finished jobs behind a full completion ring against an abort")
    await env.finish()


@cocotb.test()
async def decode_error_in_appending_step(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 907)
    entry = broken.entries[BROKEN_BLOCK]
    shape = (NEW_ROWS, broken.config.head_dim)
    rows = (to_bf16_bits(rng.standard_normal(shape)), to_bf16_bits(rng.standard_normal(shape)))
    bench.host.reserve(broken, NEW_ROWS)
    bench.poison_rows(broken, broken.length, broken.length + NEW_ROWS)
    problems = []

    def step():
        qpos0 = broken.length
        return bench.host.attention_job(broken, 0, bench.query(rng, 0, NEW_ROWS), 0, qpos0 + NEW_ROWS, qpos0, *rows)

    for case in ("abort", "decode error"):
        abort = case == "abort"
        ring = 3 if abort else 0
        delays = slow_tails(bench, entry.page, SLOW_KV)

        # Run the step beside an appending job of the other context
        neighbour = await bench.submit(1, bench.appending(other, 0, rng, 3), label=f"{case}: appending job of the other context")
        job = await bench.submit(ring, step(), label=f"{case}: step appending {NEW_ROWS} rows over the short V plane")
        bench.expect_status(job, Status.DECODE_ERROR)
        if abort:
            job.allowed = {Status.ABORTED}
            await poll_until(bench, lambda: plane_reads(bench, entry.page, 1, job.submitted), every=2, what="a read of the V plane")
            await bench.host.set_ring_control(ring, RING_CTRL_ABORT)
        await bench.wait(jobs=[job, neighbour])
        for delay in delays:
            env.mem.delays.remove(delay)
        require_one_of(problems, job, {Status.ABORTED, Status.DECODE_ERROR} if abort else {Status.DECODE_ERROR})
        require_status(problems, neighbour, Status.SUCCESS)
        say(f"{case}: step {job.record.status_name.lower()}, other context {neighbour.record.status_name.lower()} by cycle {env.cycle}")

    # Repair the entry, invalidate, and run the step again
    entry.v_lines += 1
    bench.host.write_entry(broken, BROKEN_BLOCK)
    fence = await bench.submit(2, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=broken.sequence), label=f"invalidate sequence {broken.sequence} after the repair")
    await bench.wait(jobs=[fence])
    again = await bench.submit(0, step(), label="the step again after the repair")
    bench.host.record_append(broken, *rows)
    readback = await bench.submit(0, bench.attention(broken, 0, rng, qtok=2, start=0, end=broken.length), label="read back over the appended rows")
    await bench.wait()
    for job in (fence, again, readback):
        require_status(problems, job, Status.SUCCESS)
    await settle(bench)
    say(f"repair: {again.record.status_name.lower()}, read back {readback.record.status_name.lower()} by cycle {env.cycle}")
    final_check(bench, problems, "decode error in an appending step")
    await env.finish()


def records_up_to(bench, tail):
    """Keys of the records read so far and of those in the completion ring up to tail."""
    keys = {job.key for job in bench.jobs.values() if job.record is not None}
    index = bench.host.cring_head
    while index != tail:
        record = CompletionRecord.decode(bench.host.memory.read(bench.host.cring_base + RECORD_BYTES * index, RECORD_BYTES))
        keys.add((record.queue, record.ring_index, record.tag))
        index = (index + 1) % bench.host.cring_size
    return keys


@cocotb.test()
async def drain_behind_full_completion_ring(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 909, cring_log2=2)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    drained = 1 << (IRQ_DRAINED_SHIFT + 2)
    problems = []

    # Fill the completion ring without reading it
    fillers = [await bench.submit(0, bench.attention(other, 0, rng, qtok=1, start=number, end=other.length), label=f"filler {number}") for number in range(bench.host.cring_size - 1)]
    await poll_until(bench, lambda: len([txn for txn in env.mem.w.log if txn.id == RECORD_WRITE_ID and txn.done_cycle is not None]) >= len(fillers), what="the filler records")

    # Drain ring 2 with a success, a decode error and a stale job before the request
    before = [await bench.submit(2, bench.attention(other, 0, rng, qtok=2, start=9, end=other.length), label="success before the drain")]
    before.append(await broken_job(bench, rng, broken, 2, "decode error before the drain", qtok=1, start=BROKEN_BLOCK * broken.page))
    stale = bench.attention(other, 0, rng, qtok=1, start=1, end=other.length)
    stale.generation = (stale.generation + 1) & 0xFFFF
    before.append(await bench.submit(2, stale, label="stale job before the drain"))
    await bench.host.set_ring_control(2, RING_CTRL_DRAIN)
    after = await bench.submit(2, bench.attention(other, 0, rng, qtok=1, start=13, end=other.length), label="job after the drain request")
    await env.cycles(3 * QUIET_CYCLES)
    irq_status = await register(bench, REG_IRQ_STATUS)
    status = await bench.host.ring_status(2)
    if irq_status & drained:
        problems.append(f"DRAINED[2] raised while the completion ring was full (IRQ_STATUS 0x{irq_status:x})")
    if not status & RING_STATUS_DRAINING:
        problems.append(f"ring 2 STATUS 0x{status:x}: the drain ended while its records could not be written")
    say(f"completion ring full for {3 * QUIET_CYCLES} cycles: IRQ_STATUS 0x{irq_status:x}, ring 2 STATUS 0x{status:x}")

    # Read records one round at a time until DRAINED
    deadline = env.cycle + 200_000
    while True:
        irq_status = await register(bench, REG_IRQ_STATUS)
        if irq_status & drained:
            tail = await register(bench, REG_CRING_TAIL) & 0xFFFF
            break
        assert env.cycle < deadline, "DRAINED[2] not raised after the completion ring was read"
        await take_records(bench)
        await env.cycles(64)
    present = records_up_to(bench, tail)
    problems += [f"{job.label} had no record when DRAINED[2] was raised" for job in before if job.key not in present]
    await settle(bench)
    if after.record is not None:
        problems.append(f"{after.label} completed after the drain before PAUSE was cleared")
    await env.apb.write(REG_IRQ_STATUS, drained)
    await bench.host.set_ring_control(2, 0)
    await bench.wait()
    for job, status in zip(before + [after], (Status.SUCCESS, Status.DECODE_ERROR, Status.STALE_SLOT, Status.SUCCESS)):
        require_status(problems, job, status)
    say(f"drain behind a full completion ring done by cycle {env.cycle}")
    final_check(bench, problems, "drain behind a full completion ring")
    await env.finish()


# Error reporting


async def wait_records(bench, count, timeout_cycles=200_000):
    """Poll CRING_TAIL without touching IRQ_STATUS until count records are past the host's head."""
    deadline = bench.env.cycle + timeout_cycles
    while (await register(bench, REG_CRING_TAIL) - bench.host.cring_head) % bench.host.cring_size < count:
        assert bench.env.cycle < deadline, f"{count} records not written within {timeout_cycles} cycles"
        await bench.env.cycles(16)

    # Leave time for the interrupt and the counters, which follow the write response
    await bench.env.cycles(64)


async def error_state(bench):
    names = (("IRQ_STATUS", REG_IRQ_STATUS), ("ERR_INFO", REG_ERR_INFO), ("ERR_TAG", REG_ERR_TAG), ("JOBS_DONE", REG_JOBS_DONE), ("JOBS_FAILED", REG_JOBS_FAILED))
    state = {name: await register(bench, address) for name, address in names}
    state["irq"] = int(bench.env.dut.irq.value)
    return state


async def take_records(bench):
    """Read the new records without acknowledging IRQ_STATUS."""
    await bench.host.collect()
    bench.sync()


def describe(state):
    return ", ".join(f"{name} 0x{value:x}" if name in ("IRQ_STATUS", "ERR_INFO") else f"{name} {value}" for name, value in state.items())


@cocotb.test()
async def error_registers_for_decode_and_record_errors(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 903)
    enable = IRQ_COMPLETION | IRQ_ERROR
    await env.apb.write(REG_IRQ_ENABLE, enable)
    await env.apb.write(REG_IRQ_STATUS, 0xFF)
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    problems = []

    def expect(state, what, **wanted):
        for name, value in wanted.items():
            if state[name] != value:
                problems.append(f"{what}: {name} reads 0x{state[name]:x}, expected 0x{value:x} ({describe(state)})")

    # A successful job leaves the error registers alone
    job = await bench.submit(0, bench.attention(other, 0, rng, qtok=2, start=0, end=other.length), label="successful job")
    await wait_records(bench, 1)
    state = await error_state(bench)
    say(f"after a success: {describe(state)}")
    expect(state, "after a success", IRQ_STATUS=IRQ_COMPLETION, irq=1, ERR_INFO=0, ERR_TAG=0, JOBS_DONE=1, JOBS_FAILED=0)
    await take_records(bench)
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION)

    # A decode error sets ERROR, ERR_INFO and ERR_TAG
    job = await broken_job(bench, rng, broken, 2, "decode error on ring 2")
    await wait_records(bench, 1)
    state = await error_state(bench)
    say(f"after a decode error: {describe(state)}")
    expect(state, "after a decode error", IRQ_STATUS=IRQ_COMPLETION | IRQ_ERROR, irq=1, ERR_INFO=int(Status.DECODE_ERROR) | (2 << 8), ERR_TAG=job.tag | (job.index << 16), JOBS_DONE=2, JOBS_FAILED=1)
    await take_records(bench)

    # Clear the bits one at a time, and mask ERROR
    await env.apb.write(REG_IRQ_STATUS, IRQ_ERROR)
    state = await error_state(bench)
    expect(state, "after clearing ERROR", IRQ_STATUS=IRQ_COMPLETION, irq=1)
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION)
    state = await error_state(bench)
    expect(state, "after clearing COMPLETION", IRQ_STATUS=0, irq=0)
    job = await broken_job(bench, rng, broken, 3, "decode error on ring 3 with ERROR masked")
    await wait_records(bench, 1)
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION)
    state = await error_state(bench)
    expect(state, "masked ERROR", IRQ_STATUS=IRQ_ERROR, irq=0, ERR_INFO=int(Status.DECODE_ERROR) | (3 << 8), ERR_TAG=job.tag | (job.index << 16), JOBS_DONE=3, JOBS_FAILED=2)
    await env.apb.write(REG_IRQ_ENABLE, enable)
    state = await error_state(bench)
    expect(state, "ERROR unmasked", irq=1)
    await env.apb.write(REG_IRQ_STATUS, IRQ_ERROR)
    await take_records(bench)
    say(f"interrupt bits and mask checked by cycle {env.cycle}")

    # Two decode errors and a success: the last failing record decides
    jobs = [await broken_job(bench, rng, broken, queue, f"decode error on ring {queue} of a pair") for queue in (1, 3)]
    await wait_records(bench, 2)
    jobs.append(await bench.submit(0, bench.attention(other, 0, rng, qtok=2, start=3, end=other.length), label="success after the pair"))
    await wait_records(bench, 3)
    state = await error_state(bench)
    await take_records(bench)
    last = max(jobs[:2], key=lambda job: (job.record.slot_index - jobs[0].record.slot_index) % bench.host.cring_size)
    say(f"after two decode errors and a success: {describe(state)}, last failing record from ring {last.queue}")
    expect(state, "after two decode errors and a success", ERR_INFO=int(Status.DECODE_ERROR) | (last.queue << 8), ERR_TAG=last.tag | (last.index << 16), JOBS_DONE=6, JOBS_FAILED=4)
    await env.apb.write(REG_IRQ_STATUS, 0xFF)

    # Aborted, stale and rejected records set the registers too
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    aborted = await bench.submit(1, bench.attention(other, 0, rng, qtok=1, start=2, end=other.length), label="job aborted on a paused ring")
    aborted.result = aborted.result.restated(Status.ABORTED)
    stale = bench.attention(other, 0, rng, qtok=1, start=4, end=other.length)
    stale.generation = (stale.generation + 1) & 0xFFFF
    rejected = raw_descriptor(0x7E, bench.host.take_tag())
    for number, (queue, action) in enumerate(((1, "abort"), (2, stale), (3, rejected))):
        before = await error_state(bench)
        if action == "abort":
            await bench.host.set_ring_control(1, RING_CTRL_PAUSE | RING_CTRL_ABORT)
            job = aborted
        else:
            job = await bench.submit(queue, action, label=f"{'stale' if queue == 2 else 'unknown opcode'} descriptor on ring {queue}")
        await wait_records(bench, 1)
        state = await error_state(bench)
        await take_records(bench)
        status = Status(job.result.record.status)
        say(f"after a record with {status.name.lower()}: {describe(state)}")
        expect(state, f"after {job.label}", IRQ_STATUS=IRQ_COMPLETION | IRQ_ERROR, ERR_INFO=int(status) | (queue << 8), ERR_TAG=job.tag | (job.index << 16), JOBS_DONE=before["JOBS_DONE"] + 1, JOBS_FAILED=before["JOBS_FAILED"] + 1)
        await env.apb.write(REG_IRQ_STATUS, 0xFF)
    await bench.host.set_ring_control(1, 0)

    # Record writes that fail, for a decode error and for a success
    for what, make in (("decode error", lambda: broken_job(bench, rng, broken, 2, "decode error whose record write fails")), ("success", lambda: bench.submit(0, bench.attention(other, 0, rng, qtok=2, start=9, end=other.length), label="success whose record write fails"))):
        address = bench.host.cring_base + RECORD_BYTES * bench.host.cring_head
        error = env.mem.inject_error(address, RECORD_BYTES, read=False, ids={RECORD_WRITE_ID}, bursts=1)
        before = await error_state(bench)
        job = await make()
        await wait_records(bench, 1)
        await env.cycles(200)
        state = await error_state(bench)
        await take_records(bench)
        env.mem.remove_error(error)
        if not job.record.write_failed:
            problems.append(f"{job.label}: its record write did not fail, so the case was not produced")
        changed = {name: (before[name], state[name]) for name in state if before[name] != state[name]}
        say(f"failed record write of a {what}: CRING_TAIL advanced, registers that changed {changed or 'none'}")
        bench.log.info("failed record write of a %s: before %s, after %s", what, describe(before), describe(state))
        await env.apb.write(REG_IRQ_STATUS, 0xFF)

    # The engine goes on after the failed record writes
    more = [await bench.submit(queue, bench.attention(other, 0, rng, qtok=1, start=queue, end=other.length), label=f"job on ring {queue} after the failed record writes") for queue in range(4)]
    await bench.wait(jobs=more)
    await settle(bench)
    final_check(bench, problems, "error registers")
    await env.finish()


@cocotb.test()
async def record_write_errors_on_small_completion_ring(dut):
    env, bench, rng, broken, other = await decode_setup(dut, 913, cring_log2=2)
    problems = []

    # Fail the record writes into two of the four slots, once each
    errors = [env.mem.inject_error(bench.host.cring_base + RECORD_BYTES * slot, RECORD_BYTES, read=False, ids={RECORD_WRITE_ID}, bursts=1) for slot in (1, 2)]
    jobs = []
    for number in range(10):
        queue = number % 4
        if number % 3 == 1:
            jobs.append(await broken_job(bench, rng, broken, queue, f"decode error {number} on ring {queue}", qtok=1, start=BROKEN_BLOCK * broken.page))
        else:
            jobs.append(await bench.submit(queue, bench.attention(other, 0, rng, qtok=1, start=number, end=other.length), label=f"decode {number} on ring {queue}"))
    await bench.wait()
    await settle(bench)
    failed = [job for job in jobs if job.record.write_failed]
    tail = await register(bench, REG_CRING_TAIL) & 0xFFFF
    if len(failed) != len(errors) or any(error.hits != 1 for error in errors):
        problems.append(f"{len(failed)} records taken from failed writes, error hits {[error.hits for error in errors]}, expected one for each of {len(errors)} slots")
    if tail != bench.host.cring_head:
        problems.append(f"CRING_TAIL {tail} after every record was read, the host's head is {bench.host.cring_head}")
    say(f"{len(jobs)} jobs on a four-entry completion ring, records of {[job.label for job in failed]} written with an error")
    final_check(bench, problems, "record write errors on a small completion ring")
    await env.finish()


# Failed copy and compress


def failed_copy(job, bench, frame):
    """Restate a copy or compress as failing with bus error, its destination unspecified."""
    job.result = job.result.restated(Status.BUS_ERROR)
    half = 1 << (bench.host.pages.frame_shift - 1)
    job.result.unspecified += [Access(bench.host.pages.plane_address(frame, plane), half, "write", False) for plane in (0, 1)]


@cocotb.test()
async def failed_copies_among_other_jobs(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(904)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    pages = bench.host.pages
    lines = config.plane_bytes() // LINE_BYTES
    source = bench.host.new_sequence(200, config)
    bench.host.fill_random(source, 64, rng)
    growing = bench.host.new_sequence(201, config)
    bench.host.fill_random(growing, 40, rng)
    stored = growing.length
    problems = []

    def copy(block, frame=None):
        frame = pages.alloc() if frame is None else frame
        return CopyDescriptor(tag=bench.host.take_tag(), src_page=source.entries[block].page, dst_page=frame, k_lines=lines, v_lines=lines), frame

    def compress(block):
        frame = pages.alloc()
        return CompressDescriptor(tag=bench.host.take_tag(), slot=0, generation=bench.host.generations[0], src_page=source.entries[block].page, dst_page=frame), frame

    # Copy read error between an appending step and a compress
    step = await bench.submit(0, bench.appending(growing, 0, rng, 3), label="appending step ahead of the copy")
    descriptor, frame = copy(1)
    error = env.mem.inject_error(pages.plane_address(source.entries[1].page, 1), LINE_BYTES, write=False, port="r1", ids={COPY_READ_ID}, bursts=1)
    broken = await bench.submit(0, descriptor, label="copy with a read error")
    failed_copy(broken, bench, frame)
    descriptor, _ = compress(2)
    behind = await bench.submit(0, descriptor, label="compress behind the failing copy")
    decode = await bench.submit(1, bench.attention(growing, 0, rng, qtok=4, start=0, end=stored), label="decode beside the failing copy")
    await bench.wait(jobs=[step, broken, behind, decode])
    env.mem.remove_error(error)
    if not error.hits:
        problems.append("the copy read error was never taken")
    for job, status in ((step, Status.SUCCESS), (broken, Status.BUS_ERROR), (behind, Status.SUCCESS), (decode, Status.SUCCESS)):
        require_status(problems, job, status)
    say(f"copy read error: {broken.record.status_name.lower()}, compress behind it {behind.record.status_name.lower()} by cycle {env.cycle}")

    # Copy write error with its ring aborted and the write responses held
    descriptor, frame = copy(3)
    start, end = frame_span(bench, frame)
    error = env.mem.inject_error(start, end - start, read=False, ids={COPY_WRITE_ID}, bursts=1)
    env.mem.hold_writes({COPY_WRITE_ID}, data=False, responses=True)
    held = await bench.submit(3, descriptor, label="copy with a write error, ring aborted")
    failed_copy(held, bench, frame)
    queued = [await bench.submit(3, bench.attention(growing, 0, rng, qtok=2, start=number, end=growing.length), label=f"job {number} behind the held copy") for number in range(3)]
    for job in queued:
        job.allowed = {Status.ABORTED}
    await service_until(bench, lambda: bench.writes_of(start, end - start, ids={COPY_WRITE_ID}), what="a copy write")
    await bench.host.set_ring_control(3, RING_CTRL_ABORT)
    aborted_at = env.cycle
    await env.cycles(600)
    await bench.collect()
    if held.record is not None:
        problems.append(f"{held.label} completed with its copy write responses held")
    env.mem.release_writes()
    await bench.wait(jobs=[held] + queued)
    env.mem.remove_error(error)
    require_status(problems, held, Status.BUS_ERROR)
    for job in queued:
        require_abort_status(problems, bench, job, aborted_at)
    writes = bench.writes_of(start, end - start, ids={COPY_WRITE_ID})
    last = max(txn.done_cycle or 0 for txn in writes)
    issued = record_write(bench, held).issue_cycle
    if issued <= last:
        problems.append(f"{held.label}: record issued at cycle {issued}, before the last copy write response at cycle {last}")
    status = await bench.host.ring_status(3)
    if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
        problems.append(f"ring 3 STATUS 0x{status:x} after the abort")
    say(f"copy write error under an abort at cycle {aborted_at}: {held.record.status_name.lower()}, jobs behind it {[job.record.status_name.lower() for job in queued]}")

    # Compress read error, then new copies and compresses on every ring
    descriptor, frame = compress(0)
    error = env.mem.inject_error(pages.plane_address(source.entries[0].page, 0), LINE_BYTES, write=False, port="r1", ids={COPY_READ_ID}, bursts=1)
    failing = await bench.submit(2, descriptor, label="compress with a read error")
    failed_copy(failing, bench, frame)
    await bench.wait(jobs=[failing])
    env.mem.remove_error(error)
    require_status(problems, failing, Status.BUS_ERROR)
    fresh = []
    for queue in range(4):
        descriptor, _ = copy(queue) if queue % 2 == 0 else compress(queue)
        fresh.append(await bench.submit(queue, descriptor, label=f"{'copy' if queue % 2 == 0 else 'compress'} on ring {queue} after the failures"))
    fresh.append(await bench.submit(1, bench.attention(growing, 0, rng, qtok=2, start=0, end=growing.length), label="decode after the failures"))
    await bench.wait()
    for job in fresh:
        require_status(problems, job, Status.SUCCESS)
    await settle(bench)
    say(f"{len(fresh)} jobs after the failures done by cycle {env.cycle}")
    final_check(bench, problems, "failed copies among other jobs")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_cross_cases(config, case):
    run_cocotb("test_cross_cases", config, testcase=case)
