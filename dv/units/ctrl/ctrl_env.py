"""Testbench pieces for the register bank and queue manager smoke tests."""

import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_NS = 10

# Register map offsets
ID = 0x000
PARAMS = 0x004
CTRL = 0x008
STATUS = 0x00C
KV_BASE_LO = 0x010
KV_BASE_HI = 0x014
FRAME_SHIFT = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
ERR_INFO = 0x028
ERR_TAG = 0x02C
ERR_SLOT = 0x030
CRING_BASE_LO = 0x200
CRING_BASE_HI = 0x204
CRING_SIZE = 0x208
CRING_HEAD = 0x20C
CRING_TAIL = 0x210
COUNTER_CLEAR = 0x33C
COUNTERS = {
    "CYCLES": 0x300,
    "R0_BEATS": 0x304,
    "R1_BEATS": 0x308,
    "W_BEATS": 0x30C,
    "JOBS_DONE": 0x310,
    "JOBS_FAILED": 0x314,
    "BTC_HITS": 0x318,
    "BTC_MISSES": 0x31C,
    "FENCE_LAST": 0x320,
    "FENCE_MAX": 0x324,
    "RECORDS_LOST": 0x328,
}
RING_FIELDS = {"BASE_LO": 0x00, "BASE_HI": 0x04, "SIZE": 0x08, "HEAD": 0x0C, "TAIL": 0x10, "WEIGHT": 0x14, "CTRL": 0x18, "STATUS": 0x1C}
SLOT_FIELDS = {
    "CFG": 0x00,
    "WINDOW": 0x04,
    "SCORE_SCALE": 0x08,
    "K_SCALE": 0x0C,
    "V_SCALE": 0x10,
    "K_INV_SCALE": 0x14,
    "V_INV_SCALE": 0x18,
    "COMMIT": 0x1C,
    "GENERATION": 0x20,
}
IRQ_COMPLETION = 1 << 0
IRQ_ERROR = 1 << 1


def ring_reg(queue, name):
    return 0x100 + 0x20 * queue + RING_FIELDS[name]


def slot_reg(slot, name):
    return 0x400 + 0x40 * slot + SLOT_FIELDS[name]


# Opcodes, statuses and events
OP_ATTENTION, OP_COPY, OP_COMPRESS, OP_INVAL_SEQ, OP_INVAL_ALL = 1, 2, 3, 4, 5
ST_SUCCESS, ST_ABORTED, ST_STALE_SLOT, ST_BAD_DESC = 0, 1, 2, 3
ST_INVALID_XLAT, ST_FORMAT, ST_DECODE, ST_BUS = 4, 5, 6, 7
EV_ERROR, EV_FETCH_DONE, EV_APPEND_DONE, EV_OUTPUT_DONE, EV_COPY_DONE, EV_INVAL_DONE = range(6)
SOURCES = ("fetch", "decoder0", "decoder1", "append", "finalize", "store")

FP32_ONE = 0x3F800000


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


class Fields:
    """Packed layout given MSB first, as the shared package declares it."""

    def __init__(self, fields):
        self.fields = {}
        position = sum(width for _, width in fields)
        self.width = position
        for name, width in fields:
            position -= width
            self.fields[name] = (position, width)

    def unpack(self, value):
        return {name: (value >> low) & ((1 << width) - 1) for name, (low, width) in self.fields.items()}

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            low, width = self.fields[name]
            assert 0 <= value < (1 << width), f"{name}={value} does not fit in {width} bits"
            word |= value << low
        return word


DESC = Fields(
    [
        ("new_addr", 64),
        ("bt_addr", 64),
        ("lse_addr", 64),
        ("out_addr", 64),
        ("q_addr", 64),
        ("qpos0", 32),
        ("token_end", 32),
        ("token_start", 32),
        ("rsvd2b", 3),
        ("new_rows", 5),
        ("rsvd2a", 3),
        ("qtok", 5),
        ("kv_head", 8),
        ("layer", 8),
        ("seq_id", 16),
        ("tag", 16),
        ("generation", 16),
        ("rsvd0", 5),
        ("slot", 3),
        ("opcode", 8),
    ]
)

CMD_DESC = Fields(
    [
        ("rsvd5", 320),
        ("rsvd4b", 4),
        ("v_lines", 12),
        ("rsvd4a", 4),
        ("k_lines", 12),
        ("dst_page", 32),
        ("src_page", 32),
        ("rsvd2", 32),
        ("seq_id", 16),
        ("tag", 16),
        ("generation", 16),
        ("rsvd0", 5),
        ("slot", 3),
        ("opcode", 8),
    ]
)

JOB = Fields(
    [
        ("job", 3),
        ("tag", 16),
        ("seq_id", 16),
        ("layer", 8),
        ("kv_head", 8),
        ("token_start", 32),
        ("token_end", 32),
        ("qpos0", 32),
        ("qtok", 5),
        ("rows", 7),
        ("group", 5),
        ("new_rows", 5),
        ("q_addr", 64),
        ("out_addr", 64),
        ("lse_addr", 64),
        ("bt_addr", 64),
        ("new_addr", 64),
        ("head_dim", 2),
        ("page", 2),
        ("fp8", 1),
        ("causal", 1),
        ("window", 32),
        ("score_c", 32),
        ("v_scale", 32),
        ("k_inv_scale", 32),
        ("v_inv_scale", 32),
    ]
)

RECORD = Fields(
    [
        ("rsvd7", 64),
        ("masked_rows", 64),
        ("rsvd3b", 4),
        ("v_lines", 12),
        ("k_lines", 12),
        ("rsvd3a", 2),
        ("result_format", 2),
        ("cycles", 32),
        ("rsvd1", 16),
        ("ring_index", 16),
        ("rsvd0", 6),
        ("queue", 2),
        ("status", 8),
        ("tag", 16),
    ]
)

SLOT = Fields(
    [
        ("head_dim", 2),
        ("group_m1", 4),
        ("page", 2),
        ("fp8", 1),
        ("causal", 1),
        ("window", 32),
        ("score_scale", 32),
        ("k_scale", 32),
        ("v_scale", 32),
        ("k_inv_scale", 32),
        ("v_inv_scale", 32),
    ]
)


def attention_desc(**overrides):
    """Valid attention descriptor fields with defaults."""
    fields = dict(
        opcode=OP_ATTENTION,
        slot=0,
        generation=1,
        tag=0x100,
        seq_id=7,
        layer=2,
        kv_head=3,
        qtok=2,
        new_rows=0,
        token_start=0,
        token_end=64,
        qpos0=62,
        q_addr=0x4000_0000,
        out_addr=0x4100_0000,
        lse_addr=0x4200_0000,
        bt_addr=0x4300_0000,
        new_addr=0x4400_0000,
    )
    fields.update(overrides)
    return fields


def slot_cfg_word(head_dim=1, group=1, page=0, fp8=0, causal=0):
    return head_dim | ((group - 1) << 4) | (page << 8) | (fp8 << 12) | (causal << 16)


async def start(dut, seed=1):
    """Tie off the ports, start the clock and apply reset."""
    dut.rst_n.value = 0
    for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb", "apb_pprot"):
        getattr(dut, name).value = 0
    dut.stat_read_idle.value = 1
    dut.stat_write_idle.value = 1
    for name in (
        "stat_read_beat",
        "stat_write_beat",
        "stat_btc_hit",
        "stat_btc_miss",
        "stat_fence_done",
        "stat_fence_cycles",
        "desc_req_ready",
        "desc_rsp_valid",
        "desc_rsp_data",
        "desc_rsp_last",
        "desc_rsp_error",
        "dispatch_ready",
        "dispatch_free",
        "cmd_ready",
        "inval_req_ready",
        "inval_done_valid",
        "inval_done_job",
        "ev_valid",
        "ev_job",
        "ev_kind",
        "ev_status",
        "ev_data",
        "rec_aw_ready",
        "rec_w_ready",
        "rec_b_valid",
        "rec_b_error",
    ):
        getattr(dut, name).value = 0
    random.seed(seed)
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    # PREADY is low from the first clock edge in reset
    for cycle in range(5):
        await FallingEdge(dut.clk)
        if cycle > 0:
            assert int(dut.apb_pready.value) == 0, "PREADY high during reset"
    dut.rst_n.value = 1


class Apb:
    """APB4 master that checks the one-wait-state timing of every access."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk

    async def access(self, addr, write=False, data=0, strobe=0xF):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strobe if write else 0
        dut.apb_pprot.value = 0

        # First access cycle waits, the second completes
        await FallingEdge(self.clk)
        dut.apb_penable.value = 1
        assert int(dut.apb_pready.value) == 0, f"no wait state on 0x{addr:03x}"
        await FallingEdge(self.clk)
        assert int(dut.apb_pready.value) == 1, f"more than one wait state on 0x{addr:03x}"
        error = bool(int(dut.apb_pslverr.value))
        value = int(dut.apb_prdata.value)

        # Hold the access until the completing edge has passed
        await FallingEdge(self.clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        return value, error

    async def read(self, addr, expect_error=False):
        value, error = await self.access(addr)
        assert error == expect_error, f"read 0x{addr:03x}: PSLVERR {error}, expected {expect_error}"
        return value

    async def write(self, addr, data, strobe=0xF, expect_error=False):
        _, error = await self.access(addr, True, data, strobe)
        assert error == expect_error, f"write 0x{addr:03x}: PSLVERR {error}, expected {expect_error}"


class DescMemory:
    """Answers desc_rd with one beat per request after a latency, in request order."""

    def __init__(self, dut, latency=20, error_addrs=()):
        self.dut = dut
        self.latency = latency
        self.memory = {}
        self.error_addrs = set(error_addrs)
        self.requests = []
        self.pending = []
        cocotb.start_soon(self._run())

    def put(self, addr, fields, layout=DESC):
        self.memory[addr] = layout.pack(**fields)

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1

            # A handshake happens at the next rising edge when valid meets the ready set now
            ready = int(random.random() < 0.7)
            dut.desc_req_ready.value = ready
            if int(dut.desc_req_valid.value) and ready:
                addr = int(dut.desc_req_addr.value)
                beats = int(dut.desc_req_beats.value)
                assert beats == 1, f"descriptor read of {beats} beats"
                assert addr % 64 == 0, f"descriptor read at unaligned 0x{addr:x}"
                self.requests.append(addr)
                self.pending.append((cycle + self.latency, addr))
            assert int(dut.desc_rsp_ready.value) == 1 or not int(dut.desc_rsp_valid.value)
            if self.pending and self.pending[0][0] <= cycle:
                _, addr = self.pending.pop(0)
                dut.desc_rsp_valid.value = 1
                dut.desc_rsp_last.value = 1
                dut.desc_rsp_data.value = self.memory.get(addr, 0)
                dut.desc_rsp_error.value = int(addr in self.error_addrs)
            else:
                dut.desc_rsp_valid.value = 0
                dut.desc_rsp_error.value = 0


class RecordMemory:
    """Accepts record writes with backpressure and answers B responses in order."""

    def __init__(self, dut, b_latency=6):
        self.dut = dut
        self.b_latency = b_latency
        self.ready_chance = 0.6
        self.hold = False
        self.records = []
        self.aw = []
        self.w = []
        self.pending_b = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            aw_ready = int(not self.hold and random.random() < self.ready_chance)
            w_ready = int(not self.hold and random.random() < self.ready_chance)
            dut.rec_aw_ready.value = aw_ready
            dut.rec_w_ready.value = w_ready
            if int(dut.rec_aw_valid.value) and aw_ready:
                assert int(dut.rec_aw_beats.value) == 1
                self.aw.append(int(dut.rec_aw_addr.value))
            if int(dut.rec_w_valid.value) and w_ready:
                assert int(dut.rec_w_last.value) == 1
                self.w.append((int(dut.rec_w_data.value), int(dut.rec_w_strb.value)))
            while self.aw and self.w:
                addr = self.aw.pop(0)
                data, strobe = self.w.pop(0)
                self.pending_b.append((cycle + self.b_latency, addr, data, strobe))
            dut.rec_b_valid.value = 0
            if self.pending_b and self.pending_b[0][0] <= cycle:
                _, addr, data, strobe = self.pending_b.pop(0)
                if strobe == (1 << 32) - 1:
                    offset = 0
                elif strobe == ((1 << 32) - 1) << 32:
                    offset = 32
                else:
                    raise AssertionError(f"record strobe 0x{strobe:016x} is not one 32-byte half")
                fields = RECORD.unpack((data >> (8 * offset)) & ((1 << 256) - 1))
                self.records.append({"addr": addr + offset, **fields})
                dut.rec_b_valid.value = 1
                dut.rec_b_error.value = 0


class Events:
    """Drives job events, one per source and cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.queue = []
        cocotb.start_soon(self._run())

    def send(self, source, job, kind, status=ST_SUCCESS, data=0):
        self.queue.append((SOURCES.index(source), job, kind, status, data))

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            valid = job = kind = status = data = 0
            used = set()
            remaining = []
            for item in self.queue:
                index, job_id, event_kind, event_status, event_data = item
                if index in used:
                    remaining.append(item)
                    continue
                used.add(index)
                valid |= 1 << index
                job |= job_id << (3 * index)
                kind |= event_kind << (3 * index)
                status |= event_status << (8 * index)
                data |= event_data << (64 * index)
            self.queue = remaining
            dut.ev_valid.value = valid
            dut.ev_job.value = job
            dut.ev_kind.value = kind
            dut.ev_status.value = status
            dut.ev_data.value = data


class Store:
    """Context owner: accepts dispatches into free contexts and frees them on request."""

    def __init__(self, dut):
        self.dut = dut
        self.free = 0b11
        self.jobs = []
        self.release_requests = []
        self.accept = True
        cocotb.start_soon(self._run())

    def release(self, ctx):
        self.release_requests.append(ctx)

    async def _run(self):
        dut = self.dut
        dut.dispatch_free.value = self.free
        taken = []
        while True:
            await FallingEdge(dut.clk)

            # A context shows busy one cycle after the store took the job, as a registered flag would
            for ctx in taken:
                self.free &= ~(1 << ctx)
            taken = []
            ready = int(self.accept and random.random() < 0.7)
            dut.dispatch_ready.value = ready
            if int(dut.dispatch_valid.value) and ready:
                ctx = int(dut.dispatch_ctx.value)
                assert self.free & (1 << ctx), f"dispatch into busy context {ctx}"
                taken.append(ctx)
                self.jobs.append((ctx, JOB.unpack(int(dut.dispatch_job.value))))
            for ctx in self.release_requests:
                self.free |= 1 << ctx
            self.release_requests = []
            dut.dispatch_free.value = self.free


class Commands:
    """Accepts copy, compress and invalidation commands and records them."""

    def __init__(self, dut, inval_done_latency=5):
        self.dut = dut
        self.inval_done_latency = inval_done_latency
        self.cmds = []
        self.invals = []
        self.inval_accept = True
        self.pending_done = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            cmd_ready = int(random.random() < 0.5)
            inval_ready = int(self.inval_accept and random.random() < 0.5)
            dut.cmd_ready.value = cmd_ready
            dut.inval_req_ready.value = inval_ready
            if int(dut.cmd_valid.value) and cmd_ready:
                self.cmds.append(
                    dict(
                        job=int(dut.cmd_job.value),
                        compress=int(dut.cmd_compress.value),
                        src_page=int(dut.cmd_src_page.value),
                        dst_page=int(dut.cmd_dst_page.value),
                        k_lines=int(dut.cmd_k_lines.value),
                        v_lines=int(dut.cmd_v_lines.value),
                        head_dim=int(dut.cmd_head_dim.value),
                        page=int(dut.cmd_page.value),
                        cycle=cycle,
                    )
                )
            if int(dut.inval_req_valid.value) and inval_ready:
                job = int(dut.inval_req_job.value)
                self.invals.append(dict(job=job, all=int(dut.inval_req_all.value), seq=int(dut.inval_req_seq.value), cycle=cycle))
                self.pending_done.append((cycle + self.inval_done_latency, job))
            dut.inval_done_valid.value = 0
            if self.pending_done and self.pending_done[0][0] <= cycle:
                _, job = self.pending_done.pop(0)
                dut.inval_done_valid.value = 1
                dut.inval_done_job.value = job


async def wait_for(dut, condition, limit, what):
    """Wait at falling edges until condition() holds; fail after limit cycles."""
    for _ in range(limit):
        if condition():
            return
        await FallingEdge(dut.clk)
    raise AssertionError(f"timed out after {limit} cycles waiting for {what}")
