"""Compressed BF16 plane codec."""

from dataclasses import dataclass

import numpy as np

from .spec import LINE_BYTES, PageFormat

LANES = 32
WORD_BITS = 32
WORDS_PER_LINE = LINE_BYTES // 4
START_EXPONENT = 127
START_SUM = 4
START_COUNT = 1
COUNT_LIMIT = 64
MAX_PARAMETER = 7
ESCAPE_QUOTIENT = 8
REQUEST_LEVEL = 72
FIRST_WORDS = 2
MIN_HELD_BITS = 24
MAX_HELD_BITS = 85

# Leading one bits of a byte, 8 for 0xFF
LEADING_ONES = np.array([8 - (((~value) & 0xFF).bit_length()) for value in range(256)], dtype=np.int64)


class DecodeError(Exception):
    pass


@dataclass
class DecodeStats:
    """Lowest and highest number of bits a lane held at the start of a step."""

    min_held: int
    max_held: int
    words_used: int


def _as_batch(planes):
    planes = np.asarray(planes, dtype=np.uint16)
    if planes.ndim == 1:
        planes = planes[None, :]
    elif planes.ndim > 2:
        planes = planes.reshape(planes.shape[0], -1)
    if planes.shape[1] % LANES:
        raise ValueError("plane size is not a multiple of 32 elements")
    return planes


def rice_parameter(sums, counts):
    """Smallest k with counts * 2^k >= sums, at most 7."""
    parameter = np.zeros(np.shape(sums), dtype=np.int64)
    for k in range(MAX_PARAMETER):
        parameter += (counts << k) < sums
    return parameter


def _update_sums(sums, counts, mapped):
    sums = sums + mapped
    full = counts == COUNT_LIMIT
    sums = np.where(full, sums >> 1, sums)
    counts = np.where(full, counts >> 1, counts) + 1
    return sums, counts


def _parameters(mapped):
    """Rice parameter of every step from the sums two steps back; mapped is (batch, steps, lanes)."""
    batch, steps, _ = mapped.shape
    parameters = np.empty_like(mapped)
    sums = np.full((batch, LANES), START_SUM, dtype=np.int64)
    counts = np.full((batch, LANES), START_COUNT, dtype=np.int64)
    parameters[:, 0] = rice_parameter(sums, counts)
    for step in range(1, steps):
        # Step t uses the sums after step t-2, which is the state before element t-1
        parameters[:, step] = rice_parameter(sums, counts)
        sums, counts = _update_sums(sums, counts, mapped[:, step - 1])
    return parameters


def _requests(lengths):
    """Words taken at each step (0 or 1) and bits held at its start; lengths is (batch, steps, lanes)."""
    batch, steps, _ = lengths.shape
    requests = np.zeros_like(lengths)
    held = np.zeros_like(lengths)
    held[:, 0] = FIRST_WORDS * WORD_BITS
    for step in range(1, steps):
        previous = held[:, step - 1] + WORD_BITS * requests[:, step - 1]
        held[:, step] = previous - lengths[:, step - 1]
        if step <= steps - 2:
            requests[:, step] = previous < REQUEST_LEVEL
    return requests, held


def _map_delta(exponents, previous):
    delta = ((exponents - previous + 128) & 0xFF) - 128
    return np.where(delta >= 0, 2 * delta, -2 * delta - 1)


def _unmap_delta(mapped):
    return np.where(mapped & 1, -((mapped + 1) >> 1), mapped >> 1)


def encode_planes(planes):
    """Compressed streams of a batch of planes (one plane per row), each padded to whole lines."""
    planes = _as_batch(planes).astype(np.int64)
    batch, elements = planes.shape
    steps = elements // LANES
    values = planes.reshape(batch, steps, LANES)

    # Split exponent and raw byte
    exponents = (values >> 7) & 0xFF
    raw = ((values >> 8) & 0x80) | (values & 0x7F)
    previous = np.concatenate([np.full((batch, 1, LANES), START_EXPONENT, dtype=np.int64), exponents[:, :-1]], axis=1)
    mapped = _map_delta(exponents, previous)

    # Build codes
    parameters = _parameters(mapped)
    quotient = np.minimum(mapped >> parameters, ESCAPE_QUOTIENT)
    rice = quotient < ESCAPE_QUOTIENT
    rice_code = (((1 << quotient) - 1) << (parameters + 1)) | (mapped & ((1 << parameters) - 1))
    escape_code = (0xFF << 8) | mapped
    code = (np.where(rice, rice_code, escape_code) << 8) | raw
    lengths = np.where(rice, quotient + 1 + parameters, 16) + 8

    # Pack each lane most significant bit first
    aligned = (code << (WORD_BITS - lengths)).astype(np.uint32)
    bits = ((aligned[..., None] >> np.arange(WORD_BITS - 1, -1, -1, dtype=np.uint32)) & 1).astype(np.uint8)
    keep = np.arange(WORD_BITS) < lengths[..., None]
    requests, _ = _requests(lengths)

    streams = []
    for plane in range(batch):
        lane_words = []
        for lane in range(LANES):
            lane_bits = bits[plane, :, lane][keep[plane, :, lane]]
            padded = np.zeros(-(-lane_bits.size // WORD_BITS) * WORD_BITS, dtype=np.uint8)
            padded[: lane_bits.size] = lane_bits
            lane_words.append(np.packbits(padded).view(">u4").astype(np.uint32))

        # Interleave in the order a decoder takes the words
        taken = requests[plane]
        capacity = FIRST_WORDS + int(taken.sum(axis=0).max())
        # A lane whose bits ran out still takes words by the rule, and they are zero,
        # because a decoder cannot see where the bits of a lane end
        table = np.zeros((LANES, capacity), dtype=np.uint32)
        for lane, words in enumerate(lane_words):
            if words.size > capacity:
                raise AssertionError("lane holds more words than the request rule delivers")
            table[lane, : words.size] = words
        order = [table[:, 0], table[:, 1]]
        index = np.cumsum(taken, axis=0) - taken + FIRST_WORDS
        step_of, lane_of = np.nonzero(taken)
        order.append(table[lane_of, index[step_of, lane_of]])
        stream = np.concatenate(order).astype("<u4").tobytes()
        streams.append(stream + bytes(-len(stream) % LINE_BYTES))
    return streams


def encode_plane(plane):
    return encode_planes(plane)[0]


def decode_planes(streams, elements, lines=None):
    """Decode a batch of streams of one plane size.

    Returns the planes, a flag per plane that is set when the decoder needed a
    word beyond the stream's length, and the bit levels seen. lines overrides
    the length of each stream in lines.
    """
    batch = len(streams)
    steps = elements // LANES
    if lines is None:
        lines = [len(stream) // LINE_BYTES for stream in streams]
    available = np.array([count * WORDS_PER_LINE for count in lines], dtype=np.int64)
    longest = max(max(available.max(initial=0), 1), FIRST_WORDS * LANES)
    words = np.zeros((batch, longest), dtype=np.int64)
    for plane, stream in enumerate(streams):
        usable = min(len(stream) // 4, int(available[plane]))
        words[plane, :usable] = np.frombuffer(stream[: 4 * usable], dtype="<u4")

    # Lane buffers, one word per step at most
    capacity = FIRST_WORDS + steps + 2
    table = np.zeros((batch, LANES, capacity), dtype=np.int64)
    filled = np.full((batch, LANES), FIRST_WORDS, dtype=np.int64)
    table[:, :, 0] = words[:, :LANES]
    table[:, :, 1] = words[:, LANES : 2 * LANES]
    position = np.full(batch, FIRST_WORDS * LANES, dtype=np.int64)
    error = available < FIRST_WORDS * LANES

    planes = np.zeros((batch, steps, LANES), dtype=np.int64)
    rows = np.arange(batch)[:, None]
    lanes = np.arange(LANES)[None, :]
    read = np.zeros((batch, LANES), dtype=np.int64)
    held = np.full((batch, LANES), FIRST_WORDS * WORD_BITS, dtype=np.int64)
    request = np.zeros((batch, LANES), dtype=np.int64)
    exponent = np.full((batch, LANES), START_EXPONENT, dtype=np.int64)
    sums = np.full((batch, LANES), START_SUM, dtype=np.int64)
    counts = np.full((batch, LANES), START_COUNT, dtype=np.int64)
    parameter = rice_parameter(sums, counts)
    previous_mapped = None
    min_held = held.min()
    max_held = held.max()

    for step in range(steps):
        if step >= 1:
            # Take this step's words in lane order
            level = held + WORD_BITS * request
            request = ((level < REQUEST_LEVEL) & (step <= steps - 2)).astype(np.int64)
            held = level - lengths
            min_held = min(min_held, held.min())
            max_held = max(max_held, held.max())
            slot = position[:, None] + np.cumsum(request, axis=1) - request
            error |= ((slot >= available[:, None]) & (request == 1)).any(axis=1)
            fetched = words[rows, np.minimum(slot, longest - 1)]
            fetched = np.where(slot < available[:, None], fetched, 0)
            target = np.where(request == 1, filled, capacity - 1)
            table[rows, lanes, target] = np.where(request == 1, fetched, table[rows, lanes, target])
            filled += request
            position += request.sum(axis=1)

            # Parameter from the sums two steps back
            parameter = rice_parameter(sums, counts)
            sums, counts = _update_sums(sums, counts, previous_mapped)

        # Peek 24 bits at the read position
        word = read >> 5
        offset = read & 31
        window = (table[rows, lanes, word] << 24) | (table[rows, lanes, np.minimum(word + 1, capacity - 1)] >> 8)
        peek = (window >> (32 - offset)) & 0xFFFFFF

        # Parse the code
        quotient = LEADING_ONES[peek >> 16]
        rice = quotient < ESCAPE_QUOTIENT
        code_length = np.where(rice, quotient + 1 + parameter, 16)
        remainder = (peek >> np.maximum(24 - code_length, 0)) & ((1 << parameter) - 1)
        mapped = np.where(rice, (quotient << parameter) | remainder, (peek >> 8) & 0xFF)
        raw = (peek >> (16 - code_length)) & 0xFF
        lengths = code_length + 8
        if (lengths > held).any():
            raise AssertionError(f"step {step}: a lane holds fewer bits than its code needs")

        # A corrupt stream can give M above 255; the exponent wraps and the sums take M whole
        exponent = (exponent + _unmap_delta(mapped)) & 0xFF
        planes[:, step] = ((raw & 0x80) << 8) | (exponent << 7) | (raw & 0x7F)
        read += lengths
        previous_mapped = mapped

    stats = DecodeStats(min_held=int(min_held), max_held=int(max_held), words_used=int(position.max()))
    return planes.reshape(batch, elements).astype(np.uint16), error, stats


def decode_plane(stream, elements, lines=None):
    """Decode one plane; raise DecodeError when a needed word lies beyond the stream."""
    planes, error, _ = decode_planes([stream], elements, None if lines is None else [lines])
    if error[0]:
        raise DecodeError("compressed plane needs a word beyond its length")
    return planes[0]


def compress_page(k_plane, v_plane):
    """Result of the compress command: format and the bytes of the K and V planes."""
    raw_bytes = 2 * np.asarray(k_plane).size
    k_stream, v_stream = encode_planes(np.stack([np.asarray(k_plane).ravel(), np.asarray(v_plane).ravel()]))
    # Keep the raw page, and report its raw length in lines, when either stream is longer
    if len(k_stream) > raw_bytes or len(v_stream) > raw_bytes:
        k_raw = np.asarray(k_plane, dtype="<u2").tobytes()
        v_raw = np.asarray(v_plane, dtype="<u2").tobytes()
        return PageFormat.BF16, k_raw, v_raw
    return PageFormat.COMPRESSED, k_stream, v_stream
