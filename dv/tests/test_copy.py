"""Copy and compress commands."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import (
    LINE_BYTES,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    PageFormat,
    SlotConfig,
    Status,
    frame_shift_for,
    to_bf16_bits,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


def fill_frame(bench, frame, byte):
    """Fill both planes of a frame with one byte value, so that stray writes show."""
    bench.host.memory.write(bench.host.pages.frame_address(frame), bytes([byte]) * (1 << bench.host.pages.frame_shift))


@cocotb.test()
async def copy_commands(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(111)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=32)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 4 * config.page, rng)
    half_frame_lines = (1 << bench.host.pages.frame_shift) // 2 // LINE_BYTES
    plane_lines = config.plane_bytes() // LINE_BYTES

    # Whole planes, parts of planes, one plane only, nothing, and the largest legal length
    for number, (k_lines, v_lines) in enumerate(((plane_lines, plane_lines), (5, 0), (0, 7), (0, 0), (1, plane_lines - 1), (half_frame_lines, half_frame_lines))):
        target = bench.host.pages.alloc()
        fill_frame(bench, target, 0xA5)
        source = seq.entries[number % len(seq.entries)].page
        descriptor = CopyDescriptor(tag=bench.host.take_tag(), src_page=source, dst_page=target, k_lines=k_lines, v_lines=v_lines)
        await bench.submit(number % 4, descriptor, label=f"copy {k_lines} K and {v_lines} V lines from frame {source} to {target}")

    # Lengths above half a frame are bad descriptors
    for number, (k_lines, v_lines) in enumerate(((half_frame_lines + 1, 0), (0, half_frame_lines + 1), (0xFFF, 0xFFF))):
        descriptor = CopyDescriptor(tag=bench.host.take_tag(), src_page=0, dst_page=1, k_lines=k_lines, v_lines=v_lines)
        job = await bench.submit(number % 4, descriptor, label=f"copy of {k_lines} K and {v_lines} V lines")
        bench.expect_status(job, Status.BAD_DESCRIPTOR)
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def compress_and_use(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(112)
    configs = [
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=64),
        SlotConfig(head_dim=head_dim_for_build(256), group=2, page=32),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(10 + slot, config)
        bench.host.fill_random(seq, 3 * config.page, rng)

        # Block 2 gets incompressible bit patterns, so its compress command keeps it raw
        noise = rng.integers(0, 1 << 16, size=(config.page, config.head_dim), dtype=np.uint16)
        noise &= np.uint16(0xBFFF)
        for plane in (0, 1):
            bench.host.memory.write_array(bench.host.pages.plane_address(seq.entries[2].page, plane), noise)
        seq.k_bits[2 * config.page :] = noise
        seq.v_bits[2 * config.page :] = noise

        # Compress every block into a new frame, then point the table at the results and invalidate
        compressions = []
        for block in range(3):
            target = bench.host.pages.alloc()
            fill_frame(bench, target, 0x5A)
            descriptor = CompressDescriptor(tag=bench.host.take_tag(), slot=slot, generation=bench.host.generations[slot], src_page=seq.entries[block].page, dst_page=target)
            job = await bench.submit(slot, descriptor, label=f"compress D={config.head_dim} P={config.page} block {block}")
            compressions.append((block, target, job))
        await bench.wait()
        for block, target, job in compressions:
            record = job.record
            entry = seq.entries[block]
            entry.page = target
            entry.format = record.result_format
            entry.k_lines = record.k_lines if record.result_format == PageFormat.COMPRESSED else 0
            entry.v_lines = record.v_lines if record.result_format == PageFormat.COMPRESSED else 0
            bench.host.write_entry(seq, block)
            bench.log.info("block %d: format %d, K %d lines, V %d lines", block, record.result_format, record.k_lines, record.v_lines)
        assert compressions[2][2].record.result_format == PageFormat.BF16, "incompressible block reported compressed"
        assert compressions[0][2].record.result_format == PageFormat.COMPRESSED, "Gaussian block kept raw"
        await bench.submit(slot, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=seq.sequence), label=f"invalidate sequence {seq.sequence}")
        await bench.wait()
        reader = bench.attention(seq, slot, rng, qtok=2, start=1, end=seq.length, qpos0=seq.length - 2)
        await bench.submit(slot, reader, label=f"attention over the compressed blocks of sequence {seq.sequence}")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def compress_validation(dut):
    env, bench = await start_bench(dut)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=4, page=16)
    generation = await bench.program_slot(0, config)
    await bench.program_slot(1, SlotConfig(head_dim=head_dim, group=4, page=16, cfg_override=config.cfg_word() | 0x300))
    await bench.program_slot(2, SlotConfig(head_dim=head_dim, group=4, page=16, cfg_override=config.cfg_word() | 0x3))
    source = bench.host.pages.alloc()
    bench.host.memory.write_array(bench.host.pages.frame_address(source), to_bf16_bits(np.linspace(-1, 1, 4096)))
    cases = [
        ("compress with a stale generation", CompressDescriptor(bench.host.take_tag(), 0, (generation + 1) & 0xFFFF, source, bench.host.pages.alloc()), Status.STALE_SLOT),
        ("compress on a slot with PAGE code 3", CompressDescriptor(bench.host.take_tag(), 1, bench.host.generations[1], source, bench.host.pages.alloc()), Status.BAD_DESCRIPTOR),
        ("compress on a slot with HEAD_DIM code 3", CompressDescriptor(bench.host.take_tag(), 2, bench.host.generations[2], source, bench.host.pages.alloc()), Status.BAD_DESCRIPTOR),
        ("compress on a valid slot", CompressDescriptor(bench.host.take_tag(), 0, generation, source, bench.host.pages.alloc()), Status.SUCCESS),
    ]
    if plusarg_int("sk_max_head_dim", 256) < 256:
        wide = SlotConfig(head_dim=256, group=1, page=16)
        await bench.program_slot(3, wide)
        cases.append(("compress at D=256 above MAX_HEAD_DIM", CompressDescriptor(bench.host.take_tag(), 3, bench.host.generations[3], source, bench.host.pages.alloc()), Status.BAD_DESCRIPTOR))
    for number, (label, descriptor, status) in enumerate(cases):
        job = await bench.submit(number % 4, descriptor, label=label)
        bench.expect_status(job, status)
    await bench.wait()
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_copy(config, case):
    run_cocotb("test_copy", config, testcase=case)
