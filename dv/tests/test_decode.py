"""Decode and chunked prefill of sk_top."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig, frame_shift_for
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

# Group, head dimension, page size and context of each decode job
DECODE_CASES = (
    (1, 64, 16, 1),
    (8, 128, 32, 100),
    (16, 256, 64, 333),
    (1, 256, 32, 64),
    (16, 64, 16, 17),
    (8, 64, 64, 1),
    (1, 128, 64, 129),
    (8, 256, 16, 48),
    (16, 128, 16, 16),
    (8, 128, 32, 31),
    (1, 64, 64, 700),
)
LONG_CASE = (8, 128, 16, 1100)
PREFILL_TOKENS = 16
PREFILL_CONTEXT = 83
PREFILL_GROUP = 4
LARGEST = SlotConfig(head_dim=256, page=64)


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([LARGEST]))
    await bench.setup()
    return env, bench


async def run_decode_cases(bench, rng, cases, first_sequence):
    """Run cases in batches of eight slots, every job of a batch in flight together."""
    for first in range(0, len(cases), 8):
        batch = [(group, head_dim_for_build(head_dim), page, context) for group, head_dim, page, context in cases[first : first + 8]]
        for slot, (group, head_dim, page, context) in enumerate(batch):
            await bench.program_slot(slot, SlotConfig(head_dim=head_dim, group=group, page=page))
        for slot, (group, head_dim, page, context) in enumerate(batch):
            seq = bench.host.new_sequence(first_sequence + first + slot, bench.host.slots[slot])
            bench.host.fill_random(seq, context, rng)
            descriptor = bench.attention(seq, slot, rng)
            await bench.submit(slot % 4, descriptor, label=f"decode G={group} D={head_dim} P={page} context {context}")
        await bench.wait()
        bench.log.info("batch of %d decode jobs done at cycle %d", len(batch), bench.env.cycle)


@cocotb.test()
async def decode_groups_dims_pages(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(11)
    await run_decode_cases(bench, rng, DECODE_CASES, first_sequence=100)
    bench.check()
    await env.finish()


@cocotb.test()
async def decode_long_context(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(12)
    await run_decode_cases(bench, rng, (LONG_CASE,), first_sequence=200)
    bench.check()
    await env.finish()


@cocotb.test()
async def chunked_prefill(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(13)

    # Causal, sliding window with causal, and sliding window alone
    configs = [
        SlotConfig(head_dim=head_dim_for_build(128), group=PREFILL_GROUP, page=32, causal=True),
        SlotConfig(head_dim=head_dim_for_build(64), group=PREFILL_GROUP, page=16, causal=True, window=40),
        SlotConfig(head_dim=head_dim_for_build(256), group=PREFILL_GROUP, page=64, window=100),
        SlotConfig(head_dim=head_dim_for_build(128), group=PREFILL_GROUP, page=16, causal=True, window=7),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    # A chunk at the end of the context, one from mid-page with its own new rows, and for windows one in the middle
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(300 + slot, config)
        bench.host.fill_random(seq, PREFILL_CONTEXT, rng)
        label = f"prefill D={config.head_dim} P={config.page} causal={int(config.causal)} window={config.window}"
        at_end = bench.attention(seq, slot, rng, qtok=PREFILL_TOKENS, start=0, end=PREFILL_CONTEXT)
        await bench.submit(slot % 4, at_end, label=label + " at the end")
        qpos0 = seq.length
        new = bench.new_rows(seq, PREFILL_TOKENS, rng)
        appending = bench.attention(seq, slot, rng, qtok=PREFILL_TOKENS, start=5, end=seq.length, qpos0=qpos0, new=new)
        await bench.submit(slot % 4, appending, label=label + " with 16 new rows")
        if config.window:
            middle = bench.attention(seq, slot, rng, qtok=PREFILL_TOKENS, start=9, end=PREFILL_CONTEXT, qpos0=41)
            await bench.submit(slot % 4, middle, label=label + " in the middle")
    await bench.wait()
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_decode(config, case):
    run_cocotb("test_decode", config, testcase=case)
