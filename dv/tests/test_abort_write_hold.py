"""Abort with AWREADY held low"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, head_dim_for_build, poll_until, record_write, start_bench

from sk_tb.axi_mem import RESP_SLVERR, ReadPortConfig, WritePortConfig
from sk_tb.bench import KV_READ_IDS, OUTPUT_WRITE_ID
from sk_tb.host import LINE_BYTES, RING_CTRL_ABORT, RING_STATUS_ABORTING, RING_STATUS_EMPTY, SlotConfig, Status
from sk_tb.runner import run_cocotb, sim_cases

# Cycles the engine may take to act on an abort, and on an error response
ABORT_SLACK = 16
ERROR_SLACK = 64
HOLD_CYCLES = 300
ABORT_AFTER_OFFER = 40
ERROR_LEARNED = 100
ISSUE_CYCLES = 20_000
SUBJECT_RING = 0
BYSTANDER_RING = 1
SUBJECT_TOKENS = 48
BYSTANDER_TOKENS = 160
QTOK = 8
ERROR_FILL = 0xA5

READS = ReadPortConfig(latency=40, latency_jitter=24, arready_stall=0.05, rvalid_gap=0.05)
WRITES = WritePortConfig(awready_stall=0.05, wready_stall=0.1, b_latency=8, b_latency_jitter=16, bvalid_gap=0.05)


def slot_config():
    return SlotConfig(head_dim=head_dim_for_build(256), group=8, page=16)


class AddressGate:
    """Keeps AWREADY low once the subject has had a set number of write addresses accepted, until opened.

    The memory model asks the gate while it plans each cycle, so the hold starts in the cycle after
    the last address let through, and no further address can slip past it.
    """

    def __init__(self, case, let_through):
        self.case = case
        self.let_through = let_through
        self.open = False
        self.closed_at = None
        case.env.mem.w.config.awready_hold = self.holding

    def holding(self, cycle):
        if self.open:
            return False
        if self.closed_at is None and self.let_through is not None and len(self.case.writes()) >= self.let_through:
            self.closed_at = cycle
        return self.closed_at is not None

    def release(self):
        self.open = True
        self.case.env.mem.w.config.awready_hold = None


class HoldCase:
    """A subject job on ring 0 whose writes meet a held AWREADY, and the other context's job on ring 1."""

    def __init__(self, env, bench, rng, name):
        self.env = env
        self.bench = bench
        self.rng = rng
        self.name = name
        self.config = bench.host.slots[0]
        self.problems = []
        self.subject = None
        self.bystander = None
        self.subject_seq = bench.host.new_sequence(1, self.config)
        bench.host.fill_random(self.subject_seq, SUBJECT_TOKENS, rng)
        self.bystander_seq = bench.host.new_sequence(2, self.config)
        bench.host.fill_random(self.bystander_seq, BYSTANDER_TOKENS, rng)

    def say(self, text):
        print(f"{self.name}: {text}", flush=True)
        self.bench.log.info("%s: %s", self.name, text)

    def problem(self, text):
        self.bench.log.error("%s", text)
        self.problems.append(text)

    # Subject writes

    def spans(self, descriptor):
        rows = descriptor.qtok * self.config.group
        return {"output": (descriptor.out_addr, descriptor.out_addr + 2 * rows * self.config.head_dim), "LSE": (descriptor.lse_addr, descriptor.lse_addr + 4 * rows)}

    def region(self, address, descriptor):
        return next(name for name, (start, end) in self.spans(descriptor).items() if start <= address < end)

    def writes(self):
        """Output and LSE write bursts of the subject, in the order their addresses were accepted."""
        if self.subject is None:
            return []
        found = []
        for start, end in self.spans(self.subject.descriptor).values():
            found += [txn for txn in self.bench.writes_of(start, end - start, ids={OUTPUT_WRITE_ID}) if txn.issue_cycle >= self.subject.submitted and txn not in found]
        return sorted(found, key=lambda txn: txn.issue_cycle)

    def waiting(self):
        """The subject's write address offered on AW and not yet accepted, or None."""
        offered = self.env.mem.w.waiting_address()
        if offered is None or self.subject is None or offered[0] != OUTPUT_WRITE_ID:
            return None
        ident, addr, beats, since = offered
        inside = any(start <= addr < end for start, end in self.spans(self.subject.descriptor).values())
        return (addr, beats, since) if inside else None

    # Steps

    def subject_descriptor(self):
        seq = self.subject_seq
        return self.bench.attention(seq, 0, self.rng, qtok=QTOK, start=0, end=seq.length)

    async def start(self, descriptor, label):
        self.subject = await self.bench.submit(SUBJECT_RING, descriptor, label=f"{self.name}: {label}")
        seq = self.bystander_seq
        self.bystander = await self.bench.submit(BYSTANDER_RING, self.bench.attention(seq, 0, self.rng, qtok=2, start=0, end=seq.length), label=f"{self.name}: the other context's job")
        self.bench.expect_status(self.subject, Status.SUCCESS)

    async def order(self):
        """Run the subject once without holds and return the region of each write burst in address order."""
        descriptor = self.subject_descriptor()
        await self.start(descriptor, "clean run")
        await self.bench.wait(jobs=[self.subject, self.bystander])
        if self.subject.record.status != Status.SUCCESS:
            raise AssertionError(f"{self.subject.label}: {self.subject.record.status_name}, so its bursts cannot be taken from it")
        regions = [self.region(txn.addr, descriptor) for txn in self.writes()]
        self.say(f"clean run wrote {len(regions)} bursts: {', '.join(regions)}")
        if "LSE" not in regions or regions.count("output") < 3:
            raise AssertionError(f"{self.subject.label}: write bursts {regions}, too few to hold between output bursts")
        return regions

    async def abort(self):
        """Abort the subject ring; return the cycle the APB transfer ended, when the abort takes effect."""
        request = self.env.cycle
        await self.bench.host.set_ring_control(SUBJECT_RING, RING_CTRL_ABORT)
        done = self.env.cycle
        self.say(f"abort requested at cycle {request}, taken at cycle {done}, {len(self.writes())} subject write addresses accepted")
        return done

    async def hold_across_abort(self, gate):
        """Abort while the gate holds a subject address, keep AWREADY low HOLD_CYCLES longer, then let it go."""
        await poll_until(self.bench, lambda: gate.closed_at is not None and self.waiting() is not None, every=1, timeout_cycles=ISSUE_CYCLES, what="a subject write address held by AWREADY")
        held = self.waiting()
        await self.env.cycles(ABORT_AFTER_OFFER)
        done = await self.abort()

        # Nothing of the subject may be accepted while AWREADY is low
        await self.env.cycles(HOLD_CYCLES)
        accepted = [txn for txn in self.writes() if txn.issue_cycle >= gate.closed_at]
        if accepted:
            self.problem(f"{len(accepted)} subject write addresses accepted while AWREADY was held, first {accepted[0]}")
        still = self.waiting()
        if still is None or still[0] != held[0]:
            self.problem(f"the address 0x{held[0]:x} offered at cycle {held[2]} was not kept offered across the hold (now {still})")
        gate.release()
        self.say(f"AWREADY held from cycle {gate.closed_at} to {self.env.cycle}, subject address 0x{held[0]:x} x{held[1]} offered at cycle {held[2]}")
        return done, held

    # Checks

    def check_writes(self, done, record, offered_before=None):
        """No subject address offered later than ABORT_SLACK after the abort or after its record, every burst answered before it."""
        writes = self.writes()
        late = [txn for txn in writes if txn.valid_cycle > done + ABORT_SLACK]
        if late:
            listed = "; ".join(f"{txn} offered at +{txn.valid_cycle - done}" for txn in late[:4])
            self.problem(f"{self.subject.label}: {len(late)} write addresses offered more than {ABORT_SLACK} cycles after the abort at cycle {done}: {listed}")
        if offered_before is not None:
            for txn in writes:
                if txn.valid_cycle > offered_before:
                    self.problem(f"{self.subject.label}: {txn} offered at cycle {txn.valid_cycle}, later than {ERROR_SLACK} cycles after its error response")
        after = [txn for txn in writes if txn.valid_cycle > record.issue_cycle]
        if after:
            self.problem(f"{self.subject.label}: {len(after)} write addresses offered after its record at cycle {record.issue_cycle}, first {after[0]}")
        unanswered = [txn for txn in writes if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
        if unanswered:
            self.problem(f"{self.subject.label}: {len(unanswered)} write bursts without a response before its record at cycle {record.issue_cycle}, first {unanswered[0]}")
        short = [txn for txn in writes if any(burst.txn is txn for burst in self.env.mem.w.aw_queue)]
        if short:
            self.problem(f"{self.subject.label}: {len(short)} accepted write bursts without all their data beats, first {short[0]}")
        return writes

    async def settle(self, wanted, done, offered_before=None):
        """Check both jobs once they have their records, then the ring and a job announced after the abort."""
        await self.bench.wait(jobs=[self.subject, self.bystander])
        if self.subject.record.status != wanted:
            self.problem(f"{self.subject.label}: {self.subject.record.status_name}, expected {Status(wanted).name}")
        if self.bystander.record.status != Status.SUCCESS:
            self.problem(f"{self.bystander.label}: {self.bystander.record.status_name}")
        record = record_write(self.bench, self.subject)
        writes = self.check_writes(done, record, offered_before)

        # Check the ring and take one more job on it
        ring = await self.bench.host.ring_status(SUBJECT_RING)
        if ring & RING_STATUS_ABORTING or not ring & RING_STATUS_EMPTY:
            self.problem(f"ring {SUBJECT_RING} STATUS 0x{ring:x} after the abort")
        seq = self.subject_seq
        later = await self.bench.submit(SUBJECT_RING, self.bench.attention(seq, 0, self.rng, qtok=1, start=16, end=seq.length), label=f"{self.name}: job announced after the abort")
        await self.bench.wait(jobs=[later])
        offsets = ", ".join(f"+{txn.valid_cycle - done}" for txn in writes if txn.valid_cycle > done) or "none"
        self.say(
            f"subject {self.subject.record.status_name.lower()}, other context {self.bystander.record.status_name.lower()}, "
            f"{len(writes)} subject write bursts, offered after the abort at {offsets}, record issued at +{record.issue_cycle - done}"
        )

    async def finish(self):
        final_check(self.bench, self.problems, self.name)
        await self.env.finish()


async def start_case(dut, seed, name):
    config = slot_config()
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=READS, write_config=WRITES)
    await bench.program_slot(0, config)
    return HoldCase(env, bench, np.random.default_rng(seed), name)


async def abort_held_at(case, let_through, where):
    """Hold AWREADY once the subject has had let_through write addresses accepted, and abort across the hold."""
    descriptor = case.subject_descriptor()
    case.subject = None
    gate = AddressGate(case, let_through)
    await case.start(descriptor, f"subject held {where}")
    case.subject.result = case.bench.engine.after_abort(case.subject.result)
    done, held = await case.hold_across_abort(gate)
    region = case.region(held[0], descriptor)
    case.say(f"held address is in the {region} region")
    return done, region, held


def report_held(case, done, held):
    """Log when the held burst got its address handshake, its first data beat and its response."""
    burst = next((txn for txn in case.writes() if txn.addr == held[0]), None)
    if burst is None:
        case.problem(f"the held address 0x{held[0]:x} was never accepted")
        return
    first = "none" if burst.first_cycle is None else f"{burst.first_cycle - done:+d}"
    response = "none" if burst.done_cycle is None else f"{burst.done_cycle - done:+d}"
    case.say(f"held burst accepted at {burst.issue_cycle - done:+d}, first W beat at {first}, response at {response}, after the abort")


async def run_position(dut, seed, name, choose):
    case = await start_case(dut, seed, name)
    regions = await case.order()
    let_through, wanted_region = choose(regions)
    done, region, held = await abort_held_at(case, let_through, f"after {let_through} of {len(regions)} write bursts")
    if region != wanted_region:
        case.problem(f"the held address is in the {region} region, expected {wanted_region}, so the case was not produced")
    await case.settle(Status.ABORTED, done)
    report_held(case, done, held)
    await case.finish()


@cocotb.test()
async def hold_before_first_output_burst(dut):
    await run_position(dut, 351, "abort with AWREADY held before the first output burst", lambda regions: (regions.index("output"), "output"))


@cocotb.test()
async def hold_between_output_bursts(dut):
    def middle(regions):
        outputs = [index for index, region in enumerate(regions) if region == "output"]
        return outputs[len(outputs) // 2], "output"

    await run_position(dut, 352, "abort with AWREADY held between output bursts", middle)


@cocotb.test()
async def hold_on_lse_burst(dut):
    await run_position(dut, 353, "abort with AWREADY held on the LSE burst", lambda regions: (regions.index("LSE"), "LSE"))


@cocotb.test()
async def hold_across_kv_read_error(dut):
    case = await start_case(dut, 354, "abort of a job failed by a KV read error with AWREADY held")
    bench = case.bench

    # Hold AWREADY from before the subject starts, and fail the first beat of its K plane
    gate = AddressGate(case, None)
    gate.closed_at = case.env.cycle
    address = case.subject_seq.row_address(bench.host.pages, 0, 0)
    error = case.env.mem.inject_error(address, LINE_BYTES, write=False, port="r0", ids=KV_READ_IDS, bursts=1, resp=RESP_SLVERR, fill=ERROR_FILL)
    await case.start(case.subject_descriptor(), "subject failed by a K read error")
    case.subject.result = case.subject.result.restated(Status.BUS_ERROR)

    def failed():
        return next((txn for txn in case.env.mem.r0.log if error in txn.failing and txn.error_beats), None)

    await poll_until(bench, failed, every=1, timeout_cycles=ISSUE_CYCLES, what="the failing K beat of the subject")
    error_cycle = failed().error_beats[0][1]
    case.env.mem.remove_error(error)

    # Abort well after the engine must have learned of the error
    await case.env.cycles(ERROR_LEARNED)
    done = await case.abort()
    await case.env.cycles(HOLD_CYCLES)
    case.say(f"K error at cycle {error_cycle}, abort at +{done - error_cycle}, {len(case.writes())} subject writes accepted, AWREADY held from cycle {gate.closed_at} to {case.env.cycle}")
    gate.release()
    await case.settle(Status.BUS_ERROR, done, offered_before=error_cycle + ERROR_SLACK)
    await case.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_abort_write_hold(config, case):
    run_cocotb("test_abort_write_hold", config, testcase=case)
