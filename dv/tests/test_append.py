"""Appended rows, growing sequences and back-to-back jobs on one sequence."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, OUTPUT_WRITE_ID, Bench
from sk_tb.env import TopEnv
from sk_tb.host import SlotConfig, frame_shift_for
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

HOLD_CYCLES = 4000


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    return env, bench


@cocotb.test()
async def rows_straddling_a_page_boundary(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(31)
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=2, page=16, causal=True),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=32, causal=True),
        SlotConfig(head_dim=head_dim, group=1, page=64),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)

    for slot, config in enumerate(configs):
        page = config.page
        seq = bench.host.new_sequence(60 + slot, config)
        bench.host.fill_random(seq, page - 3, rng)

        # Six rows over the boundary, the next block allocated for this job only
        straddle = bench.appending(seq, slot, rng, 6)
        await bench.submit(slot, straddle, label=f"P={page} rows {seq.length - 6} to {seq.length - 1} over the boundary")

        # The next job on the sequence appends one more row and reads the straddled rows back
        following = bench.appending(seq, slot, rng, 1)
        await bench.submit(slot, following, label=f"P={page} next decode step at {seq.length - 1}")

        # Sixteen rows from the last row of a page, then a job that only reads
        bench.host.fill_random(seq, (page - 1 - seq.length % page) % page, rng)
        wide = bench.appending(seq, slot, rng, 16)
        await bench.submit(slot, wide, label=f"P={page} 16 rows from row {seq.length - 16}")
        reader = bench.attention(seq, slot, rng, qtok=1, start=seq.length - 40, end=seq.length, qpos0=seq.length - 1)
        await bench.submit(slot, reader, label=f"P={page} reader of the last 40 rows")
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def growing_sequence(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(32)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=8, page=16)
    await bench.program_slot(0, config)
    sequences = [bench.host.new_sequence(70 + index, config) for index in range(2)]
    for seq in sequences:
        bench.host.fill_random(seq, 21, rng)

    # Decode steps back to back; each new block entry is written just before the job that needs it
    steps = 30
    for step in range(steps):
        for queue, seq in enumerate(sequences):
            blocks = len(seq.entries)
            descriptor = bench.appending(seq, 0, rng, 1)
            allocated = " (block allocated)" if len(seq.entries) > blocks else ""
            await bench.submit(queue, descriptor, label=f"sequence {seq.sequence} step {step} at {seq.length - 1}{allocated}")
        await bench.collect()
    await bench.wait()
    bench.check()
    for seq in sequences:
        bench.log.info("sequence %d grew to %d tokens over %d blocks", seq.sequence, seq.length, len(seq.entries))
    await env.finish()


@cocotb.test()
async def back_to_back_on_one_sequence(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(33)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=4, page=16, causal=True)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(80, config)
    bench.host.fill_random(seq, 40, rng)

    # Same sequence on other layers and KV heads, which do not wait for each other
    neighbours = [bench.host.new_sequence(80, config, layer=1), bench.host.new_sequence(80, config, kv_head=3)]
    for other in neighbours:
        bench.host.fill_random(other, 40, rng)

    # Each step goes to the other ring once the step before it is dispatched, so only the hazard orders them
    jobs = []
    for step in range(6):
        first = seq.length
        descriptor = bench.appending(seq, 0, rng, 3)
        job = await bench.submit(step % 2, descriptor, label=f"step {step} appends {first} to {first + 2}")
        jobs.append((job, first))
        for queue, other in enumerate(neighbours, start=2):
            descriptor = bench.appending(other, 0, rng, 1)
            await bench.submit(queue, descriptor, label=f"layer {other.layer} head {other.kv_head} step {step}")
        await bench.wait_dispatched(job)
    await bench.wait()
    bench.check()
    for (job, _), (following, first) in zip(jobs, jobs[1:]):
        bench.check_after(following, bench.append_writes(seq, first - 3, 3), job.label)
    await env.finish()


@cocotb.test()
async def append_response_held_after_attention(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(34)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=8, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(90, config)
    bench.host.fill_random(seq, 47, rng)

    # Hold every append write response; the first job's own outputs still complete
    env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
    first_row = seq.length
    first = await bench.submit(0, bench.appending(seq, 0, rng, 1), label="first job appends row 47")
    await bench.wait_dispatched(first)
    second = await bench.submit(1, bench.appending(seq, 0, rng, 1), label="second job appends row 48")

    # Wait for the first job's outputs and LSE to be acknowledged
    out_bytes = 2 * config.group * head_dim
    deadline = env.cycle + 40_000
    while env.cycle < deadline:
        outputs = bench.writes_of(first.descriptor.out_addr, out_bytes, ids={OUTPUT_WRITE_ID})
        outputs += bench.writes_of(first.descriptor.lse_addr, 4 * config.group, ids={OUTPUT_WRITE_ID})
        if len(outputs) >= 2 and all(txn.done_cycle is not None for txn in outputs):
            bench.log.info("first job's outputs acknowledged at cycle %d with its append response held", env.cycle)
            break
        await env.cycles(64)
    else:
        bench.log.warning("first job's outputs not acknowledged while its append response is held; the hold goes on")
    await env.cycles(HOLD_CYCLES)
    await bench.collect()
    assert first.record is None, f"record of {first.label} before its append write response"
    assert not bench.reads_of(second.descriptor.q_addr, 64, ids={CONTROL_READ_ID}), "second job dispatched while the append response is held"
    env.mem.release_writes()
    bench.log.info("append responses released at cycle %d", env.cycle)
    await bench.wait()
    bench.check()
    bench.check_after(second, bench.append_writes(seq, first_row, 1), first.label)
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_append(config, case):
    run_cocotb("test_append", config, testcase=case)
