"""Memory structures and codes."""

from dataclasses import dataclass, field
from enum import IntEnum

LINE_BYTES = 64
DESCRIPTOR_BYTES = 64
RECORD_BYTES = 32
ENTRY_BYTES = 8
ENTRIES_PER_LINE = LINE_BYTES // ENTRY_BYTES
MAX_ROWS = 64
MAX_QUERY_TOKENS = 16
MAX_NEW_ROWS = 16
RING_COUNT = 4
SLOT_COUNT = 8
ADDRESS_MASK = (1 << 64) - 1
POSITION_MASK = (1 << 32) - 1

HEAD_DIMS = {0: 64, 1: 128, 2: 256}
PAGE_TOKENS = {0: 16, 1: 32, 2: 64}
HEAD_DIM_CODES = {value: code for code, value in HEAD_DIMS.items()}
PAGE_CODES = {value: code for code, value in PAGE_TOKENS.items()}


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
    RESERVED = 3


def status_name(code):
    try:
        return Status(code).name.lower()
    except ValueError:
        return f"status {code}"


def field_bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


def words_of(raw, count):
    raw = bytes(raw)
    return [int.from_bytes(raw[4 * n : 4 * n + 4], "little") for n in range(count)]


def pack_words(words, total):
    out = bytearray(4 * total)
    for index, word in enumerate(words):
        out[4 * index : 4 * index + 4] = (word & 0xFFFFFFFF).to_bytes(4, "little")
    return bytes(out)


def split64(value):
    return value & 0xFFFFFFFF, (value >> 32) & 0xFFFFFFFF


# Descriptors


@dataclass
class Descriptor:
    """Fields of a 64-byte descriptor that every command has."""

    opcode: int
    tag: int = 0
    raw: bytes = b""

    @staticmethod
    def decode(raw):
        words = words_of(raw, 16)
        opcode = field_bits(words[0], 7, 0)
        tag = field_bits(words[1], 15, 0)
        if opcode == Opcode.ATTENTION:
            return AttentionDescriptor(
                opcode=opcode,
                tag=tag,
                raw=bytes(raw),
                slot=field_bits(words[0], 10, 8),
                generation=field_bits(words[0], 31, 16),
                sequence=field_bits(words[1], 31, 16),
                layer=field_bits(words[2], 7, 0),
                kv_head=field_bits(words[2], 15, 8),
                qtok=field_bits(words[2], 20, 16),
                new_rows=field_bits(words[2], 28, 24),
                start=words[3],
                end=words[4],
                qpos0=words[5],
                q_addr=words[6] | words[7] << 32,
                out_addr=words[8] | words[9] << 32,
                lse_addr=words[10] | words[11] << 32,
                bt_addr=words[12] | words[13] << 32,
                new_addr=words[14] | words[15] << 32,
            )
        if opcode in (Opcode.COPY, Opcode.COMPRESS):
            return CopyDescriptor(
                opcode=opcode,
                tag=tag,
                raw=bytes(raw),
                slot=field_bits(words[0], 10, 8),
                generation=field_bits(words[0], 31, 16),
                src_page=words[3],
                dst_page=words[4],
                k_lines=field_bits(words[5], 11, 0),
                v_lines=field_bits(words[5], 27, 16),
            )
        if opcode in (Opcode.INVALIDATE_SEQUENCE, Opcode.INVALIDATE_ALL):
            return InvalidateDescriptor(opcode=opcode, tag=tag, raw=bytes(raw), sequence=field_bits(words[1], 31, 16))
        return Descriptor(opcode=opcode, tag=tag, raw=bytes(raw))

    def encode(self):
        return bytes(self.raw) if self.raw else pack_words([self.opcode & 0xFF, self.tag & 0xFFFF], 16)


@dataclass
class AttentionDescriptor(Descriptor):
    opcode: int = Opcode.ATTENTION
    slot: int = 0
    generation: int = 0
    sequence: int = 0
    layer: int = 0
    kv_head: int = 0
    qtok: int = 1
    new_rows: int = 0
    start: int = 0
    end: int = 0
    qpos0: int = 0
    q_addr: int = 0
    out_addr: int = 0
    lse_addr: int = 0
    bt_addr: int = 0
    new_addr: int = 0

    def encode(self):
        words = [
            (self.opcode & 0xFF) | (self.slot & 0x7) << 8 | (self.generation & 0xFFFF) << 16,
            (self.tag & 0xFFFF) | (self.sequence & 0xFFFF) << 16,
            (self.layer & 0xFF) | (self.kv_head & 0xFF) << 8 | (self.qtok & 0x1F) << 16 | (self.new_rows & 0x1F) << 24,
            self.start & POSITION_MASK,
            self.end & POSITION_MASK,
            self.qpos0 & POSITION_MASK,
        ]
        for address in (self.q_addr, self.out_addr, self.lse_addr, self.bt_addr, self.new_addr):
            words.extend(split64(address))
        return pack_words(words, 16)

    @property
    def context_key(self):
        return (self.sequence, self.layer, self.kv_head)


@dataclass
class CopyDescriptor(Descriptor):
    opcode: int = Opcode.COPY
    slot: int = 0
    generation: int = 0
    src_page: int = 0
    dst_page: int = 0
    k_lines: int = 0
    v_lines: int = 0

    def encode(self):
        words = [
            (self.opcode & 0xFF) | (self.slot & 0x7) << 8 | (self.generation & 0xFFFF) << 16,
            self.tag & 0xFFFF,
            0,
            self.src_page & POSITION_MASK,
            self.dst_page & POSITION_MASK,
            (self.k_lines & 0xFFF) | (self.v_lines & 0xFFF) << 16,
        ]
        return pack_words(words, 16)


@dataclass
class InvalidateDescriptor(Descriptor):
    opcode: int = Opcode.INVALIDATE_SEQUENCE
    sequence: int = 0

    def encode(self):
        words = [self.opcode & 0xFF, (self.tag & 0xFFFF) | (self.sequence & 0xFFFF) << 16]
        return pack_words(words, 16)


# Completion record


@dataclass
class Record:
    tag: int = 0
    status: int = 0
    queue: int = 0
    ring_index: int = 0
    cycles: int = 0
    result_format: int = 0
    k_lines: int = 0
    v_lines: int = 0
    masked_rows: int = 0
    reserved: int = 0

    def encode(self):
        words = [
            (self.tag & 0xFFFF) | (self.status & 0xFF) << 16 | (self.queue & 0x3) << 24,
            self.ring_index & 0xFFFF,
            self.cycles & 0xFFFFFFFF,
            (self.result_format & 0x3) | (self.k_lines & 0xFFF) << 4 | (self.v_lines & 0xFFF) << 16,
            *split64(self.masked_rows),
            *split64(self.reserved),
        ]
        return pack_words(words, 8)

    @classmethod
    def decode(cls, raw):
        words = words_of(raw, 8)
        return cls(
            tag=field_bits(words[0], 15, 0),
            status=field_bits(words[0], 23, 16),
            queue=field_bits(words[0], 25, 24),
            ring_index=field_bits(words[1], 15, 0),
            cycles=words[2],
            result_format=field_bits(words[3], 1, 0),
            k_lines=field_bits(words[3], 15, 4),
            v_lines=field_bits(words[3], 27, 16),
            masked_rows=words[4] | words[5] << 32,
            reserved=words[6] | words[7] << 32,
        )

    @property
    def key(self):
        return (self.queue, self.ring_index, self.tag)

    def __str__(self):
        text = f"record q{self.queue}[{self.ring_index}] tag {self.tag} {status_name(self.status)}"
        if self.result_format or self.k_lines or self.v_lines:
            text += f" format {self.result_format} lines {self.k_lines}/{self.v_lines}"
        if self.masked_rows:
            text += f" masked 0x{self.masked_rows:x}"
        return text


# Block-table entry


@dataclass
class BlockEntry:
    valid: bool = False
    format: int = PageFormat.BF16
    page: int = 0
    k_lines: int = 0
    v_lines: int = 0

    @classmethod
    def decode(cls, value):
        return cls(
            valid=bool(value & 1),
            format=field_bits(value, 2, 1),
            page=field_bits(value, 39, 8),
            k_lines=field_bits(value, 51, 40),
            v_lines=field_bits(value, 63, 52),
        )

    def encode(self):
        return (
            int(self.valid)
            | (int(self.format) & 0x3) << 1
            | (self.page & POSITION_MASK) << 8
            | (self.k_lines & 0xFFF) << 40
            | (self.v_lines & 0xFFF) << 52
        )


# Slot configuration


@dataclass
class SlotConfig:
    """Active copy of one configuration slot, as register words."""

    cfg: int = 0x00000001
    window: int = 0
    score_scale: int = 0x3F800000
    k_scale: int = 0x3F800000
    v_scale: int = 0x3F800000
    k_inv_scale: int = 0x3F800000
    v_inv_scale: int = 0x3F800000
    generation: int = 0

    @classmethod
    def make(cls, head_dim=128, group=1, page=16, fp8=False, causal=False, window=0, **scales):
        cfg = HEAD_DIM_CODES[head_dim] | (group - 1) << 4 | PAGE_CODES[page] << 8 | int(fp8) << 12 | int(causal) << 16
        return cls(cfg=cfg, window=window, **scales)

    @property
    def head_dim_code(self):
        return field_bits(self.cfg, 1, 0)

    @property
    def page_code(self):
        return field_bits(self.cfg, 9, 8)

    @property
    def head_dim(self):
        return HEAD_DIMS.get(self.head_dim_code)

    @property
    def page(self):
        return PAGE_TOKENS.get(self.page_code)

    @property
    def group(self):
        return field_bits(self.cfg, 7, 4) + 1

    @property
    def fp8(self):
        return bool(self.cfg >> 12 & 1)

    @property
    def causal(self):
        return bool(self.cfg >> 16 & 1)

    @property
    def kv_format(self):
        return PageFormat.FP8 if self.fp8 else PageFormat.BF16

    def codes_valid(self, max_head_dim):
        return self.head_dim is not None and self.page is not None and self.head_dim <= max_head_dim


@dataclass
class BuildParams:
    lanes: int = 512
    max_head_dim: int = 256
    max_bursts: int = 8
    btc_entries: int = 256

    @property
    def params_word(self):
        return (
            (self.lanes.bit_length() - 1)
            | (self.max_head_dim.bit_length() - 1) << 8
            | (self.max_bursts & 0xF) << 16
            | (self.btc_entries.bit_length() - 1) << 24
        )


DEFAULT_BUILD = BuildParams()
SMALL_BUILD = BuildParams(lanes=64, max_head_dim=64, max_bursts=1, btc_entries=16)


@dataclass
class EngineState:
    """Register state that a job depends on."""

    kv_base: int = 0
    frame_shift: int = 13
    slots: list = field(default_factory=lambda: [SlotConfig() for _ in range(SLOT_COUNT)])
    build: BuildParams = field(default_factory=BuildParams)

    def frame_address(self, page):
        return (self.kv_base + (page << self.frame_shift)) & ADDRESS_MASK

    def plane_address(self, page, plane):
        """Plane 0 is K at the frame, plane 1 is V at half the frame."""
        offset = (1 << self.frame_shift) >> 1 if plane else 0
        return (self.frame_address(page) + offset) & ADDRESS_MASK

    @property
    def half_frame_lines(self):
        return ((1 << self.frame_shift) >> 1) // LINE_BYTES
