# KV fetch smoke tests

import os
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
REPOSITORY = HERE.parents[2]
CYCLE_LIMIT = 100000
MASK64 = (1 << 64) - 1
FORMAT_BF16 = 0
FORMAT_FP8 = 1
FORMAT_COMPRESSED = 2
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
PAGE_CODE = {16: 0, 32: 1, 64: 2}
KV_BASE = 0x1000_0000
FRAME_SHIFT = 16

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

# sk_job_t fields from the most significant end
JOB_FIELDS = [
    ("job", 3), ("tag", 16), ("seq_id", 16), ("layer", 8), ("kv_head", 8), ("token_start", 32),
    ("token_end", 32), ("qpos0", 32), ("qtok", 5), ("rows", 7), ("group", 5), ("new_rows", 5),
    ("q_addr", 64), ("out_addr", 64), ("lse_addr", 64), ("bt_addr", 64), ("new_addr", 64),
    ("head_dim", 2), ("page", 2), ("fp8", 1), ("causal", 1), ("window", 32), ("score_c", 32),
    ("v_scale", 32), ("k_inv_scale", 32), ("v_inv_scale", 32),
]


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    return Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim")).resolve()


def pack_job(**values):
    word = 0
    for name, width in JOB_FIELDS:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack_plane(word):
    return {
        "lines": word & 0xFFF,
        "token_hi": (word >> 12) & 0x7F,
        "token_lo": (word >> 19) & 0x7F,
        "block": (word >> 26) & ((1 << 28) - 1),
        "format": (word >> 54) & 3,
        "ctx": (word >> 56) & 1,
    }


def beat_pattern(address):
    """Memory content: every 64-bit lane of a beat tells its address."""
    data = 0
    for lane in range(8):
        data |= (((address + 8 * lane) * 0x9E3779B97F4A7C15) & MASK64) << (64 * lane)
    return data


def encode_entry(page, fmt, k_lines=0, v_lines=0):
    return 1 | (fmt << 1) | (page << 8) | (k_lines << 40) | (v_lines << 52)


def plane_base(page, plane):
    return KV_BASE + (page << FRAME_SHIFT) + (plane << (FRAME_SHIFT - 1))


def page_at(address):
    return (address - KV_BASE) >> FRAME_SHIFT


def burst_covering(log, address):
    for burst in log:
        if burst["addr"] <= address < burst["addr"] + 64 * burst["beats"]:
            return burst
    return None


@dataclass
class Job:
    ctx: int
    job: int
    start: int
    end: int
    head_dim: int
    page_tokens: int
    pages: dict
    seq: int = 3

    def blocks(self):
        if self.start == self.end:
            return []
        return list(range(self.start // self.page_tokens, (self.end - 1) // self.page_tokens + 1))

    def expected(self, plane, page_for=None):
        """Beats of one port for this job: data, sop, eop, plane fields, then the job end.

        page_for(block, plane, offset) names the page a beat is read from when a block moves.
        """
        beats = []
        for block in self.blocks():
            page, fmt, k_lines, v_lines = self.pages[block]
            low = max(self.start, block * self.page_tokens) - block * self.page_tokens
            high = min(self.end, (block + 1) * self.page_tokens) - block * self.page_tokens
            lines = k_lines if plane == 0 else v_lines
            if fmt == FORMAT_COMPRESSED:
                first, count = 0, max(lines, 1)
            else:
                token_beats = self.head_dim * (1 if fmt == FORMAT_FP8 else 2) // 64
                first, count = low * token_beats, (high - low) * token_beats
            for index in range(count):
                fields = {"lines": lines, "token_hi": high, "token_lo": low, "block": block,
                          "format": fmt, "ctx": self.ctx}
                offset = 64 * (first + index)
                source = page if page_for is None else page_for(block, plane, offset)
                beats.append(("beat", beat_pattern(plane_base(source, plane) + offset), index == 0,
                              index == count - 1, fields))
        beats.append(("end", self.ctx))
        return beats

    def packed(self):
        return pack_job(job=self.job, seq_id=self.seq, layer=1, kv_head=2, token_start=self.start,
                        token_end=self.end, bt_addr=0x8000, head_dim=HEAD_DIM_CODE[self.head_dim],
                        page=PAGE_CODE[self.page_tokens], fp8=0)


class AxiReadSlave:
    """One read port: random ARREADY, latency, reordering and interleaving across IDs."""

    def __init__(self, bench, prefix, side_id, rng):
        self.bench = bench
        self.dut = bench.dut
        self.prefix = prefix
        self.side_id = side_id
        self.rng = rng
        self.latency = (20, 60)
        self.gap = 0.1
        self.ready_rate = 0.8
        self.hold = False
        self.interleave = True
        self.in_order = False
        self.current = None
        self.beat_cycles = []
        self.bursts = []
        self.log = []
        self.beats = 0
        self.errors = set()

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def tick(self, cycle):
        if not self.bench.reset_done:
            return
        assert int(self.signal("rready").value) == 1, f"{self.prefix}: RREADY low out of reset"

        # Return one beat of a random burst whose latency has passed, oldest first per ID
        self.signal("rvalid").value = 0
        oldest = {}
        for burst in self.bursts:
            oldest.setdefault(burst["id"], burst)
        eligible = {key: burst for key, burst in oldest.items() if burst["due"] <= cycle}
        if eligible and not self.hold and self.rng.random() >= self.gap:
            if self.in_order:
                self.current = min(eligible.values(), key=lambda candidate: candidate["issued"])
            elif self.interleave or self.current not in self.bursts:
                self.current = eligible[self.rng.choice(sorted(eligible))]
            burst = self.current
            address = burst["addr"] + 64 * burst["sent"]
            self.signal("rvalid").value = 1
            self.signal("rid").value = burst["id"]
            self.signal("rdata").value = beat_pattern(address)
            self.signal("rresp").value = 2 if address in self.errors else 0
            burst["sent"] += 1
            self.signal("rlast").value = int(burst["sent"] == burst["beats"])
            self.beats += 1
            self.beat_cycles.append(cycle)
            if burst["sent"] == burst["beats"]:
                burst["done"] = cycle
                self.bursts.remove(burst)

        # Accept an address
        ready = self.rng.random() < self.ready_rate
        self.signal("arready").value = int(ready)
        if ready and int(self.signal("arvalid").value):
            burst = {
                "id": int(self.signal("arid").value),
                "addr": int(self.signal("araddr").value),
                "beats": int(self.signal("arlen").value) + 1,
                "sent": 0,
                "issued": cycle,
                "due": cycle + self.rng.randint(*self.latency),
            }
            assert int(self.signal("arsize").value) == 6, "size is not 64 bytes"
            assert int(self.signal("arburst").value) == 1, "burst is not INCR"
            assert burst["beats"] <= 64, "burst longer than 64 beats"
            assert burst["addr"] % 64 == 0, "burst not aligned to a beat"
            last = burst["addr"] + 64 * burst["beats"] - 1
            assert burst["addr"] >> 12 == last >> 12, f"burst at {burst['addr']:#x} crosses 4 KiB"
            assert burst["id"] < 14 or burst["id"] == self.side_id, f"{self.prefix}: ID {burst['id']}"
            self.bursts.append(burst)
            self.log.append(burst)


class FakeWalker:
    """Answers translations in order after a short delay and counts what is released per epoch."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.dut = bench.dut
        self.rng = rng
        self.tables = {}
        self.pending = []
        self.requests = []
        self.timeline = []
        self.handed = 0
        self.released = 0
        self.handed_by_epoch = [0, 0]
        self.released_by_epoch = [0, 0]
        self.invalid = set()
        self.epoch = 0

    def flip(self):
        self.epoch ^= 1
        self.dut.xlat_epoch.value = self.epoch

    def held(self, epoch):
        return self.handed_by_epoch[epoch] - self.released_by_epoch[epoch]

    def tick(self, cycle):
        dut = self.dut
        if int(dut.xlat_release_valid.value):
            epoch = int(dut.xlat_release_epoch.value)
            self.released += 1
            self.released_by_epoch[epoch] += 1
            assert self.held(epoch) >= 0, "more releases than translations handed out"
        dut.xlat_rsp_valid.value = 0
        if self.pending and self.pending[0][0] <= cycle:
            _, key = self.pending.pop(0)
            seq, block = key
            page, fmt, k_lines, v_lines = self.tables[seq][block]
            dut.xlat_rsp_valid.value = 1
            dut.xlat_rsp_entry.value = encode_entry(page, fmt, k_lines, v_lines)
            dut.xlat_rsp_epoch.value = self.epoch
            dut.xlat_rsp_invalid.value = int(key in self.invalid)
            dut.xlat_rsp_bus_error.value = 0
            if key not in self.invalid:
                self.handed += 1
                self.handed_by_epoch[self.epoch] += 1
        ready = self.rng.random() < 0.7
        dut.xlat_req_ready.value = int(ready)
        if ready and int(dut.xlat_req_valid.value):
            key = (int(dut.xlat_req_seq.value), int(dut.xlat_req_block.value))
            self.requests.append(key)
            self.timeline.append((cycle, key))
            delay = max([cycle + self.rng.randint(2, 12)] + [due for due, _ in self.pending])
            self.pending.append((delay, key))


class BeatSink:
    def __init__(self, bench, prefix, rng):
        self.dut = bench.dut
        self.prefix = prefix
        self.rng = rng
        self.rate = 0.85
        self.beats = []

    def tick(self, cycle):
        # Ready is chosen for this cycle, so a transfer happens when valid is high now
        ready = int(self.rng.random() < self.rate)
        getattr(self.dut, f"{self.prefix}_ready").value = ready
        if ready and int(getattr(self.dut, f"{self.prefix}_valid").value):
            if int(getattr(self.dut, f"{self.prefix}_job_end").value):
                plane = unpack_plane(int(getattr(self.dut, f"{self.prefix}_plane").value))
                self.beats.append(("end", plane["ctx"]))
            else:
                self.beats.append((
                    "beat",
                    int(getattr(self.dut, f"{self.prefix}_data").value),
                    bool(int(getattr(self.dut, f"{self.prefix}_sop").value)),
                    bool(int(getattr(self.dut, f"{self.prefix}_eop").value)),
                    unpack_plane(int(getattr(self.dut, f"{self.prefix}_plane").value)),
                ))


class Bench:
    def __init__(self, dut, seed=5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.reset_done = False
        self.port0 = AxiReadSlave(self, "r0", 14, self.rng)
        self.port1 = AxiReadSlave(self, "r1", 15, self.rng)
        self.walker = FakeWalker(self, self.rng)
        self.sink_k = BeatSink(self, "beat_k", self.rng)
        self.sink_v = BeatSink(self, "beat_v", self.rng)
        self.events = []
        self.hooks = []

    async def start(self):
        dut = self.dut
        dut.kv_base.value = KV_BASE
        dut.frame_shift.value = FRAME_SHIFT
        for name in ["ctx0_valid", "ctx0_kill", "ctx0_job", "ctx1_valid", "ctx1_kill", "ctx1_job",
                     "r0_arready", "r0_rvalid", "r0_rid", "r0_rdata", "r0_rresp", "r0_rlast",
                     "r1_arready", "r1_rvalid", "r1_rid", "r1_rdata", "r1_rresp", "r1_rlast",
                     "desc_req_valid", "desc_req_addr", "desc_req_beats", "desc_rsp_ready",
                     "line_req_valid", "line_req_addr", "line_req_beats", "line_rsp_ready",
                     "copy_req_valid", "copy_req_addr", "copy_req_beats", "copy_rsp_ready",
                     "q_req_valid", "q_req_addr", "q_req_beats", "q_req_ctx", "q_req_cancel", "q_rsp_ready",
                     "xlat_req_ready", "xlat_rsp_valid", "xlat_rsp_entry", "xlat_rsp_epoch",
                     "xlat_rsp_invalid", "xlat_rsp_bus_error", "xlat_epoch", "beat_k_ready",
                     "beat_v_ready"]:
            getattr(dut, name).value = 0
        Clock(dut.clk, 10, unit="ns").start()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            assert int(dut.r0_arvalid.value) == 0 and int(dut.r0_rready.value) == 0, "port active in reset"
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        self.reset_done = True

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"
        if int(self.dut.ev_valid.value):
            self.events.append((int(self.dut.ev_job.value), int(self.dut.ev_status.value)))
        # The idle status may lag the ports, but never shows idle with an accepted read open
        if self.reset_done and (self.port0.bursts or self.port1.bursts):
            assert int(self.dut.read_idle.value) == 0, "read ports idle with a burst in flight"
        for agent in [self.port0, self.port1, self.walker, self.sink_k, self.sink_v]:
            agent.tick(self.cycle)
        for hook in self.hooks:
            hook(self.cycle)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit=20000):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError("condition not reached")

    def dispatch(self, job):
        self.walker.tables.setdefault(job.seq, {}).update(job.pages)
        getattr(self.dut, f"ctx{job.ctx}_job").value = job.packed()
        getattr(self.dut, f"ctx{job.ctx}_valid").value = 1

    def ends(self, sink):
        return sum(1 for beat in sink.beats if beat[0] == "end")


def random_pages(rng, blocks, formats=(FORMAT_BF16,)):
    return {
        block: (rng.randrange(1, 4000), rng.choice(formats), rng.randint(0, 80), rng.randint(0, 80))
        for block in blocks
    }


def describe(beat):
    if beat[0] == "end":
        return f"job end of context {beat[1]}"
    return f"data {beat[1] & MASK64:#x} sop {beat[2]} eop {beat[3]} {beat[4]}"


def compare(stream, expected, name):
    for index, (got, want) in enumerate(zip(stream, expected)):
        assert got == want, f"{name} beat {index}: got {describe(got)}, expected {describe(want)}"
    assert len(stream) == len(expected), f"{name}: {len(stream)} beats, expected {len(expected)}"


# Tests


@cocotb.test()
async def one_job_pages(dut):
    """One job over several partial and whole pages arrives in block order on both ports."""
    bench = Bench(dut, seed=5)
    await bench.start()
    job = Job(ctx=0, job=2, start=21, end=21 + 16 * 6 + 7, head_dim=128, page_tokens=16, pages={})
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 200)
    compare(bench.sink_k.beats, job.expected(0), "K")
    compare(bench.sink_v.beats, job.expected(1), "V")
    await bench.run(4)
    assert int(dut.read_idle.value) == 1, "read ports not idle after the job"
    ids = {burst["id"] for burst in bench.port0.log}
    dut._log.info("one job: %d K beats, %d V beats, %d translations, IDs %s", len(bench.sink_k.beats),
                  len(bench.sink_v.beats), bench.walker.handed, sorted(ids))
    assert bench.walker.requests == [(3, block) for block in job.blocks()], "translations not in block order"
    assert not bench.events, f"unexpected events {bench.events}"


@cocotb.test()
async def two_jobs_formats(dut):
    """Two jobs in the two contexts stream in dispatch order with FP8, compressed and 4 KiB splits."""
    bench = Bench(dut, seed=9)
    await bench.start()
    first = Job(ctx=1, job=4, start=0, end=100, head_dim=256, page_tokens=32, pages={}, seq=7)
    first.pages = random_pages(bench.rng, first.blocks(), (FORMAT_BF16, FORMAT_FP8, FORMAT_COMPRESSED))
    second = Job(ctx=0, job=5, start=13, end=77, head_dim=64, page_tokens=64, pages={}, seq=8)
    second.pages = random_pages(bench.rng, second.blocks(), (FORMAT_BF16, FORMAT_FP8))
    empty = Job(ctx=0, job=6, start=40, end=40, head_dim=128, page_tokens=16, pages={}, seq=9)

    # Decoders that never stall and memory that answers in order with a fixed latency leave the
    # port limited by the ROB alone, so any gap comes from the job change
    bench.sink_k.rate = 1.0
    bench.sink_v.rate = 1.0
    for port in [bench.port0, bench.port1]:
        port.latency = (40, 40)
        port.gap = 0.0
        port.in_order = True
    bench.dispatch(first)
    await bench.run(30)
    bench.dispatch(second)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 2 and bench.ends(bench.sink_v) == 2)

    # The context of the second job is released and takes an empty job
    dut.ctx0_valid.value = 0
    await bench.step()
    await bench.step()
    bench.dispatch(empty)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 3 and bench.ends(bench.sink_v) == 3)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 200)
    compare(bench.sink_k.beats, first.expected(0) + second.expected(0) + empty.expected(0), "K")
    compare(bench.sink_v.beats, first.expected(1) + second.expected(1) + empty.expected(1), "V")

    # The read channels stay busy across the job boundary when two bursts cover the latency
    bursts = int(os.environ.get("SK_MAX_BURSTS", "8"))
    for name, port in [("K", bench.port0), ("V", bench.port1)]:
        cycles = port.beat_cycles[:sum(1 for beat in (first.expected(0) + second.expected(0)) if beat[0] == "beat")]
        longest = max(later - earlier for earlier, later in zip(cycles, cycles[1:]))
        dut._log.info("two jobs: %s port %d beats in %d cycles, longest gap %d", name, len(cycles),
                      cycles[-1] - cycles[0] + 1, longest)
        assert bursts < 2 or longest <= 4, f"{name} port idled {longest} cycles between bursts"


@cocotb.test()
async def kill_in_flight(dut):
    """A killed job stops issuing, drops its beats and ends once its bursts are back."""
    bench = Bench(dut, seed=21)
    await bench.start()
    bench.port0.latency = (80, 120)
    bench.port1.latency = (80, 120)
    job = Job(ctx=0, job=1, start=0, end=16 * 20, head_dim=128, page_tokens=16, pages={})
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    await bench.run_until(lambda: len(bench.port0.log) >= 4)
    dut.ctx0_kill.value = 1
    killed = bench.cycle
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)
    late = [b for b in bench.port0.log + bench.port1.log if b["issued"] > killed + 3 and b["id"] < 14]
    end_cycle = bench.cycle
    dut._log.info("kill: %d bursts issued, %d after the kill, %d K beats delivered", len(bench.port0.log),
                  len(late), len(bench.sink_k.beats))
    assert not late, "bursts issued after the kill"
    assert not bench.port0.bursts and not bench.port1.bursts, "job end sent before bursts returned"
    assert bench.sink_k.beats[-1] == ("end", 0) and bench.sink_v.beats[-1] == ("end", 0)
    assert end_cycle > 0


@cocotb.test()
async def control_and_copy_reads(dut):
    """Control and copy reads return in order with their own IDs while KV bursts run."""
    bench = Bench(dut, seed=33)
    await bench.start()
    job = Job(ctx=0, job=3, start=0, end=64, head_dim=128, page_tokens=16, pages={})
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    requests = [(0x20_0000 + 0x1000 * i + 64 * bench.rng.randrange(4), bench.rng.randint(1, 60))
                for i in range(6)]
    copies = [(0x30_0000 + 0x1000 * i, bench.rng.randint(1, 64)) for i in range(3)]
    received = {"desc": [], "copy": []}
    queues = {"desc": list(requests), "copy": list(copies)}
    for _ in range(8000):
        await bench.step()
        for name in ["desc", "copy"]:
            ready = int(bench.rng.random() < 0.7)
            getattr(dut, f"{name}_rsp_ready").value = ready
            if ready and int(getattr(dut, f"{name}_rsp_valid").value):
                received[name].append((int(getattr(dut, f"{name}_rsp_data").value),
                                       int(getattr(dut, f"{name}_rsp_last").value)))
            getattr(dut, f"{name}_req_valid").value = 0
            if queues[name]:
                getattr(dut, f"{name}_req_valid").value = 1
                getattr(dut, f"{name}_req_addr").value = queues[name][0][0]
                getattr(dut, f"{name}_req_beats").value = queues[name][0][1]
                if int(getattr(dut, f"{name}_req_ready").value):
                    queues[name].pop(0)
        done = sum(beats for _, beats in requests) == len(received["desc"]) and \
            sum(beats for _, beats in copies) == len(received["copy"])
        if done and bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1:
            break
    for name, issued in [("desc", requests), ("copy", copies)]:
        expected = []
        for address, beats in issued:
            expected += [(beat_pattern(address + 64 * i), int(i == beats - 1)) for i in range(beats)]
        assert received[name] == expected, f"{name} reads out of order or wrong"
    assert {b["id"] for b in bench.port0.log if b["id"] >= 14} == {14}, "control reads not on ID 14"
    assert {b["id"] for b in bench.port1.log if b["id"] >= 14} == {15}, "copy reads not on ID 15"
    compare(bench.sink_k.beats, job.expected(0), "K")
    dut._log.info("side reads: %d control beats, %d copy beats", len(received["desc"]), len(received["copy"]))


@cocotb.test()
async def query_and_descriptor_reads(dut):
    """Query and descriptor reads offered together through the control arbiter each return
    their own beats in order, while a KV job runs."""
    bench = Bench(dut, seed=35)
    await bench.start()
    job = Job(ctx=1, job=4, start=0, end=48, head_dim=64, page_tokens=16, pages={})
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    issued = {
        "desc": [(0x24_0000 + 0x1000 * i + 64 * bench.rng.randrange(4), bench.rng.randint(1, 16)) for i in range(6)],
        "q": [(0x28_0000 + 0x1000 * i, bench.rng.randint(1, 64)) for i in range(6)],
    }
    received = await offer_control_reads(bench, job, issued)
    dut._log.info("control reads: %d descriptor beats, %d query beats", len(received["desc"]), len(received["q"]))


@cocotb.test()
async def line_and_query_reads(dut):
    """Block-table line reads offered together with descriptor and query reads each return
    their own beats in order, while a KV job runs."""
    bench = Bench(dut, seed=37)
    await bench.start()
    job = Job(ctx=0, job=2, start=0, end=48, head_dim=64, page_tokens=16, pages={})
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    issued = {
        "desc": [(0x24_0000 + 0x1000 * i, bench.rng.randint(1, 8)) for i in range(4)],
        "line": [(0x2C_0000 + 0x1000 * i + 64 * bench.rng.randrange(8), bench.rng.randint(1, 4)) for i in range(8)],
        "q": [(0x28_0000 + 0x1000 * i, bench.rng.randint(1, 64)) for i in range(4)],
    }
    received = await offer_control_reads(bench, job, issued)
    dut._log.info("control reads: %d descriptor, %d line and %d query beats",
                  len(received["desc"]), len(received["line"]), len(received["q"]))


async def offer_control_reads(bench, job, issued):
    """Offer each control client's reads every cycle, check every client's beats and the K plane,
    and return the beats received by client."""
    dut = bench.dut
    queues = {name: list(requests) for name, requests in issued.items()}
    received = {name: [] for name in issued}

    # Offer every client each cycle until every beat is back
    for _ in range(12000):
        await bench.step()
        for name in issued:
            ready = int(bench.rng.random() < 0.7)
            getattr(dut, f"{name}_rsp_ready").value = ready
            if ready and int(getattr(dut, f"{name}_rsp_valid").value):
                received[name].append((int(getattr(dut, f"{name}_rsp_data").value),
                                       int(getattr(dut, f"{name}_rsp_last").value)))
            getattr(dut, f"{name}_req_valid").value = 0
            if queues[name]:
                getattr(dut, f"{name}_req_valid").value = 1
                getattr(dut, f"{name}_req_addr").value = queues[name][0][0]
                getattr(dut, f"{name}_req_beats").value = queues[name][0][1]
                if int(getattr(dut, f"{name}_req_ready").value):
                    queues[name].pop(0)
        done = all(len(received[name]) == sum(beats for _, beats in requests) for name, requests in issued.items())
        if done and bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1:
            break

    # Check each client's beats
    for name, requests in issued.items():
        expected = []
        for address, beats in requests:
            expected += [(beat_pattern(address + 64 * i), int(i == beats - 1)) for i in range(beats)]
        assert received[name] == expected, f"{name} reads: {len(received[name])} of {len(expected)} beats, or out of order"
    compare(bench.sink_k.beats, job.expected(0), "K")
    return received


@cocotb.test()
async def cancelled_query_reads(dut):
    """Query reads of a cancelled context that are still waiting for buffer space are dropped
    after the context's earlier reads, and the other context's reads then run."""
    bench = Bench(dut, seed=41)
    await bench.start()
    first = [(1, 0x30_0000, 64), (1, 0x31_0000, 64), (1, 0x32_0000, 16), (1, 0x33_0000, 16),
             (1, 0x34_0000, 16)]
    second = [(0, 0x38_0000, 8), (0, 0x39_0000, 64), (0, 0x3A_0000, 64)]
    queue = list(first)
    events = []
    cancelled = None
    ready = 0

    def collect():
        if int(dut.q_rsp_drop.value):
            events.append(("drop",))
        if ready and int(dut.q_rsp_valid.value):
            events.append(("beat", int(dut.q_rsp_data.value), int(dut.q_rsp_last.value)))

    def offer():
        dut.q_req_valid.value = 0
        if queue:
            ctx, address, beats = queue[0]
            dut.q_req_valid.value = 1
            dut.q_req_ctx.value = ctx
            dut.q_req_addr.value = address
            dut.q_req_beats.value = beats
            if int(dut.q_req_ready.value):
                queue.pop(0)

    # Fill the buffer with two unread bursts, so the later reads wait for space
    dut.q_rsp_ready.value = 0
    for _ in range(2000):
        await bench.step()
        collect()
        offer()
        issued = [b for b in bench.port0.log if b["id"] == 14]
        if len(issued) == 2 and len(queue) == 1 and not bench.port0.bursts:
            break
    assert len(queue) == 1, "query reads not queued behind the full buffer"
    dut._log.info("cycle %d: %d reads issued, %d waiting, cancelling context 1", bench.cycle,
                  len(issued), len(first) - len(issued))

    # Cancel context 1, then read for context 0 and drain
    dut.q_req_cancel.value = 0b10
    cancelled = bench.cycle
    for cycle in range(6000):
        await bench.step()
        if cycle == 20:
            ready = 1
            dut.q_rsp_ready.value = 1
            queue += second
        collect()
        offer()
        finished = sum(1 for event in events if event[0] == "drop" or event[2])
        if finished == len(first) + len(second):
            break

    # Check the issued bursts and the order of data and drops
    late = [b for b in bench.port0.log if b["id"] == 14 and b["issued"] > cancelled
            and b["addr"] >> 16 < 0x38]
    assert not late, f"cancelled reads issued: {[hex(b['addr']) for b in late]}"
    expected = []
    for request in first[:2] + [None] * 3 + second:
        if request is None:
            expected.append(("drop",))
        else:
            _, address, beats = request
            expected += [("beat", beat_pattern(address + 64 * i), int(i == beats - 1)) for i in range(beats)]
    assert events == expected, f"query responses: {len(events)} events, {len(expected)} expected"
    dut._log.info("%d reads dropped, %d beats returned", events.count(("drop",)), len(events) - 3)


@cocotb.test()
async def port_utilization(dut):
    """Two 1,024-token jobs at d=128 with 180 cycles of latency keep both ports busy."""
    bursts = int(os.environ.get("SK_MAX_BURSTS", "8"))
    results = {}
    for interleave in [False, True]:
        bench = Bench(dut, seed=44)
        await bench.start()
        bench.sink_k.rate = 1.0
        bench.sink_v.rate = 1.0
        for port in [bench.port0, bench.port1]:
            port.latency = (180, 180)
            port.gap = 0.0
            port.interleave = interleave
        jobs = [Job(ctx=index, job=index, start=0, end=1024, head_dim=128, page_tokens=16, pages={},
                    seq=20 + index) for index in range(2)]
        for job in jobs:
            job.pages = random_pages(bench.rng, job.blocks())
            bench.dispatch(job)
            await bench.step()
        await bench.run_until(lambda: bench.ends(bench.sink_k) == 2 and bench.ends(bench.sink_v) == 2, 40000)
        for name, port in [("K", bench.port0), ("V", bench.port1)]:
            span = port.beat_cycles[-1] - port.log[0]["issued"] + 1
            results[(name, interleave)] = port.beats / span
        compare(bench.sink_k.beats, jobs[0].expected(0) + jobs[1].expected(0), "K")
        compare(bench.sink_v.beats, jobs[0].expected(1) + jobs[1].expected(1), "V")
        dut._log.info("utilization with %s returns, %d bursts: K %.3f, V %.3f",
                      "beat-interleaved" if interleave else "whole-burst", bursts,
                      results[("K", interleave)], results[("V", interleave)])
        dut.ctx0_valid.value = 0
        dut.ctx1_valid.value = 0
    if bursts == 8:
        assert min(results[("K", False)], results[("V", False)]) >= 0.85, "port utilization below 85%"


def page_of(data):
    address = ((data & MASK64) * pow(0x9E3779B97F4A7C15, -1, 1 << 64)) & MASK64
    return (address - KV_BASE) >> FRAME_SHIFT


@cocotb.test()
async def epoch_flip(dut):
    """At an epoch flip held translations without bursts are released and looked up again."""
    bench = Bench(dut, seed=51)
    await bench.start()
    for port in [bench.port0, bench.port1]:
        port.latency = (100, 140)
    job = Job(ctx=1, job=6, start=0, end=16 * 24, head_dim=128, page_tokens=16, pages={}, seq=11)
    job.pages = random_pages(bench.rng, job.blocks())
    bench.dispatch(job)
    await bench.run_until(lambda: len(bench.port0.log) >= 6 and bench.walker.held(0) >= 12)

    # The table moves every page, then the epoch flips
    moved = {block: (page + 5000, fmt, k, v) for block, (page, fmt, k, v) in job.pages.items()}
    bench.walker.tables[job.seq].update(moved)
    started = {page_of(beat_pattern(b["addr"])) for b in bench.port0.log + bench.port1.log}
    bench.walker.flip()
    flipped = bench.cycle
    await bench.run(40)
    held_old = bench.walker.held(0)
    dut._log.info("flip at %d: %d old translations still held, %d pages started", flipped, held_old, len(started))
    assert held_old <= len(started), "unused old-epoch translations not released at the flip"
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)

    # Every plane reads one page, and the old page only if a burst of that page left before the flip
    for name, sink in [("K", bench.sink_k), ("V", bench.sink_v)]:
        pages = {}
        for beat in sink.beats:
            if beat[0] == "beat":
                pages.setdefault(beat[4]["block"], set()).add(page_of(beat[1]))
        for block, used in pages.items():
            old_page, new_page = job.pages[block][0], moved[block][0]
            assert len(used) == 1, f"{name} block {block} read from pages {used}"
            assert used == {new_page} or (used == {old_page} and old_page in started), (
                f"{name} block {block} read the old page after the flip")
    assert bench.walker.held(0) == 0 and bench.walker.held(1) == 0


async def hold_v_until_k_ahead(bench, job):
    """Fill the V reorder buffer with held data until a K burst is in flight for a block whose
    V plane has not started, so that the flip falls between the two planes of that block."""
    bursts = int(os.environ.get("SK_MAX_BURSTS", "8"))
    block_of = {entry[0]: block for block, entry in job.pages.items()}

    def k_ahead():
        v_blocks = {block_of[page_at(burst["addr"])] for burst in bench.port1.log}
        return [burst for burst in bench.port0.bursts if block_of[page_at(burst["addr"])] not in v_blocks]

    for port in [bench.port0, bench.port1]:
        port.ready_rate = 1.0
    bench.port0.latency = (150, 200)
    bench.port1.latency = (20, 40)
    bench.port1.hold = True
    bench.dispatch(job)
    await bench.run_until(lambda: len(bench.port1.log) >= bursts and k_ahead())
    await bench.run(20)
    bench.dut._log.info("V reorder buffer full with %d bursts, K bursts in flight for blocks %s", len(bench.port1.log),
                        sorted({block_of[page_at(burst["addr"])] for burst in k_ahead()}))


def flip_and_watch(bench, job, moved):
    """Move the pages, flip the epoch and record the cycle the old epoch count drains."""
    bench.walker.tables[job.seq].update(moved)
    bench.walker.flip()
    fence = {"flip": bench.cycle}

    def watch(cycle):
        if "done" not in fence and bench.walker.held(1 - bench.walker.epoch) == 0:
            fence["done"] = cycle

    bench.hooks.append(watch)
    bench.port1.hold = False
    return fence


@cocotb.test()
async def flip_between_planes(dut):
    """T1: bursts after the flip use new translations only, and the fence waits for older bursts alone."""
    bench = Bench(dut, seed=81)
    await bench.start()
    job = Job(ctx=0, job=5, start=24, end=64 * 5, head_dim=256, page_tokens=64, pages={}, seq=14)
    job.pages = random_pages(bench.rng, job.blocks())
    await hold_v_until_k_ahead(bench, job)

    # The host copies every page, rewrites the entries and invalidates
    moved = {block: (page + 5000, fmt, k, v) for block, (page, fmt, k, v) in job.pages.items()}
    fence = flip_and_watch(bench, job, moved)
    flip = fence["flip"]
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)

    # A burst taken at the AXI port up to the flip cycle left the engine before it saw the flip
    old_pages = {entry[0] for entry in job.pages.values()}
    bursts = bench.port0.log + bench.port1.log
    before = [burst for burst in bursts if burst["issued"] <= flip]
    late_old = [burst for burst in bursts if burst["issued"] > flip and page_at(burst["addr"]) in old_pages]
    assert not late_old, f"{len(late_old)} bursts went to an old page after the flip, first at {late_old[0]['issued']}"

    # Every beat comes from the old page only if its burst left before the flip
    def page_for(block, plane, offset):
        log = bench.port0.log if plane == 0 else bench.port1.log
        burst = burst_covering(log, plane_base(job.pages[block][0], plane) + offset)
        return job.pages[block][0] if burst is not None else moved[block][0]

    compare(bench.sink_k.beats, job.expected(0, page_for), "K")
    compare(bench.sink_v.beats, job.expected(1, page_for), "V")

    # The scenario must contain a V plane cut by the flip and a V plane started after K
    def pages_by_block(sink):
        pages = {}
        for beat in sink.beats:
            if beat[0] == "beat":
                pages.setdefault(beat[4]["block"], set()).add(page_of(beat[1]))
        return pages

    v_pages = pages_by_block(bench.sink_v)
    k_pages = pages_by_block(bench.sink_k)
    cut = [block for block, used in v_pages.items() if len(used) == 2]
    behind = [block for block in v_pages if v_pages[block] == {moved[block][0]} and job.pages[block][0] in k_pages[block]]
    assert cut, "no V plane was cut by the flip"
    assert behind, "no block had its K plane issued before the flip and its V plane after it"
    for block in cut + behind:
        assert any(cycle > flip and key == (job.seq, block) for cycle, key in bench.walker.timeline), (
            f"block {block} was not looked up again after the flip")

    # The fence completes a few cycles after the last beat of the last burst issued before the flip
    last_return = max(burst["done"] for burst in before)
    dut._log.info("flip at %d: %d bursts before, %d after, V planes cut %s, V behind K %s, last old beat at %d, "
                  "fence drained at %d", flip, len(before), len(bursts) - len(before), cut, behind, last_return,
                  fence.get("done", -1))
    assert last_return < fence["done"] <= last_return + 8, "fence did not drain right after the old bursts"
    assert bench.walker.held(0) == 0 and bench.walker.held(1) == 0, "translations left counted"
    assert not bench.events, f"unexpected events {bench.events}"


@cocotb.test()
async def flip_changes_format(dut):
    """A plane cut by the flip whose page turns compressed fails the job with a format error."""
    bench = Bench(dut, seed=83)
    await bench.start()
    job = Job(ctx=1, job=6, start=24, end=64 * 5, head_dim=256, page_tokens=64, pages={}, seq=15)
    job.pages = random_pages(bench.rng, job.blocks())
    await hold_v_until_k_ahead(bench, job)
    moved = {block: (page + 5000, FORMAT_COMPRESSED, 40, 40) for block, (page, _, _, _) in job.pages.items()}
    fence = flip_and_watch(bench, job, moved)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)
    old_pages = {entry[0] for entry in job.pages.values()}
    late_old = [burst for burst in bench.port0.log + bench.port1.log
                if burst["issued"] > fence["flip"] and page_at(burst["addr"]) in old_pages]
    dut._log.info("format change at %d: events %s, fence drained at %d", fence["flip"], bench.events,
                  fence.get("done", -1))
    assert not late_old, "a burst went to an old page after the flip"
    assert bench.events == [(6, 5)], "expected one format error for job 6"
    assert bench.walker.held(0) == 0 and bench.walker.held(1) == 0, "translations left counted"


@cocotb.test()
async def random_flips(dut):
    """Repeated flips while two jobs stream, and a kill during a fence, never send a burst to a
    retired page, never stall and leave nothing counted."""
    bench = Bench(dut, seed=91)
    await bench.start()
    rng = bench.rng
    for port in [bench.port0, bench.port1]:
        port.latency = (30, 160)
        port.ready_rate = 1.0
    jobs = [
        Job(ctx=0, job=1, start=5, end=64 * 6 - 3, head_dim=256, page_tokens=64, pages={}, seq=30),
        Job(ctx=1, job=2, start=0, end=16 * 20, head_dim=128, page_tokens=16, pages={}, seq=31),
        Job(ctx=0, job=3, start=0, end=64 * 8, head_dim=256, page_tokens=64, pages={}, seq=32),
    ]
    for number, job in enumerate(jobs):
        job.pages = {block: (100 * (number + 1) + block, FORMAT_BF16, 0, 0) for block in job.blocks()}
    retired = []

    async def move_and_flip(moving):
        """Move three blocks of every job still running and flip the epoch."""
        for job in moving:
            for block in rng.sample(job.blocks(), 3):
                page, fmt, k_lines, v_lines = bench.walker.tables[job.seq][block]
                bench.walker.tables[job.seq][block] = (page + 1000, fmt, k_lines, v_lines)
                retired.append((bench.cycle, page))
        bench.walker.flip()

    async def drained():
        old = 1 - bench.walker.epoch
        await bench.run_until(lambda: bench.walker.held(old) == 0, 5000)

    # Six fences while two jobs stream
    bench.dispatch(jobs[0])
    bench.dispatch(jobs[1])
    for _ in range(6):
        await bench.run(rng.randint(10, 150))
        await move_and_flip(jobs[:2])
        await drained()
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 2 and bench.ends(bench.sink_v) == 2)

    # A third job is killed a few cycles after a flip, before the fence has drained
    dut.ctx0_valid.value = 0
    await bench.run(2)
    bench.dispatch(jobs[2])
    await bench.run(rng.randint(150, 300))
    await move_and_flip(jobs[2:])
    await bench.run(rng.randint(1, 8))
    assert bench.walker.held(1 - bench.walker.epoch) > 0, "fence drained before the kill"
    dut.ctx0_kill.value = 1
    killed = bench.cycle
    await drained()
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 3 and bench.ends(bench.sink_v) == 3)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)

    # No burst leaves for a page after the flip that retired it, nor for the killed job
    bursts = bench.port0.log + bench.port1.log
    late = [burst for burst in bursts
            if any(cycle < burst["issued"] and page == page_at(burst["addr"]) for cycle, page in retired)]
    assert not late, f"{len(late)} bursts went to a retired page, first at cycle {late[0]['issued']}"
    third_pages = {300 + block + 1000 * moves for block in jobs[2].blocks() for moves in range(8)}
    after_kill = [burst for burst in bursts if burst["issued"] > killed + 3 and page_at(burst["addr"]) in third_pages]
    assert not after_kill, "bursts issued for the killed job"

    # Each beat of the first two jobs comes from one of its block's pages, in plane order
    def page_for(job):
        def lookup(block, plane, offset):
            log = bench.port0.log if plane == 0 else bench.port1.log
            page = job.pages[block][0]
            while page < 10000:
                if burst_covering(log, plane_base(page, plane) + offset) is not None:
                    return page
                page += 1000
            return 0
        return lookup

    k_expected = jobs[0].expected(0, page_for(jobs[0])) + jobs[1].expected(0, page_for(jobs[1]))
    v_expected = jobs[0].expected(1, page_for(jobs[0])) + jobs[1].expected(1, page_for(jobs[1]))
    compare(bench.sink_k.beats[:len(k_expected)], k_expected, "K")
    compare(bench.sink_v.beats[:len(v_expected)], v_expected, "V")
    assert bench.sink_k.beats[-1] == ("end", 0) and bench.sink_v.beats[-1] == ("end", 0)
    moved = sum(1 for beat in bench.sink_k.beats + bench.sink_v.beats if beat[0] == "beat" and page_of(beat[1]) >= 1000)
    dut._log.info("random flips: 7 fences, %d bursts, %d beats from moved pages, kill at %d", len(bursts), moved, killed)
    assert bench.walker.held(0) == 0 and bench.walker.held(1) == 0, "translations left counted"
    assert not bench.events, f"unexpected events {bench.events}"


@cocotb.test()
async def translation_error(dut):
    """An invalid translation fails the job with one error event and still ends it."""
    bench = Bench(dut, seed=61)
    await bench.start()
    job = Job(ctx=0, job=7, start=0, end=16 * 6, head_dim=64, page_tokens=16, pages={}, seq=12)
    job.pages = random_pages(bench.rng, job.blocks())
    bench.walker.invalid.add((job.seq, 3))
    bench.dispatch(job)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)
    blocks = {beat[4]["block"] for beat in bench.sink_k.beats if beat[0] == "beat"}
    dut._log.info("invalid translation: events %s, K blocks %s", bench.events, sorted(blocks))
    assert bench.events == [(7, 4)], "expected one invalid-translation error for job 7"
    assert all(block < 3 for block in blocks), "blocks after the invalid one were delivered"


@cocotb.test()
async def read_error(dut):
    """An error response on a KV burst fails the job with a bus error."""
    bench = Bench(dut, seed=71)
    await bench.start()
    job = Job(ctx=1, job=3, start=0, end=16 * 8, head_dim=128, page_tokens=16, pages={}, seq=13)
    job.pages = random_pages(bench.rng, job.blocks())
    page = job.pages[2][0]
    bench.port1.errors.add(KV_BASE + (page << FRAME_SHIFT) + (1 << (FRAME_SHIFT - 1)) + 64 * 5)
    bench.dispatch(job)
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 1 and bench.ends(bench.sink_v) == 1)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)
    dut._log.info("read error: events %s, %d V beats delivered", bench.events,
                  sum(1 for beat in bench.sink_v.beats if beat[0] == "beat"))
    assert bench.events == [(3, 7)], "expected one bus error for job 3"
    assert not bench.port0.bursts and not bench.port1.bursts, "job end before its bursts returned"


@cocotb.test()
async def failed_slot_after_empty_job(dut):
    """A failed translation left at the issue pointer is skipped by the next job of its context."""
    bench = Bench(dut, seed=83)
    await bench.start()
    failing = Job(ctx=0, job=1, start=16 * 3 + 2, end=16 * 3 + 9, head_dim=64, page_tokens=16, pages={}, seq=14)
    empty = Job(ctx=0, job=2, start=40, end=40, head_dim=64, page_tokens=16, pages={}, seq=14)
    single = Job(ctx=0, job=3, start=19, end=20, head_dim=64, page_tokens=16, pages={}, seq=14)
    pages = random_pages(bench.rng, range(8))
    for job in [failing, empty, single]:
        job.pages = pages
    bench.walker.invalid.add((failing.seq, 3))

    # Run three jobs one after another on context 0, so its generation bit returns to that of the failed job
    for number, job in enumerate([failing, empty, single]):
        bench.dispatch(job)
        try:
            await bench.run_until(lambda: bench.ends(bench.sink_k) == number + 1 and bench.ends(bench.sink_v) == number + 1, 3000)
        except AssertionError:
            raise AssertionError(f"job {job.job} on context 0 got no job end on both ports") from None
        dut.ctx0_valid.value = 0
        await bench.run(2)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)

    # Expect only the job ends of the first two jobs and the one block of the third
    expected_k = [("end", 0), ("end", 0)] + single.expected(0)
    expected_v = [("end", 0), ("end", 0)] + single.expected(1)
    dut._log.info("failed slot: events %s, %d K beats", bench.events, len(bench.sink_k.beats))
    compare(bench.sink_k.beats, expected_k, "K")
    compare(bench.sink_v.beats, expected_v, "V")
    assert bench.events == [(1, 4)], f"expected one invalid-translation error for job 1, got {bench.events}"


@cocotb.test()
async def late_error_answer_of_dead_job(dut):
    """A translation error that returns after its job ended must not fail a later job of the context."""
    bench = Bench(dut, seed=91)
    await bench.start()
    failing = Job(ctx=0, job=1, start=0, end=16 * 4, head_dim=64, page_tokens=16, pages={}, seq=15)
    empty = Job(ctx=0, job=2, start=40, end=40, head_dim=64, page_tokens=16, pages={}, seq=15)
    later = Job(ctx=0, job=3, start=16 * 5 + 2, end=16 * 5 + 6, head_dim=64, page_tokens=16, pages={}, seq=15)
    pages = random_pages(bench.rng, range(8))
    for job in [failing, empty, later]:
        job.pages = pages
    bench.walker.invalid.add((15, 0))
    bench.walker.invalid.add((15, 1))

    # Hold the answer of block 1 until the later job is dispatched
    held = 10**9
    bench.dispatch(failing)
    await bench.run_until(lambda: any(key == (15, 1) for _, key in bench.walker.pending), 2000)
    bench.walker.pending = [(held if key == (15, 1) else due, key) for due, key in bench.walker.pending]

    # Let the failed job and an empty job pass through context 0, then dispatch the later job
    for number, job in enumerate([failing, empty]):
        await bench.run_until(lambda: bench.ends(bench.sink_k) == number + 1 and bench.ends(bench.sink_v) == number + 1, 3000)
        dut.ctx0_valid.value = 0
        await bench.run(2)
        if job is failing:
            bench.dispatch(empty)
    bench.dispatch(later)
    await bench.run(30)

    # Release the held answers behind which the later job waits
    bench.walker.pending = [(bench.cycle + 1 if due == held else due, key) for due, key in bench.walker.pending]
    await bench.run_until(lambda: bench.ends(bench.sink_k) == 3 and bench.ends(bench.sink_v) == 3, 3000)
    await bench.run_until(lambda: bench.walker.released == bench.walker.handed, 300)
    dut._log.info("late answer: events %s, %d K beats", bench.events, len(bench.sink_k.beats))
    assert bench.events == [(1, 4)], f"the later job was failed by an answer of the dead job: {bench.events}"
    compare(bench.sink_k.beats, [("end", 0), ("end", 0)] + later.expected(0), "K")
    compare(bench.sink_v.beats, [("end", 0), ("end", 0)] + later.expected(1), "V")


# Pytest entry


def fetch_sources(rtl):
    shared = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    lists = []
    for name in ["common/common.f", "ram/ram.f", "ram/sim/sim.f"]:
        folder = (rtl / name).parent
        lists += [folder / line.strip() for line in (rtl / name).read_text().split() if line.strip()]
    units = []
    for name in ["walker/walker.f", "fetch/fetch.f"]:
        units += [rtl / line.strip()[len("rtl/"):] for line in (rtl / name).read_text().split() if line.strip()]
    checkers = [rtl / "checkers" / "sk_reset_chk.sv", rtl / "checkers" / "sk_bt_walker_chk.sv",
                rtl / "checkers" / "sk_bt_walker_prop_chk.sv", rtl / "checkers" / "sk_kv_fetch_chk.sv",
                rtl / "checkers" / "sk_bind_mem.sv"]
    return [str(path) for path in shared + lists + units + checkers]


@pytest.mark.parametrize(
    "parameters",
    [{"MAX_BURSTS": 8, "MAX_HEAD_DIM": 256}, {"MAX_BURSTS": 3, "MAX_HEAD_DIM": 256}],
    ids=["bursts8", "bursts3"],
)
def test_fetch(parameters):
    rtl = rtl_root()
    build_dir = build_root() / "fetch" / f"b{parameters['MAX_BURSTS']}"
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=fetch_sources(rtl) + [str(HERE / "sk_kv_fetch_tb.sv")],
        hdl_toplevel="sk_kv_fetch_tb",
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
        test_module="test_fetch",
        hdl_toplevel="sk_kv_fetch_tb",
        hdl_toplevel_lang="verilog",
        seed=7,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={"SK_MAX_BURSTS": str(parameters["MAX_BURSTS"])},
    )
