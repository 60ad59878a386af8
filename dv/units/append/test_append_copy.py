# Append, page copy and compress tests

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import cocotb_tools.runner
import ml_dtypes
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
if str(REPOSITORY / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(REPOSITORY / "dv" / "model"))

from sk_model import arith, codec  # noqa: E402

CYCLE_LIMIT = 200000

EV_ERROR, EV_APPEND_DONE, EV_COPY_DONE = 0, 2, 4
ST_SUCCESS, ST_ABORTED, ST_FORMAT, ST_BUS = 0, 1, 5, 7
FMT_BF16, FMT_FP8, FMT_COMP = 0, 1, 2
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
PAGE_CODE = {16: 0, 32: 1, 64: 2}
KV_BASE = 0x4000_0000
FRAME_SHIFT = 16
HALF_FRAME = 1 << (FRAME_SHIFT - 1)
FULL_STROBES = (1 << 64) - 1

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


def bf16_bits(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def f32_bits(value):
    return int(np.asarray(value, dtype=np.float32).view(np.uint32))


def lines_of(data):
    """Little-endian 64-byte lines of a byte string, as integers."""
    return [int.from_bytes(data[index : index + 64], "little") for index in range(0, len(data), 64)]


def elements_of(lines, count):
    """BF16 elements held by consecutive lines."""
    data = b"".join(line.to_bytes(64, "little") for line in lines)
    return np.frombuffer(data[: 2 * count], dtype="<u2")


# Cycles a server holds back an address while waiting for its client to cancel it
HOLD_LIMIT = 400


def held(server, taken, cancelled, cycle):
    """Hold back the address after the first hold_after ones until the client cancels, at most HOLD_LIMIT cycles."""
    if server.hold_after is None or taken < server.hold_after or cancelled:
        return False
    if server.hold_since is None:
        server.hold_since = cycle
    return cycle < server.hold_since + HOLD_LIMIT


class ReadServer:
    """In-order read responses after a fixed latency, random request ready. With cancel, a
    request taken while its client cancels is dropped in request order, as the fetch side
    channel does."""

    def __init__(self, dut, prefix, memory, latency, cancel=False):
        self.dut = dut
        self.prefix = prefix
        self.memory = memory
        self.latency = latency
        self.cancel = cancel
        self.ready_rate = 0.7
        self.hold_after = None
        self.hold_since = None
        self.beats = deque()
        self.requests = []
        self.error_lines = set()
        self.issued = []
        self.dropped = []
        self.returned = []
        self.error_cycles = []

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def service(self, cycle):
        ready = int(random.random() < self.ready_rate)
        cancelled = self.cancel and int(self.signal("req_cancel").value)
        if held(self, len(self.issued), cancelled, cycle):
            ready = 0
        if int(self.signal("req_valid").value) and ready:
            address = int(self.signal("req_addr").value)
            beats = int(self.signal("req_beats").value)
            if cancelled:
                self.dropped.append((cycle, address, beats))
                self.beats.append((cycle + 1, None, True))
            else:
                self.requests.append((address, beats))
                self.issued.append((cycle, address, beats))
                for beat in range(beats):
                    self.beats.append((cycle + self.latency, address + 64 * beat, beat == beats - 1))
        self.signal("req_ready").value = ready
        self.signal("rsp_valid").value = 0
        if self.cancel:
            self.signal("rsp_drop").value = 0
        if self.beats and self.beats[0][0] <= cycle and random.random() < 0.8:
            _, line, last = self.beats.popleft()
            if line is None:
                self.signal("rsp_drop").value = 1
            else:
                self.signal("rsp_valid").value = 1
                self.signal("rsp_data").value = self.memory.get(line, 0)
                self.signal("rsp_last").value = int(last)
                self.signal("rsp_error").value = int(line in self.error_lines)
                if line in self.error_lines:
                    self.error_cycles.append(cycle)
            self.returned.append(cycle)


class WriteServer:
    """Write address, data and responses with random backpressure; strobes select bytes. With
    cancel, an address taken while its client cancels is dropped, as the write arbiter drops the
    addresses it still holds."""

    def __init__(self, dut, prefix, memory, cancel=False):
        self.dut = dut
        self.prefix = prefix
        self.memory = memory
        self.cancel = cancel
        self.hold_after = None
        self.hold_since = None
        self.dropped = []
        self.drop_due = False
        self.addresses = deque()
        self.current = None
        self.responses = deque()
        self.bursts = []
        self.partial_strobes = 0
        self.hold = False
        self.accepted = []
        self.answered = []
        self.error_lines = set()
        self.error_cycles = []
        self.offers = []
        self.offered = False

    def signal(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def service(self, cycle):
        aw_ready = int(not self.hold and random.random() < 0.6)
        cancelled = self.cancel and int(self.signal("aw_cancel").value)
        if held(self, len(self.accepted), cancelled, cycle):
            aw_ready = 0
        aw_valid = int(self.signal("aw_valid").value)
        if aw_valid and not self.offered:
            self.offers.append(cycle)
        self.offered = bool(aw_valid and not aw_ready)
        if self.cancel:
            self.signal("aw_drop").value = int(self.drop_due)
            self.drop_due = False
        if aw_valid and aw_ready and cancelled:
            self.dropped.append((cycle, int(self.signal("aw_addr").value), int(self.signal("aw_beats").value)))
            self.drop_due = True
        elif aw_valid and aw_ready:
            burst = (int(self.signal("aw_addr").value), int(self.signal("aw_beats").value))
            self.addresses.append(burst)
            self.bursts.append(burst)
            self.accepted.append((cycle, burst))
        self.signal("aw_ready").value = aw_ready

        if self.current is None and self.addresses:
            address, beats = self.addresses.popleft()
            self.current = [address, beats, 0]
        w_ready = int(self.current is not None and random.random() < 0.7)
        if int(self.signal("w_valid").value) and w_ready:
            address, beats, index = self.current
            strobes = int(self.signal("w_strb").value)
            mask = sum(0xFF << (8 * byte) for byte in range(64) if (strobes >> byte) & 1)
            if strobes != FULL_STROBES:
                self.partial_strobes += 1
            line = address + 64 * index
            self.memory[line] = (self.memory.get(line, 0) & ~mask) | (int(self.signal("w_data").value) & mask)
            last = int(self.signal("w_last").value)
            assert last == int(index == beats - 1), f"{self.prefix}: w_last at beat {index} of {beats}"
            self.current[2] += 1
            if last:
                error = any(address + 64 * index in self.error_lines for index in range(beats))
                self.responses.append((cycle + random.randint(3, 20), address, error))
                self.current = None
        self.signal("w_ready").value = w_ready

        self.signal("b_valid").value = 0
        self.signal("b_error").value = 0
        if self.responses and self.responses[0][0] <= cycle:
            _, address, error = self.responses.popleft()
            self.answered.append((cycle, address))
            self.signal("b_valid").value = 1
            self.signal("b_error").value = int(error)
            if error:
                self.error_cycles.append(cycle)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.memory = {}
        self.new_reads = ReadServer(dut, "new", self.memory, 40)
        self.copy_reads = ReadServer(dut, "copy", self.memory, 30, cancel=True)
        self.append_writes = WriteServer(dut, "wa", self.memory)
        self.copy_writes = WriteServer(dut, "wc", self.memory, cancel=True)
        self.events = []
        self.event_cycles = []
        self.epoch = 0
        self.pages = {}
        self.xlat_queue = deque()
        self.held = [0, 0]
        self.releases = []
        self.lookups = []
        self.contexts = [None, None]
        self.released = [False, False]
        self.kill = [0, 0]
        self.driven = [False, False]
        self.fence = [None, None]
        self.fell = [None, None]
        self.fenced_cycles = 0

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
            "ctx_k_inv_scale",
            "ctx_v_inv_scale",
            "ctx_new_addr",
            "ctx_seq",
            "cmd_valid",
            "cmd_job",
            "cmd_compress",
            "cmd_src_page",
            "cmd_dst_page",
            "cmd_k_lines",
            "cmd_v_lines",
            "cmd_head_dim",
            "cmd_page",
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
        valid = [int(job is not None and not released) for job, released in zip(self.contexts, self.released)]
        dut.ctx_valid.value = pack_fields(valid, 1)
        dut.ctx_kill.value = pack_fields(self.kill, 1)
        dut.ctx_job.value = pack_fields([job.get("job", 0) for job in jobs], 3)
        dut.ctx_qpos0.value = pack_fields([job.get("qpos0", 0) for job in jobs], 32)
        dut.ctx_new_rows.value = pack_fields([job.get("rows", 0) for job in jobs], 5)
        dut.ctx_head_dim.value = pack_fields([HEAD_DIM_CODE[job.get("dim", 64)] for job in jobs], 2)
        dut.ctx_page.value = pack_fields([PAGE_CODE[job.get("page", 16)] for job in jobs], 2)
        dut.ctx_fp8.value = pack_fields([int(job.get("fp8", False)) for job in jobs], 1)
        dut.ctx_k_inv_scale.value = pack_fields([job.get("k_inv_scale", 0) for job in jobs], 32)
        dut.ctx_v_inv_scale.value = pack_fields([job.get("v_inv_scale", 0) for job in jobs], 32)
        dut.ctx_new_addr.value = pack_fields([job.get("new_addr", 0) for job in jobs], 64)
        dut.ctx_seq.value = pack_fields([job.get("seq", 0) for job in jobs], 16)

        # Expect busy from each rising valid with new rows
        for ctx, job in enumerate(self.contexts):
            if job is not None and not self.driven[ctx] and job.get("rows", 0):
                # Stop checking a context that takes a second job before its first append ends.
                # Dispatch never does that, and one completion clears the level for both.
                self.fence[ctx] = job["job"] if self.fence[ctx] is None else None
                self.fell[ctx] = None
            self.driven[ctx] = job is not None

    def check_fence(self):
        """Every context with an append in flight shows append_busy until its EV_APPEND_DONE."""
        dut = self.dut
        busy = int(dut.append_busy.value)
        done = int(dut.ev_valid.value) and int(dut.ev_kind.value) == EV_APPEND_DONE
        for ctx, job in enumerate(self.fence):
            if job is None:
                continue
            if done and int(dut.ev_job.value) == job:
                self.fence[ctx] = None
                continue

            # Allow the level to fall a cycle early, because the event merge registers the event once more
            assert self.fell[ctx] is None, (
                f"cycle {self.cycle}: context {ctx} idle since cycle {self.fell[ctx]} before the append of job {job} ended"
            )
            if not (busy >> ctx) & 1:
                self.fell[ctx] = self.cycle
            self.fenced_cycles += 1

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
            self.releases.append((self.cycle, epoch))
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
            self.check_fence()
            self.drive_contexts()
            if int(dut.ev_valid.value):
                self.events.append(
                    (int(dut.ev_job.value), int(dut.ev_kind.value), int(dut.ev_status.value), int(dut.ev_data.value))
                )
                self.event_cycles.append((self.cycle, self.events[-1]))
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"

    async def wait_event(self, kind, job, limit=20000):
        for _ in range(limit):
            for event in self.events:
                if event[0] == job and event[1] == kind:
                    self.events.remove(event)
                    return event
            await self.tick()
        raise AssertionError(f"no event {kind} for job {job}; events {self.events}")

    def place_rows(self, job, values=None):
        """New K and V rows in memory at new_addr, random bit patterns unless values (2, rows, D) are given."""
        lines = job["dim"] // 32
        rows = job["rows"]
        if values is None:
            values = np.array(
                [[[random.getrandbits(16) for _ in range(job["dim"])] for _ in range(rows)] for _ in range(2)],
                dtype=np.uint16,
            )
        job["values"] = np.asarray(values, dtype=np.uint16)
        job["k"] = []
        job["v"] = []
        for plane, store in ((0, job["k"]), (1, job["v"])):
            for row in range(rows):
                data = lines_of(job["values"][plane, row].astype("<u2").tobytes())
                store.append(data)
                base = job["new_addr"] + 64 * lines * (plane * rows + row)
                for index, word in enumerate(data):
                    self.memory[base + 64 * index] = word

    def check_rows(self, job, pages):
        lines = job["dim"] // 32
        for row in range(job["rows"]):
            pos = job["qpos0"] + row
            page = pages[pos // job["page"]]
            base = frame(page) + (pos % job["page"]) * 64 * lines
            for index in range(lines):
                assert self.memory.get(base + 64 * index) == job["k"][row][index], f"K row {row} line {index}"
                assert self.memory.get(base + HALF_FRAME + 64 * index) == job["v"][row][index], f"V row {row} line {index}"

    def read_bytes(self, address, count):
        data = b"".join(self.memory.get(line, 0).to_bytes(64, "little") for line in range(address & ~63, address + count, 64))
        return data[address & 63 : (address & 63) + count]

    async def read_forward(self, ctx, job):
        """Forward buffer slices of both planes as (2, rows, lines) integers."""
        dut = self.dut
        assert (int(dut.fk_ready.value) >> ctx) & 1 and (int(dut.fv_ready.value) >> ctx) & 1, "forward ready"
        slices = [[[0] * (job["dim"] // 32) for _ in range(job["rows"])] for _ in range(2)]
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
                slices[0][row][part] = int(dut.fk_rd_data.value)
                slices[1][row][part] = int(dut.fv_rd_data.value)
        return slices

    async def check_forward(self, ctx, job):
        slices = await self.read_forward(ctx, job)
        for row in range(job["rows"]):
            for part in range(job["dim"] // 32):
                assert slices[0][row][part] == job["k"][row][part], f"forward K row {row} slice {part}"
                assert slices[1][row][part] == job["v"][row][part], f"forward V row {row} slice {part}"

    async def run_job(self, ctx, job, values=None):
        self.contexts[ctx] = None
        self.released[ctx] = False
        await self.tick(2)
        self.place_rows(job, values)
        self.contexts[ctx] = job
        await self.tick()

    async def command(self, job, compress, src, dst, k_lines=0, v_lines=0, dim=64, page=16):
        dut = self.dut
        dut.cmd_valid.value = 1
        dut.cmd_job.value = job
        dut.cmd_compress.value = int(compress)
        dut.cmd_src_page.value = src
        dut.cmd_dst_page.value = dst
        dut.cmd_k_lines.value = k_lines
        dut.cmd_v_lines.value = v_lines
        dut.cmd_head_dim.value = HEAD_DIM_CODE[dim]
        dut.cmd_page.value = PAGE_CODE[page]
        for _ in range(200):
            ready = int(dut.cmd_ready.value)
            await self.tick()
            if ready:
                break
        else:
            raise AssertionError("command not accepted")
        dut.cmd_valid.value = 0
        return await self.wait_event(EV_COPY_DONE, job, limit=60000)


async def reset_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def append_and_copy(dut):
    """BF16 rows straddling a page, an epoch flip, a compressed page and a frame copy."""
    random.seed(int(os.environ.get("SK_SEED", "3")))
    bench = await reset_bench(dut)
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
    log("epoch flip: released, translated again, rows written to the new page")
    bench.new_reads.latency = 40

    # Pages that do not suit the slot refuse the append
    for number, (fp8, page_format) in enumerate(((False, FMT_COMP), (False, FMT_FP8), (True, FMT_BF16), (True, FMT_COMP))):
        writes_before = len(bench.append_writes.bursts)
        seq = 0x23 + number
        bench.pages[(seq, 0)] = (60 + number, page_format)
        job = dict(job=5, seq=seq, qpos0=3, rows=2, dim=dim, page=16, new_addr=0x40_0000, fp8=fp8)
        await bench.run_job(0, job)
        event = await bench.wait_event(EV_APPEND_DONE, 5)
        error = (5, EV_ERROR, ST_FORMAT, 0)
        assert error in bench.events, f"format error event, events {bench.events}"
        bench.events.remove(error)
        assert event[2] == ST_FORMAT
        assert len(bench.append_writes.bursts) == writes_before, "no write into a page of another format"
        await bench.tick(3)
        assert bench.held[bench.epoch] == 0, "refused translation released"
        log(f"{'FP8' if fp8 else 'BF16'} slot refused a page of format {page_format} with a format error")

    # Copy of a frame, and one with an empty K plane
    for job_id, src, dst, k_lines, v_lines in ((6, 7, 9, 40, 70), (7, 10, 11, 0, 3)):
        bench.copy_writes.bursts.clear()
        for index in range(k_lines):
            bench.memory[frame(src) + 64 * index] = random.getrandbits(512)
        for index in range(v_lines):
            bench.memory[frame(src) + HALF_FRAME + 64 * index] = random.getrandbits(512)
        event = await bench.command(job_id, False, src, dst, k_lines, v_lines)
        assert event[2] == ST_SUCCESS and event[3] == 0, f"copy event {event}"
        for index in range(k_lines):
            assert bench.memory.get(frame(dst) + 64 * index) == bench.memory[frame(src) + 64 * index], f"K line {index}"
        for index in range(v_lines):
            assert bench.memory.get(frame(dst) + HALF_FRAME + 64 * index) == bench.memory[
                frame(src) + HALF_FRAME + 64 * index
            ], f"V line {index}"
        written = sum(beats for _, beats in bench.copy_writes.bursts)
        assert written == k_lines + v_lines, f"copy wrote {written} lines"
        log(f"copy of {k_lines} K and {v_lines} V lines in bursts {bench.copy_writes.bursts}")
    log(f"append_busy held up to each completion over {bench.fenced_cycles} cycles of appends in flight")


@cocotb.test()
async def append_fence_flip(dut):
    """A flip after the first write of a page was offered: no later write uses the old
    translation, which is released after its write responses, and the rest of the rows go to the
    page looked up again, continuing after the beats already written."""
    random.seed(int(os.environ.get("SK_SEED", "3")) + 3)
    bench = await reset_bench(dut)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    writes = bench.append_writes
    cases = [
        dict(job=1, seq=0x51, qpos0=64 * 3 + 8, rows=16, dim=max_head_dim, page=64, new_addr=0x60_0000),
        dict(job=2, seq=0x52, qpos0=16 * 4 + 9, rows=11, dim=64, page=16, new_addr=0x61_0000),
    ]
    for number, job in enumerate(cases):
        old_page, new_page = 80 + 2 * number, 81 + 2 * number
        first = job["qpos0"] // job["page"]
        last = (job["qpos0"] + job["rows"] - 1) // job["page"]
        bench.pages[(job["seq"], first)] = (old_page, FMT_BF16)
        if last != first:
            bench.pages[(job["seq"], last)] = (90 + number, FMT_BF16)
        writes.hold = True
        writes.bursts.clear()
        writes.accepted.clear()
        writes.answered.clear()
        bench.releases.clear()
        await bench.run_job(number % 2, job)

        # Flip while the first write address waits
        for _ in range(4000):
            if int(dut.wa_aw_valid.value):
                break
            await bench.tick()
        else:
            raise AssertionError("no append write offered")
        offered = int(dut.wa_aw_addr.value)
        assert frame(old_page) <= offered < frame(old_page + 1), f"first write at {offered:#x}"
        bench.pages[(job["seq"], first)] = (new_page, FMT_BF16)
        old_epoch = bench.epoch
        bench.epoch ^= 1
        flip_cycle = bench.cycle
        await bench.tick(random.randint(2, 12))
        writes.hold = False
        event = await bench.wait_event(EV_APPEND_DONE, job["job"])
        assert event[2] == ST_SUCCESS, f"append status {event[2]}"
        await bench.tick(3)

        def old_frame(address):
            return frame(old_page) <= address < frame(old_page + 1)

        late_old = [burst for cycle, burst in writes.accepted if cycle >= flip_cycle and old_frame(burst[0])]
        assert len(late_old) <= 1, f"writes to the old page after the flip: {late_old}"
        new_writes = [burst for burst in writes.bursts if frame(new_page) <= burst[0] < frame(new_page + 1)]
        assert new_writes, "no write to the page looked up again"
        assert bench.lookups.count((job["seq"], first)) == 2, "page looked up again after the flip"
        old_answers = [cycle for cycle, address in writes.answered if old_frame(address)]
        old_releases = [cycle for cycle, epoch in bench.releases if epoch == old_epoch]
        # The page's old translation goes last, after the responses of its writes
        assert old_releases and max(old_releases) >= max(old_answers), (
            f"old translations released at {old_releases}, write responses at {old_answers}"
        )
        assert bench.held == [0, 0], f"translations still held {bench.held}"

        # Rows before the flip stay in the old page, the rest are in the new one
        old_lines = {address + 64 * beat for address, beats in writes.bursts if old_frame(address) for beat in range(beats)}
        lines = job["dim"] // 32
        for row in range(job["rows"]):
            pos = job["qpos0"] + row
            block = pos // job["page"]
            for plane, store in ((0, job["k"]), (1, job["v"])):
                for index in range(lines):
                    offset = plane * HALF_FRAME + (pos % job["page"]) * 64 * lines + 64 * index
                    line = frame(old_page) + offset
                    if block != first:
                        line = frame(90 + number) + offset
                    elif line not in old_lines:
                        line = frame(new_page) + offset
                    assert bench.memory.get(line) == store[row][index], f"plane {plane} row {row} line {index}"
        log(
            f"flip after the first write at {offered:#x}: {len(old_lines)} lines in the old page, "
            f"then bursts {new_writes} in the new page, old translation released after its responses"
        )


@cocotb.test()
async def kill_while_queued(dut):
    """A job killed while its append waits behind the other context's, and released before the
    engine takes it, as a job aborted at its dispatch can be, cancels its first read at once,
    translates and writes nothing and ends aborted."""
    random.seed(int(os.environ.get("SK_SEED", "3")) + 4)
    bench = await reset_bench(dut)
    dim = int(dut.MAX_HEAD_DIM.value)

    # Hold the engine on context 0 with slow new-row reads
    bench.new_reads.latency = 300
    bench.pages[(0x31, 0)] = (70, FMT_BF16)
    bench.pages[(0x32, 0)] = (71, FMT_BF16)
    first = dict(job=1, seq=0x31, qpos0=2, rows=8, dim=dim, page=16, new_addr=0x50_0000)
    second = dict(job=2, seq=0x32, qpos0=2, rows=4, dim=dim, page=16, new_addr=0x60_0000)
    await bench.run_job(0, first)
    await bench.run_job(1, second)

    # Watch the second job's read offers and its cancel
    offers = []

    async def watch_offers():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.new_req_valid.value) and int(dut.new_req_addr.value) >= second["new_addr"]:
                offers.append((bench.cycle, (int(dut.new_req_cancel.value) >> 1) & 1))

    watcher = cocotb.start_soon(watch_offers())

    # Kill the second job, then release its context as the store does after the hand-off
    await bench.tick(2)
    bench.kill[1] = 1
    await bench.tick(10)
    bench.kill[1] = 0
    bench.released[1] = True
    log("second job killed and released while the first one's append runs")

    event = await bench.wait_event(EV_APPEND_DONE, 1, limit=40000)
    assert event[2] == ST_SUCCESS, f"first append status {event[2]}"
    bench.check_rows(first, {0: 70})
    event = await bench.wait_event(EV_APPEND_DONE, 2, limit=40000)
    await bench.tick(20)
    watcher.cancel()
    reads = [address for address, _ in bench.new_reads.requests if address >= second["new_addr"]]
    writes = [address for address, _ in bench.append_writes.bursts if frame(71) <= address < frame(72)]
    log(f"killed job: status {event[2]}, {len(reads)} reads taken, offers and cancel {offers}, "
        f"{len(writes)} writes, lookups {bench.lookups.count((0x32, 0))}")

    # Allow only the read offered at the start, which the fetch channel drops once the cancel rises
    late = [cycle for cycle, cancel in offers[1:] if not cancel]
    assert len(reads) <= 1 and not late, f"killed job offered reads without its cancel in cycles {late}"
    assert not writes, f"killed job wrote {len(writes)} bursts into its page"
    assert (0x32, 0) not in bench.lookups, "killed job translated its page"
    assert event[2] == ST_ABORTED, f"killed job ended with status {event[2]}"
    assert int(dut.append_busy.value) == 0 and bench.held == [0, 0], "append still busy or holding translations"


def fp8_row_values(dim, rows, inv_scale):
    """BF16 rows that reach saturation, ties, E4M3 subnormals, zeros, infinities and NaN after scaling."""
    targets = [448.0, 464.0, 465.0, 479.0, 480.0, 500.0, 1.0e6, 240.0, 2.0**-6, 0.9 * 2.0**-6, 2.0**-9,
               2.0**-10, 1.5 * 2.0**-10, 3.0 * 2.0**-10, 2.0**-11, 1.0, 1.0625, 1.1875, 3.0e-3]
    special = [0x7FC0, 0xFFC1, 0x7F81, 0x7F80, 0xFF80, 0x0000, 0x8000, 0x0001, 0x8003, 0x7F7F, 0xFF7F]
    values = np.empty((2, rows, dim), dtype=np.uint16)
    for plane in range(2):
        scale = float(np.asarray(inv_scale[plane], dtype=np.uint32).view(np.float32))
        gauss = bf16_bits(np.random.normal(0.0, 40.0 / scale, size=(rows, dim)))
        picked = np.array([random.choice(targets) * random.choice((1, -1)) / scale for _ in range(rows * dim)])
        scaled = bf16_bits(picked).reshape(rows, dim)
        chosen = np.array([random.choice(special) for _ in range(rows * dim)], dtype=np.uint16).reshape(rows, dim)
        kind = np.random.randint(0, 4, size=(rows, dim))
        values[plane] = np.where(kind == 0, chosen, np.where(kind == 1, scaled, gauss))
    return values


@cocotb.test()
async def fp8_appends(dut):
    """FP8 rows straddling pages and 4 KiB, stored as E4M3 codes and forwarded as their BF16 values."""
    random.seed(int(os.environ.get("SK_SEED", "3")) + 1)
    np.random.seed(int(os.environ.get("SK_SEED", "3")) + 1)
    bench = await reset_bench(dut)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    scales = (f32_bits(23.7), f32_bits(0.013))
    cases = [
        dict(job=1, seq=0x41, qpos0=16 * 3 + 14, rows=5, dim=64, page=16, new_addr=0x50_0000),
        dict(job=2, seq=0x42, qpos0=32 * 2 + 10, rows=16, dim=max_head_dim, page=32, new_addr=0x51_0040),
        dict(job=3, seq=0x43, qpos0=64 * 1 + 63, rows=2, dim=min(128, max_head_dim), page=64, new_addr=0x52_0000),
    ]
    for number, job in enumerate(cases):
        job.update(fp8=True, k_inv_scale=scales[0], v_inv_scale=scales[1])
        first = job["qpos0"] // job["page"]
        pages = {first: 70 + 2 * number, first + 1: 71 + 2 * number}
        for block, page in pages.items():
            bench.pages[(job["seq"], block)] = (page, FMT_FP8)
        values = fp8_row_values(job["dim"], job["rows"], scales)
        ctx = number % 2
        await bench.run_job(ctx, job, values)
        event = await bench.wait_event(EV_APPEND_DONE, job["job"])
        assert event[2] == ST_SUCCESS, f"FP8 append status {event[2]}"

        # Page bytes hold the codes at (pos mod P) * D + d
        codes = np.stack([arith.e4m3_quant(values[plane].ravel(), scales[plane]) for plane in range(2)])
        codes = codes.reshape(2, job["rows"], job["dim"])
        for row in range(job["rows"]):
            pos = job["qpos0"] + row
            base = frame(pages[pos // job["page"]]) + (pos % job["page"]) * job["dim"]
            for plane in range(2):
                stored = np.frombuffer(bench.read_bytes(base + plane * HALF_FRAME, job["dim"]), dtype=np.uint8)
                mismatch = np.nonzero(stored != codes[plane, row])[0]
                assert mismatch.size == 0, (
                    f"plane {plane} row {row} dim {mismatch[0]}: value {values[plane, row, mismatch[0]]:#06x} "
                    f"stored {stored[mismatch[0]]:#04x}, expected {codes[plane, row, mismatch[0]]:#04x}"
                )
        assert bench.append_writes.partial_strobes == 0, "append wrote partial beats"
        for address, beats in bench.append_writes.bursts:
            assert (address % 4096) + 64 * beats <= 4096, f"burst at {address:#x} crosses 4 KiB"

        # Forward buffer holds the BF16 value of each stored code
        await bench.tick(3)
        slices = await bench.read_forward(ctx, job)
        for plane in range(2):
            expected = arith.e4m3_to_bf16(codes[plane])
            for row in range(job["rows"]):
                forwarded = elements_of(slices[plane][row], job["dim"])
                mismatch = np.nonzero(forwarded != expected[row])[0]
                assert mismatch.size == 0, (
                    f"forward plane {plane} row {row} dim {mismatch[0]}: {forwarded[mismatch[0]]:#06x}, "
                    f"expected {expected[row, mismatch[0]]:#06x}"
                )
        saturated = int(np.count_nonzero((codes & 0x7F) == 0x7E))
        nan = int(np.count_nonzero(codes == 0x7F))
        subnormal = int(np.count_nonzero(((codes & 0x78) == 0) & ((codes & 0x7) != 0)))
        log(
            f"FP8 D={job['dim']} P={job['page']}: {job['rows']} rows from position {job['qpos0']}, "
            f"{saturated} saturated, {nan} NaN, {subnormal} subnormal codes, bursts {bench.append_writes.bursts}"
        )
        bench.append_writes.bursts.clear()
        assert bench.held == [0, 0], f"translations still held {bench.held}"


def gaussian_plane(elements, sigma):
    return bf16_bits(np.random.normal(0.0, sigma, size=elements))


def wild_plane(elements):
    """Random bit patterns, whose exponent jumps force escape codes."""
    return np.random.randint(0, 1 << 16, size=elements).astype(np.uint16)


async def check_compress(bench, job, src, dst, dim, page, k_plane, v_plane):
    raw_lines = 2 * page * dim // 64
    for plane, values in ((0, k_plane), (1, v_plane)):
        for index, line in enumerate(lines_of(values.astype("<u2").tobytes())):
            bench.memory[frame(src) + plane * HALF_FRAME + 64 * index] = line
        for index in range(raw_lines + 8):
            bench.memory[frame(dst) + plane * HALF_FRAME + 64 * index] = random.getrandbits(512)
    bench.copy_writes.bursts.clear()
    event = await bench.command(job, True, src, dst, dim=dim, page=page)
    result_format, k_data, v_data = codec.compress_page(k_plane, v_plane)
    k_lines, v_lines = len(k_data) // 64, len(v_data) // 64
    expected = (v_lines << 16) | (k_lines << 4) | int(result_format)
    assert event[2] == ST_SUCCESS, f"compress status {event[2]}"
    assert event[3] == expected, (
        f"compress result format {event[3] & 3} lines {(event[3] >> 4) & 0xFFF}/{(event[3] >> 16) & 0xFFF}, "
        f"expected {int(result_format)} lines {k_lines}/{v_lines}"
    )
    for plane, data in ((0, k_data), (1, v_data)):
        stored = bench.read_bytes(frame(dst) + plane * HALF_FRAME, len(data))
        if stored != data:
            offset = next(index for index in range(len(data)) if stored[index] != data[index])
            raise AssertionError(f"plane {plane} byte {offset} of {len(data)} differs")
    for address, beats in bench.copy_writes.bursts:
        offset = address - frame(dst)
        plane = int(offset >= HALF_FRAME)
        assert offset - plane * HALF_FRAME + 64 * beats <= 64 * raw_lines, f"write at {address:#x} leaves the plane"
        assert (address % 4096) + 64 * beats <= 4096, f"burst at {address:#x} crosses 4 KiB"
    return int(result_format), k_lines, v_lines


@cocotb.test()
async def compress_pages(dut):
    """Compress of Gaussian pages, pages that fall back to raw, and a read error."""
    random.seed(int(os.environ.get("SK_SEED", "3")) + 2)
    np.random.seed(int(os.environ.get("SK_SEED", "3")) + 2)
    bench = await reset_bench(dut)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    shapes = [(dim, page) for dim in (64, 128, 256) for page in (16, 32, 64) if dim <= max_head_dim]
    job = 0

    # Gaussian pages compress
    for dim, page in shapes:
        for sigma in (1.0, 0.02):
            elements = dim * page
            k_plane = gaussian_plane(elements, sigma)
            v_plane = gaussian_plane(elements, 3.0 * sigma)
            start = bench.cycle
            result = await check_compress(bench, job % 8, 20, 21, dim, page, k_plane, v_plane)
            assert result[0] == FMT_COMP, f"Gaussian page D={dim} P={page} did not compress"
            log(
                f"compress D={dim} P={page} sigma {sigma}: K {result[1]} V {result[2]} of {2 * elements // 64} lines "
                f"in {bench.cycle - start} cycles"
            )
            job += 1

    # Either plane too long falls back to the raw page
    for dim, page in (shapes[0], shapes[-1]):
        elements = dim * page
        for wild in ("K", "V", "both"):
            k_plane = wild_plane(elements) if wild in ("K", "both") else gaussian_plane(elements, 1.0)
            v_plane = wild_plane(elements) if wild in ("V", "both") else gaussian_plane(elements, 1.0)
            result = await check_compress(bench, job % 8, 22, 23, dim, page, k_plane, v_plane)
            assert result == (FMT_BF16, 2 * elements // 64, 2 * elements // 64), f"fallback result {result}"
            log(f"compress D={dim} P={page} with a wild {wild} plane fell back to {result[1]} raw lines")
            job += 1

    # A copy right after a raw fallback is a plain copy
    for plane in range(2):
        for index in range(8):
            bench.memory[frame(28) + plane * HALF_FRAME + 64 * index] = random.getrandbits(512)
    event = await bench.command(job % 8, False, 28, 29, 8, 8)
    assert event[2] == ST_SUCCESS and event[3] == 0, f"copy after a fallback {event}"
    for plane in range(2):
        for index in range(8):
            offset = plane * HALF_FRAME + 64 * index
            assert bench.memory.get(frame(29) + offset) == bench.memory[frame(28) + offset], f"copy after a fallback plane {plane} line {index}"
    log("copy right after a raw fallback wrote its lines and reported success")
    job += 1

    # A read error completes the command with a bus error
    dim, page = shapes[0]
    elements = dim * page
    bench.copy_reads.error_lines = {frame(24) + HALF_FRAME + 64 * 5}
    for plane in range(2):
        for index in range(2 * elements // 64):
            bench.memory[frame(24) + plane * HALF_FRAME + 64 * index] = 0
    event = await bench.command(job % 8, True, 24, 25, dim=dim, page=page)
    assert event[2] == ST_BUS, f"status {event[2]} after a read error"
    bench.copy_reads.error_lines = set()
    log("read error during compress reported as a bus error")

    # A command after the error runs normally
    job += 1
    k_plane = gaussian_plane(elements, 1.0)
    v_plane = gaussian_plane(elements, 1.0)
    result = await check_compress(bench, job % 8, 26, 27, dim, page, k_plane, v_plane)
    assert result[0] == FMT_COMP
    log("compress after the error succeeded")


POSITIONS = ("first", "middle", "last")

# Cycles between an error response and the last read or write address the engine may still offer
STOP_SLACK = 4


def error_target(transfers, position):
    """The first beat of the first transfer, a middle beat of the middle one or the last beat of the last one."""
    middle = transfers[len(transfers) // 2]
    address, beat = {"first": (transfers[0][0], 0), "middle": (middle[0], middle[1] // 2), "last": (transfers[-1][0], transfers[-1][1] - 1)}[position]
    return address + 64 * beat


def clear_traffic(bench):
    reads, writes = bench.copy_reads, bench.copy_writes
    for record in (reads.issued, reads.dropped, reads.returned, reads.error_cycles, writes.accepted, writes.dropped, writes.answered, writes.error_cycles, writes.offers, writes.bursts):
        record.clear()


async def failed_command(bench, job, compress, src, dst, side, position, transfers, k_lines=0, v_lines=0, dim=64, page=16):
    """Fail one read beat or write burst of a command and check that it stops and reports last."""
    reads, writes = bench.copy_reads, bench.copy_writes
    line = error_target(transfers, position)
    server = reads if side == "read" else writes
    server.error_lines = {line}
    clear_traffic(bench)

    # Take read requests slowly, and hold back the second read or write address for an error on
    # the first one, so that addresses still wait when the error comes and must be dropped
    reads.ready_rate = 0.1
    if position == "first":
        server.hold_after = 1
    event = await bench.command(job, compress, src, dst, k_lines, v_lines, dim=dim, page=page)
    reads.ready_rate = 0.7
    server.hold_after = None
    server.hold_since = None
    server.error_lines = set()
    done = max(cycle for cycle, seen in bench.event_cycles if seen[0] == job and seen[1] == EV_COPY_DONE)
    label = f"{'compress' if compress else 'copy'} {side} error on the {position} beat"
    assert event[2] == ST_BUS, f"{label}: status {event[2]}"
    assert server.error_cycles, f"{label}: the error at {line:#x} was never returned"
    error = server.error_cycles[0]

    # Nothing issued or offered once the error is known
    # A compress writes its first burst long after its next read, so only a copy has a second
    # address waiting
    if position == "first" and (side == "read" or not compress):
        assert server.dropped, f"{label}: the {side} held back was not dropped"
    late_reads = [read for read in reads.issued if read[0] > error + STOP_SLACK]
    late_offers = [cycle for cycle in writes.offers if cycle > error + STOP_SLACK]
    assert not late_reads, f"{label}: reads issued after the error at cycle {error}: {late_reads}"
    assert not late_offers, f"{label}: write addresses offered after the error at cycle {error}: {late_offers}"

    # Done only after every response of what was issued
    assert not reads.beats, f"{label}: done with {len(reads.beats)} read beats or drops still due"
    assert writes.current is None and not writes.addresses and not writes.responses, f"{label}: done with writes open"
    assert len(writes.answered) == len(writes.accepted), f"{label}: {len(writes.accepted)} bursts, {len(writes.answered)} responses"
    last_response = max([cycle for cycle, _ in writes.answered] + reads.returned)
    assert done > last_response, f"{label}: done at cycle {done}, last response at cycle {last_response}"
    log(
        f"{label}: error at cycle {error}, {len(reads.issued)} reads issued and {len(reads.dropped)} dropped, "
        f"{len(writes.accepted)} write bursts issued and {len(writes.dropped)} dropped, last response at cycle "
        f"{last_response}, done at cycle {done}"
    )


@cocotb.test()
async def copy_and_compress_stop(dut):
    """An error on the first, a middle and the last beat of a copy read and of a copy write, for
    copy and compress: nothing is issued after the error, done follows the last response, and the
    next command runs cleanly."""
    random.seed(int(os.environ.get("SK_SEED", "3")) + 4)
    np.random.seed(int(os.environ.get("SK_SEED", "3")) + 4)
    bench = await reset_bench(dut)
    job = 0

    # Copy of 100 K and 100 V lines, so four reads and eight write bursts
    src, dst, lines = 30, 31, 100
    for plane in range(2):
        for index in range(lines):
            bench.memory[frame(src) + plane * HALF_FRAME + 64 * index] = random.getrandbits(512)
    for side in ("read", "write"):
        for position in POSITIONS:
            clear_traffic(bench)
            event = await bench.command(job % 8, False, src, dst, lines, lines)
            assert event[2] == ST_SUCCESS, f"clean copy status {event[2]}"
            for plane in range(2):
                for index in range(lines):
                    offset = plane * HALF_FRAME + 64 * index
                    assert bench.memory.get(frame(dst) + offset) == bench.memory[frame(src) + offset], f"clean copy plane {plane} line {index}"
            transfers = [(address, beats) for _, address, beats in bench.copy_reads.issued] if side == "read" else list(bench.copy_writes.bursts)
            job += 1
            await failed_command(bench, job % 8, False, src, dst, side, position, transfers, lines, lines)
            job += 1

    # Compress of a Gaussian page, D = 64 and P = 64, so 128 raw lines per plane
    dim, page = 64, 64
    elements = dim * page
    k_plane = gaussian_plane(elements, 1.0)
    v_plane = gaussian_plane(elements, 2.0)
    for side in ("read", "write"):
        for position in POSITIONS:
            clear_traffic(bench)
            result = await check_compress(bench, job % 8, 32, 33, dim, page, k_plane, v_plane)
            assert result[0] == FMT_COMP, "clean compress did not compress"
            transfers = [(address, beats) for _, address, beats in bench.copy_reads.issued] if side == "read" else list(bench.copy_writes.bursts)
            job += 1
            await failed_command(bench, job % 8, True, 32, 33, side, position, transfers, dim=dim, page=page)
            job += 1
    result = await check_compress(bench, job % 8, 32, 33, dim, page, k_plane, v_plane)
    assert result[0] == FMT_COMP, "compress after the errors did not compress"
    log("compress after the errors succeeded")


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
        "decoder/codec.f",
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
