"""Rings, slots, descriptor validation and the completion ring."""

import dataclasses

import cocotb
import numpy as np
import pytest

from sk_tb.bench import CONTROL_READ_ID, RECORD_WRITE_ID, Bench, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    IRQ_COMPLETION,
    IRQ_ERROR,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_ERR_INFO,
    REG_ERR_TAG,
    RING_WEIGHT,
    AttentionDescriptor,
    SlotConfig,
    Status,
    frame_shift_for,
    ring_register,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

JOB_TABLE_ENTRIES = 8
SPARE_RECORD = bytes([0xEE]) * 32
WEIGHTS = (1, 2, 3, 4)


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def start_bench(dut, **setup_args):
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=256, page=64)]))
    await bench.setup(**setup_args)
    return env, bench


def q_read_order(bench, jobs):
    """Jobs in the order of their first Q read, a view of the dispatch order."""
    first = {}
    for job in jobs:
        reads = bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID})
        if reads:
            first[job.key] = min(txn.issue_cycle for txn in reads)
    return sorted((job for job in jobs if job.key in first), key=lambda job: first[job.key])


@cocotb.test()
async def weighted_rings(dut):
    env, bench = await start_bench(dut, enable=False)
    rng = np.random.default_rng(41)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=1, page=16)
    await bench.program_slot(0, config)
    for queue, weight in enumerate(WEIGHTS):
        await env.apb.write(ring_register(queue, RING_WEIGHT), weight)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 32, rng)

    # Fill every ring before enabling, so that every ring stays backlogged at first
    jobs = []
    per_ring = bench.host.ring_size[0] - 1
    for queue in range(4):
        for number in range(per_ring):
            descriptor = bench.attention(seq, 0, rng, start=0, end=32)
            jobs.append(await bench.submit(queue, descriptor, label=f"ring {queue} job {number}"))
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    bench.check()

    # Compare dispatch shares while every ring is still backlogged
    window = 3 * sum(WEIGHTS)
    order = q_read_order(bench, jobs)
    assert len(order) == len(jobs), f"Q reads seen for {len(order)} of {len(jobs)} jobs"
    counts = [sum(1 for job in order[:window] if job.queue == queue) for queue in range(4)]
    expected = [window * weight / sum(WEIGHTS) for weight in WEIGHTS]
    bench.log.info("first %d dispatches per ring: %s, weighted shares %s", window, counts, [round(value, 1) for value in expected])
    for queue in range(4):
        low, high = 0.5 * expected[queue] - 1, 1.5 * expected[queue] + 1
        assert low <= counts[queue] <= high, f"ring {queue} (weight {WEIGHTS[queue]}) took {counts[queue]} of the first {window} dispatches"
    for queue in range(4):
        ring_jobs = [job for job in order if job.queue == queue]
        indices = [job.index for job in ring_jobs]
        assert indices == sorted(indices), f"ring {queue} dispatched out of ring order: {indices}"
    await env.finish()


@cocotb.test()
async def stale_slot_generation(dut):
    env, bench = await start_bench(dut, enable=False)
    rng = np.random.default_rng(42)
    head_dim = head_dim_for_build(128)
    old = SlotConfig(head_dim=head_dim, group=4, page=16)
    new = SlotConfig(head_dim=head_dim_for_build(64), group=2, page=32, causal=True)
    generation = await bench.program_slot(2, old)
    seq = bench.host.new_sequence(2, old)
    bench.host.fill_random(seq, 70, rng)

    # A queued job of the old generation, then the slot is rewritten and committed under it
    queued = await bench.submit(0, bench.attention(seq, 2, rng), label="queued before the commit", model=False)
    ahead = bench.attention(seq, 2, rng)
    ahead.generation = (generation + 5) & 0xFFFF
    future = await bench.submit(1, ahead, label="generation ahead of the slot", model=False)
    await bench.program_slot(2, new)
    bench.run_model(queued)
    bench.run_model(future)
    bench.expect_status(queued, Status.STALE_SLOT)
    bench.expect_status(future, Status.STALE_SLOT)

    # A job of the new generation, and a shadow write without commit that must not matter
    fresh_seq = bench.host.new_sequence(3, new)
    bench.host.fill_random(fresh_seq, 50, rng)
    current = await bench.submit(0, bench.attention(fresh_seq, 2, rng, qtok=3), label="new generation")
    bench.expect_status(current, Status.SUCCESS)
    await bench.host.program_slot(2, SlotConfig(head_dim=head_dim, group=16, page=64), commit=False)
    bench.host.slots[2] = new
    shadowed = await bench.submit(2, bench.attention(fresh_seq, 2, rng, qtok=2), label="after a shadow write without commit")
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    bench.check()
    assert bench.host.irq_seen & IRQ_ERROR, "no ERROR interrupt for the stale jobs"
    bench.log.info("stale jobs failed, %s and %s succeeded", current.label, shadowed.label)
    await env.finish()


def bad_cases(bench, seq, slot, rng, reserved_slots):
    """(label, descriptor) pairs that each break one Validation rule."""
    config = bench.host.slots[slot]
    base = bench.attention(seq, slot, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2)
    new_addr = bench.host.buffers.alloc(4 * 16 * config.head_dim * 2)
    cases = [
        ("qtok 0", dataclasses.replace(base, qtok=0)),
        ("qtok 17", dataclasses.replace(base, qtok=17)),
        ("qtok 31", dataclasses.replace(base, qtok=31)),
        (f"G={config.group} times qtok 9 above 64 rows", dataclasses.replace(base, qtok=9)),
        ("start above end", dataclasses.replace(base, start=41, end=40, qpos0=39)),
        ("new_rows 17", dataclasses.replace(base, new_rows=17, new_addr=new_addr, qpos0=1)),
        ("new rows before start", dataclasses.replace(base, start=10, end=40, qpos0=8, new_rows=3, new_addr=new_addr)),
        ("new rows past end", dataclasses.replace(base, start=0, end=40, qpos0=39, new_rows=2, new_addr=new_addr)),
        ("new rows with an empty range", dataclasses.replace(base, start=20, end=20, qpos0=20, new_rows=1, new_addr=new_addr)),
        ("q_addr not aligned", dataclasses.replace(base, q_addr=base.q_addr + 32)),
        ("out_addr not aligned", dataclasses.replace(base, out_addr=base.out_addr + 2)),
        ("lse_addr not aligned", dataclasses.replace(base, lse_addr=base.lse_addr + 4)),
        ("bt_addr not aligned", dataclasses.replace(base, bt_addr=base.bt_addr + 8)),
        ("new_addr not aligned", dataclasses.replace(base, qpos0=seq.length - 1, new_rows=1, new_addr=new_addr + 16)),
        ("stale generation and qtok 0 (stale slot first)", dataclasses.replace(base, qtok=0, generation=(base.generation + 1) & 0xFFFF)),
    ]
    for reserved_slot, what in reserved_slots:
        descriptor = dataclasses.replace(base, slot=reserved_slot, generation=bench.host.generations[reserved_slot])
        cases.append((what, descriptor))
    for opcode in (0, 6, 0x7F, 0xFF):
        cases.append((f"opcode {opcode}", raw_descriptor(opcode, bench.host.take_tag())))
    for _, descriptor in cases:
        if isinstance(descriptor, AttentionDescriptor):
            descriptor.tag = bench.host.take_tag()
    return cases


@cocotb.test()
async def bad_descriptors(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(43)
    max_head_dim = plusarg_int("sk_max_head_dim", 256)
    head_dim = head_dim_for_build(128)
    config = SlotConfig(head_dim=head_dim, group=8, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(4, config)
    bench.host.fill_random(seq, 40, rng)

    # Slots whose codes are reserved or above the build
    reserved = []
    await bench.program_slot(3, SlotConfig(head_dim=head_dim, group=8, page=16, cfg_override=config.cfg_word() | 0x3))
    reserved.append((3, "reserved HEAD_DIM code 3"))
    await bench.program_slot(4, SlotConfig(head_dim=head_dim, group=8, page=16, cfg_override=config.cfg_word() | 0x300))
    reserved.append((4, "reserved PAGE code 3"))
    if max_head_dim < 256:
        await bench.program_slot(5, SlotConfig(head_dim=2 * max_head_dim, group=8, page=16))
        reserved.append((5, f"head dimension {2 * max_head_dim} above MAX_HEAD_DIM {max_head_dim}"))

    for number, (label, descriptor) in enumerate(bad_cases(bench, seq, 0, rng, reserved)):
        job = await bench.submit(number % 4, descriptor, label=label)
        wanted = Status.STALE_SLOT if label.startswith("stale") else Status.BAD_DESCRIPTOR
        bench.expect_status(job, wanted)
    good = await bench.submit(0, bench.attention(seq, 0, rng), label="valid job after the bad ones")
    await bench.wait()
    bench.check()
    assert good.record.status == Status.SUCCESS
    assert bench.host.irq_seen & IRQ_ERROR, "no ERROR interrupt"

    # ERR_INFO and ERR_TAG name the last failed record and its ring index
    last = await bench.submit(2, raw_descriptor(0x42, 0xBEEF), label="opcode 0x42 alone")
    await bench.wait()
    bench.check()
    info = await env.apb.read(REG_ERR_INFO)
    tag = await env.apb.read(REG_ERR_TAG)
    assert info == (Status.BAD_DESCRIPTOR | (2 << 8)), f"ERR_INFO 0x{info:x}"
    assert tag == 0xBEEF | (last.index << 16), f"ERR_TAG 0x{tag:x}, expected tag 0xBEEF and ring index {last.index}"
    bench.log.info("ERR_INFO 0x%x and ERR_TAG 0x%x name %s", info, tag, last.label)
    await env.finish()


@cocotb.test()
async def completion_ring_full(dut):
    env, bench = await start_bench(dut, cring_log2=2)
    rng = np.random.default_rng(44)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(5, config)
    bench.host.fill_random(seq, 48, rng)
    capacity = bench.host.cring_size - 1
    count = capacity + JOB_TABLE_ENTRIES + 3
    bench.memory.write(bench.host.cring_base + 32 * capacity, SPARE_RECORD)

    # Submit more jobs than the ring and the job table hold, without reading any record
    jobs = []
    for number in range(count):
        descriptor = bench.attention(seq, 0, rng, start=0, end=48)
        jobs.append(await bench.submit(number % 2, descriptor, label=f"job {number}"))
    deadline = env.cycle + 60_000
    while await env.apb.read(REG_CRING_TAIL) != capacity:
        assert env.cycle < deadline, "completion ring never filled"
        await env.cycles(200)
    await env.cycles(6_000)

    # Check that the ring stays full and nothing more is written
    tail = await env.apb.read(REG_CRING_TAIL)
    records = env.mem.w.transactions(ids={RECORD_WRITE_ID})
    q_reads = [job for job in jobs if bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID})]
    bench.log.info("ring full: CRING_TAIL %d, %d record writes, %d jobs started", tail, len(records), len(q_reads))
    assert tail == capacity, f"CRING_TAIL {tail} with CRING_HEAD 0 and {capacity} free entries"
    assert len(records) == capacity, f"{len(records)} record writes into a ring of {capacity} free entries"
    spare = bench.memory.read(bench.host.cring_base + 32 * capacity, 32)
    assert spare == SPARE_RECORD, f"the slot behind CRING_HEAD was overwritten: {spare.hex()}"
    assert len(q_reads) <= capacity + JOB_TABLE_ENTRIES, f"{len(q_reads)} jobs started with the completion ring full"

    # Free the ring; every record then arrives exactly once
    await bench.wait()
    bench.check()
    assert len(env.mem.w.transactions(ids={RECORD_WRITE_ID})) == count
    assert bench.host.irq_seen & IRQ_COMPLETION
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_queues(config, case):
    run_cocotb("test_queues", config, testcase=case)
