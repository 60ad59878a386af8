"""Job-level engine model."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import attention, codec
from .memory import read_array, read_u64
from .spec import (
    ADDRESS_MASK,
    ENTRIES_PER_LINE,
    ENTRY_BYTES,
    LINE_BYTES,
    MAX_NEW_ROWS,
    MAX_QUERY_TOKENS,
    MAX_ROWS,
    BlockEntry,
    Descriptor,
    EngineState,
    Opcode,
    PageFormat,
    Record,
    SlotConfig,
    Status,
)

RECORD_KEY_FIELDS = ("tag", "status", "queue", "ring_index")
ABORT_WINDOW = 16
RECORD_RESULT_FIELDS = ("result_format", "k_lines", "v_lines", "masked_rows", "reserved")


@dataclass
class Access:
    """A byte range a job reads or writes; certain is False where the engine may skip it."""

    address: int
    length: int
    kind: str
    certain: bool = True

    @property
    def end(self):
        return self.address + self.length


@dataclass
class Write(Access):
    data: bytes = b""


@dataclass
class JobResult:
    """Everything the block writes for one descriptor, except the record's cycles."""

    descriptor: Descriptor
    record: Record
    statuses: frozenset
    care: tuple = RECORD_KEY_FIELDS
    writes: list = field(default_factory=list)
    unspecified: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    out: np.ndarray | None = None
    lse: np.ndarray | None = None
    masked: np.ndarray | None = None
    trace: object = None
    translation_choices: dict = field(default_factory=dict)

    @property
    def key(self):
        return self.record.key

    @property
    def status(self):
        return self.record.status

    def touches(self, start, end):
        """Accesses of the job that overlap [start, end): certain ones first, then possible ones."""
        accesses = [access for access in self.reads + self.writes if access.address < end and start < access.end]
        return [access for access in accesses if access.certain], [access for access in accesses if not access.certain]

    def restated(self, status):
        """The same descriptor completed with another status; whatever it would have written becomes unspecified."""
        record = replace(self.record, status=int(status), result_format=0, k_lines=0, v_lines=0, masked_rows=0)
        unspecified = list(self.unspecified) + [Access(write.address, write.length, write.kind, False) for write in self.writes]
        return JobResult(
            descriptor=self.descriptor,
            record=record,
            statuses=frozenset({int(status)}),
            unspecified=unspecified,
            reads=list(self.reads),
        )

    def check_record(self, record):
        """Differences between an observed record and this expectation."""
        problems = []
        if record.status not in self.statuses:
            names = ", ".join(Status(code).name.lower() for code in sorted(self.statuses))
            problems.append(f"status {record.status}, expected one of {names}")
            return problems
        fields = self.care if record.status == self.record.status else RECORD_KEY_FIELDS
        for name in fields:
            if name == "status":
                continue
            got = getattr(record, name)
            want = getattr(self.record, name)
            if got != want:
                problems.append(f"{name} 0x{got:x}, expected 0x{want:x}")
        return problems


class TranslationTracker:
    """Block-table entries the engine may still hold, per sequence, layer, KV head and block."""

    def __init__(self):
        self.cached = {}

    def note_line(self, key, line_blocks, entries):
        for block, value in zip(line_blocks, entries):
            if value & 1:
                self.cached.setdefault((*key, block), set()).add(value)

    def invalidate_sequence(self, sequence):
        self.cached = {key: value for key, value in self.cached.items() if key[0] != sequence}

    def invalidate_all(self):
        self.cached = {}

    def choices(self, key, block, current):
        """Entries a lookup may be answered with: the current one and any held older one."""
        return self.cached.get((*key, block), set()) | {current}


class Engine:
    """Transaction-level model of the block, one descriptor at a time, in dispatch order.

    memory is any object with read(address, length) and write(address, data).
    The model writes the job's results into it, so that later jobs see appended
    rows and copied pages as the block's own later jobs would.
    """

    def __init__(self, memory, state=None):
        self.memory = memory
        self.state = state if state is not None else EngineState()
        self.translations = TranslationTracker()

    # Register state

    def commit(self, slot, config):
        """Commit a slot configuration; returns the new generation."""
        generation = (self.state.slots[slot].generation + 1) & 0xFFFF
        self.state.slots[slot] = SlotConfig(**{**vars(config), "generation": generation})
        return generation

    def generation(self, slot):
        return self.state.slots[slot].generation

    # Descriptors

    def run_ring_entry(self, ring_base, size_log2, queue, ring_index):
        """Fetch descriptor ring_index of a ring and run it."""
        address = (ring_base + 64 * (ring_index % (1 << size_log2))) & ADDRESS_MASK
        return self.run(self.memory.read(address, 64), queue=queue, ring_index=ring_index)

    def run(self, descriptor, queue=0, ring_index=0, translations=None):
        """Run one descriptor (bytes or a descriptor object) as dispatched.

        translations maps logical blocks to the BlockEntry the job should use
        instead of the table in memory, for outcomes with a held translation.
        """
        if isinstance(descriptor, (bytes, bytearray)):
            descriptor = Descriptor.decode(descriptor)
        record = Record(tag=descriptor.tag, queue=queue, ring_index=ring_index)
        if descriptor.opcode == Opcode.ATTENTION:
            return self._attention(descriptor, record, translations)
        if descriptor.opcode == Opcode.COPY:
            return self._copy(descriptor, record)
        if descriptor.opcode == Opcode.COMPRESS:
            return self._compress(descriptor, record)
        if descriptor.opcode in (Opcode.INVALIDATE_SEQUENCE, Opcode.INVALIDATE_ALL):
            return self._invalidate(descriptor, record)
        return self._finish(descriptor, record, Status.BAD_DESCRIPTOR)

    def aborted(self, descriptor, queue=0, ring_index=0):
        """Result of a descriptor completed aborted without dispatch."""
        if isinstance(descriptor, (bytes, bytearray)):
            descriptor = Descriptor.decode(descriptor)
        record = Record(tag=descriptor.tag, queue=queue, ring_index=ring_index)
        return self._finish(descriptor, record, Status.ABORTED)

    def after_abort(self, result, since_response=None):
        """Outcome of a dispatched job whose ring is aborted.

        since_response is the number of cycles from the last write response of
        the job's outputs, LSE and new rows to the edge that ends the abort's APB
        transfer, or None when a response was still outstanding then. An
        attention job keeps its own result only when that is at least
        ABORT_WINDOW cycles, and inside the window either status may come.
        Commands and descriptors rejected at dispatch keep their result, and a
        job that fails on its own may have failed before the abort or not.
        """
        if result.descriptor.opcode != Opcode.ATTENTION or result.status in (Status.BAD_DESCRIPTOR, Status.STALE_SLOT):
            return result
        if since_response is not None and since_response >= ABORT_WINDOW:
            return result
        either = {int(Status.ABORTED), int(result.status)}
        if since_response is not None:
            return replace(result, statuses=frozenset(either))
        aborted = result.restated(Status.ABORTED)
        if result.status != Status.SUCCESS:
            aborted.statuses = frozenset(either)
        return aborted

    def unreadable(self, queue=0, ring_index=0):
        """Result of a descriptor whose read returned an error."""
        record = Record(tag=0, queue=queue, ring_index=ring_index)
        return self._finish(Descriptor(opcode=0), record, Status.BUS_ERROR)

    def command_failed(self, result):
        """A copy or compress that met an error response: bus error, and its whole destination frame unspecified."""
        failed = result.restated(Status.BUS_ERROR)
        frame = self.state.frame_address(result.descriptor.dst_page)
        failed.unspecified.append(Access(frame, 1 << self.state.frame_shift, "copy", False))
        return failed

    def _finish(self, descriptor, record, status, statuses=None, care=RECORD_KEY_FIELDS, **extra):
        record.status = int(status)
        return JobResult(
            descriptor=descriptor,
            record=record,
            statuses=frozenset(statuses or {int(status)}),
            care=care,
            **extra,
        )

    # Validation

    def validate(self, descriptor):
        """Dispatch checks in their order; the status of the first that fails, or None."""
        opcode = descriptor.opcode
        if opcode not in set(Opcode):
            return Status.BAD_DESCRIPTOR
        if opcode in (Opcode.ATTENTION, Opcode.COMPRESS):
            if descriptor.generation != self.state.slots[descriptor.slot].generation:
                return Status.STALE_SLOT
        if opcode == Opcode.ATTENTION:
            slot = self.state.slots[descriptor.slot]
            rows = slot.group * descriptor.qtok
            new_end = descriptor.qpos0 + descriptor.new_rows
            addresses = (descriptor.q_addr, descriptor.out_addr, descriptor.lse_addr, descriptor.bt_addr, descriptor.new_addr)
            # Check all five addresses, new_addr also when there are no new rows
            if (
                descriptor.qtok == 0
                or descriptor.qtok > MAX_QUERY_TOKENS
                or rows > MAX_ROWS
                or descriptor.start > descriptor.end
                or descriptor.new_rows > MAX_NEW_ROWS
                or (descriptor.new_rows and (descriptor.qpos0 < descriptor.start or new_end > descriptor.end))
                or not slot.codes_valid(self.state.build.max_head_dim)
                or any(address % LINE_BYTES for address in addresses)
            ):
                return Status.BAD_DESCRIPTOR
        if opcode == Opcode.COPY:
            limit = self.state.half_frame_lines
            if descriptor.k_lines > limit or descriptor.v_lines > limit:
                return Status.BAD_DESCRIPTOR
        if opcode == Opcode.COMPRESS:
            if not self.state.slots[descriptor.slot].codes_valid(self.state.build.max_head_dim):
                return Status.BAD_DESCRIPTOR
        return None

    # Attention

    def lookup(self, descriptor, block, translations=None):
        """Block-table entry of one logical block, noting the line it came from."""
        if translations is not None and block in translations:
            return translations[block]
        line_first = block - block % ENTRIES_PER_LINE
        line_address = (descriptor.bt_addr + ENTRY_BYTES * line_first) & ADDRESS_MASK
        line = self.memory.read(line_address, LINE_BYTES)
        values = [int.from_bytes(line[8 * n : 8 * n + 8], "little") for n in range(ENTRIES_PER_LINE)]
        self.translations.note_line(descriptor.context_key, range(line_first, line_first + ENTRIES_PER_LINE), values)
        return BlockEntry.decode(values[block - line_first])

    def translation_choices(self, descriptor, blocks):
        """Blocks for which the engine may still use an entry other than the one in memory."""
        choices = {}
        for block in blocks:
            current = read_u64(self.memory, (descriptor.bt_addr + ENTRY_BYTES * block) & ADDRESS_MASK)
            options = self.translations.choices(descriptor.context_key, block, current)
            if len(options) > 1:
                choices[block] = sorted(options)
        return choices

    def _attention(self, descriptor, record, translations=None):
        status = self.validate(descriptor)
        if status is not None:
            return self._finish(descriptor, record, status)

        slot = self.state.slots[descriptor.slot]
        head_dim = slot.head_dim
        page = slot.page
        rows = slot.group * descriptor.qtok
        blocks = []
        if descriptor.start < descriptor.end:
            blocks = list(range(descriptor.start // page, (descriptor.end - 1) // page + 1))
        append_positions = [descriptor.qpos0 + index for index in range(descriptor.new_rows)]
        append_blocks = {position // page for position in append_positions}
        out_bytes = 2 * rows * head_dim
        reads = [Access(descriptor.q_addr, out_bytes, "query")]
        if descriptor.new_rows:
            reads.append(Access(descriptor.new_addr, 4 * descriptor.new_rows * head_dim, "new rows"))

        # Translate every block of the range
        failures = []
        entries = {}
        ambiguous = self.translation_choices(descriptor, blocks)
        for block in blocks:
            entry = self.lookup(descriptor, block, translations)
            entries[block] = entry
            reads.append(Access((descriptor.bt_addr + ENTRY_BYTES * block) & ~(LINE_BYTES - 1), LINE_BYTES, "block table", False))
            if not entry.valid:
                failures.append((block, Status.INVALID_TRANSLATION))
                continue
            suits = entry.format == PageFormat.FP8 if slot.fp8 else entry.format in (PageFormat.BF16, PageFormat.COMPRESSED)
            if block in append_blocks and entry.format == PageFormat.COMPRESSED:
                suits = False
            if not suits:
                failures.append((block, Status.FORMAT_MISMATCH))

        # Decode compressed planes, all of the job in one batch
        compressed = [
            block
            for block in blocks
            if entries[block].valid and entries[block].format == PageFormat.COMPRESSED and (block, Status.FORMAT_MISMATCH) not in failures
        ]
        planes = self._decode_blocks([entries[block] for block in compressed], page * head_dim, reads)
        for block, (decoded, error) in zip(compressed, planes):
            if error:
                failures.append((block, Status.DECODE_ERROR))
        planes = dict(zip(compressed, (decoded for decoded, _ in planes)))

        unspecified = [
            Access(descriptor.out_addr, out_bytes, "output", False),
            Access(descriptor.lse_addr, 4 * rows, "lse", False),
        ]
        # Fail with any status found; only the key fields of the record are specified then
        if failures:
            failures.sort()
            element_bytes = 1 if slot.fp8 else 2
            for position in append_positions:
                entry = entries.get(position // page)
                if entry is not None and entry.valid:
                    for plane in (0, 1):
                        address = self.state.plane_address(entry.page, plane) + (position % page) * head_dim * element_bytes
                        unspecified.append(Access(address, head_dim * element_bytes, "append", False))
            return self._finish(
                descriptor,
                record,
                failures[0][1],
                statuses={int(code) for _, code in failures},
                unspecified=unspecified,
                reads=reads,
            )

        # Append new rows through the block table
        writes = []
        if descriptor.new_rows:
            writes += self._append(descriptor, slot, entries, append_positions)

        # Gather K and V of the range in token order
        element_bytes = 1 if slot.fp8 else 2
        keys = []
        values = []
        for block in blocks:
            entry = entries[block]
            if entry.format == PageFormat.COMPRESSED:
                k_plane, v_plane = planes[block]
            else:
                dtype = np.uint8 if slot.fp8 else np.dtype("<u2")
                k_address = self.state.plane_address(entry.page, 0)
                v_address = self.state.plane_address(entry.page, 1)
                k_plane = read_array(self.memory, k_address, dtype, (page * head_dim,))
                v_plane = read_array(self.memory, v_address, dtype, (page * head_dim,))
                first = max(descriptor.start, block * page) - block * page
                last = min(descriptor.end, (block + 1) * page) - block * page
                for address in (k_address, v_address):
                    reads.append(Access(address, element_bytes * page * head_dim, "kv", False))
                    if last > first:
                        reads.append(Access(address + element_bytes * first * head_dim, element_bytes * (last - first) * head_dim, "kv"))
            keys.append(k_plane.reshape(page, head_dim))
            values.append(v_plane.reshape(page, head_dim))
        if blocks:
            keys = np.concatenate(keys)
            values = np.concatenate(values)
            positions = np.arange(blocks[0] * page, (blocks[-1] + 1) * page, dtype=np.int64)
        else:
            dtype = np.uint8 if slot.fp8 else np.uint16
            keys = np.zeros((0, head_dim), dtype=dtype)
            values = np.zeros((0, head_dim), dtype=dtype)
            positions = np.zeros(0, dtype=np.int64)

        # Compute
        query = read_array(self.memory, descriptor.q_addr, "<u2", (rows, head_dim)).astype(np.uint16)
        job = attention.AttentionJob(
            group=slot.group,
            qtok=descriptor.qtok,
            start=descriptor.start,
            end=descriptor.end,
            qpos0=descriptor.qpos0,
            causal=slot.causal,
            window=slot.window,
            fp8=slot.fp8,
            score_scale=slot.score_scale,
            k_scale=slot.k_scale,
            v_scale=slot.v_scale,
        )
        result = attention.run(job, query, keys, values, positions)

        # Write outputs and LSE
        out_data = result.out.astype("<u2").tobytes()
        lse_data = result.lse.astype("<u4").tobytes()
        writes.append(Write(descriptor.out_addr, len(out_data), "output", data=out_data))
        writes.append(Write(descriptor.lse_addr, len(lse_data), "lse", data=lse_data))
        for write in writes:
            if write.kind in ("output", "lse"):
                self.memory.write(write.address, write.data)

        record.masked_rows = int(sum(1 << int(row) for row in np.flatnonzero(result.masked)))
        return self._finish(
            descriptor,
            record,
            Status.SUCCESS,
            care=RECORD_KEY_FIELDS + RECORD_RESULT_FIELDS,
            writes=writes,
            reads=reads,
            out=result.out,
            lse=result.lse,
            masked=result.masked,
            trace=result.trace,
            translation_choices=ambiguous,
        )

    def _decode_blocks(self, entries, elements, reads):
        """K and V planes and a decode error flag of every compressed entry."""
        if not entries:
            return []
        streams = []
        addresses = []
        for entry in entries:
            for plane, lines in ((0, entry.k_lines), (1, entry.v_lines)):
                address = self.state.plane_address(entry.page, plane)
                addresses.append((address, lines))
                streams.append(self.memory.read(address, lines * LINE_BYTES))
        decoded, failed, _ = codec.decode_planes(streams, elements)
        for address, lines in addresses:
            reads.append(Access(address, lines * LINE_BYTES, "compressed", False))
        return [((decoded[2 * index], decoded[2 * index + 1]), bool(failed[2 * index] or failed[2 * index + 1])) for index in range(len(entries))]

    def _append(self, descriptor, slot, entries, positions):
        head_dim = slot.head_dim
        count = descriptor.new_rows
        rows = read_array(self.memory, descriptor.new_addr, "<u2", (2, count, head_dim)).astype(np.uint16)
        writes = []
        for plane, scale in ((0, slot.k_inv_scale), (1, slot.v_inv_scale)):
            data = rows[plane]
            if slot.fp8:
                data = attention.quantize_e4m3(data, scale)
            for index, position in enumerate(positions):
                entry = entries[position // slot.page]
                row_bytes = data[index].astype(data.dtype.newbyteorder("<")).tobytes()
                address = self.state.plane_address(entry.page, plane) + (position % slot.page) * len(row_bytes)
                self.memory.write(address, row_bytes)
                writes.append(Write(address, len(row_bytes), "append", data=row_bytes))
        return writes

    # Copy and compress

    def _copy(self, descriptor, record):
        # Copy never gives format mismatch, because the descriptor names frames and no format
        status = self.validate(descriptor)
        if status is not None:
            return self._finish(descriptor, record, status)
        writes = []
        reads = []
        for plane, lines in ((0, descriptor.k_lines), (1, descriptor.v_lines)):
            source = self.state.plane_address(descriptor.src_page, plane)
            target = self.state.plane_address(descriptor.dst_page, plane)
            data = self.memory.read(source, lines * LINE_BYTES)
            reads.append(Access(source, len(data), "copy"))
            writes.append(Write(target, len(data), "copy", data=data))
        for write in writes:
            self.memory.write(write.address, write.data)
        return self._finish(descriptor, record, Status.SUCCESS, care=RECORD_KEY_FIELDS + RECORD_RESULT_FIELDS, writes=writes, reads=reads)

    def _compress(self, descriptor, record):
        status = self.validate(descriptor)
        if status is not None:
            return self._finish(descriptor, record, status)
        slot = self.state.slots[descriptor.slot]
        elements = slot.page * slot.head_dim
        sources = [self.state.plane_address(descriptor.src_page, plane) for plane in (0, 1)]
        k_plane, v_plane = (read_array(self.memory, address, "<u2", (elements,)).astype(np.uint16) for address in sources)
        result_format, k_data, v_data = codec.compress_page(k_plane, v_plane)
        writes = []
        for plane, data in ((0, k_data), (1, v_data)):
            writes.append(Write(self.state.plane_address(descriptor.dst_page, plane), len(data), "compress", data=data))
        for write in writes:
            self.memory.write(write.address, write.data)
        record.result_format = int(result_format)
        record.k_lines = len(k_data) // LINE_BYTES
        record.v_lines = len(v_data) // LINE_BYTES
        reads = [Access(address, 2 * elements, "copy") for address in sources]
        return self._finish(descriptor, record, Status.SUCCESS, care=RECORD_KEY_FIELDS + RECORD_RESULT_FIELDS, writes=writes, reads=reads)

    # Invalidation

    def _invalidate(self, descriptor, record):
        if descriptor.opcode == Opcode.INVALIDATE_ALL:
            self.translations.invalidate_all()
        else:
            self.translations.invalidate_sequence(descriptor.sequence)
        return self._finish(descriptor, record, Status.SUCCESS, care=RECORD_KEY_FIELDS + RECORD_RESULT_FIELDS)

