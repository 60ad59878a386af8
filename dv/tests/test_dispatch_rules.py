"""Dispatch rules seen at the ports"""

from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import final_check, head_dim_for_build, poll_until, record_write, service_until, start_bench

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, OUTPUT_WRITE_ID, POISON, Bench, model_slot, raw_descriptor
from sk_tb.env import TopEnv
from sk_tb.host import (
    CTRL_ENABLE,
    DESCRIPTOR_BYTES,
    IRQ_DRAINED_SHIFT,
    LINE_BYTES,
    MAX_ROWS,
    REG_CTRL,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_JOBS_DONE,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_CTRL_DRAIN,
    RING_CTRL_PAUSE,
    RING_HEAD,
    RING_STATUS,
    RING_STATUS_DRAINING,
    RING_STATUS_EMPTY,
    RING_STATUS_PAUSED,
    RING_TAIL,
    RING_WEIGHT,
    SLOT_COMMIT,
    SLOT_GENERATION,
    SlotConfig,
    Status,
    f32_bits,
    frame_shift_for,
    ring_register,
    slot_register,
    to_bf16_bits,
)
from sk_tb.runner import run_cocotb, sim_cases

# Edges from a dispatch edge to the first edge that samples ARVALID high for the job's Q read on port 0
DISPATCH_TO_Q = 9

SPAN = 4
COMMIT_SLOT = 3
WARM_SLOT = 6
RUN_SEED = 61
LSE_MINUS_INFINITY = 0xFF800000
Q_DELAY = 1500

# HEAD and drain cases
HEAD_RING = 2
APPEND_RING = 0
DRAIN_RING = 3
SETTLE_CYCLES = 600
HOLD_CYCLES = 1500
APB_CYCLES = 3
WRITE_GAPS = (3, 4, 6)


@dataclass(frozen=True)
class Setup:
    name: str
    queue: int
    warm_queue: int
    latency: int
    doorbell: int
    qtok: int
    tokens: int


# Fixed read latency and no stalls, so that every edge of a run repeats after each reset
FIRST = Setup("first setup", queue=0, warm_queue=1, latency=160, doorbell=2600, qtok=2, tokens=40)
SECOND = Setup("second setup", queue=2, warm_queue=3, latency=97, doorbell=2300, qtok=3, tokens=56)


@dataclass
class Run:
    setup: Setup
    commit: int | None
    doorbell: int = 0
    descriptor: int | None = None
    query: int | None = None
    status: int | None = None
    problems: list = field(default_factory=list)

    @property
    def outcome(self):
        return {Status.SUCCESS: "S", Status.STALE_SLOT: "T"}.get(self.status, "?")


class EdgeWatch:
    """APB transfers by the clock edge that ends them, numbered as the memory model numbers cycles.

    Edge n starts cycle n of the bus log: a VALID logged at cycle n was raised by edge n
    and is first sampled by edge n + 1, and a handshake logged at cycle n completes at edge n + 1.
    """

    def __init__(self, env):
        self.env = env
        self.ends = []
        self.irq_rises = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        irq = 0
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            await ReadOnly()
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                self.ends.append((cycle + 1, int(dut.apb_pwrite.value), int(dut.apb_paddr.value)))

            # Note each irq rise by the edge that raised it
            level = int(dut.irq.value) if dut.irq.value.is_resolvable else 0
            if level and not irq:
                self.irq_rises.append(cycle)
            irq = level

    def write_edges(self, address, since):
        return [edge for edge, write, addr in self.ends if write and addr == address and edge > since]


async def wait_edge(env, edge):
    """Return just after the given edge, where inputs set now are sampled by the next one."""
    await RisingEdge(env.dut.clk)
    assert env.cycle <= edge, f"edge {edge} already passed at cycle {env.cycle}"
    while env.cycle < edge:
        await RisingEdge(env.dut.clk)


async def transfer_at(env, address, edge, value=None, chained=False, release=True):
    """Drive an APB transfer on the pins so that it ends at the given edge, a write when value is given, and return PRDATA of a read.

    With chained set, the caller is just past the edge that ended the previous transfer, which must be edge - 3.
    """
    dut = env.dut
    write = value is not None
    if not (chained and env.cycle == edge - 3):
        await wait_edge(env, edge - 3)

    # Drive the setup phase, then the access phase
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = value if write else 0
    dut.apb_pstrb.value = 0xF if write else 0
    dut.apb_pwrite.value = int(write)
    dut.apb_pprot.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    data = None
    for _ in range(16):
        await ReadOnly()
        ready = int(dut.apb_pready.value)
        if ready and not write:
            data = int(dut.apb_prdata.value)
        await RisingEdge(dut.clk)
        if ready:
            break
    if release:
        release_bus(dut)
    return data


async def write_at(env, address, value, edge, chained=False, release=True):
    await transfer_at(env, address, edge, value, chained=chained, release=release)


def release_bus(dut):
    """Return the APB pins to idle, as the APB master leaves them."""
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0


async def transfers_at(env, transfers):
    """Drive (address, value, edge) transfers in edge order, back to back where the edges allow, and return the read data.

    A value of None makes the transfer a read.
    """
    previous = None
    data = []
    for number, (address, value, edge) in enumerate(transfers):
        last = number == len(transfers) - 1
        chained = previous is not None and edge - previous == 3
        if previous is not None and not chained:
            release_bus(env.dut)
        data.append(await transfer_at(env, address, edge, value, chained=chained, release=last))
        previous = edge
    return data


async def writes_at(env, writes):
    await transfers_at(env, writes)


async def commit_at(env, slot, edge):
    await write_at(env, slot_register(slot, SLOT_COMMIT), 1, edge)


def slot_pair(head_dim):
    """The configuration the job names and the one committed under it, apart in group, page, masks and scale."""
    old = SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=0.3)
    new = SlotConfig(head_dim=64, group=2, page=32, causal=True, window=7, softmax_scale=0.11)
    return old, new


def control_reads(env, start, end, since):
    return [txn for txn in env.mem.r0.transactions(start, end, ids={CONTROL_READ_ID}) if txn.issue_cycle >= since]


async def warm_engine(env, setup):
    """Reset, then cache the block-table lines with a job of another slot and ring, and wait until the engine is idle again."""
    env.mem.configure_reads(latency=setup.latency)
    await env.reset()
    base = env.cycle
    env.memory.pages.clear()
    env.mem.failed_writes.clear()

    old, new = slot_pair(head_dim_for_build(128))
    bench = Bench(env, name="dispatch", frame_shift=frame_shift_for([old, new]))
    host = bench.host
    await bench.setup()
    rng = np.random.default_rng(RUN_SEED)

    # Cache the lines
    await bench.program_slot(WARM_SLOT, old)
    seq = host.new_sequence(7, old)
    host.fill_random(seq, setup.tokens, rng)
    warm = await bench.submit(setup.warm_queue, bench.attention(seq, WARM_SLOT, rng, qtok=1), label="job that caches the block-table lines")
    await bench.wait(jobs=[warm])
    await host.wait_idle()
    return base, bench, seq, rng


async def dispatch_run(env, watch, setup, commit=None):
    """One run from reset: a job that caches the block-table lines, then a job naming the old generation, with a COMMIT ending at edge commit after reset if given."""
    run = Run(setup, commit)
    base, bench, seq, rng = await warm_engine(env, setup)
    host = bench.host
    old, new = slot_pair(head_dim_for_build(128))

    # Commit the old configuration and leave the new one in the shadow
    await bench.program_slot(COMMIT_SLOT, old)
    await host.program_slot(COMMIT_SLOT, new, commit=False)
    host.slots[COMMIT_SLOT] = old
    descriptor = bench.attention(seq, COMMIT_SLOT, rng, qtok=setup.qtok, start=0, end=setup.tokens)
    rows = old.group * setup.qtok

    # Ring the doorbell at a fixed edge after reset
    if env.cycle >= base + setup.doorbell - 6:
        raise AssertionError(f"{setup.name}: set-up ran until cycle {env.cycle - base} after reset, past the doorbell at {setup.doorbell}")
    await wait_edge(env, base + setup.doorbell - 4)
    label = f"{setup.name}, " + ("no commit" if commit is None else f"commit at edge {commit}")
    job = await bench.submit(setup.queue, descriptor, label=label)
    job.allowed = {Status.STALE_SLOT}
    run.doorbell = watch.write_edges(ring_register(setup.queue, RING_TAIL), base)[-1] - base
    if commit is not None:
        await commit_at(env, COMMIT_SLOT, base + commit)
        host.slots[COMMIT_SLOT] = new
        host.generations[COMMIT_SLOT] = bench.engine.commit(COMMIT_SLOT, model_slot(new))
        ended = watch.write_edges(slot_register(COMMIT_SLOT, SLOT_COMMIT), base + run.doorbell)
        if ended != [base + commit]:
            run.problems.append(f"COMMIT meant to end at edge {commit} ended at edges {[edge - base for edge in ended]}")
    await bench.wait(jobs=[job])
    await host.wait_idle()
    run.status = job.record.status

    # Take the descriptor beat and the Q read from the bus log
    address = host.rings[setup.queue] + DESCRIPTOR_BYTES * job.index
    reads = [txn for txn in control_reads(env, address, address + DESCRIPTOR_BYTES, base) if txn.first_cycle is not None]
    if reads:
        run.descriptor = reads[0].first_cycle + 1 - base
    queries = control_reads(env, descriptor.q_addr, descriptor.q_addr + 2 * rows * old.head_dim, base)
    if queries:
        run.query = queries[0].valid_cycle + 1 - base

    # A stale job reads no Q and writes nothing
    if run.status == Status.STALE_SLOT:
        if queries:
            run.problems.append(f"stale, but read its Q ({queries[0]})")
        writes = [txn for txn in env.mem.w.transactions(descriptor.out_addr, descriptor.out_addr + 2 * rows * old.head_dim, ids={OUTPUT_WRITE_ID}) if txn.issue_cycle >= base]
        writes += [txn for txn in env.mem.w.transactions(descriptor.lse_addr, descriptor.lse_addr + 4 * rows, ids={OUTPUT_WRITE_ID}) if txn.issue_cycle >= base]
        if writes:
            run.problems.append(f"stale, but wrote its output or LSE ({writes[0]})")
    elif run.status == Status.SUCCESS and not queries:
        run.problems.append("succeeded without a Q read in the bus log")

    # Compare with the model at the old configuration
    try:
        bench.check()
    except AssertionError as error:
        run.problems.append(f"model comparison: {str(error).splitlines()[0]}")
    generation = await env.apb.read(slot_register(COMMIT_SLOT, SLOT_GENERATION))
    if generation != host.generations[COMMIT_SLOT]:
        run.problems.append(f"GENERATION reads {generation}, expected {host.generations[COMMIT_SLOT]}")
    print(
        f"{label}: doorbell at edge {run.doorbell}, descriptor beat taken at {run.descriptor}, Q ARVALID first sampled at {run.query}, {job.record.status_name.lower()}",
        flush=True,
    )
    return run


def run_problems(run, reference, dispatch):
    """Problems of one run against the reference run and the dispatch edge."""
    problems = [f"{run.setup.name}, commit at edge {run.commit}: {line}" for line in run.problems]
    where = f"{run.setup.name}, commit at edge {run.commit}"
    if run.doorbell != reference.doorbell or run.descriptor != reference.descriptor:
        problems.append(f"{where}: doorbell at {run.doorbell} and descriptor beat at {run.descriptor}, the reference run had {reference.doorbell} and {reference.descriptor}")
    if run.outcome == "?":
        problems.append(f"{where}: status {run.status}, expected success or stale slot")
    if run.outcome == "S" and run.query != reference.query:
        problems.append(f"{where}: Q ARVALID first sampled at edge {run.query}, at {reference.query} without a commit")
    if run.commit is not None:
        expected = "T" if run.commit < dispatch else "S"
        if run.outcome != expected:
            rule = "before" if expected == "T" else "at or after"
            problems.append(
                f"{where}: {'stale slot' if run.outcome == 'T' else Status(run.status).name.lower()}, but the commit ended {rule} the dispatch edge {dispatch}"
                f" (Q ARVALID first sampled at {reference.query} minus DISPATCH_TO_Q {reference.query - dispatch})"
            )
    return problems


def boundary(runs):
    """First commit edge that leaves the job on the old generation, when every earlier one made it stale."""
    pattern = "".join(run.outcome for run in runs)
    first = pattern.find("S")
    if first <= 0 or pattern[:first] != "T" * first or pattern[first:] != "S" * (len(pattern) - first):
        return None
    return runs[first].commit


@cocotb.test()
async def commit_edge(dut):
    env = await TopEnv(dut, read_config=ReadPortConfig(latency=FIRST.latency), write_config=WritePortConfig()).start()
    watch = EdgeWatch(env)
    problems = []

    # Find the Q read without a commit
    reference = await dispatch_run(env, watch, FIRST)
    problems += reference.problems
    if reference.status != Status.SUCCESS or reference.query is None or reference.descriptor is None:
        raise AssertionError(f"reference run: status {reference.status}, Q at {reference.query}, descriptor at {reference.descriptor}: {reference.problems}")
    dispatch = reference.query - DISPATCH_TO_Q

    # Sweep the commit over the dispatch edge
    edges = range(dispatch - SPAN, dispatch + SPAN + 1)
    print(f"commit edge: Q ARVALID first sampled at edge {reference.query} after reset, sweeping the commit over edges {edges.start} to {edges.stop - 1}", flush=True)
    runs = []
    for edge in edges:
        run = await dispatch_run(env, watch, FIRST, edge)
        problems += run_problems(run, reference, dispatch)
        runs.append(run)
    pattern = " ".join(f"{run.commit - reference.query:+d}:{run.outcome}" for run in runs)
    print(f"commit edge: commit edge minus Q edge and outcome (S old configuration, T stale): {pattern}", flush=True)
    found = boundary(runs)
    if found is None:
        problems.append(f"no single commit edge splits the stale runs from the old-configuration runs: {pattern}")
    else:
        print(f"commit edge: the dispatch edge is {found}, {reference.query - found} cycles before the edge that first samples the Q read", flush=True)

    # Check the number on a second dispatch under another latency, ring and history
    second = await dispatch_run(env, watch, SECOND)
    problems += [f"{SECOND.name}, no commit: {line}" for line in second.problems]
    if second.status != Status.SUCCESS or second.query is None:
        problems.append(f"{SECOND.name}, no commit: status {second.status}, Q at {second.query}")
    else:
        edge = second.query - DISPATCH_TO_Q
        for commit in (edge - 1, edge):
            run = await dispatch_run(env, watch, SECOND, commit)
            problems += run_problems(run, second, edge)
        print(f"commit edge: {SECOND.name} had its Q ARVALID first sampled at edge {second.query}, bracketed at edges {edge - 1} and {edge}", flush=True)

    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


PAUSE_SPAN = 2
RELEASE_EDGES = 400


@dataclass
class PauseRun:
    label: str
    doorbell: int = 0
    query: int | None = None
    problems: list = field(default_factory=list)


async def pause_run(env, watch, setup, label, paused=False, writes=()):
    """One run from reset: the warm-up job, then one job announced at a fixed edge, with (value, edge) CTRL writes of its ring ending at edges after reset."""
    run = PauseRun(label)
    base, bench, seq, rng = await warm_engine(env, setup)
    host = bench.host
    config = host.slots[WARM_SLOT]
    descriptor = bench.attention(seq, WARM_SLOT, rng, qtok=setup.qtok, start=0, end=setup.tokens)
    rows = config.group * setup.qtok
    ctrl = ring_register(setup.queue, RING_CTRL)
    if paused:
        await host.set_ring_control(setup.queue, RING_CTRL_PAUSE)

    # Ring the doorbell at a fixed edge after reset, then drive the CTRL writes on the pins
    if env.cycle >= base + setup.doorbell - 6:
        raise AssertionError(f"{label}: set-up ran until cycle {env.cycle - base} after reset, past the doorbell at {setup.doorbell}")
    await wait_edge(env, base + setup.doorbell - 4)
    job = await bench.submit(setup.queue, descriptor, label=label)
    run.doorbell = watch.write_edges(ring_register(setup.queue, RING_TAIL), base)[-1] - base
    since = env.cycle
    await writes_at(env, [(ctrl, value, base + edge) for value, edge in writes])
    ended = [edge - base for edge in watch.write_edges(ctrl, since)]
    if ended != [edge for _, edge in writes]:
        run.problems.append(f"CTRL writes meant to end at edges {[edge for _, edge in writes]} ended at {ended}")
    await bench.wait(jobs=[job])
    await host.wait_idle()

    # Take the Q read from the bus log and compare with the model
    queries = control_reads(env, descriptor.q_addr, descriptor.q_addr + 2 * rows * config.head_dim, base)
    if queries:
        run.query = queries[0].valid_cycle + 1 - base
    if job.record.status != Status.SUCCESS:
        run.problems.append(f"status {job.record.status_name.lower()}")
    try:
        bench.check()
    except AssertionError as error:
        run.problems.append(f"model comparison: {str(error).splitlines()[0]}")
    print(f"pause edge: {label}: doorbell at edge {run.doorbell}, Q ARVALID first sampled at {run.query}", flush=True)
    return run


def pause_problems(run, reference, expected):
    problems = [f"{run.label}: {line}" for line in run.problems]
    if run.doorbell != reference.doorbell:
        problems.append(f"{run.label}: doorbell at edge {run.doorbell}, the reference run had {reference.doorbell}")
    if run.query != expected:
        problems.append(f"{run.label}: Q ARVALID first sampled at edge {run.query}, expected {expected} (dispatch at {expected - DISPATCH_TO_Q})")
    return problems


@cocotb.test()
async def pause_write_edge(dut):
    env = await TopEnv(dut, read_config=ReadPortConfig(latency=FIRST.latency), write_config=WritePortConfig()).start()
    watch = EdgeWatch(env)

    # Find the dispatch edge without a CTRL write
    reference = await pause_run(env, watch, FIRST, "no CTRL write")
    problems = pause_problems(reference, reference, reference.query)
    if reference.query is None:
        raise AssertionError(f"reference run without a Q read: {reference.problems}")
    dispatch = reference.query - DISPATCH_TO_Q
    print(f"pause edge: Q ARVALID first sampled at edge {reference.query} after reset, so the dispatch edge is {dispatch}", flush=True)

    # Set PAUSE at edges around the dispatch edge and clear it well after
    pattern = []
    for edge in range(dispatch - PAUSE_SPAN, dispatch + PAUSE_SPAN + 1):
        release = edge + RELEASE_EDGES
        run = await pause_run(env, watch, FIRST, f"PAUSE set at edge {edge}, cleared at {release}", writes=[(RING_CTRL_PAUSE, edge), (0, release)])
        expected = release + DISPATCH_TO_Q if edge <= dispatch else reference.query
        problems += pause_problems(run, reference, expected)
        held = run.query is not None and run.query > release
        pattern.append(f"{edge - dispatch:+d}:{'held' if held else 'ran'}")
    print(f"pause edge: PAUSE write edge minus dispatch edge and the job (ran, or held until PAUSE was cleared): {' '.join(pattern)}", flush=True)

    # Clear PAUSE, set before the doorbell, at edges around the dispatch edge
    pattern = []
    for edge in range(dispatch - PAUSE_SPAN, dispatch + PAUSE_SPAN + 2):
        run = await pause_run(env, watch, FIRST, f"PAUSE cleared at edge {edge}", paused=True, writes=[(0, edge)])
        problems += pause_problems(run, reference, max(edge, dispatch) + DISPATCH_TO_Q)
        if run.query is not None:
            pattern.append(f"{edge - dispatch:+d}:{run.query - DISPATCH_TO_Q - dispatch:+d}")
    print(f"pause edge: clearing write edge minus dispatch edge and the dispatch edge found, also minus the reference: {' '.join(pattern)}", flush=True)

    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


ABORT_WINDOW = 16
ABORT_RING = 0
ABORT_DOORBELL = 2000
ABORT_OFFSETS = tuple(range(-2, ABORT_WINDOW + 2))
ABORT_READS = ReadPortConfig(latency=100)


async def abort_run(env, watch, offset=None, last=None):
    """One run from reset: a single attention job, aborted by a CTRL write that ends offset edges after the edge of its last write response."""
    await env.reset()
    base = env.cycle
    env.memory.pages.clear()
    env.mem.failed_writes.clear()
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    bench = Bench(env, name="abort", frame_shift=frame_shift_for([config]))
    host = bench.host
    await bench.setup()
    await bench.program_slot(0, config)
    rng = np.random.default_rng(65)
    seq = host.new_sequence(90, config)
    host.fill_random(seq, 48, rng)
    descriptor = bench.attention(seq, 0, rng, qtok=4)
    rows = config.group * 4
    problems = []

    # Ring the doorbell at a fixed edge after reset, and abort at a fixed edge if asked
    if env.cycle >= base + ABORT_DOORBELL - 6:
        raise AssertionError(f"abort run: set-up ran until cycle {env.cycle - base} after reset, past the doorbell at {ABORT_DOORBELL}")
    await wait_edge(env, base + ABORT_DOORBELL - 4)
    label = "no abort" if offset is None else f"abort {offset:+d} edges from the last write response"
    job = await bench.submit(ABORT_RING, descriptor, label=label)
    if offset is not None:
        job.allowed = {Status.ABORTED}
        address = ring_register(ABORT_RING, RING_CTRL)
        await write_at(env, address, RING_CTRL_ABORT, base + last + offset)
        ended = watch.write_edges(address, base)
        if ended != [base + last + offset]:
            problems.append(f"abort meant to end at edge {last + offset} ended at edges {[edge - base for edge in ended]}")
    await bench.wait(jobs=[job])
    await host.wait_idle()

    # Take the edge of the last output or LSE response from the bus log
    writes = env.mem.w.transactions(descriptor.out_addr, descriptor.out_addr + 2 * rows * config.head_dim, ids={OUTPUT_WRITE_ID})
    writes += env.mem.w.transactions(descriptor.lse_addr, descriptor.lse_addr + 4 * rows, ids={OUTPUT_WRITE_ID})
    writes = [txn for txn in writes if txn.issue_cycle >= base]
    if not writes or any(txn.done_cycle is None for txn in writes):
        problems.append(f"{label}: {len(writes)} output writes, some without a response")
        response = None
    else:
        response = max(txn.done_cycle for txn in writes) + 1 - base
    status = await host.ring_status(ABORT_RING)
    if not status & RING_STATUS_EMPTY:
        problems.append(f"{label}: ring {ABORT_RING} STATUS 0x{status:x} once the job completed")
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"{label}: model comparison: {str(error).splitlines()[0]}")
    print(f"abort edge: {label}: {len(writes)} output writes, last response at edge {response}, {job.record.status_name.lower()}", flush=True)
    return job.record.status, response, problems


@cocotb.test()
async def abort_edge_after_last_response(dut):
    env = await TopEnv(dut, read_config=ABORT_READS, write_config=WritePortConfig()).start()
    watch = EdgeWatch(env)

    # Find the edge of the last write response without an abort
    status, last, problems = await abort_run(env, watch)
    if status != Status.SUCCESS or last is None:
        raise AssertionError(f"reference run: status {status}, last response at edge {last}: {problems}")

    # Abort around the response and around the end of the window
    outcomes = []
    for offset in ABORT_OFFSETS:
        status, response, found = await abort_run(env, watch, offset, last)
        problems += found
        if response != last:
            problems.append(f"abort {offset:+d}: last response at edge {response}, the reference run had {last}")
        if offset < 0:
            wanted = {Status.ABORTED}
        elif offset < ABORT_WINDOW:
            wanted = {Status.ABORTED, Status.SUCCESS}
        else:
            wanted = {Status.SUCCESS}
        if status not in wanted:
            names = " or ".join(Status(code).name.lower() for code in sorted(wanted))
            problems.append(f"abort ending {offset:+d} edges from the last write response: {Status(status).name.lower()}, expected {names}")
        outcomes.append(f"{offset:+d}:{'A' if status == Status.ABORTED else 'S' if status == Status.SUCCESS else '?'}")
    print(f"abort edge: abort edge minus last response edge and outcome (A aborted, S success): {' '.join(outcomes)}", flush=True)

    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


def masked_tokens(config, qtok, start, end, qpos0):
    """Query tokens that see no token of the range under the slot's causal limit and window."""
    masked = []
    for token in range(qtok):
        position = qpos0 + token
        first = start if not config.window else max(start, position - config.window + 1)
        last = end if not config.causal else min(end, position + 1)
        if first >= last:
            masked.append(token)
    return masked


def query_bits(rng, config, qtok, masked):
    """Gaussian Q rows, with NaN and infinity patterns in the rows of masked query tokens."""
    rows = config.group * qtok
    bits = to_bf16_bits(rng.standard_normal((rows, config.head_dim)))
    for token in masked:
        for head in range(config.group):
            row = token * config.group + head
            bits[row] = np.resize(np.roll(POISON, row), config.head_dim)
    return bits


def query_line_problems(bench, job, rows, head_dim, validated):
    """Reads of the Q area against the lines of rows 0 to R - 1, or against none for a rejected job."""
    start = job.descriptor.q_addr
    area_end = start + 2 * MAX_ROWS * head_dim
    wanted = set()
    if validated:
        end = start + 2 * rows * head_dim
        wanted = set(range(start, (end + LINE_BYTES - 1) & ~(LINE_BYTES - 1), LINE_BYTES))
    problems = []
    seen = {}
    for port in (bench.env.mem.r0, bench.env.mem.r1):
        for txn in port.transactions(start, area_end):
            if port is not bench.env.mem.r0 or txn.id != CONTROL_READ_ID:
                problems.append(f"{job.label}: {txn} touches the Q area outside the control reads")
                continue
            for line in range(txn.addr & ~(LINE_BYTES - 1), txn.end_addr, LINE_BYTES):
                seen[line] = seen.get(line, 0) + 1
    missing = sorted(wanted - set(seen))
    extra = sorted(set(seen) - wanted)
    if missing:
        problems.append(f"{job.label}: {len(missing)} Q lines of rows 0 to {rows - 1} not read, first at +0x{missing[0] - start:x}")
    if extra:
        problems.append(f"{job.label}: {len(extra)} lines read outside the Q rows of the job, first at +0x{extra[0] - start:x}")
    repeated = sum(1 for count in seen.values() if count > 1)
    print(f"{job.label}: {len(seen)} of the {len(wanted)} Q lines read, {repeated} of them more than once", flush=True)
    return problems


def masked_row_problems(bench, job, rows, head_dim, masked_rows):
    """Fully masked rows hold +0 outputs and an LSE of minus infinity."""
    out, lse = bench.host.job_outputs(job.descriptor, rows, head_dim)
    problems = []
    for row in masked_rows:
        if out[row].any():
            problems.append(f"{job.label}: masked row {row} holds non-zero outputs")
        if f32_bits(float(lse[row])) != LSE_MINUS_INFINITY:
            problems.append(f"{job.label}: masked row {row} has LSE 0x{f32_bits(float(lse[row])):08x}")
    return problems


@cocotb.test()
async def query_reads_of_masked_rows(dut):
    env = await TopEnv(dut).start()
    head_dim = head_dim_for_build(128)
    configs = {
        0: SlotConfig(head_dim=head_dim, group=4, page=16, causal=True),
        1: SlotConfig(head_dim=head_dim, group=2, page=32, window=6, softmax_scale=0.2),
        2: SlotConfig(head_dim=head_dim, group=8, page=16),
    }
    bench = Bench(env, frame_shift=frame_shift_for(list(configs.values())))
    host = bench.host
    await bench.setup()
    for slot, config in configs.items():
        await bench.program_slot(slot, config)
    rng = np.random.default_rng(62)
    sequences = {}
    for slot, tokens in ((0, 100), (1, 40), (2, 64)):
        sequences[slot] = host.new_sequence(70 + slot, configs[slot])
        host.fill_random(sequences[slot], tokens, rng)

    # Jobs that pass validation, with poison in the Q rows of fully masked tokens and past row R - 1
    shapes = [
        ("causal, every query token before start", 0, 4, 60, 100, 50),
        ("window, every query token past the window", 1, 3, 0, 20, 40),
        ("causal, four of eight query tokens before start", 0, 8, 60, 100, 56),
        ("window, two of four query tokens past the window", 1, 4, 0, 30, 33),
        ("empty range of 64 rows", 2, 8, 40, 40, 40),
        ("causal, 64 rows and none masked", 0, 16, 0, 100, 84),
    ]
    checked = []
    for label, slot, qtok, start, end, qpos0 in shapes:
        config = configs[slot]
        masked = masked_tokens(config, qtok, start, end, qpos0)
        descriptor = host.attention_job(sequences[slot], slot, query_bits(rng, config, qtok, masked), start, end, qpos0)
        rows = config.group * qtok
        host.write_bf16(descriptor.q_addr + 2 * rows * config.head_dim, np.resize(POISON, (MAX_ROWS - rows) * config.head_dim))
        job = await bench.submit(slot % 2, descriptor, label=label)
        bench.expect_status(job, Status.SUCCESS)
        masked_rows = [token * config.group + head for token in masked for head in range(config.group)]
        model_rows = [int(row) for row in np.flatnonzero(job.result.masked)]
        if model_rows != masked_rows:
            raise AssertionError(f"{label}: the model masks rows {model_rows}, the test means {masked_rows}")
        checked.append((job, rows, config.head_dim, True, masked_rows))
    print(f"Q reads: {len(checked)} jobs announced, {sum(len(item[4]) for item in checked)} fully masked rows poisoned", flush=True)

    # Jobs rejected at validation
    config = configs[0]
    bad = host.attention_job(sequences[0], 0, query_bits(rng, config, 2, []), 80, 70, 70)
    job = await bench.submit(2, bad, label="start above end")
    bench.expect_status(job, Status.BAD_DESCRIPTOR)
    checked.append((job, 2 * config.group, config.head_dim, False, []))
    config = configs[1]
    stale = host.attention_job(sequences[1], 1, query_bits(rng, config, 2, []), 0, 40, 38, generation=host.generations[1] + 1)
    job = await bench.submit(3, stale, label="generation ahead of the slot")
    bench.expect_status(job, Status.STALE_SLOT)
    checked.append((job, 2 * config.group, config.head_dim, False, []))

    await bench.wait()
    await host.wait_idle()

    # Hold ARREADY of port 0 behind one burst and delay the Q data, so that an empty-range job can finish before its Q load
    config = configs[2]
    descriptor = host.attention_job(sequences[2], 2, query_bits(rng, config, 8, range(8)), 20, 20, 20)
    limit = env.mem.r0.config.max_outstanding
    env.mem.r0.config.max_outstanding = 1
    delay = env.mem.add_delay(descriptor.q_addr, 2 * MAX_ROWS * config.head_dim, Q_DELAY, port="r0")
    job = await bench.submit(0, descriptor, label="empty range of 64 rows behind a held ARREADY")
    bench.expect_status(job, Status.SUCCESS)
    checked.append((job, 8 * config.group, config.head_dim, True, list(range(8 * config.group))))
    await bench.wait(jobs=[job])
    await host.wait_idle()
    while env.mem.busy():
        await env.cycles(16)
    env.mem.r0.config.max_outstanding = limit
    env.mem.delays.remove(delay)
    reads = control_reads(env, descriptor.q_addr, descriptor.q_addr + 2 * MAX_ROWS * config.head_dim, 0)
    last = max((txn.issue_cycle for txn in reads), default=None)
    print(f"Q reads: {job.label} has its record written at cycle {record_write(bench, job).issue_cycle}, {len(reads)} Q reads, the last at cycle {last}", flush=True)
    problems = []
    for job, rows, head_dim, validated, masked_rows in checked:
        problems += query_line_problems(bench, job, rows, head_dim, validated)
        if validated and job.record.status == Status.SUCCESS:
            problems += masked_row_problems(bench, job, rows, head_dim, masked_rows)
    try:
        bench.check()
    except AssertionError as error:
        problems.append(f"model comparison: {str(error).splitlines()[0]}")
    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


class RingView:
    """HEAD and STATUS of one ring read over APB, checked against the index a step must leave."""

    def __init__(self, bench, queue, problems):
        self.bench = bench
        self.env = bench.env
        self.queue = queue
        self.problems = problems

    async def expect(self, step, index, empty):
        host = self.bench.host
        head = await self.env.apb.read(ring_register(self.queue, RING_HEAD)) & 0xFFFF
        status = await host.ring_status(self.queue)
        print(f"HEAD: {step}: ring {self.queue} HEAD {head}, STATUS 0x{status:x} at cycle {self.env.cycle}", flush=True)
        size = host.ring_size[self.queue]
        if head != index % size:
            self.problems.append(f"{step}: ring {self.queue} HEAD reads {head}, expected {index % size}")
        if bool(status & RING_STATUS_EMPTY) != empty:
            self.problems.append(f"{step}: ring {self.queue} STATUS 0x{status:x}, expected EMPTY {int(empty)}")
        return head


def q_reads(env, job):
    start = job.descriptor.q_addr
    return [txn for txn in env.mem.r0.transactions(start, start + LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= job.submitted]


def slot_reads(env, address, since):
    return [txn for txn in env.mem.r0.transactions(address, address + DESCRIPTOR_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= since]


@cocotb.test()
async def head_at_each_step(dut):
    env, bench = await start_bench(dut)
    host = bench.host
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(63)
    seq = host.new_sequence(80, config)
    host.fill_random(seq, 48, rng)
    problems = []
    queue = HEAD_RING
    view = RingView(bench, queue, problems)
    holding = {"descriptor": True, "outputs": True}

    def not_started(job, step):
        if q_reads(env, job) or job.record is not None:
            problems.append(f"{step}: {job.label} {'completed' if job.record is not None else 'read its Q'}")

    # Start a job that appends to the sequence, with its append responses held
    env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
    appender = await bench.submit(APPEND_RING, bench.appending(seq, 0, rng, 2, qtok=2), label="job appending to the sequence")
    await poll_until(bench, lambda: q_reads(env, appender), what="the appender's Q read")

    # Announce the subject on a paused ring with its descriptor read held
    await host.set_ring_control(queue, RING_CTRL_PAUSE)
    address = host.rings[queue] + DESCRIPTOR_BYTES * host.tails[queue]
    held = env.mem.add_delay(address, DESCRIPTOR_BYTES, 0, write=False, port="r0", hold=lambda cycle: holding["descriptor"])
    descriptor = bench.attention(seq, 0, rng, qtok=2)
    rows = config.group * 2
    outputs = [
        env.mem.add_delay(descriptor.out_addr, 2 * rows * config.head_dim, 0, read=False, port="w", hold=lambda cycle: holding["outputs"]),
        env.mem.add_delay(descriptor.lse_addr, 4 * rows, 0, read=False, port="w", hold=lambda cycle: holding["outputs"]),
    ]
    subject = await bench.submit(queue, descriptor, label="subject")
    index = subject.index
    await poll_until(bench, lambda: slot_reads(env, address, subject.submitted), what="the subject's descriptor read")
    await env.cycles(SETTLE_CYCLES)
    if any(txn.first_cycle is not None for txn in slot_reads(env, address, subject.submitted)):
        problems.append("the subject's descriptor data returned while held")
    await view.expect("announced, descriptor read held", index, False)

    # Let the read return while the ring stays paused
    holding["descriptor"] = False
    env.mem.delays.remove(held)
    await poll_until(bench, lambda: any(txn.done_cycle is not None for txn in slot_reads(env, address, subject.submitted)), what="the subject's descriptor data")
    await env.cycles(SETTLE_CYCLES)
    not_started(subject, "read ahead on a paused ring")
    await view.expect("read ahead on a paused ring", index, False)

    # Clear PAUSE, so that the subject heads the ring and waits only for the append responses
    await host.set_ring_control(queue, 0)
    await env.cycles(HOLD_CYCLES)
    not_started(subject, "offered behind the appender")
    if appender.record is not None:
        problems.append(f"{appender.label} completed with its append responses held")
    await view.expect("offered, held by the appender's append writes", index, False)

    # Release the append responses and keep the subject's output responses held
    env.mem.release_writes()
    await poll_until(bench, lambda: q_reads(env, subject), what="the subject's Q read")
    await poll_until(bench, lambda: bench.writes_of(descriptor.out_addr, 2 * rows * config.head_dim, ids={OUTPUT_WRITE_ID}), what="the subject's first output write")
    await host.collect()
    bench.sync()
    if subject.record is not None:
        problems.append(f"{subject.label} completed with its output responses held")
    await view.expect("dispatched, output responses held", index + 1, True)

    # Complete the subject
    holding["outputs"] = False
    for delay in outputs:
        env.mem.delays.remove(delay)
    await bench.wait(jobs=[subject, appender])
    await view.expect("completed", index + 1, True)

    # A rejected descriptor waits at HEAD while the ring is paused, then completes without dispatch
    await host.set_ring_control(queue, RING_CTRL_PAUSE)
    rejected = await bench.submit(queue, host.attention_job(seq, 0, bench.query(rng, 0, 1), 30, 20, 20), label="descriptor with start above end")
    bench.expect_status(rejected, Status.BAD_DESCRIPTOR)
    await env.cycles(SETTLE_CYCLES)
    await host.collect()
    bench.sync()
    not_started(rejected, "rejected descriptor on a paused ring")
    await view.expect("rejected descriptor read ahead on a paused ring", index + 1, False)
    await host.set_ring_control(queue, 0)
    await bench.wait(jobs=[rejected])
    if q_reads(env, rejected):
        problems.append(f"{rejected.label} read its Q")
    await view.expect("rejected descriptor completed", index + 2, True)

    final_check(bench, problems, "HEAD at each step")
    await env.finish()


class DrainRound:
    """One pair of CTRL writes on the drain ring, placed on the pins at set edges."""

    def __init__(self, env, bench, seq, rng, problems):
        self.env = env
        self.watch = EdgeWatch(env)
        self.bench = bench
        self.host = bench.host
        self.seq = seq
        self.rng = rng
        self.problems = problems
        self.queue = DRAIN_RING
        self.bit = 1 << (IRQ_DRAINED_SHIFT + DRAIN_RING)

    async def drained(self):
        status = await self.env.apb.read(REG_IRQ_STATUS)
        return bool((status | self.host.irq_seen) & self.bit)

    async def view(self):
        head = await self.env.apb.read(ring_register(self.queue, RING_HEAD)) & 0xFFFF
        status = await self.host.ring_status(self.queue)
        control = await self.env.apb.read(ring_register(self.queue, RING_CTRL))
        return head, status, control

    def job(self, name, number):
        descriptor = self.bench.attention(self.seq, 0, self.rng, qtok=1)
        return self.bench.place(self.queue, descriptor, label=f"{name}: job {number}")

    async def run(self, name, start, jobs, writes):
        """start is 'read ahead' (jobs read on a paused ring) or 'announced' (doorbell on the pins 3 edges before the writes)."""
        env, bench, host, queue = self.env, self.bench, self.host, self.queue
        ctrl = ring_register(queue, RING_CTRL)
        problems = []
        await host.refresh_head(queue)
        await host.set_ring_control(queue, RING_CTRL_PAUSE if start == "read ahead" else 0)
        await env.apb.write(REG_IRQ_STATUS, self.bit)
        host.irq_seen &= ~self.bit
        placed = [self.job(name, number) for number in range(jobs)]
        first = env.cycle + 8
        pins = []
        if start == "read ahead":
            if placed:
                await host.doorbell(queue)
                await env.cycles(SETTLE_CYCLES)
            first = env.cycle + 8
        else:
            pins.append((ring_register(queue, RING_TAIL), host.tails[queue], first))
            first += APB_CYCLES
        for offset, value in writes:
            pins.append((ctrl, value, first + offset))
        since = env.cycle
        await writes_at(env, pins)
        paused = bool(writes[-1][1] & RING_CTRL_PAUSE)
        ended = self.watch.write_edges(ctrl, since)
        if ended != [edge for address, _, edge in pins if address == ctrl]:
            problems.append(f"CTRL writes meant to end at edges {[edge - first for address, _, edge in pins if address == ctrl]} ended at {[edge - first for edge in ended]}")

        # Announce one job beyond the recorded tail
        beyond = await bench.submit(queue, self.bench.attention(self.seq, 0, self.rng, qtok=1), label=f"{name}: job beyond the drain")
        head, status, control = await self.view()
        taken = [job for job in placed if (job.index - head) % host.ring_size[queue] >= (host.tails[queue] - head) % host.ring_size[queue]]
        print(f"drain: {name}: writes end at edges {[edge - first for _, _, edge in pins]} from the first CTRL write, {len(taken)} of {len(placed)} jobs dispatched, STATUS 0x{status:x}", flush=True)

        if paused:
            # Wait for the dispatched jobs, then hold a while longer with PAUSE set
            await service_until(bench, lambda: all(job.record is not None for job in taken), what=f"{name}: the jobs dispatched before PAUSE")
            await env.cycles(HOLD_CYCLES)
            await host.collect()
            bench.sync()
            early = await self.drained()
            later, status, control = await self.view()
            if early and not placed and writes[0][1] == RING_CTRL_DRAIN:
                print(f"drain: {name}: the empty drain ended before PAUSE was written", flush=True)
            else:
                if early:
                    problems.append(f"DRAINED[{queue}] raised while PAUSE was set")
                if status & (RING_STATUS_PAUSED | RING_STATUS_DRAINING) != RING_STATUS_PAUSED | RING_STATUS_DRAINING:
                    problems.append(f"STATUS 0x{status:x} with PAUSE set and the drain pending")
                if later != head:
                    problems.append(f"HEAD moved from {head} to {later} while PAUSE was set")
                for job in placed + [beyond]:
                    if job not in taken and (q_reads(env, job) or job.record is not None):
                        problems.append(f"{job.label} {'completed' if job.record is not None else 'read its Q'} while PAUSE was set")
                await host.set_ring_control(queue, 0)

        # The drain ends with every job up to the recorded tail completed, and sets PAUSE
        deadline = env.cycle + 200_000
        while not await self.drained():
            assert env.cycle < deadline, f"{name}: DRAINED[{queue}] not raised"
            await env.cycles(32)
        await host.collect()
        bench.sync()
        for job in placed:
            if job.record is None:
                problems.append(f"{job.label} had no record when DRAINED[{queue}] was raised")
        await env.cycles(SETTLE_CYCLES)
        await host.collect()
        bench.sync()
        head, status, control = await self.view()
        if status & RING_STATUS_DRAINING or not status & RING_STATUS_PAUSED or control & 0x7 != RING_CTRL_PAUSE:
            problems.append(f"STATUS 0x{status:x} and CTRL 0x{control:x} after the drain")
        if q_reads(env, beyond) or beyond.record is not None:
            problems.append(f"{beyond.label} started before PAUSE was cleared after the drain")

        # Resume
        await env.apb.write(REG_IRQ_STATUS, self.bit)
        host.irq_seen &= ~self.bit
        await host.set_ring_control(queue, 0)
        await bench.wait(jobs=[beyond])
        print(f"drain: {name}: {'passed' if not problems else f'{len(problems)} problems'}", flush=True)
        self.problems += [f"{name}: {line}" for line in problems]


@cocotb.test()
async def pause_and_drain_edges(dut):
    env, bench = await start_bench(dut)
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(64)
    seq = bench.host.new_sequence(81, config)
    bench.host.fill_random(seq, 32, rng)
    problems = []
    drain = DrainRound(env, bench, seq, rng, problems)
    both = RING_CTRL_PAUSE | RING_CTRL_DRAIN

    # One write, then each order at several gaps, on a ring with one job read ahead, one just announced, or none
    await drain.run("PAUSE and DRAIN in one write, read ahead", "read ahead", 1, [(0, both)])
    await drain.run("PAUSE and DRAIN in one write, just announced", "announced", 2, [(0, both)])
    await drain.run("PAUSE and DRAIN in one write, empty ring", "read ahead", 0, [(0, both)])
    for gap in WRITE_GAPS:
        await drain.run(f"DRAIN then PAUSE {gap} cycles apart, read ahead", "read ahead", 1, [(0, RING_CTRL_DRAIN), (gap, RING_CTRL_PAUSE)])
        await drain.run(f"DRAIN then PAUSE {gap} cycles apart, just announced", "announced", 2, [(0, RING_CTRL_DRAIN), (gap, RING_CTRL_PAUSE)])
        await drain.run(f"DRAIN then PAUSE {gap} cycles apart, empty ring", "announced", 0, [(0, RING_CTRL_DRAIN), (gap, RING_CTRL_PAUSE)])
        await drain.run(f"PAUSE then DRAIN {gap} cycles apart, just announced", "announced", 2, [(0, RING_CTRL_PAUSE), (gap, both)])
        await drain.run(f"PAUSE then DRAIN {gap} cycles apart, empty ring", "announced", 0, [(0, RING_CTRL_PAUSE), (gap, both)])

    final_check(bench, problems, "PAUSE and DRAIN at set edges")
    await env.finish()


DRAIN_DOORBELL = 900
DRAIN_READS = ReadPortConfig(latency=120)
CLEAR_OFFSETS = range(-2, 5)
REGISTER_CYCLE = 3

# A read that ends at edge R returns the registers of one of its two access-phase cycles, that is the state
# left by edge R - 2 or by edge R - 1. The specification does not say which, so the case takes that lag
# from IRQ_STATUS against the irq pin, which rises at the edge that raises DRAINED, and requires the same
# lag of RING_CTRL and RING_STATUS.
READ_WINDOW = range(-4, 6)
READ_LAGS = (1, 2)


@dataclass
class DrainRun:
    label: str
    end: int | None = None
    data: list = field(default_factory=list)
    status: int = 0
    control: int = 0
    problems: list = field(default_factory=list)


def drain_bits():
    """Bits that change at the end of a drain, each with its register and its value before the end."""
    status = ring_register(DRAIN_RING, RING_STATUS)
    control = ring_register(DRAIN_RING, RING_CTRL)
    return (
        ("RING_STATUS.DRAINING", status, RING_STATUS_DRAINING, 1),
        ("RING_STATUS.PAUSED", status, RING_STATUS_PAUSED, 0),
        ("RING_CTRL.DRAIN", control, RING_CTRL_DRAIN, 1),
        ("RING_CTRL.PAUSE", control, RING_CTRL_PAUSE, 0),
        ("IRQ_STATUS.DRAINED", REG_IRQ_STATUS, 1 << (IRQ_DRAINED_SHIFT + DRAIN_RING), 0),
    )


async def drain_run(env, watch, label, transfers=()):
    """One run from reset: a job announced and drained at fixed edges, with (address, value, edge) APB transfers ending at edges after reset."""
    run = DrainRun(label)
    await env.reset()
    base = env.cycle
    env.memory.pages.clear()
    env.mem.failed_writes.clear()
    config = SlotConfig(head_dim=head_dim_for_build(128), group=8, page=16)
    bench = Bench(env, name="drain end", frame_shift=frame_shift_for([config]))
    host = bench.host
    await bench.setup()
    await bench.program_slot(0, config)
    rng = np.random.default_rng(66)
    seq = host.new_sequence(92, config)
    host.fill_random(seq, 48, rng)
    job = bench.place(DRAIN_RING, bench.attention(seq, 0, rng, qtok=2), label=label)

    # Raise irq for DRAINED of the ring alone
    await env.apb.write(REG_IRQ_ENABLE, 1 << (IRQ_DRAINED_SHIFT + DRAIN_RING))

    # Announce the job and request the drain at fixed edges after reset
    if env.cycle >= base + DRAIN_DOORBELL - 6:
        raise AssertionError(f"{label}: set-up ran until cycle {env.cycle - base} after reset, past the doorbell at {DRAIN_DOORBELL}")
    ctrl = ring_register(DRAIN_RING, RING_CTRL)
    since = env.cycle
    request = [(ring_register(DRAIN_RING, RING_TAIL), host.tails[DRAIN_RING], DRAIN_DOORBELL), (ctrl, RING_CTRL_DRAIN, DRAIN_DOORBELL + 3)]
    await transfers_at(env, [(address, value, base + edge) for address, value, edge in request])
    run.data = await transfers_at(env, [(address, value, base + edge) for address, value, edge in transfers])
    wanted = [edge for address, value, edge in request + list(transfers) if address == ctrl and value is not None]
    ended = [edge - base for edge in watch.write_edges(ctrl, since)]
    if ended != wanted:
        run.problems.append(f"CTRL writes meant to end at edges {wanted} ended at {ended}")

    # Wait for irq, then read the ring once it has settled
    deadline = env.cycle + 100_000
    while not [edge for edge in watch.irq_rises if edge > since]:
        if env.cycle > deadline:
            raise AssertionError(f"{label}: irq not raised for DRAINED[{DRAIN_RING}] ({env.describe()})")
        await env.cycles(16)
    run.end = [edge for edge in watch.irq_rises if edge > since][0] - base
    await env.cycles(SETTLE_CYCLES)
    run.status = await host.ring_status(DRAIN_RING)
    run.control = await env.apb.read(ctrl)
    await bench.collect()
    if job.record is None:
        run.problems.append("no record after the drain")
    try:
        bench.check()
    except AssertionError as error:
        run.problems.append(f"model comparison: {str(error).splitlines()[0]}")
    print(f"drain end: {label}: irq raised at edge {run.end}, then STATUS 0x{run.status:x} and CTRL 0x{run.control:x}", flush=True)
    return run


def change_edge(values, before):
    """Offset in READ_WINDOW of the one read that first shows the bit changed, or None."""
    for index, value in enumerate(values):
        if value != before:
            return READ_WINDOW.start + index if all(later != before for later in values[index:]) and index > 0 else None
    return None


@cocotb.test()
async def drain_end_edges(dut):
    env = await TopEnv(dut, read_config=DRAIN_READS, write_config=WritePortConfig()).start()
    watch = EdgeWatch(env)
    problems = []

    # Find the drain end from the irq pin
    reference = await drain_run(env, watch, "reference drain")
    problems += [f"{reference.label}: {line}" for line in reference.problems]
    end = reference.end
    print(f"drain end: irq rises at edge {end} after reset", flush=True)

    def same_end(run):
        found = [f"{run.label}: {line}" for line in run.problems]
        if run.end != end:
            found.append(f"{run.label}: irq raised at edge {run.end}, the reference run had {end}")
        return found

    # Poll the three registers back to back, one edge later in each run, so that each is read at every end edge
    bits = drain_bits()
    registers = list(dict.fromkeys(address for _, address, _, _ in bits))
    period = REGISTER_CYCLE * len(registers)
    first = end + READ_WINDOW.start - 2 * period
    seen = {}
    for phase in range(period):
        edges = range(first + phase, end + READ_WINDOW.stop + period, REGISTER_CYCLE)
        reads = [(registers[number % len(registers)], None, edge) for number, edge in enumerate(edges)]
        run = await drain_run(env, watch, f"reads ending from edge {edges.start}", reads)
        problems += same_end(run)
        for (address, _, edge), value in zip(reads, run.data):
            seen[(address, edge - end)] = value

    # Require one change of each bit, all in the same read
    changes = {}
    for name, address, mask, before in bits:
        values = [int(bool(seen[(address, offset)] & mask)) if (address, offset) in seen else None for offset in READ_WINDOW]
        if None in values:
            problems.append(f"{name} not read at every end edge from {READ_WINDOW.start:+d} to {READ_WINDOW.stop - 1:+d}")
            continue
        changes[name] = change_edge(values, before)
        print(f"drain end: {name} read by transfers ending at {READ_WINDOW.start:+d} to {READ_WINDOW.stop - 1:+d} from the irq edge: {''.join(map(str, values))}", flush=True)
        if changes[name] is None:
            problems.append(f"{name} does not change exactly once from {before} in reads ending {READ_WINDOW.start:+d} to {READ_WINDOW.stop - 1:+d} from the irq edge: {values}")
    lag = changes.get("IRQ_STATUS.DRAINED")
    if lag not in READ_LAGS:
        problems.append(f"IRQ_STATUS.DRAINED first reads 1 in a read ending {lag} edges after irq rose, expected one of {READ_LAGS}")
    for name, edge in changes.items():
        if edge is not None and lag is not None and edge != lag:
            problems.append(f"{name} changes in reads ending {edge:+d} from the irq edge, IRQ_STATUS.DRAINED in reads ending {lag:+d}")

    # Clear PAUSE by writes ending around the drain end
    ctrl = ring_register(DRAIN_RING, RING_CTRL)
    pattern = []
    for offset in CLEAR_OFFSETS:
        run = await drain_run(env, watch, f"PAUSE cleared at {offset:+d} from the drain end", [(ctrl, 0, end + offset)])
        problems += same_end(run)
        paused = int(bool(run.control & RING_CTRL_PAUSE))
        expected = int(offset <= 1)
        pattern.append(f"{offset:+d}:{paused}")
        if paused != expected or bool(run.status & RING_STATUS_PAUSED) != bool(expected):
            problems.append(f"{run.label}: CTRL 0x{run.control:x} and STATUS 0x{run.status:x} after the drain, expected PAUSE {expected}")
        if run.status & RING_STATUS_DRAINING or run.control & RING_CTRL_DRAIN:
            problems.append(f"{run.label}: still draining, STATUS 0x{run.status:x} and CTRL 0x{run.control:x}")
    print(f"drain end: clearing write edge minus drain end and PAUSE after the drain: {' '.join(pattern)}", flush=True)

    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


TURN_READS = ReadPortConfig(latency=3)
TURN_WRITES = WritePortConfig(b_latency=3)
TURN_WEIGHTS = ((2, 1), (3, 1))
TURN_RINGS = ("A", "B")
TURN_JOBS = 4
TURN_SETTLE = 300
TURN_QUIET = 400
TURN_SEED = 67
TURN_SEQUENCE = 300
UNKNOWN_OPCODE = 0x3F

# Heads placed before A1 on ring 0, with the status each completes with
TURN_HEADS = {
    None: None,
    "unknown opcode": Status.BAD_DESCRIPTOR,
    "stale generation": Status.STALE_SLOT,
    "read error": Status.BUS_ERROR,
}


def turn_order(weights, rings):
    """Labels in dispatch order by weighted round-robin from ring 0, each ring keeping its turn for WEIGHT dispatches or until it runs out."""
    waiting = [list(labels) for labels in rings]
    order = []
    ring = 0
    while any(waiting):
        while not waiting[ring]:
            ring = (ring + 1) % len(waiting)
        for _ in range(weights[ring]):
            if not waiting[ring]:
                break
            order.append(waiting[ring].pop(0))
        ring = (ring + 1) % len(waiting)
    return order


def first_q_read(env, job, since):
    start = job.descriptor.q_addr
    reads = [txn for txn in env.mem.r0.transactions(start, start + LINE_BYTES, ids={CONTROL_READ_ID}) if txn.issue_cycle >= since]
    return min((txn.valid_cycle for txn in reads), default=None)


def ring_reads(env, host, queue, count, since):
    """Number of ring slots whose descriptor data has returned since the given cycle."""
    slots = set()
    base = host.rings[queue]
    for txn in env.mem.r0.transactions(base, base + DESCRIPTOR_BYTES * count, ids={CONTROL_READ_ID}):
        if txn.issue_cycle >= since and txn.done_cycle is not None:
            slots.update(range(max(txn.addr, base) // DESCRIPTOR_BYTES, min(txn.end_addr, base + DESCRIPTOR_BYTES * count) // DESCRIPTOR_BYTES))
    return len(slots)


async def place_head(bench, head, seq, rng):
    """Place the head of ring 0 without a doorbell, and return its job and any error range it needs."""
    host = bench.host
    if head == "unknown opcode":
        job = await bench.submit(0, raw_descriptor(UNKNOWN_OPCODE, host.take_tag()), label=head, doorbell=False)
        return job, None
    descriptor = bench.attention(seq, 0, rng)
    if head == "stale generation":
        descriptor.generation = (host.generations[0] + 1) & 0xFFFF
        return await bench.submit(0, descriptor, label=head, doorbell=False), None

    # Fail the descriptor read, so that the head completes with tag 0
    address = host.rings[0] + DESCRIPTOR_BYTES * host.tails[0]
    error = bench.env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, port="r0", ids={CONTROL_READ_ID})
    job = await bench.submit(0, descriptor, label=head, model=False, doorbell=False, record_tag=0)
    job.result = bench.engine.unreadable(0, job.index)
    return job, error


async def turn_run(env, weights, head):
    """One run from reset: ring 0 holds the head and A1 to A4, ring 1 holds B1 to B4, and both rings are released together."""
    what = f"weights {weights[0]} and {weights[1]}, " + (f"{head} at HEAD of ring 0" if head else "no head before A1")
    problems = []
    await env.reset()
    base = env.cycle
    env.memory.pages.clear()
    env.mem.failed_writes.clear()

    # Program the slot, the weights and PAUSE, then enable
    config = SlotConfig(head_dim=64, group=1, page=16)
    bench = Bench(env, name="turns", frame_shift=frame_shift_for([config]))
    host = bench.host
    await bench.setup(enable=False)
    await bench.program_slot(0, config)
    for queue, weight in enumerate(weights):
        await env.apb.write(ring_register(queue, RING_WEIGHT), weight)
        await host.set_ring_control(queue, RING_CTRL_PAUSE)
    await env.apb.write(REG_CTRL, CTRL_ENABLE)

    # Place the head and the single-page jobs, each on its own sequence
    rng = np.random.default_rng(TURN_SEED)
    sequences = []
    for number in range(1 + len(TURN_RINGS) * TURN_JOBS):
        seq = host.new_sequence(TURN_SEQUENCE + number, config)
        host.fill_random(seq, config.page, rng)
        sequences.append(seq)
    first, error = (None, None) if head is None else await place_head(bench, head, sequences.pop(), rng)
    if first is not None:
        bench.expect_status(first, TURN_HEADS[head])
    jobs = {}
    for queue, name in enumerate(TURN_RINGS):
        for number in range(1, TURN_JOBS + 1):
            job = await bench.submit(queue, bench.attention(sequences.pop(), 0, rng), label=f"{what}: {name}{number}", doorbell=False)
            bench.expect_status(job, Status.SUCCESS)
            jobs[f"{name}{number}"] = job

    # Announce both rings and let them read ahead while paused
    for queue in range(len(TURN_RINGS)):
        await host.doorbell(queue)
    await env.cycles(TURN_SETTLE)
    await bench.collect()
    ahead = [ring_reads(env, host, queue, host.tails[queue], base) for queue in range(len(TURN_RINGS))]
    early = first is not None and first.record is not None
    for name, job in jobs.items():
        if job.record is not None or first_q_read(env, job, base) is not None:
            problems.append(f"{what}: {name} started while its ring was paused")
    if early and head != "read error":
        problems.append(f"{what}: the {head} completed while its ring was paused")
    if ahead[0] < (2 if first is not None else 1) or ahead[1] < 1:
        problems.append(f"{what}: descriptors read ahead {ahead}, too few for a dispatchable head on each ring at the release")

    # Clear PAUSE on both rings with ENABLE clear, then set ENABLE
    await env.apb.write(REG_CTRL, 0)
    for queue in range(len(TURN_RINGS)):
        await host.set_ring_control(queue, 0)
    await env.apb.write(REG_CTRL, CTRL_ENABLE)
    await bench.wait()
    await host.wait_idle()
    await env.cycles(TURN_QUIET)
    await bench.collect()
    if error is not None:
        env.mem.remove_error(error)

    # Derive the order from the rule, with the head as one dispatch of ring 0. Only rejected heads are held
    # back by PAUSE, so a read-error head that completed before the release took no turn and is left out.
    rings = [[f"{name}{number}" for number in range(1, TURN_JOBS + 1)] for name in TURN_RINGS]
    if first is not None and not early:
        rings[0].insert(0, "X")
    expected = [name for name in turn_order(weights, rings) if name != "X"]
    reads = {name: first_q_read(env, job, base) for name, job in jobs.items()}
    missing = [name for name, cycle in reads.items() if cycle is None]
    if missing:
        problems.append(f"{what}: no Q read for {' '.join(missing)}")
    observed = sorted((name for name in jobs if reads[name] is not None), key=lambda name: reads[name])
    if observed != expected:
        problems.append(f"{what}: Q reads in the order {' '.join(observed)}, expected {' '.join(expected)}")

    # Check every status, and the head's record, which must be the first of the run
    for name, job in jobs.items():
        if job.record is not None and job.record.status != Status.SUCCESS:
            problems.append(f"{what}: {name} completed with {job.record.status_name.lower()}")
    if first is not None and first.record is not None:
        record = first.record
        tag = 0 if head == "read error" else first.tag
        if record.status != TURN_HEADS[head] or record.tag != tag:
            problems.append(f"{what}: head record with {record.status_name.lower()} and tag {record.tag}, expected {TURN_HEADS[head].name.lower()} and tag {tag}")
        position = next(number for number, item in enumerate(host.records) if item is record)
        if position:
            problems.append(f"{what}: the head's record is record {position + 1} of the run, expected the first")
        if head == "stale generation" and first_q_read(env, first, base) is not None:
            problems.append(f"{what}: the stale head read its Q")
    done = await env.apb.read(REG_JOBS_DONE)
    if done != len(bench.jobs):
        problems.append(f"{what}: JOBS_DONE reads {done} for {len(bench.jobs)} descriptors")

    # Compare every record and write with the model
    try:
        bench.check()
    except AssertionError as failure:
        problems.append(f"{what}: model comparison: {str(failure).splitlines()[0]}")
    outcome = "" if first is None or first.record is None else f", head {first.record.status_name.lower()}" + (" before the release" if early else "")
    print(f"turns: {what}: {ahead} descriptors read ahead, Q reads {' '.join(observed)}, expected {' '.join(expected)}{outcome}", flush=True)
    return problems


@cocotb.test()
async def turn_kept_after_rejected_head(dut):
    env = await TopEnv(dut, read_config=TURN_READS, write_config=TURN_WRITES).start()
    problems = []
    for weights in TURN_WEIGHTS:
        for head in TURN_HEADS:
            problems += await turn_run(env, weights, head)

    for line in problems:
        env.log.error("%s", line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_dispatch_rules(config, case):
    run_cocotb("test_dispatch_rules", config, testcase=case)
