# Query and accumulator store smoke test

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
CYCLE_LIMIT = 50000
NEG_INF = 0xFF800000
ST_BUS = 7
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}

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
    print(f"[qo_store] {message}", flush=True)


class Bench:
    """Drives inputs and samples outputs at the falling edge; serves query reads in order."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.memory = {}
        self.requests = []
        self.pending = deque()
        self.responses = deque()
        self.error_lines = set()
        self.events = []
        self.event_contexts = []
        self.hold_requests = False

    async def start(self):
        dut = self.dut
        for name in (
            "dispatch_valid",
            "dispatch_ctx",
            "dispatch_job",
            "dispatch_rows",
            "dispatch_head_dim",
            "dispatch_q_addr",
            "kill",
            "job_kill",
            "release_valid",
            "release_ctx",
            "append_busy",
            "req_ready",
            "rsp_valid",
            "rsp_data",
            "rsp_last",
            "rsp_error",
            "rsp_drop",
            "q_rd_enable",
            "q_rd_ctx",
            "q_rd_row",
            "q_rd_slice",
            "ml_rd_enable",
            "ml_rd_ctx",
            "ml_rd_row",
            "ml_wr_enable",
            "ml_wr_ctx",
            "ml_wr_row",
            "ml_wr_m",
            "ml_wr_l",
            "ml_wr_contributed",
            "mlf_rd_enable",
            "mlf_rd_ctx",
            "mlf_rd_row",
            "o_rd_enable",
            "o_rd_ctx",
            "o_rd_addr",
            "o_wr_enable",
            "o_wr_ctx",
            "o_wr_addr",
            "o_wr_data",
            "of_rd_enable",
            "of_rd_ctx",
            "of_rd_addr",
        ):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def data_at(self, address):
        if address not in self.memory:
            self.memory[address] = random.getrandbits(512)
        return self.memory[address]

    def serve(self):
        """Accept requests with random ready and return their beats after a delay, in order."""
        dut = self.dut
        ready = int(random.random() < 0.7 and not self.hold_requests)
        if int(dut.req_valid.value) and ready:
            address = int(dut.req_addr.value)
            beats = int(dut.req_beats.value)
            self.requests.append((address, beats))
            for beat in range(beats):
                line = address + 64 * beat
                self.responses.append((self.cycle + 12, line, beat == beats - 1))
        dut.req_ready.value = ready

        dut.rsp_valid.value = 0
        if self.responses and self.responses[0][0] <= self.cycle and random.random() < 0.8:
            _, line, last = self.responses.popleft()
            dut.rsp_valid.value = 1
            dut.rsp_data.value = self.data_at(line)
            dut.rsp_last.value = int(last)
            dut.rsp_error.value = int(line in self.error_lines)

        if int(dut.ev_valid.value):
            self.events.append((int(dut.ev_job.value), int(dut.ev_status.value)))
            self.event_contexts.append(int(dut.ev_data.value))

    async def tick(self, count=1):
        for _ in range(count):
            self.serve()
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"

    async def wait_for(self, condition, what, limit=5000):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        raise AssertionError(f"timed out waiting for {what}")

    async def dispatch(self, ctx, job, rows, head_dim, q_addr):
        dut = self.dut
        await self.wait_for(lambda: (int(dut.free.value) >> ctx) & 1, f"context {ctx} free")
        dut.dispatch_valid.value = 1
        dut.dispatch_ctx.value = ctx
        dut.dispatch_job.value = job
        dut.dispatch_rows.value = rows
        dut.dispatch_head_dim.value = HEAD_DIM_CODE[head_dim]
        dut.dispatch_q_addr.value = q_addr
        await self.wait_for(lambda: int(dut.dispatch_ready.value), "dispatch ready")
        await self.tick()
        dut.dispatch_valid.value = 0

    async def release(self, ctx):
        self.dut.release_valid.value = 1
        self.dut.release_ctx.value = ctx
        await self.tick()
        self.dut.release_valid.value = 0


@cocotb.test()
async def store_smoke(dut):
    """Query load with a 4 KiB split, query reads, O and m/l ports, errors, release and kill."""
    random.seed(int(os.environ.get("SK_SEED", "5")))
    bench = Bench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    lanes = int(dut.LANES.value)
    rows_par = lanes // 64
    word_bits = rows_par * 64
    o_words = 64 // rows_par * max_head_dim // 2
    head_dim = min(128, max_head_dim)

    await bench.tick(2)
    assert int(dut.free.value) == 3, "both contexts free after reset"

    # Query load across a 4 KiB boundary
    q_addr = 0x4_0000 + 0xF00
    rows = 8
    await bench.dispatch(0, 5, rows, head_dim, q_addr)
    assert int(dut.ctx_valid.value) & 1, "context 0 valid after dispatch"
    await bench.wait_for(lambda: int(dut.ctx_q_ready.value) & 1, "query ready")
    total = rows * head_dim // 32
    assert sum(beats for _, beats in bench.requests) == total, "query beats requested"
    for address, beats in bench.requests:
        assert 1 <= beats <= 64 and (address % 4096) // 64 + beats <= 64, f"bad read {address:#x} {beats}"
    log(f"query load of {total} beats in reads {[beats for _, beats in bench.requests]}")

    # Query reads, latency 2
    slices = head_dim // 32
    pipeline = deque()
    for row in range(rows):
        for part in range(slices):
            dut.q_rd_enable.value = 1
            dut.q_rd_ctx.value = 0
            dut.q_rd_row.value = row
            dut.q_rd_slice.value = part
            pipeline.append(q_addr + 64 * (row * slices + part))
            await bench.tick()
            if len(pipeline) == 2:
                address = pipeline.popleft()
                assert int(dut.q_rd_data.value) == bench.data_at(address), f"query data at {address:#x}"
    dut.q_rd_enable.value = 0
    await bench.tick()
    address = pipeline.popleft()
    assert int(dut.q_rd_data.value) == bench.data_at(address), "query data, last"
    log("query reads match with a latency of two cycles")

    # m and l cleared at dispatch, written and read back
    dut.ml_rd_enable.value = 1
    dut.ml_rd_ctx.value = 0
    dut.ml_rd_row.value = 3
    await bench.tick()
    dut.ml_rd_enable.value = 0
    assert int(dut.ml_rd_m.value) == NEG_INF and int(dut.ml_rd_contributed.value) == 0, "m and flag after dispatch"
    dut.ml_wr_enable.value = 1
    dut.ml_wr_ctx.value = 0
    dut.ml_wr_row.value = 3
    dut.ml_wr_m.value = 0x3F800000
    dut.ml_wr_l.value = 0x40000000
    dut.ml_wr_contributed.value = 1
    dut.ml_rd_enable.value = 1
    await bench.tick()
    dut.ml_wr_enable.value = 0
    dut.ml_rd_enable.value = 0
    assert int(dut.ml_rd_m.value) == 0x3F800000, "same-cycle write is returned"
    dut.mlf_rd_enable.value = 1
    dut.mlf_rd_ctx.value = 0
    dut.mlf_rd_row.value = 3
    await bench.tick()
    dut.mlf_rd_enable.value = 0
    assert int(dut.mlf_rd_l.value) == 0x40000000 and int(dut.mlf_rd_contributed.value) == 1, "final m/l read"
    log("m, l and the contribution flag behave")

    # O words: write, then read one bank while writing the other
    words = {}
    addresses = random.sample(range(o_words), 24)
    for address in addresses:
        words[address] = random.getrandbits(word_bits)
        dut.o_wr_enable.value = 1
        dut.o_wr_ctx.value = 0
        dut.o_wr_addr.value = address
        dut.o_wr_data.value = words[address]
        await bench.tick()
    dut.o_wr_enable.value = 0
    pipeline = deque()
    for address in addresses:
        other = address ^ 1
        words[other] = random.getrandbits(word_bits)
        dut.o_rd_enable.value = 1
        dut.o_rd_ctx.value = 0
        dut.o_rd_addr.value = address
        dut.o_wr_enable.value = 1
        dut.o_wr_ctx.value = 0
        dut.o_wr_addr.value = other
        dut.o_wr_data.value = words[other]
        pipeline.append(words[address])
        await bench.tick()
        if len(pipeline) == 2:
            assert int(dut.o_rd_data.value) == pipeline.popleft(), "O read during a write of the other bank"
    dut.o_rd_enable.value = 0
    dut.o_wr_enable.value = 0
    await bench.tick()
    assert int(dut.o_rd_data.value) == pipeline.popleft(), "O read tail"
    for address in addresses[:6]:
        dut.of_rd_enable.value = 1
        dut.of_rd_ctx.value = 0
        dut.of_rd_addr.value = address ^ 1
        await bench.tick()
        dut.of_rd_enable.value = 0
        await bench.tick()
        assert int(dut.of_rd_data.value) == words[address ^ 1], "finalize read of O"
    log("O banks pass reads and writes with a latency of two cycles")

    # Query load error on context 1
    q_addr_error = 0x8_0000
    bench.error_lines.add(q_addr_error + 64 * 3)
    await bench.dispatch(1, 6, 2, head_dim, q_addr_error)
    await bench.wait_for(lambda: (int(dut.ctx_q_ready.value) >> 1) & 1, "query ready after an error")
    await bench.tick(2)
    assert bench.events == [(6, ST_BUS)], f"events {bench.events}"
    log("read error reported as bus error")

    # Release with and without append_busy
    dut.append_busy.value = 1
    await bench.release(0)
    await bench.tick(3)
    assert int(dut.ctx_valid.value) & 1 == 0 and int(dut.free.value) & 1 == 0, "busy append holds context 0"
    dut.append_busy.value = 0
    await bench.tick(2)
    assert int(dut.free.value) & 1, "context 0 free after the append"

    # Kill during a long load stops further reads
    bench.requests.clear()
    bench.hold_requests = True
    await bench.dispatch(0, 7, 64, max_head_dim, 0x10_0000)
    await bench.tick(3)
    dut.kill.value = 1
    await bench.tick(2)
    bench.hold_requests = False
    assert int(dut.ctx_kill.value) & 1, "kill shown on the context"
    await bench.release(0)
    dut.kill.value = 0
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after its reads return")
    issued = sum(beats for _, beats in bench.requests)
    assert len(bench.requests) == 1, "killed load stops after the offered read"
    assert not bench.responses, "all reads returned before the context was offered"
    log(f"killed load issued {issued} beats and freed the context after they returned")


@cocotb.test()
async def killed_query_reads(dut):
    """Query reads of a context killed after a load error and before its query is ready, as the
    score array issues them to drain the K tiles it holds for that job."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 1)
    bench = Bench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)

    # Load error on the first line of a long load, then the kill
    q_addr = 0x20_0000
    bench.error_lines.add(q_addr)
    await bench.dispatch(0, 3, 64, max_head_dim, q_addr)
    await bench.wait_for(lambda: bench.events, "load error event")
    assert bench.events == [(3, ST_BUS)], f"events {bench.events}"
    bench.hold_requests = True
    dut.kill.value = 1
    await bench.wait_for(lambda: int(dut.ctx_kill.value) & 1, "kill shown on the context")
    assert not int(dut.ctx_q_ready.value) & 1, "query ready before the load ended"

    # Read Q of the killed context while its load is cut short
    slices = max_head_dim // 32
    for step in range(4 * slices):
        dut.q_rd_enable.value = 1
        dut.q_rd_ctx.value = 0
        dut.q_rd_row.value = step // slices
        dut.q_rd_slice.value = step % slices
        await bench.tick()
    dut.q_rd_enable.value = 0
    bench.hold_requests = False
    await bench.release(0)
    dut.kill.value = 0
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after its reads return")
    log(f"{4 * slices} query reads of the killed context before its query was ready")


TRACK_DEPTH = 8


class HeldBench(Bench):
    """Bench that can hold back every query read response while it keeps taking requests."""

    def __init__(self, dut):
        super().__init__(dut)
        self.hold_responses = False

    def serve(self):
        if not self.hold_responses:
            super().serve()
            return
        held, self.responses = self.responses, deque()
        super().serve()
        held.extend(self.responses)
        self.responses = held


@cocotb.test()
async def tracked_reads_bound(dut):
    """A long query load stops requesting once as many reads are outstanding as the
    store tracks, and resumes as their responses return."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 2)
    bench = HeldBench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)

    # Start one line before a 4 KiB boundary, so the load splits into as many reads as it can
    q_addr = 0x30_0000 + 0x1000 - 64
    rows = 64
    total = rows * max_head_dim // 32
    reads = 1 + -(-(total - 1) // 64)
    bench.hold_responses = True
    await bench.dispatch(0, 2, rows, max_head_dim, q_addr)
    await bench.tick(400)
    taken = len(bench.requests)
    log(f"load of {total} beats in {reads} reads, {taken} taken with every response held")
    assert taken == min(reads, TRACK_DEPTH), f"{taken} reads taken without a response, expected {min(reads, TRACK_DEPTH)}"

    # Let the responses return and the load finish
    bench.hold_responses = False
    await bench.wait_for(lambda: int(dut.ctx_q_ready.value) & 1, "query ready")
    assert sum(beats for _, beats in bench.requests) == total, "query beats requested"
    assert not bench.events, f"events {bench.events}"
    await bench.release(0)
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free")
    log(f"{len(bench.requests)} reads, at most {TRACK_DEPTH} outstanding")


class DropBench(HeldBench):
    """Bench that can answer the newest query reads with drops, as the read channel does for a
    cancelled context's reads that have no address yet."""

    def __init__(self, dut):
        super().__init__(dut)
        self.drops = 0

    def serve(self):
        waiting = len(self.responses)
        super().serve()
        self.dut.rsp_drop.value = 0
        if self.drops and not self.hold_responses and waiting == 0:
            self.dut.rsp_drop.value = 1
            self.drops -= 1


@cocotb.test()
async def dropped_query_reads(dut):
    """A killed load cancels its context, and reads that are dropped instead of issued end
    the load as their responses would, so the context is freed."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 4)
    bench = DropBench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)

    # Hold the responses of a long load, then kill it
    q_addr = 0x40_0000 + 0x1000 - 64
    bench.hold_responses = True
    await bench.dispatch(0, 6, 64, max_head_dim, q_addr)
    await bench.wait_for(lambda: len(bench.requests) >= 3, "three reads taken")
    dut.kill.value = 1
    await bench.wait_for(lambda: int(dut.req_cancel.value) & 1, "context 0 cancelled", limit=8)
    taken = len(bench.requests)
    await bench.tick(50)
    assert len(bench.requests) <= taken + 1, f"{len(bench.requests) - taken} reads taken after the cancel"

    # Return the first two reads and drop the rest in order
    kept = sum(beats for _, beats in bench.requests[:2])
    bench.responses = deque(list(bench.responses)[:kept])
    bench.drops = len(bench.requests) - 2
    log(f"{len(bench.requests)} reads taken, {bench.drops} dropped after the kill")
    bench.hold_responses = False
    await bench.wait_for(lambda: not bench.responses and not bench.drops, "responses and drops")
    await bench.release(0)
    dut.kill.value = 0
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after its drops")
    assert not bench.events, f"events {bench.events}"


@cocotb.test()
async def released_load_finishes(dut):
    """A context released during its query load, as for a job with an empty range, still
    requests every query line once, and is freed only after the last response. A kill after
    the release stops the load, and an error response to one of its reads raises no event."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 5)
    bench = HeldBench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)

    # Release while the first reads wait for their responses and more are still to come
    q_addr = 0x60_0000 + 0x1000 - 64
    rows = 64
    total = rows * max_head_dim // 32
    bench.hold_responses = True
    await bench.dispatch(0, 3, rows, max_head_dim, q_addr)
    await bench.wait_for(lambda: len(bench.requests) >= 2, "two reads taken")
    await bench.release(0)
    await bench.tick(20)
    assert not int(dut.free.value) & 1, "context 0 free while its query load runs"

    # Let the responses return and the load finish
    bench.hold_responses = False
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after its load")
    lines = [address + 64 * beat for address, beats in bench.requests for beat in range(beats)]
    expected = [q_addr + 64 * line for line in range(total)]
    assert lines == expected, f"{len(lines)} query lines requested, expected {total} from 0x{q_addr:x}"
    assert not bench.responses, "context freed before the last response"
    assert not bench.events, f"events {bench.events}"
    log(f"released load requested all {total} lines in {len(bench.requests)} reads")

    # Release before the first read is taken, so that every read of the load comes after it
    bench.requests.clear()
    bench.hold_requests = True
    await bench.dispatch(0, 5, rows, max_head_dim, q_addr)
    await bench.wait_for(lambda: int(dut.req_valid.value), "first read offered")
    await bench.release(0)
    await bench.tick(20)
    bench.hold_requests = False
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after its load")
    lines = [address + 64 * beat for address, beats in bench.requests for beat in range(beats)]
    assert lines == expected, f"{len(lines)} query lines requested after a release before the first read, expected {total}"
    assert not bench.events, f"events {bench.events}"
    log(f"load released before its first read requested all {total} lines in {len(bench.requests)} reads")

    # Kill after the release, which still stops the load after its offered read, and fail two
    # of its reads in flight, which must raise no event
    bench.requests.clear()
    bench.hold_responses = True
    await bench.dispatch(1, 4, rows, max_head_dim, q_addr)
    await bench.wait_for(lambda: len(bench.requests) >= 2, "two reads taken")
    await bench.release(1)
    dut.kill.value = 0b10
    await bench.tick(2)
    dut.kill.value = 0
    await bench.tick(20)
    taken = len(bench.requests)
    bench.error_lines.update({q_addr, q_addr + 64})
    bench.hold_responses = False
    await bench.wait_for(lambda: (int(dut.free.value) >> 1) & 1, "context 1 free after its load")
    assert len(bench.requests) == taken, f"{len(bench.requests) - taken} reads taken after the kill"
    requested = sum(beats for _, beats in bench.requests)
    reads = 1 + -(-(total - 1) // 64)
    if reads > TRACK_DEPTH:
        assert requested < total, "killed load requested every line although its last read waited for a response"
    assert not bench.events, f"events {bench.events} from a killed load"
    bench.error_lines.clear()
    log(f"load of {reads} reads killed after its release stopped at {requested} of {total} lines")


@cocotb.test()
async def killed_at_dispatch(dut):
    """A job whose own kill is already raised when the store accepts it, as after an abort
    between its grant and its dispatch, shows the kill from its second cycle, issues no query
    read and raises no event. The next job in the context loads in full."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 9)
    bench = Bench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)
    rows = 4
    q_addr = 0x30_0000
    total = rows * max_head_dim // 32

    # Dispatch with the kill of the context and of the job raised
    dut.kill.value = 0b01
    dut.job_kill.value = 1 << 5
    await bench.dispatch(0, 5, rows, max_head_dim, q_addr)
    assert int(dut.ctx_valid.value) & 1, "killed job not shown on the context"
    shown = []
    for _ in range(3):
        shown.append(int(dut.ctx_kill.value) & 1)
        await bench.tick()
    log(f"context kill after the dispatch, cycle by cycle: {shown}")
    assert shown[1:] == [1, 1], "kill not shown on the context after the dispatch"
    await bench.tick(30)
    assert not bench.requests, f"{len(bench.requests)} query reads of a job killed at its dispatch"

    # Release the context, then drop the kill as the table does at the output event
    await bench.release(0)
    await bench.tick(3)
    dut.kill.value = 0
    dut.job_kill.value = 0
    await bench.wait_for(lambda: int(dut.free.value) & 1, "context 0 free after the killed job")
    assert not bench.events, f"events {bench.events} from a job killed at its dispatch"

    # Load the next job of the context in full
    await bench.dispatch(0, 6, rows, max_head_dim, q_addr)
    await bench.wait_for(lambda: int(dut.ctx_q_ready.value) & 1, "query ready of the next job")
    lines = [address + 64 * beat for address, beats in bench.requests for beat in range(beats)]
    assert lines == [q_addr + 64 * line for line in range(total)], "next job did not load its query in full"
    await bench.release(0)
    await bench.tick(4)
    assert not bench.events, f"events {bench.events}"
    log(f"job killed at its dispatch read nothing, the next job read all {total} lines")


@cocotb.test()
async def repeated_load_errors(dut):
    """Each context reports its first query read error once per load and names itself in the
    event, however many of its beats fail, and an error in one context does not hide the first
    error of the other."""
    random.seed(int(os.environ.get("SK_SEED", "5")) + 3)
    bench = Bench(dut)
    await bench.start()
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    await bench.tick(2)

    # Two failing beats in a load of each context
    for ctx, job, q_addr in ((0, 4, 0x40_0000), (1, 5, 0x50_0000)):
        bench.error_lines.update({q_addr + 64 * 2, q_addr + 64 * 9})
        await bench.dispatch(ctx, job, 8, max_head_dim, q_addr)
        await bench.wait_for(lambda: (int(dut.ctx_q_ready.value) >> ctx) & 1, f"context {ctx} query ready")
        await bench.tick(4)
    assert bench.events == [(4, ST_BUS), (5, ST_BUS)], f"events {bench.events}"
    assert bench.event_contexts == [0, 1], f"events name contexts {bench.event_contexts}"
    log("one bus error event per load with two failing beats, in either context, naming its context")


@cocotb.test()
async def read_valid_in_reset(dut):
    """No output bank read is in flight during reset or in the cycles after it.

    A read valid that resets to one only loads the output word, which the arrays take two
    cycles after a read and which every read loads again first, so it does not reach the
    ports. The check reads the valids of both read ports of the output banks."""
    bench = Bench(dut)
    starting = cocotb.start_soon(bench.start())
    selects = {"user read": dut.u_dut.u_o.user_read, "final read": dut.u_dut.u_o.final_read}
    await RisingEdge(dut.clk)
    for cycle in range(7):
        await FallingEdge(dut.clk)
        valids = {name: int(signal.value) >> (len(signal.value) - 1) for name, signal in selects.items()}
        phase = "in reset" if int(dut.rst_n.value) == 0 or cycle < 4 else "after reset"
        assert not any(valids.values()), f"cycle {cycle} {phase}: read valids {valids} with no read requested"
    await starting
    log("no output bank read valid during reset or after it without a request")


# pytest entry

BUILDS = [{"LANES": 512, "MAX_HEAD_DIM": 256}, {"LANES": 64, "MAX_HEAD_DIM": 64}]


@pytest.mark.parametrize("parameters", BUILDS, ids=lambda p: f"l{p['LANES']}_d{p['MAX_HEAD_DIM']}")
def test_qo_store(parameters):
    rtl = rtl_root()
    build_dir = build_root() / "qo" / f"l{parameters['LANES']}_d{parameters['MAX_HEAD_DIM']}"
    sources = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    sources += listed_sources(
        rtl,
        "common/common.f",
        "ram/ram.f",
        "ram/sim/sim.f",
        "arith/arith.f",
        "decoder/decoder.f",
        "qo/qo.f",
        "checkers/sk_common_chk.f",
        "checkers/sk_dec_chk.f",
    )
    sources.append(HERE / "sk_qo_store_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_qo_store_tb",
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
        test_module="test_qo_store",
        hdl_toplevel="sk_qo_store_tb",
        hdl_toplevel_lang="verilog",
        seed=5,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+5"],
    )
