"""Lost completion records"""

import cocotb
import numpy as np
import pytest
from helpers_ext import final_check, head_dim_for_build, poll_until, start_bench

from sk_model import RegisterFile
from sk_tb.axi_mem import RESP_DECERR, RESP_OKAY, RESP_SLVERR, ReadPortConfig, WritePortConfig
from sk_tb.bench import RECORD_WRITE_ID, build_params, raw_descriptor
from sk_tb.host import (
    IRQ_COMPLETION,
    IRQ_DRAINED_SHIFT,
    IRQ_ERROR,
    LINE_BYTES,
    RECORD_BYTES,
    REG_COUNTER_CLEAR,
    REG_CRING_SIZE,
    REG_CRING_TAIL,
    REG_ERR_INFO,
    REG_ERR_TAG,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_JOBS_DONE,
    REG_JOBS_FAILED,
    SlotConfig,
    Status,
)
from sk_tb.runner import run_cocotb, sim_cases

BURST = 5
POSITIONS = {"first": (0,), "middle": (2,), "last": (4,), "second and third": (1, 2)}
RESPONSES = ((RESP_SLVERR, "SLVERR"), (RESP_DECERR, "DECERR"))
CRING_LOG2 = 6
IRQ_ALL = IRQ_COMPLETION | IRQ_ERROR | (0xF << IRQ_DRAINED_SHIFT)
SEQUENCE_TOKENS = 80
BURST_CYCLES = 60_000
POLL_CYCLES = 32
QUIET_CYCLES = 300
BAD_OPCODE = 0x33
REG_ERR_SLOT = 0x030
REG_RECORDS_LOST = 0x328
CHECKED = (
    ("IRQ_STATUS", REG_IRQ_STATUS),
    ("ERR_INFO", REG_ERR_INFO),
    ("ERR_TAG", REG_ERR_TAG),
    ("ERR_SLOT", REG_ERR_SLOT),
    ("JOBS_DONE", REG_JOBS_DONE),
    ("JOBS_FAILED", REG_JOBS_FAILED),
    ("RECORDS_LOST", REG_RECORDS_LOST),
    ("CRING_TAIL", REG_CRING_TAIL),
)

# Bursts of each ring: failing record slot, and where a bad descriptor sits in ring order
PLANS = {
    0: (("first", None), ("middle", None), ("last", None), ("second and third", None)),
    1: (("first", 0), ("middle", None), ("last", None)),
    2: (("first", None), ("middle", None), ("last", 0)),
    3: (("first", BURST - 1), ("middle", None), ("last", None)),
}

# Short latencies keep the bursts close together
READS = ReadPortConfig(latency=40, latency_jitter=24, arready_stall=0.05, rvalid_gap=0.05)
WRITES = WritePortConfig(awready_stall=0.05, wready_stall=0.05, b_latency=8, b_latency_jitter=24, bvalid_gap=0.1)


def slot_config():
    return SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)


class LostRecords:
    """Bursts of records on one ring with one failing record write, checked against the model's register view."""

    def __init__(self, env, bench, queue, rng):
        self.env = env
        self.bench = bench
        self.queue = queue
        self.rng = rng
        self.problems = []
        self.seq = bench.host.new_sequence(10 + queue, bench.host.slots[0])
        bench.host.fill_random(self.seq, SEQUENCE_TOKENS, rng)
        self.view = RegisterFile(build_params())
        self.view.write(REG_CRING_SIZE, CRING_LOG2)
        self.view.write(REG_IRQ_ENABLE, IRQ_ALL)
        self.number = 0

    def problem(self, text):
        self.bench.log.error("%s", text)
        self.problems.append(text)

    async def write(self, offset, data):
        await self.env.apb.write(offset, data)
        self.view.write(offset, data)

    def descriptor(self, number, bad):
        tag = self.bench.host.take_tag()
        if number == bad:
            return raw_descriptor(BAD_OPCODE, tag), "bad descriptor"
        start = 8 * ((self.number + number) % 6)
        return self.bench.attention(self.seq, 0, self.rng, qtok=1 + number % 2, start=start, end=self.seq.length), f"decode from {start}"

    async def arm(self, address, resp, lower_pending):
        """Fail the next record write to address.

        Two records share a 64-byte beat and the memory matches errors by beat, so
        the error for the upper record is placed only once the write of the lower
        one, which comes first in ring order, has its address accepted.
        """
        mem = self.env.mem
        beat = address & ~(LINE_BYTES - 1)
        if address != beat and lower_pending:
            seen = len(mem.w.log)
            await poll_until(self.bench, lambda: any(txn.id == RECORD_WRITE_ID and txn.overlaps(beat, beat + LINE_BYTES) for txn in mem.w.log[seen:]), every=1, timeout_cycles=BURST_CYCLES, what="the record write below the failing one")
        return mem.inject_error(address, RECORD_BYTES, read=False, ids={RECORD_WRITE_ID}, bursts=1, resp=resp)

    async def wait_tail(self, tail, label):
        deadline = self.env.cycle + BURST_CYCLES
        while await self.env.apb.read(REG_CRING_TAIL) & 0xFFFF != tail:
            if self.env.cycle > deadline:
                raise AssertionError(f"{label}: CRING_TAIL never reached {tail} within {BURST_CYCLES} cycles ({self.env.describe()})")
            await self.env.cycles(POLL_CYCLES)

    async def burst(self, position, bad):
        env = self.env
        host = self.bench.host
        rotation = self.queue + list(POSITIONS).index(position)
        failing = [(offset, *RESPONSES[(rotation + number) % 2]) for number, offset in enumerate(POSITIONS[position])]
        names = " and ".join(dict.fromkeys(name for _, _, name in failing))
        label = f"ring {self.queue}: {names} on the {position} of {BURST} records"
        if bad is not None:
            label += f", bad descriptor {bad + 1} of {BURST} in ring order"
        print(f"{label}: announcing", flush=True)

        # Start from cleared interrupt bits and counters, with ERROR alone enabled on odd rings
        await self.write(REG_IRQ_STATUS, IRQ_ALL)
        await self.write(REG_COUNTER_CLEAR, 1)
        await self.write(REG_IRQ_ENABLE, IRQ_ERROR if self.queue % 2 else IRQ_ALL)
        first = host.cring_head
        slots = [(first + offset) % host.cring_size for offset, _, _ in failing]
        addresses = [host.cring_base + RECORD_BYTES * slot for slot in slots]
        arming = [cocotb.start_soon(self.arm(address, resp, lower_pending=offset > 0)) for address, (offset, resp, _) in zip(addresses, failing)]
        since = env.cycle

        # Announce the burst with one doorbell
        await host.refresh_head(self.queue)
        jobs = []
        for number in range(BURST):
            descriptor, what = self.descriptor(number, bad)
            jobs.append(self.bench.place(self.queue, descriptor, label=f"{label}: {what}, record {number + 1}"))
        if bad is not None:
            self.bench.expect_status(jobs[bad], Status.BAD_DESCRIPTOR)
        await host.doorbell(self.queue)
        self.number += 1

        # Read the registers once the last record write has ended, before any record is taken
        await self.wait_tail((first + BURST) % host.cring_size, label)
        await env.cycles(QUIET_CYCLES)
        observed = {}
        for register, offset in CHECKED:
            access = await env.apb.read_status(offset)
            observed[register] = access.data
            if access.error:
                self.problem(f"{label}: {register} at 0x{offset:03x} answers PSLVERR")
        irq = int(env.dut.irq.value)
        for task in arming:
            env.mem.remove_error(await task)
        records = await host.collect()
        self.bench.sync()

        # Fold the records in ring order into the model's register view
        for record in records:
            job = self.bench.jobs.get((record.queue, record.ring_index, record.tag))
            model = job.result.record if job is not None and job.result is not None else record
            self.view.record_written(model, lost=record.write_failed)
        expected = {name: self.view.read(offset)[0] for name, offset in CHECKED}
        for register, _ in CHECKED:
            if observed[register] != expected[register]:
                self.problem(f"{label}: {register} reads 0x{observed[register]:x}, the model gives 0x{expected[register]:x}")
        if irq != int(self.view.irq):
            self.problem(f"{label}: irq {irq} with IRQ_STATUS 0x{observed['IRQ_STATUS']:x}, the model gives {int(self.view.irq)}")

        # Require exactly the intended record writes to fail
        hit = [(txn.first_byte, txn.resp) for txn in env.mem.w.log if txn.issue_cycle >= since and txn.id == RECORD_WRITE_ID and txn.resp != RESP_OKAY]
        wanted = [(address, resp) for address, (_, resp, _) in zip(addresses, failing)]
        lost = [record for record in records if record.write_failed]
        if len(records) != BURST:
            self.problem(f"{label}: {len(records)} records in the completion ring, expected {BURST}")
        if sorted(hit) != sorted(wanted):
            self.problem(f"{label}: failed record writes (first byte, response) {[(hex(address), resp) for address, resp in hit]}, expected {[(hex(address), resp) for address, resp in wanted]}")
        if [record.slot_index for record in lost] != slots:
            self.problem(f"{label}: records taken from failed writes at slots {[record.slot_index for record in lost]}, expected slots {slots}")
        open_jobs = [job.label for job in jobs if job.record is None]
        if open_jobs:
            self.problem(f"{label}: no record for {open_jobs}")
        if bad == 0 and POSITIONS[position] == (0,) and lost and lost[0].status != Status.BAD_DESCRIPTOR:
            self.problem(f"{label}: the lost record is {lost[0]}, so the bad descriptor's record was not the one lost")

        # Check that no further record follows and that clearing the bits drops irq
        await self.write(REG_IRQ_STATUS, IRQ_ALL)
        await env.cycles(4)
        tail = await env.apb.read(REG_CRING_TAIL)
        if tail != self.view.read(REG_CRING_TAIL)[0]:
            self.problem(f"{label}: CRING_TAIL moved on to {tail} after the burst")
        if int(env.dut.irq.value) or await env.apb.read(REG_IRQ_STATUS):
            self.problem(f"{label}: irq or IRQ_STATUS still set after clearing every bit")
        await self.write(REG_IRQ_ENABLE, IRQ_ALL)
        summary = ", ".join(f"{register} 0x{observed[register]:x}" for register, _ in CHECKED)
        statuses = ", ".join(f"{record.status_name.lower()}{' (lost)' if record.write_failed else ''}" for record in records)
        print(f"{label}: {statuses}; {summary}, irq {irq}", flush=True)

    async def run(self):
        for position, bad in PLANS[self.queue]:
            await self.burst(position, bad)

        # Take more jobs on the ring after the lost records
        more = [await self.bench.submit(self.queue, self.bench.attention(self.seq, 0, self.rng, start=number), label=f"ring {self.queue}: decode {number} after the lost records") for number in range(2)]
        await self.bench.wait(jobs=more)
        final_check(self.bench, self.problems, f"lost records on ring {self.queue}")
        await self.env.finish()


async def lost_records(dut, queue):
    config = slot_config()
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=READS, write_config=WRITES)
    await bench.program_slot(0, config)
    await LostRecords(env, bench, queue, np.random.default_rng(320 + queue)).run()


@cocotb.test()
async def lost_records_on_ring_0(dut):
    await lost_records(dut, 0)


@cocotb.test()
async def lost_records_on_ring_1(dut):
    await lost_records(dut, 1)


@cocotb.test()
async def lost_records_on_ring_2(dut):
    await lost_records(dut, 2)


@cocotb.test()
async def lost_records_on_ring_3(dut):
    await lost_records(dut, 3)


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_record_errors(config, case):
    run_cocotb("test_record_errors", config, testcase=case)
