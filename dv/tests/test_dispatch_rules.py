"""Dispatch edge and Q-row reads"""

from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import head_dim_for_build, record_write

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import CONTROL_READ_ID, OUTPUT_WRITE_ID, POISON, Bench, model_slot
from sk_tb.env import TopEnv
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    LINE_BYTES,
    MAX_ROWS,
    RING_TAIL,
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

# Cycles from a dispatch edge to the first edge that samples ARVALID high for the job's Q read on port 0,
# counted as the queue design counts it. The specification still gives it as TBD.
DISPATCH_TO_Q = 9

SPAN = 4
COMMIT_SLOT = 3
WARM_SLOT = 6
RUN_SEED = 61
LSE_MINUS_INFINITY = 0xFF800000
Q_DELAY = 1500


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
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            await ReadOnly()
            if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value):
                self.ends.append((cycle + 1, int(dut.apb_pwrite.value), int(dut.apb_paddr.value)))

    def write_edges(self, address, since):
        return [edge for edge, write, addr in self.ends if write and addr == address and edge > since]


async def wait_edge(env, edge):
    """Return just after the given edge, where inputs set now are sampled by the next one."""
    await RisingEdge(env.dut.clk)
    assert env.cycle <= edge, f"edge {edge} already passed at cycle {env.cycle}"
    while env.cycle < edge:
        await RisingEdge(env.dut.clk)


async def commit_at(env, slot, edge):
    """Drive a COMMIT write on the APB pins, so that its transfer ends at the given edge."""
    dut = env.dut
    await wait_edge(env, edge - 3)

    # Drive the setup phase, then the access phase
    dut.apb_paddr.value = slot_register(slot, SLOT_COMMIT)
    dut.apb_pwdata.value = 1
    dut.apb_pstrb.value = 0xF
    dut.apb_pwrite.value = 1
    dut.apb_pprot.value = 0
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    for _ in range(16):
        await ReadOnly()
        ready = int(dut.apb_pready.value)
        await RisingEdge(dut.clk)
        if ready:
            break

    # Release the bus as the APB master does
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = 0
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0


def slot_pair(head_dim):
    """The configuration the job names and the one committed under it, apart in group, page, masks and scale."""
    old = SlotConfig(head_dim=head_dim, group=4, page=16, softmax_scale=0.3)
    new = SlotConfig(head_dim=64, group=2, page=32, causal=True, window=7, softmax_scale=0.11)
    return old, new


def control_reads(env, start, end, since):
    return [txn for txn in env.mem.r0.transactions(start, end, ids={CONTROL_READ_ID}) if txn.issue_cycle >= since]


async def dispatch_run(env, watch, setup, commit=None):
    """One run from reset: a job that caches the block-table lines, then a job naming the old generation, with a COMMIT ending at edge commit after reset if given."""
    run = Run(setup, commit)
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

    # Cache the block-table lines with a job of another slot and ring, and wait until the engine is idle again
    await bench.program_slot(WARM_SLOT, old)
    seq = host.new_sequence(7, old)
    host.fill_random(seq, setup.tokens, rng)
    warm = await bench.submit(setup.warm_queue, bench.attention(seq, WARM_SLOT, rng, qtok=1), label="job that caches the block-table lines")
    await bench.wait(jobs=[warm])
    await host.wait_idle()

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
    """Problems of one run against the reference run and the dispatch edge, if known."""
    problems = [f"{run.setup.name}, commit at edge {run.commit}: {line}" for line in run.problems]
    where = f"{run.setup.name}, commit at edge {run.commit}"
    if run.doorbell != reference.doorbell or run.descriptor != reference.descriptor:
        problems.append(f"{where}: doorbell at {run.doorbell} and descriptor beat at {run.descriptor}, the reference run had {reference.doorbell} and {reference.descriptor}")
    if run.outcome == "?":
        problems.append(f"{where}: status {run.status}, expected success or stale slot")
    if run.outcome == "S" and run.query != reference.query:
        problems.append(f"{where}: Q ARVALID first sampled at edge {run.query}, at {reference.query} without a commit")
    if dispatch is not None and run.commit is not None:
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
    dispatch = None if DISPATCH_TO_Q is None else reference.query - DISPATCH_TO_Q

    # Sweep the commit over the dispatch edge, or over every edge it can take while the number is open
    if dispatch is not None:
        edges = range(dispatch - SPAN, dispatch + SPAN + 1)
    else:
        edges = range(reference.descriptor - SPAN, reference.query + SPAN + 1)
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
    number = DISPATCH_TO_Q if DISPATCH_TO_Q is not None else (None if found is None else reference.query - found)
    if number is not None:
        second = await dispatch_run(env, watch, SECOND)
        problems += [f"{SECOND.name}, no commit: {line}" for line in second.problems]
        if second.status != Status.SUCCESS or second.query is None:
            problems.append(f"{SECOND.name}, no commit: status {second.status}, Q at {second.query}")
        else:
            edge = second.query - number
            for commit in (edge - 1, edge):
                run = await dispatch_run(env, watch, SECOND, commit)
                problems += run_problems(run, second, edge)
            print(f"commit edge: {SECOND.name} had its Q ARVALID first sampled at edge {second.query}, bracketed at edges {edge - 1} and {edge}", flush=True)
    if DISPATCH_TO_Q is None:
        measured = "no single edge" if found is None else f"{reference.query - found} cycles"
        problems.append(f"DISPATCH_TO_Q is not given in the specification (TBD), and the sweep measured {measured}")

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


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_dispatch_rules(config, case):
    run_cocotb("test_dispatch_rules", config, testcase=case)
