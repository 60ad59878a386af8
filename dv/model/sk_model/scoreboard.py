"""Bit-exact comparison of the block's writes with the model."""

import numpy as np

from .formats import bf16_f64, bits_f64
from .memory import PAGE_BYTES, PAGE_SHIFT

MAX_LINES = 8


def _differing(expected, got):
    expected = np.frombuffer(expected, dtype=np.uint8)
    got = np.frombuffer(got, dtype=np.uint8)
    return np.flatnonzero(expected != got)


def _describe_output(write, offset, expected, got, head_dim):
    element = offset // 2
    row, column = divmod(element, head_dim) if head_dim else (0, element)
    want = int.from_bytes(expected[2 * element : 2 * element + 2], "little")
    have = int.from_bytes(got[2 * element : 2 * element + 2], "little")
    return f"row {row} element {column}: 0x{have:04x} ({bf16_f64(have):.6g}), expected 0x{want:04x} ({bf16_f64(want):.6g})"


def _describe_lse(offset, expected, got):
    row = offset // 4
    want = int.from_bytes(expected[4 * row : 4 * row + 4], "little")
    have = int.from_bytes(got[4 * row : 4 * row + 4], "little")
    return f"row {row}: 0x{have:08x} ({bits_f64(have):.9g}), expected 0x{want:08x} ({bits_f64(want):.9g})"


def compare_write(memory, write, head_dim=None):
    """Lines describing where memory differs from one expected write, empty when equal."""
    got = memory.read(write.address, len(write.data))
    offsets = _differing(write.data, got)
    if offsets.size == 0:
        return []
    lines = [f"{write.kind} at 0x{write.address:x}: {offsets.size} of {len(write.data)} bytes differ"]
    shown = set()
    for offset in offsets:
        if len(lines) > MAX_LINES:
            break
        offset = int(offset)
        if write.kind == "output":
            unit = offset // 2
            text = _describe_output(write, offset, write.data, got, head_dim)
        elif write.kind == "lse":
            unit = offset // 4
            text = _describe_lse(offset, write.data, got)
        else:
            unit = offset
            text = f"byte 0x{write.address + offset:x}: 0x{got[offset]:02x}, expected 0x{write.data[offset]:02x}"
        if unit not in shown:
            shown.add(unit)
            lines.append("  " + text)
    return lines


def compare_job(memory, result, record=None):
    """Compare one job's record and writes with the model; returns difference lines."""
    lines = []
    if record is not None:
        lines += [f"{record}: {problem}" for problem in result.check_record(record)]
        if record.status != result.record.status:
            return lines
    head_dim = result.out.shape[1] if result.out is not None and result.out.ndim == 2 else None
    for write in result.writes:
        lines += compare_write(memory, write, head_dim)
    return lines


def compare_expectation(memory, expectation, record):
    """Compare a record and the writes of the outcome its status selects."""
    lines = [f"{record}: {problem}" for problem in expectation.check(record)]
    result = expectation.result_for(record.status)
    if lines or result is None or record.status != result.record.status:
        return lines
    return compare_job(memory, result)


def _ranges_cover(ranges, address):
    return any(start <= address < end for start, end in ranges)


def compare_memories(got, expected, ignore=(), limit=MAX_LINES):
    """First differences between two sparse memories outside the ignored (start, end) ranges.

    Both memories need a pages dictionary of 4 KiB pages and a fill byte, as
    the model's and the testbench's sparse memories have.
    """
    lines = []
    count = 0
    for index in sorted(set(got.pages) | set(expected.pages)):
        base = index << PAGE_SHIFT
        have = bytes(got.pages.get(index, bytes([got.fill]) * PAGE_BYTES))
        want = bytes(expected.pages.get(index, bytes([expected.fill]) * PAGE_BYTES))
        if have == want:
            continue
        for offset in _differing(want, have):
            address = base + int(offset)
            if _ranges_cover(ignore, address):
                continue
            count += 1
            if len(lines) < limit:
                lines.append(f"byte 0x{address:x}: 0x{have[offset]:02x}, expected 0x{want[offset]:02x}")
    if count:
        lines.insert(0, f"{count} bytes differ from the model")
    return lines


def ignored_ranges(results):
    """Byte ranges whose content is unspecified after the given job results."""
    ranges = []
    for result in results:
        for access in result.unspecified:
            ranges.append((access.address, access.end))
    return ranges
