"""Compressed BF16 pages: decode, decode errors and format mismatches."""

import cocotb
import numpy as np
import pytest
from sk_model import codec

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import LINE_BYTES, SlotConfig, Status, frame_shift_for
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


def compress_block(bench, seq, block, truncate_lines=0):
    """Replace a BF16 block by its compressed planes; truncate_lines shortens the K plane's length in the entry."""
    k_stream, v_stream = codec.encode_planes(np.stack([bench.host.read_plane(seq, block, plane).ravel() for plane in (0, 1)]))
    bench.host.set_compressed(seq, block, k_stream, v_stream)
    if truncate_lines:
        seq.entries[block].k_lines -= truncate_lines
        bench.host.write_entry(seq, block)
    entry = seq.entries[block]
    raw_lines = seq.config.plane_bytes() // LINE_BYTES
    bench.log.info("block %d compressed: K %d lines, V %d lines of %d raw", block, entry.k_lines, entry.v_lines, raw_lines)


@cocotb.test()
async def compressed_decode(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(101)
    configs = [
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=64, causal=True),
        SlotConfig(head_dim=head_dim_for_build(256), group=2, page=32),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    # Every other block compressed, down from the partial final one whose rows past the end hold poison
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(10 + slot, config)
        bench.host.fill_random(seq, 5 * config.page + 9, rng)
        bench.poison_rows(seq, seq.length, 6 * config.page)
        for block in range(len(seq.entries) - 1, -1, -2):
            compress_block(bench, seq, block)
        label = f"compressed D={config.head_dim} P={config.page}"
        await bench.submit(slot, bench.attention(seq, slot, rng), label=f"{label} decode")
        qtok = max(1, 16 // config.group)
        chunk = bench.attention(seq, slot, rng, qtok=qtok, start=config.page // 2, end=seq.length, qpos0=seq.length - qtok)
        await bench.submit(slot, chunk, label=f"{label} chunk from mid-page")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def compressed_failures(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(102)
    head_dim = head_dim_for_build(128)
    bf16 = SlotConfig(head_dim=head_dim, group=4, page=16)
    fp8 = SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True)
    await bench.program_slot(0, bf16)
    await bench.program_slot(1, fp8)

    # A plane whose entry is two lines short needs words beyond its length
    short = bench.host.new_sequence(20, bf16)
    bench.host.fill_random(short, 48, rng)
    compress_block(bench, short, 1, truncate_lines=2)
    decode_error = await bench.submit(0, bench.attention(short, 0, rng), label="K plane two lines short")
    untouched = await bench.submit(0, bench.attention(short, 0, rng, start=32, end=48, qpos0=47), label="range past the short block")

    # An append into a compressed page, and an FP8 slot reading a compressed page
    target = bench.host.new_sequence(21, bf16)
    bench.host.fill_random(target, 30, rng)
    compress_block(bench, target, 1)
    qpos0 = target.length
    new = bench.new_rows(target, 1, rng)
    append = await bench.submit(1, bench.attention(target, 0, rng, qtok=1, qpos0=qpos0, new=new), label="append into a compressed page")
    wrong_query = bench.query(rng, 1, 1)
    wrong_slot = await bench.submit(2, bench.host.attention_job(target, 1, wrong_query, 16, 30, 29), label="FP8 slot on a compressed page")
    bench.expect_status(decode_error, Status.DECODE_ERROR)
    bench.expect_status(untouched, Status.SUCCESS)
    bench.expect_status(append, Status.FORMAT_MISMATCH)
    bench.expect_status(wrong_slot, Status.FORMAT_MISMATCH)
    await bench.wait()
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_compressed(config):
    run_cocotb("test_compressed", config, seed=1)
