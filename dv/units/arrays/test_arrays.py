# Score array, softmax and value array unit tests

import os
import random
import statistics
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import cocotb_tools.runner
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb_tools.check_results import get_results

HERE = Path(__file__).resolve().parent
REPOSITORY = HERE.parents[2]
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

import arrays_model as model  # noqa: E402
import exp2_model  # noqa: E402

TOPLEVEL = "sk_arrays_tb"
STALL_LIMIT = 20000
HEAD_DIM_CODE = {64: 0, 128: 1, 256: 2}
SIGN = np.uint32(0x80000000)

# Keep C++ compiles to two jobs because the machine is shared
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
OPT_FAST = os.environ.get("SK_OPT_FAST", "-O1")


def log(message):
    print(f"[arrays] {message}", flush=True)


# Packed structures, first field at the most significant end

JOB_FIELDS = [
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
CTX_FIELDS = [("valid", 1), ("q_ready", 1), ("kill", 1)] + JOB_FIELDS
TAG_FIELDS = [("ctx", 1), ("pos", 32), ("token", 4), ("slice", 3), ("out_of_range", 1)]


def pack_struct(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def pack_words(values, width):
    word = 0
    for index, element in enumerate(values):
        word |= (int(element) & ((1 << width) - 1)) << (width * index)
    return word


def unpack_words(word, width, count):
    mask = (1 << width) - 1
    return np.array([(word >> (width * index)) & mask for index in range(count)], dtype=np.uint32)


# Jobs


@dataclass
class Job:
    index: int
    ctx: int
    head_dim: int
    group: int
    qtok: int
    start: int
    end: int
    qpos0: int
    causal: bool
    window: int
    score_c: int
    q: np.ndarray
    keys: dict
    values: dict
    garbage: set = field(default_factory=set)
    q_ready_delay: int = 0
    expect_nan: bool = False
    kill: bool = False
    beat_limit: dict = field(default_factory=dict)

    @property
    def rows(self):
        return self.group * self.qtok

    @property
    def tile_bases(self):
        if self.start == self.end:
            return []
        return list(range(self.start // 16, (self.end - 1) // 16 + 1))

    def ctx_word(self, q_ready):
        return pack_struct(
            CTX_FIELDS,
            {
                "valid": 1,
                "q_ready": q_ready and not self.kill,
                "kill": int(self.kill),
                "job": self.index & 7,
                "token_start": self.start,
                "token_end": self.end,
                "qpos0": self.qpos0,
                "qtok": self.qtok,
                "rows": self.rows,
                "group": self.group,
                "head_dim": HEAD_DIM_CODE[self.head_dim],
                "causal": int(self.causal),
                "window": self.window,
                "score_c": self.score_c,
                "v_scale": 0x3F800000,
            },
        )

    def token_rows(self, base):
        """K and V of one tile as the decoder delivers them."""
        keys = np.zeros((16, self.head_dim), dtype=np.uint32)
        values = np.zeros((16, self.head_dim), dtype=np.uint32)
        positions = [base * 16 + token for token in range(16)]
        out_of_range = []
        for token, position in enumerate(positions):
            outside = not (self.start <= position < self.end)
            out_of_range.append(outside)
            if position in self.keys:
                keys[token] = self.keys[position]
                values[token] = self.values[position]
        return keys, values, positions, out_of_range

    def beats(self, plane):
        """Element beats of one plane: token slices, token-major, then the job end."""
        slices = self.head_dim // 32
        beats = []
        for base in self.tile_bases:
            keys, values, positions, out_of_range = self.token_rows(base)
            data = keys if plane == "k" else values
            for token in range(16):
                for slice_index in range(slices):
                    tag = pack_struct(
                        TAG_FIELDS,
                        {
                            "ctx": self.ctx,
                            "pos": positions[token],
                            "token": token,
                            "slice": slice_index,
                            "out_of_range": int(out_of_range[token]),
                        },
                    )
                    word = pack_words(data[token, slice_index * 32 : (slice_index + 1) * 32], 16)
                    beats.append((self.index, word, tag, 0))
        if plane in self.beat_limit:
            beats = beats[: self.beat_limit[plane]]
        beats.append((self.index, 0, pack_struct(TAG_FIELDS, {"ctx": self.ctx}), 1))
        return beats


def random_bf16(rng, shape, scale=1.0):
    return model.bf16_bits(rng.standard_normal(shape) * scale)


def make_job(rng, index, ctx, head_dim, group, qtok, start, end, qpos0, causal=False, window=0, garbage=False, q_ready_delay=0):
    rows = group * qtok
    q = random_bf16(rng, (rows, head_dim))
    keys = {}
    values = {}
    garbage_positions = set()
    scale = 1.0 / np.sqrt(head_dim) * np.log2(np.e)
    score_c = int(np.float32(scale).view(np.uint32))
    first = (start // 16) * 16
    last = ((end - 1) // 16 + 1) * 16 if end > start else first
    for position in range(first, last):
        inside = start <= position < end
        if inside:
            keys[position] = random_bf16(rng, head_dim)
            values[position] = random_bf16(rng, head_dim)
        elif garbage:
            # Out-of-range tokens with non-finite data, which must not reach any result
            keys[position] = rng.choice([0x7F80, 0xFF80, 0x7FC0, 0xFFC1], size=head_dim).astype(np.uint32)
            values[position] = rng.choice([0x7F80, 0xFF80, 0x7FC0, 0xFFC1], size=head_dim).astype(np.uint32)
            garbage_positions.add(position)
    if garbage and causal:
        # Tokens past every row's causal limit get non-finite data as well
        limit = qpos0 + qtok - 1
        for position in range(max(first, limit + 1), last):
            if start <= position < end:
                keys[position] = np.full(head_dim, 0x7FC0, dtype=np.uint32)
                values[position] = np.full(head_dim, 0xFF80, dtype=np.uint32)
                garbage_positions.add(position)
    return Job(index, ctx, head_dim, group, qtok, start, end, qpos0, causal, window, score_c, q, keys, values, garbage_positions, q_ready_delay)


def make_underflow_job(rng, index, ctx):
    """One dominant token, so every other P underflows to +0 without being masked.

    Their products still count: an infinite V gives NaN and a negative V gives -0.
    """
    job = make_job(rng, index, ctx, 64, 1, 1, 0, 32, 100)
    job.q = np.full((1, 64), 0x4100, dtype=np.uint32)
    for position in range(32):
        job.keys[position] = np.zeros(64, dtype=np.uint32)
        job.values[position] = np.full(64, 0xBF80, dtype=np.uint32)
    job.keys[0] = np.full(64, 0x4100, dtype=np.uint32)
    job.values[0] = random_bf16(rng, 64)
    job.values[3][:4] = 0x7F80
    job.values[17][4:8] = 0xFF80
    job.expect_nan = True
    return job


# Reference streams


@dataclass
class Expected:
    scores: list
    prows: list
    m: np.ndarray
    l: np.ndarray
    contributed: np.ndarray
    o: np.ndarray


def reference(job, rows_par):
    ref = model.JobReference(job.q, job.rows, job.head_dim, job.group, job.qpos0, job.causal, job.window, job.score_c)
    scores = []
    prows = []
    groups = -(-job.rows // rows_par)
    for base in job.tile_bases:
        keys, values, positions, out_of_range = job.token_rows(base)
        sigma, p, alpha, o_zero = ref.tile(keys, values, positions, out_of_range)
        for group in range(groups):
            for token in range(16):
                lanes = [int(sigma[group * rows_par + lane, token]) if group * rows_par + lane < job.rows else None for lane in range(rows_par)]
                scores.append((job.ctx, group, token, group == 0 and token == 0, lanes))
        for row in range(job.rows):
            prows.append((job.ctx, row, [int(x) for x in p[row]], int(alpha[row]), bool(o_zero[row])))
    scores.append(("end", job.ctx))
    prows.append(("end", job.ctx))
    return Expected(scores, prows, ref.m, ref.l, ref.contributed, ref.o)


# Testbench


class Bench:
    def __init__(self, dut, rng, jobs, gaps=0.0, done_stall=0.0):
        self.dut = dut
        self.rng = random.Random(int(rng.integers(1 << 30)))
        self.lanes = lanes()
        self.rows_par = self.lanes // 64
        self.jobs = jobs
        self.gaps = gaps
        self.done_stall = done_stall
        self.expected = {job.index: reference(job, self.rows_par) for job in jobs if not job.kill}
        self.k_beats = deque(beat for job in jobs for beat in job.beats("k"))
        self.v_beats = deque(beat for job in jobs for beat in job.beats("v"))
        self.ctx_job = [None, None]
        self.dispatched = set()
        self.done = []
        self.q_ready_at = {}
        self.cycle = 0
        self.q_due = deque()
        self.ml_due = deque()
        self.o_due = deque()
        self.score_log = {job.index: [] for job in jobs}
        self.prow_log = {job.index: [] for job in jobs}
        self.tile_start_cycles = {job.index: [] for job in jobs}
        self.k_stall = 0
        self.store_o = [dict(), dict()]
        self.store_m = [np.zeros(64, dtype=np.uint32), np.zeros(64, dtype=np.uint32)]
        self.store_l = [np.zeros(64, dtype=np.uint32), np.zeros(64, dtype=np.uint32)]
        self.store_c = [np.zeros(64, dtype=bool), np.zeros(64, dtype=bool)]
        self.store_q = [None, None]
        self.final = {}

    # Context and store state

    def dispatch(self, job):
        ctx = job.ctx
        self.ctx_job[ctx] = job
        self.dispatched.add(job.index)
        self.store_q[ctx] = job.q
        self.store_m[ctx][:] = model.NEG_INF
        self.store_c[ctx][:] = False
        # Stale sums and accumulators that the arrays must never read as data
        self.store_l[ctx][:] = model.QNAN
        self.store_o[ctx] = {}
        self.q_ready_at[job.index] = self.cycle + job.q_ready_delay
        self.drive_ctx()
        log(f"job {job.index}: ctx {ctx}, d={job.head_dim}, rows {job.rows} (group {job.group}), tokens [{job.start}, {job.end}), {len(job.tile_bases)} tiles")

    def drive_ctx(self):
        for ctx in range(2):
            job = self.ctx_job[ctx]
            word = 0 if job is None else job.ctx_word(int(self.cycle >= self.q_ready_at[job.index]))
            getattr(self.dut, f"ctx{ctx}").value = word

    def can_send(self, job_index):
        if job_index in self.dispatched:
            return True
        job = self.jobs[job_index]
        previous = job_index - 2
        if previous >= 0 and previous not in self.done:
            return False
        if job_index > 0 and job_index - 1 not in self.dispatched:
            return False
        self.dispatch(job)
        return True

    def o_word(self, ctx, address):
        words = self.store_o[ctx]
        if address not in words:
            # Unwritten words hold NaN and infinity patterns
            words[address] = pack_words([model.QNAN if i % 2 else model.NEG_INF for i in range(self.rows_par * 2)], 32)
        return words[address]

    def o_matrix(self, job):
        groups = -(-job.rows // self.rows_par)
        pairs = job.head_dim // 2
        out = np.zeros((job.rows, job.head_dim), dtype=np.uint32)
        for group in range(groups):
            for pair in range(pairs):
                word = self.o_word(job.ctx, group * pairs + pair)
                values = unpack_words(word, 32, self.rows_par * 2)
                for lane in range(self.rows_par):
                    row = group * self.rows_par + lane
                    if row < job.rows:
                        out[row, 2 * pair] = values[lane * 2]
                        out[row, 2 * pair + 1] = values[lane * 2 + 1]
        return out

    # Cycle loop

    async def run(self, cycle_limit):
        dut = self.dut
        k_offer = None
        v_offer = None
        idle = 0
        while len(self.done) < len(self.jobs):
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.cycle > cycle_limit:
                raise AssertionError(f"cycle limit {cycle_limit} reached with {len(self.done)} of {len(self.jobs)} jobs done")
            idle += 1
            if idle > STALL_LIMIT:
                raise AssertionError(f"no progress for {STALL_LIMIT} cycles at cycle {self.cycle}")

            # Store responses due this cycle
            while self.q_due and self.q_due[0][0] == self.cycle:
                dut.q_rd_data.value = self.q_due.popleft()[1]
            while self.ml_due and self.ml_due[0][0] == self.cycle:
                _, m, l, c = self.ml_due.popleft()
                dut.ml_rd_m.value = m
                dut.ml_rd_l.value = l
                dut.ml_rd_contributed.value = c
            while self.o_due and self.o_due[0][0] == self.cycle:
                dut.o_rd_data.value = self.o_due.popleft()[1]
            self.drive_ctx()

            # Element streams
            if k_offer is None and self.k_beats and self.can_send(self.k_beats[0][0]) and self.rng.random() >= self.gaps:
                k_offer = self.k_beats.popleft()
            if v_offer is None and self.v_beats and self.can_send(self.v_beats[0][0]) and self.rng.random() >= self.gaps:
                v_offer = self.v_beats.popleft()
            for name, offer in (("k", k_offer), ("v", v_offer)):
                getattr(dut, f"{name}_valid").value = int(offer is not None)
                if offer is not None:
                    getattr(dut, f"{name}_data").value = offer[1]
                    getattr(dut, f"{name}_tag").value = offer[2]
                    getattr(dut, f"{name}_job_end").value = offer[3]
            dut.done_ready.value = int(self.rng.random() >= self.done_stall)

            await FallingEdge(dut.clk)

            # Handshakes of this cycle
            if k_offer is not None:
                if int(dut.k_ready.value):
                    k_offer = None
                    idle = 0
                else:
                    self.k_stall += 1
            if v_offer is not None and int(dut.v_ready.value):
                v_offer = None
                idle = 0

            if self.sample_store():
                idle = 0
            if self.sample_streams():
                idle = 0

    def sample_store(self):
        dut = self.dut
        active = False
        if int(dut.q_rd_enable.value):
            ctx = int(dut.q_rd_ctx.value)
            row = int(dut.q_rd_row.value)
            slice_index = int(dut.q_rd_slice.value)
            job = self.ctx_job[ctx]
            assert job is not None and row < job.rows, f"Q read of ctx {ctx} row {row} outside the job"
            assert job.kill or self.cycle > self.q_ready_at[job.index], f"Q read of job {job.index} before q_ready"
            data = pack_words(self.store_q[ctx][row, slice_index * 32 : (slice_index + 1) * 32], 16)
            self.q_due.append((self.cycle + 2, data))
        read_row = None
        if int(dut.ml_rd_enable.value):
            read_row = (int(dut.ml_rd_ctx.value), int(dut.ml_rd_row.value))
        write = None
        if int(dut.ml_wr_enable.value):
            write = (int(dut.ml_wr_ctx.value), int(dut.ml_wr_row.value), int(dut.ml_wr_m.value), int(dut.ml_wr_l.value), int(dut.ml_wr_contributed.value))
        if read_row is not None:
            ctx, row = read_row
            if write is not None and write[0] == ctx and write[1] == row:
                self.ml_due.append((self.cycle + 1, write[2], write[3], write[4]))
            else:
                self.ml_due.append((self.cycle + 1, int(self.store_m[ctx][row]), int(self.store_l[ctx][row]), int(self.store_c[ctx][row])))
        if write is not None:
            ctx, row, m, l, c = write
            self.store_m[ctx][row] = m
            self.store_l[ctx][row] = l
            self.store_c[ctx][row] = bool(c)
            active = True
        o_read = None
        if int(dut.o_rd_enable.value):
            o_read = (int(dut.o_rd_ctx.value), int(dut.o_rd_addr.value))
            self.o_due.append((self.cycle + 2, self.o_word(*o_read)))
        if int(dut.o_wr_enable.value):
            ctx = int(dut.o_wr_ctx.value)
            address = int(dut.o_wr_addr.value)
            if o_read is not None and o_read[0] == ctx:
                assert (o_read[1] & 1) != (address & 1), f"O read {o_read[1]} and write {address} in one bank at cycle {self.cycle}"
            self.store_o[ctx][address] = int(dut.o_wr_data.value)
            active = True
        if int(dut.done_valid.value) and int(dut.done_ready.value):
            ctx = int(dut.done_ctx.value)
            job = self.ctx_job[ctx]
            assert job is not None and job.index not in self.done, f"unexpected done for ctx {ctx}"
            self.done.append(job.index)
            self.final[job.index] = (self.o_matrix(job), self.store_m[ctx][: job.rows].copy(), self.store_l[ctx][: job.rows].copy(), self.store_c[ctx][: job.rows].copy())
            log(f"job {job.index}: done at cycle {self.cycle}")
            active = True
        return active

    def sample_streams(self):
        dut = self.dut
        active = False
        if int(dut.score_valid.value):
            ctx = int(dut.score_ctx.value)
            job = self.ctx_job[ctx]
            if int(dut.score_job_end.value):
                self.score_log[job.index].append(("end", ctx))
            else:
                data = unpack_words(int(dut.score_data.value), 32, self.rows_par)
                tile_start = bool(int(dut.score_tile_start.value))
                if tile_start:
                    self.tile_start_cycles[job.index].append(self.cycle)
                self.score_log[job.index].append((ctx, int(dut.score_group.value), int(dut.score_token.value), tile_start, [int(x) for x in data]))
            active = True
        if int(dut.prow_valid.value) and int(dut.prow_ready.value):
            ctx = int(dut.prow_ctx.value)
            job = self.ctx_job[ctx]
            if int(dut.prow_job_end.value):
                self.prow_log[job.index].append(("end", ctx))
            else:
                p = unpack_words(int(dut.prow_p.value), 32, 16)
                self.prow_log[job.index].append((ctx, int(dut.prow_row.value), [int(x) for x in p], int(dut.prow_alpha.value), bool(int(dut.prow_o_zero.value))))
            active = True
        return active

    # Checks

    def check(self):
        failures = []
        for job in self.jobs:
            if job.kill:
                # A killed job only has to finish, its results are never read
                continue
            expected = self.expected[job.index]
            got_scores = self.score_log[job.index]
            if len(got_scores) != len(expected.scores):
                failures.append(f"job {job.index}: {len(got_scores)} score beats, expected {len(expected.scores)}")
            for index, (got, want) in enumerate(zip(got_scores, expected.scores)):
                if want[0] == "end":
                    if got != want:
                        failures.append(f"job {job.index}: score beat {index} is {got[:4]}, expected the job end")
                    continue
                if got[0] == "end" or got[:4] != want[:4]:
                    failures.append(f"job {job.index}: score beat {index} header {got[:4]}, expected {want[:4]}")
                    continue
                for lane, value in enumerate(want[4]):
                    if value is not None and got[4][lane] != value:
                        failures.append(f"job {job.index}: score group {want[1]} token {want[2]} lane {lane}: {got[4][lane]:08x}, expected {value:08x}")
                        break
            got_prows = self.prow_log[job.index]
            if len(got_prows) != len(expected.prows):
                failures.append(f"job {job.index}: {len(got_prows)} P rows, expected {len(expected.prows)}")
            for index, (got, want) in enumerate(zip(got_prows, expected.prows)):
                if got != want:
                    if want[0] == "end" or got[0] == "end":
                        failures.append(f"job {job.index}: P beat {index} is {got[:2]}, expected {want[:2]}")
                    else:
                        bad = [t for t in range(16) if got[2][t] != want[2][t]]
                        failures.append(
                            f"job {job.index}: P row {want[1]}: row {got[1]}, tokens {bad[:4]} differ, alpha {got[3]:08x}/{want[3]:08x}, o_zero {got[4]}/{want[4]}"
                        )
            o, m, l, c = self.final[job.index]
            if not np.array_equal(c, expected.contributed):
                failures.append(f"job {job.index}: contributed bits differ")
            live = expected.contributed
            if not np.array_equal(m[live], expected.m[live]) or not np.all(m[~live] == model.NEG_INF):
                failures.append(f"job {job.index}: running maxima differ")
            if not np.array_equal(l[live], expected.l[live]):
                failures.append(f"job {job.index}: running sums differ in {int(np.sum(l[live] != expected.l[live]))} rows")
            # Rows without a contribution keep an O that finalize never reads
            mismatch = (o != expected.o) & live[:, None]
            if np.any(mismatch):
                rows = sorted(set(np.nonzero(mismatch)[0].tolist()))
                failures.append(f"job {job.index}: O differs in rows {rows[:8]}")
            if not job.expect_nan and np.any(~np.isfinite(model.to_f64(o[live]))):
                failures.append(f"job {job.index}: non-finite O in a contributing row")
            if job.expect_nan:
                log(f"job {job.index}: {int(np.sum(np.isnan(model.to_f64(o))))} NaN and {int(np.sum(o == 0x80000000))} -0 accumulators, as the arithmetic defines")
            else:
                failures.extend(self.sanity(job, o, l, live))
        return failures

    def sanity(self, job, o, l, live):
        """FP64 attention against the engine's O / l."""
        if not np.any(live):
            return []
        bases = job.tile_bases
        keys = []
        values = []
        masked = []
        ref = model.JobReference(job.q, job.rows, job.head_dim, job.group, job.qpos0, job.causal, job.window, job.score_c)
        for base in bases:
            tile_keys, tile_values, positions, out_of_range = job.token_rows(base)
            keys.append(tile_keys)
            values.append(tile_values)
            masked.append(ref.masks(positions, out_of_range))
        keys = np.concatenate(keys)
        values = np.concatenate(values)
        masked = np.concatenate(masked, axis=1)
        # Masked tokens may carry non-finite data, which the reference must not see either
        keys = np.where(np.all(masked, axis=0)[:, None], 0, keys).astype(np.uint32)
        values = np.where(np.all(masked, axis=0)[:, None], 0, values).astype(np.uint32)
        out, total, _, _ = model.fp64_attention(job.q, keys, values, masked, job.score_c)
        engine = model.to_f64(o[live]) / model.to_f64(l[live])[:, None]
        exact = out[live] / total[live][:, None]
        error = np.linalg.norm(engine - exact, axis=1) / np.maximum(np.linalg.norm(exact, axis=1), 1e-30)
        worst = float(np.max(error))
        log(f"job {job.index}: worst row relative L2 error of O / l against FP64: {worst:.3e}")
        if worst > 2.0**-14:
            return [f"job {job.index}: relative error {worst:.3e} above 2^-14"]
        return []


async def start(dut):
    Clock(dut.clk, 10, unit="ns").start()
    dut.rst_n.value = 0
    for name in ("k_valid", "v_valid", "k_job_end", "v_job_end", "done_ready", "ml_rd_contributed"):
        getattr(dut, name).value = 0
    for name in ("k_data", "v_data", "k_tag", "v_tag", "q_rd_data", "ml_rd_m", "ml_rd_l", "o_rd_data", "ctx0", "ctx1"):
        getattr(dut, name).value = 0
    for _ in range(5):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def finish(bench):
    failures = bench.check()
    for line in failures[:30]:
        log(f"FAIL {line}")
    assert not failures, f"{len(failures)} mismatches"
    log(f"all {len(bench.jobs)} jobs match the reference bit for bit")


def lanes():
    return int(os.environ["SK_ARRAYS_LANES"])


def max_dims():
    return [d for d in (64, 128, 256) if d <= int(os.environ["SK_ARRAYS_MAX_HEAD_DIM"])]


# Tests


@cocotb.test()
async def random_jobs(dut):
    """Random jobs over every head dimension and group size, with stream gaps."""
    rng = np.random.default_rng(11)
    await start(dut)
    jobs = []
    configurations = [(d, g) for d in max_dims() for g in (1, 8, 16)]
    for index, (head_dim, group) in enumerate(configurations):
        qtok = int(rng.integers(1, 64 // group + 1))
        start_token = int(rng.integers(0, 40))
        end_token = start_token + int(rng.integers(1, 50))
        qpos0 = end_token - int(rng.integers(0, 8))
        causal = bool(rng.integers(0, 2))
        window = int(rng.choice([0, 0, 24]))
        jobs.append(make_job(rng, index, index % 2, head_dim, group, qtok, start_token, end_token, qpos0, causal, window, q_ready_delay=int(rng.integers(0, 60))))
    bench = Bench(dut, rng, jobs, gaps=0.15, done_stall=0.3)
    await bench.run(400000)
    finish(bench)


@cocotb.test()
async def masked_rows(dut):
    """Fully masked rows, windows, an empty range and non-finite data on masked tokens."""
    rng = np.random.default_rng(12)
    await start(dut)
    head_dim = max_dims()[-1]
    jobs = [
        # Causal limit before the range: every row masked
        make_job(rng, 0, 0, head_dim, 4, 2, 100, 130, 40, causal=True, garbage=True),
        # Some rows see nothing, later ones see part of the range
        make_job(rng, 1, 1, head_dim, 8, 2, 30, 61, 30, causal=True, garbage=True),
        # Sliding window that hides the older tokens
        make_job(rng, 2, 0, head_dim, 2, 8, 3, 70, 60, causal=True, window=20, garbage=True),
        # Empty range
        make_job(rng, 3, 1, head_dim, 16, 4, 50, 50, 50),
        # Non-finite data on out-of-range tokens only
        make_job(rng, 4, 0, min(head_dim, 128), 16, 1, 5, 27, 40, garbage=True),
        # Unmasked tokens whose P underflows to +0
        make_underflow_job(rng, 5, 1),
    ]
    bench = Bench(dut, rng, jobs, gaps=0.05, done_stall=0.1)
    await bench.run(400000)
    finish(bench)


@cocotb.test()
async def killed_jobs(dut):
    """Killed jobs whose K and V streams stop at different tiles, between live jobs."""
    rng = np.random.default_rng(14)
    await start(dut)
    head_dim = 64
    slices = head_dim // 32
    jobs = [
        make_job(rng, 0, 0, head_dim, 8, 1, 0, 48, 60),
        make_job(rng, 1, 1, head_dim, 8, 2, 0, 64, 80),
        make_job(rng, 2, 0, head_dim, 4, 4, 16, 70, 90, causal=True),
        make_job(rng, 3, 1, head_dim, 16, 1, 0, 64, 80),
        make_job(rng, 4, 0, head_dim, 2, 3, 5, 40, 50),
    ]
    # More P rows than V tiles, then more V tiles than P rows
    jobs[1].kill = True
    jobs[1].beat_limit = {"k": 40 * slices // 2, "v": 16 * slices}
    jobs[3].kill = True
    jobs[3].beat_limit = {"k": 16 * slices, "v": 40 * slices}
    bench = Bench(dut, rng, jobs, gaps=0.1, done_stall=0.2)
    await bench.run(400000)
    finish(bench)


@cocotb.test()
async def reset_state(dut):
    """Reset leaves no score group counted as complete in either softmax tile buffer.

    The count is internal to sk_softmax and a stale count does not reach its ports today, so
    the check reads the signal itself."""
    await start(dut)
    counts = dut.u_softmax.u_arrive.groups_ready
    for cycle in range(8):
        await FallingEdge(dut.clk)
        ready = [int(counts[buffer].value) for buffer in range(2)]
        assert ready == [0, 0], f"cycle {cycle} after reset: complete groups per buffer {ready}"
    log("both tile buffers hold no complete group after reset")


async def watch_reset(dut, signals, cycles=8):
    """Hold reset for four cycles with idle inputs and require every signal to read zero
    from the first edge in reset until a few cycles after it."""
    Clock(dut.clk, 10, unit="ns").start()
    dut.rst_n.value = 0
    for name in ("k_valid", "v_valid", "k_job_end", "v_job_end", "done_ready", "ml_rd_contributed"):
        getattr(dut, name).value = 0
    for name in ("k_data", "v_data", "k_tag", "v_tag", "q_rd_data", "ml_rd_m", "ml_rd_l", "o_rd_data", "ctx0", "ctx1"):
        getattr(dut, name).value = 0
    await RisingEdge(dut.clk)
    for cycle in range(cycles):
        if cycle == 4:
            dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        values = {name: int(signal.value) for name, signal in signals.items()}
        phase = "in reset" if cycle < 4 else "after reset"
        assert not any(values.values()), f"cycle {cycle} {phase}: {values}"
        await RisingEdge(dut.clk)


@cocotb.test()
async def reset_fill_flags(dut):
    """Reset leaves neither tile buffer of either array marked complete.

    The arrays read the flag only for a buffer that holds a tile, and opening a tile clears
    it, so a flag that resets to one does not reach their ports. The check reads the flags
    of both tile fills."""
    await watch_reset(dut, {"score complete": dut.u_score_array.u_fill.complete, "value complete": dut.u_value_array.u_fill.complete})
    log("no tile buffer is complete during reset or after it")


@cocotb.test()
async def reset_bank_reads(dut):
    """No score bank read in the softmax and no V bank read in the value array is in flight
    during reset.

    A read valid that resets to one only loads the unreset word after the banks, which its
    reader takes a fixed number of cycles after a read and which every read loads again
    first, so it does not reach the ports. The check reads the valids themselves."""
    sbuf = dut.u_softmax.u_sbuf
    valids = {"sigma valid": sbuf.data_valid, "score bank valid": sbuf.bank_valid, "V read done": dut.u_value_array.u_vbuf.read_done}
    await watch_reset(dut, valids)
    log("no score or V bank read is in flight during reset or after it")


@cocotb.test()
async def reset_outputs(dut):
    """No store write or completion leaves the arrays while reset is held, nor in the first
    cycle after it, so a register that resets to an active value shows up here."""
    Clock(dut.clk, 10, unit="ns").start()
    dut.rst_n.value = 0
    for name in ("k_valid", "v_valid", "k_job_end", "v_job_end", "done_ready", "ml_rd_contributed"):
        getattr(dut, name).value = 0
    for name in ("k_data", "v_data", "k_tag", "v_tag", "q_rd_data", "ml_rd_m", "ml_rd_l", "o_rd_data", "ctx0", "ctx1"):
        getattr(dut, name).value = 0
    await RisingEdge(dut.clk)
    for cycle in range(6):
        if cycle == 4:
            dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        active = {name: int(getattr(dut, name).value) for name in ("ml_wr_enable", "o_wr_enable", "done_valid")}
        phase = "in reset" if cycle < 4 else "after reset"
        assert not any(active.values()), f"cycle {cycle} {phase}: {active}"
        await RisingEdge(dut.clk)
    log("no store write or completion during reset or in the cycle after it")


@cocotb.test()
async def throughput(dut):
    """Tile period with streams at one beat per cycle, per head dimension and group size."""
    rng = np.random.default_rng(13)
    await start(dut)
    rows_par = lanes() // 64
    jobs = []
    configurations = [(d, g) for d in max_dims() for g in (1, 8, 16)]
    for index, (head_dim, group) in enumerate(configurations):
        jobs.append(make_job(rng, index, index % 2, head_dim, group, 1, 0, 16 * 8, 200))
    # Two more jobs like the first d=64 group 8 one, to time the step from job to job
    for index in range(len(jobs), len(jobs) + 2):
        jobs.append(make_job(rng, index, index % 2, 64, 8, 1, 0, 16 * 4, 200))
    bench = Bench(dut, rng, jobs)
    await bench.run(2000000)
    failures = []
    log(f"tile period in cycles, LANES={lanes()}:")
    for job, (head_dim, group) in zip(jobs, configurations):
        starts = bench.tile_start_cycles[job.index]
        steady = [b - a for a, b in zip(starts[2:], starts[3:])]
        groups = -(-job.rows // rows_par)
        target = groups * 16 * (head_dim // 32)
        period = statistics.median(steady)
        log(f"  d={head_dim} group {group} ({groups} row groups): {period} cycles per tile, target {target}")
        if period > target:
            failures.append(f"d={head_dim} group {group}: {period} cycles per tile, target {target}")
    first, second = jobs[-2], jobs[-1]
    boundary = bench.tile_start_cycles[second.index][0] - bench.tile_start_cycles[first.index][-1]
    # The job end beat may take one cycle of the K stream
    target = -(-first.rows // rows_par) * 16 * 2 + 1
    log(f"  d=64 group 8, last tile of one job to the first tile of the next: {boundary} cycles, at most {target}")
    if boundary > target:
        failures.append(f"job to job step of {boundary} cycles, target {target}")
    log(f"K stream held back for {bench.k_stall} of {bench.cycle} cycles")
    finish(bench)
    assert not failures, "; ".join(failures)


# Runner

BUILDS = {
    "l512_d256": {"LANES": 512, "MAX_HEAD_DIM": 256},
    "l64_d256": {"LANES": 64, "MAX_HEAD_DIM": 256},
    "l64_d64": {"LANES": 64, "MAX_HEAD_DIM": 64},
}
TESTS = ["random_jobs", "masked_rows", "killed_jobs", "throughput", "reset_state", "reset_outputs", "reset_fill_flags", "reset_bank_reads"]


def rtl_root():
    root = Path(os.environ.get("SK_RTL_ROOT", REPOSITORY / "rtl"))
    return (root if root.is_absolute() else REPOSITORY / root).resolve()


def build_root():
    root = Path(os.environ.get("SK_BUILD_DIR", REPOSITORY / "build" / "sim"))
    return (root if root.is_absolute() else REPOSITORY / root).resolve() / "arrays"


def read_list(path, sources):
    """Files of a list, with rtl/ paths taken from SK_RTL_ROOT and bare names beside the list."""
    for line in path.read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if not text:
            continue
        if text.startswith("rtl/"):
            source = rtl_root() / text[len("rtl/") :]
        else:
            source = path.parent / text
        if not source.is_file():
            raise FileNotFoundError(f"{path}: {text} not found")
        if source not in sources:
            sources.append(source)


def collect_sources():
    root = rtl_root()
    sources = [root / "sk_pkg.sv"]
    for name in ("ctx", "elem", "qrd", "score", "ml", "prow", "orw", "done"):
        sources.append(root / "if" / f"sk_{name}_if.sv")
    for name in ("sk_fifo.sv", "sk_delay.sv"):
        sources.append(root / "common" / name)
    sources += [root / "ram" / "sk_ram_1r1w.sv", root / "ram" / "sk_ram_1r1w_macro.sv"]
    sources += sorted((root / "ram" / "sim").glob("*.sv"))
    read_list(root / "arith" / "arith.f", sources)
    for unit in ("score", "softmax", "value"):
        read_list(root / unit / f"{unit}.f", sources)
    for name in ("sk_reset_chk.sv", "sk_handshake_chk.sv", "sk_fifo_chk.sv", "sk_delay_chk.sv"):
        sources.append(root / "checkers" / name)
    read_list(root / "checkers" / "sk_comp_chk.f", sources)
    sources.append(HERE / "sk_arrays_tb.sv")
    return sources


def test_exp2_model():
    """The model gives exact powers for integers and stays within 2^-20."""
    error = exp2_model.self_check()
    log(f"exp2 model: integers exact, worst relative error 2^{np.log2(error):.2f} on the grid")


class PortsOnlyVerilator(cocotb_tools.runner.Verilator):
    """cocotb's Verilator runner without --public-flat-rw.

    Every public signal is kept in the model as written, which made the 512-lane build run
    far slower. arrays_tb.vlt makes public the ports and the few internal signals that the
    tests read.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands


@pytest.fixture(scope="module", params=list(BUILDS))
def build(request):
    name = request.param
    build_dir = build_root() / name
    log(f"building {TOPLEVEL} {name} in {build_dir} (OPT_FAST={OPT_FAST})")
    runner = PortsOnlyVerilator()

    # Pass OPT_FAST on the make command line, because Vtop.mk sets it after the environment
    make_flags = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = f"{make_flags or ''} OPT_FAST={OPT_FAST}".strip()
    try:
        runner.build(
            sources=collect_sources(),
            hdl_toplevel=TOPLEVEL,
            build_dir=build_dir,
            parameters=BUILDS[name],
            build_args=["--assert", "-Wall", str(HERE / "arrays_tb.vlt")],
            timescale=("1ns", "1ps"),
        )
    finally:
        if make_flags is None:
            os.environ.pop("MAKEFLAGS", None)
        else:
            os.environ["MAKEFLAGS"] = make_flags
    return runner, build_dir, name


@pytest.mark.parametrize("testcase", TESTS)
def test_arrays(build, testcase):
    runner, build_dir, name = build
    results = runner.test(
        test_module="test_arrays",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=testcase,
        seed=1,
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / f"{testcase}.xml"),
        extra_env={f"SK_ARRAYS_{key}": str(value) for key, value in BUILDS[name].items()},
    )
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} cocotb tests failed"
