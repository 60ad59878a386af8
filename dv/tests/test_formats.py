"""FP8 and compressed pages, and format mismatches"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, frame_span, head_dim_for_build, service_until, start_bench
from sk_model import codec

from sk_tb.bench import figure
from sk_tb.host import (
    LINE_BYTES,
    CompressDescriptor,
    InvalidateDescriptor,
    PageFormat,
    SlotConfig,
    Status,
    to_bf16_bits,
    to_e4m3_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

RESERVED_FORMAT = 3

# Values that quantize to saturated, NaN, signed-zero, subnormal and tie codes once scaled by 2
SPECIAL_VALUES = (1000.0, -1000.0, 224.0, 232.0, np.inf, -np.inf, np.nan, -0.0, 0.0, 1.0e-3, -1.0e-3, 2.0**-11, 0.53125, 0.59375, -0.53125, 1.0e-40)

# E4M3 codes those values must give with an inverse scale of 2
SPECIAL_CODES = (0x7E, 0xFE, 0x7E, 0x7E, 0x7E, 0xFE, 0x7F, 0x80, 0x00, 0x01, 0x81, 0x00, 0x38, 0x3A, 0xB8, 0x00)


def fp8_slots():
    return [
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16, fp8=True, k_scale=0.1, v_scale=3.7),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=32, fp8=True, causal=True, k_scale=1.0 / 3.0, v_scale=0.02),
        SlotConfig(head_dim=head_dim_for_build(256), group=2, page=64, fp8=True, window=40, k_scale=5.5, v_scale=0.6, softmax_scale=0.3),
    ]


def compress_block(bench, seq, block, k_short=0, v_short=0, k_extra=0):
    """Replace one BF16 block by the model encoder's planes, with an entry that may give fewer or more lines than the stream."""
    planes = np.stack([bench.host.read_plane(seq, block, plane).ravel() for plane in (0, 1)])
    k_stream, v_stream = codec.encode_planes(planes)
    bench.host.set_compressed(seq, block, k_stream + bytes(k_extra * LINE_BYTES), v_stream)
    entry = seq.entries[block]
    entry.k_lines -= k_short
    entry.v_lines -= v_short
    bench.host.write_entry(seq, block)
    return len(k_stream) // LINE_BYTES, len(v_stream) // LINE_BYTES


def write_rows(bench, seq, rows):
    """Write rows of the host view into the pages."""
    for position in rows:
        for plane, bits in ((0, seq.k_bits), (1, seq.v_bits)):
            bench.host.memory.write(seq.row_address(bench.host.pages, position, plane), bits[position].tobytes())


async def wait_jobs(bench, jobs):
    await service_until(bench, lambda: all(job.record for job in jobs), what="the records")


@cocotb.test()
async def fp8_decode_and_prefill(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(221)
    configs = fp8_slots()
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(50 + slot, config)
        bench.host.fill_random(seq, 3 * config.page + 5, rng, scale=2.0)
        bench.poison_rows(seq, seq.length, 4 * config.page)
        label = f"FP8 D={config.head_dim} G={config.group} P={config.page}"
        qtok = min(16, 64 // config.group)
        await bench.submit(slot, bench.attention(seq, slot, rng), label=f"{label} decode")
        await bench.submit(slot, bench.attention(seq, slot, rng, qtok=qtok, start=config.page // 2 + 1, end=seq.length, qpos0=seq.length - qtok), label=f"{label} prefill chunk")
        await bench.submit(slot, bench.attention(seq, slot, rng, qtok=3, start=7, end=config.page + 9, qpos0=config.page + 6), label=f"{label} short range")

    # Add extreme and NaN codes
    config = configs[0]
    seq = bench.host.new_sequence(60, config)
    bench.host.fill_random(seq, 40, rng)
    specials = np.array([0x7E, 0xFE, 0x01, 0x81, 0x00, 0x80, 0x77, 0xF7], dtype=np.uint8)
    seq.k_bits[3, : specials.size] = specials
    seq.v_bits[5, : specials.size] = specials
    seq.v_bits[7, 9] = 0x7F
    seq.k_bits[30:40, 0] = 0xFF
    for position in (3, 5, 7, *range(30, 40)):
        for plane, rows in ((0, seq.k_bits), (1, seq.v_bits)):
            bench.host.memory.write(seq.row_address(bench.host.pages, position, plane), rows[position].tobytes())
    await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=30, qpos0=28), label="FP8 extreme codes and a NaN in V, NaN K rows masked")
    await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=25, end=40, qpos0=39), label="FP8 NaN codes in K of unmasked tokens")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def fp8_appends(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(222)
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.5, v_scale=0.5, k_inv_scale=2.0, v_inv_scale=2.0),
        SlotConfig(head_dim=head_dim, group=4, page=32, fp8=True, k_scale=0.7, v_scale=3.0, k_inv_scale=1.3, v_inv_scale=0.3),
        SlotConfig(head_dim=head_dim, group=1, page=16, fp8=True, k_scale=1.0, v_scale=1.0, k_inv_scale=float("inf"), v_inv_scale=0.0),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    problems = []
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(70 + slot, config)
        bench.host.fill_random(seq, config.page - 2, rng)

        # Append special values across a page boundary
        count = 4
        k = rng.standard_normal((count, head_dim)) * 3
        v = rng.standard_normal((count, head_dim)) * 3
        k[:, : len(SPECIAL_VALUES)] = SPECIAL_VALUES
        v[:, -len(SPECIAL_VALUES) :] = SPECIAL_VALUES
        k_bits, v_bits = to_bf16_bits(k), to_bf16_bits(v)
        qpos0 = seq.length
        bench.host.reserve(seq, count)
        bench.poison_rows(seq, qpos0, qpos0 + count)
        descriptor = bench.attention(seq, slot, rng, qtok=count, start=0, end=qpos0 + count, qpos0=qpos0, new=(k_bits, v_bits))
        bench.host.record_append(seq, k_bits, v_bits)
        job = await bench.submit(slot, descriptor, label=f"FP8 append of special values, slot {slot}")
        later = await bench.submit(slot, bench.appending(seq, slot, rng, 1), label=f"FP8 append of the next row, slot {slot}")
        await wait_jobs(bench, [job, later])

        # Check the first slot's codes by hand
        if slot == 0:
            for plane, columns in ((0, slice(0, len(SPECIAL_VALUES))), (1, slice(head_dim - len(SPECIAL_VALUES), head_dim))):
                for row in range(count):
                    position = qpos0 + row
                    stored = bench.host.memory.read(seq.row_address(bench.host.pages, position, plane), head_dim)
                    codes = tuple(stored[columns])
                    if codes != SPECIAL_CODES:
                        problems.append(f"plane {plane} row {position}: codes {[hex(code) for code in codes]}, expected {[hex(code) for code in SPECIAL_CODES]}")
            bench.log.info("stored codes of the special values checked against the hand-computed list")
    await bench.wait()
    final_check(bench, problems, "FP8 appends")
    await env.finish()


@cocotb.test()
async def compressed_decode(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(223)
    configs = [
        SlotConfig(head_dim=64, group=8, page=64, causal=True),
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16),
        SlotConfig(head_dim=head_dim_for_build(256), group=4, page=32, window=50),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    ratios = []
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(80 + slot, config)
        bench.host.fill_random(seq, 5 * config.page + 11, rng)
        bench.poison_rows(seq, seq.length, 6 * config.page)
        raw_lines = config.plane_bytes() // LINE_BYTES

        # Make a constant block
        rows = range(config.page, 2 * config.page)
        seq.k_bits[rows.start : rows.stop] = to_bf16_bits(np.full((config.page, config.head_dim), 0.75))
        write_rows(bench, seq, rows)

        # Compress blocks 0, 1, 3 and the partial block 5
        for block in (0, 1, 3, 5):
            k_lines, v_lines = compress_block(bench, seq, block)
            ratios.append((config.head_dim, block, k_lines / raw_lines, v_lines / raw_lines))
        label = f"compressed D={config.head_dim} P={config.page}"
        qtok = min(16, 64 // config.group)
        await bench.submit(slot, bench.attention(seq, slot, rng), label=f"{label} decode")
        await bench.submit(slot, bench.attention(seq, slot, rng, qtok=qtok, start=config.page + 3, end=seq.length, qpos0=seq.length - qtok), label=f"{label} prefill chunk")

        # Give a separate sequence a block whose V stream outgrows the raw plane
        wide = bench.host.new_sequence(90 + slot, config)
        bench.host.fill_random(wide, 2 * config.page, rng)
        rows = range(config.page, 2 * config.page)
        spread = rng.standard_normal((config.page, config.head_dim)) * np.exp2(rng.integers(-60, 60, size=(config.page, config.head_dim)))
        wide.v_bits[rows.start : rows.stop] = to_bf16_bits(spread)
        write_rows(bench, wide, rows)
        k_lines, v_lines = compress_block(bench, wide, 1)
        ratios.append((config.head_dim, 1, k_lines / raw_lines, v_lines / raw_lines))
        inside = bench.attention(wide, slot, rng, qtok=1, start=config.page + 2, end=2 * config.page - 1, qpos0=2 * config.page - 2)
        await bench.submit((slot + 1) % 4, inside, label=f"{label} inside a block whose V stream is {v_lines} of {raw_lines} lines")
    await bench.wait()
    bench.check()
    for head_dim, block, k_ratio, v_ratio in ratios:
        bench.log.info("D=%d block %d: K %.2f, V %.2f of the raw plane", head_dim, block, k_ratio, v_ratio)
    await env.finish()


@cocotb.test()
async def compressed_truncated(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(224)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)
    await bench.program_slot(0, config)
    bystander = bench.host.new_sequence(90, config)
    bench.host.fill_random(bystander, 600, rng)

    # Change one entry per sequence
    cases = (
        ("K plane one line short", {"k_short": 1}, Status.DECODE_ERROR),
        ("V plane one line short", {"v_short": 1}, Status.DECODE_ERROR),
        ("K plane with no lines", {"k_short": None}, Status.DECODE_ERROR),
        ("K plane with two spare lines", {"k_extra": 2}, Status.SUCCESS),
    )
    for number, (label, change, status) in enumerate(cases):
        seq = bench.host.new_sequence(91 + number, config)
        bench.host.fill_random(seq, 64, rng)
        for block in range(4):
            if block == 2:
                if change.get("k_short", 0) is None:
                    compress_block(bench, seq, block)
                    seq.entries[block].k_lines = 0
                    bench.host.write_entry(seq, block)
                else:
                    compress_block(bench, seq, block, **change)
            else:
                compress_block(bench, seq, block)
        await bench.submit(1, bench.attention(bystander, 0, rng, start=number), label=f"bystander decode {number}")
        job = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=64, qpos0=62), label=label)
        bench.expect_status(job, status)
        past = await bench.submit(2, bench.attention(seq, 0, rng, qtok=1, start=48, end=64, qpos0=63), label=f"{label}, range past the block")
        bench.expect_status(past, Status.SUCCESS)
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def compress_command(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(225)
    configs = [
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16),
        SlotConfig(head_dim=64, group=4, page=64),
        SlotConfig(head_dim=head_dim_for_build(256), group=2, page=32),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    problems = []
    summary = []
    work = []
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(100 + slot, config)
        tokens = 4 * config.page
        bench.host.fill_random(seq, tokens, rng)
        shape = (config.page, config.head_dim)

        # Make zero, random and mixed blocks
        noise = rng.integers(0, 1 << 16, size=(2, *shape), dtype=np.uint16) & np.uint16(0xBFFF)
        seq.k_bits[config.page : 2 * config.page] = 0
        seq.v_bits[config.page : 2 * config.page] = 0
        seq.k_bits[2 * config.page : 3 * config.page] = noise[0]
        seq.v_bits[2 * config.page : 3 * config.page] = noise[1]
        seq.v_bits[3 * config.page : 4 * config.page] = noise[0]
        for position in range(config.page, tokens):
            for plane, rows in ((0, seq.k_bits), (1, seq.v_bits)):
                bench.host.memory.write(seq.row_address(bench.host.pages, position, plane), rows[position].tobytes())

        # Compress every block into a marked frame
        commands = []
        for block in range(4):
            target = bench.host.pages.alloc()
            start, end = frame_span(bench, target)
            bench.host.memory.write(start, bytes([0xA5]) * (end - start))
            planes = [bench.host.read_plane(seq, block, plane).ravel() for plane in (0, 1)]
            expected = codec.compress_page(*planes)
            descriptor = CompressDescriptor(tag=bench.host.take_tag(), slot=slot, generation=bench.host.generations[slot], src_page=seq.entries[block].page, dst_page=target)
            job = await bench.submit(block % 4, descriptor, label=f"compress of D={config.head_dim} P={config.page} block {block}")
            commands.append((block, target, job, expected))
        work.append((slot, config, seq, commands))
    await wait_jobs(bench, [job for _, _, _, commands in work for _, _, job, _ in commands])

    # Check the record fields against the encoder
    for slot, config, seq, commands in work:
        raw_lines = config.plane_bytes() // LINE_BYTES
        for block, target, job, (result_format, k_data, v_data) in commands:
            record = job.record
            want = (int(result_format), len(k_data) // LINE_BYTES, len(v_data) // LINE_BYTES)
            got = (record.result_format, record.k_lines, record.v_lines)
            if got != want:
                problems.append(f"{job.label}: format and lines {got}, the encoder gives {want}")
            if block == 2 and got != (PageFormat.BF16, raw_lines, raw_lines):
                problems.append(f"{job.label}: random bits not kept raw ({got})")
            if block == 3 and record.result_format != PageFormat.BF16:
                problems.append(f"{job.label}: a page whose V stream outgrows the raw plane reported compressed")
            summary.append(f"D={config.head_dim} block {block}: format {record.result_format}, {record.k_lines}/{record.v_lines} of {raw_lines} lines")
    for line in summary:
        bench.log.info("%s", line)
    for line in problems:
        bench.log.error("%s", line)
    figure(bench.log, "compress command: " + ", ".join(line for line in summary if "block 0" in line))

    # Take the results into use
    for slot, config, seq, commands in work:
        for block, target, job, _ in commands:
            record = job.record
            entry = seq.entries[block]
            entry.page = target
            entry.format = record.result_format
            entry.k_lines = record.k_lines if record.result_format == PageFormat.COMPRESSED else 0
            entry.v_lines = record.v_lines if record.result_format == PageFormat.COMPRESSED else 0
            bench.host.write_entry(seq, block)
        invalidation = await bench.submit(slot, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence}")
        await wait_jobs(bench, [invalidation])
        qtok = min(16, 64 // config.group)
        tokens = 4 * config.page
        await bench.submit(slot, bench.attention(seq, slot, rng, qtok=qtok, start=1, end=tokens, qpos0=tokens - qtok), label=f"attention over the compressed blocks, D={config.head_dim}")
    await bench.wait()
    final_check(bench, problems, "compress command")
    await env.finish()


@cocotb.test()
async def format_mismatch(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(226)
    head_dim = head_dim_for_build(128)
    bf16 = SlotConfig(head_dim=head_dim, group=4, page=16)
    fp8 = SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True)
    await bench.program_slot(0, bf16)
    await bench.program_slot(1, fp8)
    bystander = bench.host.new_sequence(110, bf16)
    bench.host.fill_random(bystander, 300, rng)

    def sequence(number, config, block_format=None, block=2, tokens=60):
        seq = bench.host.new_sequence(number, config)
        bench.host.fill_random(seq, tokens, rng)
        if block_format == PageFormat.COMPRESSED:
            compress_block(bench, seq, block)
        elif block_format is not None:
            seq.entries[block].format = block_format
            bench.host.write_entry(seq, block)
        return seq

    def job(seq, slot, start=0, end=60, qpos0=59):
        return bench.host.attention_job(seq, slot, bench.query(rng, slot, 1), start, end, qpos0)

    cases = [
        ("BF16 slot, FP8 entry in block 2", job(sequence(111, bf16, PageFormat.FP8), 0), Status.FORMAT_MISMATCH),
        ("BF16 slot, reserved format in block 2", job(sequence(112, bf16, RESERVED_FORMAT), 0), Status.FORMAT_MISMATCH),
        ("FP8 slot, BF16 entry in block 2", job(sequence(113, fp8, PageFormat.BF16), 1), Status.FORMAT_MISMATCH),
        ("FP8 slot, compressed entry in block 2", job(sequence(114, bf16, PageFormat.COMPRESSED), 1), Status.FORMAT_MISMATCH),
        ("FP8 slot, reserved format in block 2", job(sequence(115, fp8, RESERVED_FORMAT), 1), Status.FORMAT_MISMATCH),
        ("BF16 slot, FP8 entry past the range", job(sequence(116, bf16, PageFormat.FP8, block=3), 0, end=48, qpos0=47), Status.SUCCESS),
    ]

    # Append into wrong page formats
    new = (to_bf16_bits(rng.standard_normal((2, head_dim))), to_bf16_bits(rng.standard_normal((2, head_dim))))
    target = sequence(117, bf16, PageFormat.COMPRESSED, block=3)
    cases.append(("BF16 append into a compressed page", bench.host.attention_job(target, 0, bench.query(rng, 0, 2), 0, 62, 60, *new), Status.FORMAT_MISMATCH))
    wrong = sequence(118, fp8, PageFormat.BF16, block=3)
    cases.append(("FP8 append into a BF16 page", bench.host.attention_job(wrong, 1, bench.query(rng, 1, 2), 0, 62, 60, *new), Status.FORMAT_MISMATCH))

    for number, (label, descriptor, status) in enumerate(cases):
        await bench.submit(2, bench.attention(bystander, 0, rng, start=number * 4), label=f"bystander decode {number}")
        failing = await bench.submit(number % 2, descriptor, label=label)
        bench.expect_status(failing, status)
    await bench.wait()
    bench.check()
    await env.finish()


def quantization_reference(values, inv_scale):
    """E4M3 codes of BF16 values times an inverse scale, from the host's own conversion."""
    return to_e4m3_bits(np.asarray(values, dtype=np.float32) * np.float32(inv_scale))


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_formats(config, case):
    run_cocotb("test_formats", config, testcase=case)


def test_special_codes_table():
    """The hand-computed E4M3 codes agree with an independent conversion."""
    values = to_bf16_bits(np.array(SPECIAL_VALUES, dtype=np.float32)).astype(np.uint32) << 16
    floats = values.view(np.float32)
    floats = np.where(np.abs(floats) < np.float32(2.0**-126), np.copysign(np.float32(0), floats), floats)
    codes = quantization_reference(floats, 2.0)
    assert tuple(int(code) for code in codes) == SPECIAL_CODES, [hex(code) for code in codes]
