"""Memory behaviour and resets around traffic."""

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from sk_tb import host as regs
from sk_tb.axi_mem import PAGE_MASK, ReadPortConfig, WritePortConfig
from helpers_ext import poll_until

from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, COPY_READ_ID, COPY_WRITE_ID, OUTPUT_WRITE_ID, RECORD_WRITE_ID, Bench, raw_descriptor
from sk_tb.env import CLOCK_PERIOD_PS, TopEnv
from sk_tb.host import LINE_BYTES, RECORD_BYTES, CopyDescriptor, SlotConfig, Status, frame_shift_for
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

FRAME_SHIFT = frame_shift_for([SlotConfig(head_dim=256, page=64)])
AW_BLOCK_CYCLES = 4000
COPY_STALL_CYCLES = 2000
COPY_STALL_LINES = 33
COPY_BURST_BEATS = 32
UNKNOWN_OPCODE = 0x42
FIRST_REGION = dict(buffer_base=0x1000_0000, kv_base=0x4000_0000)
SECOND_REGION = dict(buffer_base=0x2000_0000, kv_base=0x8000_0000)


def head_dim_for_build(wanted):
    return min(wanted, plusarg_int("sk_max_head_dim", 256))


async def mixed_traffic(bench, rng, sequence_base, decode_tokens=120):
    """Decode, appending decode and prefill jobs on every ring; returns the jobs."""
    head_dim = head_dim_for_build(128)
    configs = [
        SlotConfig(head_dim=head_dim, group=8, page=16),
        SlotConfig(head_dim=head_dim_for_build(64), group=4, page=32, causal=True),
        SlotConfig(head_dim=head_dim, group=16, page=64, window=100),
    ]
    for slot, config in enumerate(configs):
        await bench.program_slot(slot, config)
    jobs = []
    for queue in range(4):
        slot = queue % len(configs)
        config = configs[slot]
        seq = bench.host.new_sequence(sequence_base + queue, config)
        bench.host.fill_random(seq, decode_tokens, rng)
        jobs.append(await bench.submit(queue, bench.attention(seq, slot, rng), label=f"ring {queue} decode"))
        qpos0 = seq.length
        new = bench.new_rows(seq, 2, rng)
        appending = bench.attention(seq, slot, rng, qtok=2, qpos0=qpos0, new=new)
        jobs.append(await bench.submit(queue, appending, label=f"ring {queue} appending decode"))
        qtok = max(1, 32 // config.group)
        prefill = bench.attention(seq, slot, rng, qtok=qtok, start=0, end=seq.length, qpos0=seq.length - qtok)
        jobs.append(await bench.submit(queue, prefill, label=f"ring {queue} {qtok}-token chunk"))
    return jobs


def copy_bursts(writes):
    """Address and beat count of every copy burst for the model's writes, in write order.

    The copy writer issues bursts of at most 32 beats that stop at 4 KiB.
    """
    bursts = []
    for write in writes:
        address = write.address
        while address < write.end:
            stop = min(write.end, address + COPY_BURST_BEATS * LINE_BYTES, (address | PAGE_MASK) + 1)
            bursts.append((address, (stop - address) // LINE_BYTES))
            address = stop
    return bursts


async def wait_for_aw(env, ident, timeout_cycles):
    """Wait until AWVALID is high with AWID ident; return the cycle."""
    deadline = env.cycle + timeout_cycles
    while not (int(env.dut.axi_w_awvalid.value) and int(env.dut.axi_w_awid.value) == ident):
        assert env.cycle < deadline, f"no AW with ID {ident} offered within {timeout_cycles} cycles"
        await env.cycles(1)
    return env.cycle


async def copy_with_aw_blocked(bench, source, record_first):
    """Copy 33 K and 33 V lines while AWREADY is held low, then check the bursts on the bus log."""
    env = bench.env
    variant = "after a rejected descriptor" if record_first else "alone"
    first_write = len(env.mem.w.log)
    first_read = len(env.mem.r1.log)

    # Hold AWREADY low
    env.mem.configure_writes(awready_stall=1.0)
    blocked = env.cycle

    # Park the record AW of a rejected descriptor on the port
    rejected = None
    if record_first:
        rejected = await bench.submit(0, raw_descriptor(UNKNOWN_OPCODE, bench.host.take_tag()), label="unknown opcode ahead of the copy")
        bench.expect_status(rejected, Status.BAD_DESCRIPTOR)
        offered = await wait_for_aw(env, RECORD_WRITE_ID, COPY_STALL_CYCLES)
        bench.log.info("record AW of the rejected descriptor offered at cycle %d", offered)

    # Copy with nothing appending ahead of it
    copy = CopyDescriptor(
        tag=bench.host.take_tag(),
        src_page=source.entries[0].page,
        dst_page=bench.host.pages.alloc(),
        k_lines=COPY_STALL_LINES,
        v_lines=COPY_STALL_LINES,
    )
    job = await bench.submit(0, copy, label=f"copy of {COPY_STALL_LINES} K and V lines {variant}")
    bench.expect_status(job, Status.SUCCESS)
    expected = copy_bursts(job.result.writes)
    assert [beats for _, beats in expected] == [32, 1, 32, 1], f"the copy does not split into bursts of 32, 1, 32 and 1 beats: {expected}"

    # Release AW after the stall and check against the model
    await env.cycles(COPY_STALL_CYCLES)
    released = env.cycle
    env.mem.configure_writes(awready_stall=0.0)
    bench.log.info("AW blocked from cycle %d to %d, copy %s", blocked, released, variant)
    await bench.wait()
    bench.check()
    assert job.record.status == Status.SUCCESS, f"{job.label}: {job.record}"

    # Require exactly the four copy bursts, all accepted after the release
    writes = env.mem.w.log[first_write:]
    bursts = [txn for txn in writes if txn.id == COPY_WRITE_ID]
    for txn in bursts:
        bench.log.info("copy burst %s", txn)
    found = [(txn.addr, txn.length) for txn in bursts]
    assert found == expected, f"copy bursts {[(hex(a), n) for a, n in found]}, expected {[(hex(a), n) for a, n in expected]}"
    early = [str(txn) for txn in bursts if txn.issue_cycle < released]
    assert not early, f"copy bursts accepted while AW was blocked: {early}"

    # Require the source read while AW was blocked
    reads = [txn for txn in env.mem.r1.log[first_read:] if txn.id == COPY_READ_ID and txn.done_cycle is not None and txn.done_cycle < released]
    assert reads, "no copy read completed while AW was blocked"

    # Require the first AW on the port to wait through the block
    if record_first:
        address = bench.host.cring_base + RECORD_BYTES * rejected.record.slot_index
        waiting = next(txn for txn in writes if txn.id == RECORD_WRITE_ID and txn.first_byte == address)
    else:
        waiting = bursts[0]
    bench.log.info("first AW offered at cycle %d and accepted at cycle %d", waiting.valid_cycle, waiting.issue_cycle)
    assert blocked < waiting.valid_cycle < released <= waiting.issue_cycle, f"{waiting} was not offered while AW was blocked (cycles {blocked} to {released})"
    if record_first:
        assert waiting.issue_cycle < bursts[0].issue_cycle, f"the copy's first AW was accepted before the record AW {waiting}"


@cocotb.test()
async def heavy_backpressure(dut):
    reads = ReadPortConfig(latency=100, latency_jitter=300, arready_stall=0.3, rvalid_gap=0.3)
    writes = WritePortConfig(awready_stall=0.4, wready_stall=0.4, b_latency=10, b_latency_jitter=300, bvalid_gap=0.5)
    env = await TopEnv(dut, read_config=reads, write_config=writes).start()
    bench = Bench(env, frame_shift=FRAME_SHIFT)
    await bench.setup()
    rng = np.random.default_rng(51)
    await mixed_traffic(bench, rng, 500)
    await bench.wait()
    bench.check()
    await env.finish()


@cocotb.test()
async def write_stalls_on_every_client(dut):
    writes = WritePortConfig(awready_stall=0.9, wready_stall=0.6, b_latency=16, b_latency_jitter=32)
    env = await TopEnv(dut, write_config=writes).start()
    bench = Bench(env, frame_shift=FRAME_SHIFT)
    await bench.setup()
    rng = np.random.default_rng(58)

    # Queue outputs, records and appends on every ring
    await mixed_traffic(bench, rng, 560)

    # Add copies, so that the copy writer also meets the stalled port
    config = bench.host.slots[0]
    source = bench.host.new_sequence(570, config)
    bench.host.fill_random(source, 4 * config.page, rng)
    lines = config.plane_bytes() // LINE_BYTES
    for block, entry in enumerate(source.entries):
        copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=entry.page, dst_page=bench.host.pages.alloc(), k_lines=lines, v_lines=lines)
        await bench.submit(block % 4, copy, label=f"copy of block {block}")
    await bench.wait()

    # Block AW while every client has writes to offer, then let it go
    env.mem.configure_writes(awready_stall=1.0)
    blocked = env.cycle

    # Reject descriptors at once, so that their records queue up behind the blocked AW
    for number in range(6):
        await bench.submit(number % 4, raw_descriptor(UNKNOWN_OPCODE, bench.host.take_tag()), label=f"unknown opcode {number} with AW blocked")

    # Queue a decode, an append across a page boundary and a copy on every ring
    for queue in range(4):
        seq = bench.host.new_sequence(575 + queue, config)
        bench.host.fill_random(seq, 2 * config.page - 1, rng)
        await bench.submit(queue, bench.attention(seq, 0, rng, qtok=1, start=0, end=seq.length), label=f"ring {queue} decode with AW blocked")
        await bench.submit(queue, bench.appending(seq, 0, rng, 2), label=f"ring {queue} append across a page boundary with AW blocked")
        copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=source.entries[queue].page, dst_page=bench.host.pages.alloc(), k_lines=lines, v_lines=lines)
        await bench.submit(queue, copy, label=f"ring {queue} copy with AW blocked")
    await env.cycles(AW_BLOCK_CYCLES)
    bench.log.info("AW blocked from cycle %d to %d", blocked, env.cycle)
    env.mem.configure_writes(awready_stall=0.9)
    await bench.wait()
    bench.check()

    # Require writes of every client through the stalled port
    counts = {name: len(env.mem.w.transactions(ids={ident})) for name, ident in (("output", OUTPUT_WRITE_ID), ("record", RECORD_WRITE_ID), ("append", APPEND_WRITE_ID), ("copy", COPY_WRITE_ID))}
    bench.log.info("write bursts per client: %s", counts)
    assert all(counts.values()), f"a write client issued nothing: {counts}"
    await env.finish()


@cocotb.test()
async def copy_aw_stall(dut):
    env = await TopEnv(dut, write_config=WritePortConfig(b_latency=16)).start()
    bench = Bench(env, frame_shift=FRAME_SHIFT)
    await bench.setup()
    rng = np.random.default_rng(59)
    config = SlotConfig(head_dim=64, group=4, page=32)
    await bench.program_slot(0, config)
    source = bench.host.new_sequence(590, config)
    bench.host.fill_random(source, 2 * config.page, rng)

    # Stall the copy's own first AW, then one behind a record AW
    await copy_with_aw_blocked(bench, source, record_first=False)
    await copy_with_aw_blocked(bench, source, record_first=True)
    await env.finish()


@cocotb.test()
async def interleaved_read_data(dut):
    reads = ReadPortConfig(latency=150, latency_jitter=60, interleave=True, rvalid_gap=0.1)
    env = await TopEnv(dut, read_config=reads).start()
    bench = Bench(env, frame_shift=FRAME_SHIFT)
    await bench.setup()
    rng = np.random.default_rng(52)
    await mixed_traffic(bench, rng, 520)
    await bench.wait()
    bench.check()
    await env.finish()


def open_descriptor_reads(bench):
    reads = []
    for queue in range(4):
        base = bench.host.rings[queue]
        reads += [txn for txn in bench.reads_of(base, 64 * bench.host.ring_size[queue], ids={CONTROL_READ_ID}) if txn.done_cycle is None]
    return reads


async def reset_under_traffic(dut, reset_cycles):
    """Reset the block and the memory path with jobs, descriptor reads and writes in flight, then check a fresh workload."""
    env = await TopEnv(dut).start()
    bench = Bench(env, frame_shift=FRAME_SHIFT, **FIRST_REGION)
    await bench.setup()
    rng = np.random.default_rng(53)
    await mixed_traffic(bench, rng, 540, decode_tokens=400)

    # Wait for bursts on every port
    deadline = env.cycle + 50_000
    while not all(port.outstanding for port in (env.mem.r0, env.mem.r1)) or not env.mem.w.log:
        assert env.cycle < deadline, "traffic never reached both read ports and the write port"
        await env.cycles(32)
    await env.cycles(500)

    # Hold output write responses until a write is open
    # The held responses keep writes in flight up to the reset, which drops them with the memory path.
    env.mem.hold_writes({OUTPUT_WRITE_ID}, data=False, responses=True)
    await poll_until(bench, lambda: env.mem.w.outstanding, every=1, timeout_cycles=20_000, what="an open output write")

    # Announce one more decode on every ring and reset while a descriptor read is open
    for queue in range(4):
        config = bench.host.slots[queue % 3]
        seq = bench.host.new_sequence(550 + queue, config)
        bench.host.fill_random(seq, 2 * config.page, rng)
        await bench.submit(queue, bench.attention(seq, queue % 3, rng), label=f"ring {queue} decode announced before the reset")
    await poll_until(bench, lambda: open_descriptor_reads(bench) and all(port.outstanding for port in env.mem.ports), every=1, timeout_cycles=2_000, what="an open descriptor read with bursts open on every port")
    open_bursts = [port.outstanding for port in env.mem.ports]
    print(f"reset of {reset_cycles} cycles at cycle {env.cycle} with {open_bursts} bursts open on r0, r1 and w, {len(open_descriptor_reads(bench))} descriptor reads open, {len(bench.jobs)} jobs announced", flush=True)
    reset_cycle = env.cycle
    await env.reset(reset_cycles)
    env.mem.release_writes()

    # Check that the rings restarted empty
    for queue in range(4):
        assert await env.apb.read(regs.ring_register(queue, regs.RING_HEAD)) == 0
        assert await env.apb.read(regs.ring_register(queue, regs.RING_TAIL)) == 0
    assert await env.apb.read(regs.REG_CRING_TAIL) == 0
    assert await env.apb.read(regs.REG_CTRL) == 0

    # A fresh host in other buffers; every job must match the model
    fresh = Bench(env, name="fresh", frame_shift=FRAME_SHIFT, **SECOND_REGION)
    await fresh.setup()
    await mixed_traffic(fresh, np.random.default_rng(54), 560)
    await fresh.wait()
    fresh.check(memory=False)
    print(f"reset of {reset_cycles} cycles: {fresh.matched} jobs after it matched the model", flush=True)

    # Nothing of the old jobs may be written after the reset
    late = [txn for txn in env.mem.w.log if txn.issue_cycle > reset_cycle and txn.addr < SECOND_REGION["buffer_base"]]
    assert not late, f"{len(late)} writes into the old buffers after the reset, first {late[0]}"
    await env.finish()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    await reset_under_traffic(dut, 16)


@cocotb.test()
async def mid_traffic_reset_of_one_cycle(dut):
    await reset_under_traffic(dut, 1)


async def first_cycle_after_reset(dut, reset_cycles):
    """Read and doorbell in the first cycle after a reset of reset_cycles, then run the announced job."""
    env = await TopEnv(dut).start()
    rng = np.random.default_rng(55)
    for access in ("read", "doorbell"):
        bench = Bench(env, name=f"first_{access}", frame_shift=FRAME_SHIFT)
        config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
        seq = bench.host.new_sequence(7, config)
        bench.host.fill_random(seq, 40, rng)
        bench.host.slots[0] = config

        # Ring 1 keeps its reset base (address 0) and size, so its descriptor 0 is placed there now
        bench.host.rings[1] = 0
        bench.host.ring_size[1] = 16
        descriptor = bench.attention(seq, 0, rng, qtok=2)
        descriptor.generation = 1
        job = bench.place(1, descriptor, label=f"job announced in the first cycle ({access})", model=False)

        tasks = []

        def first_cycle():
            if access == "read":
                tasks.append(env.apb.start_read(regs.REG_ID))
            tasks.append(env.apb.start_write(regs.ring_register(1, regs.RING_TAIL), 1))

        await env.reset(reset_cycles, before_release=first_cycle)
        results = [await task for task in tasks]
        first = env.apb.accesses[-len(tasks)]
        assert first.wait_states == 1, f"{first}: {first.wait_states} wait states in the first cycle after reset"
        if access == "read":
            assert results[0] == regs.ID_VALUE, f"ID read 0x{results[0]:08x} in the first cycle after reset"
        status = await env.apb.read(regs.ring_register(1, regs.RING_STATUS))
        assert not status & regs.RING_STATUS_EMPTY, f"ring 1 STATUS 0x{status:x} after a first-cycle doorbell"

        # Program everything else, then enable and check the job
        await env.apb.write(regs.REG_KV_BASE_LO, bench.host.pages.kv_base & 0xFFFFFFFF)
        await env.apb.write(regs.REG_KV_BASE_HI, bench.host.pages.kv_base >> 32)
        await env.apb.write(regs.REG_FRAME_SHIFT, bench.host.pages.frame_shift)
        bench.engine.state.kv_base = bench.host.pages.kv_base
        bench.engine.state.frame_shift = bench.host.pages.frame_shift
        bench.host.cring_size = 16
        bench.host.cring_base = bench.host.buffers.alloc(16 * regs.RECORD_BYTES)
        await env.apb.write(regs.REG_CRING_BASE_LO, bench.host.cring_base & 0xFFFFFFFF)
        await env.apb.write(regs.REG_CRING_BASE_HI, bench.host.cring_base >> 32)
        await env.apb.write(regs.REG_CRING_SIZE, 4)
        await env.apb.write(regs.REG_IRQ_ENABLE, regs.IRQ_COMPLETION | regs.IRQ_ERROR)
        await bench.program_slot(0, config)
        bench.run_model(job)
        bench.expect_status(job, regs.Status.SUCCESS)
        await env.apb.write(regs.REG_CTRL, regs.CTRL_ENABLE)
        await bench.wait()
        bench.check(memory=False)
        print(f"first-cycle {access} after a reset of {reset_cycles} cycles: job completed and matched", flush=True)
    await env.finish()


@cocotb.test()
async def doorbell_in_first_cycle_after_reset(dut):
    await first_cycle_after_reset(dut, 8)


@cocotb.test()
async def doorbell_in_first_cycle_after_one_cycle_reset(dut):
    await first_cycle_after_reset(dut, 1)


async def reset_released_on_edge(env, cycles=16):
    """Hold rst_n low, then raise it in the same time step as a rising clock edge.

    The write lands before the simulator evaluates that edge, so every flop leaves reset
    on it, one cycle earlier than with a release after the edge.
    """
    await RisingEdge(env.dut.clk)
    env.dut.rst_n.value = 0
    env.apb.abort()
    env.resets += 1
    await env.cycles(cycles)
    await FallingEdge(env.dut.clk)
    await Timer(CLOCK_PERIOD_PS // 2, unit="ps")
    env.dut.rst_n.value = 1
    await ReadOnly()
    assert int(env.dut.clk.value) == 1, "rst_n was not released on a rising clock edge"
    env.log.info("reset %d released on the clock edge at cycle %d", env.resets, env.cycle)
    await RisingEdge(env.dut.clk)


async def small_job(env, name, sequence_id, rng):
    """One decode job on ring 0 of a freshly set up bench, checked against the model."""
    bench = Bench(env, name=name, frame_shift=FRAME_SHIFT, **SECOND_REGION)
    await bench.setup()
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(sequence_id, config)
    bench.host.fill_random(seq, 40, rng)
    await bench.submit(0, bench.attention(seq, 0, rng), label=f"{name} decode")
    await bench.wait()
    bench.check(memory=False)


async def release_on_clock_edge(dut, reset_cycles):
    """Release an idle and a busy block on a clock edge after a reset of reset_cycles, and run a job after each."""
    env = await TopEnv(dut).start()
    rng = np.random.default_rng(57)

    # Release an idle block on the edge
    await reset_released_on_edge(env, reset_cycles)
    await env.cycles(8)
    await small_job(env, "after_idle_release", 11, rng)

    # Release on the edge with read bursts open on both ports, from fresh slot generations
    await env.reset(reset_cycles)
    bench = Bench(env, frame_shift=FRAME_SHIFT, **FIRST_REGION)
    await bench.setup()
    await mixed_traffic(bench, rng, 580, decode_tokens=200)
    deadline = env.cycle + 50_000
    while not all(port.outstanding for port in (env.mem.r0, env.mem.r1)) or not env.mem.w.log:
        assert env.cycle < deadline, "traffic never reached both read ports and the write port"
        await env.cycles(32)
    await env.cycles(300)
    print(f"reset of {reset_cycles} cycles at cycle {env.cycle} with {[port.outstanding for port in env.mem.ports]} bursts open", flush=True)
    reset_cycle = env.cycle
    await reset_released_on_edge(env, reset_cycles)

    # Check the rings restarted empty and a new job still matches the model
    for queue in range(4):
        assert await env.apb.read(regs.ring_register(queue, regs.RING_TAIL)) == 0
    assert await env.apb.read(regs.REG_CTRL) == 0
    await small_job(env, "after_busy_release", 12, rng)
    late = [txn for txn in env.mem.w.log if txn.issue_cycle > reset_cycle and txn.addr < SECOND_REGION["buffer_base"]]
    assert not late, f"{len(late)} writes into the old buffers after the reset, first {late[0]}"
    await env.finish()


@cocotb.test()
async def reset_release_on_clock_edge(dut):
    await release_on_clock_edge(dut, 16)


@cocotb.test()
async def clock_edge_release_after_one_cycle(dut):
    await release_on_clock_edge(dut, 1)


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_memory(config, case):
    run_cocotb("test_memory", config, testcase=case)
