"""FP8 E4M3 pages: decode, appends with quantization and format mismatches."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig, Status, frame_shift_for, to_bf16_bits
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb

# Values that quantize to saturated, NaN, signed-zero and subnormal codes
SPECIAL_VALUES = (1000.0, -1000.0, np.inf, -np.inf, np.nan, -0.0, 1.0e-3, -3.0e-3, 448.0, 465.0)


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


@cocotb.test()
async def fp8_decode_and_prefill(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(91)
    configs = [
        SlotConfig(head_dim=head_dim_for_build(128), group=8, page=32, fp8=True, k_scale=0.5, v_scale=0.25),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16, fp8=True, causal=True, k_scale=0.125, v_scale=2.0),
        SlotConfig(head_dim=head_dim_for_build(256), group=1, page=64, fp8=True, window=50, k_scale=1.5, v_scale=0.75),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(10 + slot, config)
        bench.host.fill_random(seq, 150, rng, scale=2.0)
        label = f"FP8 D={config.head_dim} G={config.group} P={config.page}"
        await bench.submit(slot, bench.attention(seq, slot, rng), label=f"{label} decode")
        chunk = bench.attention(seq, slot, rng, qtok=32 // config.group if config.group > 1 else 16, start=3, end=150, qpos0=134)
        await bench.submit(slot, chunk, label=f"{label} chunk")
        await bench.submit(slot, bench.appending(seq, slot, rng, 5), label=f"{label} appends 5 rows")
        await bench.submit(slot, bench.appending(seq, slot, rng, 1), label=f"{label} next step")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def fp8_append_quantization(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(92)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.5, v_scale=4.0, k_inv_scale=2.0, v_inv_scale=0.25)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(20, config)
    bench.host.fill_random(seq, 14, rng)

    # New rows holding saturating, NaN, infinite, signed-zero and subnormal values
    count = 4
    k = rng.standard_normal((count, head_dim)) * 3
    v = rng.standard_normal((count, head_dim)) * 3
    k[:, : len(SPECIAL_VALUES)] = SPECIAL_VALUES
    v[:, -len(SPECIAL_VALUES) :] = SPECIAL_VALUES
    k_bits, v_bits = to_bf16_bits(k), to_bf16_bits(v)
    qpos0 = seq.length
    bench.host.reserve(seq, count)
    bench.host.record_append(seq, k_bits, v_bits)
    descriptor = bench.attention(seq, 0, rng, qtok=count, start=0, end=seq.length, qpos0=qpos0, new=(k_bits, v_bits))
    await bench.submit(0, descriptor, label="FP8 append of special values over a page boundary")
    await bench.wait()
    bench.check()
    stored = [bench.host.read_plane(seq, 1, plane)[: qpos0 + count - 16] for plane in (0, 1)]
    bench.log.info("K codes of the special values: %s", [f"0x{code:02x}" for code in stored[0][-1][: len(SPECIAL_VALUES)]])
    await env.finish()


@cocotb.test()
async def fp8_format_mismatch(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(93)
    head_dim = head_dim_for_build(128)
    bf16 = SlotConfig(head_dim=head_dim, group=4, page=16)
    fp8 = SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True)
    await bench.program_slot(0, bf16)
    await bench.program_slot(1, fp8)
    bf16_seq = bench.host.new_sequence(30, bf16)
    bench.host.fill_random(bf16_seq, 40, rng)
    fp8_seq = bench.host.new_sequence(31, fp8)
    bench.host.fill_random(fp8_seq, 40, rng)

    # Each slot against the other format's pages, then a table whose last entry alone has the wrong format
    jobs = [
        await bench.submit(0, bench.host.attention_job(fp8_seq, 0, bench.query(rng, 0, 1), 0, 40, 39), label="BF16 slot on FP8 pages"),
        await bench.submit(1, bench.host.attention_job(bf16_seq, 1, bench.query(rng, 1, 1), 0, 40, 39), label="FP8 slot on BF16 pages"),
    ]
    mixed = bench.host.new_sequence(32, fp8)
    bench.host.fill_random(mixed, 40, rng)
    mixed.entries[2].format = 0
    bench.host.write_entry(mixed, 2)
    jobs.append(await bench.submit(2, bench.host.attention_job(mixed, 1, bench.query(rng, 1, 1), 0, 40, 39), label="FP8 slot, block 2 marked BF16"))
    jobs.append(await bench.submit(3, bench.host.attention_job(mixed, 1, bench.query(rng, 1, 1), 0, 32, 31), label="FP8 slot, range before block 2"))
    for job in jobs[:3]:
        bench.expect_status(job, Status.FORMAT_MISMATCH)
    bench.expect_status(jobs[3], Status.SUCCESS)
    await bench.wait()
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_fp8(config):
    run_cocotb("test_fp8", config, seed=1)
