"""Doorbell and completion-ring order"""

import dataclasses
import random
from collections import deque

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import WIDEST, TrackedBench, final_check, head_dim_for_build, start_bench

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, RECORD_WRITE_ID, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    RECORD_BYTES,
    REG_CRING_HEAD,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_JOBS_DONE,
    RING_COUNT,
    RING_TAIL,
    InvalidateDescriptor,
    SlotConfig,
    frame_shift_for,
    ring_register,
)
from sk_tb.runner import run_cocotb, sim_cases

# log2 of the ring sizes 2, 4, 8 and 16, and the jobs each ring takes, at least one wrap each
RING_LOG2 = (1, 2, 3, 4)
RING_JOBS = (4, 7, 10, 18)
DECOY_TAG = 0x8000
MAX_STEP = 3
LONG_GAP = (200, 600)
SHORT_GAP = (5, 60)
SEQUENCE_TOKENS = 40

# Descriptor reads answered at once, so that a read ahead of TAIL would have its data at once
FAST_READS = ReadPortConfig(latency=1)

CRING_LOG2 = 2
CRING_JOBS = 14
HEAD_GAP_CYCLES = 400
JOB_TABLE_ENTRIES = 8
FILL_CYCLES = 20_000


class PinWatch:
    """Checks AR and AW requests against the doorbells and CRING_HEAD as written on the APB pins.

    A request is checked in the first cycle its VALID is high. An APB write takes effect for
    requests from the cycle after its handshake.
    """

    def __init__(self, bench, oldest_open=None, cring=False):
        self.bench = bench
        self.dut = bench.env.dut
        host = bench.host
        self.rings = [(host.rings[queue], host.ring_size[queue]) for queue in range(RING_COUNT)]
        self.tail_addresses = {ring_register(queue, RING_TAIL): queue for queue in range(RING_COUNT)}
        self.tails = [0] * RING_COUNT
        self.tail_writes = [0] * RING_COUNT
        self.tail_cycles = [0] * RING_COUNT
        self.nearest_read = None
        self.oldest_open = oldest_open
        self.cring = (host.cring_base, host.cring_size) if cring else None
        self.cring_head = 0
        self.record_writes = 0
        self.descriptor_reads = [0] * RING_COUNT
        self.problems = []
        self.waiting = {"r0": False, "r1": False, "w": False}
        self.cycle = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def problem(self, text):
        if len(self.problems) < 50:
            self.bench.log.error("%s", text)
        self.problems.append(text)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue

            # Check new read and write requests against the state before this cycle's APB write
            for port in ("r0", "r1"):
                valid = int(getattr(dut, f"axi_{port}_arvalid").value)
                if valid and not self.waiting[port] and self.oldest_open is not None:
                    address = int(getattr(dut, f"axi_{port}_araddr").value)
                    beats = int(getattr(dut, f"axi_{port}_arlen").value) + 1
                    ident = int(getattr(dut, f"axi_{port}_arid").value)
                    self.check_read(port, ident, address, beats)
                self.waiting[port] = bool(valid and not int(getattr(dut, f"axi_{port}_arready").value))
            valid = int(dut.axi_w_awvalid.value)
            if valid and not self.waiting["w"] and int(dut.axi_w_awid.value) == RECORD_WRITE_ID and self.cring is not None:
                self.check_record(int(dut.axi_w_awaddr.value))
            self.waiting["w"] = bool(valid and not int(dut.axi_w_awready.value))

            # Take a completed register write
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value) and int(dut.apb_pwrite.value):
                address = int(dut.apb_paddr.value)
                data = int(dut.apb_pwdata.value)
                if int(dut.apb_pstrb.value) != 0xF:
                    self.problem(f"cycle {self.cycle}: the test wrote 0x{address:x} with partial strobes, which the watch does not follow")
                if address in self.tail_addresses:
                    queue = self.tail_addresses[address]
                    tail = (data & 0xFFFF) % self.rings[queue][1]
                    if tail != self.tails[queue]:
                        self.tail_cycles[queue] = self.cycle
                    self.tails[queue] = tail
                    self.tail_writes[queue] += 1
                elif address == REG_CRING_HEAD and self.cring is not None:
                    size = self.cring[1]
                    self.cring_head += ((data & 0xFFFF) - self.cring_head) % size

    def check_read(self, port, ident, address, beats):
        for queue, (base, size) in enumerate(self.rings):
            end = base + size * DESCRIPTOR_BYTES
            first = max(address, base)
            last = min((address & ~(DESCRIPTOR_BYTES - 1)) + beats * DESCRIPTOR_BYTES, end)
            if first >= last:
                continue
            self.descriptor_reads[queue] += 1
            if port != "r0" or ident != CONTROL_READ_ID:
                self.problem(f"cycle {self.cycle}: descriptor read of ring {queue} on {port} with ID {ident}")

            # Slots from TAIL up to the oldest descriptor without a record are not announced
            tail = self.tails[queue]
            oldest = self.oldest_open(queue)
            announced = 0 if oldest is None else (tail - oldest) % size
            for index in range((first - base) // DESCRIPTOR_BYTES, (last - base + DESCRIPTOR_BYTES - 1) // DESCRIPTOR_BYTES):
                if (index - tail) % size < size - announced:
                    self.problem(
                        f"cycle {self.cycle}: ring {queue} descriptor {index} read at 0x{address:x} ({beats} beats) "
                        f"with TAIL {tail} and {announced} descriptors announced without a record"
                    )
                elif (tail - index) % size == 1:
                    since = self.cycle - self.tail_cycles[queue]
                    self.nearest_read = since if self.nearest_read is None else min(self.nearest_read, since)

    def check_record(self, address):
        base, size = self.cring
        slot = self.record_writes % size
        expected = base + RECORD_BYTES * slot
        if not address <= expected < (address & ~(DESCRIPTOR_BYTES - 1)) + DESCRIPTOR_BYTES:
            self.problem(f"cycle {self.cycle}: record write {self.record_writes} at 0x{address:x}, expected slot {slot} at 0x{expected:x}")

        # The ring holds at most size - 1 records the host has not taken
        unread = self.record_writes - self.cring_head
        if unread >= size - 1:
            self.problem(
                f"cycle {self.cycle}: record {self.record_writes} written into slot {slot} with CRING_HEAD at "
                f"{self.cring_head % size} and {unread} records not yet taken by the host"
            )
        self.record_writes += 1


def decoy(kind, template, number, rng):
    """Descriptor that no doorbell announces: a job that would succeed, or bytes that fail validation."""
    tag = DECOY_TAG + number
    if kind == "valid":
        return dataclasses.replace(template, tag=tag)
    words = [int(word) for word in rng.integers(0, 1 << 32, 14, dtype=np.uint64)]
    opcode = int(rng.choice([0, *range(6, 256)]))
    return raw_descriptor(opcode, tag, words)


async def doorbell_steps(dut, kind, seed):
    env, bench = await start_bench(dut, read_config=FAST_READS, write_config=WritePortConfig(b_latency=8), enable=False)
    rng = np.random.default_rng(seed)
    steps = random.Random(seed)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)

    # Set the rings to 2, 4, 8 and 16 entries
    for queue, size_log2 in enumerate(RING_LOG2):
        await bench.host.setup_ring(queue, size_log2)
    sequences = []
    for queue in range(RING_COUNT):
        seq = bench.host.new_sequence(10 + queue, config)
        bench.host.fill_random(seq, SEQUENCE_TOKENS, rng)
        sequences.append(seq)

    # Fill every slot of every ring with decoys
    templates = [bench.attention(seq, 0, rng, qtok=1) for seq in sequences]
    decoys = 0

    def place_decoy(queue, index):
        nonlocal decoys
        address = bench.host.rings[queue] + DESCRIPTOR_BYTES * index
        bench.host.memory.write(address, decoy(kind, templates[queue], decoys, rng).encode())
        decoys += 1

    for queue in range(RING_COUNT):
        for index in range(bench.host.ring_size[queue]):
            place_decoy(queue, index)
    print(f"order: {decoys} {kind} decoys placed in rings of {[1 << size for size in RING_LOG2]} entries", flush=True)

    # Put a decoy back into a slot once its record is in
    open_jobs = [deque() for _ in range(RING_COUNT)]

    def refill(job, record):
        place_decoy(job.queue, job.index)

    def oldest_open(queue):
        waiting = open_jobs[queue]
        while waiting and waiting[0].record is not None:
            waiting.popleft()
        return waiting[0].index if waiting else None

    bench.record_hooks.append(refill)
    watch = PinWatch(bench, oldest_open=oldest_open).start()
    await env.apb.write(REG_CTRL, CTRL_ENABLE)

    # Ring doorbells in steps of one to three descriptors, on rings picked at random
    left = list(RING_JOBS)
    jobs = []
    repeats = 0
    busiest = 0
    while any(left):
        queue = steps.choice([queue for queue in range(RING_COUNT) if left[queue]])
        size = bench.host.ring_size[queue]
        while sum(job.record is None for job in open_jobs[queue]) >= size - 1:
            await bench.wait(timeout_cycles=50_000, jobs=[job for job in open_jobs[queue] if job.record is None][:1])
        await bench.host.refresh_head(queue)
        room = size - 1 - sum(job.record is None for job in open_jobs[queue])
        count = min(left[queue], room, steps.randint(1, MAX_STEP))
        for _ in range(count):
            seq = sequences[queue]
            if steps.random() < 0.25:
                descriptor = InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence)
                label = f"invalidation of sequence {seq.sequence}"
            else:
                start = steps.randint(0, SEQUENCE_TOKENS - 1)
                descriptor = bench.attention(seq, 0, rng, qtok=steps.randint(1, 2), start=start, end=SEQUENCE_TOKENS)
                label = f"attention over [{start}, {SEQUENCE_TOKENS})"
            job = bench.place(queue, descriptor, label=f"ring {queue} job {RING_JOBS[queue] - left[queue]}, {label}")
            open_jobs[queue].append(job)
            jobs.append(job)
            left[queue] -= 1
        await bench.host.doorbell(queue)
        busiest = max(busiest, sum(any(job.record is None for job in waiting) for waiting in open_jobs))

        # Ring an unchanged TAIL now and then
        if steps.random() < 0.15:
            await bench.host.doorbell(queue)
            repeats += 1
        await env.cycles(steps.randint(*(SHORT_GAP if steps.random() < 0.4 else LONG_GAP)))
        await bench.collect()
        if len(jobs) % 10 < count:
            print(f"order: {len(jobs)} of {sum(RING_JOBS)} descriptors announced by cycle {env.cycle}, {len(bench.open_jobs())} without a record", flush=True)

    await bench.wait(timeout_cycles=100_000)
    await env.cycles(500)
    await bench.collect()
    watch.stop()

    # Name every record of a descriptor that no doorbell announced
    problems = list(watch.problems)
    for record in bench.host.records:
        if record.tag >= DECOY_TAG:
            problems.append(f"record of a descriptor never announced: {record}")
    done = await env.apb.read(REG_JOBS_DONE)
    if done != len(jobs):
        problems.append(f"JOBS_DONE reads {done} after {len(jobs)} announced descriptors")
    unread = []
    for job in jobs:
        reads = bench.reads_of(bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID})
        if not any(txn.issue_cycle >= job.submitted for txn in reads):
            unread.append(job.label)
    if unread:
        problems.append(f"{len(unread)} announced descriptors never read, first {unread[0]}")
    print(
        f"order: {len(jobs)} descriptors in {sum(watch.tail_writes)} TAIL writes ({repeats} unchanged), up to {busiest} rings with jobs open, "
        f"{sum(watch.descriptor_reads)} descriptor reads, {len(watch.problems)} reads of slots not announced, "
        f"last announced descriptor read {watch.nearest_read} cycles after its TAIL write at the earliest, by cycle {env.cycle}",
        flush=True,
    )
    final_check(bench, problems, f"doorbell steps with {kind} decoys")
    await env.finish()


@cocotb.test()
async def doorbell_steps_over_valid_descriptors(dut):
    await doorbell_steps(dut, "valid", 301)


@cocotb.test()
async def doorbell_steps_over_bad_descriptors(dut):
    await doorbell_steps(dut, "bad", 302)


@cocotb.test()
async def completion_ring_slow_head(dut):
    env = await TopEnv(dut, read_config=FAST_READS).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([WIDEST]))
    await bench.setup(cring_log2=CRING_LOG2, enable=False)
    rng = np.random.default_rng(303)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(20, config)
    bench.host.fill_random(seq, SEQUENCE_TOKENS, rng)
    size = bench.host.cring_size
    watch = PinWatch(bench, cring=True).start()

    # Queue more jobs than the ring and the job table hold, on two rings
    jobs = []
    for number in range(CRING_JOBS):
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=number % 8, end=SEQUENCE_TOKENS)
        jobs.append(await bench.submit(number % 2, descriptor, label=f"job {number}"))
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    print(f"order: {len(jobs)} jobs queued for a completion ring of {size} entries", flush=True)

    # Wait for the ring to fill
    deadline = env.cycle + FILL_CYCLES
    while await env.apb.read(REG_CRING_TAIL) != size - 1:
        assert env.cycle < deadline, f"completion ring not full within {FILL_CYCLES} cycles"
        await env.cycles(100)

    # Take one record at a time, with a long gap after each CRING_HEAD write
    problems = []
    taken = 0
    while taken < len(jobs):
        await env.cycles(HEAD_GAP_CYCLES)
        tail = await env.apb.read(REG_CRING_TAIL) & 0xFFFF
        unread = (tail - bench.host.cring_head) % size

        # Require a full ring while enough jobs are left, or the step does not test the rule
        if len(jobs) - taken >= size - 1 and unread != size - 1:
            problems.append(f"{unread} records unread {HEAD_GAP_CYCLES} cycles after a CRING_HEAD write with {len(jobs) - taken} jobs left, expected a full ring")
        if not unread:
            continue

        # Dispatch stops once every job-table entry waits for its record
        started = sum(1 for job in jobs if bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID}))
        if started > taken + size - 1 + JOB_TABLE_ENTRIES:
            problems.append(f"{started} jobs started with {taken} records taken from a full ring")
        bench.host.record_budget = 1
        taken += len(await bench.collect())
        if taken % 6 == 0:
            print(f"order: {taken} of {len(jobs)} records taken by cycle {env.cycle}, {watch.record_writes} record writes", flush=True)
    bench.host.record_budget = None
    await env.cycles(500)
    await bench.collect()
    watch.stop()

    problems += watch.problems
    if watch.record_writes != len(jobs):
        problems.append(f"{watch.record_writes} record writes for {len(jobs)} jobs")
    print(f"order: {watch.record_writes} records through a ring of {size}, one slot freed every {HEAD_GAP_CYCLES} cycles, by cycle {env.cycle}", flush=True)
    final_check(bench, problems, "completion ring with slow head updates")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_order_cases(config, case):
    run_cocotb("test_order_cases", config, testcase=case)
