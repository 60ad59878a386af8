"""Host model: registers, rings, block tables and job buffers."""

import logging
import random
import struct
from dataclasses import dataclass, field
from enum import IntEnum

import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles

from .coverage import BINS

BF16 = np.dtype(ml_dtypes.bfloat16)
E4M3 = np.dtype(ml_dtypes.float8_e4m3fn)
LINE_BYTES = 64
DESCRIPTOR_BYTES = 64
RECORD_BYTES = 32
ENTRY_BYTES = 8
MAX_ROWS = 64
MAX_NEW_ROWS = 16
E4M3_MAX = 448.0
E4M3_NAN = 0x7F

# Global registers
REG_ID = 0x000
REG_PARAMS = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_KV_BASE_LO = 0x010
REG_KV_BASE_HI = 0x014
REG_FRAME_SHIFT = 0x018
REG_IRQ_STATUS = 0x020
REG_IRQ_ENABLE = 0x024
REG_ERR_INFO = 0x028
REG_ERR_TAG = 0x02C
REG_ERR_SLOT = 0x030
ID_VALUE = 0x534B5041
CTRL_ENABLE = 1 << 0
STATUS_IDLE = 1 << 0
IRQ_COMPLETION = 1 << 0
IRQ_ERROR = 1 << 1
IRQ_DRAINED_SHIFT = 4

# Descriptor rings
RING_COUNT = 4
RING_BLOCK = 0x100
RING_STRIDE = 0x20
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_SIZE = 0x08
RING_HEAD = 0x0C
RING_TAIL = 0x10
RING_WEIGHT = 0x14
RING_CTRL = 0x18
RING_STATUS = 0x1C
RING_CTRL_PAUSE = 1 << 0
RING_CTRL_DRAIN = 1 << 1
RING_CTRL_ABORT = 1 << 2
RING_STATUS_PAUSED = 1 << 0
RING_STATUS_DRAINING = 1 << 1
RING_STATUS_ABORTING = 1 << 2
RING_STATUS_EMPTY = 1 << 3

# Completion ring
REG_CRING_BASE_LO = 0x200
REG_CRING_BASE_HI = 0x204
REG_CRING_SIZE = 0x208
REG_CRING_HEAD = 0x20C
REG_CRING_TAIL = 0x210

# Counters
REG_CYCLES = 0x300
REG_R0_BEATS = 0x304
REG_R1_BEATS = 0x308
REG_W_BEATS = 0x30C
REG_JOBS_DONE = 0x310
REG_JOBS_FAILED = 0x314
REG_BTC_HITS = 0x318
REG_BTC_MISSES = 0x31C
REG_FENCE_LAST = 0x320
REG_FENCE_MAX = 0x324
REG_RECORDS_LOST = 0x328
REG_COUNTER_CLEAR = 0x33C

# Configuration slots
SLOT_COUNT = 8
SLOT_BLOCK = 0x400
SLOT_STRIDE = 0x40
SLOT_CFG = 0x00
SLOT_WINDOW = 0x04
SLOT_SCORE_SCALE = 0x08
SLOT_K_SCALE = 0x0C
SLOT_V_SCALE = 0x10
SLOT_K_INV_SCALE = 0x14
SLOT_V_INV_SCALE = 0x18
SLOT_COMMIT = 0x1C
SLOT_GENERATION = 0x20

HEAD_DIM_CODES = {64: 0, 128: 1, 256: 2}
PAGE_CODES = {16: 0, 32: 1, 64: 2}


def ring_register(queue, offset):
    return RING_BLOCK + RING_STRIDE * queue + offset


def slot_register(slot, offset):
    return SLOT_BLOCK + SLOT_STRIDE * slot + offset


class Opcode(IntEnum):
    ATTENTION = 1
    COPY = 2
    COMPRESS = 3
    INVALIDATE_SEQUENCE = 4
    INVALIDATE_ALL = 5


class Status(IntEnum):
    SUCCESS = 0
    ABORTED = 1
    STALE_SLOT = 2
    BAD_DESCRIPTOR = 3
    INVALID_TRANSLATION = 4
    FORMAT_MISMATCH = 5
    DECODE_ERROR = 6
    BUS_ERROR = 7
    RECORD_LOST = 8


class PageFormat(IntEnum):
    BF16 = 0
    FP8 = 1
    COMPRESSED = 2


# Number formats


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def to_bf16_bits(values):
    """Round to BF16 (nearest-even) and return the 16-bit patterns."""
    return np.asarray(values, dtype=np.float32).astype(BF16).view(np.uint16)


def bf16_bits_to_f64(bits):
    return np.asarray(bits, dtype=np.uint16).view(BF16).astype(np.float64)


def e4m3_bits_to_f64(bits):
    return np.asarray(bits, dtype=np.uint8).view(E4M3).astype(np.float64)


def to_e4m3_bits(values):
    """Round to E4M3 (nearest-even), saturating to 448 and storing NaN as 0x7F."""
    values = np.asarray(values, dtype=np.float32)
    nan = np.isnan(values)
    bits = np.clip(np.where(nan, 0, values), -E4M3_MAX, E4M3_MAX).astype(E4M3).view(np.uint8)
    return np.where(nan, np.uint8(E4M3_NAN), bits).astype(np.uint8)


def quantize_rows(bf16_bits, inv_scale):
    """Stored form of rows appended by an FP8 job: e4m3(fp32(v) * inv_scale)."""
    values = bf16_bits_to_f64(bf16_bits).astype(np.float32) * np.float32(inv_scale)
    return to_e4m3_bits(values)


# Descriptors and records


def _pack_words(words):
    raw = bytearray(DESCRIPTOR_BYTES)
    for index, word in words.items():
        raw[4 * index : 4 * index + 4] = (word & 0xFFFFFFFF).to_bytes(4, "little")
    return bytes(raw)


def _split64(value):
    return value & 0xFFFFFFFF, value >> 32


@dataclass
class AttentionDescriptor:
    tag: int
    slot: int
    generation: int
    sequence: int
    layer: int
    kv_head: int
    qtok: int
    start: int
    end: int
    qpos0: int
    q_addr: int
    out_addr: int
    lse_addr: int
    bt_addr: int
    new_rows: int = 0
    new_addr: int = 0
    opcode: int = Opcode.ATTENTION

    def encode(self):
        words = {
            0: (self.opcode & 0xFF) | ((self.slot & 0x7) << 8) | ((self.generation & 0xFFFF) << 16),
            1: (self.tag & 0xFFFF) | ((self.sequence & 0xFFFF) << 16),
            2: (self.layer & 0xFF) | ((self.kv_head & 0xFF) << 8) | ((self.qtok & 0x1F) << 16) | ((self.new_rows & 0x1F) << 24),
            3: self.start,
            4: self.end,
            5: self.qpos0,
        }
        for index, address in ((6, self.q_addr), (8, self.out_addr), (10, self.lse_addr), (12, self.bt_addr), (14, self.new_addr)):
            words[index], words[index + 1] = _split64(address)
        return _pack_words(words)


@dataclass
class CopyDescriptor:
    tag: int
    src_page: int
    dst_page: int
    k_lines: int
    v_lines: int

    def encode(self):
        lines = (self.k_lines & 0xFFF) | ((self.v_lines & 0xFFF) << 16)
        return _pack_words({0: Opcode.COPY, 1: self.tag & 0xFFFF, 3: self.src_page, 4: self.dst_page, 5: lines})


@dataclass
class CompressDescriptor:
    tag: int
    slot: int
    generation: int
    src_page: int
    dst_page: int

    def encode(self):
        word0 = Opcode.COMPRESS | ((self.slot & 0x7) << 8) | ((self.generation & 0xFFFF) << 16)
        return _pack_words({0: word0, 1: self.tag & 0xFFFF, 3: self.src_page, 4: self.dst_page})


@dataclass
class InvalidateDescriptor:
    tag: int
    sequence: int | None = None

    def encode(self):
        if self.sequence is None:
            return _pack_words({0: Opcode.INVALIDATE_ALL, 1: self.tag & 0xFFFF})
        return _pack_words({0: Opcode.INVALIDATE_SEQUENCE, 1: (self.tag & 0xFFFF) | ((self.sequence & 0xFFFF) << 16)})


@dataclass
class RawDescriptor:
    """Any 64 bytes, for bad-descriptor tests."""

    data: bytes
    tag: int = 0

    def encode(self):
        return bytes(self.data).ljust(DESCRIPTOR_BYTES, b"\0")[:DESCRIPTOR_BYTES]


@dataclass
class CompletionRecord:
    tag: int
    status: int
    queue: int
    ring_index: int
    cycles: int
    result_format: int
    k_lines: int
    v_lines: int
    masked_rows: int
    reserved: int
    slot_index: int = -1
    write_failed: bool = False

    @classmethod
    def decode(cls, raw, slot_index=-1):
        words = struct.unpack("<8I", raw[:RECORD_BYTES])
        return cls(
            tag=words[0] & 0xFFFF,
            status=(words[0] >> 16) & 0xFF,
            queue=(words[0] >> 24) & 0x3,
            ring_index=words[1] & 0xFFFF,
            cycles=words[2],
            result_format=words[3] & 0x3,
            k_lines=(words[3] >> 4) & 0xFFF,
            v_lines=(words[3] >> 16) & 0xFFF,
            masked_rows=words[4] | (words[5] << 32),
            reserved=words[6] | (words[7] << 32),
            slot_index=slot_index,
        )

    @property
    def status_name(self):
        try:
            return Status(self.status).name
        except ValueError:
            return f"UNKNOWN_{self.status}"

    def __str__(self):
        return f"record q{self.queue}[{self.ring_index}] tag={self.tag} {self.status_name} cycles={self.cycles} masked=0x{self.masked_rows:x}"


# Slot configuration


@dataclass
class SlotConfig:
    head_dim: int = 128
    group: int = 1
    page: int = 16
    fp8: bool = False
    causal: bool = False
    window: int = 0
    softmax_scale: float | None = None
    k_scale: float = 1.0
    v_scale: float = 1.0
    k_inv_scale: float | None = None
    v_inv_scale: float | None = None
    cfg_override: int | None = None

    @property
    def score_scale(self):
        """FP32 SCORE_SCALE: softmax scale (1/sqrt(D) unless given) times log2(e)."""
        scale = self.softmax_scale if self.softmax_scale is not None else 1.0 / np.sqrt(self.head_dim)
        return float(np.float32(scale * np.log2(np.e)))

    @property
    def natural_scale(self):
        """The softmax scale that SCORE_SCALE stands for, as the FP64 reference uses it."""
        return float(np.float32(self.score_scale)) / np.log2(np.e)

    def cfg_word(self):
        if self.cfg_override is not None:
            return self.cfg_override
        return (
            HEAD_DIM_CODES[self.head_dim]
            | ((self.group - 1) << 4)
            | (PAGE_CODES[self.page] << 8)
            | (int(self.fp8) << 12)
            | (int(self.causal) << 16)
        )

    def registers(self):
        k_inv = self.k_inv_scale if self.k_inv_scale is not None else 1.0 / self.k_scale
        v_inv = self.v_inv_scale if self.v_inv_scale is not None else 1.0 / self.v_scale
        return {
            SLOT_CFG: self.cfg_word(),
            SLOT_WINDOW: self.window,
            SLOT_SCORE_SCALE: f32_bits(self.score_scale),
            SLOT_K_SCALE: f32_bits(self.k_scale),
            SLOT_V_SCALE: f32_bits(self.v_scale),
            SLOT_K_INV_SCALE: f32_bits(k_inv),
            SLOT_V_INV_SCALE: f32_bits(v_inv),
        }

    @property
    def format(self):
        return PageFormat.FP8 if self.fp8 else PageFormat.BF16

    def plane_bytes(self):
        return self.page * self.head_dim * (1 if self.fp8 else 2)


# Memory allocation


class BufferAllocator:
    """Bump allocator for rings, tables and job buffers."""

    def __init__(self, base, size):
        self.base = base
        self.limit = base + size
        self.next = base

    def alloc(self, size, align=LINE_BYTES):
        address = (self.next + align - 1) & ~(align - 1)
        if address + size > self.limit:
            raise MemoryError(f"buffer region 0x{self.base:x} full")
        self.next = address + size
        return address


class PageAllocator:
    """Physical frames at kv_base + (index << frame_shift), handed out in a seeded random order."""

    def __init__(self, kv_base, frame_shift, frame_count, seed=1):
        if kv_base & (LINE_BYTES - 1):
            raise ValueError("kv_base must be 64-byte aligned")
        self.kv_base = kv_base
        self.frame_shift = frame_shift
        self.frame_count = frame_count
        self.free_frames = list(range(frame_count))
        random.Random(f"{seed}:frames").shuffle(self.free_frames)

    def alloc(self):
        if not self.free_frames:
            raise MemoryError("no free frame")
        return self.free_frames.pop()

    def free(self, index):
        self.free_frames.append(index)

    def frame_address(self, index):
        return self.kv_base + (index << self.frame_shift)

    def plane_address(self, index, plane):
        """Plane 0 is K at the frame start, plane 1 is V at half the frame."""
        return self.frame_address(index) + plane * (1 << (self.frame_shift - 1))


def frame_shift_for(configs):
    """Smallest frame shift whose half frame holds a raw plane of every config, at least the reset value 13."""
    largest = max(config.page * config.head_dim * 2 for config in configs)
    shift = 13
    while (1 << (shift - 1)) < largest:
        shift += 1
    return shift


# Sequences and block tables


@dataclass
class BlockEntry:
    valid: bool
    page: int
    format: int
    k_lines: int = 0
    v_lines: int = 0

    def encode(self):
        return (
            int(self.valid)
            | ((self.format & 0x3) << 1)
            | ((self.page & 0xFFFFFFFF) << 8)
            | ((self.k_lines & 0xFFF) << 40)
            | ((self.v_lines & 0xFFF) << 52)
        )


@dataclass
class KvSequence:
    """K and V rows of one sequence, layer and KV head, their pages and their block table."""

    sequence: int
    layer: int
    kv_head: int
    config: SlotConfig
    bt_addr: int
    max_blocks: int
    k_bits: np.ndarray = None
    v_bits: np.ndarray = None
    entries: list = field(default_factory=list)

    def __post_init__(self):
        dtype = np.uint8 if self.config.fp8 else np.uint16
        if self.k_bits is None:
            self.k_bits = np.zeros((0, self.config.head_dim), dtype=dtype)
            self.v_bits = np.zeros((0, self.config.head_dim), dtype=dtype)

    @property
    def length(self):
        return self.k_bits.shape[0]

    @property
    def page(self):
        return self.config.page

    def block_of(self, position):
        return position // self.config.page

    def k_values(self):
        """K as float64 with the K scale applied."""
        if self.config.fp8:
            return e4m3_bits_to_f64(self.k_bits) * self.config.k_scale
        return bf16_bits_to_f64(self.k_bits)

    def v_values(self):
        if self.config.fp8:
            return e4m3_bits_to_f64(self.v_bits) * self.config.v_scale
        return bf16_bits_to_f64(self.v_bits)

    def element_bytes(self):
        return 1 if self.config.fp8 else 2

    def row_address(self, pages, position, plane):
        entry = self.entries[self.block_of(position)]
        offset = (position % self.config.page) * self.config.head_dim * self.element_bytes()
        return pages.plane_address(entry.page, plane) + offset


class Host:
    """Drives sk_top the way the driver would: rings, doorbells, slots, block tables and completions."""

    def __init__(self, env, buffer_base=0x1000_0000, buffer_size=0x1000_0000, kv_base=0x4000_0000, frame_shift=13, frame_count=4096, seed=None):
        self.env = env
        self.apb = env.apb
        self.memory = env.memory
        self.seed = env.seed if seed is None else seed
        self.log = logging.getLogger("sk_tb.host")
        self.log.setLevel(logging.INFO)
        self.buffers = BufferAllocator(buffer_base, buffer_size)
        self.pages = PageAllocator(kv_base, frame_shift, frame_count, self.seed)
        self.rings = [None] * RING_COUNT
        self.ring_size = [0] * RING_COUNT
        self.tails = [0] * RING_COUNT
        self.heads = [0] * RING_COUNT
        self.cring_base = 0
        self.cring_size = 0
        self.cring_head = 0
        self.generations = [0] * SLOT_COUNT
        self.slots = [None] * SLOT_COUNT
        self.records = []
        self.pending = {}
        self.next_tag = 1
        self.irq_seen = 0
        self.record_budget = None

    # Setup

    async def setup(self, ring_log2=4, cring_log2=6, enable=True, irq_enable=IRQ_COMPLETION | IRQ_ERROR | (0xF << IRQ_DRAINED_SHIFT)):
        """Program frame base, rings and completion ring, then enable the engine."""
        ident = await self.apb.read(REG_ID)
        if ident != ID_VALUE:
            raise AssertionError(f"ID reads 0x{ident:08x}, expected 0x{ID_VALUE:08x}")
        await self.apb.write(REG_KV_BASE_LO, self.pages.kv_base & 0xFFFFFFFF)
        await self.apb.write(REG_KV_BASE_HI, self.pages.kv_base >> 32)
        await self.apb.write(REG_FRAME_SHIFT, self.pages.frame_shift)
        for queue in range(RING_COUNT):
            await self.setup_ring(queue, ring_log2)
        self.cring_size = 1 << cring_log2
        self.cring_base = self.buffers.alloc(self.cring_size * RECORD_BYTES)
        self.cring_head = 0
        await self.apb.write(REG_CRING_BASE_LO, self.cring_base & 0xFFFFFFFF)
        await self.apb.write(REG_CRING_BASE_HI, self.cring_base >> 32)
        await self.apb.write(REG_CRING_SIZE, cring_log2)
        await self.apb.write(REG_CRING_HEAD, 0)
        await self.apb.write(REG_IRQ_ENABLE, irq_enable)
        if enable:
            await self.apb.write(REG_CTRL, CTRL_ENABLE)
        self.log.info(
            "host set up: kv_base 0x%x, frame shift %d, completion ring 0x%x x %d",
            self.pages.kv_base,
            self.pages.frame_shift,
            self.cring_base,
            self.cring_size,
        )

    async def setup_ring(self, queue, size_log2, weight=1):
        size = 1 << size_log2
        base = self.buffers.alloc(size * DESCRIPTOR_BYTES)
        self.rings[queue] = base
        self.ring_size[queue] = size
        self.tails[queue] = 0
        self.heads[queue] = 0
        await self.apb.write(ring_register(queue, RING_BASE_LO), base & 0xFFFFFFFF)
        await self.apb.write(ring_register(queue, RING_BASE_HI), base >> 32)
        await self.apb.write(ring_register(queue, RING_SIZE), size_log2)
        await self.apb.write(ring_register(queue, RING_WEIGHT), weight)

    async def program_slot(self, slot, config, commit=True):
        """Write the shadow registers and commit; return the new generation."""
        for offset, value in config.registers().items():
            await self.apb.write(slot_register(slot, offset), value)
        self.slots[slot] = config
        if commit:
            BINS.slot_commit(self, slot)
            await self.apb.write(slot_register(slot, SLOT_COMMIT), 1)
            self.generations[slot] = await self.apb.read(slot_register(slot, SLOT_GENERATION))
        return self.generations[slot]

    # Sequences and pages

    def new_sequence(self, sequence, config, layer=0, kv_head=0, max_tokens=4096):
        max_blocks = -(-max_tokens // config.page)
        bt_addr = self.buffers.alloc(max_blocks * ENTRY_BYTES)
        self.memory.write(bt_addr, bytes(max_blocks * ENTRY_BYTES))
        return KvSequence(sequence, layer, kv_head, config, bt_addr, max_blocks)

    def write_entry(self, seq, block):
        self.memory.write_u64(seq.bt_addr + ENTRY_BYTES * block, seq.entries[block].encode())

    def allocate_block(self, seq):
        block = len(seq.entries)
        if block >= seq.max_blocks:
            raise MemoryError("block table full")
        seq.entries.append(BlockEntry(True, self.pages.alloc(), seq.config.format))
        self.write_entry(seq, block)
        return block

    def extend(self, seq, k_bits, v_bits):
        """Append rows in host memory, allocating pages as needed (no job involved)."""
        k_bits = np.asarray(k_bits)
        v_bits = np.asarray(v_bits)
        first = seq.length
        seq.k_bits = np.concatenate([seq.k_bits, k_bits.astype(seq.k_bits.dtype)])
        seq.v_bits = np.concatenate([seq.v_bits, v_bits.astype(seq.v_bits.dtype)])
        while len(seq.entries) * seq.page < seq.length:
            self.allocate_block(seq)
        for position in range(first, seq.length):
            for plane, rows in ((0, seq.k_bits), (1, seq.v_bits)):
                self.memory.write(seq.row_address(self.pages, position, plane), rows[position].tobytes())

    def reserve(self, seq, tokens):
        """Make the block-table entries valid for tokens more rows, as a job with new rows needs."""
        while len(seq.entries) * seq.page < seq.length + tokens:
            self.allocate_block(seq)

    def record_append(self, seq, k_bits, v_bits):
        """Take rows appended by a successful job into the host view, in their stored form."""
        if seq.config.fp8:
            k_inv = seq.config.k_inv_scale if seq.config.k_inv_scale is not None else 1.0 / seq.config.k_scale
            v_inv = seq.config.v_inv_scale if seq.config.v_inv_scale is not None else 1.0 / seq.config.v_scale
            k_bits = quantize_rows(k_bits, k_inv)
            v_bits = quantize_rows(v_bits, v_inv)
        seq.k_bits = np.concatenate([seq.k_bits, np.asarray(k_bits).astype(seq.k_bits.dtype)])
        seq.v_bits = np.concatenate([seq.v_bits, np.asarray(v_bits).astype(seq.v_bits.dtype)])

    def fill_random(self, seq, tokens, rng, scale=1.0):
        """Append tokens rows of Gaussian K and V, rounded to the slot format."""
        shape = (tokens, seq.config.head_dim)
        k = rng.standard_normal(shape) * scale
        v = rng.standard_normal(shape) * scale
        if seq.config.fp8:
            self.extend(seq, to_e4m3_bits(k / seq.config.k_scale), to_e4m3_bits(v / seq.config.v_scale))
        else:
            self.extend(seq, to_bf16_bits(k), to_bf16_bits(v))

    def set_compressed(self, seq, block, k_stream, v_stream):
        """Replace one block with compressed planes produced by an encoder."""
        entry = seq.entries[block]
        self.memory.write(self.pages.plane_address(entry.page, 0), k_stream)
        self.memory.write(self.pages.plane_address(entry.page, 1), v_stream)
        entry.format = PageFormat.COMPRESSED
        entry.k_lines = len(k_stream) // LINE_BYTES
        entry.v_lines = len(v_stream) // LINE_BYTES
        self.write_entry(seq, block)

    def read_plane(self, seq, block, plane):
        """Raw plane of one block as stored in memory (BF16 or FP8 bits, tokens x D)."""
        entry = seq.entries[block]
        dtype = np.uint8 if entry.format == PageFormat.FP8 else np.uint16
        return self.memory.read_array(self.pages.plane_address(entry.page, plane), dtype, (seq.page, seq.config.head_dim))

    # Job buffers

    def write_bf16(self, address, bits):
        self.memory.write_array(address, np.asarray(bits, dtype=np.uint16))

    def read_bf16(self, address, shape):
        return self.memory.read_array(address, np.uint16, shape)

    def read_f32(self, address, count):
        return self.memory.read_array(address, np.float32, (count,))

    def attention_job(self, seq, slot, q_bits, start, end, qpos0, new_k_bits=None, new_v_bits=None, tag=None, generation=None):
        """Place Q and new rows in memory and return the descriptor of one attention job."""
        config = self.slots[slot]
        q_bits = np.asarray(q_bits, dtype=np.uint16)
        rows = q_bits.shape[0]
        if rows % config.group:
            raise ValueError(f"{rows} query rows do not fill groups of {config.group}")
        qtok = max(1, rows // config.group)
        head_dim = config.head_dim
        q_addr = self.buffers.alloc(MAX_ROWS * head_dim * 2)
        out_addr = self.buffers.alloc(MAX_ROWS * head_dim * 2)
        lse_addr = self.buffers.alloc(MAX_ROWS * 4)
        self.write_bf16(q_addr, q_bits)
        new_rows = 0
        new_addr = 0
        if new_k_bits is not None:
            new_rows = len(new_k_bits)
            new_addr = self.buffers.alloc(2 * new_rows * head_dim * 2)
            self.write_bf16(new_addr, new_k_bits)
            self.write_bf16(new_addr + new_rows * head_dim * 2, new_v_bits)
        if tag is None:
            tag = self.take_tag()
        return AttentionDescriptor(
            tag=tag,
            slot=slot,
            generation=self.generations[slot] if generation is None else generation,
            sequence=seq.sequence,
            layer=seq.layer,
            kv_head=seq.kv_head,
            qtok=qtok,
            start=start,
            end=end,
            qpos0=qpos0,
            q_addr=q_addr,
            out_addr=out_addr,
            lse_addr=lse_addr,
            bt_addr=seq.bt_addr,
            new_rows=new_rows,
            new_addr=new_addr,
        )

    def job_outputs(self, descriptor, rows, head_dim):
        """Output rows (BF16 bits) and LSE (FP32) of a finished job."""
        return self.read_bf16(descriptor.out_addr, (rows, head_dim)), self.read_f32(descriptor.lse_addr, rows)

    def take_tag(self):
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFFFF or 1
        return tag

    # Rings and doorbells

    def announced(self, queue):
        return (self.tails[queue] - self.heads[queue]) % self.ring_size[queue]

    async def refresh_head(self, queue):
        self.heads[queue] = await self.apb.read(ring_register(queue, RING_HEAD)) & 0xFFFF
        return self.heads[queue]

    def place(self, queue, descriptor):
        """Write a descriptor into the ring without announcing it; return its ring index."""
        if self.announced(queue) >= self.ring_size[queue] - 1:
            raise AssertionError(f"ring {queue} is full")
        index = self.tails[queue]
        self.memory.write(self.rings[queue] + DESCRIPTOR_BYTES * index, descriptor.encode())
        self.tails[queue] = (index + 1) % self.ring_size[queue]
        self.pending[(queue, index)] = descriptor
        BINS.descriptor(self, descriptor)
        return index

    async def doorbell(self, queue):
        await self.apb.write(ring_register(queue, RING_TAIL), self.tails[queue])

    async def submit(self, queue, descriptor, ring_doorbell=True, wait_cycles=20):
        """Wait for room, place the descriptor and write the doorbell; return its ring index."""
        while self.announced(queue) >= self.ring_size[queue] - 1:
            await self.refresh_head(queue)
            if self.announced(queue) >= self.ring_size[queue] - 1:
                await self.service()
                await ClockCycles(self.env.dut.clk, wait_cycles)
        index = self.place(queue, descriptor)
        if ring_doorbell:
            await self.doorbell(queue)
        return index

    async def set_ring_control(self, queue, value):
        await self.apb.write(ring_register(queue, RING_CTRL), value)

    async def ring_status(self, queue):
        return await self.apb.read(ring_register(queue, RING_STATUS))

    # Completions and interrupts

    async def collect(self):
        """Read every new completion record, move CRING_HEAD on, and return the records."""
        tail = await self.apb.read(REG_CRING_TAIL) & 0xFFFF
        found = []
        while self.cring_head != tail and self.record_budget != 0:
            if self.record_budget is not None:
                self.record_budget -= 1

            # Take a record whose write failed from the W beat the engine sent
            address = self.cring_base + RECORD_BYTES * self.cring_head
            failed = self.env.mem.failed_writes.pop(address, None)
            raw = failed.data if failed is not None else self.memory.read(address, RECORD_BYTES)
            record = CompletionRecord.decode(raw, self.cring_head)
            record.write_failed = failed is not None
            found.append(record)
            BINS.record(record)
            self.pending.pop((record.queue, record.ring_index), None)
            self.cring_head = (self.cring_head + 1) % self.cring_size
        if found:
            await self.apb.write(REG_CRING_HEAD, self.cring_head)
            for record in found:
                self.log.info("%s", record)
        self.records.extend(found)
        return found

    async def service(self):
        """Acknowledge pending interrupt bits, then collect records; return (status bits, records)."""
        status = await self.apb.read(REG_IRQ_STATUS)
        if status:
            await self.apb.write(REG_IRQ_STATUS, status)
            self.irq_seen |= status
        return status, await self.collect()

    async def wait_records(self, count, timeout_cycles=200_000):
        """Service interrupts until count more records have arrived; return them."""
        start = len(self.records)
        deadline = self.env.cycle + timeout_cycles
        while len(self.records) - start < count:
            remaining = deadline - self.env.cycle
            if remaining <= 0:
                raise AssertionError(f"{len(self.records) - start} of {count} records after {timeout_cycles} cycles ({self.env.describe()})")
            try:
                await self.env.wait_irq(min(remaining, 20_000))
            except AssertionError:
                pass
            await self.service()
        return self.records[start:]

    async def wait_idle(self, timeout_cycles=100_000):
        await self.apb.poll(REG_STATUS, STATUS_IDLE, STATUS_IDLE, timeout_cycles)

    async def counters(self):
        names = ("CYCLES", "R0_BEATS", "R1_BEATS", "W_BEATS", "JOBS_DONE", "JOBS_FAILED", "BTC_HITS", "BTC_MISSES", "FENCE_LAST", "FENCE_MAX")
        return {name: await self.apb.read(REG_CYCLES + 4 * index) for index, name in enumerate(names)}
