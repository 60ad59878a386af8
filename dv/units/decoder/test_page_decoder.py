# Page decoder unit tests

import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import cocotb_tools.runner
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
if str(REPOSITORY / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(REPOSITORY / "dv" / "model"))

from sk_model import codec  # noqa: E402

CYCLE_LIMIT = 400000
STALL_LIMIT = 5000

FMT_BF16, FMT_FP8, FMT_COMP = 0, 1, 2
EV_ERROR = 0
ST_FORMAT, ST_DECODE = 5, 6
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
PAGE_CODE = {16: 0, 32: 1, 64: 2}
BF16_SPECIALS = [0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7F81]
FIELD_END = 2**32 - 1

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    return Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim")).resolve()


def listed_sources(rtl, *lists):
    """Expand file lists in order. Unit lists name files from the repository root, the
    common lists from their own folder."""
    sources = []
    for name in lists:
        listing = rtl / name
        for entry in listing.read_text().split():
            path = Path(entry)
            sources.append(rtl.parent / path if path.parts[0] == "rtl" else listing.parent / path)
    return sources


def log(message):
    print(f"[decoder] {message}", flush=True)


def pack_slice(values):
    word = 0
    for index, element in enumerate(values):
        word |= (element & 0xFFFF) << (16 * index)
    return word


def pack_bytes(values):
    word = 0
    for index, element in enumerate(values):
        word |= (element & 0xFF) << (8 * index)
    return word


def e4m3_to_bf16(code):
    """OCP E4M3 to BF16 bits: bias 7, subnormals below exponent 1, S.1111.111 is NaN."""
    sign = code >> 7
    exponent = (code >> 3) & 0xF
    mantissa = code & 0x7
    if exponent == 0xF and mantissa == 0x7:
        return 0x7FC0
    if exponent == 0:
        if mantissa == 0:
            return sign << 15
        # Subnormal: mantissa * 2^-9, renormalized with the leading one hidden
        length = mantissa.bit_length()
        fraction = (mantissa - (1 << (length - 1))) << (8 - length)
        return (sign << 15) | ((length - 10 + 127) << 7) | fraction
    return (sign << 15) | ((exponent - 7 + 127) << 7) | (mantissa << 4)


def pack_fields(values, width):
    word = 0
    for index, element in enumerate(values):
        word |= (element & ((1 << width) - 1)) << (width * index)
    return word


# Jobs and the reference stream


@dataclass
class Job:
    number: int
    job_id: int
    ctx: int
    head_dim: int
    page: int
    start: int
    end: int
    qpos0: int = 0
    new_rows: int = 0
    fp8: bool = False
    bad_block: int = -1
    bad_format: int = FMT_BF16
    kill_after: int = -1
    fwd_delay: int = 0
    pages: dict = field(default_factory=dict)
    new_k: list = field(default_factory=list)
    comp_blocks: set = field(default_factory=set)
    comp_lines: dict = field(default_factory=dict)

    @property
    def slices(self):
        return self.head_dim // 32

    def blocks(self):
        if self.start == self.end:
            return []
        return list(range(self.start // self.page, (self.end - 1) // self.page + 1))

    def forwarded(self, pos):
        return self.qpos0 <= pos < self.qpos0 + self.new_rows

    @property
    def decode_block(self):
        """First block whose compressed plane is cut short, or -1."""
        return min(self.comp_lines, default=-1)

    def comp_stream(self, block):
        """Lines of the block's compressed plane and the line count the entry gives."""
        plane = np.array(self.pages[block], dtype=np.uint16).ravel()
        stream = codec.encode_plane(plane)
        lines = [int.from_bytes(stream[64 * index : 64 * index + 64], "little") for index in range(len(stream) // 64)]
        count = self.comp_lines.get(block, len(lines))
        if count == 0:
            return [random.getrandbits(512)], 0
        return lines[:count], count

    def expected(self):
        """Element beats in order: (pos, slice, out_of_range, data)."""
        beats = []
        if self.start == self.end:
            return beats
        first = self.start & ~15
        last = (self.end - 1) | 15
        for pos in range(first, last + 1):
            in_range = self.start <= pos < self.end
            for part in range(self.slices):
                if not in_range:
                    data = 0
                elif self.forwarded(pos):
                    row = self.new_k[pos - self.qpos0]
                    data = pack_slice(row[32 * part : 32 * part + 32])
                else:
                    row = self.pages[pos // self.page][pos % self.page]
                    values = row[32 * part : 32 * part + 32]
                    if self.fp8:
                        values = [e4m3_to_bf16(code) for code in values]
                    data = pack_slice(values)
                beats.append((pos, part, int(not in_range), data))
        return beats

    def plane_beats(self):
        """Beats the fetch sends: in-range tokens of every block, then the job end."""
        beats = []
        for block in self.blocks():
            base = block * self.page
            low = max(self.start, base) - base
            high = min(self.end, base + self.page) - 1 - base
            plane_format = self.bad_format if block == self.bad_block else FMT_FP8 if self.fp8 else FMT_BF16
            plane = []
            lines = 0
            if plane_format == FMT_BF16 and block in self.comp_blocks:
                plane_format = FMT_COMP
                plane, lines = self.comp_stream(block)
            elif plane_format == FMT_BF16:
                for token in range(low, high + 1):
                    row = self.pages[block][token]
                    for part in range(self.slices):
                        plane.append(pack_slice(row[32 * part : 32 * part + 32]))
            elif plane_format == FMT_FP8 and self.fp8:
                for token in range(low, high + 1):
                    row = self.pages[block][token]
                    for part in range(self.head_dim // 64):
                        plane.append(pack_bytes(row[64 * part : 64 * part + 64]))
            elif plane_format == FMT_FP8:
                count = (high - low + 1) * self.slices // 2
                plane = [random.getrandbits(512) for _ in range(count)]
            else:
                plane = [random.getrandbits(512) for _ in range(random.randint(1, 8))]
                lines = len(plane)
            for index, data in enumerate(plane):
                beats.append(
                    dict(
                        data=data,
                        format=plane_format,
                        block=block,
                        low=low,
                        high=high + 1,
                        lines=lines,
                        sop=int(index == 0),
                        eop=int(index == len(plane) - 1),
                        job_end=0,
                    )
                )
        beats.append(dict(data=random.getrandbits(512), format=0, block=0, low=0, high=0, lines=0, sop=0, eop=0, job_end=1))
        return beats


def random_row(head_dim, garbage=False, fp8=False):
    if fp8:
        if garbage:
            return [random.choice([0x7F, 0xFF]) for _ in range(head_dim)]
        return [random.getrandbits(8) for _ in range(head_dim)]
    if garbage:
        return [random.choice(BF16_SPECIALS) for _ in range(head_dim)]
    return [random.getrandbits(16) for _ in range(head_dim)]


def make_job(number, max_head_dim, rng_dims=None, short=False, forward=True, fp8=False, compressed=0.0, top=False):
    head_dim = random.choice([d for d in (rng_dims or (64, 128, 256)) if d <= max_head_dim])
    page = random.choice([16, 32, 64])
    if short:
        span = random.randint(1, 40)
    else:
        span = random.choice([0, 1, random.randint(1, 3 * page), random.randint(page, 5 * page)])
    start = random.randint(0, 4 * page) + random.choice([0, 1000 * page])
    end = start + span
    # Place the range at the top of the position field, mostly ending in the last block
    if top:
        end = FIELD_END - random.choice([0, 0, 0, random.randint(1, 2 * page)])
        start = end - span
    job = Job(number=number, job_id=number % 8, ctx=number % 2, head_dim=head_dim, page=page, start=start, end=end)
    job.fp8 = fp8
    if forward and span > 0 and random.random() < 0.6:
        job.new_rows = random.randint(1, min(16, span))
        job.qpos0 = random.randint(start, end - job.new_rows)
        job.fwd_delay = random.choice([0, 0, random.randint(1, 300)])
    # Pages: garbage outside the range and at forwarded positions
    for block in job.blocks():
        rows = []
        for token in range(page):
            pos = block * page + token
            garbage = not (start <= pos < end) or job.forwarded(pos)
            rows.append(random_row(head_dim, garbage=garbage, fp8=fp8))
        job.pages[block] = rows
    job.new_k = [random_row(head_dim) for _ in range(job.new_rows)]
    if not fp8:
        for block in job.blocks():
            if random.random() < compressed:
                compress_block(job, block)
    return job


def gaussian_row(head_dim):
    """BF16 bits of Gaussian values, which compress like real keys and values."""
    values = np.array([random.gauss(0.0, 1.0) for _ in range(head_dim)], dtype=np.float32)
    return [int(bits) for bits in values.view(np.uint32) >> 16]


def spread_row(head_dim):
    """BF16 bits of values with exponents spread so wide that the stream outgrows the raw plane."""
    values = np.array([random.gauss(0.0, 1.0) * 2.0 ** random.randint(-60, 60) for _ in range(head_dim)], dtype=np.float32)
    return [int(bits) for bits in values.view(np.uint32) >> 16]


def compress_block(job, block, expand=False):
    """Refill a block with compressible values, with NaN and infinity patterns in the rows that
    must not show, and store it compressed unless the stream would be longer than the raw plane,
    which the compress command never writes. An expanded block is stored compressed anyway, as a
    host may write it."""
    for token in range(job.page):
        pos = block * job.page + token
        row = spread_row(job.head_dim) if expand else gaussian_row(job.head_dim)
        if not (job.start <= pos < job.end) or job.forwarded(pos):
            for _ in range(2):
                row[random.randrange(job.head_dim)] = random.choice(BF16_SPECIALS)
        job.pages[block][token] = row
    plane = np.array(job.pages[block], dtype=np.uint16).ravel()
    if expand or len(codec.encode_plane(plane)) <= 2 * plane.size:
        job.comp_blocks.add(block)


def cut_stream(job, block):
    """Cut the block's compressed plane so that the decoder runs out of words."""
    compress_block(job, block)
    assert block in job.comp_blocks, "block does not compress"
    plane = np.array(job.pages[block], dtype=np.uint16).ravel()
    stream = codec.encode_plane(plane)
    total = len(stream) // 64
    for count in random.sample([0, total // 2, total - 1], 3):
        _, error, _ = codec.decode_planes([stream], plane.size, [count])
        if error[0]:
            job.comp_lines[block] = count
            return
    raise AssertionError("no cut of the stream gives a decode error")


# Harness


class Bench:
    def __init__(self, dut, jobs, beat_rate=1.0, elem_rate=1.0):
        self.dut = dut
        self.jobs = jobs
        self.beat_rate = beat_rate
        self.elem_rate = elem_rate
        self.max_head_dim = int(dut.MAX_HEAD_DIM.value)
        self.cycle = 0
        self.outputs = [[] for _ in jobs]
        self.events = []
        self.out_job = 0
        self.first_valid = None
        self.last_end = None
        self.idle_cycles = 0
        self.ctx_job = [None, None]
        self.ctx_since = [0, 0]
        self.ctx_released = [-1, -1]
        self.kill = [0, 0]
        self.fwd_ready = [0, 0]
        self.fwd_writes = []
        self.fwd_pending = {}

    async def start(self):
        dut = self.dut
        for name in (
            "ctx_valid",
            "ctx_kill",
            "ctx_job",
            "ctx_start",
            "ctx_end",
            "ctx_qpos0",
            "ctx_new_rows",
            "ctx_head_dim",
            "ctx_page",
            "ctx_fp8",
            "beat_valid",
            "beat_data",
            "beat_ctx",
            "beat_format",
            "beat_block",
            "beat_token_lo",
            "beat_token_hi",
            "beat_lines",
            "beat_sop",
            "beat_eop",
            "beat_job_end",
            "fwd_ready",
            "fwd_wr_enable",
            "fwd_wr_ctx",
            "fwd_wr_row",
            "fwd_wr_slice",
            "fwd_wr_data",
            "elem_ready",
        ):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_contexts(self):
        dut = self.dut
        valid = [int(job is not None) for job in self.ctx_job]
        fields = {"job": [], "start": [], "end": [], "qpos0": [], "rows": [], "dim": [], "page": [], "fp8": []}
        for job in self.ctx_job:
            job = job or Job(0, 0, 0, 64, 16, 0, 0)
            fields["job"].append(job.job_id)
            fields["start"].append(job.start)
            fields["end"].append(job.end)
            fields["qpos0"].append(job.qpos0)
            fields["rows"].append(job.new_rows)
            fields["dim"].append(HEAD_DIM_CODE[job.head_dim])
            fields["page"].append(PAGE_CODE[job.page])
            fields["fp8"].append(int(job.fp8))
        dut.ctx_valid.value = pack_fields(valid, 1)
        dut.ctx_kill.value = pack_fields(self.kill, 1)
        dut.ctx_job.value = pack_fields(fields["job"], 3)
        dut.ctx_start.value = pack_fields(fields["start"], 32)
        dut.ctx_end.value = pack_fields(fields["end"], 32)
        dut.ctx_qpos0.value = pack_fields(fields["qpos0"], 32)
        dut.ctx_new_rows.value = pack_fields(fields["rows"], 5)
        dut.ctx_head_dim.value = pack_fields(fields["dim"], 2)
        dut.ctx_page.value = pack_fields(fields["page"], 2)
        dut.ctx_fp8.value = pack_fields(fields["fp8"], 1)
        dut.fwd_ready.value = pack_fields(self.fwd_ready, 1)

    def load_context(self, job):
        """Place a job into its context and queue its forward rows."""
        self.ctx_job[job.ctx] = job
        self.ctx_since[job.ctx] = self.cycle
        self.kill[job.ctx] = 0
        self.fwd_ready[job.ctx] = 0
        if job.new_rows:
            writes = []
            for row, values in enumerate(job.new_k):
                for part in range(job.slices):
                    writes.append((job.ctx, row, part, pack_slice(values[32 * part : 32 * part + 32])))
            self.fwd_pending[job.ctx] = (self.cycle + job.fwd_delay, writes)

    def service_forward(self):
        dut = self.dut
        dut.fwd_wr_enable.value = 0
        for ctx in (0, 1):
            if ctx not in self.fwd_pending:
                continue
            ready_at, writes = self.fwd_pending[ctx]
            if writes:
                ctx_index, row, part, data = writes.pop(0)
                dut.fwd_wr_enable.value = 1
                dut.fwd_wr_ctx.value = ctx_index
                dut.fwd_wr_row.value = row
                dut.fwd_wr_slice.value = part
                dut.fwd_wr_data.value = data
                return
            if self.cycle >= ready_at:
                self.fwd_ready[ctx] = 1
                del self.fwd_pending[ctx]

    def sample_outputs(self, elem_ready):
        dut = self.dut
        if int(dut.ev_valid.value):
            self.events.append((int(dut.ev_job.value), int(dut.ev_kind.value), int(dut.ev_status.value)))
        valid = int(dut.elem_valid.value)
        if self.first_valid is not None and self.last_end is None and not valid:
            self.idle_cycles += 1
        if not (valid and elem_ready):
            return
        if self.first_valid is None:
            self.first_valid = self.cycle
        assert self.out_job < len(self.jobs), "element beat after the last job"
        job = self.jobs[self.out_job]
        ctx = int(dut.elem_ctx.value)
        assert ctx == job.ctx, f"job {job.number}: beat for context {ctx}"
        if int(dut.elem_job_end.value):
            self.out_job += 1
            self.kill[ctx] = 0
            self.ctx_job[ctx] = None
            self.ctx_released[ctx] = self.cycle
            if self.out_job == len(self.jobs):
                self.last_end = self.cycle
            return
        self.outputs[job.number].append(
            (
                int(dut.elem_pos.value),
                int(dut.elem_slice.value),
                int(dut.elem_out_of_range.value),
                int(dut.elem_data.value),
            )
        )
        assert int(dut.elem_token.value) == int(dut.elem_pos.value) % 16

    async def run(self):
        dut = self.dut
        streams = [job.plane_beats() for job in self.jobs]
        feed_job = 0
        feed_index = 0
        next_load = 0
        accepted = False
        driving = False
        progress = 0
        while self.out_job < len(self.jobs):
            # Load jobs into free contexts in order
            while next_load < len(self.jobs):
                job = self.jobs[next_load]
                # Valid stays low for a cycle between two jobs of a context
                if self.ctx_job[job.ctx] is not None or self.ctx_released[job.ctx] >= self.cycle:
                    break
                self.load_context(job)
                next_load += 1

            # Advance the plane stream past the beat taken at the last edge
            if accepted:
                feed_index += 1
                job = self.jobs[feed_job]
                if feed_index == len(streams[feed_job]):
                    feed_job += 1
                    feed_index = 0
                elif job.kill_after >= 0 and feed_index == job.kill_after:
                    self.kill[job.ctx] = 1
                    if random.random() < 0.5:
                        feed_index = len(streams[feed_job]) - 1
                progress = self.cycle

            # Drive the current beat
            driving = False
            if feed_job < len(self.jobs):
                job = self.jobs[feed_job]
                ready_context = self.ctx_job[job.ctx] is job and self.cycle - self.ctx_since[job.ctx] >= 2
                if ready_context and (random.random() < self.beat_rate or int(dut.beat_valid.value)):
                    beat = streams[feed_job][feed_index]
                    dut.beat_data.value = beat["data"]
                    dut.beat_ctx.value = job.ctx
                    dut.beat_format.value = beat["format"]
                    dut.beat_block.value = beat["block"]
                    dut.beat_token_lo.value = beat["low"]
                    dut.beat_token_hi.value = beat["high"]
                    dut.beat_lines.value = beat["lines"]
                    dut.beat_sop.value = beat["sop"]
                    dut.beat_eop.value = beat["eop"]
                    dut.beat_job_end.value = beat["job_end"]
                    driving = True
            dut.beat_valid.value = int(driving)

            self.service_forward()
            self.drive_contexts()
            elem_ready = int(random.random() < self.elem_rate)
            dut.elem_ready.value = elem_ready
            accepted = driving and int(dut.beat_ready.value) == 1
            before = self.out_job
            self.sample_outputs(elem_ready)
            if self.out_job != before or (elem_ready and int(dut.elem_valid.value)):
                progress = self.cycle

            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"
            assert self.cycle - progress < STALL_LIMIT, f"no progress for {STALL_LIMIT} cycles"
            if self.cycle % 5000 == 0:
                log(f"cycle {self.cycle}: {self.out_job} of {len(self.jobs)} jobs out")

    def check(self):
        for job in self.jobs:
            expected = job.expected()
            got = self.outputs[job.number]
            dropped = job.kill_after >= 0 or job.bad_block >= 0 or job.decode_block >= 0
            if dropped:
                assert len(got) <= len(expected), f"job {job.number}: more beats than the full job"
            else:
                assert len(got) == len(expected), f"job {job.number}: {len(got)} beats, expected {len(expected)}"
            # Steps of a plane that fails to decode come out before its error is known
            garbage = job.decode_block * job.page if job.decode_block >= 0 else None
            for index, (beat, reference) in enumerate(zip(got, expected)):
                if garbage is not None and beat[0] >= garbage:
                    beat, reference = beat[:3], reference[:3]
                assert beat == reference, (
                    f"job {job.number} beat {index}: got pos {beat[0]} slice {beat[1]} oor {beat[2]}, "
                    f"expected pos {reference[0]} slice {reference[1]} oor {reference[2]}"
                    + ("" if beat[3:] == reference[3:] else " (data differs)")
                )
        expected_events = []
        for job in self.jobs:
            if job.bad_block >= 0:
                expected_events.append((job.job_id, EV_ERROR, ST_FORMAT))
            elif job.decode_block >= 0:
                expected_events.append((job.job_id, EV_ERROR, ST_DECODE))
        assert self.events == expected_events, f"events {self.events}, expected {expected_events}"


# Tests


@cocotb.test()
async def random_jobs(dut):
    """Random ranges, pages, forwarded rows and backpressure on both sides."""
    random.seed(int(os.environ.get("SK_SEED", "11")))
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    jobs = [make_job(number, max_head_dim, fp8=random.random() < 0.3) for number in range(60)]
    log(f"{len(jobs)} random jobs, {sum(len(job.expected()) for job in jobs)} element beats")
    bench = Bench(dut, jobs, beat_rate=0.7, elem_rate=0.6)
    await bench.start()
    await bench.run()
    bench.check()
    log(f"random jobs passed in {bench.cycle} cycles")


@cocotb.test()
async def back_to_back(dut):
    """Planes and jobs with no gap in and no backpressure out give one beat per cycle."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 1)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    jobs = []
    for number in range(24):
        fp8 = number % 3 == 2
        job = make_job(number, max_head_dim, fp8=fp8)
        while job.end - job.start < 24:
            job = make_job(number, max_head_dim, fp8=fp8)
        job.fwd_delay = 0
        jobs.append(job)
    bench = Bench(dut, jobs, beat_rate=1.0, elem_rate=1.0)
    await bench.start()
    await bench.run()
    bench.check()
    total = sum(len(job.expected()) + 1 for job in jobs)
    span = bench.last_end - bench.first_valid + 1
    log(f"{total} beats in {span} cycles, {bench.idle_cycles} idle cycles")
    assert bench.idle_cycles == 0 and span == total, "bubble in the element stream"


@cocotb.test()
async def errors_and_kill(dut):
    """Format mismatches, decode errors and kills drop the job's data, pass its end and leave later
    jobs intact."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 2)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    jobs = []
    for number in range(36):
        choice = number % 6
        job = make_job(number, max_head_dim, fp8=choice == 5)
        blocks = job.blocks()
        if blocks and choice == 1:
            job.bad_block = random.choice(blocks)
            job.bad_format = FMT_FP8
        elif blocks and choice == 2:
            cut_stream(job, random.choice(blocks))
        elif blocks and choice == 3:
            job.fp8 = True
            job.bad_block = blocks[0]
            job.bad_format = FMT_BF16
        elif blocks and choice == 4:
            job.kill_after = random.randint(1, len(job.plane_beats()) - 1)
        elif blocks and choice == 5:
            job.bad_block = random.choice(blocks)
            job.bad_format = FMT_COMP
        jobs.append(job)
    bench = Bench(dut, jobs, beat_rate=0.8, elem_rate=0.8)
    await bench.start()
    await bench.run()
    bench.check()
    log(
        f"{sum(job.bad_block >= 0 for job in jobs)} format errors, {sum(job.decode_block >= 0 for job in jobs)} "
        f"decode errors and {sum(job.kill_after >= 0 for job in jobs)} kills passed"
    )


@cocotb.test()
async def compressed_planes(dut):
    """Compressed planes among BF16 planes decode like BF16 ones, with ranges that start and end
    mid-page, forwarded rows, streams longer than the raw plane, cut streams, kills inside a
    compressed plane and backpressure."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 3)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    jobs = []
    for number in range(40):
        job = make_job(number, max_head_dim, compressed=0.7)
        blocks = sorted(job.comp_blocks)
        if blocks and number % 5 == 2:
            compress_block(job, random.choice(blocks), expand=True)
        if blocks and number % 5 == 3:
            cut_stream(job, random.choice(blocks))
        elif blocks and number % 5 == 4:
            job.kill_after = random.randint(1, len(job.plane_beats()) - 1)
        jobs.append(job)
    planes = sum(len(job.comp_blocks) for job in jobs)
    log(f"{len(jobs)} jobs with {planes} compressed planes, {sum(len(job.expected()) for job in jobs)} element beats")
    bench = Bench(dut, jobs, beat_rate=0.8, elem_rate=0.7)
    await bench.start()
    await bench.run()
    bench.check()
    log(
        f"compressed planes passed in {bench.cycle} cycles, {sum(job.decode_block >= 0 for job in jobs)} decode "
        f"errors, {sum(job.kill_after >= 0 for job in jobs)} kills"
    )


@cocotb.test()
async def top_of_the_field(dut):
    """Ranges in the last blocks of the 32-bit position field, where the last block ends at 2^32,
    in BF16, FP8 and compressed planes with forwarded rows."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 4)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    jobs = []
    for number in range(30):
        job = make_job(number, max_head_dim, fp8=number % 3 == 1, compressed=0.5 if number % 3 == 2 else 0.0, top=True)
        jobs.append(job)
    last = sum(job.end == FIELD_END and job.start < job.end for job in jobs)
    log(f"{len(jobs)} jobs at the top of the field, {last} of them up to the last position")
    bench = Bench(dut, jobs, beat_rate=0.8, elem_rate=0.8)
    await bench.start()
    await bench.run()
    bench.check()
    log(f"top of the field passed in {bench.cycle} cycles")


# pytest entry

BUILDS = [{"MAX_HEAD_DIM": 256}, {"MAX_HEAD_DIM": 64}]


@pytest.mark.parametrize("parameters", BUILDS, ids=lambda p: f"d{p['MAX_HEAD_DIM']}")
def test_page_decoder(parameters):
    rtl = rtl_root()
    build_dir = build_root() / "decoder" / f"d{parameters['MAX_HEAD_DIM']}"
    sources = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    sources += listed_sources(
        rtl,
        "common/common.f",
        "ram/ram.f",
        "ram/sim/sim.f",
        "arith/arith.f",
        "decoder/decoder.f",
        "decoder/codec.f",
        "checkers/sk_common_chk.f",
        "checkers/sk_dec_chk.f",
    )
    sources.append(HERE / "sk_page_decoder_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_page_decoder_tb",
        parameters=parameters,
        build_dir=build_dir,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            # The record field named queue clashes only with a C++ word, Verilator renames it
            "-Wno-SYMRSVDWORD",
            str(REPOSITORY / "scripts" / "lint_waivers.vlt"),
        ],
    )
    runner.test(
        test_module="test_page_decoder",
        hdl_toplevel="sk_page_decoder_tb",
        hdl_toplevel_lang="verilog",
        seed=7,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+7"],
    )
