"""Constrained-random job mix."""

import logging
import os
import random
from collections import Counter
from dataclasses import dataclass, field, replace

import numpy as np
from sk_model import EngineState, TranslationTracker, compress_page, register_map

import cocotb

from .axi_mem import ReadPortConfig, WritePortConfig
from .bench import APPEND_WRITE_ID, CONTROL_READ_ID, COPY_READ_ID, COPY_WRITE_ID, KV_READ_IDS, OUTPUT_WRITE_ID, RECORD_WRITE_ID, Bench, build_params, model_slot
from .coverage import BINS
from .env import TopEnv
from .host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    IRQ_DRAINED_SHIFT,
    LINE_BYTES,
    MAX_NEW_ROWS,
    MAX_ROWS,
    RECORD_BYTES,
    RING_COUNT,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_STATUS,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_PAUSED,
    RING_TAIL,
    RING_WEIGHT,
    SLOT_COMMIT,
    SLOT_COUNT,
    SLOT_GENERATION,
    AttentionDescriptor,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_CYCLES,
    REG_STATUS,
    CompletionRecord,
    PageFormat,
    SlotConfig,
    Status,
    frame_shift_for,
    ring_register,
    slot_register,
)
from .runner import plusarg_int

HEAD_DIMS = (64, 128, 256)
PAGE_SIZES = (16, 32, 64)
MAX_QUERY_TOKENS = 16
GROUPS = (1, 2, 4, 8, 16)
RING_LOG2 = (3, 4, 5)
CRING_LOG2 = (3, 4)
SETTLE_CYCLES = 8
MAX_CONTEXT = 160
LINE_ENTRIES = 8

# A job that a reset took away gets a record of this status in the testbench, never from the block
LOST = 0xFF

# Cycles allowed at each end of the record's cycle count, for where the block starts and stops counting
CYCLES_SLACK = 2

# Steps per seed on each build, sized for about two minutes of simulation in CI
DEFAULT_STEPS = 60
SMALL_BUILD_STEPS = 30

ACTIONS = {
    "attention": 46,
    "copy": 4,
    "compress": 3,
    "migrate": 5,
    "migrate_tail": 3,
    "invalidate": 3,
    "slot_rewrite": 4,
    "pause": 4,
    "drain": 3,
    "abort": 4,
    "enable": 3,
    "fault": 10,
    "memory": 5,
    "idle": 14,
}

FAULTS = {
    "q read": 3,
    "new rows read": 3,
    "descriptor read": 3,
    "kv read": 3,
    "output write": 2,
    "lse write": 2,
    "append write": 3,
    "copy read": 2,
    "copy write": 2,
    "record write": 3,
    "table line after invalidation": 3,
}

# Phases that run once per seed, each at a random step
PHASES = ("reset", "fill completions", "abort replay", "table line fault")

# Slot commits, ring control and bus errors at high rates, with the memory changing under the run
HOSTILE_ACTIONS = {
    "attention": 30,
    "copy": 3,
    "compress": 2,
    "migrate": 7,
    "migrate_tail": 4,
    "invalidate": 6,
    "slot_rewrite": 2,
    "slot_commit": 9,
    "pause": 4,
    "drain": 4,
    "abort": 5,
    "control_burst": 8,
    "enable": 4,
    "fault": 16,
    "memory": 3,
    "idle": 3,
}

# Every client, most of them failing on one random beat of a burst
HOSTILE_FAULTS = {
    "q read": 1,
    "q read beat": 2,
    "new rows read beat": 3,
    "descriptor read": 2,
    "kv read": 1,
    "kv read beat": 4,
    "output write beat": 2,
    "lse write beat": 2,
    "append write beat": 3,
    "copy read beat": 2,
    "copy write beat": 2,
    "record write": 3,
    "table line after invalidation": 2,
}


@dataclass(frozen=True)
class Profile:
    name: str
    actions: dict
    faults: dict
    steps: int
    small_steps: int
    memory_churn: tuple | None = None
    gaps: tuple = ()
    disabled_control: bool = False


PROFILES = {
    "default": Profile("default", ACTIONS, FAULTS, DEFAULT_STEPS, SMALL_BUILD_STEPS),
    "hostile": Profile("hostile", HOSTILE_ACTIONS, HOSTILE_FAULTS, 60, 30, memory_churn=(200, 6000), gaps=(0, 5, 20, 60, 150, 400), disabled_control=True),
}


def mix_seed():
    """Seed of the run: SK_MIX_SEED in the environment, else the +sk_seed plusarg."""
    text = os.environ.get("SK_MIX_SEED")
    return int(text) if text else plusarg_int("sk_seed", 1)


def mix_profile():
    """Profile of the run: SK_MIX_PROFILE in the environment, else the +sk_mix_profile plusarg."""
    name = os.environ.get("SK_MIX_PROFILE") or cocotb.plusargs.get("sk_mix_profile", "default")
    if name not in PROFILES:
        raise ValueError(f"mix profile {name} is not one of {sorted(PROFILES)}")
    return PROFILES[name]


def mix_steps(build, profile=PROFILES["default"]):
    text = os.environ.get("SK_MIX_STEPS")
    if text:
        return int(text)
    return plusarg_int("sk_mix_steps", profile.small_steps if build.lanes <= 64 else profile.steps)


@dataclass(frozen=True)
class Layout:
    head_dim: int
    page: int
    fp8: bool

    def __str__(self):
        return f"D={self.head_dim} P={self.page} {'FP8' if self.fp8 else 'BF16'}"


@dataclass
class Stream:
    """One sequence on its home ring, with what holds its jobs back."""

    seq: object
    ring: int
    layout: Layout
    error_blocks: set = field(default_factory=set)
    faults: dict = field(default_factory=dict)
    holds: set = field(default_factory=set)
    repairs: list = field(default_factory=list)
    jobs: list = field(default_factory=list)
    repaired: set = field(default_factory=set)
    replays: list = field(default_factory=list)
    migrating: bool = False

    @property
    def ready(self):
        return not self.holds and not self.repairs

    @property
    def clean(self):
        return self.ready and not self.error_blocks and not self.faults

    @property
    def movable(self):
        return self.clean and not self.migrating

    def touches(self, descriptor, blocks):
        """True when an attention job reads one of blocks."""
        if descriptor.start >= descriptor.end:
            return False
        first = descriptor.start // self.seq.page
        last = (descriptor.end - 1) // self.seq.page
        return any(first <= block <= last for block in blocks)

    @property
    def name(self):
        return f"sequence {self.seq.sequence}"


@dataclass
class RingControl:
    paused: bool = False
    drain: object = None
    abort: object = None
    pause_until: int | None = None
    pause_head: int | None = None

    @property
    def busy(self):
        return self.drain is not None or self.abort is not None


@dataclass
class Migration:
    """Move one block to a new frame by copy or compress, remap it and fence the old frame."""

    stream: Stream
    block: int
    kind: str
    ring: int
    invalidate_all: bool
    old: int
    new: int
    state: str = "copy"
    command: object = None
    tries: int = 0
    record: object = None


@dataclass
class AbortWatch:
    ring: int
    jobs: list
    cycle: int
    streams: list
    status_clear: bool = False


@dataclass
class DrainWatch:
    ring: int
    jobs: list
    cycle: int


@dataclass
class TableFault:
    """A block-table line that fails once, on its first read after an invalidation."""

    stream: Stream
    line: int
    invalidate_all: bool
    state: str = "warm"
    warm: object = None
    invalidation: object = None
    error: object = None
    since: int = 0
    failing: object = None


@dataclass
class FaultWindow:
    """Reads of one block's frame, or of one beat of one plane, fail until the window closes."""

    error: object
    until: int
    plane: int | None = None
    line: int | None = None


@dataclass
class CommitRace:
    """A slot commit with the rings running, bracketed by the cycles around its COMMIT write."""

    slot: int
    generation: int
    start: int
    end: int


class Mix:
    """Random jobs, commands, ring control and memory behaviour, checked job by job against the model."""

    def __init__(self, dut, seed=None, profile=None):
        self.seed = mix_seed() if seed is None else seed
        self.profile = mix_profile() if profile is None else profile
        self.prng = random.Random(f"mix:{self.seed}")
        self.memory_prng = random.Random(f"memory:{self.seed}")
        self.churning = False
        self.rng = np.random.default_rng(self.seed)
        self.log = logging.getLogger("sk_tb.mix")
        self.log.setLevel(logging.INFO)
        self.dut = dut
        self.env = None
        self.bench = None
        self.streams = []
        self.layouts = []
        self.slot_layouts = [None] * SLOT_COUNT
        self.rings = [RingControl() for _ in range(RING_COUNT)]
        self.migrations = []
        self.table_faults = []
        self.problems = []
        self.counts = Counter()
        self.shapes = Counter()
        self.next_sequence = 1
        self.fault_jobs = []
        self.armed = []
        self.record_faults = []
        self.record_writes = {}
        self.control_reads = {}
        self.logged = {"w": 0, "r0": 0}
        self.phase_steps = {}
        self.old_rings = []
        self.failed_before_reset = 0
        self.registers = {}

    # Setup

    async def start(self):
        print(f"mix: seed {self.seed}, {self.profile.name} profile", flush=True)
        self.log.info("mix: seed %d, %s profile", self.seed, self.profile.name)
        self.env = TopEnv(self.dut, seed=self.seed, read_config=ReadPortConfig(latency=120, latency_jitter=120), write_config=WritePortConfig())
        await self.env.start()
        self.env.watchdog.describe = self.describe
        build = build_params()
        self.build = build
        self.steps = mix_steps(build, self.profile)
        self.layouts = self.choose_layouts()
        frame_shift = frame_shift_for([SlotConfig(head_dim=layout.head_dim, page=layout.page) for layout in self.layouts])
        self.bench = Bench(self.env, name="mix", frame_shift=frame_shift, frame_count=1 << 14)
        self.bench.record_hooks += [self.check_cycles, self.check_replay, self.check_commit_race]
        await self.program_rings()
        await self.program_slots()
        self.make_streams()
        self.memory_profile()
        for phase in PHASES:
            self.phase_steps[phase] = self.prng.randrange(self.steps // 5, 4 * self.steps // 5)
        self.log.info("build %s, %d steps, phases at steps %s", build, self.steps, self.phase_steps)
        if self.profile.memory_churn:
            self.churning = True
            cocotb.start_soon(self.churn_memory())
        return self

    async def program_rings(self):
        ring_log2 = self.prng.choice(RING_LOG2)
        cring_log2 = self.prng.choice(CRING_LOG2)
        self.ring_programmed = self.env.cycle
        self.slot_reads = {}
        await self.bench.setup(ring_log2=ring_log2, cring_log2=cring_log2)
        weights = [self.prng.randint(1, 6) for _ in range(RING_COUNT)]
        for queue, weight in enumerate(weights):
            await self.env.apb.write(ring_register(queue, RING_WEIGHT), weight)
        self.log.info("rings of %d entries with weights %s, completion ring of %d", 1 << ring_log2, weights, 1 << cring_log2)

    def choose_layouts(self):
        """Every head dimension the build allows and every page size, one FP8 layout and one more at random."""
        dims = [dim for dim in HEAD_DIMS if dim <= self.build.max_head_dim]
        pages = list(PAGE_SIZES)
        self.prng.shuffle(pages)
        self.prng.shuffle(dims)
        count = max(len(dims), len(pages))
        layouts = [Layout(dims[index % len(dims)], pages[index % len(pages)], False) for index in range(count)]
        layouts.append(Layout(self.prng.choice(dims), self.prng.choice(PAGE_SIZES), True))
        extra = Layout(self.prng.choice(dims), self.prng.choice(PAGE_SIZES), self.prng.random() < 0.5)
        if extra not in layouts:
            layouts.append(extra)
        return layouts

    def random_slot(self, layout):
        group = self.prng.choice(GROUPS) if self.prng.random() < 0.7 else self.prng.randint(1, 16)
        window = 0 if self.prng.random() < 0.6 else self.prng.randint(1, 3 * layout.page)
        scale = None if self.prng.random() < 0.6 else float(np.float32(self.prng.uniform(0.02, 0.3)))
        options = dict(head_dim=layout.head_dim, group=group, page=layout.page, fp8=layout.fp8, causal=self.prng.random() < 0.5, window=window, softmax_scale=scale)
        if layout.fp8:
            options.update(k_scale=float(np.float32(self.prng.uniform(0.02, 0.5))), v_scale=float(np.float32(self.prng.uniform(0.02, 0.5))))
        return SlotConfig(**options)

    async def program_slots(self, again=False):
        if again:
            for slot in range(SLOT_COUNT):
                await self.bench.program_slot(slot, self.bench.host.slots[slot])
            return
        order = list(self.layouts) + [self.prng.choice(self.layouts) for _ in range(SLOT_COUNT - len(self.layouts))]
        for slot, layout in enumerate(order):
            self.slot_layouts[slot] = layout
            await self.bench.program_slot(slot, self.random_slot(layout))
        self.log.info("slots: %s", ", ".join(f"{slot}: {layout}" for slot, layout in enumerate(self.slot_layouts)))

    def slots_for(self, layout, bf16_size=False):
        if bf16_size:
            return [slot for slot, other in enumerate(self.slot_layouts) if (other.head_dim, other.page) == (layout.head_dim, layout.page)]
        return [slot for slot, other in enumerate(self.slot_layouts) if other == layout]

    def make_streams(self):
        host = self.bench.host
        for number, layout in enumerate(self.layouts * 2):
            if number >= len(self.layouts) and self.prng.random() < 0.4:
                continue
            stream = self.new_stream(layout, number % RING_COUNT)
            seq = stream.seq
            host.fill_random(seq, self.prng.randint(layout.page // 2, min(3 * layout.page, MAX_CONTEXT)), self.rng)
            if not layout.fp8:
                for block in range(seq.length // layout.page):
                    if self.prng.random() < 0.4:
                        self.store_compressed(stream, block)

        # Add a sequence with one frame that answers reads with SLVERR
        layout = self.prng.choice([layout for layout in self.layouts if not layout.fp8])
        stream = self.new_stream(layout, self.prng.randrange(RING_COUNT))
        host.fill_random(stream.seq, 3 * layout.page, self.rng)
        block = self.prng.randrange(3)
        stream.error_blocks = {block}
        frame = stream.seq.entries[block].page
        self.env.mem.inject_error(host.pages.frame_address(frame), 1 << host.pages.frame_shift, write=False)

        # Add one whose second block-table line answers reads with SLVERR
        layout = min(self.layouts, key=lambda layout: (layout.page, layout.head_dim))
        stream = self.new_stream(layout, self.prng.randrange(RING_COUNT))
        host.fill_random(stream.seq, LINE_ENTRIES * layout.page + self.prng.randint(1, 2 * layout.page), self.rng)
        stream.error_blocks = set(range(LINE_ENTRIES, 2 * LINE_ENTRIES))
        self.env.mem.inject_error(stream.seq.bt_addr + LINE_BYTES, LINE_BYTES, write=False, ids={CONTROL_READ_ID})
        for stream in self.streams:
            compressed = sum(entry.format == PageFormat.COMPRESSED for entry in stream.seq.entries)
            extra = f", reads of blocks {sorted(stream.error_blocks)} fail" if stream.error_blocks else ""
            self.log.info("%s: %s on ring %d, %d tokens, %d compressed blocks%s", stream.name, stream.layout, stream.ring, stream.seq.length, compressed, extra)

    def new_stream(self, layout, ring):
        config = SlotConfig(head_dim=layout.head_dim, page=layout.page, fp8=layout.fp8)
        slots = self.slots_for(layout)
        if layout.fp8:
            slot_config = self.bench.host.slots[slots[0]]
            config.k_scale = slot_config.k_scale
            config.v_scale = slot_config.v_scale
        seq = self.bench.host.new_sequence(self.next_sequence, config, layer=self.prng.randrange(4), kv_head=self.prng.randrange(8), max_tokens=2048)
        self.next_sequence += 1
        stream = Stream(seq, ring, layout)
        self.streams.append(stream)
        return stream

    def store_compressed(self, stream, block):
        host = self.bench.host
        k_plane = host.read_plane(stream.seq, block, 0).ravel()
        v_plane = host.read_plane(stream.seq, block, 1).ravel()
        result_format, k_data, v_data = compress_page(k_plane, v_plane)
        if result_format == PageFormat.COMPRESSED:
            host.set_compressed(stream.seq, block, k_data, v_data)

    # Memory behaviour

    def memory_profile(self, prng=None):
        """Pick read latency from 1 to 400 cycles with jitter that reorders IDs, and new stall rates on every channel."""
        prng = self.prng if prng is None else prng
        hostile = prng is self.memory_prng
        latency = prng.choice([1, 2, 10, 40, 100, 180, 250, 380])
        jitter = prng.randint(0, 400 - latency)
        stalls = [0.0, 0.05, 0.3] + ([0.6, 0.85] if hostile else [])
        reads = dict(
            latency=latency,
            latency_jitter=jitter,
            arready_stall=prng.choice(stalls),
            rvalid_gap=prng.choice([0.0, 0.05, 0.2, 0.5] + ([0.8] if hostile else [])),
        )
        if hostile:
            reads.update(interleave=prng.random() < 0.3, in_order=prng.random() < 0.2)
        self.env.mem.configure_reads(**reads)
        self.env.mem.configure_writes(
            awready_stall=prng.choice(stalls),
            wready_stall=prng.choice(stalls),
            b_latency=prng.randint(1, 60),
            b_latency_jitter=prng.randint(0, 200),
            bvalid_gap=prng.choice([0.0, 0.1, 0.4] + ([0.8] if hostile else [])),
        )
        self.counts["memory profiles"] += 1
        self.log.info("memory: read latency %d to %d cycles, %s", latency, latency + jitter, ", ".join(f"{key} {value}" for key, value in reads.items() if key not in ("latency", "latency_jitter")))

    async def churn_memory(self):
        """Change the memory behaviour every few thousand cycles, between and inside steps."""
        low, high = self.profile.memory_churn
        while self.churning:
            await self.env.cycles(self.memory_prng.randint(low, high))
            if self.churning:
                self.memory_profile(self.memory_prng)

    # Helpers

    def ring_has_room(self, queue, extra=1):
        host = self.bench.host
        return host.announced(queue) + extra <= host.ring_size[queue] - 1

    async def room(self, queue, extra=1):
        if self.ring_has_room(queue, extra):
            return True
        await self.bench.host.refresh_head(queue)
        return self.ring_has_room(queue, extra)

    def open_jobs(self, stream=None):
        jobs = stream.jobs if stream is not None else self.bench.jobs.values()
        return [job for job in jobs if job.record is None]

    def appended_blocks(self, stream):
        """Blocks that open appending jobs of the stream still write."""
        blocks = set()
        page = stream.layout.page
        for job in self.open_jobs(stream):
            descriptor = job.descriptor
            for position in range(descriptor.qpos0, descriptor.qpos0 + descriptor.new_rows):
                blocks.add(position // page)
        return blocks

    def commands_reading(self, frame):
        return [
            job
            for job in self.open_jobs()
            if getattr(job.descriptor, "src_page", None) == frame and isinstance(job.descriptor, (CopyDescriptor, CompressDescriptor))
        ]

    def restate(self, job, status):
        job.result = job.result.restated(status)

    async def submit(self, queue, descriptor, label, stream=None, model=True, record_tag=None):
        address = self.bench.host.rings[queue] + DESCRIPTOR_BYTES * self.bench.host.tails[queue]
        job = await self.bench.submit(queue, descriptor, label=label, model=model, record_tag=record_tag)
        job.address = address
        job.model_status = job.result.record.status if job.result is not None else None
        job.stream = stream
        job.new_bits = None
        job.slot_config = self.bench.host.slots[descriptor.slot] if isinstance(descriptor, AttentionDescriptor) else None
        if stream is not None:
            stream.jobs.append(job)
        return job

    # Attention

    def pick_stream(self, movable=False, clean=False):
        ready = [stream for stream in self.streams if (stream.movable if movable else stream.clean if clean else stream.ready)]
        return self.prng.choice(ready) if ready else None

    async def attention(self, fault=None, stream=None, slot=None, kind=None):
        stream = self.pick_stream(clean=fault is not None) if stream is None else stream
        if stream is None or not await self.room(stream.ring):
            return None
        slot = self.prng.choice(self.slots_for(stream.layout)) if slot is None else slot
        config = self.bench.host.slots[slot]
        seq = stream.seq
        qtok = self.prng.randint(1, min(MAX_QUERY_TOKENS, MAX_ROWS // config.group))
        length = seq.length
        if kind is None:
            kind = self.prng.choices(["decode", "append", "range", "single", "empty", "masked", "anywhere"], [24, 22, 18, 7, 7, 10, 12])[0]
        base = None if fault is None else fault.removesuffix(" beat")
        if base in ("new rows read", "append write"):
            kind = "append"
        elif base == "q read":
            kind = self.prng.choice(["decode", "range"])
        if (stream.error_blocks or stream.faults) and kind == "append":
            kind = "range"
        if kind == "append" and seq.length + MAX_NEW_ROWS > seq.max_blocks * seq.page:
            if fault is not None:
                return None
            kind = "decode"
        if length == 0 and kind in ("range", "single", "masked"):
            kind = "empty"

        new = None
        if kind == "append":
            count = self.prng.randint(1, MAX_NEW_ROWS)
            start = 0 if self.prng.random() < 0.6 else self.prng.randint(0, length)
            qtok = min(qtok, count) if self.prng.random() < 0.5 else qtok
            descriptor = self.bench.appending(seq, slot, self.rng, count, qtok=qtok, start=start)
            new = descriptor
        else:
            if kind == "decode":
                start = 0 if self.prng.random() < 0.7 else self.prng.randint(0, length)
                end = length
                qpos0 = max(0, end - qtok)
            elif kind == "range":
                start = self.prng.randint(0, length - 1)
                end = self.prng.randint(start + 1, length)
                qpos0 = max(0, end - qtok + self.prng.randint(-4, 4))
            elif kind == "single":
                start = self.prng.randint(0, length - 1)
                end = start + 1
                qpos0 = start + self.prng.randint(0, 8)
            elif kind == "empty":
                start = end = self.prng.randint(0, length)
                qpos0 = end
            elif kind == "masked":
                start = self.prng.randint(1, length)
                end = self.prng.randint(start, length)
                qpos0 = self.prng.randint(0, start - 1)
            else:
                start = self.prng.randint(0, length)
                end = self.prng.randint(start, length)
                qpos0 = self.prng.randint(0, length + 40)
            descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=start, end=end, qpos0=qpos0)

        rows = config.group * descriptor.qtok
        label = (
            f"{kind} on {stream.name} ({stream.layout}) slot {slot} G={config.group} rows {rows} "
            f"[{descriptor.start}, {descriptor.end}) qpos0 {descriptor.qpos0} new {descriptor.new_rows}"
            f"{' causal' if config.causal else ''}{f' window {config.window}' if config.window else ''}"
        )
        # Leave out an append write error on a page that an open job still appends into, because the error takes the first burst
        if base == "append write" and descriptor.qpos0 // seq.page in self.appended_blocks(stream):
            fault = base = None
            self.counts["append write errors left out on a busy page"] += 1
        error, masked_only = self.inject_job_fault(fault, stream, descriptor, rows * config.head_dim)
        if fault is not None:
            label += f", {fault} fails"
        job = await self.submit(stream.ring, descriptor, label, stream)
        if error is not None:
            self.armed.append((job, error))
        job.kind = kind
        if new is not None:
            job.new_bits = self.new_rows_of(descriptor, config.head_dim)

        # Expect a bus error where the job meets an error range, unless the rows of the failing Q beats need no Q at all
        failing = fault is not None or stream.touches(descriptor, stream.error_blocks) or any(self.meets_window(stream, descriptor, block) for block in stream.faults)
        if failing and job.result.status == Status.SUCCESS:
            if base == "q read" and all(job.result.record.masked_rows >> row & 1 for row in masked_only):
                job.allowed.add(Status.BUS_ERROR)
            else:
                self.restate(job, Status.BUS_ERROR)

        # Hold the sequence until a failing append has its record, so that its repeat comes first
        if fault is not None and new is not None:
            stream.holds.add(f"failing append {job.tag}")
            self.fault_jobs.append((stream, job, f"failing append {job.tag}"))
        if fault is not None:
            self.counts[f"{fault} errors"] += 1
        self.counts[f"attention {kind}"] += 1
        self.shapes[(stream.layout.head_dim, stream.layout.page, "FP8" if stream.layout.fp8 else "BF16", config.group, descriptor.qtok)] += 1
        if any(entry.format == PageFormat.COMPRESSED for entry in seq.entries[descriptor.start // seq.page : (descriptor.end + seq.page - 1) // seq.page]):
            self.counts["attention over compressed pages"] += 1
        if job.result.record.masked_rows:
            self.counts["attention with masked rows"] += 1
        return job

    def inject_job_fault(self, fault, stream, descriptor, elements):
        """Arm the error range that makes one job's transaction fail, and give the Q rows that range holds."""
        mem = self.env.mem
        pages = self.bench.host.pages
        head_dim = stream.layout.head_dim
        rows = elements // head_dim
        if fault is None or not fault.endswith(" beat"):
            whole = range(rows)
            if fault == "q read":
                return mem.inject_error(descriptor.q_addr, 2 * elements, write=False, ids={CONTROL_READ_ID}), whole
            if fault == "new rows read":
                return mem.inject_error(descriptor.new_addr, 4 * descriptor.new_rows * head_dim, write=False, ids={CONTROL_READ_ID}), whole
            if fault == "append write":
                frame = stream.seq.entries[descriptor.qpos0 // stream.seq.page].page
                return mem.inject_error(pages.frame_address(frame), 1 << pages.frame_shift, read=False, ids={APPEND_WRITE_ID}, bursts=1), whole
            if fault == "output write":
                return mem.inject_error(descriptor.out_addr, 2 * elements, read=False), whole
            if fault == "lse write":
                return mem.inject_error(descriptor.lse_addr, 4 * rows, read=False), whole
            return None, whole

        # Fail one beat inside the job's own burst
        if fault == "q read beat":
            line = self.prng.randrange(-(-2 * elements // LINE_BYTES))
            row_bytes = 2 * head_dim
            held = range(LINE_BYTES * line // row_bytes, min(rows, -(-LINE_BYTES * (line + 1) // row_bytes)))
            return mem.inject_error(descriptor.q_addr + LINE_BYTES * line, LINE_BYTES, write=False, ids={CONTROL_READ_ID}), held
        if fault == "new rows read beat":
            line = self.prng.randrange(-(-4 * descriptor.new_rows * head_dim // LINE_BYTES))
            return mem.inject_error(descriptor.new_addr + LINE_BYTES * line, LINE_BYTES, write=False, ids={CONTROL_READ_ID}), ()
        if fault == "output write beat":
            line = self.prng.randrange(-(-2 * elements // LINE_BYTES))
            return mem.inject_error(descriptor.out_addr + LINE_BYTES * line, LINE_BYTES, read=False, ids={OUTPUT_WRITE_ID}), ()
        if fault == "lse write beat":
            line = self.prng.randrange(-(-4 * rows // LINE_BYTES))
            return mem.inject_error(descriptor.lse_addr + LINE_BYTES * line, LINE_BYTES, read=False, ids={OUTPUT_WRITE_ID}), ()
        if fault == "append write beat":
            position = descriptor.qpos0 + self.prng.randrange(descriptor.new_rows)
            address = stream.seq.row_address(pages, position, self.prng.randrange(2))
            row_bytes = head_dim * (1 if stream.layout.fp8 else 2)
            return mem.inject_error(address, row_bytes, read=False, ids={APPEND_WRITE_ID}, bursts=1), ()
        raise ValueError(f"no job fault {fault}")

    def reads_beat(self, stream, descriptor, block, plane, line):
        """True when an attention job reads the given beat of a block's plane.

        A raw plane is read only for the beats that hold tokens of the range, a compressed plane whole.
        """
        seq = stream.seq
        if descriptor.start >= descriptor.end or not stream.touches(descriptor, {block}):
            return False
        entry = seq.entries[block]
        if entry.format == PageFormat.COMPRESSED:
            return line < (entry.k_lines if plane == 0 else entry.v_lines)
        token_bytes = stream.layout.head_dim * (1 if stream.layout.fp8 else 2)
        first = max(descriptor.start, block * seq.page) - block * seq.page
        last = min(descriptor.end, (block + 1) * seq.page) - block * seq.page
        return first * token_bytes < LINE_BYTES * (line + 1) and LINE_BYTES * line < last * token_bytes

    def meets_window(self, stream, descriptor, block):
        window = stream.faults[block]
        if window.plane is None:
            return stream.touches(descriptor, {block})
        return self.reads_beat(stream, descriptor, block, window.plane, window.line)

    def new_rows_of(self, descriptor, head_dim):
        count = descriptor.new_rows
        data = self.bench.host.memory.read_array(descriptor.new_addr, np.uint16, (2, count, head_dim))
        return data[0].copy(), data[1].copy()

    async def repair(self, stream):
        """Run an appending step again after it failed, with the same rows at the same positions."""
        job = stream.repairs[0]
        if not await self.room(stream.ring):
            return
        old = job.descriptor
        slot = self.prng.choice(self.slots_for(stream.layout))
        config = self.bench.host.slots[slot]
        qtok = max(1, min(old.qtok, MAX_ROWS // config.group))
        q_bits = self.bench.query(self.rng, slot, qtok)
        k_bits, v_bits = job.new_bits
        descriptor = self.bench.host.attention_job(stream.seq, slot, q_bits, old.start, old.end, old.qpos0, k_bits, v_bits)
        again = await self.submit(stream.ring, descriptor, f"repeat on slot {slot} of {job.label}", stream)
        again.kind = "repeat"
        again.new_bits = job.new_bits
        stream.repairs.pop(0)
        stream.repaired.add(job.key)
        self.counts["repeated appending steps"] += 1

    def find_repairs(self, stream):
        """Queue a repeat of every appending job of the stream that failed where the model, before any injected error, had it succeed."""
        for job in stream.jobs:
            if job.record is None or job.new_bits is None or job.key in stream.repaired:
                continue
            if job.record.status != Status.SUCCESS and job.model_status == Status.SUCCESS and job not in stream.repairs:
                stream.repairs.append(job)

        # Repeat in position order, because a repeat that an abort cut short is found after the repeats still waiting
        stream.repairs.sort(key=lambda job: job.descriptor.qpos0)

    # Copy and compress

    def full_block(self, stream, formats):
        seq = stream.seq
        busy = self.appended_blocks(stream)
        blocks = [
            block
            for block in range(seq.length // seq.page)
            if block not in busy and seq.entries[block].format in formats and block not in stream.error_blocks and block not in stream.faults
        ]
        return self.prng.choice(blocks) if blocks else None

    def plane_lines(self, stream, block):
        entry = stream.seq.entries[block]
        if entry.format == PageFormat.COMPRESSED:
            return entry.k_lines, entry.v_lines
        lines = stream.seq.config.plane_bytes() // LINE_BYTES
        return lines, lines

    async def copy(self):
        stream = self.pick_stream(movable=True)
        if stream is None:
            return
        block = self.full_block(stream, (PageFormat.BF16, PageFormat.FP8, PageFormat.COMPRESSED))
        queue = self.prng.randrange(RING_COUNT)
        if block is None or not await self.room(queue):
            return
        k_lines, v_lines = self.plane_lines(stream, block)
        if self.prng.random() < 0.3:
            k_lines = self.prng.randint(0, k_lines)
            v_lines = self.prng.randint(0, v_lines)
        descriptor = CopyDescriptor(self.bench.host.take_tag(), stream.seq.entries[block].page, self.bench.host.pages.alloc(), k_lines, v_lines)
        await self.submit(queue, descriptor, f"copy of {stream.name} block {block}, {k_lines}/{v_lines} lines")
        self.counts["copy"] += 1

    async def compress(self, slot=None):
        if slot is None:
            stream = self.pick_stream(movable=True)
        else:
            size = (self.slot_layouts[slot].head_dim, self.slot_layouts[slot].page)
            streams = [stream for stream in self.streams if stream.movable and (stream.layout.head_dim, stream.layout.page) == size]
            stream = self.prng.choice(streams) if streams else None
        if stream is None or stream.layout.fp8:
            return None
        block = self.full_block(stream, (PageFormat.BF16,))
        queue = self.prng.randrange(RING_COUNT)
        if block is None or not await self.room(queue):
            return None
        slot = self.prng.choice(self.slots_for(stream.layout, bf16_size=True)) if slot is None else slot
        host = self.bench.host
        descriptor = CompressDescriptor(host.take_tag(), slot, host.generations[slot], stream.seq.entries[block].page, host.pages.alloc())
        job = await self.submit(queue, descriptor, f"compress of {stream.name} block {block} with slot {slot}")
        self.counts["compress"] += 1
        return job

    # Migration

    async def migrate(self, tail=False):
        stream = self.pick_stream(movable=True)
        if stream is None:
            return
        seq = stream.seq
        if tail:
            if seq.length % seq.page == 0 or seq.entries[seq.length // seq.page].format == PageFormat.COMPRESSED:
                return
            block = seq.length // seq.page
            kind = "copy"
            ring = stream.ring
        else:
            kind = "compress" if not stream.layout.fp8 and self.prng.random() < 0.4 else "copy"
            formats = (PageFormat.BF16,) if kind == "compress" else (PageFormat.BF16, PageFormat.FP8, PageFormat.COMPRESSED)
            block = self.full_block(stream, formats)
            ring = self.prng.randrange(RING_COUNT)
        if block is None:
            return
        move = Migration(stream, block, kind, ring, self.prng.random() < 0.25, seq.entries[block].page, self.bench.host.pages.alloc())
        stream.migrating = True

        # Hold back the sequence where its jobs could see the remap half done
        if tail:
            stream.holds.add("tail migration")
        if kind == "compress":
            stream.holds.add("compress migration")
        self.migrations.append(move)
        self.counts[f"{'tail ' if tail else ''}{kind} migration"] += 1
        self.log.info("%s block %d: %s migration from frame %d to %d started", stream.name, block, kind, move.old, move.new)
        await self.advance_migration(move)

    async def advance_migration(self, move):
        stream = move.stream
        host = self.bench.host
        seq = stream.seq
        label = f"{stream.name} block {move.block}"

        # Copy or compress into the new frame, again after an abort or a stale slot
        if move.state == "copy":
            if move.command is not None and move.command.record is None:
                return
            if move.command is not None and move.command.record.status == Status.SUCCESS:
                move.record = move.command.record
                move.state = "remap"
            else:
                # Repeat failed appends first, because the model's copy carries their rows
                self.find_repairs(stream)
                if stream.repairs or self.blocking_holds(stream):
                    return
                if move.command is not None:
                    self.log.info("%s: %s, %s again", move.command.label, move.command.record.status_name.lower(), move.kind)
                if not await self.room(move.ring):
                    return
                move.tries += 1
                if move.kind == "compress":
                    slot = self.prng.choice(self.slots_for(stream.layout, bf16_size=True))
                    descriptor = CompressDescriptor(host.take_tag(), slot, host.generations[slot], move.old, move.new)
                else:
                    k_lines, v_lines = self.plane_lines(stream, move.block)
                    descriptor = CopyDescriptor(host.take_tag(), move.old, move.new, k_lines, v_lines)
                move.command = await self.submit(move.ring, descriptor, f"{move.kind} for the migration of {label} (try {move.tries})")
                return

        # Point the entry at the new frame
        if move.state == "remap":
            entry = seq.entries[move.block]
            if move.kind == "compress":
                if any(job.new_bits is not None for job in self.open_jobs(stream)):
                    return

                # A job reading the plane when the new format takes effect may fail with format mismatch
                if move.record.result_format == PageFormat.COMPRESSED:
                    entry.format = PageFormat.COMPRESSED
                    entry.k_lines = move.record.k_lines
                    entry.v_lines = move.record.v_lines
                    for job in self.open_jobs(stream):
                        descriptor = job.descriptor
                        if descriptor.start < descriptor.end and descriptor.start // seq.page <= move.block <= (descriptor.end - 1) // seq.page:
                            job.allowed.add(Status.FORMAT_MISMATCH)
            entry.page = move.new
            host.write_entry(seq, move.block)
            move.state = "invalidate"
            move.command = None

        # Invalidate and wait for the record
        if move.state == "invalidate":
            if move.command is not None and move.command.record is None:
                return
            if move.command is not None and move.command.record.status == Status.SUCCESS:
                move.record = move.command.record
                move.state = "free"
            else:
                ring = self.prng.randrange(RING_COUNT)
                if not await self.room(ring):
                    return
                descriptor = InvalidateDescriptor(host.take_tag(), None if move.invalidate_all else seq.sequence)
                what = "invalidate all" if move.invalidate_all else f"invalidate {stream.name}"
                move.command = await self.submit(ring, descriptor, f"{what} for the migration of {label}")
                return

        # Fence the old frame from the record on and fill it with poison
        if move.state == "free":
            # Wait for appends into the old frame to complete, because the poison fill would hide their rows from the check
            if self.commands_reading(move.old) or move.block in self.appended_blocks(stream):
                return
            since = self.record_write_cycle(move.record)
            frame = move.old
            address = host.pages.frame_address(frame)
            self.env.mem.free_range(address, 1 << host.pages.frame_shift, since, f"frame {frame}, freed by the migration of {label}", ignore={("r1", COPY_READ_ID)})
            self.bench.poison_frame(frame)
            stream.holds.discard("tail migration")
            stream.holds.discard("compress migration")
            stream.migrating = False
            self.migrations.remove(move)
            self.log.info("%s moved from frame %d to %d; old frame fenced from cycle %d", label, move.old, move.new, since)

    def record_write_cycle(self, record):
        """Cycle of the write response of the record's own write."""
        address = self.bench.host.cring_base + RECORD_BYTES * record.slot_index
        writes = [txn for txn in self.env.mem.w.log if txn.id == RECORD_WRITE_ID and txn.addr == address and txn.done_cycle is not None]
        return max(txn.done_cycle for txn in writes) if writes else self.env.cycle

    async def invalidate(self):
        queue = self.prng.randrange(RING_COUNT)
        if not await self.room(queue):
            return
        host = self.bench.host
        if self.prng.random() < 0.3:
            await self.submit(queue, InvalidateDescriptor(host.take_tag(), None), "invalidate all")
            self.counts["invalidate all"] += 1
        else:
            stream = self.prng.choice(self.streams)
            await self.submit(queue, InvalidateDescriptor(host.take_tag(), stream.seq.sequence), f"invalidate {stream.name}")
            self.counts["invalidate by sequence"] += 1

    # Slots

    async def slot_rewrite(self):
        """Pause every ring, rewrite a slot under its queued jobs, and expect stale slot for those not yet dispatched."""
        if any(ring.busy for ring in self.rings):
            return
        host = self.bench.host
        slot = self.prng.randrange(SLOT_COUNT)
        layout = self.slot_layouts[slot]
        for queue, ring in enumerate(self.rings):
            if not ring.paused:
                await host.set_ring_control(queue, RING_CTRL_PAUSE)
        await self.env.cycles(SETTLE_CYCLES)
        heads = [await host.refresh_head(queue) for queue in range(RING_COUNT)]

        # Place a few jobs behind the pause so that some are always queued
        for _ in range(self.prng.randint(0, 2)):
            streams = [stream for stream in self.streams if stream.clean and stream.layout == layout]
            if not streams:
                break
            stream = self.prng.choice(streams)
            if not self.ring_has_room(stream.ring):
                break
            seq = stream.seq
            qtok = self.prng.randint(1, min(MAX_QUERY_TOKENS, MAX_ROWS // host.slots[slot].group))
            descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=0, end=seq.length, qpos0=max(0, seq.length - qtok))
            job = await self.submit(stream.ring, descriptor, f"decode on {stream.name} slot {slot} queued under a rewrite", stream)
            job.kind = "queued"

        queued = []
        for job in self.open_jobs():
            uses_slot = isinstance(job.descriptor, (AttentionDescriptor, CompressDescriptor)) and job.descriptor.slot == slot and job.record_tag is None
            size = host.ring_size[job.queue]
            undispatched = (job.index - heads[job.queue]) % size < (host.tails[job.queue] - heads[job.queue]) % size
            if uses_slot and undispatched:
                queued.append(job)
        if any(getattr(job, "new_bits", None) is not None for job in queued):
            self.log.info("slot %d rewrite put off: an appending job is queued on it", slot)
        else:
            for job in queued:
                self.restate(job, Status.STALE_SLOT)
            await self.bench.program_slot(slot, self.random_slot(layout))
            self.counts["slot rewrites"] += 1
            self.counts["jobs made stale"] += len(queued)
            self.log.info("slot %d rewritten to generation %d with %d jobs queued on it", slot, host.generations[slot], len(queued))
        await self.env.cycles(self.prng.randint(0, 100))
        for queue, ring in enumerate(self.rings):
            if not ring.paused:
                await host.set_ring_control(queue, 0)

    async def slot_commit(self):
        """Commit a slot with the rings running: a job on its old generation fails with stale slot or runs as the model ran it."""
        host = self.bench.host
        slot = self.prng.randrange(SLOT_COUNT)
        layout = self.slot_layouts[slot]

        # Queue a few jobs on the slot just ahead of the commit, an append last so that nothing of its sequence follows it
        for _ in range(self.prng.randint(0, 3)):
            streams = [stream for stream in self.streams if stream.clean and stream.layout == layout]
            if not streams:
                break
            stream = self.prng.choice(streams)
            if not self.ring_has_room(stream.ring):
                break
            seq = stream.seq
            qtok = self.prng.randint(1, min(MAX_QUERY_TOKENS, MAX_ROWS // host.slots[slot].group))
            descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=self.prng.randint(0, seq.length), end=seq.length, qpos0=max(0, seq.length - qtok))
            job = await self.submit(stream.ring, descriptor, f"decode on {stream.name} slot {slot} racing a commit", stream)
            job.kind = "racing"
        if self.prng.random() < 0.3 and not layout.fp8:
            if await self.compress(slot) is not None:
                self.counts["compress commands racing a commit"] += 1
        streams = [stream for stream in self.streams if stream.clean and not stream.migrating and stream.layout == layout]
        if streams and self.prng.random() < 0.4:
            if await self.attention(stream=self.prng.choice(streams), slot=slot, kind="append") is not None:
                self.counts["appends racing a commit"] += 1

        # Find the jobs that may go stale, leaving out those that an earlier commit already made stale and whose records are still unread
        racing = [
            job
            for job in self.open_jobs()
            if isinstance(job.descriptor, (AttentionDescriptor, CompressDescriptor))
            and job.descriptor.slot == slot
            and job.record_tag is None
            and job.descriptor.generation == host.generations[slot]
        ]

        # Put the commit off while a job that may go stale appends rows that a later open job reads
        for job in racing:
            if getattr(job, "new_bits", None) is None:
                continue
            stream = job.stream
            later = self.open_jobs(stream)[self.open_jobs(stream).index(job) + 1 :]
            if later or stream.migrating:
                self.counts["slot commits put off behind an append"] += 1
                self.log.info("slot %d commit put off: %s has later jobs open", slot, job.label)
                return

        # Write the shadow copy with gaps, so that dispatches meet it half written
        config = self.random_slot(layout)
        for offset, value in config.registers().items():
            await self.env.apb.write(slot_register(slot, offset), value)
            await self.env.cycles(self.prng.choice([0, 0, 1, 5, 40]))
        host.slots[slot] = config
        await self.env.cycles(self.prng.choice([0, 3, 20, 200, 600, 1500]))

        # Commit once or twice in a row
        BINS.slot_commit(host, slot)
        for _ in range(1 if self.prng.random() < 0.75 else 2):
            start = self.env.cycle
            await self.env.apb.write(slot_register(slot, SLOT_COMMIT), 1)
            end = self.env.cycle
            generation = await self.env.apb.read(slot_register(slot, SLOT_GENERATION))
            expected = self.bench.engine.commit(slot, model_slot(config))
            if generation != expected:
                self.problem(f"slot {slot} GENERATION reads {generation} after a commit with the rings running, expected {expected}")
            host.generations[slot] = expected
            race = CommitRace(slot, expected, start, end)
            for job in racing:
                if getattr(job, "commit_race", None) is None and job.record is None:
                    job.commit_race = race
                    job.allowed.add(Status.STALE_SLOT)
            self.counts["slot commits with the rings running"] += 1

        # Hold a sequence whose append may go stale until its record, so that the repeat comes first
        for job in racing:
            if getattr(job, "new_bits", None) is not None and job.record is None:
                hold = f"append racing a commit {job.tag}"
                job.stream.holds.add(hold)
                self.fault_jobs.append((job.stream, job, hold))
        self.counts["jobs racing a commit"] += len(racing)
        self.log.info("slot %d committed to generation %d with the rings running, %d jobs open on it", slot, host.generations[slot], len(racing))

    async def commit_queued(self, slot, heads, why):
        """Commit a slot while no ring dispatches, and expect stale slot for every job queued on it."""
        host = self.bench.host
        queued = []
        for job in self.open_jobs():
            uses_slot = isinstance(job.descriptor, (AttentionDescriptor, CompressDescriptor)) and job.descriptor.slot == slot and job.record_tag is None
            size = host.ring_size[job.queue]
            if uses_slot and (job.index - heads[job.queue]) % size < (host.tails[job.queue] - heads[job.queue]) % size:
                queued.append(job)
        if any(getattr(job, "new_bits", None) is not None for job in queued):
            self.log.info("slot %d commit with %s put off: an appending job is queued on it", slot, why)
            return
        for job in queued:
            self.restate(job, Status.STALE_SLOT)
        await self.bench.program_slot(slot, self.random_slot(self.slot_layouts[slot]))
        self.counts[f"slot commits with {why}"] += 1
        self.counts["jobs made stale"] += len(queued)
        self.log.info("slot %d committed to generation %d with %s and %d jobs queued on it", slot, host.generations[slot], why, len(queued))

    def check_commit_race(self, job, record):
        """A job open at a commit of its slot was dispatched after it exactly when it failed with stale slot."""
        race = getattr(job, "commit_race", None)
        if race is None or record.status == Status.ABORTED:
            return
        self.index_bus_logs()
        queries = [txn for txn in self.control_reads.get(job.descriptor.q_addr, []) if txn.issue_cycle >= job.submitted] if isinstance(job.descriptor, AttentionDescriptor) else []
        earliest, _ = self.dispatch_window(job)
        write = self.record_writes.get(self.bench.host.cring_base + RECORD_BYTES * record.slot_index)
        if record.status == Status.STALE_SLOT:
            self.counts["racing jobs stale"] += 1
            if queries:
                self.problem(f"{job.label}: stale slot, but it read its Q at cycle {queries[0].issue_cycle}")
            if write is not None and write.valid_cycle < race.start:
                self.problem(f"{job.label}: stale slot, with its record's AWVALID at cycle {write.valid_cycle}, before the commit of slot {race.slot} at cycles {race.start} to {race.end}")
            return
        self.counts["racing jobs run on their own generation"] += 1
        if earliest is not None and earliest > race.end + CYCLES_SLACK:
            self.problem(f"{job.label}: {record.status_name.lower()} on generation {job.descriptor.generation}, but its descriptor arrived at cycle {earliest}, after the commit of slot {race.slot} to generation {race.generation} at cycles {race.start} to {race.end}")
        if queries and min(txn.valid_cycle for txn in queries) < race.start:
            self.counts["racing jobs dispatched before the commit"] += 1

    # Ring control

    async def control_burst(self):
        """Announce a few jobs on one ring and pause, drain or abort it a random few cycles later."""
        queue = self.prng.randrange(RING_COUNT)
        ring = self.rings[queue]
        if ring.paused or ring.busy:
            return
        streams = [stream for stream in self.streams if stream.ring == queue and stream.ready]
        for _ in range(self.prng.randint(1, 4) if streams else 0):
            await self.attention(stream=self.prng.choice(streams))
        await self.env.cycles(self.prng.choice([1, 2, 3, 5, 8, 13, 30, 80, 200, 600]))
        action = self.prng.choice(["pause", "drain", "abort"])
        if action == "pause":
            await self.pause(queue)
        elif action == "drain":
            await self.drain(queue)
        else:
            await self.abort(queue)
        self.counts[f"{action} after a burst"] += 1

    async def pause(self, queue=None):
        queue = self.prng.randrange(RING_COUNT) if queue is None else queue
        ring = self.rings[queue]
        if ring.paused or ring.busy:
            return
        await self.bench.host.set_ring_control(queue, RING_CTRL_PAUSE)
        await self.env.cycles(SETTLE_CYCLES)
        ring.paused = True
        ring.pause_head = await self.bench.host.refresh_head(queue)
        ring.pause_until = self.env.cycle + self.prng.randint(200, 3000)
        self.counts["pauses"] += 1
        self.log.info("ring %d paused at HEAD %d until cycle %d", queue, ring.pause_head, ring.pause_until)

    async def advance_pause(self, queue):
        ring = self.rings[queue]
        if not ring.paused or ring.drain is not None or self.env.cycle < ring.pause_until:
            return
        head = await self.bench.host.refresh_head(queue)
        if ring.pause_head is not None and head != ring.pause_head:
            self.problem(f"ring {queue}: HEAD moved from {ring.pause_head} to {head} while paused")
        await self.bench.host.set_ring_control(queue, 0)
        ring.paused = False
        ring.pause_until = None
        self.log.info("ring %d resumed", queue)

    async def drain(self, queue=None):
        queue = self.prng.randrange(RING_COUNT) if queue is None else queue
        ring = self.rings[queue]
        if ring.paused or ring.busy:
            return
        host = self.bench.host
        host.irq_seen &= ~(1 << (IRQ_DRAINED_SHIFT + queue))
        jobs = [job for job in self.bench.jobs.values() if job.queue == queue and job.record is None]
        await host.set_ring_control(queue, RING_CTRL_DRAIN)
        ring.drain = DrainWatch(queue, jobs, self.env.cycle)
        self.counts["drains"] += 1
        self.log.info("ring %d drain requested with %d jobs open", queue, len(jobs))

    async def advance_drain(self, queue):
        ring = self.rings[queue]
        watch = ring.drain
        if watch is None:
            return
        host = self.bench.host
        if not host.irq_seen >> (IRQ_DRAINED_SHIFT + queue) & 1:
            return
        status = await host.ring_status(queue)
        missing = [job.label for job in watch.jobs if job.record is None]
        if missing:
            self.problem(f"ring {queue} drained with {len(missing)} jobs from before the request open, first {missing[0]}")
        if not status & RING_STATUS_PAUSED or status & RING_STATUS_DRAINING:
            self.problem(f"ring {queue} STATUS 0x{status:x} after DRAINED")
        early = [job.label for job in self.bench.jobs.values() if job.queue == queue and job.submitted > watch.cycle and job.record is not None]
        if early:
            self.problem(f"ring {queue}: {early[0]} completed during the drain although announced after the request")
        ring.drain = None
        await self.env.cycles(self.prng.randint(0, 300))
        await host.set_ring_control(queue, 0)
        self.log.info("ring %d drained in %d cycles and resumed", queue, self.env.cycle - watch.cycle)

    async def abort(self, queue=None):
        queue = self.prng.randrange(RING_COUNT) if queue is None else queue
        ring = self.rings[queue]
        if ring.busy:
            return
        host = self.bench.host
        jobs = [job for job in self.bench.jobs.values() if job.queue == queue and job.record is None]
        streams = [stream for stream in self.streams if stream.ring == queue]

        # Hold the ring's sequences until every job of the abort has its record
        for stream in streams:
            stream.holds.add(f"abort of ring {queue}")
        for job in jobs:
            if job.record_tag is None:
                job.allowed.add(Status.ABORTED)
        await host.set_ring_control(queue, RING_CTRL_ABORT | (RING_CTRL_PAUSE if ring.paused else 0))
        ring.pause_head = None
        ring.abort = AbortWatch(queue, jobs, self.env.cycle, streams)
        self.counts["aborts"] += 1
        self.log.info("ring %d aborted with %d jobs open", queue, len(jobs))

    async def advance_abort(self, queue):
        ring = self.rings[queue]
        watch = ring.abort
        if watch is None:
            return
        if not watch.status_clear:
            status = await self.bench.host.ring_status(queue)
            watch.status_clear = not status & RING_STATUS_ABORTING
        if not watch.status_clear or any(job.record is None for job in watch.jobs):
            return
        aborted = sum(job.record.status == Status.ABORTED for job in watch.jobs)
        self.counts["jobs aborted"] += aborted

        # Run aborted attention jobs without new rows again later, on sequences without error blocks
        for job in watch.jobs:
            stream = job.stream
            if job.record.status != Status.ABORTED or stream is None or stream.error_blocks or job.new_bits is not None or getattr(job, "batch", False):
                continue
            if isinstance(job.descriptor, AttentionDescriptor) and job.result.status == Status.SUCCESS:
                stream.replays.append(job)
        for stream in watch.streams:
            stream.holds.discard(f"abort of ring {queue}")
            self.find_repairs(stream)
        ring.abort = None
        self.log.info("ring %d abort finished after %d cycles: %d of %d jobs aborted", queue, self.env.cycle - watch.cycle, aborted, len(watch.jobs))

    # Bus errors

    async def fault(self):
        faults = self.profile.faults
        kind = self.prng.choices(list(faults), list(faults.values()))[0]
        base = kind.removesuffix(" beat")
        if base in ("q read", "new rows read", "append write", "output write", "lse write"):
            await self.attention(fault=kind)
        elif kind == "descriptor read":
            await self.descriptor_fault()
        elif base == "kv read":
            await self.kv_fault(beat=kind != base)
        elif base in ("copy read", "copy write"):
            await self.copy_fault(kind)
        elif kind == "table line after invalidation":
            await self.table_fault()
        else:
            await self.record_fault()

    async def descriptor_fault(self):
        """Announce a decode whose descriptor read fails once, so that it must complete with tag 0."""
        stream = self.pick_stream(clean=True)
        if stream is None or not await self.room(stream.ring):
            return
        host = self.bench.host
        queue = stream.ring
        address = host.rings[queue] + DESCRIPTOR_BYTES * host.tails[queue]
        error = self.env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, ids={CONTROL_READ_ID}, bursts=1)
        slot = self.prng.choice(self.slots_for(stream.layout))
        qtok = self.prng.randint(1, min(MAX_QUERY_TOKENS, MAX_ROWS // host.slots[slot].group))
        seq = stream.seq
        descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=0, end=seq.length, qpos0=max(0, seq.length - qtok))
        job = await self.submit(queue, descriptor, f"decode on {stream.name} with an unreadable descriptor", model=False, record_tag=0)
        job.result = self.bench.engine.unreadable(queue, job.index)
        self.armed.append((job, error))
        self.counts["descriptor read errors"] += 1

    async def kv_fault(self, beat=False):
        """Fail every read of one block's frame, or of one beat of one of its planes, for a while, with jobs on it still open."""
        streams = [stream for stream in self.streams if stream.movable and not self.appended_blocks(stream)]
        if not streams:
            return
        stream = self.prng.choice(streams)
        block = self.full_block(stream, (PageFormat.BF16, PageFormat.FP8, PageFormat.COMPRESSED))
        if block is None or self.commands_reading(stream.seq.entries[block].page):
            return
        pages = self.bench.host.pages
        frame = stream.seq.entries[block].page
        until = self.env.cycle + self.prng.randint(1000, 20000)
        if beat:
            plane = self.prng.randrange(2)
            line = self.prng.randrange(self.plane_lines(stream, block)[plane])
            address = pages.plane_address(frame, plane) + LINE_BYTES * line
            error = self.env.mem.inject_error(address, LINE_BYTES, write=False, port=f"r{plane}", ids=KV_READ_IDS)
            stream.faults[block] = FaultWindow(error, until, plane, line)
            where = f"line {line} of the {'KV'[plane]} plane of frame {frame}"
        else:
            error = self.env.mem.inject_error(pages.frame_address(frame), 1 << pages.frame_shift, write=False)
            stream.faults[block] = FaultWindow(error, until)
            where = f"frame {frame}"

        # Jobs already open may or may not have read the frame
        for job in self.open_jobs(stream):
            if isinstance(job.descriptor, AttentionDescriptor) and self.meets_window(stream, job.descriptor, block):
                job.allowed.add(Status.BUS_ERROR)
        self.counts[f"kv read {'beat ' if beat else ''}errors"] += 1
        self.log.info("%s block %d: reads of %s fail until cycle %d", stream.name, block, where, until)

    def close_faults(self, stream):
        for block, window in list(stream.faults.items()):
            if self.env.cycle < window.until:
                continue
            if any(isinstance(job.descriptor, AttentionDescriptor) and self.meets_window(stream, job.descriptor, block) for job in self.open_jobs(stream)):
                continue
            self.env.mem.remove_error(window.error)
            del stream.faults[block]
            self.log.info("%s block %d: reads succeed again", stream.name, block)

    async def copy_fault(self, kind):
        """Copy or compress a full page with one failing copy read or copy write, on its first burst or on one random beat."""
        stream = self.pick_stream(movable=True)
        if stream is None:
            return
        block = self.full_block(stream, (PageFormat.BF16, PageFormat.FP8, PageFormat.COMPRESSED))
        queue = self.prng.randrange(RING_COUNT)
        if block is None or not await self.room(queue):
            return
        host = self.bench.host
        source = stream.seq.entries[block].page
        if self.commands_reading(source):
            return
        target = host.pages.alloc()
        if not stream.layout.fp8 and stream.seq.entries[block].format == PageFormat.BF16 and self.prng.random() < 0.5:
            slot = self.prng.choice(self.slots_for(stream.layout, bf16_size=True))
            descriptor = CompressDescriptor(host.take_tag(), slot, host.generations[slot], source, target)
            label = f"compress of {stream.name} block {block}, {kind} fails"
            raw = stream.seq.config.plane_bytes() // LINE_BYTES
            lines = [raw, raw]
            if kind == "copy write beat":
                result_format, k_data, v_data = compress_page(host.read_plane(stream.seq, block, 0).ravel(), host.read_plane(stream.seq, block, 1).ravel())
                lines = [-(-len(k_data) // LINE_BYTES), -(-len(v_data) // LINE_BYTES)]
        else:
            lines = list(self.plane_lines(stream, block))
            descriptor = CopyDescriptor(host.take_tag(), source, target, *lines)
            label = f"copy of {stream.name} block {block}, {kind} fails"

        # Fail the first burst, or one random beat of a plane that the command moves
        if kind.endswith(" beat"):
            plane = self.prng.choice([plane for plane in (0, 1) if lines[plane]])
            line = self.prng.randrange(lines[plane])
            label += f" at line {line} of the {'KV'[plane]} plane"
        if kind == "copy read":
            error = self.env.mem.inject_error(host.pages.frame_address(source), 1 << host.pages.frame_shift, write=False, port="r1", ids={COPY_READ_ID}, bursts=1)
        elif kind == "copy write":
            error = self.env.mem.inject_error(host.pages.frame_address(target), 1 << host.pages.frame_shift, read=False, ids={COPY_WRITE_ID}, bursts=1)
        elif kind == "copy read beat":
            error = self.env.mem.inject_error(host.pages.plane_address(source, plane) + LINE_BYTES * line, LINE_BYTES, write=False, port="r1", ids={COPY_READ_ID}, bursts=1)
        else:
            error = self.env.mem.inject_error(host.pages.plane_address(target, plane) + LINE_BYTES * line, LINE_BYTES, read=False, ids={COPY_WRITE_ID}, bursts=1)
        job = await self.submit(queue, descriptor, label)
        self.armed.append((job, error))
        if job.result.status == Status.SUCCESS:
            self.restate(job, Status.BUS_ERROR)
        self.counts[f"{kind} errors"] += 1

    def line_decode(self, stream, line, label):
        """A decode whose range starts in the given block-table line and runs to the end of the sequence."""
        seq = stream.seq
        first = line * LINE_ENTRIES * seq.page
        last = min(seq.length, (line + 1) * LINE_ENTRIES * seq.page) - 1
        start = self.prng.randint(first, last)
        slot = self.prng.choice(self.slots_for(stream.layout))
        config = self.bench.host.slots[slot]
        qtok = self.prng.randint(1, max(1, min(MAX_QUERY_TOKENS, MAX_ROWS // config.group, seq.length - start)))
        descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=start, end=seq.length, qpos0=seq.length - qtok)
        return descriptor, f"{label} on {stream.name} slot {slot} [{start}, {seq.length}) qtok {qtok}"

    async def table_fault(self):
        """Read a block-table line, invalidate its sequence, and fail the next read of the line once."""
        if self.table_faults:
            return False
        streams = [stream for stream in self.streams if stream.movable and stream.seq.length > 0 and not self.open_jobs(stream)]
        if not streams:
            return False
        stream = self.prng.choice(streams)
        if not await self.room(stream.ring):
            return False
        seq = stream.seq
        line = self.prng.randrange((seq.length - 1) // (LINE_ENTRIES * seq.page) + 1)
        fault = TableFault(stream, line, self.prng.random() < 0.3)
        stream.holds.add("table line fault")

        # Read the line into the cache first
        descriptor, label = self.line_decode(stream, line, f"decode reading table line {line}")
        fault.warm = await self.submit(stream.ring, descriptor, label, stream)
        self.table_faults.append(fault)
        self.counts["table line errors after an invalidation"] += 1
        self.log.info("%s: table line %d fails on its first read after the next invalidation", stream.name, line)
        return True

    async def advance_table_fault(self, fault):
        stream = fault.stream
        host = self.bench.host
        seq = stream.seq
        line_address = seq.bt_addr + LINE_BYTES * fault.line

        # Invalidate once the line has been read, again if the invalidation was aborted
        if fault.state == "warm":
            if fault.warm.record is None or (fault.invalidation is not None and fault.invalidation.record is None):
                return
            if fault.invalidation is None or fault.invalidation.record.status != Status.SUCCESS:
                queue = self.prng.randrange(RING_COUNT)
                if not await self.room(queue):
                    return
                descriptor = InvalidateDescriptor(host.take_tag(), None if fault.invalidate_all else seq.sequence)
                what = "invalidate all" if fault.invalidate_all else f"invalidate {stream.name}"
                fault.invalidation = await self.submit(queue, descriptor, f"{what} ahead of the failing table line {fault.line}")
                return
            fault.state = "arm"

        # Fail the first read of the line after the invalidation's record
        if fault.state == "arm":
            if not await self.room(stream.ring):
                return
            fault.since = self.record_write_cycle(fault.invalidation.record)
            fault.error = self.env.mem.inject_error(line_address, LINE_BYTES, write=False, ids={CONTROL_READ_ID}, bursts=1)
            descriptor, label = self.line_decode(stream, fault.line, f"decode meeting failing table line {fault.line}")
            fault.failing = await self.submit(stream.ring, descriptor, label, stream)
            if fault.failing.result.status == Status.SUCCESS:
                self.restate(fault.failing, Status.BUS_ERROR)
            fault.state = "fail"
            return

        # Check that the failing read came after the invalidation, then read the line once more
        if fault.state == "fail":
            job = fault.failing
            if job.record is None or not await self.room(stream.ring):
                return
            self.env.mem.remove_error(fault.error)
            # Leave out reads from before the warming decode, because an earlier fault on the same line has its own failed read
            reads = [
                txn
                for txn in self.env.mem.r0.log
                if txn.id == CONTROL_READ_ID and txn.overlaps(line_address, line_address + LINE_BYTES) and txn.issue_cycle >= fault.warm.submitted
            ]
            self.log.info("%s: reads of table line %d: %s, invalidation record at cycle %d", stream.name, fault.line, ", ".join(f"cycle {txn.issue_cycle} resp {txn.resp}" for txn in reads), fault.since)
            if job.record.status == Status.BUS_ERROR:
                failed = [txn for txn in reads if txn.resp != 0]
                if fault.error.hits != 1 or not failed:
                    self.problem(f"{job.label}: bus error, but the table line read failed {fault.error.hits} times")
                elif min(txn.issue_cycle for txn in failed) <= fault.since:
                    self.problem(f"{job.label}: the failing table line read was issued at cycle {min(txn.issue_cycle for txn in failed)}, before the invalidation's record at {fault.since}")
                else:
                    self.counts["table line errors met after an invalidation"] += 1
            elif job.record.status == Status.SUCCESS:
                later = [txn.issue_cycle for txn in reads if txn.issue_cycle > fault.since]
                self.problem(f"{job.label}: success, with {len(later)} reads of its table line after the invalidation's record at cycle {fault.since} ({later})")
            descriptor, label = self.line_decode(stream, fault.line, f"decode reading table line {fault.line} again")
            await self.submit(stream.ring, descriptor, label, stream)
            stream.holds.discard("table line fault")
            self.table_faults.remove(fault)
            self.log.info("%s: table line %d failure done, %s", stream.name, fault.line, job.record.status_name.lower())

    async def record_fault(self):
        """Fail the write of a record a little ahead of CRING_TAIL."""
        host = self.bench.host
        tail = await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF
        index = (tail + self.prng.randint(1, 3)) % host.cring_size
        address = host.cring_base + RECORD_BYTES * index
        self.record_faults.append(self.env.mem.inject_error(address, RECORD_BYTES, read=False, ids={RECORD_WRITE_ID}, bursts=1))
        self.counts["record write errors"] += 1

    def release_faults(self):
        # Disarm the error of a job that completed without meeting it (aborted or lost to the reset), so its repeat is not hit
        for job, error in list(self.armed):
            if job.record is not None:
                self.env.mem.remove_error(error)
                self.armed.remove((job, error))
        for stream, job, hold in list(self.fault_jobs):
            if job.record is not None:
                stream.holds.discard(hold)
                self.fault_jobs.remove((stream, job, hold))

    # Record cycles

    def index_bus_logs(self):
        """Index record writes by their first byte and control reads by line, for the logs not yet seen."""
        log = self.env.mem.w.log
        position = self.logged["w"]
        while position < len(log) and (log[position].first_byte is not None or log[position].dropped):
            txn = log[position]
            if txn.id == RECORD_WRITE_ID:
                self.record_writes[txn.first_byte] = txn
            position += 1
        self.logged["w"] = position
        log = self.env.mem.r0.log
        for txn in log[self.logged["r0"] :]:
            if txn.id == CONTROL_READ_ID:
                for address in range(txn.addr & ~(LINE_BYTES - 1), txn.end_addr, LINE_BYTES):
                    self.control_reads.setdefault(address, []).append(txn)
        self.logged["r0"] = len(log)

    def dispatch_window(self, job):
        """Earliest and latest dispatch cycle the bus shows, or None where it shows nothing.

        The descriptor's data must have arrived before dispatch, and the job's first Q request
        cannot come before it.
        """
        reads = [txn for txn in self.control_reads.get(getattr(job, "address", -1), []) if txn.issue_cycle >= job.submitted - 8 and txn.first_cycle is not None]
        earliest = min(txn.first_cycle for txn in reads) if reads else None
        latest = None
        if earliest is not None and isinstance(job.descriptor, AttentionDescriptor) and job.record_tag is None:
            queries = [txn for txn in self.control_reads.get(job.descriptor.q_addr, []) if txn.issue_cycle >= earliest]
            latest = min((txn.valid_cycle for txn in queries), default=None)
        return earliest, latest

    def job_writes(self, job, since):
        """Output, LSE and append write bursts of an attention job, issued from since on and answered."""
        descriptor = job.descriptor
        config = job.slot_config
        rows = config.group * descriptor.qtok
        writes = self.bench.writes_of(descriptor.out_addr, 2 * rows * config.head_dim, ids={OUTPUT_WRITE_ID})
        writes += self.bench.writes_of(descriptor.lse_addr, 4 * rows, ids={OUTPUT_WRITE_ID})
        if descriptor.new_rows and job.stream is not None:
            writes += self.bench.append_writes(job.stream.seq, descriptor.qpos0, descriptor.new_rows)
        return [txn for txn in writes if txn.issue_cycle >= since and txn.done_cycle is not None]

    def check_cycles(self, job, record):
        """Check the cycles field against the dispatch window and the record's own write on the bus."""
        self.index_bus_logs()
        host = self.bench.host
        write = self.record_writes.get(host.cring_base + RECORD_BYTES * record.slot_index)
        if write is None or write.first_cycle is None:
            self.problem(f"{job.label}: no write of its record was seen")
            return
        self.slot_reads[write.first_byte] = self.env.cycle
        if record.write_failed:
            self.counts["records whose write failed"] += 1
        earliest, latest = self.dispatch_window(job)
        if earliest is None:
            self.problem(f"{job.label}: no read of its descriptor was seen")
            return

        # Bound the count by the longest and the shortest span the bus allows
        # End the longest span at the record's AWVALID, because the record is handed to the write master before it
        longest = min(write.valid_cycle, write.first_cycle) - earliest + CYCLES_SLACK
        if record.cycles > longest:
            self.problem(f"{job.label}: record cycles {record.cycles}, but at most {longest - CYCLES_SLACK} cycles passed from its descriptor data to the record's AWVALID")
        # End the shortest span at the job's last write response, because the count stops when the record is handed to the write master and leaves out its wait for the write channel
        if latest is not None:
            responses = [txn.done_cycle for txn in self.job_writes(job, earliest)]
            if responses:
                shortest = max(responses) - latest - CYCLES_SLACK
                if record.cycles < shortest:
                    self.problem(f"{job.label}: record cycles {record.cycles}, but at least {shortest + CYCLES_SLACK} cycles passed from its Q request to its last write response")
                self.counts["records with both cycle bounds"] += 1
        elif record.cycles == 0 and record.status != Status.ABORTED and job.record_tag != 0:
            self.problem(f"{job.label}: record cycles 0")

    # Enable

    async def toggle_enable(self):
        """Clear CTRL.ENABLE for a while: no ring may dispatch and CYCLES must stop, while dispatched jobs finish."""
        if any(ring.abort is not None for ring in self.rings):
            return
        host = self.bench.host
        apb = self.env.apb
        await apb.write(REG_CTRL, 0)
        self.log.info("CTRL.ENABLE cleared at cycle %d", self.env.cycle)
        await self.env.cycles(SETTLE_CYCLES)
        heads = [await host.refresh_head(queue) for queue in range(RING_COUNT)]
        cycles = await apb.read(REG_CYCLES)

        # Commit a slot under its queued jobs and abort a ring while nothing may dispatch
        aborted = None
        if self.profile.disabled_control:
            if self.prng.random() < 0.5:
                await self.commit_queued(self.prng.randrange(SLOT_COUNT), heads, "CTRL.ENABLE clear")
            queue = self.prng.randrange(RING_COUNT)
            if self.prng.random() < 0.5 and not self.rings[queue].busy:
                await self.abort(queue)
                aborted = queue
        until = self.env.cycle + self.prng.randint(300, 4000)
        while self.env.cycle < until:
            await self.env.cycles(200)
            await self.bench.collect()

        # Let the abort finish, because its descriptors complete as aborted even with CTRL.ENABLE clear
        if aborted is not None:
            jobs = self.rings[aborted].abort.jobs
            deadline = self.env.cycle + 40_000
            while any(job.record is None for job in jobs) and self.env.cycle < deadline:
                await self.env.cycles(200)
                await self.bench.collect()
            missing = [job.label for job in jobs if job.record is None]
            if missing:
                self.problem(f"ring {aborted} aborted with CTRL.ENABLE clear, but {len(missing)} of its jobs have no record after 40,000 cycles, first {missing[0]}")
            self.counts["aborts with CTRL.ENABLE clear"] += 1
        after = [await host.refresh_head(queue) for queue in range(RING_COUNT)]
        if [head for queue, head in enumerate(after) if queue != aborted] != [head for queue, head in enumerate(heads) if queue != aborted]:
            self.problem(f"HEAD moved from {heads} to {after} with CTRL.ENABLE clear")
        counted = await apb.read(REG_CYCLES)
        if counted != cycles:
            self.problem(f"CYCLES moved from {cycles} to {counted} with CTRL.ENABLE clear")
        await apb.write(REG_CTRL, CTRL_ENABLE)
        self.log.info("CTRL.ENABLE set again at cycle %d", self.env.cycle)
        self.counts["enable toggles"] += 1

    # Completion ring

    def quiet_rings(self):
        return not self.migrations and not self.table_faults and not any(ring.busy or ring.paused for ring in self.rings)

    async def fill_completions(self):
        """Stop reading records until the completion ring is full, check the engine holds the rest back, then read them one at a time."""
        host = self.bench.host
        size = host.cring_size
        if not self.quiet_rings() or len([stream for stream in self.streams if stream.clean]) < 2:
            return False
        print(f"mix: completion ring fill starts at cycle {self.env.cycle} with {len(self.open_jobs())} jobs open", flush=True)
        host.record_budget = 0

        # Keep announcing decodes as the rings have room, until the completion ring is full
        jobs = []
        full = False
        deadline = self.env.cycle + 400_000
        while not full and len(jobs) < size + 8 and self.env.cycle < deadline:
            stream = self.pick_stream(clean=True)
            if stream is None:
                break
            if await self.room(stream.ring):
                slot = self.prng.choice(self.slots_for(stream.layout))
                seq = stream.seq
                qtok = self.prng.randint(1, min(2, MAX_ROWS // host.slots[slot].group))
                start = self.prng.randint(max(0, seq.length - seq.page), max(0, seq.length - 1))
                descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=start, end=seq.length, qpos0=max(0, seq.length - qtok))
                jobs.append(await self.submit(stream.ring, descriptor, f"decode on {stream.name} while records wait", stream))
            else:
                await self.env.cycles(200)
            tail = await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF
            full = (tail + 1) % size == host.cring_head

        # Wait for the rest of the records, which must fill the ring when enough jobs are open
        while not full and len(self.open_jobs()) >= size - 1 and self.env.cycle < deadline:
            await self.env.cycles(300)
            tail = await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF
            full = (tail + 1) % size == host.cring_head
        if not full and len(self.open_jobs()) >= size - 1:
            self.problem(f"completion ring of {size} not full by cycle {self.env.cycle} with {len(self.open_jobs())} jobs open")

        # Nothing may be written while the ring is full
        if full:
            since = self.env.cycle
            await self.env.cycles(self.prng.randint(1000, 4000))
            self.index_bus_logs()
            late = [txn for txn in self.env.mem.w.log if txn.id == RECORD_WRITE_ID and txn.issue_cycle > since]
            again = await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF
            if late or again != tail:
                self.problem(f"completion ring full at TAIL {tail}, but TAIL reads {again} and {len(late)} record writes followed")
            self.counts["completion ring fills"] += 1
            self.log.info("completion ring full at TAIL %d with %d jobs open", tail, len(self.open_jobs()))

        # Read the records back one at a time
        deadline = self.env.cycle + 1_000_000
        while any(job.record is None for job in jobs) and self.env.cycle < deadline:
            host.record_budget = 1
            await self.bench.collect()
            await self.env.cycles(self.prng.randint(20, 300))
        host.record_budget = None
        return True

    # Reset

    async def reset_phase(self):
        """Reset the block with jobs in flight, check the reset state, program it again and carry on."""
        if not self.quiet_rings():
            return False
        print(f"mix: reset phase starts at cycle {self.env.cycle} with {len(self.open_jobs())} jobs open", flush=True)
        for _ in range(self.prng.randint(2, 6)):
            await self.attention()
        await self.bench.collect()

        # Stop reading records until one to three more have been written, so that the reset finds some unread
        wanted = self.prng.randint(1, 3)
        deadline = self.env.cycle + 6000
        while len(self.unread_record_writes(done=True)) < wanted and self.open_jobs() and self.env.cycle < deadline:
            await self.env.cycles(20)
        await self.env.cycles(self.prng.randint(0, 60))

        # Reset the block and the memory paths together
        open_jobs = self.open_jobs()
        await self.env.reset(self.prng.randint(2, 20))

        # Take the records whose write had its response before the reset, and count the other jobs as lost
        kept = self.records_kept_over_reset()
        self.bench.host.records.extend(kept)
        self.bench.sync()
        lost = [job for job in open_jobs if job.record is None]
        for job in lost:
            job.record = CompletionRecord(job.key[2], LOST, job.queue, job.index, 0, 0, 0, 0, 0, 0)
        self.counts["records kept over the reset"] += len(kept)
        self.counts["jobs lost to the reset"] += len(lost)
        self.log.info("reset at cycle %d with %d jobs open: %d records kept, %d jobs lost", self.env.cycle, len(open_jobs), len(kept), len(lost))
        await self.check_reset_state()

        # Program the block again, with the model's slots back at generation 0
        host = self.bench.host
        self.old_rings.append((host.cring_base, host.cring_base + RECORD_BYTES * host.cring_size))

        # Count failed record writes afresh, because the reset may have dropped some of them
        self.record_faults = []
        self.failed_before_reset = self.counts["records whose write failed"]
        self.bench.engine.state = EngineState(build=self.build)
        self.bench.engine.translations = TranslationTracker()
        host.pending.clear()
        self.rings = [RingControl() for _ in range(RING_COUNT)]
        await self.program_rings()
        await self.program_slots(again=True)
        self.release_faults()
        for stream in self.streams:
            stream.holds = {hold for hold in stream.holds if not hold.startswith("abort")}
            self.find_repairs(stream)
        self.counts["resets"] += 1
        return True

    def unread_record_writes(self, done=False):
        """Record writes to the slots from CRING_HEAD on that were issued after the host last read each slot.

        Records are written in ring order, so the first slot without such a write ends the list.
        """
        host = self.bench.host
        self.index_bus_logs()
        found = []
        for number in range(host.cring_size - 1):
            address = host.cring_base + RECORD_BYTES * ((host.cring_head + number) % host.cring_size)
            txn = self.record_writes.get(address)
            if txn is None or txn.issue_cycle <= self.slot_reads.get(address, self.ring_programmed):
                break
            found.append(txn)
        return [txn for txn in found if txn.done_cycle is not None] if done else found

    def records_kept_over_reset(self):
        """Records written but not yet read at the reset, from the writes that had their response.

        The interconnect reset drops a record write still waiting for its response, so its job
        is lost.
        """
        host = self.bench.host
        kept = []
        for txn in self.unread_record_writes():
            if txn.done_cycle is None:
                continue
            index = (txn.first_byte - host.cring_base) // RECORD_BYTES
            failed = self.env.mem.failed_writes.pop(txn.first_byte, None)
            raw = failed.data if failed is not None else host.memory.read(txn.first_byte, RECORD_BYTES)
            record = CompletionRecord.decode(raw, index)
            record.write_failed = failed is not None
            BINS.record(record)
            host.pending.pop((record.queue, record.ring_index), None)
            self.log.info("kept over the reset: %s", record)
            kept.append(record)
        return kept

    async def check_reset_state(self):
        if int(self.dut.irq.value):
            self.problem("irq high after reset")
        for offset, register in sorted(register_map(self.build).items()):
            if register.access == "WO":
                continue
            value = await self.env.apb.read(offset)
            if value != register.reset:
                self.problem(f"{register.name} reads 0x{value:x} after reset, expected 0x{register.reset:x}")

        # Check the block starts nothing before it is enabled
        counts = [len(port.log) for port in self.env.mem.ports]
        await self.env.cycles(200)
        if [len(port.log) for port in self.env.mem.ports] != counts or self.env.mem.busy():
            self.problem("AXI traffic after reset with CTRL.ENABLE clear")

    # Abort against a run without it

    async def abort_replay(self):
        """Run a batch of decodes with one ring aborted, then the same batch again without the abort, and compare."""
        homes = sorted({stream.ring for stream in self.streams if stream.clean})
        if not self.quiet_rings() or not homes:
            return False
        host = self.bench.host
        queue = self.prng.choice(homes)
        print(f"mix: abort replay on ring {queue} starts at cycle {self.env.cycle}", flush=True)
        batch = []
        for number in range(self.prng.randint(6, 12)):
            streams = [stream for stream in self.streams if stream.clean and (stream.ring == queue or number % 3)]
            stream = self.prng.choice(streams) if streams else None
            if stream is None or not await self.room(stream.ring):
                continue
            ring = stream.ring
            slot = self.prng.choice(self.slots_for(stream.layout))
            seq = stream.seq
            qtok = self.prng.randint(1, min(4, MAX_ROWS // host.slots[slot].group))
            start = self.prng.randint(max(0, seq.length - 2 * seq.page), max(0, seq.length - 1))
            descriptor = self.bench.attention(seq, slot, self.rng, qtok=qtok, start=start, end=seq.length, qpos0=max(0, seq.length - qtok))
            job = await self.submit(ring, descriptor, f"batch decode {number} on {stream.name} ring {ring}", stream)
            job.batch = True
            batch.append(job)
        await self.env.cycles(self.prng.randint(0, 1500))
        await self.abort(queue)
        watch = self.rings[queue].abort
        deadline = self.env.cycle + 1_000_000
        while (self.rings[queue].abort is not None or any(job.record is None for job in batch)) and self.env.cycle < deadline:
            await self.advance()
            await self.idle_short()
        if watch is None or any(job.record is None for job in batch):
            self.problem(f"abort of ring {queue} or its batch did not finish")
            return True

        # Let the repeats of appends that the abort cut short go first, so that the block holds every row again
        streams = [stream for stream in self.streams if any(job.stream is stream for job in batch)]
        while any(stream.repairs or self.blocking_holds(stream) for stream in streams) and self.env.cycle < deadline:
            await self.advance()
            await self.idle_short()

        # Run every batch job again with fresh output buffers and no abort
        again = [await self.replay(job, f"replay of {job.label}") for job in batch]
        await self.bench.wait(jobs=again)

        # Compare with the first run where it completed, and with the model's first answer where it was aborted
        # Leave out FP8 sequences whose rows a repeat wrote again between the runs, because the repeat may quantize them with another slot's scales
        aborted = 0
        for first, second in zip(batch, again):
            if self.requantized(first, second):
                self.counts["batch jobs left out after a repeat on their FP8 sequence"] += 1
                continue
            if first.record.status == Status.ABORTED:
                aborted += 1
                same = self.same_as_model(first, second)
            else:
                same = first.record.status == second.record.status and self.outputs(first) == self.outputs(second)
            if not same:
                self.problem(f"{first.label}: status, outputs or LSE of the run without the abort of ring {queue} differ from the first run")
        self.counts["jobs compared with a run without the abort"] += len(batch)
        self.counts["aborted batch jobs compared with a run without the abort"] += aborted
        self.log.info("abort of ring %d: %d batch jobs, %d of them aborted, each run again without the abort", queue, len(batch), aborted)
        return True

    def requantized(self, first, second):
        stream = first.stream
        if stream is None or not stream.layout.fp8:
            return False
        return any(getattr(job, "kind", None) == "repeat" and first.submitted <= job.submitted <= second.submitted for job in stream.jobs)

    def outputs(self, job):
        """Output rows and LSE of a finished attention job, as bytes."""
        config = job.slot_config
        rows = config.group * job.descriptor.qtok
        memory = self.bench.host.memory
        return memory.read(job.descriptor.out_addr, 2 * rows * config.head_dim), memory.read(job.descriptor.lse_addr, 4 * rows)

    def same_as_model(self, first, second):
        """True when a job run again gives the status, outputs and LSE the model gave for the first run."""
        if first.result.status != second.record.status:
            return False
        if second.record.status != Status.SUCCESS:
            return True
        expected = {write.kind: write.data for write in first.result.writes if write.kind in ("output", "lse")}
        got_out, got_lse = self.outputs(second)
        return got_out == expected.get("output") and got_lse == expected.get("lse")

    async def replay(self, job, label):
        """Announce an attention job again with its own Q and range, fresh output buffers and the slot's generation."""
        host = self.bench.host
        old = job.descriptor
        head_dim = host.slots[old.slot].head_dim
        descriptor = replace(
            old,
            tag=host.take_tag(),
            generation=host.generations[old.slot],
            out_addr=host.buffers.alloc(MAX_ROWS * head_dim * 2),
            lse_addr=host.buffers.alloc(MAX_ROWS * 4),
        )
        again = await self.submit(job.queue if job.stream is None else job.stream.ring, descriptor, label, job.stream)
        again.kind = "replay"
        again.replay_of = job
        return again

    async def replay_aborted(self, stream):
        """Run an aborted attention job of the stream again, and compare it with the model's first answer."""
        job = stream.replays[0]
        if not await self.room(stream.ring):
            return
        stream.replays.pop(0)
        await self.replay(job, f"replay of aborted {job.label}")
        self.counts["aborted jobs run again"] += 1

    def check_replay(self, job, record):
        """A replay under the first run's slot configuration must give the model's first answer bit for bit."""
        first = getattr(job, "replay_of", None)
        if first is None or first.record.status != Status.ABORTED or job.slot_config is not first.slot_config:
            return

        # Leave out FP8 sequences, because a repeated append may quantize its rows with another slot's scales
        if job.stream is None or job.stream.layout.fp8:
            return
        if first.result.status != Status.SUCCESS or job.result.status != Status.SUCCESS:
            return
        if record.status in job.allowed and record.status != job.result.status:
            return
        if not self.same_as_model(first, job):
            self.problem(f"{job.label}: {record.status_name.lower()}, outputs or LSE differ from the model's answer for the aborted run")
        else:
            self.counts["aborted jobs equal to the model's first answer"] += 1

    # Loop

    def problem(self, text):
        self.log.error("%s", text)
        self.problems.append(text)

    async def advance(self):
        await self.bench.collect()
        await self.poll_registers()
        for queue in range(RING_COUNT):
            await self.advance_abort(queue)
            await self.advance_drain(queue)
            await self.advance_pause(queue)
        for move in list(self.migrations):
            await self.advance_migration(move)
        for fault in list(self.table_faults):
            await self.advance_table_fault(fault)
        self.release_faults()
        for stream in self.streams:
            self.close_faults(stream)
            if not self.blocking_holds(stream):
                self.find_repairs(stream)
                if stream.repairs:
                    await self.repair(stream)
            if stream.replays and stream.clean and not stream.migrating:
                await self.replay_aborted(stream)

    def blocking_holds(self, stream):
        """Holds that also keep repeats back; a migration's own hold lets them through, so that its copy carries their rows."""
        return [hold for hold in stream.holds if not hold.endswith("migration")]

    async def idle(self):
        await self.env.cycles(self.prng.choice([50, 200, 800, 3000]))

    async def step(self, action):
        if action == "attention":
            await self.attention()
        elif action == "copy":
            await self.copy()
        elif action == "compress":
            await self.compress()
        elif action == "migrate":
            await self.migrate()
        elif action == "migrate_tail":
            await self.migrate(tail=True)
        elif action == "invalidate":
            await self.invalidate()
        elif action == "slot_rewrite":
            await self.slot_rewrite()
        elif action == "slot_commit":
            await self.slot_commit()
        elif action == "control_burst":
            await self.control_burst()
        elif action == "pause":
            await self.pause()
        elif action == "drain":
            await self.drain()
        elif action == "abort":
            await self.abort()
        elif action == "enable":
            await self.toggle_enable()
        elif action == "fault":
            await self.fault()
        elif action == "memory":
            self.memory_profile()
        else:
            await self.idle()

    async def run_phase(self, phase):
        if phase == "reset":
            done = await self.reset_phase()
        elif phase == "fill completions":
            done = await self.fill_completions()
        elif phase == "table line fault":
            done = await self.table_fault()
        else:
            done = await self.abort_replay()
        if done:
            print(f"mix: {phase} phase {'started' if phase == 'table line fault' else 'done'} at cycle {self.env.cycle}", flush=True)
        return done

    async def run(self):
        # Take one random action per step, after checking records and moving open procedures on
        names = list(self.profile.actions)
        weights = [self.profile.actions[name] for name in names]
        pending = list(PHASES)
        for number in range(self.steps):
            await self.advance()
            due = [phase for phase in pending if self.phase_steps[phase] <= number]
            if due and await self.run_phase(due[0]):
                pending.remove(due[0])
                continue
            action = self.prng.choices(names, weights)[0]
            await self.step(action)
            gap = self.prng.choice(self.profile.gaps) if self.profile.gaps else 0
            if gap:
                await self.env.cycles(gap)
            if number % 10 == 0:
                print(f"mix: step {number} of {self.steps} at cycle {self.env.cycle}, {len(self.bench.jobs)} jobs, {len(self.open_jobs())} open", flush=True)

        # Run the phases still due once the rings are quiet
        deadline = self.env.cycle + 2_000_000
        for ring in self.rings:
            if ring.paused and ring.pause_until is not None:
                ring.pause_until = self.env.cycle
        for phase in pending:
            while not await self.run_phase(phase):
                if self.env.cycle > deadline:
                    raise AssertionError(f"mix: no quiet moment for the {phase} phase ({self.env.describe()})")
                await self.advance()
                await self.idle_short()
        await self.finish()

    def describe(self):
        """Bus state and what the mix still waits for, for the watchdog message."""
        rings = [("paused " if ring.paused else "") + ("draining " if ring.drain else "") + ("aborting" if ring.abort else "") for ring in self.rings]
        moves = [f"{move.stream.name} block {move.block} in {move.state}" for move in self.migrations]
        moves += [f"{fault.stream.name} table line {fault.line} in {fault.state}" for fault in self.table_faults]
        holds = {stream.name: sorted(stream.holds) + [f"{len(stream.repairs)} repeats"] for stream in self.streams if stream.holds or stream.repairs}
        return f"{self.env.describe()}, rings {rings}, migrations {moves}, holds {holds}, {self.open_job_list()}, registers {self.registers}"

    def open_job_list(self):
        """Count and label of every open job, on one line."""
        labels = [job.label for job in self.open_jobs()]
        return f"{len(labels)} open jobs {labels}"

    async def poll_registers(self):
        """Keep the block's own view of the rings for the watchdog message.

        Read the registers only after 20,000 cycles without AXI progress, so that a passing run keeps
        exactly the timing it has without this view.
        """
        if self.env.watchdog.idle < 20_000 or self.env.cycle < self.registers.get("cycle", 0) + 5000:
            return
        apb = self.env.apb
        registers = {"CTRL": await apb.read(REG_CTRL), "STATUS": await apb.read(REG_STATUS), "CRING_TAIL": await apb.read(REG_CRING_TAIL)}
        for queue in range(RING_COUNT):
            head = await apb.read(ring_register(queue, RING_HEAD))
            tail = await apb.read(ring_register(queue, RING_TAIL))
            status = await apb.read(ring_register(queue, RING_STATUS))
            registers[f"ring {queue}"] = f"HEAD {head} TAIL {tail} STATUS 0x{status:x}"
        registers["cycle"] = self.env.cycle
        self.registers = registers

    def busy(self):
        return (
            self.open_jobs()
            or self.migrations
            or self.table_faults
            or any(stream.repairs or stream.replays for stream in self.streams)
            or any(ring.busy or ring.paused for ring in self.rings)
        )

    async def finish(self, timeout_cycles=2_000_000):
        self.log.info("stimulus done at cycle %d, finishing %d open jobs", self.env.cycle, len(self.open_jobs()))
        deadline = self.env.cycle + timeout_cycles
        for ring in self.rings:
            if ring.paused and ring.pause_until is not None:
                ring.pause_until = self.env.cycle
        while self.busy():
            if self.env.cycle > deadline:
                raise AssertionError(f"mix not finished within {timeout_cycles} cycles: {self.open_job_list()}, {len(self.migrations)} migrations ({self.env.describe()})")
            await self.advance()
            await self.idle_short()

        # Collect once more after a quiet spell, so that a late duplicate record is seen
        self.churning = False
        await self.env.cycles(500)
        await self.bench.collect()
        hits = sum(error.hits for error in self.record_faults)
        failed = self.counts["records whose write failed"] - self.failed_before_reset
        if hits != failed:
            self.problem(f"{hits} record writes failed since the reset, but {failed} records were read from failed writes")
        self.report()
        if self.problems:
            raise AssertionError("\n".join(self.problems[:8]))
        self.bench.check(memory=False)
        self.bench.check_memory(ignore=self.old_rings)
        await self.env.finish()

    async def idle_short(self):
        try:
            await self.env.wait_irq(300)
        except AssertionError:
            pass

    def write_trace(self, name="bus_trace.txt"):
        """Write every AXI transaction, in order of its address handshake, when SK_MIX_TRACE is set."""
        if os.environ.get("SK_MIX_TRACE", "0") in ("", "0") or self.env is None:
            return
        transactions = sorted((txn for port in self.env.mem.ports for txn in port.log), key=lambda txn: (txn.issue_cycle, txn.port))
        with open(name, "w") as trace:
            trace.write("port kind id addr beats valid issue first done resp\n")
            for txn in transactions:
                trace.write(f"{txn.port} {txn.kind} {txn.id} 0x{txn.addr:x} {txn.length} {txn.valid_cycle} {txn.issue_cycle} {txn.first_cycle} {txn.done_cycle} {txn.resp}\n")
        print(f"mix: {len(transactions)} bus transactions written to {name}", flush=True)

    def report(self):
        statuses = Counter(job.record.status_name.lower() for job in self.bench.jobs.values() if job.record is not None)
        self.log.info("seed %d: %d descriptors in %d cycles, statuses %s", self.seed, len(self.bench.jobs), self.env.cycle, dict(sorted(statuses.items())))
        self.log.info("actions: %s", dict(sorted(self.counts.items())))
        self.log.info("attention shapes (D, P, format, G, qtok): %d distinct", len(self.shapes))
        print(f"mix: seed {self.seed}, {len(self.bench.jobs)} descriptors, {self.bench.matched} matched the model, {len(self.bench.errors)} mismatches, {len(self.problems)} other problems", flush=True)
