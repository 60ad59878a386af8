"""Sparse byte memory and access helpers."""

import numpy as np

PAGE_SHIFT = 12
PAGE_BYTES = 1 << PAGE_SHIFT
PAGE_MASK = PAGE_BYTES - 1


class SparseMemory:
    """Byte-addressable memory that stores only the 4 KiB pages written so far."""

    def __init__(self, fill=0):
        self.fill = fill
        self.pages = {}

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            offset = address & PAGE_MASK
            count = min(length, PAGE_BYTES - offset)
            page = self.pages.get(address >> PAGE_SHIFT)
            out += bytes([self.fill]) * count if page is None else page[offset : offset + count]
            address += count
            length -= count
        return bytes(out)

    def write(self, address, data):
        data = memoryview(bytes(data))
        position = 0
        while position < len(data):
            offset = address & PAGE_MASK
            count = min(len(data) - position, PAGE_BYTES - offset)
            index = address >> PAGE_SHIFT
            if index not in self.pages:
                self.pages[index] = bytearray([self.fill]) * PAGE_BYTES
            self.pages[index][offset : offset + count] = data[position : position + count]
            address += count
            position += count

    def copy(self):
        other = SparseMemory(self.fill)
        other.pages = {index: bytearray(page) for index, page in self.pages.items()}
        return other


def snapshot(memory):
    """Independent copy of a memory, for running the model beside the testbench."""
    if hasattr(memory, "copy"):
        return memory.copy()
    if hasattr(memory, "pages"):
        other = SparseMemory(getattr(memory, "fill", 0))
        other.pages = {index: bytearray(page) for index, page in memory.pages.items()}
        return other
    raise TypeError("memory cannot be copied")


def read_u32(memory, address):
    return int.from_bytes(memory.read(address, 4), "little")


def read_u64(memory, address):
    return int.from_bytes(memory.read(address, 8), "little")


def write_u32(memory, address, value):
    memory.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))


def write_u64(memory, address, value):
    memory.write(address, (value & 0xFFFFFFFFFFFFFFFF).to_bytes(8, "little"))


def read_array(memory, address, dtype, shape):
    dtype = np.dtype(dtype)
    count = int(np.prod(shape))
    raw = memory.read(address, count * dtype.itemsize)
    return np.frombuffer(raw, dtype=dtype).reshape(shape).copy()


def write_array(memory, address, array):
    memory.write(address, np.ascontiguousarray(array).tobytes())
