"""Descriptor read-ahead and weighted shares"""

import os
from collections import defaultdict

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import final_check, frame_span, head_dim_for_build, poll_until, service_until, start_bench

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, KV_READ_IDS, RECORD_WRITE_ID
from sk_tb.env import streaming_read_config
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    IRQ_COMPLETION,
    IRQ_ERROR,
    IRQ_DRAINED_SHIFT,
    LINE_BYTES,
    RECORD_BYTES,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_JOBS_DONE,
    RING_BASE_HI,
    RING_BASE_LO,
    RING_COUNT,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_SIZE,
    RING_STATUS,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    RING_WEIGHT,
    CompletionRecord,
    SlotConfig,
    Status,
    ring_register,
)
from sk_tb.runner import case_builds, cocotb_tests, named_build, run_cocotb

DESC_AHEAD = 3
JOB_TABLE_ENTRIES = 8
PAGE_TOKENS = 16
LONG_TOKENS = 1024
HELD_TOKENS = 32
READ_SETTLE = 800
QUIET_CYCLES = 800
HOLD_CYCLES = 1200
ENABLE_SLACK = 4
DRAIN_END_SWEEP = 14
STATUS_PHASES = 8

# Weighted round-robin
FIRST_WEIGHTS = (3, 1, 1, 1)
SECOND_WEIGHTS = (1, 2, 4, 8)
SHARE_TOLERANCE = 0.05
SHARE_RING_LOG2 = 6
SHARE_WINDOW = 210
DISPATCH_ALLOWANCE = 40_000
SHORT_BACKLOG = 24
LONG_BACKLOG = 10
SHORT_FEED_GAP = 64
LONG_FEED_GAP = 1024
REPORT_EVERY = 30

# Keep the long-job share case out of make test, because it simulates about two million cycles on the default build
REGRESS_ONLY = ("weight_shares_long_jobs",)
REGRESS_TIMEOUT = 4 * 3600

# Descriptor reads answered after one cycle, so that a read beyond TAIL would show at once
FAST_READS = ReadPortConfig(latency=1)
STEP_RING_LOG2 = (1, 2, 3, 4)
STEP_JOBS = (5, 7, 9, 12)
FIRST_RING_JOBS = 3

# Turns from reset, with ring 1 running out before its weight is used
TURN_WEIGHTS = (2, 3, 3, 1)
TURN_JOBS = (4, 1, 4, 4)
TURN_ORDER = (0, 0, 1, 2, 2, 2, 3, 0)
SKIP_WEIGHT = 2


def say(bench, text):
    print(f"read-ahead: {text}", flush=True)
    bench.log.info("%s", text)


def shares_text(counts):
    total = max(1, sum(counts))
    return " ".join(f"{100 * count / total:.1f}%" for count in counts)


class AheadCase:
    """Jobs announced by explicit doorbells, with the bus checks of descriptor reads and dispatch."""

    def __init__(self, env, bench, config, rng):
        self.env = env
        self.bench = bench
        self.host = bench.host
        self.config = config
        self.rng = rng
        self.problems = []
        self.next_sequence = 200
        self.placed = [[] for _ in range(RING_COUNT)]
        self.announced = []
        self.regions = [(self.host.rings[queue], self.host.ring_size[queue]) for queue in range(RING_COUNT)]
        self.shared = self.sequence(PAGE_TOKENS)
        self.q_reads = {}
        self.q_mark = 0
        self.holds = []
        self.holding = False

    def sequence(self, tokens):
        seq = self.host.new_sequence(self.next_sequence, self.config)
        self.next_sequence += 1
        self.host.fill_random(seq, tokens, self.rng)
        return seq

    # Announcement

    async def place(self, queue, label, seq=None, model=True, record_tag=None, generation=None, **fields):
        seq = self.shared if seq is None else seq
        descriptor = self.bench.attention(seq, 0, self.rng)
        if generation is not None:
            descriptor.generation = generation
        for name, value in fields.items():
            setattr(descriptor, name, value)
        job = await self.bench.submit(queue, descriptor, label=label, model=model, doorbell=False, record_tag=record_tag)
        job.seq = seq
        job.slot_address = self.host.rings[queue] + DESCRIPTOR_BYTES * job.index
        job.announced = None
        self.placed[queue].append(job)
        self.q_reads.setdefault(descriptor.q_addr, job)
        return job

    async def announce(self, queue):
        cycle = self.env.cycle
        await self.host.doorbell(queue)
        for job in self.placed[queue]:
            job.announced = cycle
        self.announced += self.placed[queue]
        self.placed[queue] = []
        return cycle

    async def jobs(self, queue, count, label, seq=None):
        jobs = [await self.place(queue, f"{label} {number}", seq) for number in range(count)]
        await self.announce(queue)
        return jobs

    # Register views

    async def control(self, queue, value):
        cycle = self.env.cycle
        await self.host.set_ring_control(queue, value)
        return cycle

    async def head(self, queue):
        return await self.env.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF

    async def status(self, queue):
        return await self.host.ring_status(queue)

    async def expect_head(self, queue, index, empty, what):
        head = await self.head(queue)
        status = await self.status(queue)
        say(self.bench, f"{what}: ring {queue} HEAD {head}, STATUS 0x{status:x}")
        size = self.host.ring_size[queue]
        if head % size != index % size:
            self.problems.append(f"{what}: ring {queue} HEAD reads {head}, expected {index}")
        if bool(status & RING_STATUS_EMPTY) != empty:
            self.problems.append(f"{what}: ring {queue} STATUS 0x{status:x}, expected EMPTY {int(empty)}")
        return head, status

    def before_head(self, job, head):
        """True when the job's index lies below head, counted from the job's own announcement."""
        size = self.host.ring_size[job.queue]
        return (job.index - head) % size >= (self.host.tails[job.queue] - head) % size

    # Bus views

    def scan_q_reads(self):
        """Note the first Q read of every job, scanning only the new part of the log."""
        log = self.env.mem.r0.log
        for txn in log[self.q_mark :]:
            if txn.id != CONTROL_READ_ID:
                continue
            job = self.q_reads.get(txn.addr)
            if job is not None and getattr(job, "q_read", None) is None:
                job.q_read = txn.valid_cycle
                self.on_dispatch(job)
        self.q_mark = len(log)

    def on_dispatch(self, job):
        pass

    def started(self, job):
        self.scan_q_reads()
        return getattr(job, "q_read", None) is not None

    def descriptor_reads(self, job):
        return [txn for txn in self.env.mem.r0.transactions(job.slot_address, job.slot_address + DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.valid_cycle >= job.announced]

    def read_slots(self, jobs, since=0):
        return [job for job in jobs if any(txn.valid_cycle >= since and txn.done_cycle is not None for txn in self.descriptor_reads(job))]

    def hold_sequence(self, seq):
        """Hold the read data of every KV burst of a sequence until release_holds."""
        self.holding = True
        for entry in seq.entries:
            start, end = frame_span(self.bench, entry.page)
            self.holds.append(self.env.mem.add_delay(start, end - start, 0, write=False, hold=lambda cycle: self.holding))

    def release_holds(self):
        self.holding = False
        for delay in self.holds:
            if delay in self.env.mem.delays:
                self.env.mem.delays.remove(delay)
        self.holds = []

    def kv_seen(self, seq):
        return any(self.bench.reads_of(*self.span(entry.page), ids=KV_READ_IDS) for entry in seq.entries)

    def span(self, frame):
        start, end = frame_span(self.bench, frame)
        return start, end - start

    async def settle(self, cycles=QUIET_CYCLES):
        await self.env.cycles(cycles)
        await self.bench.collect()

    async def wait_drained(self, queue, timeout_cycles=200_000):
        """Poll IRQ_STATUS without clearing it until DRAINED[queue] is set; return CRING_TAIL read right after."""
        bit = 1 << (IRQ_DRAINED_SHIFT + queue)
        deadline = self.env.cycle + timeout_cycles
        while not await self.env.apb.read(REG_IRQ_STATUS) & bit:
            assert self.env.cycle < deadline, f"DRAINED[{queue}] not raised within {timeout_cycles} cycles"
            await self.env.cycles(32)
        return await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF

    def records_before(self, tail):
        """Keys of the records read so far and of those in the completion ring up to tail."""
        keys = {job.key for job in self.bench.jobs.values() if job.record is not None}
        index = self.host.cring_head
        while index != tail:
            record = CompletionRecord.decode(self.host.memory.read(self.host.cring_base + RECORD_BYTES * index, RECORD_BYTES))
            keys.add((record.queue, record.ring_index, record.tag))
            index = (index + 1) % self.host.cring_size
        return keys

    # Checks

    def check_dispatch_order(self, jobs, what):
        """Jobs of one ring read their Q in ring order."""
        self.scan_q_reads()
        started = [job for job in jobs if getattr(job, "q_read", None) is not None]
        ordered = sorted(started, key=lambda job: (job.q_read, job.announced, job.submitted))
        expected = sorted(started, key=lambda job: (job.announced, job.submitted))
        if [job.key for job in ordered] != [job.key for job in expected]:
            self.problems.append(f"{what}: Q reads in the order {[job.index for job in ordered]}, ring order {[job.index for job in expected]}")

    def check_not_started(self, jobs, what):
        for job in jobs:
            if self.started(job) or job.record is not None:
                self.problems.append(f"{job.label} {'completed' if job.record is not None else 'read its Q'} {what}")

    def check_not_dispatched(self, jobs, what):
        for job in jobs:
            if self.started(job):
                self.problems.append(f"{job.label} read its Q {what}")

    def check_descriptor_reads(self):
        """Every announced descriptor is read exactly once, only after its doorbell, and each ring reads in ring order."""
        uses = defaultdict(list)
        for job in self.announced:
            uses[job.slot_address].append(job)
        beats = defaultdict(list)
        for txn in self.env.mem.r0.log:
            if txn.id != CONTROL_READ_ID:
                continue
            base = txn.addr & ~(LINE_BYTES - 1)
            for beat in range(txn.length):
                address = base + LINE_BYTES * beat
                if any(start <= address < start + DESCRIPTOR_BYTES * size for start, size in self.regions):
                    beats[address].append(txn)
        problems = []
        for address, txns in beats.items():
            jobs = sorted(uses.get(address, []), key=lambda job: job.announced)
            if not jobs:
                problems.append(f"read of ring slot 0x{address:x}, never announced: {txns[0]}")
                continue
            early = [txn for txn in txns if txn.valid_cycle < jobs[0].announced]
            if early:
                problems.append(f"read of ring slot 0x{address:x} before the doorbell of {jobs[0].label} at cycle {jobs[0].announced}: {early[0]}")
        for address, jobs in uses.items():
            jobs = sorted(jobs, key=lambda job: job.announced)
            for number, job in enumerate(jobs):
                until = jobs[number + 1].announced if number + 1 < len(jobs) else 1 << 62
                count = sum(1 for txn in beats.get(address, []) if job.announced <= txn.valid_cycle < until)
                job.descriptor_read = min((txn.valid_cycle for txn in beats.get(address, []) if job.announced <= txn.valid_cycle < until), default=None)
                if count != 1:
                    problems.append(f"{job.label}: descriptor at ring {job.queue} index {job.index} read {count} times")
        for queue in range(RING_COUNT):
            ring = sorted((job for job in self.announced if job.queue == queue and job.descriptor_read is not None), key=lambda job: (job.announced, job.submitted))
            cycles = [job.descriptor_read for job in ring]
            if cycles != sorted(cycles):
                problems.append(f"ring {queue} read its descriptors out of ring order: indices {[job.index for job in sorted(ring, key=lambda job: job.descriptor_read)]}")
        say(self.bench, f"{len(self.announced)} announced descriptors checked against {sum(len(txns) for txns in beats.values())} descriptor beats read")
        self.problems += problems

    async def finish(self, what):
        """Wait for every record, check the rings and the descriptor reads, then compare with the model."""
        for queue in range(RING_COUNT):
            if self.placed[queue]:
                await self.announce(queue)
        await self.bench.wait()
        await self.settle()
        done = await self.env.apb.read(REG_JOBS_DONE)
        if done != len(self.bench.jobs):
            self.problems.append(f"JOBS_DONE reads {done} for {len(self.bench.jobs)} descriptors")
        for queue in range(RING_COUNT):
            status = await self.status(queue)
            if status & (RING_STATUS_ABORTING | RING_STATUS_DRAINING) or not status & RING_STATUS_EMPTY:
                self.problems.append(f"ring {queue} STATUS 0x{status:x} once every record is in")
        self.check_descriptor_reads()
        final_check(self.bench, self.problems, what)
        await self.env.finish()


async def start_case(dut, seed, tokens=PAGE_TOKENS, **bench_args):
    env, bench = await start_bench(dut, **bench_args)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    case = AheadCase(env, bench, config, np.random.default_rng(seed))
    if tokens != PAGE_TOKENS:
        case.shared = case.sequence(tokens)
    return case


# Weighted shares


class ShareRun(AheadCase):
    """Every ring kept backlogged by doorbells written ahead, with dispatch seen through the first Q read of each job."""

    def __init__(self, env, bench, config, rng, backlog, gap):
        super().__init__(env, bench, config, rng)
        self.backlog = backlog
        self.gap = gap
        self.feeding = False
        self.order = []
        self.lowest = None
        self.phase = None
        self.phase_counts = [0] * RING_COUNT

    def on_dispatch(self, job):
        self.order.append(job)
        if self.phase is not None:
            self.phase_counts[job.queue] += 1
            total = sum(self.phase_counts)
            if total % REPORT_EVERY == 0:
                say(self.bench, f"weights {self.phase}: {total} dispatches, shares {shares_text(self.phase_counts)} (cycle {self.env.cycle})")

    async def feed(self):
        """Top up every ring to the backlog, collect records, and note the smallest backlog seen."""
        number = 0
        while self.feeding:
            for queue in range(RING_COUNT):
                await self.host.refresh_head(queue)
                waiting = self.host.announced(queue)
                if self.lowest is not None:
                    self.lowest[queue] = min(self.lowest[queue], waiting)
                for _ in range(self.backlog - waiting):
                    await self.place(queue, f"ring {queue} job {number}")
                    number += 1
                if self.placed[queue]:
                    await self.announce(queue)
            await self.bench.collect()
            self.scan_q_reads()
            await self.env.cycles(self.gap)

    async def wait_dispatches(self, count, after=0):
        deadline = self.env.cycle + DISPATCH_ALLOWANCE * count
        while sum(1 for job in self.order if job.q_read > after) < count:
            assert self.env.cycle < deadline, f"{count} dispatches not seen"
            await self.env.cycles(256)
            self.scan_q_reads()

    def window(self, after, skip, length):
        jobs = [job for job in self.order if job.q_read > after][skip : skip + length]
        return [job.queue for job in jobs]

    def check_shares(self, queues, weights, what):
        counts = [queues.count(queue) for queue in range(RING_COUNT)]
        wanted = [weight / sum(weights) for weight in weights]
        say(self.bench, f"{what}: {len(queues)} dispatches {counts}, shares {shares_text(counts)}, weighted {' '.join(f'{100 * share:.1f}%' for share in wanted)}")
        say(self.bench, f"{what}: order {''.join(map(str, queues))}")
        for queue in range(RING_COUNT):
            share = counts[queue] / len(queues)
            if abs(share - wanted[queue]) > SHARE_TOLERANCE:
                self.problems.append(f"{what}: ring {queue} (weight {weights[queue]}) took {100 * share:.1f}% of {len(queues)} dispatches, expected {100 * wanted[queue]:.1f}% within 5 points")
        run = 1
        for position in range(1, len(queues) + 1):
            if position < len(queues) and queues[position] == queues[position - 1]:
                run += 1
                continue
            queue = queues[position - 1]
            if run > weights[queue]:
                self.problems.append(f"{what}: ring {queue} (weight {weights[queue]}) took {run} dispatches in a row")
            run = 1


async def weight_shares(dut, seed, tokens, window, backlog, gap, finish_by_abort):
    env, bench = await start_bench(dut, read_config=streaming_read_config(), write_config=WritePortConfig(b_latency=16, b_latency_jitter=48), enable=False)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    for queue in range(RING_COUNT):
        await bench.host.setup_ring(queue, SHARE_RING_LOG2, FIRST_WEIGHTS[queue])
    run = ShareRun(env, bench, config, np.random.default_rng(seed), backlog, gap)
    if tokens != PAGE_TOKENS:
        run.shared = run.sequence(tokens)
    say(bench, f"decode jobs of {tokens} tokens, D={config.head_dim} G=8, {window} dispatches per weight set, backlog {backlog} per ring")

    # Fill every ring, then enable and keep them topped up
    run.feeding = True
    feeder = cocotb.start_soon(run.feed())
    await poll_until(bench, lambda: all(run.host.announced(queue) >= backlog for queue in range(RING_COUNT)), what="the first backlog")
    run.lowest = [backlog] * RING_COUNT
    run.phase = FIRST_WEIGHTS
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    enabled = env.cycle

    # Measure the first weights, skipping a job-table's worth of dispatches taken before every ring had a descriptor read
    await run.wait_dispatches(JOB_TABLE_ENTRIES + window, enabled)
    first = run.window(enabled, JOB_TABLE_ENTRIES, window)
    low_first = list(run.lowest)

    # Write the second weights while every ring is backlogged
    changed = env.cycle
    for queue in range(RING_COUNT):
        await env.apb.write(ring_register(queue, RING_WEIGHT), SECOND_WEIGHTS[queue])
    written = env.cycle
    run.phase = SECOND_WEIGHTS
    run.phase_counts = [0] * RING_COUNT
    say(bench, f"weights {SECOND_WEIGHTS} written between cycles {changed} and {written}")
    run.lowest = [backlog] * RING_COUNT

    # Measure them, skipping a job-table's worth of Q reads that may belong to dispatches under the old weights
    await run.wait_dispatches(JOB_TABLE_ENTRIES + window, written)
    second = run.window(written, JOB_TABLE_ENTRIES, window)
    low_second = list(run.lowest)
    run.phase = None
    run.feeding = False
    await feeder

    # Check that every ring stayed backlogged, then the shares
    for weights, low in ((FIRST_WEIGHTS, low_first), (SECOND_WEIGHTS, low_second)):
        say(bench, f"weights {weights}: fewest descriptors announced per ring {low}")
        if min(low) < 1:
            run.problems.append(f"weights {weights}: a ring ran out of announced descriptors ({low}), so the shares do not apply")
    run.check_shares(first, FIRST_WEIGHTS, f"weights {FIRST_WEIGHTS}")
    run.check_shares(second, SECOND_WEIGHTS, f"weights {SECOND_WEIGHTS}")
    for queue in range(RING_COUNT):
        run.check_dispatch_order([job for job in run.announced if job.queue == queue], f"ring {queue}")

    # End long runs by aborting every ring, because the rest of the backlog proves nothing
    if finish_by_abort:
        for job in bench.open_jobs():
            job.allowed = {Status.ABORTED}
        for queue in range(RING_COUNT):
            await run.control(queue, RING_CTRL_ABORT)
        say(bench, f"every ring aborted at cycle {env.cycle} with {len(bench.open_jobs())} jobs open")
    await run.finish(f"weighted shares with {tokens}-token jobs")


@cocotb.test()
async def weight_shares_single_page(dut):
    await weight_shares(dut, 401, PAGE_TOKENS, SHARE_WINDOW, SHORT_BACKLOG, SHORT_FEED_GAP, finish_by_abort=False)


@cocotb.test()
async def weight_shares_long_jobs(dut):
    await weight_shares(dut, 402, LONG_TOKENS, SHARE_WINDOW, LONG_BACKLOG, LONG_FEED_GAP, finish_by_abort=True)


async def release_together(case, rings):
    """Read the heads of paused rings ahead, clear PAUSE with ENABLE clear, then set ENABLE in one write."""
    env = case.env
    await env.cycles(READ_SETTLE)
    await env.apb.write(REG_CTRL, 0)
    for queue in rings:
        await case.control(queue, 0)
    await env.cycles(READ_SETTLE // 4)
    jobs = [job for job in case.announced if job.queue in rings and job.record is None]
    case.check_not_started(jobs, "before ENABLE was set again")
    read = [len(case.read_slots([job for job in jobs if job.queue == queue])) for queue in rings]
    say(case.bench, f"rings {list(rings)}: {read} descriptors read ahead when ENABLE is set")
    if 0 in read:
        case.problems.append(f"rings {list(rings)} had {read} descriptors read ahead, so not every ring had a head ready")
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await service_until(case.bench, lambda: all(job.record is not None for job in jobs), what=f"the jobs of rings {list(rings)}")
    case.scan_q_reads()
    started = sorted((job for job in jobs if getattr(job, "q_read", None) is not None), key=lambda job: job.q_read)
    return [job.queue for job in started]


@cocotb.test()
async def round_robin_turns(dut):
    case = await start_case(dut, 412, read_config=FAST_READS)
    env, bench = case.env, case.bench

    # Take the first turns after reset with a head ready on every ring
    for queue in range(RING_COUNT):
        await env.apb.write(ring_register(queue, RING_WEIGHT), TURN_WEIGHTS[queue])
        await case.control(queue, RING_CTRL_PAUSE)
    for queue in range(RING_COUNT):
        await case.jobs(queue, TURN_JOBS[queue], f"ring {queue} turn job")
    order = await release_together(case, range(RING_COUNT))
    first = tuple(order[: len(TURN_ORDER)])
    say(bench, f"weights {TURN_WEIGHTS} with {TURN_JOBS} jobs: dispatch order {''.join(map(str, order))}")
    if first != TURN_ORDER:
        case.problems.append(f"first dispatches after reset from rings {first}, expected {TURN_ORDER}")

    # Give ring 0 a rejected and an unreadable head, each of which takes one dispatch of its turn
    for queue in (0, 1):
        await env.apb.write(ring_register(queue, RING_WEIGHT), SKIP_WEIGHT)
        await case.control(queue, RING_CTRL_PAUSE)
    skipped = []
    errors = []
    for number in range(4):
        if number == 0:
            job = await case.place(0, "ring 0 head with qtok 0", qtok=0)
            bench.expect_status(job, Status.BAD_DESCRIPTOR)
        elif number == 2:
            address = case.host.rings[0] + DESCRIPTOR_BYTES * case.host.tails[0]
            errors.append(env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, port="r0", ids={CONTROL_READ_ID}))
            job = await case.place(0, "ring 0 unreadable head", model=False, record_tag=0)
            job.result = bench.engine.unreadable(0, job.index)
        else:
            job = await case.place(0, f"ring 0 job {number}")
        skipped.append(job)
    await case.announce(0)
    await case.jobs(1, 4, "ring 1 job")
    order = await release_together(case, (0, 1))
    for error in errors:
        env.mem.remove_error(error)
    say(bench, f"ring 0 heads {[job.label for job in skipped]}: dispatch order {''.join(map(str, order))}")
    # Judge the runs while ring 0 still has a job, because ring 1 then keeps every turn. A head
    # that waits for a free context is not dispatchable, so only the run lengths are fixed.
    last = max(position for position, queue in enumerate(order) if queue == 0) if 0 in order else -1
    runs = []
    for queue in order[: last + 1]:
        if runs and runs[-1][0] == queue:
            runs[-1][1] += 1
        else:
            runs.append([queue, 1])
    if not order or order[0] != 0:
        case.problems.append(f"dispatch order {order}: expected ring 0's first job in the turn of its rejected head, ahead of ring 1")
    if any(queue == 0 and length != 1 for queue, length in runs) or any(length > SKIP_WEIGHT for _, length in runs):
        case.problems.append(f"dispatch runs {runs} with weight {SKIP_WEIGHT} on both rings, expected ring 0 to take one job per turn beside its rejected or unreadable head")
    for job in skipped[::2]:
        expected = Status.BAD_DESCRIPTOR if job is skipped[0] else Status.BUS_ERROR
        if job.record.status != expected or case.started(job):
            case.problems.append(f"{job.label}: {job.record.status_name}, expected {expected.name} without dispatch")
    await case.finish("round-robin turns")


# Read-ahead rules


@cocotb.test()
async def abort_with_descriptors_read_ahead(dut):
    case = await start_case(dut, 403)
    env, bench = case.env, case.bench
    queue = 3

    # Abort a paused ring whose descriptors are read ahead
    await case.control(queue, RING_CTRL_PAUSE)
    paused = await case.jobs(queue, 6, "paused ring job")
    await env.cycles(READ_SETTLE)
    ahead = case.read_slots(paused)
    say(bench, f"paused ring {queue}: {len(ahead)} of {len(paused)} descriptors read ahead")
    if len(ahead) > DESC_AHEAD:
        case.problems.append(f"{len(ahead)} descriptors of a paused ring read ahead, more than {DESC_AHEAD}")
    await case.expect_head(queue, paused[0].index, False, "paused ring with descriptors read ahead")
    for job in paused:
        job.allowed = {Status.ABORTED}
    cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    late = await case.jobs(queue, 2, "job announced after the abort of the paused ring")
    await service_until(bench, lambda: all(job.record is not None for job in paused), what="the aborted records of the paused ring")
    await case.settle()
    case.check_not_started(late, "while its ring was paused after the abort")
    await case.expect_head(queue, late[0].index, False, f"paused ring after the abort at cycle {cycle}")
    for job in paused:
        if job.record.status != Status.ABORTED:
            case.problems.append(f"{job.label}: {job.record.status_name} after the abort of its paused ring, expected ABORTED")
    case.check_not_dispatched(paused, "although its ring was aborted while paused")
    await case.control(queue, 0)
    await service_until(bench, lambda: all(job.record is not None for job in late), what="the jobs announced after the abort")

    # Abort a ring with jobs dispatched on held pages and more descriptors read ahead behind them
    held = case.sequence(HELD_TOKENS)
    case.hold_sequence(held)
    running = await case.jobs(queue, JOB_TABLE_ENTRIES + DESC_AHEAD + 2, "running ring job", seq=held)
    await poll_until(bench, lambda: case.kv_seen(held), what="the head job's first KV burst")
    await env.cycles(READ_SETTLE)

    # Pause first, so that HEAD tells which jobs were dispatched at the abort
    await case.control(queue, RING_CTRL_PAUSE)
    head = await case.head(queue)
    dispatched = [job for job in running if case.before_head(job, head)]
    ahead = [job for job in case.read_slots(running) if job not in dispatched]
    say(bench, f"running ring {queue}: HEAD {head}, {len(dispatched)} jobs dispatched, {len(ahead)} more descriptors read ahead")
    if len(ahead) > DESC_AHEAD:
        case.problems.append(f"{len(ahead)} descriptors read ahead behind the dispatched jobs, more than {DESC_AHEAD}")
    for job in running:
        job.allowed = {Status.ABORTED}
    cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    late = await case.jobs(queue, 1, "job announced after the abort of the running ring")
    await env.cycles(HOLD_CYCLES)
    case.release_holds()
    await service_until(bench, lambda: all(job.record is not None for job in running), what="the records of the running ring")
    await case.settle()
    case.check_not_started(late, "while its ring was paused after the abort")
    await case.expect_head(queue, late[0].index, False, "paused ring after aborting its dispatched jobs")
    await case.control(queue, 0)
    await service_until(bench, lambda: all(job.record is not None for job in late), what="the job announced after the abort")
    for job in running:
        if job.record.status != Status.ABORTED:
            case.problems.append(f"{job.label}: {job.record.status_name} after the abort at cycle {cycle}, expected ABORTED with its KV data held")
    case.check_not_dispatched([job for job in running if job not in dispatched], "after the abort, although it was not dispatched")
    for job in late:
        if job.record.status != Status.SUCCESS:
            case.problems.append(f"{job.label}: {job.record.status_name}, expected SUCCESS")

    # Abort with ENABLE clear, some descriptors read ahead before it and some announced after it
    await case.control(queue, RING_CTRL_PAUSE)
    before = await case.jobs(queue, 3, "job read ahead before ENABLE was cleared")
    await env.cycles(READ_SETTLE)
    await env.apb.write(REG_CTRL, 0)
    after = await case.jobs(queue, 3, "job announced with ENABLE clear")
    other = await case.jobs(0, 1, "ring 0 job announced with ENABLE clear")
    await env.cycles(READ_SETTLE)
    say(bench, f"ENABLE clear: {len(case.read_slots(before + after))} of {len(before + after)} descriptors of ring {queue} read before the abort")
    for job in before + after:
        job.allowed = {Status.ABORTED}
    cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    await service_until(bench, lambda: all(job.record is not None for job in before + after), what="the records of the abort with ENABLE clear")
    await case.settle()
    for job in before + after:
        if job.record.status != Status.ABORTED:
            case.problems.append(f"{job.label}: {job.record.status_name} after the abort at cycle {cycle} with ENABLE clear, expected ABORTED")
    case.check_not_dispatched(before + after, "although its ring was aborted with ENABLE clear")
    case.check_not_started(other, "with ENABLE clear")
    await case.expect_head(queue, case.host.tails[queue], True, "ring aborted with ENABLE clear")
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await case.control(queue, 0)
    await case.finish("abort with descriptors read ahead")


@cocotb.test()
async def drain_with_descriptors_read_ahead(dut):
    case = await start_case(dut, 404)
    env, bench = case.env, case.bench
    queue = 2

    # Drain behind a held head job, then announce more than the read-ahead can hold
    held = case.sequence(HELD_TOKENS)
    case.hold_sequence(held)
    head_job = (await case.jobs(queue, 1, "head job with its KV held", seq=held))[0]
    behind = await case.jobs(queue, 2, "job behind the head job")
    await poll_until(bench, lambda: case.kv_seen(held), what="the head job's first KV burst")
    cycle = await case.control(queue, RING_CTRL_DRAIN)
    beyond = await case.jobs(queue, 5, "job announced after the drain request")
    await env.cycles(HOLD_CYCLES)
    ahead = case.read_slots(beyond)
    say(bench, f"drain requested at cycle {cycle}, {len(ahead)} of {len(beyond)} descriptors beyond the recorded tail read ahead")
    status = await case.status(queue)
    if not status & RING_STATUS_DRAINING:
        case.problems.append(f"ring {queue} STATUS 0x{status:x} with the drain waiting for its head job")
    case.release_holds()

    # DRAINED follows the records up to the recorded tail, and nothing beyond it runs
    tail = await case.wait_drained(queue)
    present = case.records_before(tail)
    await bench.collect()
    for job in [head_job] + behind:
        if job.key not in present:
            case.problems.append(f"{job.label} had no record when DRAINED[{queue}] was raised")
    status = await case.status(queue)
    control = await env.apb.read(ring_register(queue, RING_CTRL))
    if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED or control & 0x7 != RING_CTRL_PAUSE:
        case.problems.append(f"ring {queue} STATUS 0x{status:x} and CTRL 0x{control:x} after its drain")
    await case.settle()
    case.check_not_started(beyond, "beyond the recorded tail of the drain")
    await case.expect_head(queue, beyond[0].index, False, "drained ring with descriptors read ahead")

    # Resume
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
    await case.control(queue, 0)
    await service_until(bench, lambda: all(job.record is not None for job in beyond), what="the jobs beyond the drain")
    case.check_dispatch_order(beyond, "jobs beyond the drain")
    await case.finish("drain with descriptors read ahead")


@cocotb.test()
async def pause_and_enable_hold_read_ahead(dut):
    case = await start_case(dut, 405)
    env, bench = case.env, case.bench
    queue = 1
    await case.expect_head(queue, 0, True, "empty ring after reset")

    # PAUSE holds dispatch while descriptors are read ahead
    await case.control(queue, RING_CTRL_PAUSE)
    paused = await case.jobs(queue, 6, "paused ring job")
    await env.cycles(READ_SETTLE)
    ahead = case.read_slots(paused)
    say(bench, f"paused ring {queue}: {len(ahead)} of {len(paused)} descriptors read ahead")
    if not ahead or len(ahead) > DESC_AHEAD:
        case.problems.append(f"{len(ahead)} descriptors of a paused ring read ahead, expected 1 to {DESC_AHEAD}")
    case.check_not_started(paused, "while its ring was paused")
    await case.expect_head(queue, paused[0].index, False, "paused ring with descriptors read ahead")

    # CTRL.ENABLE clear holds dispatch and stops the read-ahead
    await env.apb.write(REG_CTRL, 0)
    disabled = env.cycle
    await case.control(queue, 0)
    more = await case.jobs(queue, 2, "job announced with ENABLE clear")
    other = await case.jobs(0, 2, "ring 0 job announced with ENABLE clear")
    await env.cycles(READ_SETTLE)
    await bench.collect()
    case.check_not_started(paused + more + other, "with ENABLE clear")
    late = [job for job in paused + more + other for txn in case.descriptor_reads(job) if txn.valid_cycle > disabled + ENABLE_SLACK]
    if late:
        case.problems.append(f"{late[0].label}: descriptor read issued with ENABLE clear")
    await case.expect_head(queue, paused[0].index, False, "ring with descriptors read ahead and ENABLE clear")

    # Dispatch resumes in ring order
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await service_until(bench, lambda: all(job.record is not None for job in paused + more + other), what="the held jobs")
    case.check_dispatch_order(paused + more, f"ring {queue} after ENABLE")
    case.check_dispatch_order(other, "ring 0 after ENABLE")
    await case.expect_head(queue, case.host.tails[queue], True, "ring after every record")

    # HEAD passes a dispatched job that has not completed
    held = case.sequence(HELD_TOKENS)
    case.hold_sequence(held)
    running = await case.jobs(queue, 3, "job on held pages", seq=held)
    await poll_until(bench, lambda: case.kv_seen(held), what="the first KV burst on held pages")
    head = await case.head(queue)
    status = await case.status(queue)
    say(bench, f"ring {queue} with a dispatched job on held pages: HEAD {head}, STATUS 0x{status:x}")
    if not case.before_head(running[0], head):
        case.problems.append(f"ring {queue} HEAD {head} after {running[0].label} read its KV data")
    if running[0].record is not None:
        case.problems.append(f"{running[0].label} completed with its KV data held")
    if head == case.host.tails[queue] and not status & RING_STATUS_EMPTY or head != case.host.tails[queue] and status & RING_STATUS_EMPTY:
        case.problems.append(f"ring {queue} STATUS 0x{status:x} with HEAD {head} and TAIL {case.host.tails[queue]}")
    case.release_holds()
    await service_until(bench, lambda: all(job.record is not None for job in running), what="the jobs on held pages")
    await case.expect_head(queue, case.host.tails[queue], True, "ring after the held jobs")
    await case.finish("PAUSE and ENABLE with descriptors read ahead")


@cocotb.test()
async def descriptor_read_error_among_others(dut):
    case = await start_case(dut, 406)
    env, bench = case.env, case.bench

    for queue, together in ((0, True), (2, False)):
        what = "announced together" if together else "announced one by one"
        jobs = []
        errors = []
        for number in range(5):
            if number == 2:
                address = case.host.rings[queue] + DESCRIPTOR_BYTES * case.host.tails[queue]
                errors.append(env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, port="r0", ids={CONTROL_READ_ID}))
                job = await case.place(queue, f"{what}: unreadable descriptor", model=False, record_tag=0)
                job.result = bench.engine.unreadable(queue, job.index)
            else:
                job = await case.place(queue, f"{what}: job {number}")
            jobs.append(job)
            if not together:
                await case.announce(queue)
                await env.cycles(int(case.rng.integers(20, 300)))
        if together:
            await case.announce(queue)
        await service_until(bench, lambda: all(job.record is not None for job in jobs), what=f"the records of the descriptors {what}")
        for error in errors:
            env.mem.remove_error(error)
        say(bench, f"ring {queue}, {what}: " + ", ".join(f"{job.record.tag}:{job.record.status_name.lower()}" for job in jobs))
        unreadable = jobs[2]
        if unreadable.record.status != Status.BUS_ERROR or unreadable.record.tag != 0:
            case.problems.append(f"{unreadable.label}: {unreadable.record}, expected tag 0 and BUS_ERROR")
        if case.started(unreadable):
            case.problems.append(f"{unreadable.label} read the Q of the descriptor placed in its slot")
        for job in jobs[:2] + jobs[3:]:
            if job.record.status != Status.SUCCESS:
                case.problems.append(f"{job.label}: {job.record.status_name}, expected SUCCESS")
        case.check_dispatch_order(jobs[:2] + jobs[3:], f"ring {queue}, {what}")
        await case.expect_head(queue, case.host.tails[queue], True, f"ring {queue} after the unreadable descriptor")
    await case.finish("descriptor read error among others")


@cocotb.test()
async def reads_below_tail_once(dut):
    case = await start_case(dut, 407, read_config=FAST_READS, write_config=WritePortConfig(b_latency=8))
    env, bench, host = case.env, case.bench, case.host
    for queue, size_log2 in enumerate(STEP_RING_LOG2):
        await host.setup_ring(queue, size_log2)
    case.regions = [(host.rings[queue], host.ring_size[queue]) for queue in range(RING_COUNT)]
    say(bench, f"rings of {[host.ring_size[queue] for queue in range(RING_COUNT)]} entries, descriptor reads answered after one cycle")

    # Announce one to three descriptors at a time on random rings, wrapping every ring
    left = list(STEP_JOBS)
    count = 0
    while any(left):
        queue = int(case.rng.choice([queue for queue in range(RING_COUNT) if left[queue]]))
        await host.refresh_head(queue)
        room = host.ring_size[queue] - 1 - host.announced(queue)
        if room == 0:
            await case.settle(200)
            continue
        step = min(left[queue], room, int(case.rng.integers(1, 4)))
        await case.jobs(queue, step, f"ring {queue} step {count} job")
        left[queue] -= step
        count += 1
        if case.rng.random() < 0.2:
            await host.doorbell(queue)
        await env.cycles(int(case.rng.integers(5, 400)))
        await bench.collect()
    say(bench, f"{sum(STEP_JOBS)} descriptors announced in {count} steps by cycle {env.cycle}")
    for queue in range(RING_COUNT):
        case.check_dispatch_order([job for job in case.announced if job.queue == queue], f"ring {queue}")
    await case.finish("reads below TAIL, each once")


@cocotb.test()
async def base_and_size_change_on_empty_ring(dut):
    case = await start_case(dut, 408)
    env, bench, host = case.env, case.bench, case.host
    queue = 2

    first = await case.jobs(queue, FIRST_RING_JOBS, "job before the change")
    await service_until(bench, lambda: all(job.record is not None for job in first), what="the jobs before the change")
    await case.expect_head(queue, FIRST_RING_JOBS, True, "ring before the change")

    # Move the empty ring to a new base with 8 entries, HEAD below 8, then with 4 entries, HEAD above 4
    for size_log2, counts in ((3, (7, 3)), (2, (3,))):
        size = 1 << size_log2
        base = host.buffers.alloc(size * DESCRIPTOR_BYTES)
        old, old_size = host.rings[queue], host.ring_size[queue]
        await host.refresh_head(queue)
        await env.apb.write(ring_register(queue, RING_BASE_LO), base & 0xFFFFFFFF)
        await env.apb.write(ring_register(queue, RING_BASE_HI), base >> 32)
        await env.apb.write(ring_register(queue, RING_SIZE), size_log2)
        changed = env.cycle
        status = await case.status(queue)
        if not status & RING_STATUS_EMPTY:
            case.problems.append(f"ring {queue} STATUS 0x{status:x} right after its SIZE changed to {size_log2} on an empty ring")
        host.rings[queue] = base
        host.ring_size[queue] = size
        host.tails[queue] %= size
        host.heads[queue] %= size
        case.regions.append((base, size))
        say(bench, f"ring {queue} moved from 0x{old:x} to 0x{base:x} with {size} entries at cycle {changed}, HEAD {host.heads[queue]}")
        jobs = []
        for count in counts:
            jobs += await case.jobs(queue, count, f"job after the change to {size} entries")
            await service_until(bench, lambda: all(job.record is not None for job in jobs), what=f"the jobs on the ring of {size} entries")
        stale = [txn for txn in env.mem.r0.transactions(old, old + DESCRIPTOR_BYTES * old_size, ids={CONTROL_READ_ID}) if txn.valid_cycle > changed]
        if stale:
            case.problems.append(f"descriptor read at the old base after the change to 0x{base:x}: {stale[0]}")
        indices = [job.record.ring_index for job in jobs]
        say(bench, f"ring {queue} of {size} entries: records at indices {indices}")
        case.check_dispatch_order(jobs, f"ring {queue} of {size} entries")
        await case.expect_head(queue, host.tails[queue], True, f"ring of {size} entries after its jobs")
    await case.finish("BASE and SIZE changed on an empty ring")


@cocotb.test()
async def generation_checked_at_dispatch(dut):
    case = await start_case(dut, 410)
    env, bench = case.env, case.bench
    queue = 1

    # Read two descriptors ahead on a paused ring, one of the active generation and one of the next
    await case.control(queue, RING_CTRL_PAUSE)
    generation = case.host.generations[0]
    current = await case.place(queue, "job of the generation active at its read", model=False)
    following = await case.place(queue, "job of the generation after the commit", model=False, generation=(generation + 1) & 0xFFFF)
    await case.announce(queue)
    await env.cycles(READ_SETTLE)
    ahead = case.read_slots([current, following])
    say(bench, f"paused ring {queue}: {len(ahead)} of 2 descriptors read ahead before the commit")

    # Commit the slot under them, then let them dispatch
    await bench.program_slot(0, case.config)
    bench.run_model(current)
    bench.run_model(following)
    bench.expect_status(current, Status.STALE_SLOT)
    bench.expect_status(following, Status.SUCCESS)
    await case.control(queue, 0)
    await service_until(bench, lambda: current.record is not None and following.record is not None, what="the jobs read ahead before the commit")
    say(bench, f"{current.label}: {current.record.status_name.lower()}, {following.label}: {following.record.status_name.lower()}")
    await case.finish("generation checked at dispatch")


# PAUSE and DRAIN together


class DrainRound:
    """Three descriptors on ring 3 and PAUSE and DRAIN written in one of several ways."""

    def __init__(self, case, name, writes, ahead):
        self.case = case
        self.name = name
        self.writes = writes
        self.ahead = ahead
        self.queue = 3

    async def run(self):
        case, env, bench, queue = self.case, self.case.env, self.case.bench, self.queue
        if self.ahead:
            await case.control(queue, RING_CTRL_PAUSE)
        jobs = await case.jobs(queue, 3, f"{self.name}: job")
        if self.ahead:
            await env.cycles(READ_SETTLE)
        read = len(case.read_slots(jobs))

        # Write the controls back to back
        cycles = []
        for value in self.writes:
            cycles.append(await case.control(queue, value))
        paused = bool(self.writes[-1] & RING_CTRL_PAUSE)
        head = await case.head(queue)
        taken = [job for job in jobs if case.before_head(job, head)]
        beyond = await case.jobs(queue, 1, f"{self.name}: job announced after the drain request")
        say(bench, f"{self.name}: writes {[hex(value) for value in self.writes]} at cycles {cycles}, {read} descriptors read before them, HEAD {head} after them")

        if paused:
            # Nothing dispatches while PAUSE is set, and the drain does not end
            await env.cycles(HOLD_CYCLES)
            status = await case.status(queue)
            if status & (RING_STATUS_PAUSED | RING_STATUS_DRAINING) != RING_STATUS_PAUSED | RING_STATUS_DRAINING:
                case.problems.append(f"{self.name}: ring {queue} STATUS 0x{status:x} while paused with the drain pending")
            early = bool(await env.apb.read(REG_IRQ_STATUS) & (1 << (IRQ_DRAINED_SHIFT + queue)))
            if early:
                case.problems.append(f"{self.name}: DRAINED[{queue}] raised while PAUSE was set")
            case.check_not_started([job for job in jobs if job not in taken] + beyond, "while PAUSE was set with a drain pending")
            later = await case.head(queue)
            if later != head:
                case.problems.append(f"{self.name}: ring {queue} HEAD moved from {head} to {later} while paused")
            cleared = await case.control(queue, 0)
        else:
            early = False
            cleared = cycles[-1]

        # The drain ends once PAUSE is clear and every job up to the recorded tail has its record
        tail = await case.wait_drained(queue) if not early else await env.apb.read(REG_CRING_TAIL) & 0xFFFF
        present = case.records_before(tail)
        await bench.collect()
        say(bench, f"{self.name}: DRAINED[{queue}] seen at cycle {env.cycle}, PAUSE cleared at cycle {cleared}")
        for job in jobs:
            if job.key not in present:
                case.problems.append(f"{job.label} had no record when DRAINED[{queue}] was raised")
        status = await case.status(queue)
        control = await env.apb.read(ring_register(queue, RING_CTRL))
        if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED or control & 0x7 != RING_CTRL_PAUSE:
            case.problems.append(f"{self.name}: ring {queue} STATUS 0x{status:x} and CTRL 0x{control:x} after the drain")
        await case.settle()
        case.check_not_started(beyond, "beyond the recorded tail before PAUSE was cleared again")
        case.check_dispatch_order(jobs, self.name)

        # Resume
        await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
        await case.control(queue, 0)
        await service_until(bench, lambda: all(job.record is not None for job in beyond), what=f"{self.name}: the job beyond the drain")


@cocotb.test()
async def pause_and_drain_together(dut):
    case = await start_case(dut, 409)
    rounds = (
        ("one write on a paused ring", (RING_CTRL_PAUSE | RING_CTRL_DRAIN,), True),
        ("one write on a running ring", (RING_CTRL_PAUSE | RING_CTRL_DRAIN,), False),
        ("DRAIN then PAUSE", (RING_CTRL_DRAIN, RING_CTRL_PAUSE), True),
        ("PAUSE then DRAIN", (RING_CTRL_PAUSE, RING_CTRL_PAUSE | RING_CTRL_DRAIN), False),
        ("PAUSE then DRAIN without PAUSE", (RING_CTRL_PAUSE, RING_CTRL_DRAIN), False),
    )
    for name, writes, ahead in rounds:
        await DrainRound(case, name, writes, ahead).run()
    await case.finish("PAUSE and DRAIN together")


class EdgeWatch:
    """Edges at which CTRL writes of one ring end, STATUS reads return and irq is first seen high, counted on the pins.

    Values sampled in the read-only phase after edge n were driven after edge n, so a transfer
    seen complete there ends at edge n + 1, and irq seen high there was raised at edge n or earlier.
    Read data seen there shows the registers after edge n - 1 or edge n, the first edges that can sample the address.
    """

    def __init__(self, dut, queue):
        self.dut = dut
        self.address = ring_register(queue, RING_CTRL)
        self.status_address = ring_register(queue, RING_STATUS)
        self.edge = 0
        self.writes = []
        self.reads = []
        self.irq_edge = None
        self.task = cocotb.start_soon(self.run())

    def arm(self):
        self.writes = []
        self.reads = []
        self.irq_edge = None

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.edge += 1
            irq = bool(int(dut.irq.value))
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                address = int(dut.apb_paddr.value)
                if int(dut.apb_pwrite.value) and address == self.address:
                    self.writes.append((self.edge + 1, int(dut.apb_pwdata.value)))
                elif not int(dut.apb_pwrite.value) and address == self.status_address:
                    self.reads.append((self.edge, int(dut.apb_prdata.value), irq))
            if self.irq_edge is None and irq:
                self.irq_edge = self.edge

    def stop(self):
        self.task.cancel()


def check_drain_end_reads(case, watch, what):
    """DRAINING, PAUSED and DRAINED change at one edge, as seen by STATUS reads and irq; return 1 when DRAINING was seen to clear."""
    irq_edge = watch.irq_edge if watch.irq_edge is not None else 1 << 62
    values = []
    for edge, value, irq in watch.reads:
        draining = bool(value & RING_STATUS_DRAINING)
        paused = bool(value & RING_STATUS_PAUSED)
        values.append(f"{edge}:0x{value:x}")
        if draining == paused:
            case.problems.append(f"{what}: STATUS 0x{value:x} returned at edge {edge}, DRAINING and PAUSED change at different edges")
        if not draining and not irq:
            case.problems.append(f"{what}: STATUS 0x{value:x} returned at edge {edge} with DRAINING clear, but DRAINED raised only at edge {irq_edge}")
        if draining and irq_edge <= edge - 1:
            case.problems.append(f"{what}: STATUS 0x{value:x} returned at edge {edge} with DRAINING set, but DRAINED raised at edge {irq_edge}")
    say(case.bench, f"{what}: DRAINED at edge {irq_edge}, STATUS reads {' '.join(values)}")
    return int(any(value & RING_STATUS_DRAINING for _, value, _ in watch.reads) and not watch.reads[-1][1] & RING_STATUS_DRAINING)


@cocotb.test()
async def drain_end_against_pause_write(dut):
    case = await start_case(dut, 411, write_config=WritePortConfig(b_latency=2))
    env, bench = case.env, case.bench
    queue = 3
    watch = EdgeWatch(dut, queue)
    await env.apb.write(REG_IRQ_ENABLE, 1 << (IRQ_DRAINED_SHIFT + queue))
    outcomes = []

    for delay in range(DRAIN_END_SWEEP):
        # Hold the record's response, so that the drain ends a fixed time after its release
        env.mem.hold_writes({RECORD_WRITE_ID}, data=False, responses=True)
        mark = len(env.mem.w.log)
        job = (await case.jobs(queue, 1, f"drain end sweep {delay}: job"))[0]
        await case.control(queue, RING_CTRL_DRAIN)
        await poll_until(bench, lambda: any(txn.id == RECORD_WRITE_ID and txn.first_cycle is not None for txn in env.mem.w.log[mark:]), what="the record write with its response held")
        await env.cycles(HOLD_CYCLES // 4)

        # Release the response, then clear PAUSE some cycles later
        watch.arm()
        env.mem.release_writes()
        await env.cycles(delay)
        await env.apb.write(ring_register(queue, RING_CTRL), 0)
        await poll_until(bench, lambda: watch.irq_edge is not None, every=4, what="DRAINED on irq")
        await env.cycles(8)
        control = await env.apb.read(ring_register(queue, RING_CTRL))
        cleared = [edge for edge, value in watch.writes if not value & RING_CTRL_PAUSE][-1]
        offset = cleared - watch.irq_edge
        outcomes.append(offset)
        say(bench, f"drain end sweep {delay}: PAUSE cleared at edge {cleared}, DRAINED at edge {watch.irq_edge}, CTRL 0x{control:x} after")

        # Keep PAUSE for a write that ends at the drain's end or one edge later
        wanted = offset <= 1
        if bool(control & RING_CTRL_PAUSE) != wanted:
            case.problems.append(f"CTRL 0x{control:x} after a PAUSE-clearing write ended {cleared - watch.irq_edge} edges after the drain ended, expected PAUSE {int(wanted)}")

        # Resume for the next step
        await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
        await case.control(queue, 0)
        await service_until(bench, lambda: job.record is not None, what=f"drain end sweep {delay}: the record")
    say(bench, f"PAUSE-clearing writes ended at {sorted(set(outcomes))} edges from the end of the drain")
    missed = [offset for offset in (0, 1, 2) if offset not in outcomes]
    if missed:
        case.problems.append(f"no PAUSE-clearing write ended {missed} edges after the drain ended (offsets {sorted(set(outcomes))}), so the edges of the rule were not all reached")

    # Poll STATUS across the end of a drain, starting at each phase of an APB read
    crossed = 0
    for phase in range(STATUS_PHASES):
        env.mem.hold_writes({RECORD_WRITE_ID}, data=False, responses=True)
        mark = len(env.mem.w.log)
        job = (await case.jobs(queue, 1, f"STATUS poll {phase}: job"))[0]
        await case.control(queue, RING_CTRL_DRAIN)
        await poll_until(bench, lambda: any(txn.id == RECORD_WRITE_ID and txn.first_cycle is not None for txn in env.mem.w.log[mark:]), what="the record write with its response held")
        await env.cycles(HOLD_CYCLES // 4)
        watch.arm()
        env.mem.release_writes()
        await env.cycles(phase)
        while await env.apb.read(ring_register(queue, RING_STATUS)) & RING_STATUS_DRAINING:
            pass
        await env.apb.read(ring_register(queue, RING_STATUS))
        crossed += check_drain_end_reads(case, watch, f"STATUS poll {phase}")

        # Resume for the next step
        await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
        await case.control(queue, 0)
        await service_until(bench, lambda: job.record is not None, what=f"STATUS poll {phase}: the record")
    watch.stop()
    say(bench, f"{crossed} of {STATUS_PHASES} STATUS polls saw DRAINING set and then clear")
    if not crossed:
        case.problems.append("no STATUS poll saw DRAINING set before the end of the drain")
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR | (0xF << IRQ_DRAINED_SHIFT))
    await case.finish("drain end against a PAUSE write")


def ahead_cases(regress):
    names = [name for name in cocotb_tests(__file__) if (name in REGRESS_ONLY) == regress]
    builds = os.environ.get("SK_REGRESS_BUILDS", "default small").split() if regress else case_builds()
    return [pytest.param(named_build(build), name, id=f"{build}-{name}") for build in builds for name in names]


@pytest.mark.sim
@pytest.mark.parametrize("config, case", ahead_cases(regress=False))
def test_read_ahead(config, case):
    run_cocotb("test_read_ahead", config, testcase=case)


# Collect the long-job share case only for make regress
if int(os.environ.get("SK_REGRESS_SEEDS", "0")):

    @pytest.mark.sim
    @pytest.mark.parametrize("config, case", ahead_cases(regress=True))
    def test_read_ahead_regress(config, case):
        run_cocotb("test_read_ahead", config, testcase=case, timeout=REGRESS_TIMEOUT)
