"""Per-ring pause, drain and abort, and clearing CTRL.ENABLE."""

import cocotb
import numpy as np
import pytest

from sk_tb.bench import CONTROL_READ_ID, Bench
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    IRQ_DRAINED_SHIFT,
    REG_CTRL,
    REG_IRQ_STATUS,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_PAUSED,
    SlotConfig,
    Status,
    frame_shift_for,
)
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, plusarg_int, run_cocotb

QUIET_CYCLES = 3000


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup()
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    return env, bench, config


def started(bench, job):
    return bool(bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID}))


@cocotb.test()
async def pause_and_resume(dut):
    env, bench, config = await start_bench(dut)
    rng = np.random.default_rng(131)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 200, rng)
    await bench.host.set_ring_control(1, RING_CTRL_PAUSE)
    status = await bench.host.ring_status(1)
    assert status & RING_STATUS_PAUSED, f"ring 1 STATUS 0x{status:x} after PAUSE"

    # The paused ring dispatches nothing while the others run
    paused = [await bench.submit(1, bench.attention(seq, 0, rng), label=f"paused ring job {number}") for number in range(3)]
    running = [await bench.submit(0, bench.attention(seq, 0, rng), label=f"running ring job {number}") for number in range(3)]
    await bench.wait(jobs=running)
    await env.cycles(QUIET_CYCLES)
    await bench.collect()
    assert not any(job.record for job in paused), "a paused ring's job completed"
    assert not any(started(bench, job) for job in paused), "a paused ring's job started"
    await bench.host.set_ring_control(1, 0)
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def drain_a_ring(dut):
    env, bench, config = await start_bench(dut)
    rng = np.random.default_rng(132)
    seq = bench.host.new_sequence(2, config)
    bench.host.fill_random(seq, 300, rng)

    # Every descriptor up to the tail at the request completes, then the ring pauses
    before = [await bench.submit(2, bench.attention(seq, 0, rng), label=f"before the drain {number}") for number in range(4)]
    await bench.host.set_ring_control(2, RING_CTRL_DRAIN)
    after = [await bench.submit(2, bench.attention(seq, 0, rng), label=f"after the drain {number}") for number in range(2)]
    await bench.wait(jobs=before)
    deadline = env.cycle + 20_000
    while (await bench.host.ring_status(2)) & RING_STATUS_DRAINING:
        assert env.cycle < deadline, "ring 2 still draining after its jobs completed"
        await env.cycles(64)
    status = await bench.host.ring_status(2)
    assert status & RING_STATUS_PAUSED, f"ring 2 STATUS 0x{status:x} after the drain"
    assert bench.host.irq_seen & (1 << (IRQ_DRAINED_SHIFT + 2)) or await env.apb.read(REG_IRQ_STATUS) & (1 << (IRQ_DRAINED_SHIFT + 2)), "no DRAINED[2] interrupt"
    await env.cycles(QUIET_CYCLES)
    await bench.collect()
    assert not any(job.record for job in after), "a job announced after the drain request ran before the ring was resumed"
    await bench.host.set_ring_control(2, 0)
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def abort_a_ring(dut):
    env, bench, config = await start_bench(dut)
    rng = np.random.default_rng(133)
    victim = bench.host.new_sequence(3, config)
    bench.host.fill_random(victim, 700, rng)
    bystander = bench.host.new_sequence(4, config)
    bench.host.fill_random(bystander, 700, rng)

    # Long jobs on ring 3 (running or queued) and on ring 0, then ring 3 is aborted
    doomed = []
    for number in range(6):
        job = await bench.submit(3, bench.appending(victim, 0, rng, 1) if number == 0 else bench.attention(victim, 0, rng), label=f"ring 3 job {number}")
        job.allowed = {Status.ABORTED}
        doomed.append(job)
    others = [await bench.submit(0, bench.attention(bystander, 0, rng), label=f"ring 0 job {number}") for number in range(3)]
    await bench.wait_dispatched(doomed[0])
    await env.cycles(300)
    await bench.host.set_ring_control(3, RING_CTRL_ABORT)
    after = await bench.submit(3, bench.attention(bystander, 0, rng, start=0, end=100, qpos0=99), label="ring 3 job after the abort request")
    await bench.wait()
    bench.check(memory=False)
    aborted = [job for job in doomed if job.record.status == Status.ABORTED]
    bench.log.info("%d of %d ring 3 jobs aborted", len(aborted), len(doomed))
    assert aborted, "no job of the aborted ring completed aborted"
    assert all(job.record.status == Status.SUCCESS for job in others), "another ring's job was affected"
    assert after.record.status == Status.SUCCESS
    status = await bench.host.ring_status(3)
    assert not status & RING_STATUS_ABORTING, f"ring 3 STATUS 0x{status:x} after the abort completed"

    # Bus memory matches the model outside the aborted jobs' buffers and pages
    ignore = []
    for job in aborted:
        descriptor = job.descriptor
        ignore.append((descriptor.out_addr, descriptor.out_addr + 2 * 64 * config.head_dim))
        ignore.append((descriptor.lse_addr, descriptor.lse_addr + 4 * 64))
    for entry in victim.entries:
        address = bench.host.pages.frame_address(entry.page)
        ignore.append((address, address + (1 << bench.host.pages.frame_shift)))
    bench.check_memory(ignore)
    await env.finish()


@cocotb.test()
async def disable_lets_dispatched_jobs_finish(dut):
    env, bench, config = await start_bench(dut)
    rng = np.random.default_rng(134)
    seq = bench.host.new_sequence(5, config)
    bench.host.fill_random(seq, 300, rng)
    jobs = [await bench.submit(number % 4, bench.attention(seq, 0, rng), label=f"job {number}") for number in range(12)]
    await bench.wait_dispatched(jobs[0])
    await env.apb.write(REG_CTRL, 0)
    heads = [await bench.host.refresh_head(queue) for queue in range(4)]

    # Dispatched jobs finish; HEAD stays where it was, so nothing more is dispatched
    await env.cycles(QUIET_CYCLES * 4)
    await bench.collect()
    later = [await bench.host.refresh_head(queue) for queue in range(4)]
    assert later == heads, f"HEAD moved from {heads} to {later} with ENABLE clear"
    dispatched = [job for job in jobs if await bench.dispatched(job)]
    unfinished = [job.label for job in dispatched if job.record is None]
    early = [job.label for job in jobs if job not in dispatched and job.record is not None]
    bench.log.info("%d jobs dispatched before ENABLE was cleared; HEAD %s", len(dispatched), heads)
    assert not unfinished, f"dispatched jobs without a record: {unfinished}"
    assert not early, f"undispatched jobs with a record: {early}"
    assert len(dispatched) < len(jobs), "every job was dispatched before ENABLE was cleared"
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    bench.check()
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config", [DEFAULT_BUILD, SMALL_BUILD], ids=["default", "small"])
def test_ring_control(config):
    run_cocotb("test_ring_control", config, seed=1)
