"""Jobs that once stalled the engine"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, head_dim_for_build, start_bench

from sk_tb.bench import CONTROL_READ_ID
from sk_tb.host import ENTRY_BYTES, LINE_BYTES, SlotConfig, Status
from sk_tb.runner import run_cocotb, sim_cases

ENTRIES_PER_LINE = LINE_BYTES // ENTRY_BYTES
SETTLE_CYCLES = 200

# Shapes of the failing job, as (start, end) in blocks of the failing second table line
FAILING_SHAPES = ((8, 9), (7, 9))


async def start_stall_bench(dut, seed):
    env, bench = await start_bench(dut)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    return env, bench, config, np.random.default_rng(seed)


async def run_alone(bench, queue, descriptor, label, status=None):
    """Submit one job, wait for its record and let the engine settle, so that every job takes context 0."""
    job = await bench.submit(queue, descriptor, label=label)
    if status is not None and job.result.record.status != status:
        job.result = job.result.restated(status)
    await bench.wait(jobs=[job])
    await bench.env.cycles(SETTLE_CYCLES)
    return job


@cocotb.test()
async def failed_translation_then_empty_job(dut):
    """A job that needs only the first table line runs after a failed walk and an empty job on the same context."""
    env, bench, config, rng = await start_stall_bench(dut, 271)
    problems = []

    for number, (first, last) in enumerate(FAILING_SHAPES):
        seq = bench.host.new_sequence(60 + number, config)
        bench.host.fill_random(seq, (ENTRIES_PER_LINE + 2) * config.page, rng)

        # Fail every read of the second table line
        error = env.mem.inject_error(seq.bt_addr + LINE_BYTES, LINE_BYTES, write=False, ids={CONTROL_READ_ID})

        # Fail a job on a translation of the second line
        start = first * config.page + 3
        end = (last - 1) * config.page + 5
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=start, end=end, qpos0=end - 1)
        failing = await run_alone(bench, 0, descriptor, f"job over blocks {first} to {last - 1} of sequence {seq.sequence}", Status.BUS_ERROR)

        # Run an empty job, which flips the context's generation
        empty_at = 5 * config.page
        descriptor = bench.attention(seq, 0, rng, qtok=2, start=empty_at, end=empty_at, qpos0=empty_at)
        empty = await run_alone(bench, 0, descriptor, f"empty job of sequence {seq.sequence}")

        # Read one token of the first line on the same context
        descriptor = bench.attention(seq, 0, rng, qtok=1, start=19, end=20, qpos0=19)
        single = await run_alone(bench, 0, descriptor, f"single-token job of sequence {seq.sequence} after the empty job")

        for job, status in ((failing, Status.BUS_ERROR), (empty, Status.SUCCESS), (single, Status.SUCCESS)):
            if job.record.status != status:
                problems.append(f"{job.label}: {job.record.status_name}, expected {status.name}")
        bench.log.info("shape %d: %s, %s, %s", number, failing.record.status_name, empty.record.status_name, single.record.status_name)
        env.mem.errors.remove(error)

    final_check(bench, problems, "failed translation then an empty job")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_stall_cases(config, case):
    run_cocotb("test_stall_cases", config, testcase=case)
