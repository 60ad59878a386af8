"""Ring control at every phase of the head job"""

import cocotb
import numpy as np
import pytest
from helpers_ext import FenceCheck, abort_statuses, descriptor_reads, entry_lines, final_check, frame_span, head_dim_for_build, poll_until, reads_while_disabled, record_write, service_until, start_bench

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, COPY_READ_ID, COPY_WRITE_ID, KV_READ_IDS, OUTPUT_WRITE_ID, RECORD_WRITE_ID, raw_descriptor
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    IRQ_DRAINED_SHIFT,
    LINE_BYTES,
    RECORD_BYTES,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_IRQ_STATUS,
    REG_JOBS_DONE,
    RING_COUNT,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    RING_WEIGHT,
    CompletionRecord,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    ring_register,
)
from sk_tb.runner import run_cocotb, sim_cases

ABORT_SLACK = 16
HOLD_CYCLES = 300
OTHER_AW_CYCLES = 8
QUIET_CYCLES = 500
VICTIM_TOKENS = 32
BYSTANDER_TOKENS = 32
COMPUTE_TOKENS = 64
SOURCE_TOKENS = 48
COMPUTE_QTOK = 4
SLOW_KV_CYCLES = 500
NEW_ROWS = 2
CRING_LOG2 = 2
JOB_TABLE_ENTRIES = 8
END_STEPS = 6
RANDOM_ROUNDS = 5
COMPUTE_SWEEP = (0.0, 0.5, 1.0, 1.1)
CONTROL_BITS = {"pause": RING_CTRL_PAUSE, "drain": RING_CTRL_DRAIN, "abort": RING_CTRL_ABORT}


def say(bench, text):
    print(f"ring control: {text}", flush=True)
    bench.log.info("%s", text)


def beats_of(txns):
    return {(txn.addr // LINE_BYTES) + beat for txn in txns for beat in range(txn.length)}


def line_count(length):
    return -(-length // LINE_BYTES)


def kv_lines(tokens, head_dim):
    """K and V lines of a BF16 range of tokens from position 0."""
    return 2 * line_count(2 * tokens * head_dim)


# Bus footprint of one job


class Footprint:
    """Transactions of one attention job, found by the buffers and frames that only it uses.

    Table reads, KV reads and append writes are taken from kv_after up to
    kv_until, for jobs that share a sequence.
    """

    def __init__(self, bench, job, kv_after=0, kv_until=None):
        self.bench = bench
        self.job = job
        descriptor = job.descriptor
        config = bench.host.slots[descriptor.slot]
        self.rows = config.group * descriptor.qtok
        row_bytes = 2 * config.head_dim
        self.output_lines = line_count(self.rows * row_bytes) + line_count(4 * self.rows)
        control = {CONTROL_READ_ID}
        until = kv_until or 1 << 62
        self.table = [txn for txn in bench.reads_of(descriptor.bt_addr, ENTRY_BYTES * job.seq.max_blocks, ids=control) if kv_after <= txn.issue_cycle < until]
        self.query = bench.reads_of(descriptor.q_addr, self.rows * row_bytes, ids=control)
        self.new_rows = bench.reads_of(descriptor.new_addr, 2 * descriptor.new_rows * row_bytes, ids=control) if descriptor.new_rows else []
        self.kv = []
        self.appends = []
        for entry in job.seq.entries:
            start, end = frame_span(bench, entry.page)
            self.kv += [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if kv_after <= txn.issue_cycle < until]
            self.appends += [txn for txn in bench.writes_of(start, end - start, ids={APPEND_WRITE_ID}) if kv_after <= txn.issue_cycle < until]
        self.outputs = bench.writes_of(descriptor.out_addr, self.rows * row_bytes, ids={OUTPUT_WRITE_ID})
        self.outputs += bench.writes_of(descriptor.lse_addr, 4 * self.rows, ids={OUTPUT_WRITE_ID})
        self.record = record_write(bench, job) if job.record is not None else None

    @property
    def data(self):
        return self.kv + self.new_rows + self.outputs + self.appends

    @property
    def everything(self):
        return self.table + self.query + self.data

    def writes_done(self, before=None):
        """True when every output line was written and every write had its response (before a cycle, if given)."""
        limit = 1 << 62 if before is None else before
        writes = self.outputs + self.appends
        return len(beats_of(self.outputs)) >= self.output_lines and all(txn.done_cycle is not None and txn.done_cycle < limit for txn in writes)

    def log(self):
        for name in ("table", "query", "new_rows", "kv", "outputs", "appends"):
            for txn in getattr(self, name):
                self.bench.log.info("%s: %s %s", self.job.label, name, txn)
        self.bench.log.info("%s: record %s", self.job.label, self.record)

    def phase_at(self, cycle):
        """Name of the step the job was in at a cycle, as the bus shows it."""

        def issued(txns):
            return any(txn.valid_cycle <= cycle for txn in txns)

        def open_at(txns):
            return any(txn.valid_cycle <= cycle and (txn.done_cycle is None or txn.done_cycle > cycle) for txn in txns)

        if self.record is not None and self.record.valid_cycle <= cycle:
            return "record done" if self.record.done_cycle <= cycle else "record waiting"
        if self.writes_done(cycle):
            return "writes done, record not issued"
        if issued(self.outputs):
            return "finalize writes"
        if issued(self.kv):
            return "KV bursts in flight" if open_at(self.kv) else "softmax and value work"
        if issued(self.query):
            return "query read"
        if issued(self.table):
            return "table walk"
        return "not started"

    def statuses_after_abort(self, edge):
        """Statuses an abort that ended at edge allows, and the edges from the last write response to it.

        A record offered on AW before that edge keeps the job's own status,
        because its data was fixed when it was handed to the write master.
        """
        allowed, since = abort_statuses(self.bench, self.job, edge, self.outputs + self.appends)
        if self.record is not None and self.record.valid_cycle < edge:
            allowed = {self.job.result.record.status}
        return allowed, since

    def completion_problems(self):
        """The record follows the response of every data transfer of the job."""
        label = self.job.label
        if self.record is None:
            return [f"{label}: no record write found"]
        problems = [f"{label}: {txn} has no response" for txn in self.data if txn.done_cycle is None]
        last = max((txn.done_cycle for txn in self.data if txn.done_cycle is not None), default=-1)
        if self.record.issue_cycle <= last:
            problems.append(f"{label}: record issued at cycle {self.record.issue_cycle}, before its last data response at cycle {last}")
        return problems

    def abort_problems(self, cycle):
        """An aborted job issues nothing after the abort, and nothing at all after its record."""
        label = self.job.label
        problems = self.completion_problems()
        late = [txn for txn in self.everything if txn.valid_cycle > cycle + ABORT_SLACK]
        if late:
            problems.append(f"{label}: {len(late)} transfers issued more than {ABORT_SLACK} cycles after the abort at cycle {cycle}, first {late[0]}")
        if self.record is not None:
            after = [txn for txn in self.everything if txn.valid_cycle > self.record.issue_cycle]
            if after:
                problems.append(f"{label}: {len(after)} transfers issued after its record at cycle {self.record.issue_cycle}, first {after[0]}")
        return problems


# Test context


class RingCase:
    def __init__(self, env, bench, config, rng):
        self.env = env
        self.bench = bench
        self.config = config
        self.rng = rng
        self.problems = []
        self.next_sequence = 100
        self.bystanders = []
        self.aborts = []

    def sequence(self, tokens):
        seq = self.bench.host.new_sequence(self.next_sequence, self.config)
        self.next_sequence += 1
        self.bench.host.fill_random(seq, tokens, self.rng)
        return seq

    async def job(self, queue, seq, label, qtok=1, start=0):
        descriptor = self.bench.attention(seq, 0, self.rng, qtok=qtok, start=start, end=seq.length)
        job = await self.bench.submit(queue, descriptor, label=label)
        job.seq = seq
        return job

    async def run_bystanders(self, tag, queues=(0, 1, 2)):
        if not self.bystanders:
            self.bystanders = [self.sequence(BYSTANDER_TOKENS) for _ in range(3)]
        return [await self.job(queue, seq, f"{tag}: ring {queue} bystander") for queue, seq in zip(queues, self.bystanders)]

    async def control(self, queue, value):
        await self.bench.host.set_ring_control(queue, value)
        return self.env.cycle

    async def head(self, queue):
        return await self.env.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF

    def behind(self, job, head):
        """True when the job's ring index is at or past head, so it was not dispatched when head was read."""
        size = self.bench.host.ring_size[job.queue]
        return (job.index - head) % size < (self.bench.host.tails[job.queue] - head) % size

    def started(self, job):
        return bool(self.bench.reads_of(job.descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID}))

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
        host = self.bench.host
        keys = {job.key for job in self.bench.jobs.values() if job.record is not None}
        index = host.cring_head
        while index != tail:
            record = CompletionRecord.decode(host.memory.read(host.cring_base + RECORD_BYTES * index, RECORD_BYTES))
            keys.add((record.queue, record.ring_index, record.tag))
            index = (index + 1) % host.cring_size
        return keys

    async def quiet(self, cycles=QUIET_CYCLES):
        await self.env.cycles(cycles)
        await self.bench.collect()

    def footprint(self, job):
        """Footprint of a job, with its KV window ending where the next job on its sequence begins."""
        after = getattr(job, "kv_after", job.submitted)
        later = [getattr(other, "kv_after", other.submitted) for other in self.bench.jobs.values() if getattr(other, "seq", None) is job.seq and other.submitted > job.submitted]
        return Footprint(self.bench, job, after, min(later, default=None))

    def check_abort(self, jobs, cycle):
        """Status and bus checks of the jobs of an aborted ring, against the step each was in at the abort."""
        for job in jobs:
            foot = self.footprint(job)
            phase = foot.phase_at(cycle)
            allowed, since = foot.statuses_after_abort(cycle)
            status = job.record.status
            distance = "before its last write response" if since is None else f"{since} edges after its last write response"
            say(self.bench, f"{job.label}: {phase} at the abort (edge {cycle}, {distance}), completed {job.record.status_name.lower()}")
            if status not in allowed:
                names = " or ".join(Status(code).name for code in sorted(allowed))
                self.problems.append(f"{job.label}: {job.record.status_name} after an abort in {phase} {distance}, expected {names}")
            found = foot.abort_problems(cycle) if status == Status.ABORTED else foot.completion_problems()
            if found:
                foot.log()
            self.problems += found

    def check_completions(self, skip):
        """Every other attention job's record follows its data."""
        for job in self.bench.jobs.values():
            if job in skip or not hasattr(job, "seq") or job.record is None:
                continue
            self.problems += self.footprint(job).completion_problems()

    async def finish(self, what):
        """Wait for every record, look for late or repeated records, then compare with the model."""
        await self.bench.wait()
        await self.quiet()
        done = await self.env.apb.read(REG_JOBS_DONE)
        if done != len(self.bench.jobs):
            self.problems.append(f"JOBS_DONE reads {done} for {len(self.bench.jobs)} descriptors")

        # Check the error registers against the last failing record in ring order
        failed = [record for record in self.bench.host.records if record.status != Status.SUCCESS]
        if failed:
            info = await self.env.apb.read(REG_ERR_INFO)
            tag = await self.env.apb.read(REG_ERR_TAG)
            last = failed[-1]
            if (info & 0x3FF, tag) != (last.status | last.queue << 8, last.tag | last.ring_index << 16):
                self.problems.append(f"ERR_INFO 0x{info:x} and ERR_TAG 0x{tag:x} after the last failing {last}")
        for queue in range(RING_COUNT):
            status = await self.bench.host.ring_status(queue)
            if status & (RING_STATUS_ABORTING | RING_STATUS_DRAINING) or not status & RING_STATUS_EMPTY:
                self.problems.append(f"ring {queue} STATUS 0x{status:x} once every record is in")
        aborted = []
        for jobs, cycle in self.aborts:
            self.check_abort(jobs, cycle)
            aborted += jobs
        self.check_completions(aborted)
        final_check(self.bench, self.problems, what)
        await self.env.finish()


async def start_case(dut, seed, cring_log2=None):
    env, bench = await start_bench(dut, enable=cring_log2 is None)
    if cring_log2 is not None:
        await bench.host.setup(cring_log2=cring_log2)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    return RingCase(env, bench, config, np.random.default_rng(seed))


# Phases of the head job


class Stage:
    """Holds the head job in one step until released."""

    name = "queued"
    bystanders_first = True

    def __init__(self, case, held=True):
        self.case = case
        self.bench = case.bench
        self.env = case.env
        self.held = held
        self.delays = []
        self.marks = {port.name: len(port.log) for port in case.env.mem.ports}
        if not held:
            self.name = f"{self.name} without a hold"

    def recent(self, ports, start, end, ids):
        """Transactions logged since the stage was made that touch [start, end), without a scan of the whole log."""
        found = []
        for port in ports:
            for txn in port.log[self.marks[port.name] :]:
                if txn.id in ids and txn.overlaps(start, end):
                    found.append(txn)
        return found

    def kv_reads(self, seq):
        mem = self.env.mem
        return [txn for entry in seq.entries for txn in self.recent((mem.r0, mem.r1), *frame_span(self.bench, entry.page), KV_READ_IDS)]

    def output_writes(self, job):
        descriptor = job.descriptor
        rows = self.bench.host.slots[descriptor.slot].group * descriptor.qtok
        w = (self.env.mem.w,)
        found = self.recent(w, descriptor.out_addr, descriptor.out_addr + 2 * rows * job.seq.config.head_dim, {OUTPUT_WRITE_ID})
        return found + self.recent(w, descriptor.lse_addr, descriptor.lse_addr + 4 * rows, {OUTPUT_WRITE_ID})

    def hold(self, start, length):
        if not self.held:
            return
        self.delays.append(self.env.mem.add_delay(start, length, 0, write=False, hold=lambda cycle: self.held))

    async def arm(self, queue, seq, follower_seq=None):
        """Set up the hold before the head job is announced."""

    async def head_job(self, queue, seq, label, qtok):
        return await self.case.job(queue, seq, label, qtok=qtok)

    async def enter(self, job):
        """Wait until the head job is in the step."""

    def release(self):
        self.held = False
        for delay in self.delays:
            if delay in self.env.mem.delays:
                self.env.mem.delays.remove(delay)
        self.delays = []


class QueuedStage(Stage):
    name = "queued"

    async def arm(self, queue, seq, follower_seq=None):
        host = self.bench.host
        self.hold(host.rings[queue] + DESCRIPTOR_BYTES * host.tails[queue], DESCRIPTOR_BYTES)


class HazardStage(Stage):
    """An append of the same sequence on ring 0 has its B responses held, so the head job may not dispatch."""

    name = "held by the same-sequence hazard"

    async def arm(self, queue, seq, follower_seq=None):
        self.env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
        descriptor = self.bench.appending(seq, 0, self.case.rng, 2, qtok=2)
        self.appender = await self.bench.submit(0, descriptor, label=f"append to sequence {seq.sequence} on ring 0")
        self.appender.seq = seq
        await poll_until(self.bench, lambda: self.case.started(self.appender), what="the appender's Q read")

    async def enter(self, job):
        seq = self.appender.seq
        lines = kv_lines(seq.length, seq.config.head_dim)

        def appended():
            foot = Footprint(self.bench, self.appender)
            done = [txn for txn in foot.kv if txn.done_cycle is not None]
            return foot.appends and len(done) == len(foot.kv) and sum(txn.length for txn in done) >= lines

        await poll_until(self.bench, appended, what="the appender's KV reads and append writes")
        job.kv_after = self.env.cycle

    def release(self):
        self.env.mem.release_writes()
        super().release()


class WalkStage(Stage):
    name = "walking the block table"

    async def arm(self, queue, seq, follower_seq=None):
        self.hold(seq.bt_addr, ENTRY_BYTES * seq.max_blocks)

    async def enter(self, job):
        table = (job.seq.bt_addr, job.seq.bt_addr + ENTRY_BYTES * job.seq.max_blocks)
        await poll_until(self.bench, lambda: self.recent((self.env.mem.r0,), *table, {CONTROL_READ_ID}), every=2, what="the table read")


class QueryStage(Stage):
    """The head job's Q read is held, and every control read behind it on the in-order ID waits too."""

    name = "reading its query"

    async def head_job(self, queue, seq, label, qtok):
        descriptor = self.bench.attention(seq, 0, self.case.rng, qtok=qtok)
        self.hold(descriptor.q_addr, LINE_BYTES)
        job = await self.bench.submit(queue, descriptor, label=label)
        job.seq = seq
        return job

    async def enter(self, job):
        await poll_until(self.bench, lambda: self.recent((self.env.mem.r0,), job.descriptor.q_addr, job.descriptor.q_addr + LINE_BYTES, {CONTROL_READ_ID}), every=2, what="the Q read")


class NewRowStage(Stage):
    """The head job appends rows, and its read of the new rows is held."""

    name = "reading its new rows"

    async def head_job(self, queue, seq, label, qtok):
        descriptor = self.bench.appending(seq, 0, self.case.rng, NEW_ROWS, qtok=qtok)
        self.hold(descriptor.new_addr, LINE_BYTES)
        job = await self.bench.submit(queue, descriptor, label=label)
        job.seq = seq
        return job

    async def enter(self, job):
        await poll_until(self.bench, lambda: self.recent((self.env.mem.r0,), job.descriptor.new_addr, job.descriptor.new_addr + LINE_BYTES, {CONTROL_READ_ID}), every=2, what="the new-row read")


class KvStage(Stage):
    """KV reads held until release, or slowed by a fixed latency."""

    name = "KV bursts in flight"

    def __init__(self, case, held=True, slow=False):
        super().__init__(case, held=held and not slow)
        self.slow = slow
        if slow:
            self.name = "slow KV bursts in flight"

    async def arm(self, queue, seq, follower_seq=None):
        for entry in seq.entries:
            start, end = frame_span(self.bench, entry.page)
            if self.slow:
                self.delays.append(self.env.mem.add_delay(start, end - start, SLOW_KV_CYCLES, write=False))
            self.hold(start, end - start)

    async def enter(self, job):
        await poll_until(self.bench, lambda: self.kv_reads(job.seq), every=2, what="a KV burst")


class ComputeStage(Stage):
    """No hold: the job is caught after its last KV beat and before its first output write."""

    name = "softmax and value work"

    async def enter(self, job):
        lines = kv_lines(job.seq.length, job.seq.config.head_dim)

        def computing():
            reads = self.kv_reads(job.seq)
            return all(txn.done_cycle is not None for txn in reads) and sum(txn.length for txn in reads) >= lines

        await poll_until(self.bench, computing, every=2, what="the last KV beat")
        if self.output_writes(job):
            say(self.bench, f"{job.label} started its output writes with its last KV beat")


class FinalizeStage(Stage):
    """Output writes held at W or at B."""

    name = "finalize writes"

    def __init__(self, case, responses):
        super().__init__(case)
        self.responses = responses
        self.name = f"finalize writes with {'B responses' if responses else 'W data'} held"

    async def arm(self, queue, seq, follower_seq=None):
        self.env.mem.hold_writes({OUTPUT_WRITE_ID}, data=not self.responses, responses=self.responses)

    async def enter(self, job):
        await poll_until(self.bench, lambda: self.output_writes(job), every=2, what="an output write")

    def release(self):
        self.env.mem.release_writes()
        super().release()


class EndStage(Stage):
    """No hold: the job is caught at its first output write, and the control comes some cycles later."""

    name = "job end"

    async def enter(self, job):
        await poll_until(self.bench, lambda: self.output_writes(job), every=1, what="an output write")


class RecordStage(Stage):
    """The record waits at the write channel: W data held, or AWREADY held low."""

    bystanders_first = False

    def __init__(self, case, address):
        super().__init__(case)
        self.address = address
        self.name = f"record waiting with {'AWREADY low' if address else 'its W data held'}"
        self.stall = case.env.mem.w.config.awready_stall

    async def arm(self, queue, seq, follower_seq=None):
        if not self.address:
            self.env.mem.hold_writes({RECORD_WRITE_ID}, data=True)
            return

        # Hold the KV reads of the job behind, whose output writes could otherwise take AW ahead of the record and stall there
        for entry in follower_seq.entries if follower_seq else ():
            start, end = frame_span(self.bench, entry.page)
            self.hold(start, end - start)

    async def enter(self, job):
        dut = self.env.dut
        if self.address:
            # Stop AW once every output burst is accepted, so only the record waits for it
            lines = Footprint(self.bench, job).output_lines
            await poll_until(self.bench, lambda: len(beats_of(self.output_writes(job))) >= lines, every=1, what="the last output write address")
            self.env.mem.configure_writes(awready_stall=1.0)

            # Fail on another write held at AW, counted over a few cycles because the pins read right after an edge can still show the burst just accepted
            others = []

            def record_offered():
                if not int(dut.axi_w_awvalid.value):
                    return False
                ident = int(dut.axi_w_awid.value)
                if ident == RECORD_WRITE_ID:
                    return True
                others.append(self.env.cycle)
                address = int(dut.axi_w_awaddr.value)
                assert len(others) < OTHER_AW_CYCLES, f"{job.label}: write ID {ident} to 0x{address:x} held on AW from cycle {others[0]} ahead of the record while AWREADY is held low"
                return False

            await poll_until(self.bench, record_offered, every=1, what="a record write address")
        else:
            records = (self.bench.host.cring_base, self.bench.host.cring_base + RECORD_BYTES * self.bench.host.cring_size)
            await poll_until(self.bench, lambda: any(txn.first_cycle is None for txn in self.recent((self.env.mem.w,), *records, {RECORD_WRITE_ID})), every=2, what="a record write with its data held")

    def release(self):
        if self.address:
            self.env.mem.configure_writes(awready_stall=self.stall)
        else:
            self.env.mem.release_writes()
        super().release()


class Round:
    """A head job and one job behind it on a ring, with the ring paused, drained or aborted while the head job is in one step."""

    def __init__(self, case, stage, control, queue=3, offset=0, tokens=VICTIM_TOKENS, qtok=1):
        self.case = case
        self.stage = stage
        self.control = control
        self.queue = queue
        self.offset = offset
        self.tokens = tokens
        self.qtok = qtok
        self.tag = f"{stage.name}, ring {queue} {control}" + (f" at +{offset}" if offset else "")
        self.cycle = None
        self.late = None

    async def start(self):
        case = self.case
        say(case.bench, f"{self.tag}: start at cycle {case.env.cycle}")
        seq = case.sequence(self.tokens)
        follower_seq = case.sequence(VICTIM_TOKENS)
        await self.stage.arm(self.queue, seq, follower_seq)
        self.victim = await self.stage.head_job(self.queue, seq, f"{self.tag}: head job", self.qtok)
        self.follower = await case.job(self.queue, follower_seq, f"{self.tag}: job behind it")
        self.jobs = (self.victim, self.follower)

    async def enter(self):
        await self.stage.enter(self.victim)
        if self.offset:
            await self.case.env.cycles(self.offset)

    async def apply(self):
        self.cycle = await self.case.control(self.queue, CONTROL_BITS[self.control])

    async def note(self):
        """Read what the control left behind, and announce one job after it."""
        case = self.case
        say(case.bench, f"{self.tag}: {self.control} at cycle {self.cycle} with the head job in {case.footprint(self.victim).phase_at(self.cycle)}")
        if self.control == "pause":
            self.head = await case.head(self.queue)
            self.waiting = [job for job in self.jobs if case.behind(job, self.head)]
            self.running = [job for job in self.jobs if job not in self.waiting]
            return
        for job in self.jobs if self.control == "abort" else ():
            job.allowed = {Status.ABORTED}
        self.late = await case.job(self.queue, case.sequence(VICTIM_TOKENS), f"{self.tag}: job announced after the {self.control}")

    async def settle(self):
        """Check the ring once the hold is released."""
        case = self.case
        bench = case.bench
        if self.control == "pause":
            await service_until(bench, lambda: all(job.record is not None for job in self.running), what="the records of the dispatched jobs")
            await case.quiet()
            later = await case.head(self.queue)
            if later != self.head:
                case.problems.append(f"{self.tag}: ring {self.queue} HEAD moved from {self.head} to {later} while paused")
            for job in self.waiting:
                if job.record is not None or case.started(job):
                    case.problems.append(f"{job.label} ran while its ring was paused")
            await case.control(self.queue, 0)

        elif self.control == "drain":
            tail = await case.wait_drained(self.queue)
            present = case.records_before(tail)
            await bench.collect()
            for job in self.jobs:
                if job.key not in present:
                    case.problems.append(f"{job.label} had no record when DRAINED[{self.queue}] was raised")
            status = await bench.host.ring_status(self.queue)
            if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED:
                case.problems.append(f"{self.tag}: ring {self.queue} STATUS 0x{status:x} after its drain")
            await case.quiet()
            if self.late.record is not None or case.started(self.late):
                case.problems.append(f"{self.late.label} ran before PAUSE was cleared after the drain")
            await case.env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + self.queue))
            await case.control(self.queue, 0)

        else:
            await service_until(bench, lambda: all(job.record is not None for job in self.jobs), what="the records of the aborted ring")
            case.aborts.append((self.jobs, self.cycle))


async def run_rounds(case, rounds, bystanders=True):
    """Run rounds side by side: set up, reach each head job's step, apply every control, release, then check."""
    for item in rounds:
        await item.start()
    await run_held_round(case, rounds, bystanders)


async def run_held_round(case, rounds, bystanders=True):
    env = case.env
    if bystanders and all(item.stage.bystanders_first for item in rounds):
        await case.run_bystanders(rounds[0].tag, [queue for queue in range(RING_COUNT) if queue not in {item.queue for item in rounds}])
    for item in rounds:
        await item.enter()
    if bystanders and not all(item.stage.bystanders_first for item in rounds):
        await case.run_bystanders(rounds[0].tag, [queue for queue in range(RING_COUNT) if queue not in {item.queue for item in rounds}])
    for item in rounds:
        await item.apply()
    for item in rounds:
        await item.note()
    await env.cycles(HOLD_CYCLES)
    for item in rounds:
        item.stage.release()

    # Settle drains first, because servicing interrupts for the others clears DRAINED
    for item in sorted(rounds, key=lambda item: item.control != "drain"):
        await item.settle()
    await case.bench.wait()
    say(case.bench, f"{', '.join(item.tag for item in rounds)}: every record in by cycle {env.cycle}")


# Cases by phase


async def phase_rounds(case, make_stage, plan, **round_args):
    for control, offset in plan:
        await run_rounds(case, [Round(case, make_stage(), control, offset=offset, **round_args)])


@cocotb.test()
async def control_of_queued_head(dut):
    case = await start_case(dut, 301)
    await phase_rounds(case, lambda: QueuedStage(case), (("pause", 0), ("drain", 0), ("abort", 0)))

    # Sweep the control from the doorbell through the descriptor read and dispatch
    await phase_rounds(case, lambda: QueuedStage(case, held=False), (("pause", 150), ("abort", 1), ("abort", 300)))

    # Abort a paused ring
    say(case.bench, "abort of a paused ring with two queued jobs")
    await case.control(3, RING_CTRL_PAUSE)
    queued = [await case.job(3, case.sequence(VICTIM_TOKENS), f"paused ring job {number}") for number in range(2)]
    for job in queued:
        job.allowed = {Status.ABORTED}
    await case.quiet(400)
    cycle = await case.control(3, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    ahead = [job for job in queued if any(txn.valid_cycle < cycle for txn in descriptor_reads(case.bench, job))]
    say(case.bench, f"{len(ahead)} of {len(queued)} descriptors on the paused ring read ahead before the abort at edge {cycle}")
    await service_until(case.bench, lambda: all(job.record is not None for job in queued), what="the aborted records of a paused ring")
    case.aborts.append((queued, cycle))
    late = await case.job(3, case.sequence(VICTIM_TOKENS), "job announced on the paused ring after the abort")
    await case.quiet()
    if late.record is not None or case.started(late):
        case.problems.append(f"{late.label} ran while the ring was paused")
    await case.control(3, 0)
    await case.finish("control of a queued head job")


@cocotb.test()
async def abort_of_rejected_and_unreadable_descriptors(dut):
    case = await start_case(dut, 314)
    env, bench = case.env, case.bench
    queue = 3

    # Empty rings: a drain ends at once, an abort has nothing to do
    await case.control(2, RING_CTRL_DRAIN)
    await case.wait_drained(2)
    status = await bench.host.ring_status(2)
    if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED:
        case.problems.append(f"ring 2 STATUS 0x{status:x} after draining it empty")
    await case.control(1, RING_CTRL_ABORT)
    await case.quiet(200)
    status = await bench.host.ring_status(1)
    if status & RING_STATUS_ABORTING or not status & RING_STATUS_EMPTY:
        case.problems.append(f"ring 1 STATUS 0x{status:x} after aborting it empty")
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + 2))
    await case.control(2, 0)
    say(bench, f"empty rings drained and aborted by cycle {env.cycle}")

    # Queue descriptors that dispatch would reject, and one whose read fails
    await case.control(queue, RING_CTRL_PAUSE)
    stale = bench.attention(case.sequence(VICTIM_TOKENS), 0, case.rng)
    stale.generation = (stale.generation + 3) & 0xFFFF
    oversized = CopyDescriptor(tag=bench.host.take_tag(), src_page=bench.host.pages.alloc(), dst_page=bench.host.pages.alloc(), k_lines=0xFFF, v_lines=1)
    jobs = [
        await bench.submit(queue, raw_descriptor(0x7E, bench.host.take_tag()), label="unknown opcode"),
        await bench.submit(queue, stale, label="stale generation"),
        await bench.submit(queue, oversized, label="copy beyond half a frame"),
    ]
    address = bench.host.rings[queue] + DESCRIPTOR_BYTES * bench.host.tails[queue]
    error = env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False)
    unreadable = await bench.submit(queue, bench.attention(case.sequence(VICTIM_TOKENS), 0, case.rng), label="unreadable descriptor", record_tag=0)
    jobs.append(await case.job(queue, case.sequence(VICTIM_TOKENS), "attention behind them"))
    for job in jobs:
        job.allowed = {Status.ABORTED}
    unreadable.allowed = {Status.BUS_ERROR}
    await case.quiet(400)
    problems = [f"{job.label} completed while its ring was paused" for job in jobs if job.record is not None]

    # Abort the paused ring
    cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    say(bench, f"paused ring {queue} with {len(jobs) + 1} descriptors aborted at cycle {cycle}")
    await service_until(bench, lambda: all(job.record is not None for job in jobs + [unreadable]), what="the records of the aborted descriptors")
    env.mem.remove_error(error)
    for job in jobs:
        if job.record.status != Status.ABORTED:
            problems.append(f"{job.label}: {job.record.status_name} from an aborted ring, expected ABORTED")
    if unreadable.record.status != Status.BUS_ERROR:
        problems.append(f"{unreadable.label}: {unreadable.record.status_name}, expected BUS_ERROR")
    problems += [f"{job.label} read its Q after the abort" for job in jobs[-1:] if case.started(job)]
    case.problems += problems
    await case.control(queue, 0)
    await case.job(queue, case.sequence(VICTIM_TOKENS), "attention after the abort")
    await case.finish("abort of rejected and unreadable descriptors")


@cocotb.test()
async def repeated_requests_and_disabled_engine(dut):
    case = await start_case(dut, 316)
    env, bench = case.env, case.bench

    # A second abort while the first is still in progress takes the jobs announced between them
    stage = KvStage(case)
    seq = case.sequence(VICTIM_TOKENS)
    await stage.arm(3, seq)
    first = [await case.job(3, seq, "abort twice: head job")]
    await case.run_bystanders("abort twice")
    await stage.enter(first[0])
    cycle = await case.control(3, RING_CTRL_ABORT)
    between = [await case.job(3, case.sequence(VICTIM_TOKENS), f"abort twice: job {number} between the requests") for number in range(2)]
    status = await bench.host.ring_status(3)
    second = await case.control(3, RING_CTRL_ABORT)
    say(bench, f"ring 3 aborted at cycles {cycle} and {second}, STATUS 0x{status:x} between them")
    for job in first + between:
        job.allowed = {Status.ABORTED}
    after = await case.job(3, case.sequence(VICTIM_TOKENS), "abort twice: job after both requests")
    await env.cycles(HOLD_CYCLES)
    stage.release()
    await bench.wait()
    case.aborts.append((first, cycle))
    case.aborts.append((between, second))
    if after.record.status != Status.SUCCESS:
        case.problems.append(f"{after.label}: {after.record.status_name}")

    # A second drain request while draining moves the recorded tail to the new tail
    stage = KvStage(case)
    seq = case.sequence(VICTIM_TOKENS)
    await stage.arm(2, seq)
    first = [await case.job(2, seq, "drain twice: head job")]
    await stage.enter(first[0])
    await case.control(2, RING_CTRL_DRAIN)
    between = await case.job(2, case.sequence(VICTIM_TOKENS), "drain twice: job between the requests")
    await case.control(2, RING_CTRL_DRAIN)
    after = await case.job(2, case.sequence(VICTIM_TOKENS), "drain twice: job after both requests")
    await env.cycles(HOLD_CYCLES)
    stage.release()
    tail = await case.wait_drained(2)
    present = case.records_before(tail)
    say(bench, f"ring 2 drained twice, DRAINED with CRING_TAIL {tail} at cycle {env.cycle}")
    await case.quiet()
    for job in first + [between]:
        if job.key not in present:
            case.problems.append(f"{job.label} had no record when DRAINED[2] was raised")
    if after.record is not None or case.started(after):
        case.problems.append(f"{after.label} ran before PAUSE was cleared after the drain")
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + 2))
    await case.control(2, 0)
    await bench.wait()

    # Abort and drain with CTRL.ENABLE clear
    await env.apb.write(REG_CTRL, 0)
    queued = [await case.job(queue, case.sequence(VICTIM_TOKENS), f"ENABLE clear: ring {queue} job {number}") for queue in (1, 2) for number in range(2)]
    await case.quiet(300)
    for job in queued[:2]:
        job.allowed = {Status.ABORTED}
    cycle = await case.control(1, RING_CTRL_ABORT)
    await case.control(2, RING_CTRL_DRAIN)
    say(bench, f"ring 1 aborted and ring 2 drained with ENABLE clear at cycle {cycle}")
    await service_until(bench, lambda: all(job.record is not None for job in queued[:2]), what="the aborted records with ENABLE clear")
    case.aborts.append((queued[:2], cycle))
    await case.quiet()
    for job in queued[2:]:
        if job.record is not None or case.started(job):
            case.problems.append(f"{job.label} ran with ENABLE clear")
    if await env.apb.read(REG_IRQ_STATUS) & (1 << (IRQ_DRAINED_SHIFT + 2)):
        case.problems.append("DRAINED[2] raised with ENABLE clear and two jobs not run")
    await env.apb.write(REG_CTRL, 1)
    enabled_at = env.cycle
    tail = await case.wait_drained(2)
    present = case.records_before(tail)
    for job in queued[2:]:
        if job.key not in present:
            case.problems.append(f"{job.label} had no record when DRAINED[2] was raised")

    # Check that only the abort read descriptors with ENABLE clear
    case.problems += reads_while_disabled(bench, queued[:2], cycle)
    case.problems += reads_while_disabled(bench, queued[2:], enabled_at)
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + 2))
    await case.control(2, 0)
    await case.finish("repeated requests and a disabled engine")


@cocotb.test()
async def control_of_hazard_held_head(dut):
    case = await start_case(dut, 302)
    await phase_rounds(case, lambda: HazardStage(case), (("pause", 0), ("drain", 0), ("abort", 0)))
    await case.finish("control of a head job held by the same-sequence hazard")


@cocotb.test()
async def control_during_control_reads(dut):
    case = await start_case(dut, 303)
    await phase_rounds(case, lambda: WalkStage(case), (("pause", 0), ("drain", 0), ("abort", 0)))
    await phase_rounds(case, lambda: QueryStage(case), (("pause", 0), ("abort", 0)))
    await phase_rounds(case, lambda: NewRowStage(case), (("drain", 0), ("abort", 0)))

    # A job of another ring on the same sequence joins the held table read
    stage = WalkStage(case)
    item = Round(case, stage, "abort")
    await item.start()
    sharer = await case.job(0, item.victim.seq, "job on ring 0 sharing the held table read")
    await run_held_round(case, [item])
    if sharer.record.status != Status.SUCCESS:
        case.problems.append(f"{sharer.label}: {sharer.record.status_name}")
    await case.finish("control during table, Q and new-row reads")


@cocotb.test()
async def control_with_kv_bursts_in_flight(dut):
    case = await start_case(dut, 304)
    await phase_rounds(case, lambda: KvStage(case), (("pause", 0), ("drain", 0), ("abort", 0)))

    # Sweep the abort over the bursts as they stream
    await phase_rounds(case, lambda: KvStage(case, held=False), (("abort", 1), ("abort", 200)))
    await case.finish("control with KV bursts in flight")


@cocotb.test()
async def control_during_softmax_and_value_work(dut):
    case = await start_case(dut, 305)
    shape = {"tokens": COMPUTE_TOKENS, "qtok": COMPUTE_QTOK}
    rounds = [Round(case, ComputeStage(case), control, **shape) for control in ("pause", "drain")]
    for item in rounds:
        await run_rounds(case, [item])

    # Sweep the abort from the last KV beat to the first output write, as the pause round showed them
    foot = case.footprint(rounds[0].victim)
    window = min(txn.valid_cycle for txn in foot.outputs) - max(txn.done_cycle for txn in foot.kv)
    say(case.bench, f"{window} cycles from the last KV beat to the first output write")
    await phase_rounds(case, lambda: ComputeStage(case), [("abort", max(1, int(window * fraction))) for fraction in COMPUTE_SWEEP], **shape)
    await case.finish("control during softmax and value work")


@cocotb.test()
async def control_during_finalize_writes(dut):
    case = await start_case(dut, 306)
    await phase_rounds(case, lambda: FinalizeStage(case, False), (("pause", 0), ("drain", 0), ("abort", 0)))
    await phase_rounds(case, lambda: FinalizeStage(case, True), (("abort", 0),))
    await case.finish("control during finalize writes")


@cocotb.test()
async def abort_swept_across_job_end(dut):
    case = await start_case(dut, 315)

    # Time the end of a job from its first output write to its record, with a pause that changes nothing
    probe = Round(case, EndStage(case), "pause")
    await run_rounds(case, [probe], bystanders=False)
    foot = case.footprint(probe.victim)
    span = foot.record.done_cycle - min(txn.valid_cycle for txn in foot.outputs)
    say(case.bench, f"{span} cycles from the first output write to the record's response")

    # Abort at steps across it
    offsets = [max(1, int(span * step / (END_STEPS - 2))) for step in range(END_STEPS)]
    for offset in offsets:
        await run_rounds(case, [Round(case, EndStage(case), "abort", offset=offset)], bystanders=False)
    await case.finish("abort swept across the end of a job")


@cocotb.test()
async def controls_at_random_moments(dut):
    case = await start_case(dut, 317)

    # Time a job from its doorbell to its record, with a pause that changes nothing
    probe = Round(case, QueuedStage(case, held=False), "pause")
    await run_rounds(case, [probe])
    span = case.footprint(probe.victim).record.done_cycle - probe.victim.submitted
    say(case.bench, f"{span} cycles from the doorbell to the record's response")

    # Controls on random rings at random moments of that span
    for _ in range(RANDOM_ROUNDS):
        queue = int(case.rng.integers(RING_COUNT))
        control = str(case.rng.choice(list(CONTROL_BITS)))
        offset = int(case.rng.integers(1, span))
        await run_rounds(case, [Round(case, QueuedStage(case, held=False), control, queue=queue, offset=offset)])
    await case.finish("controls at random moments")


@cocotb.test()
async def control_with_record_waiting(dut):
    case = await start_case(dut, 307)
    await phase_rounds(case, lambda: RecordStage(case, False), (("pause", 0), ("drain", 0), ("abort", 0)))
    await phase_rounds(case, lambda: RecordStage(case, True), (("drain", 0), ("abort", 0)))
    await case.finish("control with the head job's record waiting")


# Cases across rings and commands


@cocotb.test()
async def control_on_two_rings_at_once(dut):
    case = await start_case(dut, 308)
    pairs = ((("abort", 1), ("abort", 2)), (("drain", 0), ("abort", 3)), (("pause", 1), ("drain", 2)), (("pause", 0), ("abort", 3)))
    for pair in pairs:
        await run_rounds(case, [Round(case, KvStage(case, slow=True), control, queue=queue) for control, queue in pair])
    await case.finish("control on two rings at once")


@cocotb.test()
async def abort_and_drain_together(dut):
    case = await start_case(dut, 309)
    env, bench = case.env, case.bench

    # Abort a draining ring
    queue = 2
    stage = KvStage(case)
    tag = "abort during a drain"
    say(bench, f"{tag}: start at cycle {env.cycle}")
    seq = case.sequence(VICTIM_TOKENS)
    await stage.arm(queue, seq)
    jobs = [await case.job(queue, seq, f"{tag}: head job")]
    jobs += [await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job {number} behind it") for number in range(2)]
    await case.run_bystanders(tag, (0, 1, 3))
    await stage.enter(jobs[0])
    await case.control(queue, RING_CTRL_DRAIN)
    beyond = await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job announced after the drain request")
    cycle = await case.control(queue, RING_CTRL_ABORT)
    status = await bench.host.ring_status(queue)
    say(bench, f"{tag}: abort at cycle {cycle}, STATUS 0x{status:x}")
    if not status & RING_STATUS_ABORTING:
        case.problems.append(f"{tag}: ring {queue} STATUS 0x{status:x} right after the abort with a KV burst held")
    after = await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job announced after the abort")
    for job in jobs + [beyond]:
        job.allowed = {Status.ABORTED}
    await env.cycles(HOLD_CYCLES)
    stage.release()
    tail = await case.wait_drained(queue)
    present = case.records_before(tail)
    problems = [f"{job.label} had no record when DRAINED[{queue}] was raised" for job in jobs if job.key not in present]
    await bench.collect()
    await service_until(bench, lambda: all(job.record is not None for job in jobs + [beyond]), what=f"the records of {tag}")
    case.aborts.append((jobs + [beyond], cycle))
    status = await bench.host.ring_status(queue)
    if status & (RING_STATUS_DRAINING | RING_STATUS_ABORTING) or not status & RING_STATUS_PAUSED:
        problems.append(f"{tag}: ring {queue} STATUS 0x{status:x} after DRAINED")
    await case.quiet()
    if after.record is not None or case.started(after):
        problems.append(f"{after.label} ran before PAUSE was cleared after the drain")
    case.problems += problems
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
    await case.control(queue, 0)
    await bench.wait()

    # Drain an aborting ring
    queue = 1
    stage = KvStage(case)
    tag = "drain during an abort"
    say(bench, f"{tag}: start at cycle {env.cycle}")
    seq = case.sequence(VICTIM_TOKENS)
    await stage.arm(queue, seq)
    jobs = [await case.job(queue, seq, f"{tag}: head job")]
    jobs += [await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job {number} behind it") for number in range(2)]
    await case.run_bystanders(tag, (0, 2, 3))
    await stage.enter(jobs[0])
    cycle = await case.control(queue, RING_CTRL_ABORT)
    for job in jobs:
        job.allowed = {Status.ABORTED}
    middle = await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job announced between the abort and the drain")
    await case.control(queue, RING_CTRL_DRAIN)
    status = await bench.host.ring_status(queue)
    say(bench, f"{tag}: abort at cycle {cycle}, STATUS 0x{status:x} after the drain request")
    if not status & RING_STATUS_DRAINING:
        case.problems.append(f"{tag}: ring {queue} STATUS 0x{status:x} right after the drain request")
    after = await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: job announced after the drain request")
    await env.cycles(HOLD_CYCLES)
    stage.release()
    tail = await case.wait_drained(queue)
    present = case.records_before(tail)
    problems = [f"{job.label} had no record when DRAINED[{queue}] was raised" for job in jobs + [middle] if job.key not in present]
    await bench.collect()
    await service_until(bench, lambda: all(job.record is not None for job in jobs), what=f"the records of {tag}")
    case.aborts.append((jobs, cycle))
    status = await bench.host.ring_status(queue)
    if status & (RING_STATUS_DRAINING | RING_STATUS_ABORTING) or not status & RING_STATUS_PAUSED:
        problems.append(f"{tag}: ring {queue} STATUS 0x{status:x} after DRAINED")
    await case.quiet()
    if after.record is not None or case.started(after):
        problems.append(f"{after.label} ran before PAUSE was cleared after the drain")
    case.problems += problems
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
    await case.control(queue, 0)
    await case.finish("abort and drain together")


@cocotb.test()
async def abort_with_records_waiting_for_ring_space(dut):
    case = await start_case(dut, 312, cring_log2=CRING_LOG2)
    env, bench = case.env, case.bench
    queue = 3

    # Fill the completion ring without taking records
    fillers = [await case.job(0, case.sequence(VICTIM_TOKENS), f"filler {number}") for number in range((1 << CRING_LOG2) - 1)]
    await env.apb.poll(REG_CRING_TAIL, 0xFFFF, len(fillers))
    say(bench, f"completion ring of {1 << CRING_LOG2} entries full at cycle {env.cycle}")

    # Finish a job-table's worth of jobs whose records cannot be written, with more queued behind them
    jobs = [await case.job(queue, case.sequence(VICTIM_TOKENS), f"ring {queue} job {number}") for number in range(JOB_TABLE_ENTRIES + 2)]
    other = await case.job(1, case.sequence(VICTIM_TOKENS), "ring 1 job with its record waiting")
    everyone = jobs + [other]
    await poll_until(bench, lambda: sum(case.footprint(job).writes_done() for job in everyone) >= JOB_TABLE_ENTRIES, every=64, what="a job-table's worth of finished jobs")
    await env.cycles(400)
    started = [job for job in everyone if case.started(job)]
    if len(started) != JOB_TABLE_ENTRIES:
        case.problems.append(f"{len(started)} jobs started with every record waiting for ring space, expected {JOB_TABLE_ENTRIES}")
    for job in jobs:
        job.allowed = {Status.ABORTED}
    cycle = await case.control(queue, RING_CTRL_ABORT)
    say(bench, f"ring {queue} aborted at cycle {cycle} with {sum(case.started(job) for job in jobs)} of {len(jobs)} jobs started and no room for records")

    # Take the records
    await env.cycles(HOLD_CYCLES)
    await bench.wait()
    case.aborts.append((jobs, cycle))

    # Drain a ring whose records cannot be written yet
    fillers = [await case.job(0, case.sequence(VICTIM_TOKENS), f"second filler {number}") for number in range((1 << CRING_LOG2) - 1)]
    await env.apb.poll(REG_CRING_TAIL, 0xFFFF, (bench.host.cring_head + len(fillers)) % bench.host.cring_size)
    draining = [await case.job(queue, case.sequence(VICTIM_TOKENS), f"drained ring {queue} job {number}") for number in range(3)]
    await poll_until(bench, lambda: all(case.footprint(job).writes_done() for job in draining), every=64, what="the outputs of the drained jobs")
    await case.control(queue, RING_CTRL_DRAIN)
    await env.cycles(HOLD_CYCLES)
    if await env.apb.read(REG_IRQ_STATUS) & (1 << (IRQ_DRAINED_SHIFT + queue)):
        case.problems.append(f"DRAINED[{queue}] raised while the drained jobs' records had no room in the completion ring")
    await bench.host.collect()
    bench.sync()
    tail = await case.wait_drained(queue)
    present = case.records_before(tail)
    for job in draining:
        if job.key not in present:
            case.problems.append(f"{job.label} had no record when DRAINED[{queue}] was raised")
    say(bench, f"ring {queue} drained with CRING_TAIL {tail} at cycle {env.cycle}")
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + queue))
    await case.control(queue, 0)
    await case.finish("abort and drain with records waiting for ring space")


@cocotb.test()
async def abort_of_invalidation_in_its_fence(dut):
    case = await start_case(dut, 318)
    env, bench = case.env, case.bench
    queue = 3

    # A job of ring 0 holds KV bursts of a sequence
    stage = KvStage(case)
    seq = case.sequence(VICTIM_TOKENS)
    await stage.arm(0, seq)
    reader = await case.job(0, seq, "ring 0 job with its KV bursts held")
    await stage.enter(reader)

    # An invalidation of that sequence on ring 3 must wait for them, with an attention job behind it
    invalidation = await bench.submit(queue, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence}")
    behind = await case.job(queue, case.sequence(VICTIM_TOKENS), "attention behind the invalidation")
    await case.run_bystanders("invalidation in its fence", (1, 2))
    deadline = env.cycle + 20_000
    while case.behind(invalidation, await case.head(queue)):
        assert env.cycle < deadline, f"{invalidation.label} not dispatched"
        await env.cycles(16)
    await case.control(queue, RING_CTRL_PAUSE)
    head = await case.head(queue)
    cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
    say(bench, f"ring {queue} aborted at cycle {cycle} with HEAD {head} and the invalidation waiting for its fence")
    invalidation.allowed = {Status.ABORTED}
    behind.allowed = {Status.ABORTED}
    await env.cycles(HOLD_CYCLES)
    if invalidation.record is not None:
        case.problems.append(f"{invalidation.label} completed while a burst it must wait for was held")
    stage.release()
    await service_until(bench, lambda: invalidation.record is not None and behind.record is not None, what="the records of ring 3")

    # The dispatched invalidation keeps its own status and its fence
    if invalidation.record.status != Status.SUCCESS:
        case.problems.append(f"{invalidation.label} was dispatched before the abort and completed {invalidation.record.status_name}")
    else:
        case.problems += FenceCheck(bench, invalidation).problems
    if not case.behind(behind, head):
        case.aborts.append(([behind], cycle))
    elif behind.record.status != Status.ABORTED:
        case.problems.append(f"{behind.label} was queued at the abort and completed {behind.record.status_name}")
    await case.control(queue, 0)
    await case.finish("abort of an invalidation in its fence")


def copy_traffic(bench, job):
    """Copy reads of the source frame and copy writes to the destination frame, from the job's submission on."""
    descriptor = job.descriptor
    start, end = frame_span(bench, descriptor.src_page)
    reads = bench.reads_of(start, end - start, ids={COPY_READ_ID})
    start, end = frame_span(bench, descriptor.dst_page)
    writes = bench.writes_of(start, end - start, ids={COPY_WRITE_ID})
    return [txn for txn in reads + writes if txn.issue_cycle >= job.submitted]


@cocotb.test()
async def abort_with_copy_compress_and_invalidate(dut):
    case = await start_case(dut, 310)
    env, bench = case.env, case.bench
    queue = 3

    for held in ("append", "copy"):
        tag = f"commands behind a held {held}"
        say(bench, f"{tag}: start at cycle {env.cycle}")
        source = case.sequence(SOURCE_TOKENS)
        commands = []

        # Hold the head: an append's B responses, or the copy's reads
        if held == "append":
            env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
            appender_seq = case.sequence(VICTIM_TOKENS)
            appender = await bench.submit(queue, bench.appending(appender_seq, 0, case.rng, 2, qtok=2), label=f"{tag}: appender")
            appender.seq = appender_seq
            appender.allowed = {Status.ABORTED}
        stage = Stage(case)
        if held == "copy":
            start, end = frame_span(bench, source.entries[0].page)
            stage.hold(start, end - start)
        k_lines, v_lines = entry_lines(source, 0)
        copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=source.entries[0].page, dst_page=bench.host.pages.alloc(), k_lines=k_lines, v_lines=v_lines)
        commands.append(await bench.submit(queue, copy, label=f"{tag}: copy"))
        compress = CompressDescriptor(tag=bench.host.take_tag(), slot=0, generation=bench.host.generations[0], src_page=source.entries[1].page, dst_page=bench.host.pages.alloc())
        commands.append(await bench.submit(queue, compress, label=f"{tag}: compress"))
        commands.append(await bench.submit(queue, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=source.sequence), label=f"{tag}: invalidate"))
        commands.append(await bench.submit(queue, CopyDescriptor(tag=bench.host.take_tag(), src_page=source.entries[2].page, dst_page=bench.host.pages.alloc(), k_lines=k_lines, v_lines=v_lines), label=f"{tag}: second copy"))
        tail_job = await case.job(queue, case.sequence(VICTIM_TOKENS), f"{tag}: attention behind the commands")
        await case.run_bystanders(tag)

        # Pause, so that HEAD tells what was dispatched, then abort
        if held == "append":
            await poll_until(bench, lambda: case.footprint(appender).appends, what="the append writes")
        else:
            await poll_until(bench, lambda: copy_traffic(bench, commands[0]), what="the first copy read")
        await env.cycles(200)
        await case.control(queue, RING_CTRL_PAUSE)
        head = await case.head(queue)
        cycle = await case.control(queue, RING_CTRL_PAUSE | RING_CTRL_ABORT)
        dispatched = [job for job in commands + [tail_job] if not case.behind(job, head)]
        say(bench, f"{tag}: abort at cycle {cycle} with HEAD {head}, dispatched {[job.label for job in dispatched]}")
        for job in commands + [tail_job]:
            job.allowed = {Status.ABORTED}
        if held == "copy" and commands[0] not in dispatched:
            case.problems.append(f"{commands[0].label} read its source but HEAD {head} says it was not dispatched")
        await env.cycles(HOLD_CYCLES)
        stage.release()
        env.mem.release_writes()
        await service_until(bench, lambda: all(job.record is not None for job in commands + [tail_job]), what=f"the records of {tag}")
        await case.quiet()

        # Dispatched commands finish, the others never start
        for job in commands:
            status = job.record.status
            say(bench, f"{job.label}: {'dispatched' if job in dispatched else 'queued'} at the abort, completed {job.record.status_name.lower()}")
            if job in dispatched and status != job.result.record.status:
                case.problems.append(f"{job.label} was dispatched before the abort and completed {job.record.status_name}")
            if job not in dispatched:
                if status != Status.ABORTED:
                    case.problems.append(f"{job.label} was queued at the abort and completed {job.record.status_name}")
                traffic = [] if isinstance(job.descriptor, InvalidateDescriptor) else copy_traffic(bench, job)
                if traffic:
                    case.problems.append(f"{job.label} was aborted without dispatch but moved data: {traffic[0]}")
        case.aborts.append(([appender, tail_job] if held == "append" else [tail_job], cycle))
        await case.control(queue, 0)
        await bench.wait()
    await case.finish("abort with copy, compress and invalidate commands")


# Weighted round-robin


OLD_WEIGHTS = (3, 1, 1, 1)
NEW_WEIGHTS = (1, 0, 2, 4)
WRR_JOBS = 32
WRR_TOKENS = 16
WRR_WARMUP = 6
WRR_TRANSITION = 12
WRR_ROUNDS = 2


def effective(weights):
    return [max(weight, 1) for weight in weights]


def share_problems(order, weights, what):
    """Dispatch counts of a window of whole rounds, and runs of one ring, against weighted round-robin."""
    weights = effective(weights)
    rounds = len(order) // sum(weights)
    counts = [order.count(queue) for queue in range(RING_COUNT)]
    problems = []
    for queue, weight in enumerate(weights):
        low, high = (rounds - 1) * weight, (rounds + 1) * weight
        if not low <= counts[queue] <= high:
            problems.append(f"{what}: ring {queue} (weight {weight}) took {counts[queue]} of {len(order)} dispatches, expected {low} to {high}")
    run = 1
    for position in range(1, len(order) + 1):
        if position < len(order) and order[position] == order[position - 1]:
            run += 1
            continue
        queue = order[position - 1]
        if run > weights[queue]:
            problems.append(f"{what}: ring {queue} (weight {weights[queue]}) took {run} dispatches in a row while every ring was backlogged")
        run = 1
    return counts, problems


@cocotb.test()
async def weights_rewritten_while_busy(dut):
    env, bench = await start_bench(dut, enable=False)
    rng = np.random.default_rng(311)
    config = SlotConfig(head_dim=64, group=8, page=16)
    await bench.program_slot(0, config)
    for queue in range(RING_COUNT):
        await bench.host.setup_ring(queue, 6, OLD_WEIGHTS[queue])

    # Run single-page jobs at the usual memory settings
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, WRR_TOKENS, rng)

    # Fill every ring, then enable
    jobs = []
    for queue in range(RING_COUNT):
        for number in range(WRR_JOBS):
            jobs.append(await bench.submit(queue, bench.attention(seq, 0, rng), label=f"ring {queue} job {number}"))
    await env.apb.write(REG_CTRL, 1)
    say(bench, f"{len(jobs)} jobs queued on four rings with weights {OLD_WEIGHTS}")

    def started_by(job, cycle):
        return any(txn.valid_cycle <= cycle + ABORT_SLACK for txn in bench.reads_of(job.descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID}))

    def started():
        return [job for job in jobs if bench.reads_of(job.descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID})]

    # Rewrite the weights with every ring backlogged
    old_window = WRR_ROUNDS * sum(effective(OLD_WEIGHTS))
    await poll_until(bench, lambda: len(started()) >= WRR_WARMUP + old_window + WRR_TRANSITION // 2, every=32, what=f"{old_window} dispatches")
    first = env.cycle
    for queue in range(RING_COUNT):
        await env.apb.write(ring_register(queue, RING_WEIGHT), NEW_WEIGHTS[queue])
    last = env.cycle
    say(bench, f"weights {NEW_WEIGHTS} written between cycles {first} and {last}, {len(started())} jobs started")

    # Abort every ring once the window after the rewrite is covered
    new_window = WRR_ROUNDS * sum(effective(NEW_WEIGHTS))
    count = len(started()) + WRR_TRANSITION + new_window + JOB_TABLE_ENTRIES
    await service_until(bench, lambda: len(started()) >= count, what=f"{count} dispatches")
    for job in jobs:
        job.allowed = {Status.ABORTED}
    for queue in range(RING_COUNT):
        await env.apb.write(ring_register(queue, RING_CTRL), RING_CTRL_ABORT)
    aborted = env.cycle
    waiting = [job for job in jobs if not started_by(job, aborted)]
    say(bench, f"every ring aborted at cycle {aborted} with {len(waiting)} jobs not started")
    await bench.wait()
    case = RingCase(env, bench, config, rng)
    for job in waiting:
        outputs = bench.writes_of(job.descriptor.out_addr, LINE_BYTES, ids={OUTPUT_WRITE_ID})
        if job.record.status != Status.ABORTED or started_by(job, 1 << 62) or outputs:
            case.problems.append(f"{job.label} had not started at the abort and completed {job.record.status_name}, with {len(outputs)} output writes")

    # Order of dispatch from the Q reads, which leave in dispatch order on one in-order ID
    def q_cycle(job):
        return min(txn.issue_cycle for txn in bench.reads_of(job.descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID}))

    ordered = sorted([job for job in jobs if job not in waiting], key=q_cycle)
    before = [job.queue for job in ordered if q_cycle(job) < first][WRR_WARMUP : WRR_WARMUP + old_window]
    after = [job.queue for job in ordered if q_cycle(job) > last][WRR_TRANSITION : WRR_TRANSITION + WRR_ROUNDS * sum(effective(NEW_WEIGHTS))]
    say(bench, f"dispatch order before the rewrite: {''.join(map(str, before))}")
    say(bench, f"dispatch order after the rewrite: {''.join(map(str, after))}")
    problems = case.problems
    for queue in range(RING_COUNT):
        indices = [job.index for job in ordered if job.queue == queue]
        if indices != sorted(indices):
            problems.append(f"ring {queue} dispatched out of ring order: {indices}")
    counts, found = share_problems(before, OLD_WEIGHTS, "before the rewrite")
    problems += found
    say(bench, f"before the rewrite: {counts} of {len(before)} for weights {OLD_WEIGHTS}")
    counts, found = share_problems(after, NEW_WEIGHTS, "after the rewrite")
    problems += found
    say(bench, f"after the rewrite: {counts} of {len(after)} for weights {NEW_WEIGHTS}")
    await case.finish("weights rewritten while busy")


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_ring_control(config, case):
    run_cocotb("test_ring_control", config, testcase=case)
