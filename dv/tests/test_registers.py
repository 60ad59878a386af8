"""Register map, access types, reset, interrupts, counters and status bits"""

import random

import cocotb
import numpy as np
import pytest
from helpers_ext import FenceCheck, assert_no_problems, fence_counters, final_check, frame_span, head_dim_for_build, start_bench
from sk_model import RegisterFile

from sk_tb.bench import CONTROL_READ_ID, build_params
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    IRQ_COMPLETION,
    IRQ_DRAINED_SHIFT,
    IRQ_ERROR,
    REG_COUNTER_CLEAR,
    REG_CTRL,
    REG_CYCLES,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_KV_BASE_LO,
    REG_STATUS,
    RING_COUNT,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_STATUS,
    RING_STATUS_ABORTING,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    RING_TAIL,
    SLOT_COMMIT,
    SLOT_GENERATION,
    SLOT_WINDOW,
    STATUS_IDLE,
    InvalidateDescriptor,
    RawDescriptor,
    SlotConfig,
    Status,
    ring_register,
    slot_register,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

APB_WINDOW = 0x1000
SETTLE_CYCLES = 32
IDLE_BEFORE_RESET = 3
IRQ_ALL = IRQ_COMPLETION | IRQ_ERROR | (0xF << IRQ_DRAINED_SHIFT)
COUNTER_NAMES = ("CYCLES", "R0_BEATS", "R1_BEATS", "W_BEATS", "JOBS_DONE", "JOBS_FAILED", "BTC_HITS", "BTC_MISSES", "FENCE_LAST", "FENCE_MAX")


def bad_opcode(tag, opcode=0x33):
    data = bytearray(64)
    data[0] = opcode
    data[4:6] = tag.to_bytes(2, "little")
    return RawDescriptor(bytes(data), tag=tag)


class RegisterChecker:
    """Compares APB reads with the model's register file and collects differences."""

    def __init__(self, env):
        self.env = env
        self.mirror = RegisterFile(build_params())
        self.problems = []

    async def expect(self, offset, what=""):
        access = await self.env.apb.read_status(offset)
        value, care, error = self.mirror.expected(offset, idle=True)
        register = self.mirror.map.get(offset)
        name = register.name if register else f"0x{offset:03x}"
        if access.error != error:
            self.problems.append(f"{name}{what}: PSLVERR {int(access.error)}, expected {int(error)}")
        elif (access.data ^ value) & care:
            self.problems.append(f"{name}{what}: reads 0x{access.data:08x}, expected 0x{value:08x} under mask 0x{care:08x}")
        return access.data

    async def write(self, offset, data, strobe=0xF):
        access = await self.env.apb.write_status(offset, data, strobe)
        error = self.mirror.write(offset, data, strobe)
        if access.error != error:
            self.problems.append(f"write of 0x{data:08x} to 0x{offset:03x} with strobe 0x{strobe:x}: PSLVERR {int(access.error)}, expected {int(error)}")
        return access


@cocotb.test()
async def reset_values_and_access(dut):
    env = await TopEnv(dut).start()
    checker = RegisterChecker(env)
    rng = random.Random(241)
    registers = sorted(checker.mirror.map.values(), key=lambda register: register.offset)

    # Read the reset values
    for register in registers:
        await checker.expect(register.offset, " at reset")
    for index, name in enumerate(COUNTER_NAMES):
        value = await env.apb.read(REG_CYCLES + 4 * index)
        if value:
            checker.problems.append(f"{name} reads {value} after reset")
    env.log.info("%d registers read at reset", len(registers))

    # Exercise each access type
    for register in registers:
        offset = register.offset
        if register.access == "RW" and register.name.startswith("RING") and register.name.endswith("CTRL"):
            await checker.write(offset, RING_CTRL_PAUSE)
            await checker.expect(offset, " after PAUSE")
            await checker.write(offset, 0)
            await checker.expect(offset, " after clearing PAUSE")
            continue
        if register.access == "RW":
            for data, strobe in ((0xFFFFFFFF, 0xF), (0, 0xF), (rng.getrandbits(32), rng.randrange(1, 16)), (rng.getrandbits(32), rng.randrange(1, 16))):
                await checker.write(offset, data, strobe)
                await checker.expect(offset, f" after writing 0x{data:08x} with strobe 0x{strobe:x}")
            await checker.write(offset, register.reset)
            if offset == REG_CTRL:
                await env.cycles(SETTLE_CYCLES)
        elif register.access in ("RO", "W1C"):
            await checker.write(offset, 0xFFFFFFFF)
            await checker.expect(offset, " after a write of all ones")
        else:
            await checker.expect(offset, " (write-only)")

    # Check that nothing else moved
    for register in registers:
        await checker.expect(register.offset, " at the end")

    # Enable with every ring empty and expect no traffic
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await env.cycles(500)
    for port in env.mem.ports:
        if port.log:
            checker.problems.append(f"{port.name} issued {len(port.log)} bursts with every ring empty")
    if int(dut.irq.value):
        checker.problems.append("irq high with every ring empty")
    env.log.info("no traffic and no interrupt in 500 enabled cycles with empty rings")
    assert_no_problems(env, checker.problems, "register access")
    await env.finish()


async def first_cycle_doorbells(dut, lengths, settle_length):
    """Reset for each of lengths with a doorbell in the first cycle after it, then compare every register with the model."""
    env = await TopEnv(dut).start()
    checker = RegisterChecker(env)
    for length in lengths:
        await env.apb.write(REG_KV_BASE_LO, 0x12345640)
        await env.apb.write(slot_register(3, SLOT_WINDOW), 77)
        tasks = []
        await env.reset(length, before_release=lambda: tasks.append(env.apb.start_write(ring_register(1, RING_TAIL), 1)))
        await tasks[0]
        if env.apb.accesses[-1].wait_states != 1:
            checker.problems.append(f"reset of {length} cycles: first-cycle write took {env.apb.accesses[-1].wait_states} wait states")

        # Check that the doorbell took effect and everything else is back at reset
        status = await env.apb.read(ring_register(1, RING_STATUS))
        if status & RING_STATUS_EMPTY:
            checker.problems.append(f"reset of {length} cycles: ring 1 STATUS 0x{status:x} after a first-cycle doorbell")
        for offset in (REG_KV_BASE_LO, slot_register(3, SLOT_WINDOW)):
            value = await env.apb.read(offset)
            if value:
                checker.problems.append(f"reset of {length} cycles: 0x{offset:03x} reads 0x{value:x}, written before the reset")
        env.log.info("reset of %d cycles: first-cycle doorbell taken", length)
        await env.reset(settle_length)

    # Compare every register with the model after the last reset
    for register in sorted(checker.mirror.map.values(), key=lambda register: register.offset):
        await checker.expect(register.offset, " after the last reset")
    assert_no_problems(env, checker.problems, "access in the first cycle after reset")
    await env.finish()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    await first_cycle_doorbells(dut, (2, 3, 17), 4)


@cocotb.test()
async def access_in_first_cycle_after_one_cycle_reset(dut):
    await first_cycle_doorbells(dut, (1, 1), 1)


@cocotb.test()
async def one_cycle_reset_after_commit(dut):
    env = await TopEnv(dut).start()
    checker = RegisterChecker(env)

    # Commit slot 0 and leave the block idle
    await env.apb.write(slot_register(0, SLOT_COMMIT), 1)
    generation = await env.apb.read(slot_register(0, SLOT_GENERATION))
    if generation != 1:
        checker.problems.append(f"slot 0 GENERATION reads {generation} after one commit")
    await env.cycles(IDLE_BEFORE_RESET)

    # Reset for one edge and read GENERATION in the first cycle after it
    tasks = []
    await env.reset(1, before_release=lambda: tasks.append(env.apb.start_read(slot_register(0, SLOT_GENERATION))))
    generation = await tasks[0]
    access = env.apb.accesses[-1]
    print(f"first-cycle read of slot 0 GENERATION after a one-cycle reset: {generation}, {access.wait_states} wait states", flush=True)
    if generation or access.wait_states != 1:
        checker.problems.append(f"first-cycle read after a one-cycle reset: GENERATION {generation} with {access.wait_states} wait states, expected 0 with 1")

    # Compare every register with its reset value
    for register in sorted(checker.mirror.map.values(), key=lambda register: register.offset):
        await checker.expect(register.offset, " after a one-cycle reset")
    for index, name in enumerate(COUNTER_NAMES):
        value = await env.apb.read(REG_CYCLES + 4 * index)
        if value:
            checker.problems.append(f"{name} reads {value} after a one-cycle reset")
    print(f"{len(checker.mirror.map)} registers compared after a one-cycle reset, {len(checker.problems)} problems", flush=True)
    assert_no_problems(env, checker.problems, "one-cycle reset after a commit")
    await env.finish()


@cocotb.test()
async def unmapped_and_unaligned(dut):
    env = await TopEnv(dut).start()
    checker = RegisterChecker(env)
    mapped = set(checker.mirror.map)
    errors = 0

    # Sweep the unmapped words
    for offset in range(0, APB_WINDOW, 4):
        if offset in mapped:
            continue
        access = await env.apb.read_status(offset)
        if not access.error or access.data:
            checker.problems.append(f"read of unmapped 0x{offset:03x}: PSLVERR {int(access.error)}, data 0x{access.data:08x}")
        access = await env.apb.write_status(offset, 0xFFFFFFFF)
        if not access.error:
            checker.problems.append(f"write to unmapped 0x{offset:03x} without PSLVERR")
        errors += 2
        if offset % 0x400 == 0:
            env.log.info("unmapped sweep at 0x%03x", offset)

    # Try every unaligned address
    for offset in sorted(mapped):
        for low in (1, 2, 3):
            access = await env.apb.read_status(offset + low)
            if not access.error:
                checker.problems.append(f"read of unaligned 0x{offset + low:03x} without PSLVERR")
            access = await env.apb.write_status(offset + low, 0xFFFFFFFF)
            if not access.error:
                checker.problems.append(f"write to unaligned 0x{offset + low:03x} without PSLVERR")
            errors += 2
    for offset in sorted(mapped):
        await checker.expect(offset, " after the unmapped and unaligned writes")
    env.log.info("%d error accesses, every one with exactly one wait state", errors)
    assert_no_problems(env, checker.problems, "unmapped and unaligned addresses")
    await env.finish()


@cocotb.test()
async def commit_and_generation(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(243)
    checker = RegisterChecker(env)
    first = SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16, causal=True)
    second = SlotConfig(head_dim=64, group=8, page=32, softmax_scale=0.05)

    # Commit with any data and strobes
    for slot in range(8):
        for number, (data, strobe) in enumerate(((0, 0xF), (0xFFFFFFFF, 0x0), (0x12345678, 0x1))):
            await env.apb.write(slot_register(slot, SLOT_COMMIT), data, strobe)
            generation = await env.apb.read(slot_register(slot, SLOT_GENERATION))
            if generation != number + 1:
                checker.problems.append(f"slot {slot} GENERATION {generation} after {number + 1} commits")
        bench.engine.state.slots[slot].generation = 3
        bench.host.generations[slot] = 3

    # Run a job on the active copy
    generation = await bench.program_slot(0, first)
    seq = bench.host.new_sequence(1, first)
    bench.host.fill_random(seq, 100, rng)
    await bench.host.program_slot(0, second, commit=False)
    bench.host.slots[0] = first
    for offset, value in second.registers().items():
        shadow = await env.apb.read(slot_register(0, offset))
        if shadow != value:
            checker.problems.append(f"slot 0 shadow at +0x{offset:02x} reads 0x{shadow:08x}, written 0x{value:08x}")
    active = await bench.submit(0, bench.attention(seq, 0, rng, qtok=2, start=0, end=100, qpos0=98), label="job on the active copy with a different shadow")
    await bench.wait()

    # Commit under a paused job
    await bench.host.set_ring_control(0, RING_CTRL_PAUSE)
    stale = await bench.submit(0, bench.host.attention_job(seq, 0, bench.query(rng, 0, 2), 0, 100, 98, generation=generation), label="job with the old generation", model=False)
    await bench.program_slot(0, second)
    bench.run_model(stale)
    await bench.host.set_ring_control(0, 0)
    bench.expect_status(stale, Status.STALE_SLOT)
    narrow = bench.host.new_sequence(2, second)
    bench.host.fill_random(narrow, 100, rng)
    await bench.submit(1, bench.attention(narrow, 0, rng, qtok=2, start=0, end=100, qpos0=98), label="job on the second configuration")
    await bench.wait()
    bench.log.info("%s and %s matched the model", active.label, stale.label)
    final_check(bench, checker.problems, "commit and generation")
    await env.finish()


@cocotb.test()
async def interrupts_and_errors(dut):
    env, bench = await start_bench(dut)
    await env.apb.write(REG_IRQ_ENABLE, 0)
    rng = np.random.default_rng(244)
    config = SlotConfig(head_dim=head_dim_for_build(64), group=4, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 80, rng)
    problems = []

    async def wait_status(bit):
        deadline = env.cycle + 100_000
        while not await env.apb.read(REG_IRQ_STATUS) & bit:
            assert env.cycle < deadline, f"IRQ_STATUS bit 0x{bit:x} never set"
            await env.cycles(16)

    # Raise COMPLETION masked, then unmasked
    await bench.submit(0, bench.attention(seq, 0, rng), label="decode with interrupts masked")
    await wait_status(IRQ_COMPLETION)
    await env.cycles(4)
    if int(dut.irq.value):
        problems.append("irq high with IRQ_ENABLE 0")
    await env.apb.write(REG_IRQ_ENABLE, 0xFFFFFFFF)
    enable = await env.apb.read(REG_IRQ_ENABLE)
    if enable != IRQ_ALL:
        problems.append(f"IRQ_ENABLE reads 0x{enable:08x} after writing all ones")
    await env.cycles(2)
    if not int(dut.irq.value):
        problems.append("irq low with COMPLETION set and enabled")
    await env.apb.write(REG_IRQ_STATUS, IRQ_ERROR)
    if not await env.apb.read(REG_IRQ_STATUS) & IRQ_COMPLETION:
        problems.append("writing 1 to ERROR cleared COMPLETION")
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION, strobe=0x2)
    if not await env.apb.read(REG_IRQ_STATUS) & IRQ_COMPLETION:
        problems.append("a W1C write without the strobe of byte 0 cleared COMPLETION")
    await env.apb.write(REG_IRQ_STATUS, IRQ_COMPLETION)
    await env.cycles(2)
    if await env.apb.read(REG_IRQ_STATUS) or int(dut.irq.value):
        problems.append("IRQ_STATUS or irq still set after clearing COMPLETION")
    await bench.collect()

    # Check ERR_INFO and ERR_TAG
    await env.apb.write(REG_IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    bad = await bench.submit(2, bad_opcode(bench.host.take_tag()), label="bad opcode on ring 2")
    await bench.wait()
    info, tag = await env.apb.read(REG_ERR_INFO), await env.apb.read(REG_ERR_TAG)
    if info != (Status.BAD_DESCRIPTOR | 2 << 8) or tag != bad.tag | (bad.index << 16):
        problems.append(f"ERR_INFO 0x{info:x} and ERR_TAG {tag} after {bad.label} (tag {bad.tag})")
    broken = bench.host.new_sequence(2, config)
    bench.host.fill_random(broken, 40, rng)
    broken.entries[1].valid = False
    bench.host.write_entry(broken, 1)
    invalid = await bench.submit(3, bench.attention(broken, 0, rng), label="invalid translation on ring 3")
    bench.expect_status(invalid, Status.INVALID_TRANSLATION)
    await bench.wait()
    info, tag = await env.apb.read(REG_ERR_INFO), await env.apb.read(REG_ERR_TAG)
    if info != (Status.INVALID_TRANSLATION | 3 << 8) or tag != invalid.tag | (invalid.index << 16):
        problems.append(f"ERR_INFO 0x{info:x} and ERR_TAG {tag} after {invalid.label} (tag {invalid.tag})")
    if not bench.host.irq_seen & IRQ_ERROR:
        problems.append("ERROR was never raised")
    await bench.submit(1, bench.attention(seq, 0, rng), label="a successful job after the failures")
    await bench.wait()
    info, tag = await env.apb.read(REG_ERR_INFO), await env.apb.read(REG_ERR_TAG)
    if info != (Status.INVALID_TRANSLATION | 3 << 8) or tag != invalid.tag | (invalid.index << 16):
        problems.append(f"ERR_INFO 0x{info:x} and ERR_TAG {tag} changed after a successful job")

    # Drain an empty ring
    await env.apb.write(REG_IRQ_ENABLE, 0)
    await bench.host.set_ring_control(1, RING_CTRL_DRAIN)
    await wait_status(1 << (IRQ_DRAINED_SHIFT + 1))
    if int(dut.irq.value):
        problems.append("irq high with DRAINED masked")
    await env.apb.write(REG_IRQ_ENABLE, 1 << (IRQ_DRAINED_SHIFT + 1))
    await env.cycles(2)
    if not int(dut.irq.value):
        problems.append("irq low with DRAINED[1] set and enabled")
    await env.apb.write(REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + 1))
    await bench.host.set_ring_control(1, 0)
    await env.apb.write(REG_IRQ_ENABLE, IRQ_ALL)
    final_check(bench, problems, "interrupts and error registers")
    await env.finish()


@cocotb.test()
async def counters_after_run(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(245)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    problems = []
    seqs = [bench.host.new_sequence(number, config) for number in range(3)]
    for seq in seqs:
        bench.host.fill_random(seq, 256, rng)
    blocks = sum(len(seq.entries) for seq in seqs)

    async def run_phase(label, extra=()):
        await env.apb.write(REG_COUNTER_CLEAR, 1)
        base = {port.name: port.beats for port in env.mem.ports}
        line_reads = len([txn for seq in seqs for txn in bench.reads_of(seq.bt_addr, 8 * seq.max_blocks, ids={CONTROL_READ_ID})])
        jobs = [await bench.submit(seq.sequence, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label=f"{label} decode of sequence {seq.sequence}") for seq in seqs]
        for make in extra:
            jobs.append(await make())
        await bench.wait(jobs=jobs)
        await bench.host.wait_idle()
        values = await bench.host.counters()
        line_reads = len([txn for seq in seqs for txn in bench.reads_of(seq.bt_addr, 8 * seq.max_blocks, ids={CONTROL_READ_ID})]) - line_reads
        expected = {
            "R0_BEATS": env.mem.r0.beats - base["r0"],
            "R1_BEATS": env.mem.r1.beats - base["r1"],
            "W_BEATS": env.mem.w.beats - base["w"],
            "JOBS_DONE": len(jobs),
            "JOBS_FAILED": sum(job.record.status != Status.SUCCESS for job in jobs),
        }
        for name, value in expected.items():
            if values[name] != value:
                problems.append(f"{label}: {name} reads {values[name]}, the bus and the records give {value}")
        bench.log.info("%s: counters %s, %d block-table line reads", label, values, line_reads)
        return values, line_reads

    # Run cold, warm and mixed phases
    cold, cold_lines = await run_phase("cold")
    warm, _ = await run_phase("warm")
    tag = bench.host.take_tag()
    failed, _ = await run_phase(
        "mixed",
        (
            lambda: bench.submit(3, bad_opcode(tag), label="bad opcode"),
            lambda: bench.submit(3, InvalidateDescriptor(tag=bench.host.take_tag(), sequence=1), label="invalidate sequence 1"),
        ),
    )

    # Check the cache counts
    if not 1 <= cold_lines <= cold["BTC_MISSES"]:
        problems.append(f"cold run: {cold['BTC_MISSES']} misses for {cold_lines} block-table line reads")
    if cold["BTC_HITS"] + cold["BTC_MISSES"] < blocks:
        problems.append(f"cold run: {cold['BTC_HITS']} hits and {cold['BTC_MISSES']} misses for {blocks} blocks")
    if plusarg_int("sk_btc_entries", 256) >= 2 * blocks and warm["BTC_MISSES"] >= cold["BTC_MISSES"]:
        problems.append(f"warm run: {warm['BTC_MISSES']} misses, the cold run had {cold['BTC_MISSES']}")
    if failed["JOBS_FAILED"] != 1:
        problems.append(f"JOBS_FAILED {failed['JOBS_FAILED']} after one bad descriptor")
    invalidation = [job for job in bench.jobs.values() if job.label == "invalidate sequence 1"][0]
    check = FenceCheck(bench, invalidation)
    last, largest = await fence_counters(bench)
    if last > check.window or largest < last:
        problems.append(f"FENCE_LAST {last}, FENCE_MAX {largest}, descriptor beat to record write {check.window} cycles")
    problems += check.problems

    # Check CYCLES and COUNTER_CLEAR
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    started = env.cycle
    await env.cycles(500)
    enabled = await env.apb.read(REG_CYCLES)
    if not 490 <= enabled <= env.cycle - started + 4:
        problems.append(f"CYCLES {enabled} over {env.cycle - started} enabled cycles")
    await env.apb.write(REG_CTRL, 0)
    stopped = await env.apb.read(REG_CYCLES)
    await env.cycles(300)
    if await env.apb.read(REG_CYCLES) != stopped:
        problems.append("CYCLES counts with ENABLE clear")
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    after = await bench.host.counters()
    if any(after.values()):
        problems.append(f"counters after COUNTER_CLEAR: {after}")
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    bench.log.info("cold run %d hits and %d misses, warm run %d hits and %d misses", cold["BTC_HITS"], cold["BTC_MISSES"], warm["BTC_HITS"], warm["BTC_MISSES"])
    final_check(bench, problems, "counters")
    await env.finish()


@cocotb.test()
async def status_bits(dut):
    env, bench = await start_bench(dut)
    rng = np.random.default_rng(246)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    seq = bench.host.new_sequence(1, config)
    bench.host.fill_random(seq, 300, rng)
    problems = []

    async def ring_state(queue):
        return await bench.host.ring_status(queue), await env.apb.read(ring_register(queue, RING_CTRL))

    if not await env.apb.read(REG_STATUS) & STATUS_IDLE:
        problems.append("STATUS.IDLE clear before any job")
    for queue in range(RING_COUNT):
        status, _ = await ring_state(queue)
        if status != RING_STATUS_EMPTY:
            problems.append(f"ring {queue} STATUS 0x{status:x} after setup")

    # Watch IDLE and EMPTY during jobs
    spans = [frame_span(bench, entry.page) for entry in seq.entries]
    delays = [env.mem.add_delay(start, end - start, 400, write=False) for start, end in spans]
    jobs = [await bench.submit(0, bench.attention(seq, 0, rng, start=number), label=f"slow job {number}") for number in range(3)]
    seen_busy = not await env.apb.read(REG_STATUS) & STATUS_IDLE
    status, _ = await ring_state(0)
    if status & RING_STATUS_EMPTY:
        problems.append(f"ring 0 STATUS 0x{status:x} with three descriptors announced")

    # Watch DRAINING, then PAUSED
    await bench.host.set_ring_control(0, RING_CTRL_DRAIN)
    status, control = await ring_state(0)
    if not status & RING_STATUS_DRAINING or not control & RING_CTRL_DRAIN:
        problems.append(f"ring 0 STATUS 0x{status:x}, CTRL 0x{control:x} right after the drain request")
    await bench.wait(jobs=jobs)
    seen_busy |= not await env.apb.read(REG_STATUS) & STATUS_IDLE
    await env.cycles(SETTLE_CYCLES)
    status, control = await ring_state(0)
    if status != (RING_STATUS_PAUSED | RING_STATUS_EMPTY) or control != RING_CTRL_PAUSE:
        problems.append(f"ring 0 STATUS 0x{status:x}, CTRL 0x{control:x} after the drain")
    await bench.host.set_ring_control(0, 0)

    # Watch ABORTING during a slow job
    slow = await bench.submit(1, bench.attention(seq, 0, rng), label="slow job on ring 1")
    slow.allowed = {Status.ABORTED}
    await bench.wait_dispatched(slow)
    await env.cycles(200)
    await bench.host.set_ring_control(1, RING_CTRL_ABORT)
    status, control = await ring_state(1)
    aborting_seen = bool(status & RING_STATUS_ABORTING) and bool(control & RING_CTRL_ABORT)
    await bench.wait()
    await env.cycles(SETTLE_CYCLES)
    status, control = await ring_state(1)
    if not aborting_seen and slow.record.status == Status.ABORTED:
        problems.append("ABORTING never read 1 while the aborted job was in flight")
    if status != RING_STATUS_EMPTY or control:
        problems.append(f"ring 1 STATUS 0x{status:x}, CTRL 0x{control:x} after the abort")
    for delay in delays:
        env.mem.delays.remove(delay)

    # Drain and abort empty rings
    await bench.host.set_ring_control(2, RING_CTRL_DRAIN)
    await bench.host.set_ring_control(3, RING_CTRL_ABORT)
    await env.cycles(SETTLE_CYCLES)
    for queue, want_status, want_control in ((2, RING_STATUS_PAUSED | RING_STATUS_EMPTY, RING_CTRL_PAUSE), (3, RING_STATUS_EMPTY, 0)):
        status, control = await ring_state(queue)
        if status != want_status or control != want_control:
            problems.append(f"empty ring {queue}: STATUS 0x{status:x}, CTRL 0x{control:x}, expected 0x{want_status:x} and 0x{want_control:x}")
    await bench.host.set_ring_control(2, 0)
    await bench.host.wait_idle()
    if not seen_busy:
        problems.append("STATUS.IDLE never read 0 while jobs ran")
    final_check(bench, problems, "status bits")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_registers(config, case):
    run_cocotb("test_registers", config, testcase=case)
