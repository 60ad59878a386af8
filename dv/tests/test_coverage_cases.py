"""Directed cases for coverage bins"""

import cocotb
import numpy as np
import pytest
from test_formats import compress_block, write_rows

from sk_tb.bench import Bench
from sk_tb.env import TopEnv
from sk_tb.host import CTRL_ENABLE, REG_CTRL, RING_SIZE, SlotConfig, frame_shift_for, ring_register, to_bf16_bits
from sk_tb.runner import SHIPPED_BUILDS, case_builds, coverage_enabled, named_build, plusarg_int, run_cocotb, sim_cases

HEAD_DIMS = (64, 128, 256)
PAGES = (16, 32, 64)
FORMATS = ("bf16", "fp8", "compressed")
LARGEST = SlotConfig(head_dim=256, page=64)
SLOTS = 8
MIX_SEEDS = (1, 2)

# Operands whose products are finite but whose sums leave the FP32 range
LARGE = 1.5e19
TINY = 2.0**-60


def shapes():
    """Every format, head dimension and page size that the build accepts."""
    largest = plusarg_int("sk_max_head_dim", 256)
    return [(kind, head_dim, page) for kind in FORMATS for head_dim in HEAD_DIMS if head_dim <= largest for page in PAGES]


def slot_config(kind, head_dim, page):
    if kind == "fp8":
        return SlotConfig(head_dim=head_dim, group=2, page=page, fp8=True, k_scale=0.4, v_scale=1.7)
    return SlotConfig(head_dim=head_dim, group=2, page=page)


@cocotb.test()
async def every_job_shape(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([LARGEST]))
    await bench.setup()
    rng = np.random.default_rng(401)
    cases = shapes()

    # Run one decode per shape, eight slots at a time
    for first in range(0, len(cases), SLOTS):
        batch = cases[first : first + SLOTS]
        for slot, shape in enumerate(batch):
            await bench.program_slot(slot, slot_config(*shape))
        for slot, (kind, head_dim, page) in enumerate(batch):
            config = bench.host.slots[slot]
            seq = bench.host.new_sequence(500 + first + slot, config)
            bench.host.fill_random(seq, page + 5, rng)

            # Store block 0 compressed, so that the job reads both a compressed and a raw block
            if kind == "compressed":
                compress_block(bench, seq, 0)
            descriptor = bench.attention(seq, slot, rng, qtok=2, start=3, end=seq.length, qpos0=seq.length - 2)
            await bench.submit(slot % 4, descriptor, label=f"{kind} D={head_dim} P={page}")
        await bench.wait()
        bench.log.info("%d shapes done at cycle %d", first + len(batch), env.cycle)
    bench.check()
    await env.finish()


@cocotb.test()
async def ring_size_codes(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([LARGEST]))
    await bench.setup(enable=False)
    rng = np.random.default_rng(402)

    # Give ring 0 the SIZE code 0, which acts as two entries, and ring 1 the code 20, which acts as 2^16
    await bench.host.setup_ring(0, 1)
    await env.apb.write(ring_register(0, RING_SIZE), 0)
    await bench.host.setup_ring(1, 16)
    await env.apb.write(ring_register(1, RING_SIZE), 20)
    await env.apb.write(REG_CTRL, CTRL_ENABLE)

    # Wrap the two-entry ring twice, with jobs on the large ring between
    config = SlotConfig(head_dim=64, group=2, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(600, config)
    bench.host.fill_random(seq, 37, rng)
    for job in range(5):
        await bench.submit(0, bench.attention(seq, 0, rng, qtok=1, start=job, end=seq.length), label=f"ring of two entries, job {job}")
        await bench.submit(1, bench.attention(seq, 0, rng, qtok=2, end=seq.length - job), label=f"ring of 2^16 entries, job {job}")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def extreme_operands(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([LARGEST]))
    await bench.setup()
    rng = np.random.default_rng(403)
    config = SlotConfig(head_dim=64, group=1, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(700, config)
    bench.host.fill_random(seq, 20, rng)

    # Make token 3 overflow a sum of products and token 7 cancel to below the normal range
    seq.k_bits[3] = to_bf16_bits(np.full(config.head_dim, LARGE))
    tiny = np.zeros(config.head_dim)
    tiny[:2] = (TINY, TINY * (1.0 + 2.0**-7))
    seq.k_bits[7] = to_bf16_bits(tiny)
    write_rows(bench, seq, (3, 7))

    # Queries of large values, of cancelling tiny values, and with an infinite element
    large = np.full(config.head_dim, LARGE)
    cancelling = np.zeros(config.head_dim)
    cancelling[:2] = (TINY, -TINY)
    infinite = rng.standard_normal(config.head_dim)
    infinite[5] = np.inf
    for label, query in (("sums above the FP32 range", large), ("sums below the normal range", cancelling), ("an infinite query element", infinite)):
        descriptor = bench.host.attention_job(seq, 0, to_bf16_bits(query[np.newaxis, :]), 0, seq.length, seq.length - 1)
        await bench.submit(0, descriptor, label=label)
    await bench.wait()
    bench.check()
    await env.finish()


# Collect the directed cases only for make coverage, so that make test keeps its items
if coverage_enabled():

    @pytest.mark.sim
    @pytest.mark.parametrize("config, case", sim_cases(__file__))
    def test_coverage_cases(config, case):
        run_cocotb("test_coverage_cases", config, testcase=case)

    # Run the mix seeds of CI on the builds that test_mix.py does not know
    @pytest.mark.sim
    @pytest.mark.parametrize("build, seed", [pytest.param(name, seed, id=f"{name}-seed{seed}") for name in case_builds() if name not in SHIPPED_BUILDS for seed in MIX_SEEDS])
    def test_coverage_mix(build, seed):
        run_cocotb("test_mix", named_build(build), testcase="mix", seed=seed)
