"""Fence, migration and bus-log helpers"""

import numpy as np

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, KV_READ_IDS, OUTPUT_WRITE_ID, POISON, RECORD_WRITE_ID, Bench
from sk_tb.env import TopEnv
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    LINE_BYTES,
    RECORD_BYTES,
    REG_FENCE_LAST,
    REG_FENCE_MAX,
    CopyDescriptor,
    InvalidateDescriptor,
    PageFormat,
    SlotConfig,
    Status,
    frame_shift_for,
)
from sk_tb.runner import plusarg_int

WIDEST = SlotConfig(head_dim=256, page=64)
DOORBELL_SLACK = 4


def max_head_dim():
    return plusarg_int("sk_max_head_dim", 256)


def head_dim_for_build(wanted):
    return min(wanted, max_head_dim())


class TrackedBench(Bench):
    """Bench that notes the cycle at which the host read each record."""

    def observe(self, records):
        for record in records:
            job = self.jobs.get((record.queue, record.ring_index, record.tag))
            if job is not None and getattr(job, "seen_cycle", None) is None:
                job.seen_cycle = self.env.cycle
        super().observe(records)


async def start_bench(dut, frame_configs=(WIDEST,), read_config=None, write_config=None, enable=True, **env_args):
    env = await TopEnv(dut, read_config=read_config, write_config=write_config, **env_args).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for(list(frame_configs)))
    await bench.setup(enable=enable)
    return env, bench


async def service_until(bench, condition, step=None, timeout_cycles=400_000, what="the condition"):
    """Service interrupts and records, calling step after each round, until condition() holds."""
    deadline = bench.env.cycle + timeout_cycles
    while not condition():
        if bench.env.cycle > deadline:
            open_jobs = [job.label for job in bench.open_jobs()][:6]
            raise AssertionError(f"{what} not reached within {timeout_cycles} cycles, open jobs {open_jobs} ({bench.env.describe()})")
        try:
            await bench.env.wait_irq(1_000)
        except AssertionError:
            pass
        await bench.collect()
        if step is not None:
            await step()


async def poll_until(bench, condition, every=8, timeout_cycles=100_000, what="the condition"):
    """Check a bus-log condition every few cycles, without touching the registers."""
    deadline = bench.env.cycle + timeout_cycles
    while not condition():
        assert bench.env.cycle < deadline, f"{what} not seen within {timeout_cycles} cycles"
        await bench.env.cycles(every)


# Frames


def frame_span(bench, frame):
    start = bench.host.pages.frame_address(frame)
    return start, start + (1 << bench.host.pages.frame_shift)


def poison_frame(bench, frame):
    """Fill a frame with NaN and infinity patterns in bus and model memory."""
    start, end = frame_span(bench, frame)
    bench.host.memory.write_array(start, np.resize(POISON, (end - start) // 2))


def plane_lines(seq):
    return seq.config.plane_bytes() // LINE_BYTES


def entry_lines(seq, block):
    """Lines of each plane that a copy of this block must move."""
    entry = seq.entries[block]
    if entry.format == PageFormat.COMPRESSED:
        return entry.k_lines, entry.v_lines
    return plane_lines(seq), plane_lines(seq)


# Bus log


def traffic(bench, start, end, ids=None, ports=None):
    """Logged transactions on any port that touch [start, end)."""
    found = []
    for port in ports or bench.env.mem.ports:
        found += port.transactions(start, end, ids=ids)
    return found


def kv_reads_of_frame(bench, frame, after=0):
    start, end = frame_span(bench, frame)
    return [txn for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS) if txn.issue_cycle >= after]


def kv_transactions(bench):
    """Transactions that use a translation: KV reads and append writes."""
    reads = [txn for port in (bench.env.mem.r0, bench.env.mem.r1) for txn in port.log if txn.id in KV_READ_IDS]
    return reads + [txn for txn in bench.env.mem.w.log if txn.id == APPEND_WRITE_ID]


def record_write(bench, job):
    """The write of a job's record: the last record write to its slot before the host read it."""
    assert job.record is not None, f"{job.label} has no record"
    address = bench.host.cring_base + RECORD_BYTES * job.record.slot_index
    seen = getattr(job, "seen_cycle", None) or bench.env.cycle
    writes = [txn for txn in bench.env.mem.w.transactions(address, address + RECORD_BYTES, ids={RECORD_WRITE_ID}) if txn.done_cycle is not None and txn.done_cycle <= seen]
    assert writes, f"{job.label}: no record write to 0x{address:x} in the bus log"
    return max(writes, key=lambda txn: txn.done_cycle)


# Abort status

JOB_WRITE_IDS = {"output": OUTPUT_WRITE_ID, "lse": OUTPUT_WRITE_ID, "append": APPEND_WRITE_ID}


def job_writes(bench, job):
    """Output, LSE and append bursts that carry the model's writes of a job, issued from its doorbell on."""
    found = []
    for write in job.result.writes:
        if write.kind in JOB_WRITE_IDS:
            found += [txn for txn in bench.writes_of(write.address, write.length, ids={JOB_WRITE_IDS[write.kind]}) if txn.issue_cycle >= job.submitted and txn not in found]
    return found


def abort_statuses(bench, job, edge, writes=None):
    """Statuses the model allows for a job whose ring was aborted, and the edges from its last write response to the abort.

    edge is env.cycle read as soon as the APB write of the abort returns, which
    is the number of the edge that ended the transfer. A B handshake logged at
    done_cycle takes effect at edge done_cycle + 1 on the same count. The
    distance is None when a write of the model's outputs, LSE or new rows was
    not issued or not answered by that edge.
    """
    writes = job_writes(bench, job) if writes is None else writes
    wanted = set()
    for write in job.result.writes:
        if write.kind in JOB_WRITE_IDS:
            wanted |= set(range(write.address // LINE_BYTES, -(-write.end // LINE_BYTES)))
    issued = {txn.addr // LINE_BYTES + beat for txn in writes for beat in range(txn.length)}
    since = None
    if writes and wanted <= issued and all(txn.done_cycle is not None and txn.done_cycle + 1 <= edge for txn in writes):
        since = edge - max(txn.done_cycle + 1 for txn in writes)
    return set(bench.engine.after_abort(job.result, since).statuses), since


def descriptor_reads(bench, job):
    """Reads of the job's ring slot from its doorbell on."""
    address = bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index
    return [txn for txn in bench.reads_of(address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= job.submitted - DOORBELL_SLACK]


def reads_while_disabled(bench, jobs, edge):
    """Problems for descriptor reads offered at or before edge, the edge that ended a CTRL write setting ENABLE or an abort."""
    problems = []
    for job in jobs:
        early = [txn for txn in descriptor_reads(bench, job) if txn.valid_cycle <= edge]
        if early:
            problems.append(f"{job.label}: descriptor read offered at cycle {early[0].valid_cycle} with ENABLE clear, before edge {edge}")
    return problems


def descriptor_arrival(bench, job):
    """Earliest cycle at which the job's descriptor beat can have reached the engine, and the read that carried it.

    The first read of the ring slot after the doorbell is taken, because the
    slot is read again for the descriptor placed there after the ring wraps.
    """
    address = bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index
    reads = [txn for txn in descriptor_reads(bench, job) if txn.first_cycle is not None]
    assert reads, f"{job.label}: no read of its descriptor at 0x{address:x} in the bus log"
    read = min(reads, key=lambda txn: txn.issue_cycle)
    return read.first_cycle + (address - (read.addr & ~(LINE_BYTES - 1))) // LINE_BYTES, read


class FenceCheck:
    """Bus-log view of one completed invalidation."""

    def __init__(self, bench, job):
        self.job = job
        write = record_write(bench, job)
        self.record_issue = write.issue_cycle
        self.record_done = write.done_cycle
        self.start, self.descriptor_read = descriptor_arrival(bench, job)
        self.window = self.record_issue - self.start
        self.problems = []

        # Require old bursts to end before the record
        for txn in kv_transactions(bench):
            if txn.issue_cycle <= self.start and (txn.done_cycle is None or txn.done_cycle >= self.record_issue):
                self.problems.append(f"{txn} was issued before {job.label} (descriptor at cycle {self.start}) and ended after its record write at cycle {self.record_issue}")

    def check_frames(self, bench, frames):
        """No transaction touches a freed frame once the record is issued."""
        problems = []
        for frame in frames:
            start, end = frame_span(bench, frame)
            for txn in traffic(bench, start, end):
                if txn.done_cycle is None or txn.done_cycle >= self.record_issue:
                    problems.append(f"{txn} touches frame {frame}, freed after {self.job.label}, whose record was issued at cycle {self.record_issue} with B at {self.record_done}")
        return problems


def assert_no_problems(bench, problems, what):
    for line in problems[:12]:
        bench.log.error("%s", line)
    assert not problems, f"{what}: {len(problems)} problems, first: {problems[0]}"


def final_check(bench, problems, what, memory=True):
    """Report the test's own problems together with the model comparison, so that neither hides the other."""
    for line in problems[:12]:
        bench.log.error("%s", line)
    try:
        bench.check(memory=memory)
    except AssertionError as error:
        first = str(error).splitlines()[0]
        raise AssertionError(f"{what}: model comparison failed ({first}), and {len(problems)} further problems") from None
    assert not problems, f"{what}: {len(problems)} problems, first: {problems[0]}"


async def fence_counters(bench):
    return await bench.env.apb.read(REG_FENCE_LAST), await bench.env.apb.read(REG_FENCE_MAX)


# Host procedures


class Migration:
    """Move one block to a new frame by the host procedure, one step per record.

    The steps are: copy to the new frame and wait for the record, rewrite the
    entry, invalidate and wait for that record, then free the old frame. A
    freed frame is poisoned and never handed out again, so that any later
    access to it shows in the results and in the bus log.
    """

    def __init__(self, bench, seq, block, queue, every=False, on_done=None):
        self.bench = bench
        self.seq = seq
        self.block = block
        self.queue = queue
        self.every = every
        self.on_done = on_done
        self.old = seq.entries[block].page
        self.new = None
        self.copy = None
        self.invalidate = None
        self.step = "idle"
        self.fence = None

    @property
    def done(self):
        return self.step == "done"

    def describe(self):
        return f"sequence {self.seq.sequence} block {self.block}"

    async def start(self):
        self.new = self.bench.host.pages.alloc()
        k_lines, v_lines = entry_lines(self.seq, self.block)
        descriptor = CopyDescriptor(tag=self.bench.host.take_tag(), src_page=self.old, dst_page=self.new, k_lines=k_lines, v_lines=v_lines)
        self.copy = await self.bench.submit(self.queue, descriptor, label=f"copy of {self.describe()} from frame {self.old} to {self.new}")
        self.step = "copy"

    async def advance(self):
        """Take the next step once the pending record is in, and return True when the migration is done."""
        if self.step == "copy" and self.copy.record is not None:
            if self.copy.record.status != Status.SUCCESS:
                raise AssertionError(f"{self.copy.label}: {self.copy.record.status_name}, the migration cannot go on")

            # Rewrite the entry, then invalidate
            self.seq.entries[self.block].page = self.new
            self.bench.host.write_entry(self.seq, self.block)
            descriptor = InvalidateDescriptor(tag=self.bench.host.take_tag(), sequence=None if self.every else self.seq.sequence)
            what = "all" if self.every else f"sequence {self.seq.sequence}"
            self.invalidate = await self.bench.submit(self.queue, descriptor, label=f"invalidate {what} after moving {self.describe()}")
            self.step = "invalidate"
        elif self.step == "invalidate" and self.invalidate.record is not None:
            if self.invalidate.record.status != Status.SUCCESS:
                raise AssertionError(f"{self.invalidate.label}: {self.invalidate.record.status_name}")

            # Free the old frame only now
            self.fence = FenceCheck(self.bench, self.invalidate)
            poison_frame(self.bench, self.old)
            self.step = "done"
            if self.on_done is not None:
                await self.on_done(self)
        return self.done

    def problems(self):
        """Fence problems of the invalidation and every access to the old frame after it."""
        if self.fence is None:
            return [f"migration of {self.describe()} did not finish"]
        return self.fence.problems + self.fence.check_frames(self.bench, [self.old])


class MigrationQueue:
    """Runs migrations with a bound on how many are under way at once."""

    def __init__(self, migrations, concurrent=1):
        self.pending = list(migrations)
        self.active = []
        self.finished = []
        self.concurrent = concurrent

    @property
    def done(self):
        return not self.pending and not self.active

    async def step(self):
        for migration in list(self.active):
            if await migration.advance():
                self.active.remove(migration)
                self.finished.append(migration)
        while self.pending and len(self.active) < self.concurrent:
            migration = self.pending.pop(0)
            await migration.start()
            self.active.append(migration)

    def problems(self):
        return [line for migration in self.finished for line in migration.problems()]
