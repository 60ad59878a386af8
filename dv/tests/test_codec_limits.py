"""Codec and arithmetic limits"""

import cocotb
import numpy as np
import pytest
from helpers_ext import WIDEST, TrackedBench, final_check, head_dim_for_build, service_until, start_bench
from sk_model import codec

from sk_tb.axi_mem import ReadPortConfig
from sk_tb.bench import KV_READ_IDS
from sk_tb.env import TopEnv
from sk_tb.host import (
    E4M3,
    LINE_BYTES,
    CompressDescriptor,
    InvalidateDescriptor,
    PageFormat,
    SlotConfig,
    Status,
    bits_f32,
    f32_bits,
    frame_shift_for,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

LANES = 32
WORD_BITS = 32
START_EXPONENT = 127
ESCAPE_BITS = 24
MAX_LINE_FIELD = 0xFFF
FILLER = 0xFF

# Half a frame of 4096 lines, so that an entry may give the largest line count its field holds
WIDE_FRAME_SHIFT = 19

BF16_NAN = 0x7FC0
F32_NAN = 0x7FC00000
LSE_MINUS_INFINITY = 0xFF800000
ALL_ROWS = (1 << 64) - 1
FIRST_EIGHT_TOKENS = (1 << 32) - 1

# Stored patterns that the arithmetic reads differently: NaN payloads, infinities, subnormals, zeros, extremes
SPECIAL_BITS = (0x7FC0, 0x7F81, 0xFFFF, 0xFFC1, 0x7FFF, 0x7F80, 0xFF80, 0x0001, 0x807F, 0x0040, 0x8001, 0x0000, 0x8000, 0x7F7F, 0xFF7F, 0x0080, 0x8080)


def say(text):
    print(f"codec limits: {text}", flush=True)


# Streams from the page format rules


def split_plane(plane):
    """Mapped exponent deltas and raw bytes of a plane, as (steps, lanes) arrays."""
    values = np.asarray(plane, dtype=np.int64).reshape(-1, LANES)
    exponents = (values >> 7) & 0xFF
    raw = ((values >> 8) & 0x80) | (values & 0x7F)
    previous = np.vstack([np.full((1, LANES), START_EXPONENT), exponents[:-1]])
    delta = ((exponents - previous + 128) & 0xFF) - 128
    return np.where(delta >= 0, 2 * delta, -2 * delta - 1), raw


def rice_parameters(mapped):
    """Rice parameter of every step and lane, from the sums two steps back."""
    steps = mapped.shape[0]
    sums = np.full(LANES, 4, dtype=np.int64)
    counts = np.full(LANES, 1, dtype=np.int64)
    states = []
    for step in range(steps):
        sums = sums + mapped[step]
        full = counts == 64
        sums = np.where(full, sums >> 1, sums)
        counts = np.where(full, counts >> 1, counts) + 1
        states.append((sums, counts))
    parameters = np.zeros_like(mapped)
    for step in range(steps):
        sums, counts = states[step - 2] if step >= 2 else (np.full(LANES, 4), np.full(LANES, 1))
        parameters[step] = np.array([next((k for k in range(8) if count << k >= total), 7) for total, count in zip(sums, counts)])
    return parameters


def word_order(lengths):
    """Lane and word index of every stream word, and the words each lane takes."""
    steps = lengths.shape[0]
    order = [(lane, 0) for lane in range(LANES)] + [(lane, 1) for lane in range(LANES)]
    taken = np.full(LANES, 2)
    held = np.full(LANES, 2 * WORD_BITS)
    took = np.zeros(LANES, dtype=bool)
    for step in range(1, steps - 1):
        level = held + WORD_BITS * took
        held = level - lengths[step - 1]
        took = level < 72
        for lane in np.flatnonzero(took):
            order.append((lane, taken[lane]))
            taken[lane] += 1
    return order, taken


def pack_stream(codes, lengths, tail="0"):
    """Interleave per-lane codes (right-aligned, raw byte included) into a padded stream.

    tail is the bit that fills each lane after its last code and the pad byte's bits.
    """
    order, taken = word_order(lengths)
    lanes = []
    for lane in range(LANES):
        bits = "".join(format(int(code), f"0{int(length)}b") for code, length in zip(codes[:, lane], lengths[:, lane]))
        assert len(bits) <= WORD_BITS * taken[lane], f"lane {lane} holds {len(bits)} bits in {taken[lane]} words"
        bits = bits.ljust(WORD_BITS * taken[lane], tail)
        lanes.append([int(bits[WORD_BITS * index : WORD_BITS * (index + 1)], 2) for index in range(taken[lane])])
    stream = np.array([lanes[lane][index] for lane, index in order], dtype="<u4").tobytes()
    return stream + bytes([0xFF if tail == "1" else 0]) * (-len(stream) % LINE_BYTES)


def escape_stream(plane):
    """A stream that codes every element with the 24-bit escape, whatever the Rice parameter."""
    mapped, raw = split_plane(plane)
    return pack_stream((0xFF << 16) | (mapped << 8) | raw, np.full(mapped.shape, ESCAPE_BITS))


def mixed_stream(plane, escape_lanes):
    """Escape codes in the given lanes and canonical codes in the others, so that lanes take words at very different rates."""
    mapped, raw = split_plane(plane)
    parameters = rice_parameters(mapped)
    quotient = mapped >> parameters
    escape = (quotient >= 8) | np.isin(np.arange(LANES), escape_lanes)[None, :]
    rice = (((1 << np.minimum(quotient, 8)) - 1) << (parameters + 1)) | (mapped & ((1 << parameters) - 1))
    codes = np.where(escape, (0xFF << 8) | mapped, rice)
    lengths = np.where(escape, 16, np.minimum(quotient, 8) + 1 + parameters)
    return pack_stream((codes << 8) | raw, lengths + 8)


def rice_stream(plane, tail="0"):
    """The canonical stream of a plane, built from the format rules alone."""
    mapped, raw = split_plane(plane)
    parameters = rice_parameters(mapped)
    quotient = mapped >> parameters
    escape = quotient >= 8
    rice = (((1 << np.minimum(quotient, 8)) - 1) << (parameters + 1)) | (mapped & ((1 << parameters) - 1))
    codes = np.where(escape, (0xFF << 8) | mapped, rice)
    lengths = np.where(escape, 16, np.minimum(quotient, 8) + 1 + parameters)
    return pack_stream((codes << 8) | raw, lengths + 8, tail)


def bf16_of(sign, exponent, mantissa):
    return ((np.asarray(sign, dtype=np.int64) << 15) | (np.asarray(exponent, dtype=np.int64) << 7) | np.asarray(mantissa, dtype=np.int64)).astype(np.uint16)


# Plane contents


def gaussian(rng, shape, spread=0):
    values = rng.standard_normal(shape)
    if spread:
        values = values * np.exp2(rng.integers(-spread, spread + 1, size=shape))
    return to_bf16_bits(values)


def unit_exponent_plane(rng, shape):
    """Every exponent 127, so that every delta is zero."""
    return bf16_of(rng.integers(0, 2, shape), 127, rng.integers(0, 128, shape))


def sparse_jump_plane(rng, shape, jumps):
    """Exponent 127 with a jump up by 4 to 7 and back at the given steps of every lane."""
    exponents = np.full(shape[0] * shape[1], 127).reshape(-1, LANES)
    for step in jumps:
        exponents[step] = 127 + rng.integers(4, 8, LANES)
    return bf16_of(rng.integers(0, 2, shape), exponents.reshape(shape), rng.integers(0, 128, shape))


def alternating_plane(rng, shape, low, high):
    """Exponents low and high on alternate steps of every lane."""
    steps = shape[0] * shape[1] // LANES
    exponents = np.where(np.arange(steps)[:, None] % 2 == 0, low, high) * np.ones((1, LANES), dtype=np.int64)
    return bf16_of(rng.integers(0, 2, shape), exponents.reshape(shape), rng.integers(0, 128, shape))


# Sequences and pages


def store_rows(bench, seq, rows):
    for position in rows:
        for plane, bits in ((0, seq.k_bits), (1, seq.v_bits)):
            bench.host.memory.write(seq.row_address(bench.host.pages, position, plane), bits[position].tobytes())


def set_block(bench, seq, block, k_bits=None, v_bits=None):
    """Replace the rows of one block in the host view and in memory."""
    rows = range(block * seq.page, (block + 1) * seq.page)
    if k_bits is not None:
        seq.k_bits[rows.start : rows.stop] = np.asarray(k_bits).reshape(seq.page, -1)
    if v_bits is not None:
        seq.v_bits[rows.start : rows.stop] = np.asarray(v_bits).reshape(seq.page, -1)
    store_rows(bench, seq, rows)


def place_streams(bench, seq, block, k_stream, v_stream, k_lines=None, v_lines=None):
    """Write two streams into a block's frame with filler lines up to the entry's line counts."""
    entry = seq.entries[block]
    for plane, stream, lines in ((0, k_stream, k_lines), (1, v_stream, v_lines)):
        lines = len(stream) // LINE_BYTES if lines is None else lines
        data = stream + bytes([FILLER]) * max(0, lines * LINE_BYTES - len(stream))
        bench.host.memory.write(bench.host.pages.plane_address(entry.page, plane), data)
        if plane == 0:
            entry.k_lines = lines
        else:
            entry.v_lines = lines
    entry.format = PageFormat.COMPRESSED
    bench.host.write_entry(seq, block)


def block_planes(bench, seq, block):
    return [bench.host.read_plane(seq, block, plane).ravel() for plane in (0, 1)]


def lines_read(bench, frame, plane):
    """64-byte lines of one plane that KV bursts touched, counted from the plane start."""
    start = bench.host.pages.plane_address(frame, plane)
    end = start + (1 << (bench.host.pages.frame_shift - 1))
    lines = set()
    for txn in bench.reads_of(start, end - start, ids=KV_READ_IDS):
        first = (max(txn.addr, start) - start) // LINE_BYTES
        last = (min(txn.end_addr, end) - start + LINE_BYTES - 1) // LINE_BYTES
        lines.update(range(first, last))
    return lines


def check_plane_reads(bench, seq, block, whole, problems, label):
    """Compressed planes are read up to their line count and never past it."""
    entry = seq.entries[block]
    for plane, lines in ((0, entry.k_lines), (1, entry.v_lines)):
        seen = lines_read(bench, entry.page, plane)
        beyond = sorted(line for line in seen if line >= lines)
        if beyond:
            problems.append(f"{label}: plane {plane} of {lines} lines read at lines {beyond[:4]}")
        if whole and len(seen) != lines:
            problems.append(f"{label}: plane {plane} of {lines} lines, {len(seen & set(range(lines)))} of them read")


async def wait_jobs(bench, jobs):
    await service_until(bench, lambda: all(job.record for job in jobs), what="the records")


def outputs(bench, job):
    """Output bits and LSE bits of a finished attention job."""
    descriptor = job.descriptor
    config = bench.host.slots[descriptor.slot]
    rows = config.group * descriptor.qtok
    out = bench.host.read_bf16(descriptor.out_addr, (rows, config.head_dim))
    lse = bench.memory.read_array(descriptor.lse_addr, np.uint32, (rows,))
    return out, lse


async def take_into_use(bench, seq, work, queue):
    """Point the entries at the compress results and invalidate the sequence."""
    for block, target, job in work:
        record = job.record
        entry = seq.entries[block]
        entry.page = target
        entry.format = record.result_format
        compressed = record.result_format == PageFormat.COMPRESSED
        entry.k_lines = record.k_lines if compressed else 0
        entry.v_lines = record.v_lines if compressed else 0
        bench.host.write_entry(seq, block)
    invalidation = await bench.submit(queue, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence}")
    await wait_jobs(bench, [invalidation])


async def compress_blocks(bench, seq, slot, blocks, queue=0):
    """Compress blocks of a sequence into fresh frames; return (block, frame, job) for each."""
    work = []
    for block in blocks:
        target = bench.host.pages.alloc()

        # Mark the target frame so that padding and stray bytes show
        start = bench.host.pages.frame_address(target)
        bench.host.memory.write(start, bytes([0xA5]) * (1 << bench.host.pages.frame_shift))
        descriptor = CompressDescriptor(tag=bench.host.take_tag(), slot=slot, generation=bench.host.generations[slot], src_page=seq.entries[block].page, dst_page=target)
        job = await bench.submit(queue, descriptor, label=f"compress of sequence {seq.sequence} block {block}")
        work.append((block, target, job))
    await wait_jobs(bench, [job for _, _, job in work])
    return work


# Compressed streams


@cocotb.test()
async def escape_on_every_element(dut):
    env = await TopEnv(dut).start()
    bench = TrackedBench(env, frame_shift=WIDE_FRAME_SHIFT)
    await bench.setup()
    rng = np.random.default_rng(601)
    configs = [
        SlotConfig(head_dim=64, group=4, page=16),
        SlotConfig(head_dim=head_dim_for_build(256), group=2, page=64, causal=True),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    problems = []
    checks = []
    number = 0
    for slot, config in enumerate(configs):
        shape = (config.page, config.head_dim)
        k_plane = gaussian(rng, shape)
        v_plane = gaussian(rng, shape, spread=40)
        k_stream, v_stream = escape_stream(k_plane), escape_stream(v_plane)
        lines = len(k_stream) // LINE_BYTES
        assert lines * LINE_BYTES == ESCAPE_BITS * config.page * config.head_dim // 8, "escape stream length"
        for stream, plane in ((k_stream, k_plane), (v_stream, v_plane)):
            decoded = codec.decode_plane(stream, plane.size)
            assert np.array_equal(decoded, plane.ravel()), "the model decodes the escape stream to other elements"
        say(f"D={config.head_dim} P={config.page}: escape streams of {lines} lines against {config.plane_bytes() // LINE_BYTES} raw")

        # Vary the entry's line counts
        # The largest line count makes a job read 4095 lines a plane, so it runs on the smaller page only
        variants = [
            ("exact length", lines, lines, Status.SUCCESS),
            ("K one line short", lines - 1, lines, Status.DECODE_ERROR),
            ("V one line short", lines, lines - 1, Status.DECODE_ERROR),
            ("both one line long", lines + 1, lines + 1, Status.SUCCESS),
        ]
        if slot == 0:
            variants.append(("largest line count", MAX_LINE_FIELD, MAX_LINE_FIELD, Status.SUCCESS))
        else:
            variants.remove(("V one line short", lines, lines - 1, Status.DECODE_ERROR))
        for label, k_lines, v_lines, status in variants:
            number += 1
            seq = bench.host.new_sequence(600 + number, config)
            bench.host.fill_random(seq, 3 * config.page, rng)
            set_block(bench, seq, 1, k_plane, v_plane)
            place_streams(bench, seq, 1, k_stream, v_stream, k_lines, v_lines)
            name = f"D={config.head_dim} P={config.page} escape block, {label}"
            qtok = min(8, 64 // config.group)
            whole = await bench.submit(slot, bench.attention(seq, slot, rng, qtok=qtok, start=0, end=seq.length, qpos0=seq.length - qtok), label=name)
            bench.expect_status(whole, status)
            if k_lines != MAX_LINE_FIELD:
                inside = await bench.submit((slot + 2) % 4, bench.attention(seq, slot, rng, qtok=2, start=config.page + 3, end=2 * config.page - 1, qpos0=2 * config.page - 3), label=f"{name}, range inside the block")
                bench.expect_status(inside, status)
            past = await bench.submit(3, bench.attention(seq, slot, rng, qtok=1, start=2 * config.page, end=seq.length), label=f"{name}, range past the block")
            bench.expect_status(past, Status.SUCCESS)
            checks.append((seq, name, status == Status.SUCCESS))
        await bench.wait()
        say(f"D={config.head_dim} P={config.page}: {len(variants)} line counts done by cycle {env.cycle}")

    for seq, name, whole in checks:
        check_plane_reads(bench, seq, 1, whole, problems, name)
    final_check(bench, problems, "escape on every element")
    await env.finish()


@cocotb.test()
async def rice_parameter_limits(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(602)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=32)
    await bench.program_slot(0, config)
    shape = (config.page, config.head_dim)
    steps = config.page * config.head_dim // LANES

    # Build planes and their parameter checks
    jumps = range(8, steps, 40)
    zero_plane = np.zeros(shape, dtype=np.uint16)
    kinds = (
        ("every delta zero", unit_exponent_plane(rng, shape), unit_exponent_plane(rng, shape), lambda mapped, parameters: (parameters[4:] == 0).all()),
        ("jumps coded with the parameter at 0", sparse_jump_plane(rng, shape, jumps), sparse_jump_plane(rng, shape, jumps), lambda mapped, parameters: all((parameters[step : step + 2] == 0).all() and (mapped[step] >= 8).all() for step in jumps)),
        ("exponents 128 apart", alternating_plane(rng, shape, 63, 191), alternating_plane(rng, shape, 1, 129), lambda mapped, parameters: (parameters[2:] == 7).all()),
        ("zeros of both signs", zero_plane, zero_plane | (np.uint16(0x8000) * (rng.random(shape) < 0.5)).astype(np.uint16), lambda mapped, parameters: (parameters[2:5] == 7).all()),
    )
    problems = []
    number = 0
    for kind, k_plane, v_plane, expectation in kinds:
        for plane in (k_plane, v_plane):
            mapped, _ = split_plane(plane)
            parameters = rice_parameters(mapped)
            assert expectation(mapped, parameters), f"{kind}: the plane does not give the Rice parameters the case needs"
            assert rice_stream(plane) == codec.encode_plane(plane.ravel()), f"{kind}: the model encoder differs from the format rules"
        escapes = int(((mapped >> parameters) >= 8).sum())
        k_stream, v_stream = codec.encode_planes(np.stack([k_plane.ravel(), v_plane.ravel()]))
        lines = (len(k_stream) // LINE_BYTES, len(v_stream) // LINE_BYTES)
        say(f"{kind}: K {lines[0]} and V {lines[1]} lines of {config.plane_bytes() // LINE_BYTES}, {escapes} escapes in V")

        # Fill lane tails and padding with ones, which the encoder never writes
        k_ones, v_ones = rice_stream(k_plane, tail="1"), rice_stream(v_plane, tail="1")
        for stream, plane in ((k_ones, k_plane), (v_ones, v_plane)):
            assert np.array_equal(codec.decode_plane(stream, plane.size), plane.ravel()), f"{kind}: the model decodes the stream with trailing ones to other elements"

        # Escape every fourth K lane and the upper V lanes
        k_mixed, v_mixed = mixed_stream(k_plane, range(0, LANES, 4)), mixed_stream(v_plane, range(LANES // 2, LANES))
        for stream, plane in ((k_mixed, k_plane), (v_mixed, v_plane)):
            assert np.array_equal(codec.decode_plane(stream, plane.size), plane.ravel()), f"{kind}: the model decodes the mixed stream to other elements"
        mixed_lines = (len(k_mixed) // LINE_BYTES, len(v_mixed) // LINE_BYTES)

        variants = [
            ("exact length", k_stream, v_stream, lines, Status.SUCCESS),
            ("one line long", k_stream, v_stream, (lines[0] + 1, lines[1] + 1), Status.SUCCESS),
            ("K one line short", k_stream, v_stream, (lines[0] - 1, lines[1]), Status.DECODE_ERROR),
            ("ones after the last codes", k_ones, v_ones, lines, Status.SUCCESS),
            ("escapes in some lanes", k_mixed, v_mixed, mixed_lines, Status.SUCCESS),
        ]
        if kind == kinds[0][0]:
            variants.append(("escapes in some lanes, V one line short", k_mixed, v_mixed, (mixed_lines[0], mixed_lines[1] - 1), Status.DECODE_ERROR))
            variants.append(("V shorter than the first two words of every lane", k_stream, v_stream, (lines[0], 3), Status.DECODE_ERROR))
        for label, k_data, v_data, (k_lines, v_lines), status in variants:
            number += 1
            seq = bench.host.new_sequence(620 + number, config)
            bench.host.fill_random(seq, 2 * config.page + 9, rng)
            set_block(bench, seq, 1, k_plane, v_plane)
            place_streams(bench, seq, 1, k_data, v_data, k_lines, v_lines)
            job = await bench.submit(number % 4, bench.attention(seq, 0, rng, qtok=4, start=5, end=seq.length, qpos0=seq.length - 4), label=f"{kind}, {label}")
            bench.expect_status(job, status)
    await bench.wait()
    say(f"{number} compressed blocks decoded by cycle {env.cycle}")
    final_check(bench, problems, "Rice parameter limits")
    await env.finish()


@cocotb.test()
async def compress_special_values(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(603)
    configs = [SlotConfig(head_dim=64, group=4, page=16), SlotConfig(head_dim=head_dim_for_build(128), group=2, page=32)]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    problems = []
    for slot, config in enumerate(configs):
        shape = (config.page, config.head_dim)
        seq = bench.host.new_sequence(640 + slot, config)
        bench.host.fill_random(seq, 5 * config.page, rng)

        # Scatter special patterns in block 0, in K on tokens 5 and 11 only
        specials = np.array(SPECIAL_BITS, dtype=np.uint16)
        v_plane = gaussian(rng, shape)
        spots = rng.choice(v_plane.size, size=4 * specials.size, replace=False)
        v_plane.ravel()[spots] = np.resize(specials, spots.size)
        k_plane = gaussian(rng, shape)
        k_plane[5, : specials.size] = specials
        k_plane[11, -specials.size :] = specials
        set_block(bench, seq, 0, k_plane, v_plane)

        # Alternate exponents 1 and 254 in V, 0 and 128 in K
        set_block(bench, seq, 1, alternating_plane(rng, shape, 0, 128), alternating_plane(rng, shape, 1, 254))

        # Fill block 2 with NaN payloads and subnormals
        nan_payloads = bf16_of(rng.integers(0, 2, shape), 255, rng.integers(1, 128, shape))
        subnormals = bf16_of(rng.integers(0, 2, shape), 0, rng.integers(0, 128, shape))
        set_block(bench, seq, 2, subnormals, nan_payloads)

        # Alternate exponents 0 and 255
        set_block(bench, seq, 3, alternating_plane(rng, shape, 0, 255), alternating_plane(rng, shape, 255, 0))

        # Store every exponent-255 and subnormal pattern
        everything = np.arange(1 << 16, dtype=np.uint32)
        pool = everything[((everything >> 7) & 0xFF) % 255 == 0].astype(np.uint16)
        set_block(bench, seq, 4, np.resize(pool, shape), np.resize(pool[::-1], shape))

        # Attend over the raw pages
        ranges = [(0, seq.length, "whole range"), (12, config.page, "block 0 past the special K tokens"), (config.page, 2 * config.page, "block 1"), (2 * config.page, 3 * config.page, "block 2")]
        queries = [bench.query(rng, slot, 2) for _ in ranges]
        raw_jobs = []
        for (start, end, label), query in zip(ranges, queries):
            descriptor = bench.host.attention_job(seq, slot, query, start, end, end - 2)
            raw_jobs.append(await bench.submit(slot, descriptor, label=f"D={config.head_dim} raw pages, {label}"))
        await wait_jobs(bench, raw_jobs)
        say(f"D={config.head_dim}: attention over the raw special pages done by cycle {env.cycle}")

        # Compress against the model
        work = await compress_blocks(bench, seq, slot, range(5), queue=2)
        for block, _, job in work:
            record = job.record
            say(f"D={config.head_dim} block {block}: compress gives format {record.result_format}, K {record.k_lines} and V {record.v_lines} lines")
        await take_into_use(bench, seq, work, queue=slot)

        # Repeat the queries on the compressed pages
        compressed_jobs = []
        for (start, end, label), query in zip(ranges, queries):
            descriptor = bench.host.attention_job(seq, slot, query, start, end, end - 2)
            compressed_jobs.append(await bench.submit(slot, descriptor, label=f"D={config.head_dim} compressed pages, {label}"))
        await wait_jobs(bench, compressed_jobs)
        say(f"D={config.head_dim}: attention over the compressed special pages done by cycle {env.cycle}")

        # Compare raw and compressed results
        for raw, compressed in zip(raw_jobs, compressed_jobs):
            if raw.record.status != compressed.record.status:
                problems.append(f"{compressed.label}: {compressed.record.status_name}, the raw pages gave {raw.record.status_name}")
                continue
            for name, before, after in zip(("outputs", "LSE"), outputs(bench, raw), outputs(bench, compressed)):
                if not np.array_equal(before, after):
                    problems.append(f"{compressed.label}: {name} differ from the raw pages at {np.argwhere(before != after)[:3].tolist()}")
    await bench.wait()
    final_check(bench, problems, "compress of special values")
    await env.finish()


def plane_with_lines(rng, shape, target):
    """A plane whose stream takes exactly target lines: a smooth plane with a prefix of random bits."""
    base = to_bf16_bits(rng.standard_normal(shape)).ravel()
    noise = rng.integers(0, 1 << 16, base.size).astype(np.uint16)

    def lines(count):
        plane = base.copy()
        plane[:count] = noise[:count]
        return len(codec.encode_plane(plane.ravel())) // LINE_BYTES, plane

    low, high = 0, base.size
    while low < high:
        middle = (low + high) // 2
        if lines(middle)[0] >= target:
            high = middle
        else:
            low = middle + 1
    found, plane = lines(low)
    assert found == target, f"no plane of exactly {target} lines, nearest {found}"
    return plane.reshape(shape)


@cocotb.test()
async def compress_length_boundary(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(604)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=32)
    await bench.program_slot(0, config)
    shape = (config.page, config.head_dim)
    raw_lines = config.plane_bytes() // LINE_BYTES

    # Find planes at and one line over the raw length
    exact = plane_with_lines(rng, shape, raw_lines)
    longer = plane_with_lines(rng, shape, raw_lines + 1)
    small = to_bf16_bits(rng.standard_normal(shape))
    pages = (
        ("K at the raw length", exact, small, PageFormat.COMPRESSED),
        ("K one line over", longer, small, PageFormat.BF16),
        ("V at the raw length", small, exact, PageFormat.COMPRESSED),
        ("V one line over", small, longer, PageFormat.BF16),
        ("both at the raw length", exact, exact, PageFormat.COMPRESSED),
    )
    say(f"planes of {raw_lines} and {raw_lines + 1} lines found for D={config.head_dim} P={config.page}")

    seq = bench.host.new_sequence(660, config)
    bench.host.fill_random(seq, len(pages) * config.page, rng)
    for block, (_, k_plane, v_plane, _) in enumerate(pages):
        set_block(bench, seq, block, k_plane, v_plane)
    work = await compress_blocks(bench, seq, 0, range(len(pages)))

    problems = []
    for (label, _, _, wanted), (block, _, job) in zip(pages, work):
        record = job.record
        say(f"{label}: format {record.result_format}, K {record.k_lines} and V {record.v_lines} lines")
        if record.result_format != wanted:
            problems.append(f"{label}: format {record.result_format}, the length rule gives {int(wanted)}")
        if record.result_format == PageFormat.BF16 and (record.k_lines, record.v_lines) != (raw_lines, raw_lines):
            problems.append(f"{label}: raw fallback reports {record.k_lines} and {record.v_lines} lines, expected {raw_lines}")

    # Compress again through an FP8 slot
    # The FP8 flag must not matter, because compress reads raw BF16 planes of the slot's D and P
    await bench.program_slot(1, SlotConfig(head_dim=config.head_dim, group=4, page=config.page, fp8=True))
    again = await compress_blocks(bench, seq, 1, (1, 4))
    for (block, _, first), (_, _, second) in zip([work[1], work[4]], again):
        fields = [(job.record.result_format, job.record.k_lines, job.record.v_lines) for job in (first, second)]
        if fields[0] != fields[1]:
            problems.append(f"block {block}: the FP8 slot's compress reports {fields[1]}, the BF16 slot's {fields[0]}")
    await take_into_use(bench, seq, work, queue=1)

    # Decode every page, alone and together
    for block, (label, _, _, _) in enumerate(pages):
        await bench.submit(block % 4, bench.attention(seq, 0, rng, qtok=2, start=block * config.page, end=(block + 1) * config.page), label=f"{label}, own block")
    await bench.submit(0, bench.attention(seq, 0, rng, qtok=16, start=1, end=seq.length), label="every block")
    await bench.wait()
    say(f"attention over the boundary pages done by cycle {env.cycle}")

    # Fill the largest page to the raw length
    largest = SlotConfig(head_dim=head_dim_for_build(256), group=2, page=64)
    await bench.program_slot(2, largest)
    shape = (largest.page, largest.head_dim)
    raw_lines = largest.plane_bytes() // LINE_BYTES
    full = bench.host.new_sequence(661, largest)
    bench.host.fill_random(full, largest.page, rng)
    set_block(bench, full, 0, plane_with_lines(rng, shape, raw_lines), plane_with_lines(rng, shape, raw_lines))
    work = await compress_blocks(bench, full, 2, (0,))
    record = work[0][2].record
    say(f"D={largest.head_dim} P={largest.page} at the raw length: format {record.result_format}, K {record.k_lines} and V {record.v_lines} lines")
    if (record.result_format, record.k_lines, record.v_lines) != (PageFormat.COMPRESSED, raw_lines, raw_lines):
        problems.append(f"largest page at the raw length: format {record.result_format} with {record.k_lines} and {record.v_lines} lines, expected compressed with {raw_lines}")
    await take_into_use(bench, full, work, queue=2)
    await bench.submit(2, bench.attention(full, 2, rng, qtok=8, start=0, end=largest.page), label="largest page at the raw length")
    await bench.wait()
    final_check(bench, problems, "compress length boundary")
    await env.finish()


@cocotb.test()
async def decode_with_interleaved_reads(dut):
    # Interleave read data across IDs and slow the V port
    reads = ReadPortConfig(latency=40, latency_jitter=160, interleave=True, rvalid_gap=0.05)
    env = TopEnv(dut, read_config=reads)
    env.mem.r1.config = ReadPortConfig(latency=100, latency_jitter=150, interleave=True, rvalid_gap=0.3, arready_stall=0.2)
    await env.start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([WIDEST]))
    await bench.setup()
    rng = np.random.default_rng(610)
    configs = [SlotConfig(head_dim=head_dim_for_build(128), group=2, page=64), SlotConfig(head_dim=64, group=2, page=16, causal=True)]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    for slot, config in enumerate(configs):
        shape = (config.page, config.head_dim)
        steps = config.page * config.head_dim // LANES
        planes = [
            ("escape codes", gaussian(rng, shape), gaussian(rng, shape, spread=40), escape_stream),
            ("escapes in half the lanes", gaussian(rng, shape, spread=20), sparse_jump_plane(rng, shape, range(8, steps, 40)), lambda plane: mixed_stream(plane, range(0, LANES, 2))),
            ("every delta zero", unit_exponent_plane(rng, shape), unit_exponent_plane(rng, shape), rice_stream),
            ("canonical", gaussian(rng, shape), gaussian(rng, shape, spread=60), rice_stream),
        ]

        # Build a sequence and a copy with a short V plane
        seq = bench.host.new_sequence(800 + slot, config)
        broken = bench.host.new_sequence(810 + slot, config)
        for target in (seq, broken):
            bench.host.fill_random(target, len(planes) * config.page + 7, rng)
        for block, (_, k_plane, v_plane, build) in enumerate(planes):
            k_stream, v_stream = build(k_plane), build(v_plane)
            for target, short in ((seq, 0), (broken, int(block == 2))):
                set_block(bench, target, block, k_plane, v_plane)
                place_streams(bench, target, block, k_stream, v_stream, None, len(v_stream) // LINE_BYTES - short)
        say(f"D={config.head_dim} P={config.page}: {len(planes)} compressed blocks in each of two sequences")

        # Overlap jobs on all rings
        qtok = min(8, 64 // config.group)
        jobs = []
        for round_number in range(2):
            for queue in range(2 * round_number, 2 * round_number + 2):
                first = int(rng.integers(0, seq.length - 1))
                jobs.append(await bench.submit(queue, bench.attention(seq, slot, rng, qtok=1, start=first, end=seq.length), label=f"D={config.head_dim} round {round_number} ring {queue} from token {first}"))
            failing = await bench.submit(round_number, bench.attention(broken, slot, rng, qtok=qtok, start=0, end=broken.length), label=f"D={config.head_dim} round {round_number}, V plane one line short in block 2")
            bench.expect_status(failing, Status.DECODE_ERROR)
        jobs.append(await bench.submit(3, bench.attention(seq, slot, rng, qtok=qtok, start=0, end=seq.length), label=f"D={config.head_dim} every block"))

        # Compress while those jobs run
        if slot == 0:
            source = bench.host.new_sequence(820 + slot, config)
            bench.host.fill_random(source, 2 * config.page, rng)
            for block, (_, k_plane, v_plane, _) in enumerate(planes[:2]):
                set_block(bench, source, block, k_plane, v_plane)
            work = await compress_blocks(bench, source, slot, range(2), queue=slot)
            say(f"D={config.head_dim} P={config.page}: compress done by cycle {env.cycle}, {sum(job.record is None for job in jobs)} attention jobs still open")
            await take_into_use(bench, source, work, queue=slot)
            await bench.submit(slot, bench.attention(source, slot, rng, qtok=qtok, start=0, end=source.length), label=f"D={config.head_dim} compressed by the engine")
        await bench.wait()
        say(f"D={config.head_dim} P={config.page}: jobs done by cycle {env.cycle}")
    final_check(bench, [], "decode with interleaved reads")
    await env.finish()


# Arithmetic limits


def fp8_codes(rng, shape):
    """E4M3 codes over the whole finite range, NaN codes left out."""
    codes = rng.integers(0, 256, shape).astype(np.uint8)
    return np.where((codes & 0x7F) == 0x7F, codes ^ 0x01, codes).astype(np.uint8)


@cocotb.test()
async def fp8_limits(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(605)
    head_dim = head_dim_for_build(128)
    configs = [
        # Overflowing score factor, huge V scale
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, softmax_scale=40.0, k_scale=1.5 * 2.0**127, v_scale=2.0**100, k_inv_scale=2.0**127, v_inv_scale=-1.0),
        # Score factor below the normal range
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, k_scale=2.0**-126, v_scale=2.0**-126, k_inv_scale=2.0**-126, v_inv_scale=1.5 * 2.0**-126),
        # Subnormal scales, read as zeros
        SlotConfig(head_dim=head_dim, group=2, page=32, fp8=True, k_scale=1.0e-45, v_scale=1.0e-45, k_inv_scale=1.0e-45, v_inv_scale=float("nan")),
        # Unit scales
        SlotConfig(head_dim=head_dim, group=8, page=16, fp8=True, softmax_scale=2.0**-12, k_scale=1.0, v_scale=1.0, k_inv_scale=1.0, v_inv_scale=1.0),
        # Infinite K scale, NaN V scale, causal
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, causal=True, k_scale=float("inf"), v_scale=float("nan"), k_inv_scale=1.0, v_inv_scale=1.0),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    problems = []
    checks = []
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(680 + slot, config)
        tokens = 2 * config.page + 5
        k_codes = fp8_codes(rng, (tokens, head_dim))
        v_codes = fp8_codes(rng, (tokens, head_dim))

        # Place saturated, smallest and NaN codes
        k_codes[3] = np.resize(np.array([0x7E, 0xFE], dtype=np.uint8), head_dim)
        v_codes[4] = np.resize(np.array([0x7E, 0x7E, 0xFE], dtype=np.uint8), head_dim)
        k_codes[6] = np.resize(np.array([0x01, 0x81, 0x00, 0x80], dtype=np.uint8), head_dim)
        v_codes[7] = np.resize(np.array([0x01, 0x81, 0x08, 0x80], dtype=np.uint8), head_dim)
        k_codes[1, ::3] = 0x7F
        v_codes[1, 1::3] = 0xFF
        bench.host.extend(seq, k_codes, v_codes)
        label = f"FP8 slot {slot}"
        qtok = 64 // config.group // 4
        await bench.submit(slot % 4, bench.attention(seq, slot, rng, qtok=qtok, start=2, end=tokens), label=f"{label}, NaN token masked")
        await bench.submit(slot % 4, bench.attention(seq, slot, rng, qtok=1, start=0, end=tokens), label=f"{label}, NaN token in range")
        await bench.submit(slot % 4, bench.attention(seq, slot, rng, qtok=qtok, start=2, end=tokens, q_scale=2.0**100), label=f"{label}, queries near 2^100")

        # Append special values
        count = 3
        values = rng.standard_normal((2, count, head_dim)) * 50
        picks = np.array([1000.0, -1000.0, 448.0, 464.0, np.inf, -np.inf, np.nan, -0.0, 0.0, 2.0**-126, -(2.0**-126), 1.0e-40, 2.0**-10, 2.0**-9 * 1.5, 3.0e38, -3.0e38])
        values[:, :, : picks.size] = picks
        k_bits, v_bits = to_bf16_bits(values[0]), to_bf16_bits(values[1])
        qpos0 = seq.length
        bench.host.reserve(seq, count)
        descriptor = bench.attention(seq, slot, rng, qtok=count, start=2, end=qpos0 + count, qpos0=qpos0, new=(k_bits, v_bits))
        bench.host.record_append(seq, k_bits, v_bits)
        job = await bench.submit(slot % 4, descriptor, label=f"{label}, append of special values")
        checks.append((job, seq, qpos0, count, k_bits, v_bits))
        await bench.submit(slot % 4, bench.attention(seq, slot, rng, qtok=1, start=2, end=seq.length), label=f"{label}, decode over the appended rows")

    # Mask rows before the range
    seq = bench.host.new_sequence(690, configs[4])
    bench.host.extend(seq, fp8_codes(rng, (40, head_dim)), fp8_codes(rng, (40, head_dim)))
    causal = []
    for start, qpos0 in ((12, 8), (20, 18), (0, 30)):
        descriptor = bench.host.attention_job(seq, 4, bench.query(rng, 4, 8), start, 40, qpos0)
        causal.append(await bench.submit(0, descriptor, label=f"FP8 slot 4, range from {start}, queries from {qpos0}"))
    await bench.wait()
    say(f"FP8 jobs over {len(configs)} scale corners done by cycle {env.cycle}")
    for job in causal:
        out, lse = outputs(bench, job)
        descriptor = job.descriptor
        masked = [row for row in range(32) if descriptor.qpos0 + row // 4 < descriptor.start]
        want = int(sum(1 << row for row in masked))
        if job.record.masked_rows & want != want:
            problems.append(f"{job.label}: masked_rows 0x{job.record.masked_rows:x}, rows 0x{want:x} see no token")
        for row in masked:
            if out[row].any() or lse[row] != LSE_MINUS_INFINITY:
                problems.append(f"{job.label}: masked row {row} gives outputs {[hex(value) for value in out[row][:2]]} and LSE 0x{lse[row]:08x}")
                break

    # Check codes of NaN and subnormal inverse scales
    job, seq, qpos0, count, k_bits, v_bits = checks[2]
    stored = np.stack([bench.host.memory.read_array(seq.row_address(bench.host.pages, qpos0 + row, 1), np.uint8, (head_dim,)) for row in range(count)])
    if not (stored == 0x7F).all():
        problems.append(f"{job.label}: V codes {sorted(set(stored.ravel().tolist()))[:6]} with a NaN inverse scale, expected 0x7f only")
    stored = np.stack([bench.host.memory.read_array(seq.row_address(bench.host.pages, qpos0 + row, 0), np.uint8, (head_dim,)) for row in range(count)])
    exponent = (k_bits >> 7) & 0xFF
    expected = np.where(exponent == 255, 0x7F, np.where(k_bits >> 15, 0x80, 0x00))
    if not np.array_equal(stored, expected):
        where = np.argwhere(stored != expected)[0]
        problems.append(f"{job.label}: K code 0x{stored[tuple(where)]:02x} for 0x{k_bits[tuple(where)]:04x} with a subnormal inverse scale, expected 0x{expected[tuple(where)]:02x}")
    final_check(bench, problems, "FP8 limits")
    await env.finish()


@cocotb.test()
async def score_overflow(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(606)
    head_dim = 64
    configs = [
        SlotConfig(head_dim=head_dim, group=4, page=16),
        SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=2.0**120),
        SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=0.0),
        SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=-1.0),
        SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=float("nan"), causal=True),
        SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=float("inf"), causal=True),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    # Overflow products on tokens 2 and 6, largest V on tokens 20 to 35
    seq = bench.host.new_sequence(700, configs[0])
    bench.host.fill_random(seq, 64, rng)
    seq.k_bits[2] = to_bf16_bits(np.full(head_dim, 2.0**100))
    seq.k_bits[6] = to_bf16_bits(np.full(head_dim, -(2.0**100)))
    seq.v_bits[20:36] = 0x7F7F
    seq.v_bits[20:36, 1::2] = 0xFF7F

    # Put tiny and cancelling V columns on tokens 48 to 63
    seq.v_bits[48:64, 0] = 0x8080
    seq.v_bits[48, 0] = 0x0000
    seq.v_bits[48:64, 1] = 0x8080
    seq.v_bits[48:64, 2] = 0x0080
    seq.v_bits[48, 2] = 0x8000
    seq.v_bits[48:64, 3] = np.resize(np.array([0x3F80, 0xBF80], dtype=np.uint16), 16)
    seq.v_bits[48:64, 4] = 0x8000
    store_rows(bench, seq, [2, 6, *range(20, 36), *range(48, 64)])
    tiny_columns = np.array([0x8000, 0x8080, 0x0000, 0x0000, 0x0000], dtype=np.uint16)

    def query(kind):
        base = rng.standard_normal((4, head_dim))
        if kind == "large":
            base = np.abs(base) * 2.0**60
            base[1] = -base[1]
            base[2, ::2] = -base[2, ::2]
        return to_bf16_bits(base)

    jobs = []
    for slot, config in enumerate(configs[:4]):
        name = f"score factor {config.score_scale:.3g}"
        for kind in ("normal", "large"):
            for start, end, what in ((0, 16, "overflowing tokens"), (6, 7, "only the negative token"), (16, 48, "largest V"), (20, 21, "one largest V"), (48, 64, "smallest V")):
                descriptor = bench.host.attention_job(seq, slot, query(kind), start, end, end - 1)
                jobs.append((await bench.submit(slot, descriptor, label=f"{name}, {kind} queries, {what}"), kind))

    # Run NaN and infinite score factors
    causal = []
    for slot in (4, 5):
        for start, qpos0 in ((10, 7), (0, 0), (30, 27)):
            descriptor = bench.host.attention_job(seq, slot, to_bf16_bits(rng.standard_normal((16, head_dim))), start, 48, qpos0)
            causal.append(await bench.submit(slot % 4, descriptor, label=f"score factor {configs[slot].score_scale}, range from {start}, queries from {qpos0}"))

    # Rescale an infinite O by a later maximum
    # A maximum 256 higher gives alpha = +0, and +0 times infinity is NaN, so columns 0 and 1 turn NaN
    unit = SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=float(1.0 / np.log2(np.e)))
    await bench.program_slot(6, unit)
    rescales = []
    for k_value, wanted in ((1.0, (0x7F80, 0xFF80)), (4.0, (BF16_NAN, BF16_NAN))):
        jump = bench.host.new_sequence(710 + len(rescales), unit)
        bench.host.fill_random(jump, 32, rng)
        jump.k_bits[:16] = 0
        jump.k_bits[16:32] = to_bf16_bits(np.full((16, head_dim), k_value))
        jump.v_bits[:16, 0] = 0x7F7F
        jump.v_bits[:16, 1] = 0xFF7F
        store_rows(bench, jump, range(32))
        descriptor = bench.host.attention_job(jump, 6, to_bf16_bits(np.ones((4, head_dim))), 0, 32, 31)
        job = await bench.submit(2, descriptor, label=f"infinite O rescaled by a maximum {int(k_value * head_dim)} higher")
        rescales.append((job, wanted))
    await bench.wait()
    say(f"{len(jobs) + len(causal) + len(rescales)} overflow jobs done by cycle {env.cycle}")

    # Check outcomes the FP32 rules fix
    problems = []
    for job, kind in jobs:
        out, lse = outputs(bench, job)
        descriptor = job.descriptor
        config = bench.host.slots[descriptor.slot]
        if (descriptor.start, descriptor.end) == (6, 7) and kind == "large" and config.score_scale > 0:
            # Rows 0 and 3 score only minus infinity
            if job.record.masked_rows != 0b1001:
                problems.append(f"{job.label}: masked_rows 0x{job.record.masked_rows:x}, rows 0 and 3 score only minus infinity")
            for row in (0, 3):
                if out[row].any() or lse[row] != LSE_MINUS_INFINITY:
                    problems.append(f"{job.label}: row {row} gives outputs {out[row][:2]} and LSE 0x{lse[row]:08x}, expected +0 and 0x{LSE_MINUS_INFINITY:08x}")
        if (descriptor.start, descriptor.end) == (20, 21) and abs(config.score_scale) < 2.0:
            # Expect the V row itself
            for row in range(4):
                if not np.array_equal(out[row], seq.v_bits[20]):
                    problems.append(f"{job.label}: row {row} outputs {[hex(value) for value in out[row][:2]]}, expected the V row {[hex(value) for value in seq.v_bits[20][:2]]}")
        if (descriptor.start, descriptor.end) == (48, 64) and config.score_scale == 0.0:
            # Expect flushed, kept and cancelled means
            for row in range(4):
                if not np.array_equal(out[row, : tiny_columns.size], tiny_columns):
                    problems.append(f"{job.label}: row {row} starts {[hex(value) for value in out[row, : tiny_columns.size]]}, expected {[hex(value) for value in tiny_columns]}")
        if (descriptor.start, descriptor.end) == (16, 48) and config.score_scale == 0.0:
            # Expect overflowed columns
            column_inf = np.where(seq.v_bits[20] >> 15, 0xFF80, 0x7F80)
            for row in range(4):
                if not np.array_equal(out[row], column_inf):
                    problems.append(f"{job.label}: row {row} outputs {[hex(value) for value in out[row][:2]]}, expected infinities")
    # Check the rescaled infinities
    for job, wanted in rescales:
        out, _ = outputs(bench, job)
        for row in range(4):
            if tuple(int(value) for value in out[row, :2]) != wanted:
                problems.append(f"{job.label}: row {row} columns 0 and 1 give {[hex(value) for value in out[row, :2]]}, expected {[hex(value) for value in wanted]}")
    for job in causal:
        out, lse = outputs(bench, job)
        descriptor = job.descriptor
        masked = [row for row in range(16) if descriptor.qpos0 + row // 4 < descriptor.start]
        want = int(sum(1 << row for row in masked))
        # An infinite factor also masks rows whose scores are all negative
        got = job.record.masked_rows if descriptor.slot == 4 else job.record.masked_rows & want
        if got != want:
            problems.append(f"{job.label}: masked_rows 0x{job.record.masked_rows:x}, expected 0x{want:x}")
        for row in masked:
            if out[row].any() or lse[row] != LSE_MINUS_INFINITY:
                problems.append(f"{job.label}: masked row {row} gives outputs {[hex(value) for value in out[row][:2]]} and LSE 0x{lse[row]:08x}")
    final_check(bench, problems, "score overflow")
    await env.finish()


@cocotb.test()
async def single_unmasked_token(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(607)
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=4, page=16, causal=True, window=1),
        SlotConfig(head_dim=head_dim, group=2, page=32, fp8=True, causal=True, window=1, k_scale=0.25, v_scale=1.0),
        SlotConfig(head_dim=head_dim, group=4, page=16),
        # V scales that round 1.0 to a BF16 tie at the top, and just below it
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, causal=True, window=1, v_scale=bits_f32(0x7F7F8000), v_inv_scale=1.0),
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, causal=True, window=1, v_scale=bits_f32(0x7F7F7FFF), v_inv_scale=1.0),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    # Put zeros, a subnormal, an infinity and a NaN in V
    seq = bench.host.new_sequence(720, configs[0])
    bench.host.fill_random(seq, 80, rng)
    seq.v_bits[:, :5] = (0x8000, 0x0000, 0x8001, 0x7F80, 0xFFC3)
    store_rows(bench, seq, range(80))
    compressed = bench.host.new_sequence(721, configs[0])
    bench.host.fill_random(compressed, 80, rng)
    for block in range(5):
        k_plane, v_plane = block_planes(bench, compressed, block)
        k_stream, v_stream = codec.encode_planes(np.stack([k_plane, v_plane]))
        place_streams(bench, compressed, block, k_stream, v_stream)
    fp8 = bench.host.new_sequence(722, configs[1])
    bench.host.fill_random(fp8, 80, rng)

    jobs = []
    for slot, target, label in ((0, seq, "BF16"), (0, compressed, "compressed"), (1, fp8, "FP8")):
        config = configs[slot]
        qtok = 64 // config.group // 2
        for qpos0 in (9, 80 - qtok):
            job = await bench.submit(slot, bench.attention(target, slot, rng, qtok=qtok, start=0, end=80, qpos0=qpos0), label=f"{label} window of one token from position {qpos0}")
            jobs.append((job, target, config.group))
    for start in (0, 47, 79):
        job = await bench.submit(2, bench.attention(seq, 2, rng, qtok=16, start=start, end=start + 1, qpos0=60), label=f"range of the single token {start}")
        jobs.append((job, seq, 4))

    # Score -0 against positive queries
    # The LSE is then mul(add(-0, log2(1.0)), LN2), and log2(1.0) is +0, so it must read +0
    signed = bench.host.new_sequence(724, configs[0])
    bench.host.extend(signed, np.full((32, head_dim), 0x8000, dtype=np.uint16), to_bf16_bits(rng.standard_normal((32, head_dim))))
    positive = to_bf16_bits(np.abs(rng.standard_normal((64, head_dim))) + 0.5)
    zero_score = await bench.submit(0, bench.host.attention_job(signed, 0, positive, 0, 32, 12), label="single tokens that score -0")
    jobs.append((zero_score, signed, 4))

    # Scale V codes of 1.0 and -1.0
    ones = bench.host.new_sequence(723, configs[3])
    unit_codes = np.resize(np.array([0x38, 0xB8], dtype=np.uint8), (32, head_dim))
    bench.host.extend(ones, fp8_codes(rng, (32, head_dim)), unit_codes)
    rounding = []
    for slot, wanted in ((3, (0x7F80, 0xFF80)), (4, (0x7F7F, 0xFF7F))):
        job = await bench.submit(slot % 4, bench.attention(ones, slot, rng, qtok=16, start=0, end=32, qpos0=8), label=f"FP8 V scale 0x{f32_bits(configs[slot].v_scale):08x} on a single token")
        rounding.append((job, np.resize(np.array(wanted, dtype=np.uint16), head_dim)))
    await bench.wait()
    say(f"{len(jobs) + len(rounding)} single-token jobs done by cycle {env.cycle}")

    # Expect each row's V row
    problems = []
    for job, target, group in jobs:
        out, _ = outputs(bench, job)
        descriptor = job.descriptor
        values = target.v_bits
        if target.config.fp8:
            values = to_bf16_bits(values.view(E4M3).astype(np.float32))
        for row in range(out.shape[0]):
            position = descriptor.start if descriptor.end - descriptor.start == 1 else descriptor.qpos0 + row // group
            v_row = values[position].astype(np.int64)
            exponent = (v_row >> 7) & 0xFF
            want = np.where(exponent == 0, 0, np.where((exponent == 255) & (v_row & 0x7F != 0), BF16_NAN, v_row))
            if not np.array_equal(out[row], want):
                column = int(np.flatnonzero(out[row] != want)[0])
                problems.append(f"{job.label}: row {row} element {column} is 0x{out[row][column]:04x}, the V element of token {position} is 0x{v_row[column]:04x}")
                break
        if job.record.masked_rows:
            problems.append(f"{job.label}: masked_rows 0x{job.record.masked_rows:x} with one token per row")
    _, lse = outputs(bench, zero_score)
    if lse.any():
        problems.append(f"{zero_score.label}: LSE 0x{lse[np.flatnonzero(lse)[0]]:08x}, expected +0 in every row")
    for job, wanted in rounding:
        out, _ = outputs(bench, job)
        rows = [row for row in range(out.shape[0]) if not np.array_equal(out[row], wanted)]
        if rows:
            problems.append(f"{job.label}: row {rows[0]} gives {[hex(value) for value in out[rows[0]][:2]]}, expected {[hex(value) for value in wanted[:2]]}")
    final_check(bench, problems, "single unmasked token")
    await env.finish()


@cocotb.test()
async def special_operands(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(608)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=4, page=16)
    await bench.program_slot(0, config)

    # Copy a sequence and add NaN and infinity
    clean = bench.host.new_sequence(740, config)
    bench.host.fill_random(clean, 40, rng)
    dirty = bench.host.new_sequence(741, config)
    bench.host.extend(dirty, clean.k_bits.copy(), clean.v_bits.copy())
    dirty.k_bits[3, 7] = 0x7FC1
    dirty.k_bits[9, 0] = 0x7F80
    dirty.k_bits[9, 1] = 0xFF80
    dirty.v_bits[12, 1] = 0x7F80
    dirty.v_bits[13, 2] = 0xFF80
    dirty.v_bits[14, 2] = 0x7F80
    dirty.v_bits[15, 3] = 0xFFC0
    store_rows(bench, dirty, (3, 9, 12, 13, 14, 15))

    # Build special query rows
    query = to_bf16_bits(rng.standard_normal((16, head_dim)))
    query[0, 5] = 0x7FC0
    query[1, 4] = 0x7F80
    query[2] = 0
    query[3] = 0x8000
    query[4] = 0x0001
    query[5] = 0x807F
    query[6, 0] = 0xFF81

    ranges = ((10, 40, "K specials masked"), (16, 40, "no special token"), (0, 40, "every special token"), (4, 9, "tokens between the specials"), (9, 10, "the infinite K token alone"))
    pairs = []
    for start, end, label in ranges:
        jobs = []
        for seq in (clean, dirty):
            descriptor = bench.host.attention_job(seq, 0, query, start, end, end - 4)
            jobs.append(await bench.submit(len(pairs) % 4, descriptor, label=f"sequence {seq.sequence}, {label}"))
        pairs.append((start, end, jobs))
    await bench.wait()
    say(f"{2 * len(pairs)} jobs with special operands done by cycle {env.cycle}")

    problems = []
    nan_rows = (0, 6)
    for start, end, (clean_job, dirty_job) in pairs:
        out, lse = outputs(bench, dirty_job)

        # Check NaN query rows
        for row in nan_rows:
            if not (out[row] == BF16_NAN).all() or lse[row] != F32_NAN:
                problems.append(f"{dirty_job.label}: row {row} with a NaN query gives {[hex(value) for value in out[row][:3]]} and LSE 0x{lse[row]:08x}")

        # Compare zero and subnormal rows
        for row in (3, 4, 5):
            if not np.array_equal(out[row], out[2]) or lse[row] != lse[2]:
                problems.append(f"{dirty_job.label}: row {row} of zeros or subnormals differs from row 2 of +0")

        # Compare against the clean sequence
        before = outputs(bench, clean_job)
        if (start, end) in ((16, 40), (4, 9)):
            for name, clean_value, dirty_value in zip(("outputs", "LSE"), before, (out, lse)):
                if not np.array_equal(clean_value, dirty_value):
                    problems.append(f"{dirty_job.label}: {name} differ from the clean sequence")
        if (start, end) == (10, 40):
            untouched = [column for column in range(head_dim) if column not in (1, 2, 3)]
            if not np.array_equal(before[0][:, untouched], out[:, untouched]) or not np.array_equal(before[1], lse):
                problems.append(f"{dirty_job.label}: masked NaN and infinity K tokens changed columns or LSE that the V specials do not reach")
    final_check(bench, problems, "special operands")
    await env.finish()


@cocotb.test()
async def masked_row_lse(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(609)
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=4, page=16, causal=True),
        SlotConfig(head_dim=head_dim, group=4, page=16, causal=True, window=3),
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, k_scale=1.0, v_scale=1.0),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    seq = bench.host.new_sequence(760, configs[0])
    bench.host.fill_random(seq, 64, rng)

    # Score tokens 32 to 47 at minus infinity
    seq.k_bits[32:48] = 0xFF80
    store_rows(bench, seq, range(32, 48))
    lonely = bench.host.new_sequence(761, configs[0])
    bench.host.fill_random(lonely, 32, rng)
    for block in range(2):
        k_plane, v_plane = block_planes(bench, lonely, block)
        k_stream, v_stream = codec.encode_planes(np.stack([k_plane, v_plane]))
        place_streams(bench, lonely, block, k_stream, v_stream)
    fp8 = bench.host.new_sequence(762, configs[2])
    codes = fp8_codes(rng, (32, head_dim))
    codes[16:] = 0xFE
    bench.host.extend(fp8, codes, fp8_codes(rng, (32, head_dim)))

    positive = to_bf16_bits(np.abs(rng.standard_normal((64, head_dim))) + 0.5)
    huge = to_bf16_bits(np.full((64, head_dim), 2.0**120))

    # Put NaN and infinity in masked and live rows
    special = positive.copy()
    special[0:8, 3] = 0x7FC0
    special[8:16, 5] = 0x7F80
    special[16:24, 7] = 0xFF80
    special[40:48, 1] = 0xFFC0
    cases = [
        # (sequence, slot, query, start, end, qpos0, rows masked by the rules)
        (seq, 0, special, 37, 37, 20, ALL_ROWS, "empty range inside a block, NaN and infinite queries"),
        (lonely, 0, positive, 32, 32, 0, ALL_ROWS, "empty range past the compressed blocks"),
        (seq, 0, special, 20, 40, 12, FIRST_EIGHT_TOKENS, "causal rows before the range, NaN and infinite queries"),
        (seq, 1, positive, 0, 64, 40, FIRST_EIGHT_TOKENS, "window over minus-infinity scores"),
        (seq, 0, positive, 32, 48, 47, ALL_ROWS, "every contributing score minus infinity"),
        (lonely, 0, positive, 0, 32, 3, 0, "compressed pages, causal start"),
        (fp8, 2, huge, 16, 32, 31, ALL_ROWS, "FP8 scores that overflow to minus infinity"),
        (fp8, 2, huge, 0, 32, 31, 0, "FP8 overflow next to finite scores"),
    ]
    jobs = []
    for target, slot, query, start, end, qpos0, masked, label in cases:
        descriptor = bench.host.attention_job(target, slot, query, start, end, qpos0)
        jobs.append((await bench.submit(slot, descriptor, label=label), masked))
    await bench.wait()
    say(f"{len(jobs)} jobs with masked rows done by cycle {env.cycle}")

    # Check masked rows
    problems = []
    for job, masked in jobs:
        out, lse = outputs(bench, job)
        if job.result.record.masked_rows != masked:
            problems.append(f"{job.label}: the model masks rows 0x{job.result.record.masked_rows:x}, the rules give 0x{masked:x}")
        if job.record.masked_rows != masked:
            problems.append(f"{job.label}: masked_rows 0x{job.record.masked_rows:x}, expected 0x{masked:x}")
        for row in range(out.shape[0]):
            if masked >> row & 1 and (out[row].any() or lse[row] != LSE_MINUS_INFINITY):
                problems.append(f"{job.label}: masked row {row} gives outputs {[hex(value) for value in out[row][:2]]} and LSE 0x{lse[row]:08x}")
                break
    final_check(bench, problems, "masked row LSE")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_codec_limits(config, case):
    run_cocotb("test_codec_limits", config, testcase=case)


@pytest.mark.parametrize("head_dim, page", [(64, 16), (128, 32), (256, 64)])
def test_stream_rules(head_dim, page):
    """Streams built here from the format rules match the model encoder, and escape streams decode."""
    rng = np.random.default_rng(head_dim + page)
    shape = (page, head_dim)
    for plane in (gaussian(rng, shape), gaussian(rng, shape, spread=60), rng.integers(0, 1 << 16, shape).astype(np.uint16), unit_exponent_plane(rng, shape)):
        assert rice_stream(plane) == codec.encode_plane(plane.ravel())
        stream = escape_stream(plane)
        assert len(stream) == ESCAPE_BITS * plane.size // 8
        assert np.array_equal(codec.decode_plane(stream, plane.size), plane.ravel())
