"""Compressed plane codec self-tests."""

import ml_dtypes
import numpy as np
import pytest

from sk_model import codec
from sk_model.spec import PageFormat

HEAD_DIMS = (64, 128, 256)
PAGES = (16, 32, 64)


def gaussian_plane(rng, elements, scale=1.0):
    return (rng.standard_normal(elements) * scale).astype(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def equal_exponent_plane(rng, elements):
    """Long runs of one exponent with random sign and mantissa."""
    exponents = np.repeat(rng.integers(100, 140, size=elements // 256 + 1), 256)[:elements]
    return ((rng.integers(0, 2, elements) << 15) | (exponents << 7) | rng.integers(0, 128, elements)).astype(np.uint16)


def wild_plane(rng, elements):
    return rng.integers(0, 1 << 16, size=elements, dtype=np.uint16)


def kv_page(rng, kind, elements):
    if kind == "gaussian":
        return gaussian_plane(rng, elements), gaussian_plane(rng, elements, 0.5)
    if kind == "outlier":
        k = gaussian_plane(rng, elements)
        k[::37] = gaussian_plane(rng, k[::37].size, 300.0)
        return k, gaussian_plane(rng, elements)
    if kind == "runs":
        return equal_exponent_plane(rng, elements), equal_exponent_plane(rng, elements)
    return wild_plane(rng, elements), gaussian_plane(rng, elements)


def scalar_encode(plane):
    """Straightforward one-lane-at-a-time encoder, used to cross-check the vectorized one."""
    steps = plane.size // 32
    lane_bits = []
    lengths = np.zeros((steps, 32), dtype=np.int64)
    for lane in range(32):
        bits = []
        previous = 127
        history = [(4, 1)]
        sums, counts = 4, 1
        for step in range(steps):
            value = int(plane[32 * step + lane])
            exponent = (value >> 7) & 0xFF
            delta = (exponent - previous) % 256
            delta = delta - 256 if delta >= 128 else delta
            mapped = 2 * delta if delta >= 0 else -2 * delta - 1
            state_sums, state_counts = history[max(step - 1, 0)]
            parameter = next((k for k in range(8) if state_counts << k >= state_sums), 7)
            quotient = mapped >> parameter
            if quotient < 8:
                code = "1" * quotient + "0" + (format(mapped & ((1 << parameter) - 1), f"0{parameter}b") if parameter else "")
            else:
                code = "1" * 8 + format(mapped, "08b")
            code += format(((value >> 8) & 0x80) | (value & 0x7F), "08b")
            bits.append(code)
            lengths[step, lane] = len(code)
            sums += mapped
            if counts == 64:
                sums >>= 1
                counts >>= 1
            counts += 1
            history.append((sums, counts))
            previous = exponent
        text = "".join(bits)
        text += "0" * (-len(text) % 32)
        lane_bits.append([int(text[32 * n : 32 * n + 32], 2) for n in range(len(text) // 32)])

    # Interleave by the request rule
    stream = [lane_bits[lane][0] for lane in range(32)] + [lane_bits[lane][1] for lane in range(32)]
    taken = [2] * 32
    held = [64] * 32
    request = [0] * 32
    for step in range(1, steps - 1):
        for lane in range(32):
            level = held[lane] + 32 * request[lane]
            held[lane] = level - lengths[step - 1, lane]
            request[lane] = int(level < 72)
            if request[lane]:
                words = lane_bits[lane]
                stream.append(words[taken[lane]] if taken[lane] < len(words) else 0)
                taken[lane] += 1
    raw = b"".join(word.to_bytes(4, "little") for word in stream)
    return raw + bytes(-len(raw) % 64)


def test_known_words():
    print("plane of -1.0: first words of lane 0 by hand")
    plane = np.full(16 * 64, 0xBF80, dtype=np.uint16)
    stream = codec.encode_plane(plane)
    words = np.frombuffer(stream, dtype="<u4")
    assert words[0] == 0x10020080, hex(words[0])
    assert words[1] == 0x10020080
    assert words[32] == 0x20100804, hex(words[32])
    assert (codec.decode_plane(stream, plane.size) == plane).all()


def test_all_bf16_values():
    values = np.arange(1 << 16, dtype=np.uint16)
    shuffled = np.random.default_rng(7).permutation(values)
    for name, data in (("in order", values), ("shuffled", shuffled)):
        planes = data.reshape(4, 64 * 256)
        streams = codec.encode_planes(planes)
        decoded, errors, stats = codec.decode_planes(streams, 64 * 256)
        print(f"all 65536 values {name}: lines {[len(s) // 64 for s in streams]}, held bits {stats.min_held} to {stats.max_held}")
        assert not errors.any()
        assert (decoded == planes).all()
        assert codec.MIN_HELD_BITS <= stats.min_held and stats.max_held <= codec.MAX_HELD_BITS


@pytest.mark.parametrize("head_dim", HEAD_DIMS)
def test_random_pages(head_dim):
    rng = np.random.default_rng(100 + head_dim)
    for page in PAGES:
        elements = page * head_dim
        raw_lines = 2 * elements // 64
        for kind in ("gaussian", "outlier", "runs", "wild"):
            k_plane, v_plane = kv_page(rng, kind, elements)
            streams = codec.encode_planes(np.stack([k_plane, v_plane]))
            decoded, errors, stats = codec.decode_planes(streams, elements)
            lines = [len(stream) // 64 for stream in streams]
            print(f"D={head_dim} P={page} {kind}: lines {lines} of {raw_lines}, held bits {stats.min_held} to {stats.max_held}")
            assert not errors.any()
            assert (decoded[0] == k_plane).all() and (decoded[1] == v_plane).all()
            assert codec.MIN_HELD_BITS <= stats.min_held and stats.max_held <= codec.MAX_HELD_BITS

            # Raw fallback when either plane does not pay
            result_format, k_data, v_data = codec.compress_page(k_plane, v_plane)
            if max(lines) > raw_lines:
                assert result_format == PageFormat.BF16
                assert k_data == k_plane.astype("<u2").tobytes() and v_data == v_plane.astype("<u2").tobytes()
            else:
                assert result_format == PageFormat.COMPRESSED
                assert [k_data, v_data] == streams
            if kind == "gaussian":
                assert result_format == PageFormat.COMPRESSED
            if kind == "wild":
                assert result_format == PageFormat.BF16


def test_scalar_encoder_agrees():
    rng = np.random.default_rng(3)
    for kind in ("gaussian", "outlier", "runs", "wild"):
        plane = kv_page(rng, kind, 16 * 64)[0]
        print(f"scalar encoder, {kind} plane")
        assert codec.encode_plane(plane) == scalar_encode(plane)


def test_decode_error_on_short_stream():
    rng = np.random.default_rng(5)
    plane = gaussian_plane(rng, 32 * 128)
    stream = codec.encode_plane(plane)
    lines = len(stream) // 64
    print(f"stream of {lines} lines cut to {lines - 1}, and padded to {lines + 3}")
    with pytest.raises(codec.DecodeError):
        codec.decode_plane(stream, plane.size, lines=lines - 1)
    with pytest.raises(codec.DecodeError):
        codec.decode_plane(stream, plane.size, lines=0)
    longer = stream + bytes(3 * 64)
    assert (codec.decode_plane(longer, plane.size) == plane).all()

