# Append and page copy smoke test

import os
import random
from collections import deque
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
CYCLE_LIMIT = 60000

EV_ERROR, EV_APPEND_DONE, EV_COPY_DONE = 0, 2, 4
ST_SUCCESS, ST_FORMAT = 0, 5
FMT_BF16, FMT_COMP = 0, 2
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
PAGE_CODE = {16: 0, 32: 1, 64: 2}
KV_BASE = 0x4000_0000
FRAME_SHIFT = 14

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
    print(f"[append] {message}", flush=True)


def pack_fields(values, width):
    word = 0
    for index, element in enumerate(values):
        word |= (element & ((1 << width) - 1)) << (width * index)
    return word


def frame(page):
    return KV_BASE + (page << FRAME_SHIFT)


class ReadServer:
    """In-order read responses after a fixed latency, random request ready."""

    def __init__(self, dut, prefix, memory, latency):
        self.dut = dut
        self.prefix = prefix
        self.memory = memory
        self.latency = latency
        self.beats = deque()
        self.requests = []

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def service(self, cycle):
        ready = int(random.random() < 0.7)
        if int(self.signal("req_valid").value) and ready:
            address = int(self.signal("req_addr").value)
            beats = int(self.signal("req_beats").value)
            self.requests.append((address, beats))
            for beat in range(beats):
                self.beats.append((cycle + self.latency, address + 64 * beat, beat == beats - 1))
        self.signal("req_ready").value = ready
        self.signal("rsp_valid").value = 0
        if self.beats and self.beats[0][0] <= cycle and random.random() < 0.8:
            _, line, last = self.beats.popleft()
            self.signal("rsp_valid").value = 1
            self.signal("rsp_data").value = self.memory.get(line, 0)
            self.signal("rsp_last").value = int(last)
            self.signal("rsp_error").value = 0


class WriteServer:
    """Write address, data and responses with random backpressure."""

    def __init__(self, dut, prefix, memory):
        self.dut = dut
        self.prefix = prefix
        self.memory = memory
        self.addresses = deque()
        self.current = None
        self.responses = deque()
        self.bursts = []

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def service(self, cycle):
        aw_ready = int(random.random() < 0.6)
        if int(self.signal("aw_valid").value) and aw_ready:
            burst = (int(self.signal("aw_addr").value), int(self.signal("aw_beats").value))
            self.addresses.append(burst)
            self.bursts.append(burst)
        self.signal("aw_ready").value = aw_ready

        if self.current is None and self.addresses:
            address, beats = self.addresses.popleft()
            self.current = [address, beats, 0]
        w_ready = int(self.current is not None and random.random() < 0.7)
        if int(self.signal("w_valid").value) and w_ready:
            address, beats, index = self.current
            self.memory[address + 64 * index] = int(self.signal("w_data").value)
            last = int(self.signal("w_last").value)
            assert last == int(index == beats - 1), f"{self.prefix}: w_last at beat {index} of {beats}"
            self.current[2] += 1
            if last:
                self.responses.append(cycle + random.randint(3, 20))
                self.current = None
        self.signal("w_ready").value = w_ready

        self.signal("b_valid").value = 0
        self.signal("b_error").value = 0
        if self.responses and self.responses[0] <= cycle:
            self.responses.popleft()
            self.signal("b_valid").value = 1


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.memory = {}
        self.new_reads = ReadServer(dut, "new", self.memory, 40)
        self.copy_reads = ReadServer(dut, "copy", self.memory, 30)
        self.append_writes = WriteServer(dut, "wa", self.memory)
        self.copy_writes = WriteServer(dut, "wc", self.memory)
        self.events = []
        self.epoch = 0
        self.pages = {}
        self.xlat_queue = deque()
        self.held = [0, 0]
        self.lookups = []
        self.contexts = [None, None]
        self.kill = [0, 0]

    async def start(self):
        dut = self.dut
        for handle_name in (
            "ctx_valid",
            "ctx_kill",
            "ctx_job",
            "ctx_qpos0",
            "ctx_new_rows",
            "ctx_head_dim",
            "ctx_page",
            "ctx_fp8",
            "ctx_new_addr",
            "ctx_seq",
            "cmd_valid",
            "cmd_job",
            "cmd_compress",
            "cmd_src_page",
            "cmd_dst_page",
            "cmd_k_lines",
            "cmd_v_lines",
            "xlat_req_ready",
            "xlat_rsp_valid",
            "xlat_rsp_page",
            "xlat_rsp_format",
            "xlat_rsp_epoch",
            "xlat_rsp_invalid",
            "xlat_rsp_bus_error",
            "xlat_epoch",
            "fk_rd_enable",
            "fk_rd_ctx",
            "fk_rd_row",
            "fk_rd_slice",
            "fv_rd_enable",
            "fv_rd_ctx",
            "fv_rd_row",
            "fv_rd_slice",
        ):
            getattr(dut, handle_name).value = 0
        dut.kv_base.value = KV_BASE
        dut.frame_shift.value = FRAME_SHIFT
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_contexts(self):
        dut = self.dut
        jobs = [job or {} for job in self.contexts]
        dut.ctx_valid.value = pack_fields([int(job is not None) for job in self.contexts], 1)
        dut.ctx_kill.value = pack_fields(self.kill, 1)
        dut.ctx_job.value = pack_fields([job.get("job", 0) for job in jobs], 3)
        dut.ctx_qpos0.value = pack_fields([job.get("qpos0", 0) for job in jobs], 32)
        dut.ctx_new_rows.value = pack_fields([job.get("rows", 0) for job in jobs], 5)
        dut.ctx_head_dim.value = pack_fields([HEAD_DIM_CODE[job.get("dim", 64)] for job in jobs], 2)
        dut.ctx_page.value = pack_fields([PAGE_CODE[job.get("page", 16)] for job in jobs], 2)
        dut.ctx_fp8.value = 0
        dut.ctx_new_addr.value = pack_fields([job.get("new_addr", 0) for job in jobs], 64)
        dut.ctx_seq.value = pack_fields([job.get("seq", 0) for job in jobs], 16)

    def service_xlat(self):
        dut = self.dut
        ready = int(random.random() < 0.7)
        if int(dut.xlat_req_valid.value) and ready:
            key = (int(dut.xlat_req_seq.value), int(dut.xlat_req_block.value))
            self.lookups.append(key)
            self.xlat_queue.append((self.cycle + random.randint(2, 8), key))
        dut.xlat_req_ready.value = ready
        dut.xlat_rsp_valid.value = 0
        if self.xlat_queue and self.xlat_queue[0][0] <= self.cycle:
            _, key = self.xlat_queue.popleft()
            page, page_format = self.pages[key]
            dut.xlat_rsp_valid.value = 1
            dut.xlat_rsp_page.value = page
            dut.xlat_rsp_format.value = page_format
            dut.xlat_rsp_epoch.value = self.epoch
            dut.xlat_rsp_invalid.value = 0
            dut.xlat_rsp_bus_error.value = 0
            self.held[self.epoch] += 1
        if int(dut.xlat_release_valid.value):
            epoch = int(dut.xlat_release_epoch.value)
            self.held[epoch] -= 1
            assert self.held[epoch] >= 0, f"release of an epoch {epoch} translation that is not held"
        dut.xlat_epoch.value = self.epoch

    async def tick(self, count=1):
        dut = self.dut
        for _ in range(count):
            self.new_reads.service(self.cycle)
            self.copy_reads.service(self.cycle)
            self.append_writes.service(self.cycle)
            self.copy_writes.service(self.cycle)
            self.service_xlat()
            self.drive_contexts()
            if int(dut.ev_valid.value):
                self.events.append(
                    (int(dut.ev_job.value), int(dut.ev_kind.value), int(dut.ev_status.value), int(dut.ev_data.value))
                )
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"

    async def wait_event(self, kind, job, limit=8000):
        for _ in range(limit):
            for event in self.events:
                if event[0] == job and event[1] == kind:
                    return event
            await self.tick()
        raise AssertionError(f"no event {kind} for job {job}; events {self.events}")

    def place_rows(self, job):
        """New K and V rows in memory at new_addr."""
        lines = job["dim"] // 32
        rows = job["rows"]
        job["k"] = []
        job["v"] = []
        for plane, store in ((0, job["k"]), (1, job["v"])):
            for row in range(rows):
                data = [random.getrandbits(512) for _ in range(lines)]
                store.append(data)
                base = job["new_addr"] + 64 * lines * (plane * rows + row)
                for index, word in enumerate(data):
                    self.memory[base + 64 * index] = word

    def check_rows(self, job, pages):
        lines = job["dim"] // 32
        half = 1 << (FRAME_SHIFT - 1)
        for row in range(job["rows"]):
            pos = job["qpos0"] + row
            page = pages[pos // job["page"]]
            base = frame(page) + (pos % job["page"]) * 64 * lines
            for index in range(lines):
                assert self.memory.get(base + 64 * index) == job["k"][row][index], f"K row {row} line {index}"
                assert self.memory.get(base + half + 64 * index) == job["v"][row][index], f"V row {row} line {index}"

    async def check_forward(self, ctx, job):
        dut = self.dut
        assert (int(dut.fk_ready.value) >> ctx) & 1 and (int(dut.fv_ready.value) >> ctx) & 1, "forward ready"
        for row in range(job["rows"]):
            for part in range(job["dim"] // 32):
                for prefix in ("fk", "fv"):
                    getattr(dut, f"{prefix}_rd_enable").value = 1
                    getattr(dut, f"{prefix}_rd_ctx").value = ctx
                    getattr(dut, f"{prefix}_rd_row").value = row
                    getattr(dut, f"{prefix}_rd_slice").value = part
                await self.tick()
                dut.fk_rd_enable.value = 0
                dut.fv_rd_enable.value = 0
                assert int(dut.fk_rd_data.value) == job["k"][row][part], f"forward K row {row} slice {part}"
                assert int(dut.fv_rd_data.value) == job["v"][row][part], f"forward V row {row} slice {part}"

    async def run_job(self, ctx, job):
        self.contexts[ctx] = None
        await self.tick(2)
        self.place_rows(job)
        self.contexts[ctx] = job
        await self.tick()


@cocotb.test()
async def append_and_copy(dut):
    """Rows straddling a page, an epoch flip, a compressed page, a copy and a compress."""
    random.seed(int(os.environ.get("SK_SEED", "3")))
    bench = Bench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    dim = min(128, max_head_dim)

    # Rows straddling a page boundary
    seq = 0x21
    bench.pages[(seq, 5)] = (40, FMT_BF16)
    bench.pages[(seq, 6)] = (41, FMT_BF16)
    job = dict(job=3, seq=seq, qpos0=16 * 5 + 13, rows=5, dim=dim, page=16, new_addr=0x20_0F80)
    await bench.run_job(0, job)
    event = await bench.wait_event(EV_APPEND_DONE, 3)
    assert event[2] == ST_SUCCESS, f"append status {event[2]}"
    assert (seq, 5) in bench.lookups and (seq, 6) in bench.lookups, "both pages translated"
    bench.check_rows(job, {5: 40, 6: 41})
    await bench.tick(3)
    assert int(dut.append_busy.value) == 0, "append busy after completion"
    assert bench.held == [0, 0], f"translations still held {bench.held}"
    await bench.check_forward(0, job)
    log(f"{job['rows']} rows across two pages written in bursts {bench.append_writes.bursts}")

    # Epoch flip while the translation is held and unused
    bench.new_reads.latency = 120
    bench.append_writes.bursts.clear()
    seq = 0x22
    bench.pages[(seq, 2)] = (50, FMT_BF16)
    job = dict(job=4, seq=seq, qpos0=64 * 2 + 7, rows=16, dim=max_head_dim, page=64, new_addr=0x30_0000)
    await bench.run_job(1, job)
    for _ in range(100):
        if bench.held[0]:
            break
        await bench.tick()
    assert bench.held[0] == 1, "translation held before the data returns"
    bench.pages[(seq, 2)] = (51, FMT_BF16)
    bench.epoch = 1
    await bench.tick(6)
    assert bench.held[0] == 0, "old-epoch translation released at the flip"
    event = await bench.wait_event(EV_APPEND_DONE, 4)
    assert event[2] == ST_SUCCESS
    assert bench.lookups.count((seq, 2)) == 2, "translation requested again after the flip"
    bench.check_rows(job, {2: 51})
    await bench.tick(3)
    assert bench.held == [0, 0], f"translations still held {bench.held}"
    log(f"epoch flip: released, translated again, rows written to the new page")
    bench.new_reads.latency = 40

    # Compressed page refuses the append
    writes_before = len(bench.append_writes.bursts)
    seq = 0x23
    bench.pages[(seq, 0)] = (60, FMT_COMP)
    job = dict(job=5, seq=seq, qpos0=3, rows=2, dim=dim, page=16, new_addr=0x40_0000)
    await bench.run_job(0, job)
    event = await bench.wait_event(EV_APPEND_DONE, 5)
    assert (5, EV_ERROR, ST_FORMAT, 0) in bench.events, f"format error event, events {bench.events}"
    assert event[2] == ST_FORMAT
    assert len(bench.append_writes.bursts) == writes_before, "no write into a compressed page"
    await bench.tick(3)
    assert bench.held[bench.epoch] == 0, "refused translation released"
    log("compressed page refused with a format error")

    # Copy of a frame
    src, dst, k_lines, v_lines = 7, 9, 40, 70
    half = 1 << (FRAME_SHIFT - 1)
    for index in range(k_lines):
        bench.memory[frame(src) + 64 * index] = random.getrandbits(512)
    for index in range(v_lines):
        bench.memory[frame(src) + half + 64 * index] = random.getrandbits(512)
    dut.cmd_valid.value = 1
    dut.cmd_job.value = 6
    dut.cmd_compress.value = 0
    dut.cmd_src_page.value = src
    dut.cmd_dst_page.value = dst
    dut.cmd_k_lines.value = k_lines
    dut.cmd_v_lines.value = v_lines
    for _ in range(100):
        ready = int(dut.cmd_ready.value)
        await bench.tick()
        if ready:
            break
    dut.cmd_valid.value = 0
    event = await bench.wait_event(EV_COPY_DONE, 6)
    assert event[2] == ST_SUCCESS and event[3] == (v_lines << 16) | (k_lines << 4), f"copy event {event}"
    for index in range(k_lines):
        assert bench.memory.get(frame(dst) + 64 * index) == bench.memory[frame(src) + 64 * index], f"K line {index}"
    for index in range(v_lines):
        assert bench.memory.get(frame(dst) + half + 64 * index) == bench.memory[frame(src) + half + 64 * index]
    log(f"copy of {k_lines} K and {v_lines} V lines in bursts {bench.copy_writes.bursts}")

    # Compress is refused until it is built
    dut.cmd_valid.value = 1
    dut.cmd_job.value = 7
    dut.cmd_compress.value = 1
    for _ in range(100):
        ready = int(dut.cmd_ready.value)
        await bench.tick()
        if ready:
            break
    dut.cmd_valid.value = 0
    event = await bench.wait_event(EV_COPY_DONE, 7)
    assert event[2] == ST_FORMAT, f"compress event {event}"
    log("compress answered with a format error")


# pytest entry

BUILDS = [{"MAX_HEAD_DIM": 256}, {"MAX_HEAD_DIM": 64}]


@pytest.mark.parametrize("parameters", BUILDS, ids=lambda p: f"d{p['MAX_HEAD_DIM']}")
def test_append_copy(parameters):
    rtl = rtl_root()
    build_dir = build_root() / "append" / f"d{parameters['MAX_HEAD_DIM']}"
    sources = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    sources += listed_sources(
        rtl,
        "common/common.f",
        "ram/ram.f",
        "ram/sim/sim.f",
        "arith/arith.f",
        "decoder/decoder.f",
        "qo/qo.f",
        "append/append.f",
        "checkers/sk_common_chk.f",
        "checkers/sk_dec_chk.f",
    )
    sources.append(HERE / "sk_append_copy_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_append_copy_tb",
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
        test_module="test_append_copy",
        hdl_toplevel="sk_append_copy_tb",
        hdl_toplevel_lang="verilog",
        seed=3,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+3"],
    )
