# Finalize and write master smoke test

import os
import random
import struct
from collections import deque
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import finalize_model as model

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
CYCLE_LIMIT = 200000

EV_OUTPUT_DONE = 3
ST_SUCCESS, ST_BUS = 0, 7
RESP_OKAY, RESP_SLVERR = 0, 2
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
PAGE = 4096
BEAT = 64
OUT_BASE = 0x0100_0000
LSE_BASE = 0x0080_0000
CLIENT_BASE = 0x4000_0000
CLIENT_NAMES = ("record", "append", "copy")
SPECIAL_VALUES = (0, 0x8000_0000, 0x0000_1234, 0x7F80_0000, 0xFF80_0000, 0x7FC0_0000, 0x7F7F_FFFF)
AW_READY = float(os.environ.get("SK_AW_READY", "0.6"))
W_READY = float(os.environ.get("SK_W_READY", "0.7"))

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2


def rtl_root():
    return Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl")).resolve()


def build_root():
    shared = os.environ.get("SK_BUILD_DIR")
    return (Path(shared) / "final" if shared else REPOSITORY / "build" / "final").resolve()


def listed_sources(rtl, *lists):
    """Expand file lists in order. Unit lists name files from the repository root, the
    others from their own folder."""
    sources = []
    for name in lists:
        listing = rtl / name
        for entry in listing.read_text().split():
            path = Path(entry)
            sources.append(rtl.parent / path if path.parts[0] == "rtl" else listing.parent / path)
    return sources


def log(message):
    print(f"[finalize] {message}", flush=True)


def bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_float(scale):
    return bits(random.gauss(0.0, 1.0) * scale)


class Job:
    """One context job: stand-in store contents, addresses and expected results."""

    def __init__(self, index, rows, head_dim, killed=False, bus_error=False, all_masked=False):
        self.index = index
        self.job_id = index % 8
        self.rows = rows
        self.head_dim = head_dim
        self.killed = killed
        self.bus_error = bus_error
        self.late_kill = False
        self.stopped = False
        self.response_delay = None
        self.error_delay = None
        self.error_taken = None
        self.last_offer = None
        self.aw_count = 0
        self.out_addr = OUT_BASE + index * 0x10000 + PAGE - BEAT * random.randint(1, 24)
        self.lse_addr = LSE_BASE + index * 0x2000 + random.choice([0, PAGE - BEAT, PAGE - 2 * BEAT])
        self.v_scale = random.choice([bits(1.0), bits(random.uniform(0.01, 8.0))])
        self.m, self.l, self.contributed, self.o = [], [], [], []
        for row in range(rows):
            masked = all_masked or random.random() < 0.12
            if masked:
                self.m.append(model.NEG_INF)
                self.l.append(random.choice([random.getrandbits(32), model.QNAN, 0]))
                self.contributed.append(0)
                self.o.append([random.getrandbits(32) for _ in range(head_dim)])
                continue
            kind = random.random()
            if kind < 0.1:
                total = bits(1.0)
            elif kind < 0.2:
                total = bits(float(2 ** random.randint(1, 10)))
            elif kind < 0.25:
                total = bits(random.uniform(1e20, 1e30))
            else:
                total = bits(random.uniform(1.0, 300.0))
            self.m.append(random.choice([0, random_float(30.0), random_float(1e3)]))
            self.l.append(total)
            self.contributed.append(1)
            scale = struct.unpack("<f", struct.pack("<I", total))[0]
            values = [random_float(scale) for _ in range(head_dim)]
            for _ in range(random.randint(0, 2)):
                values[random.randrange(head_dim)] = random.choice(SPECIAL_VALUES)
            self.o.append(values)
        self.expected_out = []
        self.expected_lse = []
        self.masked = 0
        for row in range(rows):
            outputs, lse, masked = model.finalize_row(self.m[row], self.l[row], self.o[row],
                                                      self.v_scale)
            self.expected_out.append(outputs)
            self.expected_lse.append(lse)
            self.masked |= int(masked) << row

    def o_words(self, rows_par):
        groups = (self.rows + rows_par - 1) // rows_par
        words = []
        for group in range(groups):
            for pair in range(self.head_dim // 2):
                word = 0
                for lane in range(rows_par):
                    row = group * rows_par + lane
                    for dim in range(2):
                        if row < self.rows:
                            value = self.o[row][2 * pair + dim]
                        else:
                            value = random.getrandbits(32)
                        word |= value << ((lane * 2 + dim) * 32)
                words.append((group * (self.head_dim // 2) + pair, word))
        return words

    def regions(self):
        out_bytes = 2 * self.rows * self.head_dim
        lse_bytes = (self.rows + 15) // 16 * BEAT
        return [(self.out_addr, out_bytes), (self.lse_addr, lse_bytes)]

    def owns(self, address):
        return any(base <= address < base + size for base, size in self.regions())


class Client:
    """One of the other write clients, with its own bursts and response count."""

    def __init__(self, index, count, start):
        self.index = index
        self.name = CLIENT_NAMES[index]
        self.bursts = deque()
        self.offer = None
        self.w_bursts = deque()
        self.w_offer = None
        self.responses = deque()
        self.answered = 0
        self.sent = []
        self.cancel = False
        self.dropped = []
        self.w_owner = None
        for number in range(count):
            address = CLIENT_BASE + index * 0x1000_0000 + number * 0x2000
            if index == 0:
                beats, strobe = 1, (1 << 32) - 1
            elif index == 1:
                beats, strobe = random.randint(1, 4), (1 << 64) - 1
            else:
                beats, strobe = random.randint(1, 64), (1 << 64) - 1
            address += PAGE - BEAT * random.randint(beats, 64)
            data = [random.getrandbits(512) for _ in range(beats)]
            self.bursts.append({"addr": address, "beats": beats, "data": data, "strb": strobe,
                                "error": random.random() < 0.1, "start": start + number * 150})


class Bench:
    def __init__(self, dut, lanes, max_head_dim):
        self.dut = dut
        self.rows_par = lanes // 64
        self.max_head_dim = max_head_dim
        self.cycle = 0
        self.memory = {}
        self.id0_bytes = set()
        self.aw_queue = deque()
        self.offers = []
        self.accepted = []
        self.offer_open = False
        self.output_drops = 0
        self.output_drop_cycles = []
        self.w_queue = deque()
        self.b_pending = {ident: deque() for ident in range(4)}
        self.error_addresses = set()
        self.bursts = [0, 0, 0, 0]
        self.w_handshakes = 0
        self.write_beats = 0
        self.jobs = {}
        self.open = [False, False]
        self.released = [True, True]
        self.release_log = []
        self.events = []
        self.errors = []
        self.clients = []
        self.done_cycle = {}
        self.ctx_job = [None, None]
        self.finished = []

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    async def start(self):
        dut = self.dut
        for name in ("ctx_valid", "ctx_kill", "job_kill", "ctx_job", "ctx_rows", "ctx_head_dim",
                     "ctx_out_addr", "ctx_lse_addr", "ctx_v_scale", "done_valid", "done_ctx",
                     "o_load", "o_load_ctx", "o_load_addr", "o_load_data", "ml_load",
                     "ml_load_ctx", "ml_load_row", "ml_load_m", "ml_load_l",
                     "ml_load_contributed", "cl_aw_valid", "cl_aw_addr", "cl_aw_beats",
                     "cl_w_valid", "cl_w_data", "cl_w_strb", "cl_w_last", "copy_aw_cancel", "awready", "wready",
                     "bid", "bresp", "bvalid"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start(start_high=False)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # AXI slave with random ready, out-of-order responses across IDs and error injection

    def serve_axi(self):
        dut = self.dut
        # The idle status may lag the port, but never shows idle with an accepted write open
        in_flight = self.aw_queue or any(self.b_pending.values())
        if in_flight and int(dut.write_idle.value):
            self.fail("write port idle with a burst in flight")
        awready = int(random.random() < AW_READY)
        if int(dut.awvalid.value) and not self.offer_open:
            self.offers.append((self.cycle, int(dut.awid.value), int(dut.awaddr.value)))
            self.offer_open = True
        if int(dut.awvalid.value) and awready:
            self.offer_open = False
        if int(dut.output_aw_drop.value):
            self.output_drops += 1
            self.output_drop_cycles.append(self.cycle)
        if int(dut.awvalid.value) and int(dut.awid.value) == 0:
            for job in self.jobs.values():
                if job.owns(int(dut.awaddr.value)):
                    job.last_offer = self.cycle
        if int(dut.awvalid.value) and awready:
            ident = int(dut.awid.value)
            address = int(dut.awaddr.value)
            length = int(dut.awlen.value) + 1
            if (int(dut.awsize.value), int(dut.awburst.value), int(dut.awcache.value),
                    int(dut.awprot.value), int(dut.awlock.value)) != (6, 1, 3, 0, 0):
                self.fail(f"AW attributes of burst at {address:#x}")
            if length > 64 or address % BEAT or address % PAGE + length * BEAT > PAGE:
                self.fail(f"burst at {address:#x} of {length} beats crosses 4 KiB")
            self.aw_queue.append((ident, address, length))
            self.accepted.append((self.cycle, ident, address))
            self.bursts[ident] += 1
            if ident == 0:
                for job in self.jobs.values():
                    if job.owns(address):
                        job.open_bursts += 1
                        job.aw_count += 1
                for job in self.finished:
                    if job.owns(address):
                        self.fail(f"job {job.index}: output burst at {address:#x} after its event")
        dut.awready.value = awready

        wready = int(random.random() < W_READY)
        if int(dut.wvalid.value) and wready:
            self.w_queue.append((int(dut.wdata.value), int(dut.wstrb.value), int(dut.wlast.value)))
            self.w_handshakes += 1
        dut.wready.value = wready

        # Complete bursts whose address and data are both in
        while self.aw_queue and len(self.w_queue) >= self.aw_queue[0][2]:
            ident, address, length = self.aw_queue.popleft()
            for beat in range(length):
                data, strobe, last = self.w_queue.popleft()
                if last != (beat == length - 1):
                    self.fail(f"WLAST wrong on beat {beat} of burst at {address:#x}")
                for byte in range(BEAT):
                    if (strobe >> byte) & 1:
                        target = address + beat * BEAT + byte
                        self.memory[target] = (data >> (8 * byte)) & 0xFF
                        if ident == 0:
                            self.id0_bytes.add(target)
            response = RESP_SLVERR if address in self.error_addresses else RESP_OKAY
            delay = self.cycle + random.randint(3, 40)
            for job in self.jobs.values():
                if ident == 0 and job.owns(address) and job.response_delay \
                        and response == RESP_OKAY:
                    delay = self.cycle + job.response_delay
                if ident == 0 and job.owns(address) and job.error_delay \
                        and response != RESP_OKAY:
                    delay = self.cycle + job.error_delay
            queue = self.b_pending[ident]
            ready_at = max(delay, queue[-1][0] + 1) if queue else delay
            queue.append((ready_at, response, address))

        dut.bvalid.value = 0
        if int(dut.bready.value):
            ready = [ident for ident, queue in self.b_pending.items()
                     if queue and queue[0][0] <= self.cycle]
            if ready:
                ident = random.choice(ready)
                _, response, address = self.b_pending[ident].popleft()
                dut.bvalid.value = 1
                dut.bid.value = ident
                dut.bresp.value = response
                if ident == 0:
                    for job in self.jobs.values():
                        if job.owns(address):
                            job.open_bursts -= 1
                            if response != RESP_OKAY and job.error_taken is None:
                                job.error_taken = self.cycle

        if int(dut.write_beat.value):
            self.write_beats += 1

    # Other write clients

    def serve_clients(self):
        dut = self.dut
        aw_ready = int(dut.cl_aw_ready.value)
        w_ready = int(dut.cl_w_ready.value)
        b_valid = int(dut.cl_b_valid.value)
        b_error = int(dut.cl_b_error.value)
        aw_valid = aw_addr = aw_beats = w_valid = w_data = w_strb = w_last = 0
        cancel = 0
        for client in self.clients:
            index = client.index

            # A dropped copy burst is one of the newest taken, and none of its beats will be taken
            if index == 2 and int(dut.copy_aw_drop.value):
                if not client.sent:
                    self.fail("copy drop without a burst in the arbiter")
                else:
                    burst = client.sent.pop()
                    client.responses.pop()
                    client.dropped.append(burst)
                    if burst in client.w_bursts:
                        client.w_bursts.remove(burst)
                    if client.w_owner is burst:
                        client.w_offer = None
            if index == 2:
                cancel = int(client.cancel)
            if (b_valid >> index) & 1:
                if not client.responses:
                    self.fail(f"{client.name} got a write response without a burst")
                    continue
                expected = client.responses.popleft()
                client.answered += 1
                if ((b_error >> index) & 1) != int(expected):
                    self.fail(f"{client.name} response error flag wrong")
            if client.offer is None and client.bursts and client.bursts[0]["start"] <= self.cycle \
                    and random.random() < 0.5:
                client.offer = client.bursts.popleft()
                if index == 0:
                    client.w_bursts.append(client.offer)
            if client.offer is not None:
                burst = client.offer
                aw_valid |= 1 << index
                aw_addr |= burst["addr"] << (64 * index)
                aw_beats |= burst["beats"] << (7 * index)
                if (aw_ready >> index) & 1:
                    if burst["error"]:
                        self.error_addresses.add(burst["addr"])
                    client.responses.append(burst["error"])
                    client.sent.append(burst)
                    if index != 0:
                        client.w_bursts.append(burst)
                    client.offer = None
            if client.w_offer is None and client.w_bursts and random.random() < 0.8:
                burst = client.w_bursts[0]
                beat = burst.setdefault("next", 0)
                client.w_offer = (burst["data"][beat], burst["strb"], beat == burst["beats"] - 1)
                client.w_owner = burst
                burst["next"] = beat + 1
                if burst["next"] == burst["beats"]:
                    client.w_bursts.popleft()
            if client.w_offer is not None:
                data, strobe, last = client.w_offer
                w_valid |= 1 << index
                w_data |= data << (512 * index)
                w_strb |= strobe << (64 * index)
                w_last |= int(last) << index
                if (w_ready >> index) & 1:
                    client.w_offer = None
        dut.cl_aw_valid.value = aw_valid
        dut.cl_aw_addr.value = aw_addr
        dut.cl_aw_beats.value = aw_beats
        dut.cl_w_valid.value = w_valid
        dut.cl_w_data.value = w_data
        dut.cl_w_strb.value = w_strb
        dut.cl_w_last.value = w_last
        dut.copy_aw_cancel.value = cancel

    # Context release, store reads and events

    def watch(self):
        dut = self.dut
        if int(dut.release_valid.value):
            ctx = int(dut.release_ctx.value)
            if not self.open[ctx]:
                self.fail(f"release of context {ctx} without a done token")
            self.open[ctx] = False
            self.released[ctx] = True
            self.release_log.append((self.cycle, ctx))
            index = self.ctx_job[ctx]
            waited = self.cycle - self.done_cycle[index]
            log(f"job {index}: context {ctx} released {waited} cycles after done")
        if int(dut.o_rd_enable.value) and self.released[int(dut.o_rd_ctx.value)]:
            self.fail(f"O read of released context {int(dut.o_rd_ctx.value)}")
        if int(dut.ml_rd_enable.value) and self.released[int(dut.ml_rd_ctx.value)]:
            self.fail(f"m/l read of released context {int(dut.ml_rd_ctx.value)}")
        if int(dut.ev_valid.value):
            event = (int(dut.ev_job.value), int(dut.ev_kind.value), int(dut.ev_status.value),
                     int(dut.ev_data.value))
            self.events.append(event)
            self.check_event(*event)

    def check_event(self, job_id, kind, status, data):
        job = self.jobs.pop(job_id, None)
        if job is None:
            self.fail(f"event for unknown job {job_id}")
            return
        if kind != EV_OUTPUT_DONE:
            self.fail(f"job {job.index}: event kind {kind}")
        if job.open_bursts:
            self.fail(f"job {job.index}: event before {job.open_bursts} write responses")
        expected_status = ST_BUS if job.bus_error else ST_SUCCESS
        if status != expected_status:
            self.fail(f"job {job.index}: status {status}, expected {expected_status}")
        job.checked = True
        self.finished.append(job)
        if job.late_kill:
            self.dut.job_kill.value = int(self.dut.job_kill.value) & ~(1 << job.job_id)
            return
        if job.stopped:
            return
        expected_data = 0 if job.killed else job.masked
        if data != expected_data:
            self.fail(f"job {job.index}: masked rows {data:#x}, expected {expected_data:#x}")
        if job.killed:
            written = [address for address in self.id0_bytes if job.owns(address)]
            if written:
                self.fail(f"killed job {job.index} wrote {len(written)} bytes")
        else:
            self.check_memory(job)

    def check_memory(self, job):
        mismatches = 0
        for row in range(job.rows):
            for dim in range(job.head_dim):
                address = job.out_addr + 2 * (row * job.head_dim + dim)
                got = self.memory.get(address, -1) | (self.memory.get(address + 1, -1) << 8)
                expected = job.expected_out[row][dim]
                if self.memory.get(address) is None or got != expected:
                    if mismatches < 5:
                        self.fail(f"job {job.index} row {row} dim {dim}: {got:#06x}, "
                                  f"expected {expected:#06x}")
                    mismatches += 1
            address = job.lse_addr + 4 * row
            got = sum(self.memory.get(address + byte, 0) << (8 * byte) for byte in range(4))
            missing = any(self.memory.get(address + byte) is None for byte in range(4))
            if missing or got != job.expected_lse[row]:
                self.fail(f"job {job.index} row {row}: LSE {got:#010x}, "
                          f"expected {job.expected_lse[row]:#010x}")
        lse_end = job.lse_addr + (job.rows + 15) // 16 * BEAT
        for address in range(job.lse_addr + 4 * job.rows, lse_end):
            if address in self.id0_bytes:
                self.fail(f"job {job.index}: LSE byte beyond row {job.rows - 1} written")
                break
        if mismatches:
            self.fail(f"job {job.index}: {mismatches} output mismatches")

    def serve(self):
        self.watch()
        self.serve_axi()
        self.serve_clients()

    async def tick(self, count=1):
        for _ in range(count):
            self.serve()
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < CYCLE_LIMIT, "cycle watchdog expired"
            assert len(self.errors) < 20, "\n".join(self.errors)

    async def wait_for(self, condition, what, limit=40000):
        for _ in range(limit):
            if condition():
                return
            await self.tick()
        raise AssertionError(f"timed out waiting for {what}")

    # Stand-in store and done tokens

    async def load(self, ctx, job):
        dut = self.dut
        for address, word in job.o_words(self.rows_par):
            dut.o_load.value = 1
            dut.o_load_ctx.value = ctx
            dut.o_load_addr.value = address
            dut.o_load_data.value = word
            await self.tick()
        dut.o_load.value = 0
        for row in range(job.rows):
            dut.ml_load.value = 1
            dut.ml_load_ctx.value = ctx
            dut.ml_load_row.value = row
            dut.ml_load_m.value = job.m[row]
            dut.ml_load_l.value = job.l[row]
            dut.ml_load_contributed.value = job.contributed[row]
            await self.tick()
        dut.ml_load.value = 0

    def set_context(self, ctx, job):
        dut = self.dut

        def put(name, width, value):
            signal = getattr(dut, name)
            current = int(signal.value)
            mask = ((1 << width) - 1) << (width * ctx)
            signal.value = (current & ~mask) | (value << (width * ctx))

        put("ctx_valid", 1, 1)
        put("ctx_kill", 1, int(job.killed))
        put("ctx_job", 3, job.job_id)
        put("ctx_rows", 7, job.rows)
        put("ctx_head_dim", 2, HEAD_DIM_CODE[job.head_dim])
        put("ctx_out_addr", 64, job.out_addr)
        put("ctx_lse_addr", 64, job.lse_addr)
        put("ctx_v_scale", 32, job.v_scale)

    async def run_job(self, ctx, job):
        dut = self.dut
        await self.wait_for(lambda: self.released[ctx] and job.job_id not in self.jobs,
                            f"context {ctx} free for job {job.index}")
        await self.load(ctx, job)
        self.set_context(ctx, job)
        job.open_bursts = 0
        job.checked = False
        self.jobs[job.job_id] = job
        if job.bus_error:
            self.error_addresses.add(job.out_addr)
        dut.done_valid.value = 1
        dut.done_ctx.value = ctx
        await self.wait_for(lambda: int(dut.done_ready.value), "done ready")
        self.open[ctx] = True
        self.released[ctx] = False
        self.done_cycle[job.index] = self.cycle
        self.ctx_job[ctx] = job.index
        await self.tick()
        dut.done_valid.value = 0
        log(f"job {job.index}: R={job.rows} D={job.head_dim} on context {ctx}"
            f"{' killed' if job.killed else ''}{' with a bus error' if job.bus_error else ''}")


@cocotb.test()
async def finalize_smoke(dut):
    """Output rows and LSE for several shapes, masked and killed jobs, bus errors, and the
    other three write clients interleaving under AXI backpressure."""
    random.seed(int(os.environ.get("SK_SEED", "11")))
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    rows_par = lanes // 64

    dims = [d for d in (64, 128, 256) if d <= max_head_dim]
    shapes = [(1, dims[0], {}), (8, dims[-1], {}), (64, dims[-1], {}), (13, dims[0], {}),
              (8, dims[0], {"killed": True}), (8, dims[-1], {"bus_error": True}),
              (3, dims[0], {"all_masked": True}), (64, dims[len(dims) // 2], {}),
              (1, dims[-1], {"killed": True}), (24, dims[0], {})]
    jobs = [Job(index, rows, head_dim, **options)
            for index, (rows, head_dim, options) in enumerate(shapes)]
    log(f"LANES={lanes} MAX_HEAD_DIM={max_head_dim}: {len(jobs)} jobs")

    bench.clients = [Client(index, 24, 40 + 30 * index) for index in range(3)]
    await bench.start()
    await bench.tick(3)
    if int(dut.bready.value) != 1:
        bench.fail("BREADY low after reset")

    # Alternate contexts like dispatch does
    for job in jobs:
        await bench.run_job(job.index % 2, job)
        if job.killed:
            await bench.wait_for(lambda: bench.released[job.index % 2],
                                 "release of a killed job", 20)

    await bench.wait_for(lambda: not bench.jobs, "every output event", 100000)
    await bench.wait_for(lambda: all(not c.bursts and c.offer is None and not c.w_bursts and
                                     c.w_offer is None and c.answered == len(c.sent)
                                     for c in bench.clients), "client traffic", 100000)
    await bench.tick(5)
    log(f"{len(bench.events)} events, {len(bench.release_log)} releases, "
        f"bursts by ID {bench.bursts}")

    # Client data in memory
    for client in bench.clients:
        for burst in client.sent:
            for beat, data in enumerate(burst["data"]):
                for byte in range(BEAT):
                    if (burst["strb"] >> byte) & 1:
                        address = burst["addr"] + beat * BEAT + byte
                        if bench.memory.get(address) != (data >> (8 * byte)) & 0xFF:
                            bench.fail(f"{client.name} burst at {burst['addr']:#x} "
                                       f"beat {beat} wrong")
                            break
        log(f"{client.name}: {len(client.sent)} bursts written, {client.answered} responses routed")

    if len(bench.release_log) != len(jobs):
        bench.fail(f"{len(bench.release_log)} releases for {len(jobs)} jobs")
    if not int(dut.write_idle.value):
        bench.fail("write port not idle after every response")
    if bench.write_beats != bench.w_handshakes:
        bench.fail(f"write_beat pulsed {bench.write_beats} times for {bench.w_handshakes} beats")
    unchecked = [job.index for job in jobs if not job.checked]
    if unchecked:
        bench.fail(f"jobs without a checked event: {unchecked}")
    assert not bench.errors, "\n".join(bench.errors)
    log(f"all {len(jobs)} jobs match the model after {bench.cycle} cycles")


@cocotb.test()
async def done_ready_in_reset(dut):
    """The done handshake is not ready while reset is held, because no port accepts a
    transfer while the logic behind it is in reset."""
    for name in ("ctx_valid", "ctx_kill", "job_kill", "ctx_job", "ctx_rows", "ctx_head_dim",
                 "ctx_out_addr", "ctx_lse_addr", "ctx_v_scale", "done_valid", "done_ctx",
                 "o_load", "o_load_ctx", "o_load_addr", "o_load_data", "ml_load",
                 "ml_load_ctx", "ml_load_row", "ml_load_m", "ml_load_l",
                 "ml_load_contributed", "cl_aw_valid", "cl_aw_addr", "cl_aw_beats",
                 "cl_w_valid", "cl_w_data", "cl_w_strb", "cl_w_last", "copy_aw_cancel", "awready", "wready",
                 "bid", "bresp", "bvalid"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, 10, unit="ns").start(start_high=False)
    await RisingEdge(dut.clk)
    for cycle in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.done_ready.value) == 0, f"done ready in reset, cycle {cycle}"
    dut.rst_n.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    log("done is not ready while reset is held")


@cocotb.test()
async def finalize_late_kill(dut):
    """Jobs killed while O is read and after their context is released stop offering output
    bursts, still get the responses of the bursts already offered, and then end with their event.
    A job after them checks that the dropped beats left the buffer."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 1)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    await bench.start()
    await bench.tick(3)

    # Two bursts can be accepted after the kill: the one on AW and one offered in the cycle
    # before the registered kill reaches the arbiter
    in_pipe = 2
    for index, moment in enumerate(("reading", "released")):
        ctx = index % 2
        job = Job(index, 64, max_head_dim)
        await bench.run_job(ctx, job)
        if moment == "reading":
            await bench.wait_for(lambda: int(dut.o_rd_enable.value) and
                                 int(dut.o_rd_ctx.value) == ctx, "first O read")
            dut.ctx_kill.value = int(dut.ctx_kill.value) | (1 << ctx)
        else:
            await bench.wait_for(lambda: bench.released[ctx], "context release")
            dut.ctx_kill.value = int(dut.ctx_kill.value) & ~(1 << ctx)
        job.late_kill = True
        dut.job_kill.value = int(dut.job_kill.value) | (1 << job.job_id)
        bursts_before = job.aw_count
        log(f"job {index}: killed {moment}, {bursts_before} output bursts accepted so far")
        await bench.wait_for(lambda: job.checked, f"event of job {index}", 20000)
        late = job.aw_count - bursts_before
        if late > in_pipe:
            bench.fail(f"job {index}: {late} output bursts accepted after the kill")
        out_bytes = 2 * job.rows * job.head_dim
        written = sum(1 for address in bench.id0_bytes
                      if job.out_addr <= address < job.out_addr + out_bytes)
        if written >= out_bytes:
            bench.fail(f"job {index}: killed {moment} but wrote all {written} bytes")
        log(f"job {index}: {late} bursts after the kill, {written} bytes written, event after "
            f"every response")
        dut.ctx_kill.value = 0

    # Normal jobs after the dropped beats
    for index in (2, 3):
        job = Job(index, 64, max_head_dim)
        await bench.run_job(index % 2, job)
    await bench.wait_for(lambda: not bench.jobs, "every output event", 100000)
    await bench.tick(50)
    assert not bench.errors, "\n".join(bench.errors)
    log("late kills stopped their bursts and later jobs match the model")


@cocotb.test()
async def finalize_record_contention(dut):
    """Output bursts offered while a record burst waits in its own address slice under slow
    AW ready, so each client must see the ready of its own slice."""
    global AW_READY
    random.seed(int(os.environ.get("SK_SEED", "11")) + 2)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)

    # Offer a one-beat record burst every few cycles for the whole run
    record = Client(0, 120, 20)
    for number, burst in enumerate(record.bursts):
        burst["start"] = 20 + 6 * number
    bench.clients = [record]
    jobs = [Job(index, 16, max_head_dim) for index in range(3)]

    # Slow the AW channel down, so that record bursts sit in the arbiter
    saved = AW_READY
    AW_READY = 0.15
    try:
        await bench.start()
        await bench.tick(3)
        for job in jobs:
            await bench.run_job(job.index % 2, job)
        await bench.wait_for(lambda: not bench.jobs, "every output event", 100000)
        await bench.wait_for(lambda: not record.bursts and record.offer is None and not record.w_bursts
                             and record.w_offer is None and record.answered == len(record.sent),
                             "record traffic", 100000)
    finally:
        AW_READY = saved
    await bench.tick(5)

    # Check the record data and the output bursts
    for burst in record.sent:
        for byte in range(32):
            address = burst["addr"] + byte
            if bench.memory.get(address) != (burst["data"][0] >> (8 * byte)) & 0xFF:
                bench.fail(f"record burst at {burst['addr']:#x} wrong")
                break
    if bench.write_beats != bench.w_handshakes:
        bench.fail(f"write_beat pulsed {bench.write_beats} times for {bench.w_handshakes} beats")
    unchecked = [job.index for job in jobs if not job.checked]
    if unchecked:
        bench.fail(f"jobs without a checked event: {unchecked}")
    assert not bench.errors, "\n".join(bench.errors)
    log(f"{len(jobs)} jobs and {len(record.sent)} record bursts match after {bench.cycle} cycles")


@cocotb.test()
async def finalize_write_error_stop(dut):
    """A job whose first output burst gets an error response stops handing over and offering its
    later bursts, ends with a bus error once its accepted bursts are answered, and the job after
    it is written in full."""
    random.seed(int(os.environ.get("SK_SEED", "11")) + 3)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    await bench.start()
    await bench.tick(3)

    # Fail the first output burst and hold the other responses back
    failing = Job(0, 64, max_head_dim, bus_error=True)
    failing.stopped = True
    failing.response_delay = 400
    following = Job(1, 64, max_head_dim)
    await bench.run_job(0, failing)
    await bench.run_job(1, following)
    await bench.wait_for(lambda: failing.error_taken is not None, "error response of job 0")
    log(f"job 0: error response taken at cycle {failing.error_taken}, "
        f"{failing.aw_count} output bursts accepted so far")

    # Check the bursts after the error and the two events
    await bench.wait_for(lambda: not bench.jobs, "every output event", 100000)
    await bench.tick(20)
    late = failing.last_offer - failing.error_taken
    if late > 64:
        bench.fail(f"job 0: output burst offered {late} cycles after its error response")

    # Only addresses already held at the error are dropped, so the writer hands over no later one
    handed = [cycle for cycle in bench.output_drop_cycles if cycle > failing.error_taken + 16]
    if handed:
        bench.fail(f"job 0: {len(handed)} output addresses handed over after its error response "
                   f"and dropped, first at cycle {handed[0]}")
    out_bytes = 2 * failing.rows * failing.head_dim
    written = sum(1 for address in bench.id0_bytes
                  if failing.out_addr <= address < failing.out_addr + out_bytes)
    if written >= out_bytes:
        bench.fail(f"job 0: wrote all {written} output bytes after its error response")
    if not (failing.checked and following.checked):
        bench.fail("a job ended without a checked event")
    assert not bench.errors, "\n".join(bench.errors)
    log(f"job 0: last offer {late} cycles after the error, {failing.aw_count} bursts and "
        f"{written} of {out_bytes} bytes written, job 1 matches the model")


@cocotb.test()
async def copy_cancel_drops_held_addresses(dut):
    """With AWREADY held low, a copy burst waits on AW, two wait in the copy slot and one more is
    offered. The copy client then cancels: the three not yet on AW are dropped and never offered,
    the one on AW is issued with all its beats, and later copy bursts run normally."""
    global AW_READY
    random.seed(int(os.environ.get("SK_SEED", "11")) + 4)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    copy = Client(2, 6, 20)
    for burst in copy.bursts:
        burst["start"] = 20
        burst["error"] = False
    later = [copy.bursts.pop() for _ in range(2)]
    bench.clients = [copy]
    saved = AW_READY
    AW_READY = 0.0
    try:
        await bench.start()
        await bench.tick(3)

        # Fill AW, the copy slot and the client's own offer, then cancel
        await bench.wait_for(lambda: len(copy.sent) == 3 and copy.offer is not None, "three copy AWs taken and a fourth offered")
        await bench.tick(5)
        first = copy.sent[0]
        if not (int(dut.awvalid.value) and int(dut.awid.value) == 3 and int(dut.awaddr.value) == first["addr"]):
            bench.fail("the first copy burst is not waiting on AW")
        copy.cancel = True
        cancelled = bench.cycle
        await bench.wait_for(lambda: len(copy.dropped) == 3, "three copy drops", 200)
        log(f"cancel at cycle {cancelled}: {len(copy.dropped)} copy AWs dropped by cycle {bench.cycle}")

        # Release AW and let the burst already offered finish
        AW_READY = saved
        await bench.wait_for(lambda: copy.answered == 1 and not copy.w_bursts and copy.w_offer is None, "the offered copy burst")
        await bench.tick(30)
        if bench.bursts[3] != 1:
            bench.fail(f"{bench.bursts[3]} copy bursts issued on AW, expected only the one offered before the cancel")
        if bench.aw_queue or bench.w_queue:
            bench.fail(f"AXI left with {len(bench.aw_queue)} bursts and {len(bench.w_queue)} beats unmatched")
        for beat, data in enumerate(first["data"]):
            address = first["addr"] + beat * BEAT
            if any(bench.memory.get(address + byte) != (data >> (8 * byte)) & 0xFF for byte in range(BEAT)):
                bench.fail(f"copy burst at {first['addr']:#x} beat {beat} wrong")
                break
        for burst in copy.dropped:
            if any(address in bench.memory for address in range(burst["addr"], burst["addr"] + BEAT * burst["beats"])):
                bench.fail(f"dropped copy burst at {burst['addr']:#x} was written")

        # Copy bursts after the cancel are issued as usual
        copy.cancel = False
        await bench.tick(2)
        for burst in later:
            burst["start"] = bench.cycle
            copy.bursts.append(burst)
        await bench.wait_for(lambda: not copy.bursts and copy.offer is None and copy.answered == 1 + len(later), "the copy bursts after the cancel")
        await bench.tick(10)
        if bench.bursts[3] != 1 + len(later):
            bench.fail(f"{bench.bursts[3]} copy bursts issued in all, expected {1 + len(later)}")
    finally:
        AW_READY = saved
    assert not bench.errors, "\n".join(bench.errors)
    log(f"copy bursts after the cancel: {bench.bursts[3] - 1} issued and answered")


@cocotb.test()
async def output_cancel_drops_held_addresses(dut):
    """With AWREADY held low and a record burst waiting on AW, a job's first output bursts wait in
    the writer and the arbiter. The job is killed and AWREADY stays low for 200 more cycles. The
    held bursts are dropped and never offered, the event follows, and the next job, which waits
    for the drops, is written in full."""
    global AW_READY
    random.seed(int(os.environ.get("SK_SEED", "11")) + 5)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    record = Client(0, 1, 20)
    record.bursts[0]["error"] = False
    bench.clients = [record]
    saved = AW_READY
    AW_READY = 0.0
    try:
        await bench.start()
        await bench.tick(3)

        # Park a record burst on AW, then hand two jobs to finalize
        await bench.wait_for(lambda: int(dut.awvalid.value) and int(dut.awid.value) == 1, "record burst on AW")
        killed = Job(0, 64, max_head_dim)
        following = Job(1, 64, max_head_dim)
        await bench.run_job(0, killed)
        await bench.run_job(1, following)

        # Kill job 0 once its first bursts wait behind the record burst, which is when its context
        # is released or, with a large job, when the full write buffer stops the O reads
        for _ in range(3000):
            if bench.released[0]:
                break
            await bench.tick()
        await bench.tick(100)
        killed.late_kill = True
        dut.job_kill.value = int(dut.job_kill.value) | (1 << killed.job_id)
        kill_cycle = bench.cycle
        log(f"job 0: killed at cycle {kill_cycle} with AWREADY low since reset")

        # Hold AW for 200 cycles, then let it run again
        await bench.tick(200)
        drops = bench.output_drops
        log(f"{drops} output addresses dropped while AWREADY was low")
        AW_READY = saved
        await bench.wait_for(lambda: not bench.jobs, "both output events", 100000)
        await bench.wait_for(lambda: record.answered == 1, "the record response")
        await bench.tick(20)
    finally:
        AW_READY = saved

    # Check that nothing of job 0 reached AW and that the record burst was written
    offered = [(cycle, address) for cycle, ident, address in bench.offers
               if ident == 0 and killed.owns(address)]
    if offered:
        bench.fail(f"job 0: {len(offered)} output bursts offered, first at cycle {offered[0][0]}, "
                   f"killed at cycle {kill_cycle}")
    if drops < 2:
        bench.fail(f"{drops} output addresses dropped, expected at least the LSE burst and the first output burst")
    if bench.output_drops != drops:
        bench.fail(f"{bench.output_drops - drops} output addresses dropped after AWREADY returned")
    burst = record.sent[0]
    if bench.memory.get(burst["addr"]) != burst["data"][0] & 0xFF:
        bench.fail("record burst not written")
    if bench.aw_queue or bench.w_queue:
        bench.fail(f"AXI left with {len(bench.aw_queue)} bursts and {len(bench.w_queue)} beats unmatched")
    if not (killed.checked and following.checked):
        bench.fail("a job ended without a checked event")
    if bench.write_beats != bench.w_handshakes:
        bench.fail(f"write_beat pulsed {bench.write_beats} times for {bench.w_handshakes} beats")
    assert not bench.errors, "\n".join(bench.errors)
    log(f"job 0: {drops} addresses dropped and none offered, job 1 matches the model")


@cocotb.test()
async def output_error_drops_held_addresses(dut):
    """AWREADY falls right after a job's first output burst is accepted, and that burst gets an
    error response 2,000 cycles later, while later bursts of the job wait in the writer and the
    arbiter. The held bursts are dropped and never offered, although AWREADY stays low for 200
    more cycles, the job ends with a bus error, and the next job is written in full."""
    global AW_READY
    random.seed(int(os.environ.get("SK_SEED", "11")) + 6)
    lanes = int(dut.LANES.value)
    max_head_dim = int(dut.MAX_HEAD_DIM.value)
    bench = Bench(dut, lanes, max_head_dim)
    saved = AW_READY
    try:
        await bench.start()
        await bench.tick(3)
        failing = Job(0, 64, max_head_dim, bus_error=True)
        failing.stopped = True
        failing.error_delay = 2000
        following = Job(1, 64, max_head_dim)
        await bench.run_job(0, failing)

        # Stall AW once the failing burst is accepted
        await bench.wait_for(lambda: any(address == failing.out_addr for _, _, address in bench.accepted),
                             "the failing output burst accepted")
        AW_READY = 0.0
        await bench.wait_for(lambda: failing.error_taken is not None, "error response of job 0")
        error = failing.error_taken
        log(f"job 0: error response at cycle {error} with AWREADY low, {failing.aw_count} bursts accepted")
        await bench.tick(200)
        drops = bench.output_drops
        log(f"{drops} output addresses dropped while AWREADY was low")
        AW_READY = saved
        await bench.run_job(1, following)
        await bench.wait_for(lambda: not bench.jobs, "both output events", 100000)
        await bench.tick(20)
    finally:
        AW_READY = saved

    # Nothing of job 0 is offered later than the registered error allows
    late = [(cycle, address) for cycle, ident, address in bench.offers
            if ident == 0 and failing.owns(address) and cycle > error + 4]
    if late:
        bench.fail(f"job 0: {len(late)} output bursts offered after its error response at cycle {error}, "
                   f"first at cycle {late[0][0]}")
    if drops == 0:
        bench.fail("no output address was dropped after the error response")
    if bench.aw_queue or bench.w_queue:
        bench.fail(f"AXI left with {len(bench.aw_queue)} bursts and {len(bench.w_queue)} beats unmatched")
    if not (failing.checked and following.checked):
        bench.fail("a job ended without a checked event")
    assert not bench.errors, "\n".join(bench.errors)
    log(f"job 0: {drops} addresses dropped after its error, job 1 matches the model")


# pytest entry

BUILDS = [{"LANES": 512, "MAX_HEAD_DIM": 256}, {"LANES": 64, "MAX_HEAD_DIM": 64}]


@pytest.mark.parametrize("parameters", BUILDS, ids=lambda p: f"l{p['LANES']}_d{p['MAX_HEAD_DIM']}")
def test_finalize(parameters):
    rtl = rtl_root()
    build_dir = build_root() / f"l{parameters['LANES']}_d{parameters['MAX_HEAD_DIM']}"
    sources = [rtl / "sk_pkg.sv"] + sorted((rtl / "if").glob("*.sv"))
    sources += listed_sources(
        rtl,
        "common/common.f",
        "ram/ram.f",
        "ram/sim/sim.f",
        "arith/arith.f",
        "finalize/finalize.f",
        "checkers/sk_common_chk.f",
        "checkers/sk_arith_chk.f",
        "checkers/sk_final_chk.f",
    )
    sources.append(HERE / "sk_finalize_tb.sv")
    runner = cocotb_tools.runner.get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="sk_finalize_tb",
        parameters=parameters,
        build_dir=build_dir,
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            str(REPOSITORY / "scripts" / "lint_waivers.vlt"),
            str(HERE / "finalize_tb.vlt"),
        ],
    )
    runner.test(
        test_module="test_finalize",
        hdl_toplevel="sk_finalize_tb",
        hdl_toplevel_lang="verilog",
        seed=11,
        build_dir=build_dir,
        test_dir=build_dir,
        test_args=["+verilator+rand+reset+2", "+verilator+seed+11"],
    )
