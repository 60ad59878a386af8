"""Token ranges, partial pages, masked rows and the empty range."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import KV_READ_IDS, Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig, f32_bits, frame_shift_for
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

LSE_MINUS_INFINITY = 0xFF800000

def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


def check_masked(bench, job, rows, head_dim, masked_rows):
    """Masked rows hold +0 outputs and an LSE of minus infinity, beside the model comparison."""
    out, lse = bench.host.job_outputs(job.descriptor, rows, head_dim)
    problems = []
    for row in masked_rows:
        if out[row].any():
            problems.append(f"row {row}: non-zero outputs")
        if f32_bits(float(lse[row])) != LSE_MINUS_INFINITY:
            problems.append(f"row {row}: LSE 0x{f32_bits(float(lse[row])):08x}")
    expected_bits = sum(1 << row for row in masked_rows)
    if job.record.masked_rows != expected_bits:
        problems.append(f"masked_rows 0x{job.record.masked_rows:x}, expected 0x{expected_bits:x}")
    for line in problems:
        bench.log.error("%s: %s", job.label, line)
    assert not problems, f"{job.label}: {problems[0]}"
    bench.log.info("%s: rows %s masked as expected", job.label, list(masked_rows))


@cocotb.test()
async def ranges_inside_pages(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(21)
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=8, page=16),
        SlotConfig(head_dim=head_dim, group=4, page=32, causal=True),
        SlotConfig(head_dim=head_dim_for_build(64), group=2, page=64),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    # Ranges that start and end inside a page, inside one page and on page edges
    for slot, config in enumerate(configs):
        seq = bench.host.new_sequence(10 + slot, config)
        bench.host.fill_random(seq, 260, rng)
        page = config.page
        ranges = [
            (page + 5, 3 * page + 7),
            (3, page - 2),
            (page, 2 * page),
            (page - 1, page + 1),
            (7, 255),
            (259, 260),
        ]
        qtok = 4 if config.causal else 1
        for start, end in ranges:
            qpos0 = max(start, end - qtok)
            descriptor = bench.attention(seq, slot, rng, qtok=qtok, start=start, end=end, qpos0=qpos0)
            await bench.submit(slot, descriptor, label=f"P={page} range [{start}, {end})")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def poisoned_rows_outside_the_range(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(22)
    head_dim = head_dim_for_build(128)
    for slot, page in enumerate((16, 32, 64)):
        await bench.program_slot(slot, SlotConfig(head_dim=head_dim, group=8, page=page))

    for slot, page in enumerate((16, 32, 64)):
        config = bench.host.slots[slot]

        # Partly filled final page, its unwritten rows holding NaN and infinity patterns
        seq = bench.host.new_sequence(20 + slot, config)
        bench.host.fill_random(seq, 2 * page + 5, rng)
        bench.poison_rows(seq, seq.length, 3 * page)
        descriptor = bench.attention(seq, slot, rng)
        await bench.submit(slot, descriptor, label=f"P={page} final page filled to row 5, rest poisoned")

        # Rows before start and after end poisoned inside their pages
        seq = bench.host.new_sequence(30 + slot, config)
        bench.host.fill_random(seq, 3 * page, rng)
        start, end = page + 3, 2 * page + page // 2
        bench.poison_rows(seq, page, start)
        bench.poison_rows(seq, end, 3 * page)
        descriptor = bench.attention(seq, slot, rng, start=start, end=end)
        await bench.submit(slot, descriptor, label=f"P={page} range [{start}, {end}) with poisoned neighbours")
    await bench.wait()
    bench.check()
    for job in bench.jobs.values():
        out, lse = bench.host.job_outputs(job.descriptor, 8, head_dim)
        values = out.astype(np.uint32) << 16
        assert np.isfinite(values.view(np.float32)).all(), f"{job.label}: non-finite outputs"
        assert np.isfinite(lse).all(), f"{job.label}: non-finite LSE"
    bench.log.info("every output and LSE of the poisoned pages is finite")
    await env.finish()


@cocotb.test()
async def fully_masked_rows(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(23)
    head_dim = head_dim_for_build(128)
    causal = SlotConfig(head_dim=head_dim, group=2, page=16, causal=True)
    window = SlotConfig(head_dim=head_dim, group=4, page=32, window=5)
    await bench.program_slot(0, causal)
    await bench.program_slot(1, window)
    seq = bench.host.new_sequence(40, causal)
    bench.host.fill_random(seq, 120, rng)
    windowed = bench.host.new_sequence(41, window)
    bench.host.fill_random(windowed, 120, rng)
    bench.poison_rows(windowed, 120, 128)

    # Causal rows whose query token lies before start see no token
    before = bench.attention(seq, 0, rng, qtok=8, start=50, end=100, qpos0=46)
    before_job = await bench.submit(0, before, label="causal, query tokens 46 to 53 against [50, 100)")

    # A window that ends before the range
    behind = bench.attention(windowed, 1, rng, qtok=2, start=0, end=20, qpos0=30)
    behind_job = await bench.submit(1, behind, label="window 5 at positions 30 and 31 against [0, 20)")

    # A window that still reaches into the range for the first query token only
    partial = bench.attention(windowed, 1, rng, qtok=2, start=0, end=24, qpos0=27)
    partial_job = await bench.submit(1, partial, label="window 5 at positions 27 and 28 against [0, 24)")
    await bench.wait()
    bench.check()
    check_masked(bench, before_job, 16, head_dim, range(0, 8))
    check_masked(bench, behind_job, 8, head_dim, range(0, 8))
    check_masked(bench, partial_job, 8, head_dim, range(4, 8))
    await env.finish()


@cocotb.test()
async def empty_range(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(24)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=8, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(50, config)
    bench.host.fill_random(seq, 64, rng)

    # Empty ranges at zero, inside a page and past the last allocated block
    jobs = []
    for position in (0, 37, 48, 4000):
        kv_before = len(bench.reads_of(0, 1 << 64, ids=KV_READ_IDS))
        descriptor = bench.attention(seq, 0, rng, start=position, end=position, qpos0=position)
        job = await bench.submit(0, descriptor, label=f"empty range at {position}")
        await bench.wait(jobs=[job])
        kv_reads = len(bench.reads_of(0, 1 << 64, ids=KV_READ_IDS)) - kv_before
        assert kv_reads == 0, f"{job.label}: {kv_reads} KV bursts"
        jobs.append(job)
    bench.check()
    for job in jobs:
        check_masked(bench, job, 8, head_dim, range(0, 8))
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_ranges(config, case):
    run_cocotb("test_ranges", config, testcase=case)
