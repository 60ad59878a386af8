# Compressed plane codec unit tests

import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import cocotb_tools.runner
import ml_dtypes
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
if str(REPOSITORY / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(REPOSITORY / "dv" / "model"))

from sk_model import codec  # noqa: E402

LANES = 32
LINE_BYTES = 64
PLANE_DEPTH = 4
STALL_LIMIT = 20000
HEAD_DIMS = (64, 128, 256)
PAGE_SIZES = (16, 32, 64)

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def log(message):
    print(f"[codec] {message}", flush=True)


def seed_of(offset):
    return int(os.environ.get("SK_SEED", "5")) + offset


# Plane data


def to_bf16(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def gaussian_plane(rng, tokens, dim, scale=1.0):
    return to_bf16(rng.standard_normal((tokens, dim)) * scale).ravel()


def outlier_plane(rng, tokens, dim):
    """Gaussian rows with a few channels a thousand times larger and some exact zeros."""
    values = rng.standard_normal((tokens, dim))
    values[:, rng.choice(dim, 3, replace=False)] *= 1000.0
    values[rng.random((tokens, dim)) < 0.05] = 0.0
    return to_bf16(values).ravel()


def wild_plane(rng, tokens, dim):
    """Random exponent bytes, so most codes escape."""
    return rng.integers(0, 1 << 16, tokens * dim, dtype=np.uint16)


def all_value_planes(rng):
    """Every BF16 pattern once in order and once shuffled, as 16,384-element planes."""
    ordered = np.arange(1 << 16, dtype=np.uint16)
    shuffled = rng.permutation(ordered)
    return [ordered[i : i + 16384] for i in range(0, 1 << 16, 16384)] + [
        shuffled[i : i + 16384] for i in range(0, 1 << 16, 16384)
    ]


def page_planes(rng, kind):
    """K and V planes of one page for every head dimension and page size."""
    planes = []
    for dim in HEAD_DIMS:
        for page in PAGE_SIZES:
            if kind == "gaussian":
                planes.append(gaussian_plane(rng, page, dim))
                planes.append(gaussian_plane(rng, page, dim, scale=0.05))
            elif kind == "wild":
                planes.append(wild_plane(rng, page, dim))
            else:
                planes.append(outlier_plane(rng, page, dim))
    return planes


def step_words(elements):
    """One int per step, lane j in bits [16j+15:16j]."""
    data = np.ascontiguousarray(elements, dtype="<u2").tobytes()
    return [int.from_bytes(data[i : i + 2 * LANES], "little") for i in range(0, len(data), 2 * LANES)]


def stream_beats(stream, lines, rng):
    """The beats a fetch delivers for a plane of the given line count. Lines past the stream
    carry random data, which the decoder must drop."""
    beats = []
    for line in range(lines):
        chunk = stream[LINE_BYTES * line : LINE_BYTES * (line + 1)]
        if len(chunk) < LINE_BYTES:
            chunk = rng.randbytes(LINE_BYTES)
        beats.append(int.from_bytes(chunk, "little"))
    return beats


@dataclass
class DecodePlane:
    elements: np.ndarray
    stream: bytes
    lines: int
    expected: list = field(default_factory=list)
    error: bool = False

    @property
    def steps(self):
        return self.elements.size // LANES


def decode_cases(planes, streams=None, lines=None, encoded=True):
    """Planes with their streams, and the model's decode for each line count."""
    if streams is None:
        streams = [codec.encode_plane(plane) for plane in planes]
    cases = []
    for index, (plane, stream) in enumerate(zip(planes, streams)):
        count = len(stream) // LINE_BYTES if lines is None else lines[index]
        decoded, error, _ = codec.decode_planes([stream], plane.size, [count])
        case = DecodePlane(elements=plane, stream=stream, lines=count, error=bool(error[0]))
        case.expected = step_words(decoded[0])
        if encoded and not case.error:
            assert case.expected == step_words(plane), "model does not round-trip the plane"
        cases.append(case)
    return cases


# Benches, one call per cycle at the falling edge


class DecoderBench:
    def __init__(self, dut, planes, rng, in_rate=1.0, out_rate=1.0, start_mode="early"):
        self.dut = dut
        self.planes = planes
        self.rng = rng
        self.in_rate = in_rate
        self.out_rate = out_rate
        self.start_mode = start_mode
        self.beats = [stream_beats(plane.stream, plane.lines, rng) for plane in planes]
        self.outputs = [[] for _ in planes]
        self.errors = []
        self.out_cycles = []
        self.first_out = {}
        self.last_out = {}
        self.started = 0
        self.finished = 0
        self.feed_plane = 0
        self.feed_beat = 0
        self.in_valid = False
        self.accepted = False
        self.progress = 0
        self.skip_empty()

    @property
    def done(self):
        return self.finished == len(self.planes)

    def skip_empty(self):
        while self.feed_plane < len(self.planes) and self.feed_beat == len(self.beats[self.feed_plane]):
            self.feed_plane += 1
            self.feed_beat = 0

    def step(self, cycle):
        dut = self.dut

        # The error pulse follows the last beat of its plane
        if int(dut.dec_error.value):
            self.errors.append(self.finished - 1)

        # Take output
        ready = self.rng.random() < self.out_rate
        dut.dec_out_ready.value = int(ready)
        if ready and int(dut.dec_out_valid.value):
            plane = self.finished
            assert plane < len(self.planes), "output beat after the last plane"
            self.outputs[plane].append(int(dut.dec_out_data.value))
            self.out_cycles.append(cycle)
            self.first_out.setdefault(plane, cycle)
            self.progress = cycle
            if int(dut.dec_out_last.value):
                self.last_out[plane] = cycle
                self.finished += 1
            assert len(self.outputs[plane]) <= self.planes[plane].steps, f"plane {plane}: too many beats"

        # Start planes ahead, with their first beat, or after the previous plane's last output
        start = False
        if self.started < len(self.planes):
            if self.start_mode == "early":
                start = self.started - self.finished < PLANE_DEPTH
            elif self.start_mode == "beat":
                start = self.started <= self.feed_plane
            else:
                start = self.started == 0 or self.last_out.get(self.started - 1, cycle) < cycle
        dut.dec_start.value = int(start)
        if start:
            plane = self.planes[self.started]
            dut.dec_start_steps.value = plane.steps
            dut.dec_start_lines.value = plane.lines
            self.started += 1

        # Feed beats, holding each until it is taken
        if self.accepted:
            self.feed_beat += 1
            self.in_valid = False
            self.progress = cycle
            self.skip_empty()
        if not self.in_valid and self.feed_plane < len(self.planes):
            self.in_valid = self.rng.random() < self.in_rate
        dut.dec_in_valid.value = int(self.in_valid)
        if self.in_valid:
            dut.dec_in_data.value = self.beats[self.feed_plane][self.feed_beat]
        self.accepted = self.in_valid and int(dut.dec_in_ready.value) == 1

    def idle(self):
        dut = self.dut
        dut.dec_start.value = 0
        dut.dec_in_valid.value = 0
        dut.dec_out_ready.value = 1

    def check(self, label):
        for index, plane in enumerate(self.planes):
            got = self.outputs[index]
            assert len(got) == plane.steps, f"{label} plane {index}: {len(got)} beats, expected {plane.steps}"
            for step, (beat, reference) in enumerate(zip(got, plane.expected)):
                if beat != reference:
                    lanes = [lane for lane in range(LANES) if (beat ^ reference) >> (16 * lane) & 0xFFFF]
                    raise AssertionError(f"{label} plane {index} step {step}: lanes {lanes[:8]} differ")
        expected_errors = [index for index, plane in enumerate(self.planes) if plane.error]
        assert self.errors == expected_errors, f"{label}: errors on planes {self.errors}, expected {expected_errors}"

    def idle_cycles(self, since=None, until=None):
        cycles = [c for c in self.out_cycles if (since is None or c >= since) and (until is None or c <= until)]
        if not cycles:
            return 0
        return cycles[-1] - cycles[0] + 1 - len(cycles)

    def settle(self):
        if int(self.dut.dec_error.value):
            self.errors.append(self.finished - 1)


class EncoderBench:
    def __init__(self, dut, planes, rng, in_rate=1.0, out_rate=1.0, start_mode="early"):
        self.dut = dut
        self.planes = planes
        self.rng = rng
        self.in_rate = in_rate
        self.out_rate = out_rate
        self.start_mode = start_mode
        self.steps = [step_words(plane) for plane in planes]
        self.streams = [bytearray() for _ in planes]
        self.lines = [None] * len(planes)
        self.first_in = None
        self.first_out = None
        self.last_out = {}
        self.started = 0
        self.finished = 0
        self.feed_plane = 0
        self.feed_step = 0
        self.in_valid = False
        self.accepted = False
        self.progress = 0

    @property
    def done(self):
        return self.finished == len(self.planes)

    def step(self, cycle):
        dut = self.dut

        # Take output
        ready = self.rng.random() < self.out_rate
        dut.enc_out_ready.value = int(ready)
        if ready and int(dut.enc_out_valid.value):
            plane = self.finished
            assert plane < len(self.planes), "output beat after the last plane"
            self.streams[plane] += int(dut.enc_out_data.value).to_bytes(LINE_BYTES, "little")
            self.progress = cycle
            if self.first_out is None:
                self.first_out = cycle
            if int(dut.enc_out_last.value):
                self.lines[plane] = int(dut.enc_out_lines.value)
                self.last_out[plane] = cycle
                self.finished += 1

        # Start planes
        start = False
        if self.started < len(self.planes):
            if self.start_mode == "early":
                start = self.started - self.finished < PLANE_DEPTH
            else:
                start = self.started == 0 or self.last_out.get(self.started - 1, cycle) < cycle
        dut.enc_start.value = int(start)
        if start:
            dut.enc_start_steps.value = len(self.steps[self.started])
            self.started += 1

        # Feed steps, holding each until it is taken
        if self.accepted:
            if self.first_in is None:
                self.first_in = cycle - 1
            self.feed_step += 1
            self.in_valid = False
            self.progress = cycle
            if self.feed_step == len(self.steps[self.feed_plane]):
                self.feed_plane += 1
                self.feed_step = 0
        if not self.in_valid and self.feed_plane < len(self.planes):
            self.in_valid = self.rng.random() < self.in_rate
        dut.enc_in_valid.value = int(self.in_valid)
        if self.in_valid:
            dut.enc_in_data.value = self.steps[self.feed_plane][self.feed_step]
        self.accepted = self.in_valid and int(dut.enc_in_ready.value) == 1

    def idle(self):
        dut = self.dut
        dut.enc_start.value = 0
        dut.enc_in_valid.value = 0
        dut.enc_out_ready.value = 1

    def settle(self):
        assert not int(self.dut.enc_out_valid.value), "output beat after the last plane"

    def check(self, label, expected_streams):
        for index, (got, reference) in enumerate(zip(self.streams, expected_streams)):
            lines = len(reference) // LINE_BYTES
            assert self.lines[index] == lines, f"{label} plane {index}: {self.lines[index]} lines, expected {lines}"
            if bytes(got) != reference:
                words = np.frombuffer(bytes(got), dtype="<u4")
                model = np.frombuffer(reference[: len(got)], dtype="<u4")
                first = int(np.nonzero(words[: model.size] != model)[0][0]) if words.size else 0
                raise AssertionError(f"{label} plane {index}: stream differs from word {first}")


# Harness


async def reset(dut):
    for name in (
        "dec_start",
        "dec_start_steps",
        "dec_start_lines",
        "dec_in_valid",
        "dec_in_data",
        "dec_out_ready",
        "enc_start",
        "enc_start_steps",
        "enc_in_valid",
        "enc_in_data",
        "enc_out_ready",
    ):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    # A test's clock stops with the test, so every test starts its own
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run(dut, *benches):
    """Step every bench once a cycle until all are done, and return the cycle count."""
    cycle = 0
    while not all(bench.done for bench in benches):
        for bench in benches:
            if bench.done:
                bench.idle()
                bench.settle()
            else:
                bench.step(cycle)
        await FallingEdge(dut.clk)
        cycle += 1
        stalled = [bench for bench in benches if not bench.done and cycle - bench.progress > STALL_LIMIT]
        assert not stalled, f"no progress for {STALL_LIMIT} cycles"
        if cycle % 20000 == 0:
            log(f"cycle {cycle}: " + ", ".join(f"{bench.finished}/{len(bench.planes)} planes" for bench in benches))
    # Collect pulses that follow the last output
    for _ in range(4):
        for bench in benches:
            bench.idle()
            bench.settle()
        await FallingEdge(dut.clk)
    return cycle


async def decode(dut, label, cases, **options):
    await reset(dut)
    bench = DecoderBench(dut, cases, random.Random(seed_of(len(label))), **options)
    cycles = await run(dut, bench)
    bench.check(label)
    steps = sum(case.steps for case in cases)
    log(f"{label}: {len(cases)} planes, {steps} steps in {cycles} cycles, {bench.idle_cycles()} idle output cycles")
    return bench


async def encode(dut, label, planes, **options):
    await reset(dut)
    bench = EncoderBench(dut, planes, random.Random(seed_of(len(label) + 100)), **options)
    cycles = await run(dut, bench)
    expected = [codec.encode_plane(plane) for plane in planes]
    bench.check(label, expected)
    steps = sum(plane.size // LANES for plane in planes)
    log(f"{label}: {len(planes)} planes, {steps} steps, {sum(bench.lines)} lines in {cycles} cycles")
    return bench


# Decoder tests


@cocotb.test()
async def decode_all_values(dut):
    """Every BF16 pattern, in order and shuffled, decodes bit for bit."""
    rng = np.random.default_rng(seed_of(0))
    await decode(dut, "all values", decode_cases(all_value_planes(rng)))


@cocotb.test()
async def decode_pages_back_to_back(dut):
    """Gaussian and outlier pages at every D and P, planes back to back, no output bubble."""
    rng = np.random.default_rng(seed_of(1))
    cases = decode_cases(page_planes(rng, "gaussian") + page_planes(rng, "outlier"))
    bench = await decode(dut, "pages back to back", cases)
    # The first plane waits for its words from an empty FIFO, every later start must not
    fill = bench.idle_cycles(until=bench.last_out[0])
    idle = bench.idle_cycles(since=bench.last_out[0])
    log(f"pages back to back: {fill} idle cycles filling the first plane, {idle} over {len(cases) - 1} plane starts")
    assert idle == 0, f"{idle} idle output cycles across plane starts"


@cocotb.test()
async def decode_wild_exponents(dut):
    """Escape-heavy planes, input-bound, with random input gaps."""
    rng = np.random.default_rng(seed_of(2))
    await decode(dut, "wild exponents", decode_cases(page_planes(rng, "wild")), in_rate=0.8)


@cocotb.test()
async def decode_backpressure(dut):
    """Random input gaps and output stalls over a mix of planes."""
    rng = np.random.default_rng(seed_of(3))
    planes = page_planes(rng, "gaussian") + page_planes(rng, "wild") + page_planes(rng, "outlier")
    order = rng.permutation(len(planes))
    await decode(dut, "backpressure", decode_cases([planes[i] for i in order]), in_rate=0.7, out_rate=0.5)


@cocotb.test()
async def decode_late_start(dut):
    """Each start the cycle after the previous plane's last output; the gap is the fixed fill."""
    rng = np.random.default_rng(seed_of(4))
    cases = decode_cases(page_planes(rng, "gaussian"))
    bench = await decode(dut, "late start", cases, start_mode="late")
    gaps = {bench.first_out[index] - bench.last_out[index - 1] - 1 for index in range(1, len(cases))}
    log(f"late start: gaps between planes {sorted(gaps)}")
    assert len(gaps) == 1, f"plane start gap is not fixed: {sorted(gaps)}"


@cocotb.test()
async def decode_truncated(dut):
    """Short line counts raise error and decode as the model does; long ones drop the extra
    lines; later planes are unaffected."""
    rng = np.random.default_rng(seed_of(5))
    pick = random.Random(seed_of(5))
    planes = page_planes(rng, "gaussian") + page_planes(rng, "wild")
    streams = [codec.encode_plane(plane) for plane in planes]
    lines = []
    for index, stream in enumerate(streams):
        count = len(stream) // LINE_BYTES
        choice = index % 4
        if choice == 1:
            count = pick.randint(0, count - 1)
        elif choice == 2:
            count = pick.choice([0, 1, 2, 3, 4, count - 1])
        elif choice == 3:
            count += pick.randint(1, 9)
        lines.append(count)
    cases = decode_cases(planes, streams, lines)
    bench = await decode(dut, "truncated", cases, in_rate=0.9, out_rate=0.8, start_mode="beat")
    log(f"truncated: {len(bench.errors)} decode errors, as the model")
    assert bench.errors, "no truncated plane raised error"


@cocotb.test()
async def decode_garbage(dut):
    """Random bit streams, which reach M above 255 and overrun at any point, decode as the model."""
    rng = np.random.default_rng(seed_of(9))
    pick = random.Random(seed_of(9))
    planes = page_planes(rng, "gaussian")
    streams = []
    lines = []
    for plane in planes:
        count = pick.randint(1, 2 * plane.size // LANES)
        streams.append(rng.integers(0, 256, count * LINE_BYTES, dtype=np.uint8).tobytes())
        lines.append(count)
    cases = decode_cases(planes, streams, lines, encoded=False)
    bench = await decode(dut, "garbage", cases, out_rate=0.9)
    log(f"garbage: {len(bench.errors)} of {len(cases)} planes overran")


# Encoder tests


@cocotb.test()
async def encode_all_values(dut):
    """Every BF16 pattern, in order and shuffled, encodes to the model's stream."""
    rng = np.random.default_rng(seed_of(0))
    await encode(dut, "encode all values", all_value_planes(rng))


@cocotb.test()
async def encode_pages_rate(dut):
    """Pages at every D and P back to back, bit-identical, at least one step every two cycles."""
    rng = np.random.default_rng(seed_of(6))
    planes = page_planes(rng, "gaussian") + page_planes(rng, "outlier") + page_planes(rng, "wild")
    bench = await encode(dut, "encode pages", planes)
    steps = sum(plane.size // LANES for plane in planes)
    span = bench.last_out[len(planes) - 1] - bench.first_in
    log(f"encode pages: {steps} steps in {span} cycles from first input to last output, "
        f"first output {bench.first_out - bench.first_in} cycles after the first input")
    # One pipeline fill and drain on top of two cycles per step
    assert span <= 2 * steps + 64, f"encoder slower than a step every two cycles: {span} cycles"


@cocotb.test()
async def encode_backpressure(dut):
    """Random input gaps and output stalls."""
    rng = np.random.default_rng(seed_of(7))
    planes = page_planes(rng, "gaussian") + page_planes(rng, "wild")
    order = rng.permutation(len(planes))
    await encode(dut, "encode backpressure", [planes[i] for i in order], in_rate=0.6, out_rate=0.4, start_mode="late")


@cocotb.test()
async def round_trip(dut):
    """Streams from the encoder decode back to the original planes."""
    rng = np.random.default_rng(seed_of(8))
    planes = page_planes(rng, "gaussian") + page_planes(rng, "outlier") + page_planes(rng, "wild")
    planes += all_value_planes(rng)[4:5]
    encoded = await encode(dut, "round trip encode", planes, out_rate=0.9)
    streams = [bytes(stream) for stream in encoded.streams]
    cases = decode_cases(planes, streams)
    for case in cases:
        case.expected = step_words(case.elements)
    await decode(dut, "round trip decode", cases, out_rate=0.9)


# pytest entry


CHECKERS = (
    "sk_comp_decoder_chk.sv",
    "sk_comp_word_fifo_chk.sv",
    "sk_compress_encoder_chk.sv",
    "sk_compress_lane_chk.sv",
    "sk_compress_pack_chk.sv",
    "sk_bind_codec.sv",
)


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    return Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build")).resolve()


def listed(listing):
    """Files of a list, relative to the list's folder."""
    return [listing.parent / entry for entry in listing.read_text().split()]


def test_codec():
    rtl = rtl_root()
    build_dir = build_root() / "codec"
    sources = [rtl / "sk_pkg.sv"]
    sources += listed(rtl / "common" / "common.f")
    sources += listed(rtl / "decoder" / "codec.f")
    sources += listed(rtl / "ram" / "ram.f")
    sources += listed(rtl / "ram" / "sim" / "sim.f")
    sources += listed(rtl / "checkers" / "sk_common_chk.f")
    sources += [rtl / "checkers" / name for name in CHECKERS]
    sources.append(HERE / "sk_codec_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_codec_tb",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", str(REPOSITORY / "scripts" / "lint_waivers.vlt")],
    )
    runner.test(
        test_module="test_codec",
        hdl_toplevel="sk_codec_tb",
        hdl_toplevel_lang="verilog",
        seed=5,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+5"],
    )
