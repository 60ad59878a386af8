"""Host, transaction-level model and job checks together."""

import logging
from dataclasses import dataclass, field

import numpy as np
from sk_model import BuildParams, Engine, EngineState, compare_job, compare_memories
from sk_model import SlotConfig as ModelSlot
from sk_model import SparseMemory as ModelMemory

from .axi_mem import SparseMemory
from .host import (
    DESCRIPTOR_BYTES,
    SLOT_CFG,
    SLOT_K_INV_SCALE,
    SLOT_K_SCALE,
    SLOT_SCORE_SCALE,
    SLOT_V_INV_SCALE,
    SLOT_V_SCALE,
    SLOT_WINDOW,
    Host,
    RawDescriptor,
    Status,
    to_bf16_bits,
)
from .runner import plusarg_int

KV_READ_IDS = frozenset(range(14))
CONTROL_READ_ID = 14
COPY_READ_ID = 15
OUTPUT_WRITE_ID = 0
RECORD_WRITE_ID = 1
APPEND_WRITE_ID = 2
COPY_WRITE_ID = 3

# BF16 patterns for rows that no job may use: NaNs, infinities and the largest finite values
POISON = np.array([0x7FC0, 0xFFC1, 0x7F80, 0xFF80, 0x7F81, 0x7F7F, 0xFF7F, 0x7FFF], dtype=np.uint16)


class TeeMemory(SparseMemory):
    """Host writes go to the bus memory and to the model's memory; reads come from the bus memory."""

    def __init__(self, bus, model):
        super().__init__(bus.fill)
        self.bus = bus
        self.model = model

    def read(self, address, length):
        return self.bus.read(address, length)

    def write(self, address, data):
        self.bus.write(address, data)
        self.model.write(address, data)

    def read_beat(self, address):
        return self.bus.read_beat(address)

    def write_beat(self, address, data, strobe=(1 << 64) - 1):
        raise TypeError("the host writes whole structures, never beats")


def build_params():
    """Build parameters of the simulated design, from the runner's plusargs."""
    return BuildParams(
        lanes=plusarg_int("sk_lanes", 512),
        max_head_dim=plusarg_int("sk_max_head_dim", 256),
        max_bursts=plusarg_int("sk_max_bursts", 8),
        btc_entries=plusarg_int("sk_btc_entries", 256),
    )


def model_slot(config):
    """The model's slot words for a testbench slot configuration."""
    words = config.registers()
    return ModelSlot(
        cfg=words[SLOT_CFG],
        window=words[SLOT_WINDOW],
        score_scale=words[SLOT_SCORE_SCALE],
        k_scale=words[SLOT_K_SCALE],
        v_scale=words[SLOT_V_SCALE],
        k_inv_scale=words[SLOT_K_INV_SCALE],
        v_inv_scale=words[SLOT_V_INV_SCALE],
    )


@dataclass
class Job:
    queue: int
    index: int
    descriptor: object
    label: str
    submitted: int
    result: object = None
    record: object = None
    problems: list = field(default_factory=list)
    allowed: set = field(default_factory=set)
    record_tag: int | None = None

    @property
    def tag(self):
        return self.descriptor.tag

    @property
    def key(self):
        return (self.queue, self.index, self.tag if self.record_tag is None else self.record_tag)


class Bench:
    """Drives jobs through the host and checks every record and write bit for bit against the model.

    The model runs each descriptor when it is submitted, in submission order,
    on its own copy of every host write. Tests that change a slot under a
    queued job submit with model=False and call run_model at the dispatch
    point they mean.
    """

    def __init__(self, env, name="bench", **host_args):
        self.env = env
        self.log = logging.getLogger(f"sk_tb.{name}")
        self.log.setLevel(logging.INFO)
        self.model_memory = ModelMemory()
        self.host = Host(env, **host_args)
        self.host.memory = TeeMemory(env.memory, self.model_memory)
        self.build = build_params()
        self.engine = Engine(self.model_memory, EngineState(build=self.build))
        self.jobs = {}
        self.errors = []
        self.matched = 0
        self.seen = 0
        self.record_hooks = []

    @property
    def memory(self):
        return self.env.memory

    # Setup

    async def setup(self, **setup_args):
        await self.host.setup(**setup_args)
        self.engine.state.kv_base = self.host.pages.kv_base
        self.engine.state.frame_shift = self.host.pages.frame_shift

    async def program_slot(self, slot, config):
        generation = await self.host.program_slot(slot, config)
        expected = self.engine.commit(slot, model_slot(config))
        if generation != expected:
            raise AssertionError(f"slot {slot} GENERATION reads {generation} after a commit, expected {expected}")
        return generation

    # Job buffers

    def query(self, rng, slot, qtok, scale=1.0):
        config = self.host.slots[slot]
        return to_bf16_bits(rng.standard_normal((config.group * qtok, config.head_dim)) * scale)

    def new_rows(self, seq, count, rng, scale=1.0):
        """K and V rows for a job that appends count rows at the end of seq, with their pages allocated."""
        shape = (count, seq.config.head_dim)
        k_bits = to_bf16_bits(rng.standard_normal(shape) * scale)
        v_bits = to_bf16_bits(rng.standard_normal(shape) * scale)
        self.host.reserve(seq, count)
        self.host.record_append(seq, k_bits, v_bits)
        return k_bits, v_bits

    def poison_rows(self, seq, first, last):
        """Write NaN and infinity patterns into rows first..last-1 of the pages of seq, outside the host view."""
        head_dim = seq.config.head_dim
        for position in range(first, last):
            pattern = np.resize(np.roll(POISON, position), head_dim)
            if seq.config.fp8:
                pattern = np.resize(np.array([0x7F, 0xFF, 0x7E, 0xFE], dtype=np.uint8), head_dim)
            for plane in (0, 1):
                self.host.memory.write_array(seq.row_address(self.host.pages, position, plane), pattern)

    def poison_frame(self, frame):
        """Fill a whole frame with NaN and infinity patterns, for a frame no job may read any more."""
        size = 1 << self.host.pages.frame_shift
        self.host.memory.write_array(self.host.pages.frame_address(frame), np.resize(POISON, size // 2))

    def attention(self, seq, slot, rng, qtok=1, start=0, end=None, qpos0=None, new=None, q_scale=1.0):
        """Descriptor of one attention job; new is the (K, V) pair from new_rows."""
        end = seq.length if end is None else end
        qpos0 = end - qtok if qpos0 is None else qpos0
        q_bits = self.query(rng, slot, qtok, q_scale)
        new_k, new_v = new if new is not None else (None, None)
        return self.host.attention_job(seq, slot, q_bits, start, end, qpos0, new_k, new_v)

    def appending(self, seq, slot, rng, count, qtok=None, start=0):
        """A job that appends count rows at the end of seq and attends from them; the rows hold poison until written."""
        qpos0 = seq.length
        new = self.new_rows(seq, count, rng)
        self.poison_rows(seq, qpos0, qpos0 + count)
        qtok = count if qtok is None else qtok
        return self.attention(seq, slot, rng, qtok=qtok, start=start, end=seq.length, qpos0=qpos0, new=new)

    # Submission

    async def submit(self, queue, descriptor, label="", model=True, doorbell=True, record_tag=None):
        index = await self.host.submit(queue, descriptor, ring_doorbell=doorbell)
        self.sync()
        job = Job(queue, index, descriptor, label or f"tag {descriptor.tag}", self.env.cycle, record_tag=record_tag)
        if job.key in self.jobs and self.jobs[job.key].record is None:
            raise AssertionError(f"{job.label}: queue {queue} index {index} tag {job.tag} is still open")
        self.jobs[job.key] = job
        if model:
            self.run_model(job)
        self.log.info("submitted %s on queue %d at index %d (cycle %d)", job.label, queue, index, self.env.cycle)
        return job

    def place(self, queue, descriptor, label="", model=True):
        """Write a descriptor into its ring without a doorbell."""
        index = self.host.place(queue, descriptor)
        job = Job(queue, index, descriptor, label or f"tag {descriptor.tag}", self.env.cycle)
        self.jobs[job.key] = job
        if model:
            self.run_model(job)
        return job

    async def dispatched(self, job):
        """True once the ring's HEAD has passed the job."""
        head = await self.host.refresh_head(job.queue)
        size = self.host.ring_size[job.queue]
        return (job.index - head) % size >= (self.host.tails[job.queue] - head) % size

    async def wait_dispatched(self, job, timeout_cycles=100_000):
        deadline = self.env.cycle + timeout_cycles
        while not await self.dispatched(job):
            if self.env.cycle > deadline:
                raise AssertionError(f"{job.label} not dispatched within {timeout_cycles} cycles")
            await self.env.cycles(16)
        self.log.info("%s dispatched by cycle %d", job.label, self.env.cycle)

    def run_model(self, job):
        job.result = self.engine.run(job.descriptor.encode(), queue=job.queue, ring_index=job.index)
        self.log.info("model: %s gives %s", job.label, Status(job.result.record.status).name.lower())
        return job.result

    def expect_status(self, job, status):
        """Check that the model agrees with the status a test means to provoke."""
        if job.result.record.status != status:
            raise AssertionError(f"{job.label}: the model gives status {job.result.record.status}, the test means {int(status)}")

    # Records

    def observe(self, records):
        for record in records:
            job = self.jobs.get((record.queue, record.ring_index, record.tag))
            if job is None:
                self.error(f"unexpected {record}")
                continue
            if job.record is not None:
                self.error(f"{job.label} completed twice: {record} after {job.record}")
                continue
            job.record = record
            for hook in self.record_hooks:
                hook(job, record)
            if job.result is None:
                self.error(f"{job.label}: record {record} before the model ran it")
                continue
            if record.status in job.allowed and record.status != job.result.record.status:
                self.matched += 1
                self.log.info("%s: %s, which the test allows (%s)", job.label, record.status_name.lower(), record)
                continue
            job.problems = compare_job(self.memory, job.result, record)
            if record.reserved:
                job.problems.append(f"reserved words 0x{record.reserved:x}")
            if job.problems:
                self.error(f"{job.label}: {job.problems[0]}", job.problems[1:])
            else:
                self.matched += 1
                self.log.info("%s: %s matches the model (%s)", job.label, record.status_name.lower(), record)

    def open_jobs(self):
        return [job for job in self.jobs.values() if job.record is None]

    def sync(self):
        """Check every record the host has read so far, also those read while it waited for ring space."""
        records = self.host.records[self.seen :]
        self.seen = len(self.host.records)
        self.observe(records)
        return records

    async def collect(self):
        await self.host.service()
        return self.sync()

    async def wait(self, timeout_cycles=400_000, jobs=None):
        """Service interrupts until every job (or every job of jobs) has its record."""
        waiting = list(self.jobs.values()) if jobs is None else list(jobs)
        deadline = self.env.cycle + timeout_cycles
        while any(job.record is None for job in waiting):
            remaining = deadline - self.env.cycle
            if remaining <= 0:
                missing = [job.label for job in waiting if job.record is None]
                raise AssertionError(f"{len(missing)} jobs without a record after {timeout_cycles} cycles: {missing[:6]} ({self.env.describe()})")
            try:
                await self.env.wait_irq(min(remaining, 5_000))
            except AssertionError:
                pass
            await self.collect()
        return waiting

    def error(self, message, details=()):
        self.log.error("%s", message)
        for line in details:
            self.log.error("  %s", line)
        self.errors.append(message)

    def check(self, memory=True):
        """Fail on any mismatch, unexpected record or job without a record, then compare the whole memory.

        Pass memory=False when another host shares the bus memory.
        """
        missing = self.open_jobs()
        self.log.info("%d jobs matched the model, %d errors, %d without a record", self.matched, len(self.errors), len(missing))
        if self.errors or missing:
            lines = self.errors[:8] + [f"no record for {job.label}" for job in missing[:8]]
            raise AssertionError("\n".join(lines))
        if memory:
            self.check_memory()

    def check_memory(self, ignore=()):
        """Compare the whole bus memory with the model's, outside the completion ring and unspecified ranges."""
        ranges = [(self.host.cring_base, self.host.cring_base + 32 * self.host.cring_size), *ignore]
        for job in self.jobs.values():
            if job.result is None:
                continue
            ranges += [(access.address, access.end) for access in job.result.unspecified]
            if job.record is not None and job.record.status != job.result.record.status:
                ranges += [(write.address, write.end) for write in job.result.writes]
        lines = compare_memories(self.memory, self.model_memory, ranges)
        for line in lines:
            self.log.error("%s", line)
        assert not lines, f"bus memory differs from the model's: {lines[0]}"
        self.log.info("bus memory matches the model's outside %d ignored ranges", len(ranges))

    # Bus observations

    def reads_of(self, start, length, ids=None, ports=None):
        """Read bursts on either read port that touch [start, start + length)."""
        found = []
        for port in ports or (self.env.mem.r0, self.env.mem.r1):
            found += port.transactions(start, start + length, ids=ids)
        return found

    def writes_of(self, start, length, ids=None):
        return self.env.mem.w.transactions(start, start + length, ids=ids)

    def append_writes(self, seq, first, count):
        """Append write bursts that carry rows first..first+count-1 of seq, K and V planes."""
        found = []
        row_bytes = seq.config.head_dim * (1 if seq.config.fp8 else 2)
        for position in range(first, first + count):
            for plane in (0, 1):
                address = seq.row_address(self.host.pages, position, plane)
                found += [txn for txn in self.writes_of(address, row_bytes, ids={APPEND_WRITE_ID}) if txn not in found]
        return found

    def query_read(self, job):
        reads = self.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID})
        assert reads, f"{job.label}: no Q read seen"
        return reads[0]

    def check_after(self, job, writes, what):
        """The job read its Q, so it had been dispatched, only after every write in writes had its response."""
        assert writes, f"no append writes seen before {job.label}"
        pending = [txn for txn in writes if txn.done_cycle is None]
        assert not pending, f"{len(pending)} append writes of {what} without a response"
        last_b = max(txn.done_cycle for txn in writes)
        first_read = self.query_read(job).issue_cycle
        self.log.info("%s: Q read at cycle %d, last append B of %s at cycle %d", job.label, first_read, what, last_b)
        assert first_read > last_b, f"{job.label} read its Q at cycle {first_read}, before the B of {what} at cycle {last_b}"


def targets_apply(build):
    """True on the default build, the one the requirements' throughput targets are stated for."""
    return build == BuildParams()


def raw_descriptor(opcode, tag, words=()):
    """Descriptor bytes with the opcode in word 0, the tag in word 1 and further words after them."""
    data = bytearray(DESCRIPTOR_BYTES)
    data[0:4] = opcode.to_bytes(4, "little")
    data[4:8] = tag.to_bytes(4, "little")
    for index, word in enumerate(words, start=2):
        data[4 * index : 4 * index + 4] = (word & 0xFFFFFFFF).to_bytes(4, "little")
    return RawDescriptor(bytes(data), tag=tag)


def figure(log, text):
    """Print one measured figure on its own line for collection."""
    line = f"FIGURE: {text}"
    print(line, flush=True)
    log.info("%s", line)
    return line

