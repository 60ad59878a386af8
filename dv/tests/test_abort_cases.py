"""Abort against output writes in flight"""

import cocotb
import numpy as np
import pytest
from helpers_ext import abort_statuses, final_check, frame_span, head_dim_for_build, poll_until, record_write, start_bench
from test_dispatch_rules import write_at

from sk_tb.axi_mem import ReadPortConfig, WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, KV_READ_IDS, OUTPUT_WRITE_ID, RECORD_WRITE_ID
from sk_tb.host import (
    ENTRY_BYTES,
    LINE_BYTES,
    REG_CRING_TAIL,
    RING_CTRL,
    RING_CTRL_ABORT,
    RING_STATUS_ABORTING,
    RING_STATUS_EMPTY,
    RING_TAIL,
    InvalidateDescriptor,
    SlotConfig,
    Status,
    ring_register,
    to_bf16_bits,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

# Cycles the engine may take to act on an abort it has taken
STOP_SLACK = 64
SETTLE_CYCLES = 600
STALL_CYCLES = 1000
PAST_WINDOW = 32
SWEEP_DELAYS = (0, 6, 12, 16, 40)
SUBJECT_RING = 0
BYSTANDER_RING = 1
FILLER_RING = 2
SUBJECT_TOKENS = 48
BYSTANDER_TOKENS = 160
QTOK = 8
SHORT_QTOK = 4
NEW_ROWS = 4
APPEND_TOKENS = 40
ISSUE_CYCLES = 20_000
CRING_LOG2 = 2

READS = ReadPortConfig(latency=40, latency_jitter=24, arready_stall=0.05, rvalid_gap=0.05)

# Abort against the grant: fixed 4-cycle memory, and the ABORT transfer ending 4 to 24 edges after the TAIL transfer
FIXED_READS = ReadPortConfig(latency=4)
FIXED_WRITES = WritePortConfig(b_latency=4)
GRANT_OFFSETS = range(4, 25)
ABORT_WINDOW = 16
GRANT_TOKENS = 32
LEAD_EDGES = 8

# W stalls stretch the output bursts of the subject over several hundred cycles
WRITES = WritePortConfig(awready_stall=0.05, wready_stall=0.3, b_latency=8, b_latency_jitter=16, bvalid_gap=0.05)


def slot_config():
    return SlotConfig(head_dim=head_dim_for_build(256), group=8, page=16)


def lines(start, end):
    return set(range(start // LINE_BYTES, -(-end // LINE_BYTES)))


def covered(txns):
    return {(txn.addr // LINE_BYTES) + beat for txn in txns for beat in range(txn.length)}


class AbortCase:
    """A subject job on ring 0 and the other context's job on ring 1."""

    def __init__(self, env, bench, rng, name):
        self.env = env
        self.bench = bench
        self.rng = rng
        self.name = name
        self.config = bench.host.slots[0]
        self.problems = []
        self.holding = False
        self.holds = []
        self.subject_seq = bench.host.new_sequence(1, self.config)
        bench.host.fill_random(self.subject_seq, SUBJECT_TOKENS, rng)
        self.bystander_seq = bench.host.new_sequence(2, self.config)
        bench.host.fill_random(self.bystander_seq, BYSTANDER_TOKENS, rng)
        self.subject = None
        self.bystander = None

    def say(self, text):
        print(f"{self.name}: {text}", flush=True)
        self.bench.log.info("%s: %s", self.name, text)

    def problem(self, text):
        self.bench.log.error("%s", text)
        self.problems.append(text)

    # Subject writes

    def spans(self, descriptor):
        rows = descriptor.qtok * self.config.group
        return [(descriptor.out_addr, descriptor.out_addr + 2 * rows * self.config.head_dim), (descriptor.lse_addr, descriptor.lse_addr + 4 * rows)]

    def wanted_lines(self):
        return set().union(*(lines(start, end) for start, end in self.spans(self.subject.descriptor)))

    def writes(self):
        found = []
        for start, end in self.spans(self.subject.descriptor):
            found += [txn for txn in self.bench.writes_of(start, end - start, ids={OUTPUT_WRITE_ID}) if txn.issue_cycle >= self.subject.submitted and txn not in found]
        return found + self.appends()

    def appends(self):
        seq = getattr(self.subject, "seq", None)
        if seq is None:
            return []
        found = []
        for entry in seq.entries:
            start, end = frame_span(self.bench, entry.page)
            found += [txn for txn in self.bench.writes_of(start, end - start, ids={APPEND_WRITE_ID}) if txn.issue_cycle >= self.subject.submitted and txn not in found]
        return found

    def data_sent(self, txn):
        return all(burst.txn is not txn for burst in self.env.mem.w.aw_queue)

    def all_issued(self):
        writes = self.writes()
        return covered(writes) >= self.wanted_lines() and all(self.data_sent(txn) for txn in writes)

    def all_answered(self):
        return self.all_issued() and all(txn.done_cycle is not None for txn in self.writes())

    def hold_responses(self, spans):
        """Hold the B responses of subject bursts that touch the spans until release."""
        self.holding = True
        for start, end in spans:
            self.holds.append(self.env.mem.add_delay(start, end - start, 0, read=False, port="w", hold=lambda cycle: self.holding))

    def release(self):
        self.holding = False
        for delay in self.holds:
            if delay in self.env.mem.delays:
                self.env.mem.delays.remove(delay)
        self.holds = []

    # Steps

    def subject_descriptor(self, qtok=QTOK):
        seq = self.subject_seq
        return self.bench.attention(seq, 0, self.rng, qtok=qtok, start=0, end=seq.length)

    def appending_descriptor(self, sequence=3):
        """A step that appends rows to its own sequence. The rows stay out of the host view, because an aborted step must be run again."""
        seq = self.bench.host.new_sequence(sequence, self.config)
        self.bench.host.fill_random(seq, APPEND_TOKENS, self.rng)
        shape = (NEW_ROWS, self.config.head_dim)
        rows = (to_bf16_bits(self.rng.standard_normal(shape)), to_bf16_bits(self.rng.standard_normal(shape)))
        self.bench.host.reserve(seq, NEW_ROWS)
        self.bench.poison_rows(seq, seq.length, seq.length + NEW_ROWS)
        qpos0 = seq.length
        query = self.bench.query(self.rng, 0, NEW_ROWS)
        return seq, self.bench.host.attention_job(seq, 0, query, 0, qpos0 + NEW_ROWS, qpos0, *rows)

    async def start(self, descriptor, seq=None):
        self.subject = await self.bench.submit(SUBJECT_RING, descriptor, label=f"{self.name}: subject")
        self.subject.seq = seq
        seq = self.bystander_seq
        descriptor = self.bench.attention(seq, 0, self.rng, qtok=2, start=0, end=seq.length)
        self.bystander = await self.bench.submit(BYSTANDER_RING, descriptor, label=f"{self.name}: the other context's job")
        self.bench.expect_status(self.subject, Status.SUCCESS)

    async def abort(self):
        """Abort the subject ring; return the cycle of the request and the cycle it ended."""
        request = self.env.cycle
        await self.bench.host.set_ring_control(SUBJECT_RING, RING_CTRL_ABORT)
        done = self.env.cycle
        outputs = [txn for txn in self.writes() if txn.id == OUTPUT_WRITE_ID]
        issued = covered([txn for txn in outputs if txn.valid_cycle <= done])
        answered = [txn for txn in self.writes() if txn.done_cycle is not None and txn.done_cycle < request]
        self.say(
            f"abort requested at cycle {request}, taken by cycle {done}, {len(issued)} of {len(self.wanted_lines())} output lines issued, "
            f"{len(answered)} of {len(self.writes())} write bursts answered ({len(self.appends())} append bursts)"
        )
        return request, done

    def expect(self, done):
        """Statuses the model allows for the subject, from the edges between its last write response and the one that ends the abort transfer.

        A response logged at cycle n is taken at edge n + 1, and done is the
        number of the edge that ended the abort transfer on the same count.
        """
        writes = self.writes()
        since = None
        if self.all_answered() and all(txn.done_cycle + 1 <= done for txn in writes):
            since = done - max(txn.done_cycle + 1 for txn in writes)
        self.subject.result = self.bench.engine.after_abort(self.subject.result, since)
        return self.subject.result.statuses

    def check_stop(self, done):
        """No write of the subject is offered after the abort beyond the slack."""
        late = [txn for txn in self.writes() if txn.valid_cycle > done + STOP_SLACK]
        if late:
            self.problem(f"{self.subject.label}: {len(late)} writes offered more than {STOP_SLACK} cycles after the abort at cycle {done}, first {late[0]}")
        unanswered = [txn for txn in self.writes() if not self.data_sent(txn)]
        if unanswered:
            self.problem(f"{self.subject.label}: {len(unanswered)} accepted write bursts without all their data beats, first {unanswered[0]}")

    async def check_record_waits(self):
        """With a response held, the record of the subject is not written."""
        await self.bench.collect()
        if self.subject.record is not None:
            self.problem(f"{self.subject.label}: record {self.subject.record} written while its write responses were held")

    async def finish(self, wanted, done):
        await self.settle(wanted, done)
        final_check(self.bench, self.problems, self.name)
        await self.env.finish()

    async def settle(self, wanted, done):
        """Check the subject and the other context's job once both have their records."""
        await self.bench.wait(jobs=[self.subject, self.bystander])
        status = self.subject.record.status
        if status not in wanted:
            names = " or ".join(Status(code).name for code in sorted(wanted))
            self.problem(f"{self.subject.label}: {self.subject.record.status_name}, expected {names}")
        if self.bystander.record.status != Status.SUCCESS:
            self.problem(f"{self.bystander.label}: {self.bystander.record.status_name}")

        # Require the record after the last response, and nothing of the subject after its record
        record = record_write(self.bench, self.subject)
        unanswered = [txn for txn in self.writes() if txn.done_cycle is None]
        if unanswered:
            self.problem(f"{self.subject.label}: {len(unanswered)} writes without a response after its record, first {unanswered[0]}")
        last = max((txn.done_cycle for txn in self.writes() if txn.done_cycle is not None), default=0)
        if record.issue_cycle <= last:
            self.problem(f"{self.subject.label}: record issued at cycle {record.issue_cycle}, its last write response at cycle {last}")
        after = [txn for txn in self.writes() if txn.valid_cycle > record.issue_cycle]
        if after:
            self.problem(f"{self.subject.label}: {len(after)} writes offered after its record, first {after[0]}")
        self.check_stop(done)

        # Check the ring and take one more job on it
        ring = await self.bench.host.ring_status(SUBJECT_RING)
        if ring & RING_STATUS_ABORTING or not ring & RING_STATUS_EMPTY:
            self.problem(f"ring {SUBJECT_RING} STATUS 0x{ring:x} after the abort")
        seq = self.subject_seq
        later = await self.bench.submit(SUBJECT_RING, self.bench.attention(seq, 0, self.rng, qtok=1, start=16, end=seq.length), label=f"{self.name}: job announced after the abort")
        await self.bench.wait(jobs=[later])
        self.say(f"subject {self.subject.record.status_name.lower()}, other context {self.bystander.record.status_name.lower()}, record issued at cycle {record.issue_cycle}, last write response at cycle {last}")


async def start_case(dut, seed, name, cring_log2=None):
    config = slot_config()
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=READS, write_config=WRITES, enable=cring_log2 is None)
    if cring_log2 is not None:
        await bench.host.setup(cring_log2=cring_log2)
    await bench.program_slot(0, config)
    return AbortCase(env, bench, np.random.default_rng(seed), name)


@cocotb.test()
async def abort_with_output_bursts_to_issue(dut):
    case = await start_case(dut, 331, "abort with output bursts still to issue")
    descriptor = case.subject_descriptor()
    case.hold_responses(case.spans(descriptor))
    await case.start(descriptor)

    # Abort once the first output burst has its address
    await poll_until(case.bench, lambda: case.writes(), every=1, timeout_cycles=ISSUE_CYCLES, what="the first output write of the subject")
    request, done = await case.abort()
    if covered([txn for txn in case.writes() if txn.valid_cycle <= done]) >= case.wanted_lines():
        case.problem("every output line was issued by the abort, so the case was not produced")
    wanted = case.expect(done)

    # Keep the responses held well past the slack
    await case.env.cycles(SETTLE_CYCLES)
    case.check_stop(done)
    await case.check_record_waits()
    case.release()
    await case.finish(wanted, done)


@cocotb.test()
async def abort_with_every_output_issued(dut):
    case = await start_case(dut, 332, "abort with every output write issued")

    # Take 32 rows, because a job with more output bursts than the engine keeps in flight could not issue them all
    descriptor = case.subject_descriptor(SHORT_QTOK)

    # Hold the responses of the last output line and of the LSE, so that the engine may issue every burst
    out_span, lse_span = case.spans(descriptor)
    case.hold_responses([(out_span[1] - LINE_BYTES, out_span[1]), lse_span])
    await case.start(descriptor)
    await poll_until(case.bench, case.all_issued, every=2, timeout_cycles=ISSUE_CYCLES, what="every output write of the subject with its data")
    request, done = await case.abort()
    if all(txn.done_cycle is not None for txn in case.writes()):
        case.problem("every output response had come before the abort, so the case was not produced")
    wanted = case.expect(done)

    await case.env.cycles(SETTLE_CYCLES)
    case.check_stop(done)
    await case.check_record_waits()
    case.release()
    await case.finish(wanted, done)


@cocotb.test()
async def abort_just_before_last_response(dut):
    case = await start_case(dut, 336, "abort just before the last output response")
    descriptor = case.subject_descriptor(SHORT_QTOK)
    out_span, lse_span = case.spans(descriptor)
    case.hold_responses([(out_span[1] - LINE_BYTES, out_span[1]), lse_span])
    await case.start(descriptor)
    await poll_until(case.bench, case.all_issued, every=2, timeout_cycles=ISSUE_CYCLES, what="every output write of the subject with its data")

    # Let the held responses go as soon as the abort transfer has ended
    request, done = await case.abort()
    case.release()
    wanted = case.expect(done)
    await poll_until(case.bench, case.all_answered, every=1, timeout_cycles=ISSUE_CYCLES, what="the last output response of the subject")
    last = max(txn.done_cycle for txn in case.writes())
    case.say(f"last output response at cycle {last}, taken {last + 1 - done} edges after the edge that ended the abort transfer")
    if last < done:
        case.problem(f"the last output response at cycle {last} came before the abort ended at cycle {done}")
    await case.finish(wanted, done)


async def sweep_after_last_response(case, appending):
    """Abort a fresh subject at several distances after its last write response, the last append response when appending."""
    for number, delay in enumerate(SWEEP_DELAYS):
        seq = None
        if appending:
            seq, descriptor = case.appending_descriptor(sequence=10 + number)
            case.env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
        else:
            descriptor = case.subject_descriptor(SHORT_QTOK)
            out_span, lse_span = case.spans(descriptor)
            case.hold_responses([(out_span[1] - LINE_BYTES, out_span[1]), lse_span])
        await case.start(descriptor, seq)
        await poll_until(case.bench, case.all_issued, every=2, timeout_cycles=ISSUE_CYCLES, what="every write of the subject with its data")

        # Release the last responses, then abort a set number of cycles after the last one
        case.release()
        case.env.mem.release_writes()
        await poll_until(case.bench, case.all_answered, every=1, timeout_cycles=ISSUE_CYCLES, what="the last write response of the subject")
        if delay:
            await case.env.cycles(delay)
        request, done = await case.abort()
        last = max(txn.done_cycle for txn in case.writes())
        wanted = case.expect(done)
        names = " or ".join(Status(code).name.lower() for code in sorted(wanted))
        case.say(f"abort transfer ended {done - last - 1} edges after the edge of the last write response, the model allows {names}")
        await case.settle(wanted, done)
    final_check(case.bench, case.problems, case.name)
    await case.env.finish()


@cocotb.test()
async def abort_swept_after_last_response(dut):
    case = await start_case(dut, 337, "abort swept after the last output response")
    await sweep_after_last_response(case, appending=False)


@cocotb.test()
async def abort_swept_after_last_append_response(dut):
    case = await start_case(dut, 338, "abort swept after the last append response")
    await sweep_after_last_response(case, appending=True)


@cocotb.test()
async def abort_with_append_responses_held(dut):
    case = await start_case(dut, 335, "abort with only append responses outstanding")
    seq, descriptor = case.appending_descriptor()
    case.env.mem.hold_writes({APPEND_WRITE_ID}, data=False, responses=True)
    await case.start(descriptor, seq)

    # Abort once every append write has its data and every output write has its response
    def outputs_answered():
        return covered([txn for txn in case.writes() if txn.id == OUTPUT_WRITE_ID and txn.done_cycle is not None]) >= case.wanted_lines()

    await poll_until(case.bench, lambda: case.appends() and all(case.data_sent(txn) for txn in case.appends()) and outputs_answered(), every=2, timeout_cycles=ISSUE_CYCLES, what="the append writes with their data and the output responses")
    request, done = await case.abort()
    wanted = case.expect(done)

    await case.env.cycles(SETTLE_CYCLES)
    case.check_stop(done)
    await case.check_record_waits()
    case.env.mem.release_writes()
    await case.finish(wanted, done)


@cocotb.test()
async def abort_after_last_response_with_record_held(dut):
    case = await start_case(dut, 333, "abort after the last output response, record address held")
    descriptor = case.subject_descriptor(SHORT_QTOK)
    out_span, lse_span = case.spans(descriptor)
    case.hold_responses([(out_span[1] - LINE_BYTES, out_span[1]), lse_span])
    await case.start(descriptor)

    # Refuse every write address before the last responses come, so that the record cannot be issued
    await poll_until(case.bench, case.all_issued, every=2, timeout_cycles=ISSUE_CYCLES, what="every output write of the subject with its data")
    restore = case.env.mem.w.config.awready_stall
    case.env.mem.configure_writes(awready_stall=1.0)
    await case.env.cycles(2)
    case.release()
    await poll_until(case.bench, case.all_answered, every=2, timeout_cycles=ISSUE_CYCLES, what="the last output response of the subject")
    await case.env.cycles(PAST_WINDOW)
    request, done = await case.abort()
    last = max(txn.done_cycle for txn in case.writes())
    if request - last < PAST_WINDOW:
        case.problem(f"the last output response at cycle {last} came less than {PAST_WINDOW} cycles before the abort at cycle {request}")
    wanted = case.expect(done)

    # Keep the record address refused for a while after the abort
    await case.env.cycles(STALL_CYCLES)
    early = [txn for txn in case.env.mem.w.log if txn.id == RECORD_WRITE_ID and txn.issue_cycle > case.subject.submitted]
    if early:
        case.problem(f"record write {early[0]} accepted while AWREADY was held low")
    case.env.mem.configure_writes(awready_stall=restore)
    await case.finish(wanted, done)


@cocotb.test()
async def abort_after_last_response_with_completion_ring_full(dut):
    case = await start_case(dut, 334, "abort after the last output response, completion ring full", cring_log2=CRING_LOG2)
    bench = case.bench
    host = bench.host

    # Fill the completion ring and keep the host from taking records
    host.record_budget = 0
    size = 1 << CRING_LOG2
    fillers = [await bench.submit(FILLER_RING, InvalidateDescriptor(tag=host.take_tag(), sequence=90 + number), label=f"filler invalidation {number}") for number in range(size - 1)]
    await case.env.apb.poll(REG_CRING_TAIL, 0xFFFF, size - 1)
    case.say(f"completion ring full with {size - 1} records")

    await case.start(case.subject_descriptor())
    await poll_until(bench, case.all_answered, every=2, timeout_cycles=ISSUE_CYCLES, what="the last output response of the subject")
    await case.env.cycles(PAST_WINDOW)
    request, done = await case.abort()
    wanted = case.expect(done)
    await case.env.cycles(STALL_CYCLES)
    tail = await case.env.apb.read(REG_CRING_TAIL)
    if tail != size - 1:
        case.problem(f"CRING_TAIL moved to {tail} while the completion ring was full")

    # Let the host take records again
    host.record_budget = None
    await bench.wait(jobs=fillers)
    await case.finish(wanted, done)


def job_traffic(bench, job, seq):
    """Q, block-table line and KV reads and output and LSE writes of a job, from its doorbell on."""
    descriptor = job.descriptor
    rows = descriptor.qtok * seq.config.group
    head_dim = seq.config.head_dim
    found = bench.reads_of(descriptor.q_addr, 2 * rows * head_dim, ids={CONTROL_READ_ID})
    found += bench.reads_of(descriptor.bt_addr, ENTRY_BYTES * len(seq.entries), ids={CONTROL_READ_ID})
    for entry in seq.entries:
        start, end = frame_span(bench, entry.page)
        found += bench.reads_of(start, end - start, ids=KV_READ_IDS)
    found += bench.writes_of(descriptor.out_addr, 2 * rows * head_dim, ids={OUTPUT_WRITE_ID})
    found += bench.writes_of(descriptor.lse_addr, 4 * rows, ids={OUTPUT_WRITE_ID})
    return [txn for txn in found if txn.valid_cycle >= job.submitted]


@cocotb.test()
async def abort_between_grant_and_dispatch(dut):
    config = SlotConfig(head_dim=64, group=2, page=16)
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=FIXED_READS, write_config=FIXED_WRITES)
    await bench.program_slot(0, config)
    rng = np.random.default_rng(339)
    host = bench.host
    problems = []
    outcomes = []

    subject_seq = host.new_sequence(1, config)
    host.fill_random(subject_seq, GRANT_TOKENS, rng)
    others = []
    for number in range(2):
        seq = host.new_sequence(2 + number, config)
        host.fill_random(seq, GRANT_TOKENS, rng)
        others.append(seq)

    # Warm the subject's table line, so that every offset starts alike
    warm = await bench.submit(SUBJECT_RING, bench.attention(subject_seq, 0, rng, qtok=1), label="warm-up job")
    await bench.wait(jobs=[warm])
    await host.wait_idle()

    # Start later in the sweep with +sk_first_offset, because a checker that fires ends the run
    first_offset = plusarg_int("sk_first_offset", GRANT_OFFSETS.start)
    for offset in range(first_offset, GRANT_OFFSETS.stop):
        # Place the subject, then ring its doorbell and abort its ring at set edges
        await host.refresh_head(SUBJECT_RING)
        descriptor = bench.attention(subject_seq, 0, rng, qtok=1)
        subject = bench.place(SUBJECT_RING, descriptor, label=f"offset {offset}: subject")
        tail_edge = env.cycle + LEAD_EDGES
        subject.submitted = tail_edge
        await write_at(env, ring_register(SUBJECT_RING, RING_TAIL), host.tails[SUBJECT_RING], tail_edge)
        abort_edge = tail_edge + offset
        await write_at(env, ring_register(SUBJECT_RING, RING_CTRL), RING_CTRL_ABORT, abort_edge)
        wanted, since = abort_statuses(bench, subject, abort_edge)
        subject.result = bench.engine.after_abort(subject.result, since)

        # Wait for the subject's record, then check what it issued after the window
        await bench.wait(jobs=[subject])
        traffic = job_traffic(bench, subject, subject_seq)
        late = [txn for txn in traffic if txn.valid_cycle > abort_edge + ABORT_WINDOW]
        if late:
            problems.append(f"offset {offset}: {len(late)} transfers of the subject offered after edge {abort_edge + ABORT_WINDOW}, first {late[0]}")
        if subject.record.status not in wanted:
            names = " or ".join(Status(code).name.lower() for code in sorted(wanted))
            problems.append(f"offset {offset}: subject {subject.record.status_name.lower()}, expected {names}")
        query = [txn for txn in bench.reads_of(descriptor.q_addr, LINE_BYTES, ids={CONTROL_READ_ID}) if txn.valid_cycle >= tail_edge]
        first_query = f"Q read offered at edge {query[0].valid_cycle - tail_edge}" if query else "no Q read"
        outcomes.append((offset, subject.record.status_name.lower(), first_query))
        print(f"offset {offset}: abort ended at edge {abort_edge}, subject {subject.record.status_name.lower()}, {first_query} after the TAIL write, {len(traffic)} transfers of the subject", flush=True)

        # Run one job on each context after it
        after = []
        for queue, seq in enumerate(others):
            after.append(await bench.submit(queue, bench.attention(seq, 0, rng, qtok=2), label=f"offset {offset}: job on ring {queue} after the abort"))
        await bench.wait(jobs=after)
        await host.wait_idle()

    bench.log.info("outcomes by offset: %s", outcomes)
    final_check(bench, problems, "abort between grant and dispatch")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_abort_cases(config, case):
    run_cocotb("test_abort_cases", config, testcase=case)
