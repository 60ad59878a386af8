"""Memory scenes for the model self-tests."""

from dataclasses import dataclass, field

import ml_dtypes
import numpy as np

from sk_model import (
    AttentionDescriptor,
    BlockEntry,
    Engine,
    EngineState,
    PageFormat,
    SlotConfig,
    SparseMemory,
    arith,
    encode_planes,
    formats,
    write_array,
    write_u64,
)

KV_BASE = 0x4000_0000
FRAME_SHIFT = 16
BUFFER_BASE = 0x1000_0000


def bf16_bits(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def f32_word(value):
    return int(formats.f32_bits(value))


@dataclass
class Sequence:
    """Tokens of one sequence as stored (BF16 encodings or E4M3 codes) and its block table."""

    config: SlotConfig
    table: int
    keys: np.ndarray
    values: np.ndarray
    entries: dict = field(default_factory=dict)


class Scene:
    """Sparse memory with frames, block tables and job buffers, and an engine on it."""

    def __init__(self, seed=1, frame_shift=FRAME_SHIFT):
        self.rng = np.random.default_rng(seed)
        self.memory = SparseMemory()
        self.state = EngineState(kv_base=KV_BASE, frame_shift=frame_shift)
        self.engine = Engine(self.memory, self.state)
        self.next_frame = 1
        self.next_buffer = BUFFER_BASE
        self.tag = 0

    def alloc(self, size):
        address = self.next_buffer
        self.next_buffer += -(-size // 4096) * 4096
        return address

    def frame(self):
        self.next_frame += 1
        return self.next_frame - 1

    def configure(self, slot, **options):
        config = SlotConfig.make(**options)
        self.engine.commit(slot, config)
        return self.state.slots[slot]

    def sequence(self, slot, tokens, formats=None, scale=1.0, capacity=None):
        """Fill pages with random data; formats maps a block to its page format."""
        config = self.state.slots[slot]
        page, head_dim = config.page, config.head_dim
        blocks = -(-(capacity or tokens) // page)
        keys = self.rng.standard_normal((blocks * page, head_dim)) * scale
        values = self.rng.standard_normal((blocks * page, head_dim))
        if config.fp8:
            keys = arith.e4m3_quant(bf16_bits(keys), f32_word(1.0 / arith.from_bits(np.uint32(config.k_scale))))
            values = arith.e4m3_quant(bf16_bits(values), f32_word(1.0 / arith.from_bits(np.uint32(config.v_scale))))
        else:
            keys, values = bf16_bits(keys), bf16_bits(values)
        sequence = Sequence(config, self.alloc(8 * max(blocks, 8)), keys, values)
        for block in range(blocks):
            page_format = (formats or {}).get(block, config.kv_format)
            self.store_block(sequence, block, page_format)
        return sequence

    def store_block(self, sequence, block, page_format, frame=None):
        config = sequence.config
        page, head_dim = config.page, config.head_dim
        frame = self.frame() if frame is None else frame
        rows = slice(block * page, (block + 1) * page)
        k_lines = v_lines = 0
        if page_format == PageFormat.COMPRESSED:
            k_stream, v_stream = encode_planes(np.stack([sequence.keys[rows].ravel(), sequence.values[rows].ravel()]))
            self.memory.write(self.state.plane_address(frame, 0), k_stream)
            self.memory.write(self.state.plane_address(frame, 1), v_stream)
            k_lines, v_lines = len(k_stream) // 64, len(v_stream) // 64
        else:
            write_array(self.memory, self.state.plane_address(frame, 0), sequence.keys[rows])
            write_array(self.memory, self.state.plane_address(frame, 1), sequence.values[rows])
        entry = BlockEntry(valid=True, format=page_format, page=frame, k_lines=k_lines, v_lines=v_lines)
        self.set_entry(sequence, block, entry)
        return entry

    def set_entry(self, sequence, block, entry):
        sequence.entries[block] = entry
        write_u64(self.memory, sequence.table + 8 * block, entry.encode())

    def job(self, slot, sequence, qtok, start, end, qpos0, new_rows=0, seq_id=1, generation=None, **fields):
        config = self.state.slots[slot]
        rows = config.group * qtok
        head_dim = config.head_dim or 64
        query = bf16_bits(self.rng.standard_normal((rows, head_dim)))
        q_addr = self.alloc(2 * rows * head_dim)
        write_array(self.memory, q_addr, query)
        new = None
        new_addr = 0
        if new_rows:
            new = bf16_bits(self.rng.standard_normal((2, new_rows, head_dim)))
            new_addr = self.alloc(new.nbytes)
            write_array(self.memory, new_addr, new)
        self.tag += 1
        descriptor = AttentionDescriptor(
            tag=self.tag,
            slot=slot,
            generation=config.generation if generation is None else generation,
            sequence=seq_id,
            qtok=qtok,
            new_rows=new_rows,
            start=start,
            end=end,
            qpos0=qpos0,
            q_addr=q_addr,
            out_addr=self.alloc(2 * rows * head_dim),
            lse_addr=self.alloc(4 * rows),
            bt_addr=sequence.table,
            new_addr=new_addr,
        )
        for name, value in fields.items():
            setattr(descriptor, name, value)
        return descriptor, query, new
