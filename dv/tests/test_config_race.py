"""Slot commits and CTRL.ENABLE against dispatch"""

import dataclasses
import os
from bisect import bisect_left

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import TrackedBench, descriptor_arrival, final_check, head_dim_for_build, poll_until, record_write, start_bench

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, model_slot, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    HEAD_DIM_CODES,
    REG_CRING_HEAD,
    REG_COUNTER_CLEAR,
    REG_CRING_TAIL,
    REG_CTRL,
    REG_CYCLES,
    REG_ERR_INFO,
    REG_ERR_TAG,
    RING_COUNT,
    RING_CTRL_PAUSE,
    RING_TAIL,
    SLOT_CFG,
    SLOT_COMMIT,
    SLOT_GENERATION,
    CompressDescriptor,
    SlotConfig,
    Status,
    frame_shift_for,
    ring_register,
    slot_register,
)
from sk_tb.runner import run_cocotb, sim_cases

# Cycles of doubt around a register write or a bus event seen from the testbench
MARGIN = 4
GENERATION_MASK = 0xFFFF
SEQUENCE_TOKENS = 80
SHADOW_OFFSETS = tuple(range(0, 0x1C, 4))
CFG_MASK = 0x000113F3

# A completion ring of four entries, and the checks 300 cycles apart that must see dispatch stopped
CRING_LOG2 = 2
QUIET_CHECKS = 4


class ApbWatch:
    """Completed APB writes taken from the pins, with the cycle of their handshake."""

    def __init__(self, env):
        self.env = env
        self.writes = {}
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value) and int(dut.apb_pwrite.value):
                address = int(dut.apb_paddr.value)
                self.writes.setdefault(address, []).append((self.env.cycle, int(dut.apb_pwdata.value)))

    def cycles(self, address):
        return [cycle for cycle, _ in self.writes.get(address, [])]

    def last(self, address):
        cycles = self.cycles(address)
        return cycles[-1] if cycles else None

    def commits(self, slot):
        return self.cycles(slot_register(slot, SLOT_COMMIT))

    def generations(self, slot, first, last):
        """Every generation the slot holds at some cycle of [first, last]; a commit is seen from the cycle after its write."""
        commits = self.commits(slot)
        count = bisect_left(commits, first)
        inside = bisect_left(commits, last) - count
        return {(count + step) & GENERATION_MASK for step in range(inside + 1)}

    def enable_intervals(self, until):
        """Intervals [clear, set) in which CTRL.ENABLE was clear, from the CTRL writes seen."""
        intervals = []
        cleared = None
        for cycle, data in self.writes.get(REG_CTRL, []):
            if not data & CTRL_ENABLE and cleared is None:
                cleared = cycle
            elif data & CTRL_ENABLE and cleared is not None:
                intervals.append((cleared, cycle))
                cleared = None
        if cleared is not None:
            intervals.append((cleared, until))
        return intervals


class SlotPlan:
    """The configuration that a slot holds at each generation, with a sequence laid out for each layout."""

    def __init__(self, bench, slot, rng, tokens=SEQUENCE_TOKENS):
        self.bench = bench
        self.slot = slot
        self.rng = rng
        self.tokens = tokens
        self.configs = {}
        self.sequences = {}

    def layout(self, config):
        return (config.head_dim, config.page, config.fp8)

    def add(self, generation, config):
        self.configs[generation & GENERATION_MASK] = config
        if self.layout(config) not in self.sequences:
            seq = self.bench.host.new_sequence(next_sequence(self.bench), config, layer=self.slot)
            self.bench.host.fill_random(seq, self.tokens, self.rng)
            self.sequences[self.layout(config)] = seq

    def sequence(self, generation):
        return self.sequences[self.layout(self.configs[generation])]


def next_sequence(bench):
    number = getattr(bench, "sequence_count", 0) + 1
    bench.sequence_count = number
    return number


def named_job(bench, plan, generation, rng, qtok=1, window=None):
    """Descriptor of a job that names one generation of the plan's slot, with Q for that generation's group."""
    generation &= GENERATION_MASK
    config = plan.configs[generation]
    seq = plan.sequence(generation)
    host = bench.host
    saved = host.slots[plan.slot]
    host.slots[plan.slot] = config
    try:
        end = seq.length
        if window is None:
            start = int(rng.integers(0, seq.length // 2))
            end = int(rng.integers(seq.length - 16, seq.length + 1))
        else:
            start, end = window
        qpos0 = max(start, end - qtok)
        q_bits = bench.query(rng, plan.slot, qtok)
        return host.attention_job(seq, plan.slot, q_bits, start, end, qpos0, generation=generation)
    finally:
        host.slots[plan.slot] = saved


def expect_named(bench, plan, job, outcomes=(Status.SUCCESS,)):
    """Run the model at the configuration of the generation the job names, and allow stale slot too."""
    generation = job.descriptor.generation
    slots = bench.engine.state.slots
    saved = slots[plan.slot]
    slots[plan.slot] = dataclasses.replace(model_slot(plan.configs[generation]), generation=generation)
    try:
        bench.run_model(job)
    finally:
        slots[plan.slot] = saved
    if job.result.record.status not in outcomes:
        raise AssertionError(f"{job.label}: the model gives status {job.result.record.status}, the test means one of {[int(status) for status in outcomes]}")
    job.allowed = {Status.STALE_SLOT}


async def write_shadow(bench, slot, config):
    """Write the shadow copy without a commit; the host keeps its view of the active copy."""
    active = bench.host.slots[slot]
    await bench.host.program_slot(slot, config, commit=False)
    bench.host.slots[slot] = active


async def commit(bench, slot, config, check=True):
    """Commit a shadow already written with config, and follow it in the host and the model."""
    await bench.env.apb.write(slot_register(slot, SLOT_COMMIT), 1)
    bench.host.slots[slot] = config
    expected = bench.engine.commit(slot, model_slot(config))
    bench.host.generations[slot] = expected
    if check:
        generation = await bench.env.apb.read(slot_register(slot, SLOT_GENERATION))
        if generation != expected:
            bench.error(f"slot {slot} GENERATION reads {generation} after a commit, expected {expected}")
    return expected


def outcome_problems(bench, watch, job, earliest=None):
    """Check the job's status against the generations its slot held while the job could be dispatched.

    The job is dispatched after its descriptor arrived (and after earliest, where an ordering rule
    holds it back), never while CTRL.ENABLE is clear, and before its record write and its first Q read.
    """
    slot = job.descriptor.slot
    generation = job.descriptor.generation
    arrival, _ = descriptor_arrival(bench, job)
    first = max(arrival, earliest or 0)
    for cleared, enabled in watch.enable_intervals(bench.env.cycle):
        if cleared + MARGIN <= first < enabled:
            first = enabled
    last = record_write(bench, job).issue_cycle
    q_addr = getattr(job.descriptor, "q_addr", None)
    reads = bench.reads_of(q_addr, 64, ids={CONTROL_READ_ID}) if q_addr is not None else []
    if job.record.status == Status.SUCCESS and reads:
        last = min(last, min(txn.issue_cycle for txn in reads))
    possible = watch.generations(slot, first - MARGIN, last + MARGIN)
    job.raced = len(possible) > 1
    named = job.result.record.status
    if job.record.status == named and named != Status.STALE_SLOT and generation not in possible:
        return [f"{job.label} names generation {generation} and completed with {job.record.status_name} as at that generation, but slot {slot} held {sorted(possible)} between cycles {first} and {last}"]
    if job.record.status == Status.STALE_SLOT and possible == {generation}:
        return [f"{job.label} names generation {generation} and failed with stale slot, but slot {slot} held only that generation between cycles {first} and {last}"]
    return []


async def refresh_heads(bench, queues=range(RING_COUNT)):
    """Read HEAD of the rings, so that placing descriptors without a doorbell sees the room the engine freed."""
    for queue in queues:
        await bench.host.refresh_head(queue)


def tally(jobs):
    success = sum(1 for job in jobs if job.record is not None and job.record.status == Status.SUCCESS)
    stale = sum(1 for job in jobs if job.record is not None and job.record.status == Status.STALE_SLOT)
    return success, stale


async def start_race_bench(dut, **env_args):
    configs = (SlotConfig(head_dim=head_dim_for_build(128), page=32),)
    env, bench = await start_bench(dut, frame_configs=configs, **env_args)
    watch = ApbWatch(env).start()
    return env, bench, watch


def bf16_series(head_dim, page=16):
    """Configurations of one layout whose results differ in group, scale, causal flag and window."""
    return [
        SlotConfig(head_dim=head_dim, group=4, page=page),
        SlotConfig(head_dim=head_dim, group=2, page=page, causal=True, softmax_scale=0.3),
        SlotConfig(head_dim=head_dim, group=4, page=page, window=20, softmax_scale=0.05),
        SlotConfig(head_dim=head_dim, group=8, page=page, causal=True, window=9),
        SlotConfig(head_dim=head_dim, group=1, page=page, softmax_scale=0.6),
        SlotConfig(head_dim=head_dim, group=2, page=page, window=33),
    ]


def layout_series():
    """Configurations that change head dimension and page size as well."""
    wide = head_dim_for_build(128)
    return [
        SlotConfig(head_dim=64, group=2, page=16),
        SlotConfig(head_dim=wide, group=4, page=32, causal=True),
        SlotConfig(head_dim=64, group=4, page=32, window=17),
        SlotConfig(head_dim=wide, group=1, page=16, softmax_scale=0.2),
    ]


def fp8_series(head_dim):
    """FP8 configurations that differ in K and V scales, scale and window."""
    return [
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.5, v_scale=2.0),
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.125, v_scale=1.5, causal=True),
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, k_scale=1.0, v_scale=0.25, window=12),
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.75, v_scale=3.0, softmax_scale=0.1),
    ]


async def race_rounds(bench, watch, plans, rounds, rng, queues, jobs_per_queue, label, qtoks=(1, 2, 3), outcomes=(Status.SUCCESS,)):
    """Rounds of jobs that name the current and the next generation, with commits at random cycles under them."""
    jobs = []
    for number in range(rounds):
        round_jobs = []

        # Write the next configuration of every slot into its shadow
        upcoming = {}
        for plan in plans:
            current = bench.host.generations[plan.slot]
            upcoming[plan.slot] = plan.configs[(current + 1) & GENERATION_MASK]
            await write_shadow(bench, plan.slot, upcoming[plan.slot])

        # Place jobs naming the current, the next and now and then the previous generation
        await refresh_heads(bench, queues)
        for queue in queues:
            for _ in range(jobs_per_queue):
                plan = plans[int(rng.integers(len(plans)))]
                current = bench.host.generations[plan.slot]
                step = int(rng.choice([0, 0, 1, 1, 1, -1]))
                generation = (current + step) & GENERATION_MASK
                if generation not in plan.configs:
                    generation = current
                qtok = int(rng.choice(qtoks))
                descriptor = named_job(bench, plan, generation, rng, qtok=qtok)
                job = bench.place(queue, descriptor, label=f"{label} round {number} slot {plan.slot} generation {generation} qtok {qtok} tag {descriptor.tag}", model=False)
                expect_named(bench, plan, job, outcomes)
                round_jobs.append(job)
        log_start = len(bench.env.mem.r0.log)
        for queue in queues:
            await bench.host.doorbell(queue)
        start = bench.env.cycle

        # Commit in the burst of dispatches that follows the first descriptor beat, or at random cycles
        if number % 2 == 0:
            start = await first_descriptor_beat(bench, round_jobs, log_start)
            low, high = 0, 24
        else:
            low, high = 120, 900
        if len(plans) > 1 and rng.random() < 0.4:
            delay = int(rng.integers(low, high))
            schedule = [(delay, plan) for plan in plans]
        else:
            schedule = sorted(((int(rng.integers(low, high)), plan) for plan in plans), key=lambda item: item[0])
        offsets = []
        for delay, plan in schedule:
            wait = delay - (bench.env.cycle - start)
            if wait > 0:
                await bench.env.cycles(wait)
            await commit(bench, plan.slot, upcoming[plan.slot], check=False)
            offsets.append(watch.last(slot_register(plan.slot, SLOT_COMMIT)) - start)
        await bench.wait(jobs=round_jobs)
        for plan in plans:
            generation = await bench.env.apb.read(slot_register(plan.slot, SLOT_GENERATION))
            if generation != bench.host.generations[plan.slot]:
                bench.error(f"slot {plan.slot} GENERATION reads {generation}, expected {bench.host.generations[plan.slot]}")
        success, stale = tally(round_jobs)
        after = "the first descriptor beat" if number % 2 == 0 else "the doorbells"
        print(f"{label}: round {number}, {len(round_jobs)} jobs, commits {offsets} cycles after {after}, {success} succeeded, {stale} stale", flush=True)
        jobs += round_jobs
    return jobs


async def descriptor_read(bench, job, log_start, timeout_cycles=20_000):
    """The first read of the job's descriptor among read port 0 bursts logged since log_start, once issued."""
    address = bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index
    log = bench.env.mem.r0.log
    deadline = bench.env.cycle + timeout_cycles
    while True:
        for txn in log[log_start:]:
            if txn.id == CONTROL_READ_ID and txn.overlaps(address, address + DESCRIPTOR_BYTES):
                return txn
        assert bench.env.cycle < deadline, f"no read of the descriptor of {job.label} within {timeout_cycles} cycles"
        await bench.env.cycles(1)


async def first_descriptor_beat(bench, jobs, log_start, timeout_cycles=20_000):
    """Cycle of the first data beat of a read of the jobs' descriptors, among read port 0 bursts logged since log_start."""
    addresses = {bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index for job in jobs}
    log = bench.env.mem.r0.log
    deadline = bench.env.cycle + timeout_cycles
    while True:
        beats = [
            txn.first_cycle
            for txn in log[log_start:]
            if txn.id == CONTROL_READ_ID and txn.first_cycle is not None and any(txn.overlaps(address, address + DESCRIPTOR_BYTES) for address in addresses)
        ]
        if beats:
            return min(beats)
        assert bench.env.cycle < deadline, f"no descriptor beat of {len(jobs)} jobs within {timeout_cycles} cycles"
        await bench.env.cycles(1)


def prepare_plans(bench, rng, series, generations=None, bases=None):
    """One plan per slot, taking the series in turn from the generation after the slot's base on."""
    plans = []
    for slot, configs in series.items():
        plan = SlotPlan(bench, slot, rng)
        plan.first = 1 + (bases or {}).get(slot, 0)
        for step in range(generations or len(configs)):
            plan.add(plan.first + step, configs[step % len(configs)])
        plans.append(plan)
    return plans


async def program_first(bench, plans):
    """Commit each slot up to the generation before its plan's first, then commit the first configuration."""
    for plan in plans:
        for _ in range(plan.first - 1 - bench.host.generations[plan.slot]):
            await bench.env.apb.write(slot_register(plan.slot, SLOT_COMMIT), 1)
        bench.engine.state.slots[plan.slot].generation = plan.first - 1
        bench.host.generations[plan.slot] = plan.first - 1
        await bench.program_slot(plan.slot, plan.configs[plan.first])


def check_outcomes(bench, watch, jobs, what, earliest=None):
    problems = []
    for job in jobs:
        if job.record is None:
            continue
        problems += outcome_problems(bench, watch, job, (earliest or {}).get(job.key))
    success, stale = tally(jobs)
    raced = sum(1 for job in jobs if getattr(job, "raced", False))
    print(f"{what}: {success} jobs ran at the generation they named, {stale} failed with stale slot, {raced} had a commit between descriptor and dispatch bound, {len(problems)} problems", flush=True)
    return problems


@cocotb.test()
async def commits_under_dispatch(dut):
    env, bench, watch = await start_race_bench(dut)
    rng = np.random.default_rng(501)
    plans = prepare_plans(bench, rng, {0: bf16_series(head_dim_for_build(128))})
    await program_first(bench, plans)
    print("one slot: slot 0 committed, rings running", flush=True)

    jobs = await race_rounds(bench, watch, plans, rounds=5, rng=rng, queues=(0, 1), jobs_per_queue=7, label="one slot")
    problems = check_outcomes(bench, watch, jobs, "one slot")
    final_check(bench, problems, "commits under dispatch on one slot")
    watch.stop()
    await env.finish()


@cocotb.test()
async def commits_on_several_slots(dut):
    env, bench, watch = await start_race_bench(dut)
    rng = np.random.default_rng(502)
    series = {
        1: bf16_series(64, page=32),
        2: layout_series(),
        3: fp8_series(head_dim_for_build(128)),
        0: bf16_series(head_dim_for_build(128)),
        7: fp8_series(64),
    }

    # Give every slot generations of its own, so that a comparison with another slot's GENERATION shows
    bases = {1: 0, 2: 10, 3: 20, 0: 30, 7: 40}
    plans = prepare_plans(bench, rng, series, generations=4, bases=bases)
    await program_first(bench, plans)
    print(f"several slots: slots {sorted(series)} committed to generations {[bench.host.generations[slot] for slot in sorted(series)]}, rings running", flush=True)

    jobs = await race_rounds(bench, watch, plans, rounds=3, rng=rng, queues=tuple(range(RING_COUNT)), jobs_per_queue=5, label="several slots")
    problems = check_outcomes(bench, watch, jobs, "several slots")
    final_check(bench, problems, "commits under dispatch on several slots")
    watch.stop()
    await env.finish()


def checked_series(head_dim):
    """Configurations under which a 16-token job is valid or not: 64 rows at G=4, 128 at G=8, a reserved PAGE code, D=128 above MAX_HEAD_DIM on the smallest build."""
    reserved_page = HEAD_DIM_CODES[head_dim] | (4 - 1) << 4 | 3 << 8
    return [
        SlotConfig(head_dim=head_dim, group=4, page=16),
        SlotConfig(head_dim=head_dim, group=8, page=16, causal=True),
        SlotConfig(head_dim=head_dim, group=4, page=16, cfg_override=reserved_page),
        SlotConfig(head_dim=head_dim, group=4, page=16, window=30, softmax_scale=0.2),
        SlotConfig(head_dim=128, group=2, page=16, softmax_scale=0.4),
    ]


@cocotb.test()
async def commits_against_slot_checks(dut):
    env, bench, watch = await start_race_bench(dut)
    rng = np.random.default_rng(509)
    plans = prepare_plans(bench, rng, {2: checked_series(head_dim_for_build(128))})
    await program_first(bench, plans)
    print("slot checks: slot 2 committed, jobs of 2 to 16 query tokens", flush=True)

    # A job that the next configuration rejects must fail with stale slot or bad descriptor, and never run
    outcomes = (Status.SUCCESS, Status.BAD_DESCRIPTOR)
    jobs = await race_rounds(bench, watch, plans, rounds=4, rng=rng, queues=(0, 1), jobs_per_queue=6, label="slot checks", qtoks=(16, 16, 8, 2), outcomes=outcomes)
    bad = sum(1 for job in jobs if job.record.status == Status.BAD_DESCRIPTOR)
    problems = check_outcomes(bench, watch, jobs, "slot checks")
    print(f"slot checks: {bad} jobs rejected as bad descriptors", flush=True)
    final_check(bench, problems, "commits against the slot checks of validation")
    watch.stop()
    await env.finish()


def running_series():
    """BF16 configurations that change layout from one generation to the next."""
    wide = head_dim_for_build(128)
    return [
        SlotConfig(head_dim=wide, group=4, page=16),
        SlotConfig(head_dim=64, group=2, page=32, causal=True, softmax_scale=0.3),
        SlotConfig(head_dim=wide, group=4, page=16, window=20, softmax_scale=0.05),
        SlotConfig(head_dim=64, group=8, page=32, causal=True, window=9),
    ]


def fp8_append_series(head_dim):
    """FP8 configurations whose scales and quantization factors all differ, so that appended rows show a mix-up."""
    return [
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=0.5, v_scale=2.0, k_inv_scale=2.0, v_inv_scale=0.5),
        SlotConfig(head_dim=head_dim, group=4, page=16, fp8=True, k_scale=0.25, v_scale=1.5, k_inv_scale=3.0, v_inv_scale=0.75, causal=True),
        SlotConfig(head_dim=head_dim, group=2, page=16, fp8=True, k_scale=1.0, v_scale=0.5, k_inv_scale=0.6, v_inv_scale=2.5, window=40),
        SlotConfig(head_dim=head_dim, group=1, page=16, fp8=True, k_scale=0.125, v_scale=4.0, k_inv_scale=7.0, v_inv_scale=0.3, softmax_scale=0.2),
    ]


def sibling_plan(bench, plan, rng, tokens):
    """A plan with the same configurations and sequences of its own."""
    sibling = SlotPlan(bench, plan.slot, rng, tokens=tokens)
    for generation, config in plan.configs.items():
        sibling.add(generation, config)
    return sibling


@cocotb.test()
async def commit_under_running_job(dut):
    # Hold append B responses back so that jobs behind an appending job wait for a long time
    write_config = WritePortConfig(awready_stall=0.05, wready_stall=0.05, b_latency=700, b_latency_jitter=100)
    env, bench, watch = await start_race_bench(dut, write_config=write_config)
    rng = np.random.default_rng(503)
    problems = []
    jobs = []
    earliest = {}
    series = {4: running_series(), 6: fp8_append_series(head_dim_for_build(128)), 5: layout_series()}
    plans = {}
    for slot, configs in series.items():
        plans[slot] = SlotPlan(bench, slot, rng, tokens=256 if slot != 5 else SEQUENCE_TOKENS)
        for generation in range(1, 6):
            plans[slot].add(generation, configs[(generation - 1) % len(configs)])
        await bench.program_slot(slot, plans[slot].configs[1])
    free_plans = {slot: sibling_plan(bench, plans[slot], rng, tokens=48) for slot in (4, 6)}
    compress_plan = plans[5]
    print("running job: slots 4 (BF16, layout changes), 6 (FP8, scale changes) and 5 (compress) committed", flush=True)

    for number in range(4):
        slot = 4 if number % 2 == 0 else 6
        plan = plans[slot]
        current = bench.host.generations[slot]
        following = (current + 1) & GENERATION_MASK
        await write_shadow(bench, slot, plan.configs[following])
        compress_current = bench.host.generations[5]
        compress_following = (compress_current + 1) & GENERATION_MASK
        await write_shadow(bench, 5, compress_plan.configs[compress_following])

        # Place an appending job over the whole sequence, then on rings 0 and 1 a job of the same sequence and one of the next layout behind it
        host = bench.host
        await refresh_heads(bench)
        seq = plan.sequence(current)
        host.slots[slot] = plan.configs[current]
        qpos0 = seq.length
        new = bench.new_rows(seq, 2, rng)
        bench.poison_rows(seq, qpos0, qpos0 + 2)
        descriptor = bench.attention(seq, slot, rng, qtok=2, start=0, end=seq.length, qpos0=qpos0, new=new)
        running = bench.place(0, descriptor, label=f"running job {number} slot {slot} generation {current}", model=False)
        expect_named(bench, plan, running)
        running.allowed = set()
        held = []
        for queue in (0, 1):
            for generation in (current, following):
                window = (0, plan.sequence(generation).length)
                job = bench.place(queue, named_job(bench, plan, generation, rng, qtok=2, window=window), label=f"held job {number} q{queue} slot {slot} generation {generation}", model=False)
                expect_named(bench, plan, job)
                held.append(job)
        free = []
        for generation in (current, following):
            job = bench.place(2, named_job(bench, free_plans[slot], generation, rng, qtok=1), label=f"free job {number} slot {slot} generation {generation}", model=False)
            expect_named(bench, free_plans[slot], job)
            free.append(job)
        for generation in (compress_current, compress_following):
            job = bench.place(3, compress_job(bench, compress_plan, generation), label=f"held compress {number} generation {generation}", model=False)
            expect_named(bench, compress_plan, job)
            held.append(job)
        for queue in (0, 2):
            await host.doorbell(queue)

        # Announce rings 1 and 3 once the appending job has read its Q, so that their jobs come after it, then commit at a random cycle
        await poll_until(bench, lambda: bench.reads_of(descriptor.q_addr, 64, ids={CONTROL_READ_ID}), every=2, what=f"Q read of {running.label}")
        for queue in (1, 3):
            await host.doorbell(queue)
        await env.cycles(int(rng.integers(0, 300)))
        await commit(bench, slot, plan.configs[following])
        commit_cycle = watch.last(slot_register(slot, SLOT_COMMIT))
        await commit(bench, 5, compress_plan.configs[compress_following])
        await bench.wait(jobs=[running, *held, *free])

        # Check that the commit came before the last append B, which the jobs behind the appending job wait for
        appends = bench.append_writes(seq, qpos0, 2)
        last_b = max((txn.done_cycle for txn in appends if txn.done_cycle is not None), default=None)
        if last_b is None or last_b <= commit_cycle:
            problems.append(f"round {number}: the append B responses (last at cycle {last_b}) came before the commit at cycle {commit_cycle}")
        for job in held:
            earliest[job.key] = last_b
        q_read = bench.reads_of(descriptor.q_addr, 64, ids={CONTROL_READ_ID})[0].issue_cycle
        success, stale = tally(held + free)
        print(f"running job: round {number} on slot {slot}, commit {commit_cycle - q_read} cycles after the Q read, last append B at {last_b}, {success} succeeded, {stale} stale", flush=True)
        if running.record is not None and running.record.status != Status.SUCCESS:
            problems.append(f"{running.label} was dispatched before the commit but completed with {running.record.status_name}")
        jobs += [running, *held, *free]

        # Check the held jobs against the new generations alone
        for job in held:
            want = Status.SUCCESS if job.descriptor.generation == bench.host.generations[job.descriptor.slot] else Status.STALE_SLOT
            if job.record is not None and job.record.status != want:
                problems.append(f"{job.label}: {job.record.status_name}, expected {Status(want).name} since it waited behind the appending job past the commit")
    problems += check_outcomes(bench, watch, jobs, "running job", earliest)
    final_check(bench, problems, "commit under a running job")
    watch.stop()
    await env.finish()


def compress_job(bench, plan, generation):
    """Compress of the first page of the sequence laid out for the generation, into a fresh frame."""
    seq = plan.sequence(generation & GENERATION_MASK)
    tag = bench.host.take_tag()
    return CompressDescriptor(tag=tag, slot=plan.slot, generation=generation & GENERATION_MASK, src_page=seq.entries[0].page, dst_page=bench.host.pages.alloc())


def dispatched_jobs(bench, jobs):
    return [job for job in jobs if hasattr(job.descriptor, "q_addr") and bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID})]


@cocotb.test()
async def commit_behind_full_completion_ring(dut):
    env = await TopEnv(dut).start()
    bench = TrackedBench(env, frame_shift=frame_shift_for([SlotConfig(head_dim=head_dim_for_build(128), page=32)]))
    await bench.setup(cring_log2=CRING_LOG2)
    watch = ApbWatch(env).start()
    rng = np.random.default_rng(507)
    plans = prepare_plans(bench, rng, {1: bf16_series(head_dim_for_build(128)), 5: layout_series()}, generations=4)
    attention_plan, compress_plan = plans
    await program_first(bench, plans)
    problems = []
    jobs = []
    earliest = {}
    print(f"full ring: completion ring of {1 << CRING_LOG2} entries, slots 1 and 5 committed", flush=True)

    for number in range(2):
        await refresh_heads(bench)
        following = {}
        for plan in plans:
            following[plan.slot] = (bench.host.generations[plan.slot] + 1) & GENERATION_MASK
            await write_shadow(bench, plan.slot, plan.configs[following[plan.slot]])

        # Fill the completion ring and the job table, with more jobs of both generations queued behind
        bench.host.record_budget = 0
        round_jobs = []
        for position in range(6):
            for queue in range(RING_COUNT):
                if position < 3:
                    generation = bench.host.generations[1]
                    descriptor = named_job(bench, attention_plan, generation, rng, qtok=1)
                    job = bench.place(queue, descriptor, label=f"full ring {number} filler q{queue} tag {descriptor.tag}", model=False)
                    expect_named(bench, attention_plan, job)
                elif position == 5 and queue >= 2:
                    generation = following[5] if queue == 2 else bench.host.generations[5]
                    job = bench.place(queue, compress_job(bench, compress_plan, generation), label=f"full ring {number} compress q{queue} generation {generation}", model=False)
                    expect_named(bench, compress_plan, job)
                else:
                    generation = following[1] if (position + queue) % 2 else bench.host.generations[1]
                    descriptor = named_job(bench, attention_plan, generation, rng, qtok=2)
                    job = bench.place(queue, descriptor, label=f"full ring {number} queued q{queue} generation {generation} tag {descriptor.tag}", model=False)
                    expect_named(bench, attention_plan, job)
                round_jobs.append(job)
        for queue in range(RING_COUNT):
            await bench.host.doorbell(queue)

        # Wait until dispatch stops, then commit both slots at a random cycle
        quiet = 0
        started = 0
        while quiet < QUIET_CHECKS:
            await env.cycles(300)
            count = len(dispatched_jobs(bench, round_jobs))
            quiet = quiet + 1 if count == started else 0
            started = count
        await env.cycles(int(rng.integers(0, 200)))
        started_jobs = dispatched_jobs(bench, round_jobs)
        for plan in plans:
            await commit(bench, plan.slot, plan.configs[following[plan.slot]])
        committed = watch.last(slot_register(5, SLOT_COMMIT))

        # Count as waiting every job that HEAD has not passed after the commits. A rejected job reads no Q, so HEAD decides.
        waiting = [job for job in round_jobs if not await bench.dispatched(job)]
        fetched = sum(1 for job in waiting if descriptor_fetched(bench, job, committed))
        await env.cycles(int(rng.integers(0, 200)))

        # Take the records again, so that the waiting jobs are dispatched only now
        bench.host.record_budget = None
        await bench.collect()
        freed = min(cycle for cycle in watch.cycles(REG_CRING_HEAD) if cycle > committed)
        await bench.wait(jobs=round_jobs)
        for job in waiting:
            earliest[job.key] = freed
            want = Status.SUCCESS if job.descriptor.generation == following[job.descriptor.slot] else Status.STALE_SLOT
            if job.record.status != want:
                problems.append(f"{job.label}: {job.record.status_name}, expected {Status(want).name}, since it waited for the completion ring until cycle {freed}, after the commit at cycle {committed}")
        success, stale = tally(waiting)
        print(f"full ring: round {number}, {len(round_jobs) - len(waiting)} jobs passed by HEAD ({len(started_jobs)} with a Q read) at the commits at cycle {committed}, {len(waiting)} waiting ({fetched} with their descriptor read), ring freed at cycle {freed}, {success} succeeded, {stale} stale", flush=True)
        jobs += round_jobs

    problems += check_outcomes(bench, watch, jobs, "full ring", earliest)
    final_check(bench, problems, "commits behind a full completion ring")
    watch.stop()
    await env.finish()


def descriptor_fetched(bench, job, cycle):
    address = bench.host.rings[job.queue] + DESCRIPTOR_BYTES * job.index
    return any(txn.first_cycle is not None and txn.first_cycle < cycle and txn.issue_cycle >= job.submitted for txn in bench.reads_of(address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}))


async def commit_many(env, slot, count):
    """COMMIT writes back to back on the APB pins, three cycles each, for reaching the generation wrap."""
    dut = env.dut
    wrong = 0

    # Leave the master a few cycles to release the bus after its last access
    await env.cycles(3)
    dut.apb_paddr.value = slot_register(slot, SLOT_COMMIT)
    dut.apb_pwdata.value = 1
    dut.apb_pstrb.value = 0xF
    dut.apb_pwrite.value = 1
    dut.apb_pprot.value = 0
    for number in range(count):
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await RisingEdge(dut.clk)
        dut.apb_penable.value = 1
        waits = 0
        while True:
            await ReadOnly()
            ready = int(dut.apb_pready.value)
            await RisingEdge(dut.clk)
            if ready:
                break
            waits += 1
        if waits != 1:
            wrong += 1
        if number % 8192 == 0:
            env.watchdog.kick()
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    await RisingEdge(dut.clk)
    return wrong


@cocotb.test()
async def generation_wrap(dut):
    env, bench, watch = await start_race_bench(dut)
    rng = np.random.default_rng(504)
    head_dim = head_dim_for_build(128)
    configs = bf16_series(head_dim)
    slot = 5
    plan = SlotPlan(bench, slot, rng)
    last = GENERATION_MASK
    problems = []

    # Commit the slot up to generation 0xFFFF with one configuration
    await bench.program_slot(slot, configs[0])
    wrong = await commit_many(env, slot, last - 1)
    if wrong:
        problems.append(f"{wrong} of the back-to-back COMMIT writes had other than one wait state")
    generation = await env.apb.read(slot_register(slot, SLOT_GENERATION))
    print(f"wrap: GENERATION reads 0x{generation:04x} after {last} commits, cycle {env.cycle}", flush=True)
    if generation != last:
        problems.append(f"GENERATION reads 0x{generation:04x} after {last} commits, expected 0x{last:04x}")
    bench.engine.state.slots[slot].generation = last
    bench.host.generations[slot] = last
    plan.add(last, configs[0])
    plan.add(0, configs[1])
    plan.add(1, configs[2])

    # Run jobs at 0xFFFF, and one naming 0 ahead of the wrap
    before = []
    for qtok in (1, 3):
        job = await bench.submit(0, named_job(bench, plan, last, rng, qtok=qtok), label=f"generation 0xffff qtok {qtok}", model=False)
        expect_named(bench, plan, job)
        before.append(job)
    ahead = await bench.submit(1, named_job(bench, plan, 0, rng, qtok=2), label="generation 0 before the wrap", model=False)
    expect_named(bench, plan, ahead)
    await bench.wait()
    print("wrap: jobs at generation 0xffff done", flush=True)

    # Queue jobs naming both sides of the wrap on a paused ring, and commit the wrap under them
    await bench.host.set_ring_control(2, RING_CTRL_PAUSE)
    await write_shadow(bench, slot, configs[1])
    parked = []
    for generation in (last, 0, last, 0):
        job = await bench.submit(2, named_job(bench, plan, generation, rng, qtok=2), label=f"parked generation 0x{generation:04x}", model=False)
        expect_named(bench, plan, job)
        parked.append(job)

    # Race the wrap against running rings as well
    await refresh_heads(bench, (0, 1))
    racing = []
    for queue in (0, 1):
        for generation in (last, 0, last, 0, 0):
            descriptor = named_job(bench, plan, generation, rng, qtok=int(rng.integers(1, 3)))
            job = bench.place(queue, descriptor, label=f"racing q{queue} generation 0x{generation:04x} tag {descriptor.tag}", model=False)
            expect_named(bench, plan, job)
            racing.append(job)
    for queue in (0, 1):
        await bench.host.doorbell(queue)
    await env.cycles(int(rng.integers(150, 500)))
    wrapped = await commit(bench, slot, configs[1])
    print(f"wrap: committed to generation {wrapped} at cycle {watch.last(slot_register(slot, SLOT_COMMIT))}", flush=True)
    await bench.host.set_ring_control(2, 0)
    await bench.wait()
    for job in parked:
        want = Status.SUCCESS if job.descriptor.generation == 0 else Status.STALE_SLOT
        if job.record.status != want:
            problems.append(f"{job.label}: {job.record.status_name}, expected {Status(want).name} after the wrap")

    # Check that after the wrap 0 runs with the new configuration and 0xFFFF is stale
    await write_shadow(bench, slot, configs[2])
    after = []
    for generation in (0, last):
        job = await bench.submit(3, named_job(bench, plan, generation, rng, qtok=2), label=f"after the wrap generation 0x{generation:04x}", model=False)
        expect_named(bench, plan, job)
        after.append(job)
    await bench.wait()
    await commit(bench, slot, configs[2])
    job = await bench.submit(3, named_job(bench, plan, 1, rng, qtok=2), label="generation 1 after the wrap", model=False)
    expect_named(bench, plan, job)
    after.append(job)
    await bench.wait()
    for job in after:
        want = Status.STALE_SLOT if job.descriptor.generation == last else Status.SUCCESS
        if job.record.status != want:
            problems.append(f"{job.label}: {job.record.status_name}, expected {Status(want).name}")
    success, stale = tally(racing)
    print(f"wrap: racing jobs {success} succeeded, {stale} stale", flush=True)
    problems += check_outcomes(bench, watch, before + [ahead] + parked + racing + after, "wrap")
    final_check(bench, problems, "generation wrap")
    watch.stop()
    await env.finish()


# Deterministic read latency without ARREADY stalls, so that a descriptor's arrival is known from its AR
STEADY_READS = ReadPortConfig(latency=160)
STEADY_LATENCY = 160
# Two APB handshakes are at least three cycles apart, so register pairs cannot come closer
HOLD_CYCLES = 600
REGISTER_OFFSETS = (-8, -6, -5, -4, -3, 3, 4, 5, 6, 8)
DISPATCH_OFFSETS = range(-6, 8)
COMMIT_OFFSETS = range(-3, 13)


async def write_at(env, watch, address, data, cycle):
    """Start a register write so that its handshake falls near cycle, and return the cycle it took."""
    lead = 3
    wait = cycle - lead - env.cycle
    if wait > 0:
        await env.cycles(wait)
    await env.apb.write(address, data)
    return watch.last(address)


def bench_query(bench, plan, rng, qtok=1):
    """Query rows for the plan's first configuration, whatever the host holds as active."""
    saved = bench.host.slots[plan.slot]
    bench.host.slots[plan.slot] = plan.configs[plan.first]
    try:
        return bench.query(rng, plan.slot, qtok)
    finally:
        bench.host.slots[plan.slot] = saved


def enable_problems(bench, watch, jobs):
    """No descriptor read is issued and no job reads its Q while CTRL.ENABLE is clear."""
    problems = []
    ring_spans = [(bench.host.rings[queue], bench.host.rings[queue] + DESCRIPTOR_BYTES * bench.host.ring_size[queue]) for queue in range(RING_COUNT)]
    descriptor_reads = [txn for start, end in ring_spans for txn in bench.reads_of(start, end - start, ids={CONTROL_READ_ID})]
    q_reads = [(job, txn) for job in jobs for txn in bench.reads_of(job.descriptor.q_addr, 64, ids={CONTROL_READ_ID})]
    for cleared, enabled in watch.enable_intervals(bench.env.cycle):
        for txn in descriptor_reads:
            if cleared + MARGIN < txn.issue_cycle < enabled:
                problems.append(f"descriptor read {txn} issued while CTRL.ENABLE was clear (cycles {cleared} to {enabled})")
        for job, txn in q_reads:
            if cleared + MARGIN < txn.issue_cycle < enabled:
                arrival, _ = descriptor_arrival(bench, job)
                if arrival > cleared + 1:
                    problems.append(f"{job.label} read its Q at cycle {txn.issue_cycle}, dispatched while CTRL.ENABLE was clear (cycles {cleared} to {enabled}, descriptor at {arrival})")
    return problems


@cocotb.test()
async def enable_toggles(dut):
    env, bench, watch = await start_race_bench(dut, read_config=STEADY_READS)
    rng = np.random.default_rng(505)
    plans = prepare_plans(bench, rng, {6: bf16_series(head_dim_for_build(64), page=16)}, generations=len(REGISTER_OFFSETS) + 1)
    plan = plans[0]
    await program_first(bench, plans)
    jobs = []
    ctrl_writes = 0
    problems = []

    # Clear the counters, so that CYCLES can be held against the ENABLE intervals at the end
    await env.apb.write(REG_COUNTER_CLEAR, 1)
    counting_from = watch.last(REG_COUNTER_CLEAR)

    # Announce a stale job and an unknown opcode while ENABLE is clear; neither may complete before ENABLE is set
    await env.apb.write(REG_CTRL, 0)
    held = []
    for queue in (0, 1):
        stale = bench.host.attention_job(plan.sequence(plan.first), 6, bench_query(bench, plan, rng), 0, SEQUENCE_TOKENS, SEQUENCE_TOKENS - 1, generation=plan.first + 7)
        held.append(await bench.submit(queue, stale, label=f"stale job on q{queue} while disabled"))
        bench.expect_status(held[-1], Status.STALE_SLOT)
    held.append(await bench.submit(2, raw_descriptor(0x3F, bench.host.take_tag()), label="unknown opcode while disabled"))
    bench.expect_status(held[-1], Status.BAD_DESCRIPTOR)
    tail = await env.apb.read(REG_CRING_TAIL)
    await env.cycles(HOLD_CYCLES)
    if await env.apb.read(REG_CRING_TAIL) != tail:
        problems.append(f"CRING_TAIL moved from {tail} while ENABLE was clear with only rejected descriptors announced")
    enabled = await write_at(env, watch, REG_CTRL, CTRL_ENABLE, env.cycle)
    await bench.wait(jobs=held)
    for job in held:
        issued = record_write(bench, job).issue_cycle
        if issued <= enabled:
            problems.append(f"{job.label}: record written at cycle {issued}, before ENABLE was set at cycle {enabled}")

    # Check that ERR_INFO and ERR_TAG name the last of the rejected records
    last = max(held, key=lambda job: job.record.slot_index)
    info = await env.apb.read(REG_ERR_INFO) & 0x3FF
    tag = await env.apb.read(REG_ERR_TAG) & 0xFFFF
    want = last.result.record.status | last.queue << 8
    if info != want or tag != last.tag:
        problems.append(f"ERR_INFO 0x{info:03x} and ERR_TAG {tag} after the rejected records, expected 0x{want:03x} and {last.tag} of {last.label}")
    print(f"enable: {len(held)} rejected descriptors held for {HOLD_CYCLES} cycles with ENABLE clear, records after it was set", flush=True)

    # Clear and set ENABLE around a doorbell, before and after it
    for offset in REGISTER_OFFSETS:
        await refresh_heads(bench)
        current = bench.host.generations[6]
        placed = [bench.place(queue, named_job(bench, plan, current, rng, qtok=2), label=f"doorbell offset {offset} q{queue}", model=False) for queue in (0, 1)]
        for job in placed:
            expect_named(bench, plan, job)
        if offset < 0:
            cleared = await write_at(env, watch, REG_CTRL, 0, env.cycle + 4)
            doorbell = await write_at(env, watch, ring_register(0, RING_TAIL), bench.host.tails[0], cleared - offset)
        else:
            doorbell = await write_at(env, watch, ring_register(0, RING_TAIL), bench.host.tails[0], env.cycle + 4)
            cleared = await write_at(env, watch, REG_CTRL, 0, doorbell + offset)
        await bench.host.doorbell(1)
        enabled = await write_at(env, watch, REG_CTRL, CTRL_ENABLE, env.cycle + int(rng.integers(4, 40)))
        ctrl_writes += 2
        await bench.wait(jobs=placed)
        jobs += placed
        print(f"enable: doorbell at {doorbell}, ENABLE cleared at {cleared - doorbell:+d} and set at {enabled - doorbell:+d} cycles", flush=True)

    # Clear and set ENABLE around a commit, with jobs of both generations queued
    for offset in REGISTER_OFFSETS:
        await refresh_heads(bench)
        current = bench.host.generations[6]
        following = (current + 1) & GENERATION_MASK
        await write_shadow(bench, 6, plan.configs[following])
        placed = []
        for queue in (0, 1, 2):
            for generation in (current, following):
                job = bench.place(queue, named_job(bench, plan, generation, rng, qtok=1), label=f"commit offset {offset} q{queue} generation {generation}", model=False)
                expect_named(bench, plan, job)
                placed.append(job)
        for queue in (0, 1, 2):
            await bench.host.doorbell(queue)
        target = env.cycle + STEADY_LATENCY + int(rng.integers(-40, 40))
        if offset < 0:
            cleared = await write_at(env, watch, REG_CTRL, 0, target)
            await write_at(env, watch, slot_register(6, SLOT_COMMIT), 1, cleared - offset)
            committed = watch.last(slot_register(6, SLOT_COMMIT))
            await commit_follow(bench, 6, plan.configs[following])
        else:
            await write_at(env, watch, slot_register(6, SLOT_COMMIT), 1, target)
            committed = watch.last(slot_register(6, SLOT_COMMIT))
            await commit_follow(bench, 6, plan.configs[following])
            cleared = await write_at(env, watch, REG_CTRL, 0, committed + offset)
        enabled = await write_at(env, watch, REG_CTRL, CTRL_ENABLE, env.cycle + int(rng.integers(4, 60)))
        ctrl_writes += 2
        await bench.wait(jobs=placed)
        jobs += placed
        success, stale = tally(placed)
        print(f"enable: commit at {committed}, ENABLE cleared at {cleared - committed:+d} and set at {enabled - committed:+d} cycles, {success} succeeded, {stale} stale", flush=True)

    # Clear and set ENABLE around the dispatch of a lone job, known from its descriptor read
    for offset in DISPATCH_OFFSETS:
        await refresh_heads(bench, (3,))
        current = bench.host.generations[6]
        job = bench.place(3, named_job(bench, plan, current, rng, qtok=2), label=f"dispatch offset {offset}", model=False)
        expect_named(bench, plan, job)
        await bench.host.doorbell(3)
        address = bench.host.rings[3] + DESCRIPTOR_BYTES * job.index
        await poll_until(bench, lambda: [txn for txn in bench.reads_of(address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= job.submitted], every=1, what=f"descriptor read of {job.label}")
        read = [txn for txn in bench.reads_of(address, DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= job.submitted][0]
        arrival = read.issue_cycle + STEADY_LATENCY
        cleared = await write_at(env, watch, REG_CTRL, 0, arrival + offset)
        enabled = await write_at(env, watch, REG_CTRL, CTRL_ENABLE, cleared + int(rng.integers(3, 12)))
        ctrl_writes += 2
        await bench.wait(jobs=[job])
        jobs.append(job)
        q_read = bench.query_read(job).issue_cycle
        actual, _ = descriptor_arrival(bench, job)
        print(f"enable: descriptor data at {actual}, ENABLE cleared at {cleared - actual:+d} and set at {enabled - actual:+d}, Q read at {q_read - actual:+d} cycles", flush=True)

    # Compare CYCLES with the cycles ENABLE was set, within two cycles of every CTRL write
    counted = await env.apb.read(REG_CYCLES)
    read_at = env.cycle
    disabled = sum(max(0, min(enabled, read_at) - max(cleared, counting_from)) for cleared, enabled in watch.enable_intervals(read_at))
    expected = read_at - counting_from - disabled
    slack = 2 * len(watch.cycles(REG_CTRL)) + 4
    print(f"enable: CYCLES reads {counted}, {expected} cycles with ENABLE set since the counters were cleared", flush=True)
    if abs(counted - expected) > slack:
        problems.append(f"CYCLES reads {counted}, but ENABLE was set for {expected} cycles since COUNTER_CLEAR (within {slack})")

    problems += check_outcomes(bench, watch, jobs, "enable")
    problems += enable_problems(bench, watch, jobs)
    print(f"enable: {ctrl_writes} CTRL writes around doorbells, commits and dispatches", flush=True)
    final_check(bench, problems, "ENABLE toggles near doorbells, commits and dispatches")
    watch.stop()
    await env.finish()


@cocotb.test()
async def commit_cycle_sweep(dut):
    env, bench, watch = await start_race_bench(dut, read_config=STEADY_READS)
    rng = np.random.default_rng(508)
    plan = prepare_plans(bench, rng, {3: layout_series()}, generations=len(COMMIT_OFFSETS) + 1)[0]
    await program_first(bench, [plan])
    jobs = []
    pattern = []

    # Commit one cycle later each round against two jobs, one naming each side of the commit, and a compress that may be running
    for offset in COMMIT_OFFSETS:
        await refresh_heads(bench, (0, 1, 2))
        current = bench.host.generations[3]
        following = (current + 1) & GENERATION_MASK
        await write_shadow(bench, 3, plan.configs[following])
        ahead = bench.place(0, named_job(bench, plan, following, rng, qtok=2), label=f"sweep offset {offset} generation {following}", model=False)
        behind = bench.place(1, named_job(bench, plan, current, rng, qtok=2), label=f"sweep offset {offset} generation {current}", model=False)
        compress = bench.place(2, compress_job(bench, plan, current), label=f"sweep offset {offset} compress generation {current}", model=False)
        for job in (ahead, behind, compress):
            expect_named(bench, plan, job)
        log_start = len(env.mem.r0.log)
        await bench.host.doorbell(2)
        await bench.host.doorbell(0)
        await bench.host.doorbell(1)
        read = await descriptor_read(bench, ahead, log_start)
        await write_at(env, watch, slot_register(3, SLOT_COMMIT), 1, read.issue_cycle + STEADY_LATENCY + offset)
        committed = watch.last(slot_register(3, SLOT_COMMIT))
        await commit_follow(bench, 3, plan.configs[following])
        await bench.wait(jobs=[ahead, behind, compress])
        beat, _ = descriptor_arrival(bench, ahead)
        await bench.host.wait_idle()
        jobs += [ahead, behind, compress]
        outcome = "".join("S" if job.record.status == Status.SUCCESS else "T" for job in (ahead, behind, compress))
        pattern.append(f"{committed - beat:+d}:{outcome}")
    print(f"sweep: commit cycle after the descriptor beat and outcome of the jobs naming the next and the current generation and of the compress (S success, T stale): {' '.join(pattern)}", flush=True)
    problems = check_outcomes(bench, watch, jobs, "sweep")
    final_check(bench, problems, "commit swept over the dispatch cycle")
    watch.stop()
    await env.finish()


@cocotb.test()
async def double_commit_sweep(dut):
    env, bench, watch = await start_race_bench(dut, read_config=STEADY_READS)
    rng = np.random.default_rng(510)
    series = layout_series()

    # Generations come in pairs with one configuration, so that two COMMIT writes in a row need no shadow write between them
    plan = SlotPlan(bench, 4, rng)
    plan.first = 1
    plan.add(1, series[0])
    for step in range(len(COMMIT_OFFSETS)):
        config = series[(step + 1) % len(series)]
        plan.add(2 + 2 * step, config)
        plan.add(3 + 2 * step, config)
    await program_first(bench, [plan])
    jobs = []
    pattern = []

    # Commit twice back to back, so that the middle generation is active for a few cycles only
    for offset in COMMIT_OFFSETS:
        await refresh_heads(bench, (0, 1, 2))
        current = bench.host.generations[4]
        middle = (current + 1) & GENERATION_MASK
        last = (current + 2) & GENERATION_MASK
        await write_shadow(bench, 4, plan.configs[middle])
        placed = []
        for queue, generation in ((0, middle), (1, last), (2, current)):
            job = bench.place(queue, named_job(bench, plan, generation, rng, qtok=2), label=f"double offset {offset} q{queue} generation {generation}", model=False)
            expect_named(bench, plan, job)
            placed.append(job)
        log_start = len(env.mem.r0.log)
        for queue in (2, 0, 1):
            await bench.host.doorbell(queue)
        read = await descriptor_read(bench, placed[0], log_start)
        await write_at(env, watch, slot_register(4, SLOT_COMMIT), 1, read.issue_cycle + STEADY_LATENCY + offset)
        await env.apb.write(slot_register(4, SLOT_COMMIT), 1)
        first, second = watch.commits(4)[-2:]
        await commit_follow(bench, 4, plan.configs[middle])
        await commit_follow(bench, 4, plan.configs[last])
        await bench.wait(jobs=placed)
        beat, _ = descriptor_arrival(bench, placed[0])
        await bench.host.wait_idle()
        jobs += placed
        outcome = "".join("S" if job.record.status == Status.SUCCESS else "T" for job in placed)
        pattern.append(f"{first - beat:+d}/{second - beat:+d}:{outcome}")
    print(f"double: commit cycles after the descriptor beat and outcome of the jobs naming the middle, the last and the first generation (S success, T stale): {' '.join(pattern)}", flush=True)
    problems = check_outcomes(bench, watch, jobs, "double")
    final_check(bench, problems, "two commits in a row swept over the dispatch cycle")
    watch.stop()
    await env.finish()


async def commit_follow(bench, slot, config):
    """Follow a COMMIT already written on the bus in the host and the model."""
    bench.host.slots[slot] = config
    bench.host.generations[slot] = bench.engine.commit(slot, model_slot(config))


@cocotb.test()
async def shadow_writes_under_jobs(dut):
    env, bench, watch = await start_race_bench(dut)
    rng = np.random.default_rng(506)
    head_dim = head_dim_for_build(128)
    active = SlotConfig(head_dim=head_dim, group=4, page=16, causal=True, softmax_scale=0.15)
    final = SlotConfig(head_dim=head_dim, group=2, page=16, window=25, softmax_scale=0.4)
    await bench.program_slot(6, active)
    neighbour = SlotConfig(head_dim=head_dim, group=8, page=16)
    await bench.program_slot(7, neighbour)
    generation = bench.host.generations[6]
    seq = bench.host.new_sequence(next_sequence(bench), active)
    bench.host.fill_random(seq, SEQUENCE_TOKENS, rng)
    problems = []
    jobs = []
    shadow = dict(active.registers())

    # Scribble on the shadow of slot 6 and commit slot 7 while slot 6 jobs run
    junk = [bf16_series(64)[1], SlotConfig(head_dim=64, group=16, page=64, fp8=True, k_scale=4.0), SlotConfig(cfg_override=0xFFFFFFFF)]
    for number in range(4):
        await refresh_heads(bench, (0, 1))
        placed = []
        for queue in (0, 1):
            for _ in range(5):
                start = int(rng.integers(0, 40))
                qtok = int(rng.integers(1, 4))
                descriptor = bench.attention(seq, 6, rng, qtok=qtok, start=start, end=SEQUENCE_TOKENS)
                placed.append(bench.place(queue, descriptor, label=f"shadow round {number} q{queue} tag {descriptor.tag}"))
        for queue in (0, 1):
            await bench.host.doorbell(queue)
        writes = 0
        while any(job.record is None for job in placed):
            offset = SHADOW_OFFSETS[int(rng.integers(len(SHADOW_OFFSETS)))]
            value = int(rng.integers(0, 1 << 32))
            strobe = int(rng.integers(1, 16))
            await env.apb.write(slot_register(6, offset), value, strobe)
            shadow[offset] = merge(shadow[offset], value, strobe)
            writes += 1
            if writes % 6 == 0:
                await bench.host.program_slot(7, junk[number % len(junk)] if number < 3 else neighbour)
                await env.apb.write(slot_register(7, SLOT_COMMIT), 0, 0)
                bench.host.generations[7] = (bench.host.generations[7] + 1) & GENERATION_MASK
            if writes % 10 == 0:
                await bench.collect()
        await bench.wait(jobs=placed)
        jobs += placed
        read_back = await env.apb.read(slot_register(6, SLOT_GENERATION))
        if read_back != generation:
            problems.append(f"round {number}: slot 6 GENERATION reads {read_back} after shadow writes, expected {generation}")
        read_back = await env.apb.read(slot_register(7, SLOT_GENERATION))
        if read_back != bench.host.generations[7]:
            problems.append(f"round {number}: slot 7 GENERATION reads {read_back}, expected {bench.host.generations[7]}")
        for offset in SHADOW_OFFSETS:
            value = await env.apb.read(slot_register(6, offset))
            want = shadow[offset] & (CFG_MASK if offset == SLOT_CFG else 0xFFFFFFFF)
            if value != want:
                problems.append(f"round {number}: slot 6 shadow +0x{offset:02x} reads 0x{value:08x}, expected 0x{want:08x}")
        print(f"shadow: round {number}, {len(placed)} jobs on the active copy, {writes} shadow writes to slot 6, slot 7 at generation {bench.host.generations[7]}", flush=True)

    # Build the final configuration byte by byte in the shadow, then commit it and use it
    for offset, value in final.registers().items():
        for lane in range(4):
            await env.apb.write(slot_register(6, offset), value, 1 << lane)
    await commit(bench, 6, final)
    seq_final = bench.host.new_sequence(next_sequence(bench), final)
    bench.host.fill_random(seq_final, SEQUENCE_TOKENS, rng)
    jobs.append(await bench.submit(2, bench.attention(seq_final, 6, rng, qtok=3, start=5), label="job on the committed shadow"))
    old = bench.host.attention_job(seq, 6, bench.query(rng, 6, 1), 0, SEQUENCE_TOKENS, SEQUENCE_TOKENS - 1, generation=generation)
    stale = await bench.submit(3, old, label="job of the old generation")
    bench.expect_status(stale, Status.STALE_SLOT)
    jobs.append(stale)
    await bench.wait()
    print(f"shadow: {len(jobs)} jobs checked, final commit to generation {bench.host.generations[6]}", flush=True)
    final_check(bench, problems, "shadow writes under running jobs")
    watch.stop()
    await env.finish()


def merge(old, value, strobe):
    for lane in range(4):
        if strobe >> lane & 1:
            mask = 0xFF << (8 * lane)
            old = (old & ~mask) | (value & mask)
    return old


# The wrap takes 65,535 commits of three cycles each, too long for make test
REGRESS_ONLY = ("generation_wrap",)


def cases(regress):
    return [case for case in sim_cases(__file__) if (case.values[1] in REGRESS_ONLY) == regress]


@pytest.mark.sim
@pytest.mark.parametrize("config, case", cases(regress=False))
def test_config_race(config, case):
    run_cocotb("test_config_race", config, testcase=case)


# Collect the regression items only when asked, as test_mix.py does
if int(os.environ.get("SK_REGRESS_SEEDS", "0")):

    @pytest.mark.sim
    @pytest.mark.parametrize("config, case", cases(regress=True))
    def test_config_race_regress(config, case):
        run_cocotb("test_config_race", config, testcase=case)
