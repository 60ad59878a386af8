"""Append corners around translations"""

import cocotb
import numpy as np
import pytest
from helpers_ext import FenceCheck, Migration, abort_statuses, descriptor_arrival, final_check, frame_span, head_dim_for_build, poll_until, record_write, service_until, start_bench

from sk_tb.axi_mem import RESP_OKAY, RESP_SLVERR, ReadPortConfig, WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, KV_READ_IDS, OUTPUT_WRITE_ID
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    IRQ_ERROR,
    LINE_BYTES,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_JOBS_FAILED,
    RING_CTRL_ABORT,
    RING_CTRL_PAUSE,
    RING_STATUS_ABORTING,
    RING_STATUS_EMPTY,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

RESP_DECERR = 3
NEW_ROWS = 16
ROW_DELAY = 200
ABORT_GAP = 50
RELEASE_SETTLE = 300
FENCE_WAIT = 20_000
STOP_ROUNDS = 2
HOLD_LIMIT = 5000
SLOW_KV = 600

# The other context's new rows come back this late, and every later control read waits behind them
QUEUED_ROW_DELAY = 500
SLOW_LENGTH = 40
SLOW_START = 32
QUEUED_ROWS = 4
QUEUED_START = 16
QUEUED_LENGTH = 20
ABORT_SLACK = 16
QUEUED_SETTLE = 1500

# Held append B responses keep the engine on the slow job until after the queued job's context is released
RESPONSE_HOLD = 400

# Abort points: the bus event of the queued job, the cycles after it and whether the slow job's append B responses are held
QUEUED_ABORTS = (
    ("offered", 0, False),
    ("offered", 150, False),
    ("offered", 300, False),
    ("offered", 0, True),
    ("offered", 300, True),
    ("returned", 20, True),
)

# Fixed latencies, so that every round of a sweep meets the same timing
READS = ReadPortConfig(latency=100)
WRITES = WritePortConfig(b_latency=150)

# Cycles from the job's last new-row beat to the invalidation's descriptor beat
FLIP_OFFSETS = range(12)

# Rows 24 to 39 of a 64-token page at D=64 cross a 4 KiB boundary in both planes, so the
# page takes four row bursts
ROW_OFFSET = 24
ROW_BURSTS = 4


async def start_append_bench(dut):
    env, bench = await start_bench(dut, read_config=READS, write_config=WRITES)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=64)
    await bench.program_slot(0, config)
    return env, bench, config


def step_rows(bench, seq, count, rng):
    """New rows for a step that may fail: pages reserved and rows poisoned, nothing taken into the host view."""
    shape = (count, seq.config.head_dim)
    rows = (to_bf16_bits(rng.standard_normal(shape)), to_bf16_bits(rng.standard_normal(shape)))
    bench.host.reserve(seq, count)
    bench.poison_rows(seq, seq.length, seq.length + count)
    return rows


def step_job(bench, seq, rows, rng, start, slot=0):
    """One-token job that appends rows at the end of seq and reads [start, end of the rows)."""
    qpos0 = seq.length
    return bench.host.attention_job(seq, slot, bench.query(rng, slot, 1), start, qpos0 + len(rows[0]), qpos0, *rows)


async def rerun_step(bench, seq, rows, rng, queue, start, what, slot=0):
    """Run a failed step again with the same rows, then read the sequence back."""
    again = step_job(bench, seq, rows, rng, start, slot)
    bench.host.record_append(seq, *rows)
    repeat = await bench.submit(queue, again, label=f"the step again after {what}")
    reader = await bench.submit(queue, bench.attention(seq, slot, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back after {what}")
    await bench.wait(jobs=[repeat, reader])
    return [f"{job.label}: {job.record.status_name}" for job in (repeat, reader) if job.record.status != Status.SUCCESS]


def table_line(seq, block):
    return seq.bt_addr + (block * ENTRY_BYTES & ~(LINE_BYTES - 1))


def line_reads(bench, seq, block, after):
    return [txn for txn in bench.reads_of(table_line(seq, block), LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle > after]


def kv_reads_of_blocks(bench, seq, blocks, after):
    found = []
    for block in blocks:
        start, end = frame_span(bench, seq.entries[block].page)
        found += [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn.issue_cycle >= after]
    return found


def new_row_reads(bench, job):
    descriptor = job.descriptor
    return bench.reads_of(descriptor.new_addr, 4 * descriptor.new_rows * bench.host.slots[descriptor.slot].head_dim, ids={CONTROL_READ_ID})


def job_writes(bench, job):
    """Output and LSE bursts of a job."""
    descriptor = job.descriptor
    config = bench.host.slots[descriptor.slot]
    rows = config.group * descriptor.qtok
    writes = bench.writes_of(descriptor.out_addr, 2 * rows * config.head_dim, ids={OUTPUT_WRITE_ID})
    return writes + bench.writes_of(descriptor.lse_addr, 4 * rows, ids={OUTPUT_WRITE_ID})


async def service_for(bench, condition, timeout_cycles):
    """Service records until condition() holds; return False if it did not within timeout_cycles."""
    try:
        await service_until(bench, condition, timeout_cycles=timeout_cycles)
    except AssertionError:
        return False
    return True


async def check_error_registers(bench, job, status, problems):
    """ERR_INFO and ERR_TAG name the job, and the ERROR interrupt was raised."""
    await bench.host.service()
    info = await bench.env.apb.read(REG_ERR_INFO)
    tag = await bench.env.apb.read(REG_ERR_TAG)
    expected = int(status) | (job.queue << 8)
    if info != expected:
        problems.append(f"{job.label}: ERR_INFO 0x{info:x}, expected 0x{expected:x}")
    expected_tag = job.tag | (job.index << 16)
    if tag != expected_tag:
        problems.append(f"{job.label}: ERR_TAG 0x{tag:x}, expected 0x{expected_tag:x}")
    if not bench.host.irq_seen & IRQ_ERROR:
        problems.append(f"{job.label}: no ERROR interrupt after its {status.name} record")
    bench.log.info("%s: ERR_INFO 0x%x, ERR_TAG %d, interrupt bits seen 0x%x", job.label, info, tag, bench.host.irq_seen)


def check_record_after_data(bench, job, seq, writes, problems):
    """The record follows every data read and write of the job."""
    record = record_write(bench, job)
    descriptor = job.descriptor
    blocks = range(descriptor.start // seq.page, (descriptor.end - 1) // seq.page + 1)
    data = kv_reads_of_blocks(bench, seq, blocks, job.submitted) + new_row_reads(bench, job) + job_writes(bench, job) + list(writes)
    open_ones = [txn for txn in data if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
    if open_ones:
        problems.append(f"{job.label}: record issued at cycle {record.issue_cycle} before {open_ones[0]} ended")


class LineHold:
    """Hold condition that keeps block-table line reads back until released."""

    def __init__(self, limit_cycle):
        self.active = True
        self.limit_cycle = limit_cycle

    def __call__(self, cycle):
        return self.active and cycle < self.limit_cycle


class DecodeErrorAnswers:
    """Answer DECERR on one read port wherever the memory model answers SLVERR."""

    def __init__(self, port):
        self.port = port
        self.plan = port._plan
        port._plan = self.plan_with_decerr

    def plan_with_decerr(self, cycle):
        self.plan(cycle)
        if self.port._pending.get(self.port.rresp) == RESP_SLVERR:
            self.port._set(self.port.rresp, RESP_DECERR)
            self.port._beat_out.txn.resp = RESP_DECERR

    def remove(self):
        del self.port._plan


class DescriptorRelease:
    """Hold condition that keeps a descriptor read back until offset cycles after the job's last new-row beat."""

    def __init__(self, bench, job, offset):
        self.bench = bench
        self.job = job
        self.offset = offset

    def __call__(self, cycle):
        reads = new_row_reads(self.bench, self.job)
        if not reads or any(txn.done_cycle is None for txn in reads):
            return True
        return cycle < max(txn.done_cycle for txn in reads) + self.offset


class FlipRound:
    """One appending job and an invalidation of its sequence whose descriptor beat follows the job's new rows by offset cycles.

    With stop set, the job's rows are not taken into the host view until it succeeds, every
    line read of a new lookup is held, and the job's ring is aborted while the row writer
    waits for that lookup.
    """

    def __init__(self, bench, seq, count, offset, name, stop=False, migration=None):
        self.bench = bench
        self.env = bench.env
        self.seq = seq
        self.first = seq.length
        self.count = count
        self.offset = offset
        self.name = name
        self.stop = stop
        self.migration = migration
        self.job = None
        self.invalidation = None
        self.rows = None
        self.relookup = None
        self.arrival = None
        self.abort_cycle = None
        self.hold_released = None
        self.kind = None
        self.writes = []
        self.problems = []

    @property
    def blocks(self):
        page = self.seq.page
        return range(self.first // page, (self.first + self.count - 1) // page + 1)

    def first_lookups_done(self):
        reads = line_reads(self.bench, self.seq, self.blocks[0], self.job.submitted)
        return reads and all(txn.done_cycle is not None for txn in reads)

    def new_lookups(self):
        return line_reads(self.bench, self.seq, self.blocks[-1], self.arrival)

    async def run(self, rng, queue=0, other_queue=1):
        bench, env, seq = self.bench, self.env, self.seq
        delays = []

        # Start the job with its new rows slowed, so that its KV reads finish first
        self.rows = step_rows(bench, seq, self.count, rng)
        descriptor = step_job(bench, seq, self.rows, rng, start=self.first)
        delays.append(env.mem.add_delay(descriptor.new_addr, 4 * self.count * seq.config.head_dim, ROW_DELAY, write=False))
        self.job = await bench.submit(queue, descriptor, label=f"{self.name}: append of rows {self.first} to {self.first + self.count - 1}")
        if self.stop:
            self.job.allowed = {Status.ABORTED}
        else:
            bench.host.record_append(seq, *self.rows)
        await poll_until(bench, lambda: new_row_reads(bench, self.job), every=1, what=f"the new-row reads of {self.job.label}")

        # Announce the invalidation with its descriptor beat held back
        slot_address = bench.host.rings[other_queue] + DESCRIPTOR_BYTES * bench.host.tails[other_queue]
        delays.append(env.mem.add_delay(slot_address, DESCRIPTOR_BYTES, 0, write=False, hold=DescriptorRelease(bench, self.job, self.offset)))
        if self.migration is not None:
            await self.migration.advance()
            self.invalidation = self.migration.invalidate
        else:
            self.invalidation = await bench.submit(other_queue, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"{self.name}: invalidate sequence {seq.sequence}")

        # Hold every line read of a new lookup, once the job's own first lookups have returned
        hold = None
        if self.stop:
            await poll_until(bench, self.first_lookups_done, every=1, what=f"the first lookups of {self.job.label}")
            hold = LineHold(env.cycle + HOLD_LIMIT)
            delays.append(env.mem.add_delay(table_line(seq, self.blocks[0]), LINE_BYTES, 0, write=False, hold=hold))
        await poll_until(bench, lambda: any(txn.done_cycle is not None for txn in bench.reads_of(slot_address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= self.invalidation.submitted - 4), every=1, what=f"the descriptor beat of {self.invalidation.label}")
        self.arrival, _ = descriptor_arrival(bench, self.invalidation)

        # Wait for a new lookup of the page or for the job's record
        await service_until(bench, lambda: self.new_lookups() or self.job.record is not None, timeout_cycles=FENCE_WAIT, what=f"a new lookup or the record of {self.job.label}")
        found = self.new_lookups()
        self.relookup = found[0] if found else None

        # Abort while the writer waits for the held lookup, then let the fence and the lookup finish
        if self.stop and self.relookup is not None:
            await env.cycles(ABORT_GAP)
            await bench.host.set_ring_control(queue, RING_CTRL_ABORT)
            self.abort_cycle = env.cycle
            bench.log.info("%s: ring %d aborted at cycle %d with the line read %s held", self.name, queue, self.abort_cycle, self.relookup)
            if not await service_for(bench, lambda: self.invalidation.record is not None, FENCE_WAIT):
                self.problems.append(f"{self.invalidation.label} did not complete within {FENCE_WAIT} cycles while a lookup of the new epoch was held")
            await poll_until(bench, lambda: all(txn.done_cycle is not None for txn in bench.append_writes(seq, self.first, self.count)), what="the row writes issued before the abort")
            await env.cycles(RELEASE_SETTLE)
        if hold is not None:
            hold.active = False
            self.hold_released = env.cycle
        await service_until(bench, lambda: self.job.record is not None and self.invalidation.record is not None, what=f"the records of {self.name}")
        for delay in delays:
            env.mem.delays.remove(delay)
        if self.migration is not None:
            await service_until(bench, lambda: self.migration.done, step=self.migration.advance, what=f"the end of the migration in {self.name}")
        self.writes = list(bench.append_writes(seq, self.first, self.count))
        self.classify()
        self.check()

    def classify(self):
        """Where the flip fell, from the row writes around the first line read after it."""
        if self.relookup is None:
            self.kind = "after the row writes"
            return
        before = [txn for txn in self.writes if txn.issue_cycle < self.relookup.issue_cycle]
        after = [txn for txn in self.writes if self.relookup.first_cycle is not None and txn.issue_cycle > self.relookup.first_cycle]
        if not before:
            self.kind = "before the row writes"
        elif after or len(self.writes) < ROW_BURSTS:
            self.kind = "between row writes"
        else:
            self.kind = "after the row writes"

    def check(self):
        bench = self.bench
        problems = self.problems
        fence = FenceCheck(bench, self.invalidation)
        problems += fence.problems
        if self.migration is not None:
            problems += self.migration.problems()
        if self.invalidation.record.status != Status.SUCCESS:
            problems.append(f"{self.invalidation.label}: {self.invalidation.record.status_name}")

        # Writes accepted before the new line returned can only use the old translation, so the fence waits for them
        returned = self.relookup.first_cycle if self.relookup is not None and self.relookup.first_cycle is not None else None
        old = [txn for txn in self.writes if returned is None or txn.issue_cycle <= returned]
        for txn in old:
            if txn.done_cycle is None or txn.done_cycle >= fence.record_issue:
                problems.append(f"{self.invalidation.label}: record issued at cycle {fence.record_issue} before the response of {txn}, which was accepted before any new translation of the page existed")

        if self.abort_cycle is not None:
            # Unfinished work at the abort gives aborted
            done_bytes = sum(txn.length for txn in self.writes if txn.done_cycle is not None and txn.done_cycle < self.abort_cycle) * LINE_BYTES
            total_bytes = 2 * self.count * self.seq.config.head_dim * 2
            if done_bytes < total_bytes and self.job.record.status != Status.ABORTED:
                problems.append(f"{self.job.label}: {self.job.record.status_name}, expected ABORTED because only {done_bytes} of {total_bytes} row bytes had a write response at the abort")
            late = [txn for txn in self.writes if txn.valid_cycle > self.hold_released]
            if late:
                problems.append(f"{self.job.label} offered {len(late)} row writes after the abort and the held lookup, first {late[0]}")
            if record_write(bench, self.invalidation).issue_cycle > self.hold_released:
                problems.append(f"{self.invalidation.label}: record written only after the held lookup of the new epoch was released at cycle {self.hold_released}")
        elif self.job.record.status != Status.SUCCESS:
            problems.append(f"{self.job.label}: {self.job.record.status_name}")
        check_record_after_data(bench, self.job, self.seq, self.writes, problems)

        issued = ", ".join(f"0x{txn.addr:x}+{txn.length} at {txn.issue_cycle} B {txn.done_cycle}" for txn in self.writes)
        bench.log.info(
            "%s: offset %d, flip %s, %s, %s, descriptor beat %d, new line read %s, fence record %d, row writes %s",
            self.name,
            self.offset,
            self.kind,
            self.job.record.status_name,
            self.invalidation.record.status_name,
            self.arrival,
            self.relookup,
            fence.record_issue,
            issued,
        )


@cocotb.test()
async def flip_during_row_writes(dut):
    """An invalidation of the appending sequence lands after some row writes of a page were issued and before the rest."""
    env, bench, config = await start_append_bench(dut)
    rng = np.random.default_rng(301)
    problems = []
    sequences = []
    kinds = {}

    # Sweep the flip across the row writes
    for number, offset in enumerate(FLIP_OFFSETS):
        seq = bench.host.new_sequence(110 + number, config)
        bench.host.fill_random(seq, config.page + ROW_OFFSET, rng)
        flip = FlipRound(bench, seq, NEW_ROWS, offset, f"round {number}")
        await flip.run(rng)
        problems += flip.problems
        kinds.setdefault(flip.kind, []).append(offset)
        sequences.append(seq)
    bench.log.info("flip positions by descriptor offset: %s", kinds)
    between = kinds.get("between row writes", [])
    if not between:
        problems.append(f"no flip fell between the row writes of a page, offsets by result {kinds}, so the case was not produced")

    # Move another block of a sequence at that offset and invalidate everything
    else:
        seq = bench.host.new_sequence(110 + len(FLIP_OFFSETS), config)
        bench.host.fill_random(seq, config.page + ROW_OFFSET, rng)
        migration = Migration(bench, seq, 0, 1, every=True)
        await migration.start()
        await service_until(bench, lambda: migration.copy.record is not None, what="the copy of block 0")
        flip = FlipRound(bench, seq, NEW_ROWS, between[0], "migration round", migration=migration)
        await flip.run(rng)
        problems += flip.problems
        sequences.append(seq)
        if flip.kind != "between row writes":
            problems.append(f"the migration round at offset {between[0]} flipped {flip.kind}")

    # Read every sequence back
    readers = [await bench.submit(number % 2, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"read back sequence {seq.sequence}") for number, seq in enumerate(sequences)]
    await bench.wait(jobs=readers)

    # Nothing failed, so no error was reported
    await bench.host.service()
    info = await env.apb.read(REG_ERR_INFO)
    failed = await env.apb.read(REG_JOBS_FAILED)
    if info or failed or bench.host.irq_seen & IRQ_ERROR:
        problems.append(f"ERR_INFO 0x{info:x}, JOBS_FAILED {failed}, interrupt bits 0x{bench.host.irq_seen:x} after jobs that all succeeded")
    final_check(bench, problems, "flip during row writes")
    await env.finish()


@cocotb.test()
async def abort_while_writer_waits_for_translation(dut):
    """The ring of an appending job is aborted while its row writer waits for a new lookup whose line read is held."""
    env, bench, config = await start_append_bench(dut)
    rng = np.random.default_rng(302)
    problems = []
    kinds = {}

    # Sweep the flip until aborts have met the writer between row writes twice
    for number, offset in enumerate(FLIP_OFFSETS):
        seq = bench.host.new_sequence(120 + number, config)
        bench.host.fill_random(seq, config.page + ROW_OFFSET, rng)
        bench.host.irq_seen = 0
        flip = FlipRound(bench, seq, NEW_ROWS, offset, f"round {number}", stop=True)
        await flip.run(rng)
        problems += flip.problems
        kinds.setdefault(flip.kind, []).append(offset)
        if flip.job.record.status == Status.SUCCESS:
            bench.host.record_append(seq, *flip.rows)
        if flip.abort_cycle is None:
            continue

        # Check the registers and the ring, then run the step again and read it back
        if flip.job.record.status == Status.ABORTED:
            await check_error_registers(bench, flip.job, Status.ABORTED, problems)
        status = await bench.host.ring_status(0)
        if status != RING_STATUS_EMPTY:
            problems.append(f"round {number}: ring 0 STATUS 0x{status:x} after the abort")
        if flip.job.record.status != Status.SUCCESS:
            problems += await rerun_step(bench, seq, flip.rows, rng, 0, flip.first, f"the abort in round {number}")
        if len(kinds.get("between row writes", [])) >= STOP_ROUNDS:
            break
    bench.log.info("flip positions by descriptor offset: %s", kinds)
    if "between row writes" not in kinds:
        problems.append(f"no abort met the writer between the row writes of a page, offsets by result {kinds}, so the case was not produced")
    final_check(bench, problems, "abort while the row writer waits")
    await env.finish()


@cocotb.test()
async def table_line_error_for_append(dut):
    """The block-table line read for an append's page answers SLVERR, then DECERR."""
    env, bench, config = await start_append_bench(dut)
    rng = np.random.default_rng(303)
    short = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=16)
    await bench.program_slot(1, short)
    problems = []
    entries_per_line = LINE_BYTES // ENTRY_BYTES

    for decerr in (False, True):
        code = "DECERR" if decerr else "SLVERR"
        delays = []
        if decerr:
            # Put the new rows in the first block of a cold line, behind a warm line of slow pages
            slot = 1
            seq = bench.host.new_sequence(131, short)
            bench.host.fill_random(seq, entries_per_line * short.page, rng)
            warm = await bench.submit(2, bench.attention(seq, slot, rng, qtok=1, start=0, end=seq.length), label="warm decode of line 0")
            await bench.wait(jobs=[warm])
            for entry in seq.entries:
                start, end = frame_span(bench, entry.page)
                delays.append(env.mem.add_delay(start, end - start, SLOW_KV, write=False))
            start = 0
            count = 4
        else:
            # Put the new rows in a cold page that the job's range also reads
            slot = 0
            seq = bench.host.new_sequence(130, config)
            bench.host.fill_random(seq, ROW_OFFSET, rng)
            start = seq.length
            count = NEW_ROWS
        first = seq.length
        rows = step_rows(bench, seq, count, rng)
        descriptor = step_job(bench, seq, rows, rng, start, slot)
        block = first // seq.page
        line = table_line(seq, block)
        name = f"{code} on table line {(line - seq.bt_addr) // LINE_BYTES} of sequence {seq.sequence}"

        # Fail every read of the line that holds the new rows' entry
        error = env.mem.inject_error(line, LINE_BYTES, write=False, ids={CONTROL_READ_ID})
        answers = DecodeErrorAnswers(env.mem.r0) if decerr else None
        bench.host.irq_seen = 0
        job = await bench.submit(0, descriptor, label=f"append of rows {first} to {first + count - 1} with {name}")
        job.allowed = {Status.BUS_ERROR}
        await bench.wait(jobs=[job])
        env.mem.remove_error(error)
        if answers is not None:
            answers.remove()
        for delay in delays:
            env.mem.delays.remove(delay)

        # Check the status, the registers and the bus
        if job.record.status != Status.BUS_ERROR:
            problems.append(f"{job.label}: {job.record.status_name}, expected BUS_ERROR")
        await check_error_registers(bench, job, Status.BUS_ERROR, problems)
        failing = [txn for txn in line_reads(bench, seq, block, job.submitted) if txn.resp != RESP_OKAY]
        expected_resp = RESP_DECERR if decerr else RESP_SLVERR
        if not failing or any(txn.resp != expected_resp for txn in failing):
            problems.append(f"{name}: failing line reads {[str(txn) for txn in failing]}, expected at least one answered {code}, so the case was not produced")
        writes = [txn for txn in bench.append_writes(seq, first, count) if txn.issue_cycle >= job.submitted]
        if writes:
            problems.append(f"{job.label} wrote {len(writes)} row bursts without a translation, first {writes[0]}")
        check_record_after_data(bench, job, seq, writes, problems)
        kv = kv_reads_of_blocks(bench, seq, range(block + 1), job.submitted)
        query = bench.query_read(job)
        if failing:
            before = [txn for txn in kv if txn.issue_cycle < failing[0].issue_cycle]
            bench.log.info("%s: Q read at cycle %d, first failing line read at cycle %d with %d KV reads of the job issued before it, record at cycle %d", name, query.issue_cycle, failing[0].issue_cycle, len(before), record_write(bench, job).issue_cycle)

        # Run the step again with the line readable and read it back
        problems += await rerun_step(bench, seq, rows, rng, 0, start, name, slot)
    final_check(bench, problems, "table line error for an append")
    await env.finish()


def say(bench, text):
    print(text, flush=True)
    bench.log.info("%s", text)


def query_reads(bench, job):
    descriptor = job.descriptor
    config = bench.host.slots[descriptor.slot]
    return bench.reads_of(descriptor.q_addr, 2 * config.group * descriptor.qtok * config.head_dim, ids={CONTROL_READ_ID})


def frame_traffic(bench, seq, reads):
    found = []
    for entry in seq.entries:
        start, end = frame_span(bench, entry.page)
        if reads:
            found += [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn not in found]
        else:
            found += [txn for txn in bench.writes_of(start, end - start) if txn not in found]
    return found


def queued_job_traffic(bench, job, seq, until):
    """Reads and writes of the queued job from its doorbell to cycle until, as data reads, other reads and writes."""
    lines = bench.reads_of(seq.bt_addr, seq.max_blocks * ENTRY_BYTES, ids={CONTROL_READ_ID})
    data = new_row_reads(bench, job) + frame_traffic(bench, seq, reads=True)
    others = query_reads(bench, job) + lines
    writes = frame_traffic(bench, seq, reads=False) + job_writes(bench, job)

    def window(txns):
        return [txn for txn in txns if job.submitted <= txn.issue_cycle and txn.valid_cycle <= until]

    return window(data), window(others), window(writes)


class QueuedAppendRound:
    """An appending job on ring 1 dispatched while the append of the job on ring 0 waits for slow new rows, then aborted."""

    def __init__(self, bench, config, number, point, offset, hold):
        self.bench = bench
        self.env = bench.env
        self.config = config
        self.name = f"round {number}"
        self.point = point
        self.offset = offset
        self.hold = hold
        self.problems = []
        self.slow_seq = bench.host.new_sequence(140 + 2 * number, config)
        self.queued_seq = bench.host.new_sequence(141 + 2 * number, config)
        self.slow_job = None
        self.slow_first = None
        self.queued_job = None
        self.queued_rows = None
        self.edge = None

    def slow_append_open(self):
        """True while the slow job's append can still hold the engine at the abort edge."""
        reads = new_row_reads(self.bench, self.slow_job)
        writes = self.bench.append_writes(self.slow_seq, self.slow_first, NEW_ROWS)
        if not reads or any(txn.done_cycle is None or txn.done_cycle > self.edge for txn in reads):
            return True
        return not writes or any(txn.done_cycle is None or txn.done_cycle > self.edge for txn in writes)

    async def run(self, rng):
        bench, env = self.bench, self.env
        bench.host.fill_random(self.slow_seq, SLOW_LENGTH, rng)
        bench.host.fill_random(self.queued_seq, QUEUED_LENGTH, rng)

        # Announce the queued job on a paused ring, so that its descriptor is read before any slow read
        await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
        self.queued_rows = step_rows(bench, self.queued_seq, QUEUED_ROWS, rng)
        descriptor = step_job(bench, self.queued_seq, self.queued_rows, rng, start=QUEUED_START)
        self.queued_job = await bench.submit(1, descriptor, label=f"{self.name}: queued append of sequence {self.queued_seq.sequence}")
        await poll_until(bench, lambda: any(txn.done_cycle is not None for txn in bench.reads_of(bench.host.rings[1] + DESCRIPTOR_BYTES * self.queued_job.index, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID})), every=1, what=f"the descriptor read of {self.queued_job.label}")

        # Start the slow job with its new-row reads delayed
        self.slow_first = self.slow_seq.length
        rows = step_rows(bench, self.slow_seq, NEW_ROWS, rng)
        descriptor = step_job(bench, self.slow_seq, rows, rng, start=SLOW_START)
        delay = env.mem.add_delay(descriptor.new_addr, 4 * NEW_ROWS * self.config.head_dim, QUEUED_ROW_DELAY, write=False)
        if self.hold:
            env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
        self.slow_job = await bench.submit(0, descriptor, label=f"{self.name}: slow append of sequence {self.slow_seq.sequence}")
        bench.host.record_append(self.slow_seq, *rows)
        await poll_until(bench, lambda: new_row_reads(bench, self.slow_job), every=1, what=f"the new-row reads of {self.slow_job.label}")

        # Let the queued job dispatch while the slow job's append waits
        await bench.host.set_ring_control(1, 0)
        await poll_until(bench, lambda: query_reads(bench, self.queued_job), every=1, what=f"the Q read of {self.queued_job.label}")
        if self.point == "returned":
            await poll_until(bench, lambda: all(txn.done_cycle is not None for txn in query_reads(bench, self.queued_job)), every=1, what=f"the Q data of {self.queued_job.label}")
        mark = env.cycle
        if self.offset:
            await env.cycles(self.offset)

        # Abort ring 1 and state the outcome before any record is taken
        await bench.host.set_ring_control(1, RING_CTRL_ABORT)
        self.edge = env.cycle
        _, since = abort_statuses(bench, self.queued_job, self.edge)
        self.queued_job.result = bench.engine.after_abort(self.queued_job.result, since)
        early = [txn for txn in new_row_reads(bench, self.queued_job) if txn.valid_cycle <= self.edge]
        say(bench, f"{self.name}: ring 1 aborted at edge {self.edge}, {self.edge - mark} cycles after the queued job's Q read was {self.point}, with {len(early)} of its new-row reads offered")
        if since is not None:
            self.problems.append(f"{self.queued_job.label}: every write answered {since} edges before the abort, so the case was not produced")
        if not self.slow_append_open():
            self.problems.append(f"{self.slow_job.label}: append finished by the abort at edge {self.edge}, so the case was not produced")

        # Let the held responses go, then collect both records
        if self.hold:
            await poll_until(bench, lambda: all(txn.done_cycle is not None for txn in new_row_reads(bench, self.slow_job)), every=4, what=f"the new rows of {self.slow_job.label}")
            await env.cycles(RESPONSE_HOLD)
            env.mem.release_writes()
        await bench.wait(jobs=[self.slow_job, self.queued_job])
        env.mem.delays.remove(delay)
        await env.cycles(QUEUED_SETTLE)
        await bench.collect()
        self.check()
        status = await bench.host.ring_status(1)
        if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
            self.problems.append(f"{self.name}: ring 1 STATUS 0x{status:x} after the abort")

        # Run the aborted step again on the same ring
        self.problems += await rerun_step(bench, self.queued_seq, self.queued_rows, rng, 1, QUEUED_START, f"the abort in {self.name}")

    def check(self):
        bench, job = self.bench, self.queued_job
        if job.record.status != Status.ABORTED:
            self.problems.append(f"{job.label}: {job.record.status_name}, expected ABORTED")
        if self.slow_job.record.status != Status.SUCCESS:
            self.problems.append(f"{self.slow_job.label}: {self.slow_job.record.status_name}")

        # Nothing new after the abort window
        data, others, writes = queued_job_traffic(bench, job, self.queued_seq, bench.env.cycle)
        limit = self.edge + ABORT_SLACK
        for kind, txns in (("reads", data + others), ("writes", writes)):
            late = [txn for txn in txns if txn.valid_cycle > limit]
            if late:
                self.problems.append(f"{job.label} offered {len(late)} {kind} more than {ABORT_SLACK} cycles after the abort at edge {self.edge}, first {late[0]} (valid at {late[0].valid_cycle})")

        # The record waits for the data reads and writes that were issued
        record = record_write(bench, job)
        open_ones = [txn for txn in data + writes if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
        if open_ones:
            self.problems.append(f"{job.label}: record issued at cycle {record.issue_cycle} before {open_ones[0]} ended")
        say(
            bench,
            f"{self.name}: queued job {job.record.status_name.lower()}, record at cycle {record.issue_cycle}, "
            f"{len(new_row_reads(bench, job))} new-row reads and {len(writes)} writes into its frames and buffers, "
            f"slow job {self.slow_job.record.status_name.lower()}",
        )


@cocotb.test()
async def abort_of_a_queued_append(dut):
    """An appending job waits for the append engine behind the other context's slow new rows and its ring is aborted."""
    env, bench, config = await start_append_bench(dut)
    rng = np.random.default_rng(304)
    problems = []
    rounds = []

    # Sweep the abort across the wait
    for number, (point, offset, hold) in enumerate(QUEUED_ABORTS):
        trial = QueuedAppendRound(bench, config, number, point, offset, hold)
        await trial.run(rng)
        problems += trial.problems
        rounds.append(trial)

    # Read every slow sequence back
    readers = [await bench.submit(0, bench.attention(trial.slow_seq, 0, rng, qtok=2, start=0, end=trial.slow_seq.length, qpos0=trial.slow_seq.length - 2), label=f"read back sequence {trial.slow_seq.sequence}") for trial in rounds]
    await bench.wait(jobs=readers)
    say(bench, f"{len(rounds)} aborts of a queued append done, {len(problems)} problems")
    final_check(bench, problems, "abort of a queued append")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_append_cases(config, case):
    run_cocotb("test_append_cases", config, testcase=case)
