"""Bus errors and extreme memory timing"""

import dataclasses
import os
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge
from helpers_ext import final_check, head_dim_for_build, poll_until, record_write, start_bench

from sk_model.engine import Access
from sk_tb.axi_mem import RESP_DECERR, RESP_OKAY, RESP_SLVERR, ReadPortConfig, WritePortConfig
from sk_tb.bench import APPEND_WRITE_ID, CONTROL_READ_ID, COPY_READ_ID, COPY_WRITE_ID, OUTPUT_WRITE_ID, RECORD_WRITE_ID
from sk_tb.host import (
    DESCRIPTOR_BYTES,
    ENTRY_BYTES,
    IRQ_ERROR,
    LINE_BYTES,
    RECORD_BYTES,
    REG_ERR_INFO,
    REG_ERR_TAG,
    CompressDescriptor,
    CopyDescriptor,
    InvalidateDescriptor,
    SlotConfig,
    Status,
)
from sk_tb.runner import plusarg_int, run_cocotb, sim_cases

# Cycles a failed job may still take to offer a request it had prepared before the error reached it
STOP_SLACK = 64
HOLD_CYCLES = 5000
SLOW_CYCLES = 2000
LONGEST_LATENCY = 2000
POSITIONS = ("first", "middle", "last")

# A failing read beat carries this byte everywhere, so that a job or a cached table line that used it would differ from the model
ERROR_FILL = 0xA5
RESPONSES = ((RESP_SLVERR, "SLVERR"), (RESP_DECERR, "DECERR"))

# Subject sequence: 282 tokens, then 12 appended rows across the page boundary at 288
SUBJECT_TOKENS = 282
NEW_ROWS = 12
WINDOW_START = 256
BYSTANDER_TOKENS = 96
SUBJECT_RING = 0
BYSTANDER_RING = 1

# Short latencies keep the error trials quick; the timing cases below stretch them
ERROR_READS = ReadPortConfig(latency=40, latency_jitter=24, arready_stall=0.05, rvalid_gap=0.05)
ERROR_WRITES = WritePortConfig(awready_stall=0.05, wready_stall=0.05, b_latency=8, b_latency_jitter=24, bvalid_gap=0.1)


def kv_ids():
    return frozenset(range(plusarg_int("sk_max_bursts", 8)))


def slot_config():
    return SlotConfig(head_dim=head_dim_for_build(128), group=4, page=16)


def responses_for(rotation, position):
    """Both responses at every position with +sk_bus_cross=1, else one, alternating by position and client."""
    if plusarg_int("sk_bus_cross", 0):
        return RESPONSES
    return (RESPONSES[(rotation + POSITIONS.index(position)) % 2],)


@dataclass
class Region:
    port: str
    ids: frozenset
    spans: list

    def covers(self, txn):
        return txn.port == self.port and txn.id in self.ids and any(txn.overlaps(start, end) for start, end in self.spans)


@dataclass
class Target:
    position: str
    address: int
    burst: tuple
    beat: int


def spans_without(spans, target):
    """The spans with the target's whole burst cut out."""
    first = target.burst[0] & ~(LINE_BYTES - 1)
    last = first + LINE_BYTES * target.burst[1]
    found = []
    for start, end in spans:
        found += [(low, high) for low, high in ((start, min(end, first)), (max(start, last), end)) if low < high]
    return found


class ErrorTrials:
    """A subject sequence, a bystander on the other ring, and one failing transaction per trial."""

    def __init__(self, env, bench, rng):
        self.env = env
        self.bench = bench
        self.rng = rng
        self.config = bench.host.slots[0]
        self.problems = []
        self.subject = bench.host.new_sequence(1, self.config)
        bench.host.fill_random(self.subject, SUBJECT_TOKENS, rng)
        self.bystander_seq = bench.host.new_sequence(2, self.config)
        bench.host.fill_random(self.bystander_seq, BYSTANDER_TOKENS, rng)
        self.appending = None
        self.trials = 0

    def problem(self, text):
        self.bench.log.error("%s", text)
        self.problems.append(text)

    # Subject jobs

    def decode(self, start=0, qtok=1):
        seq = self.subject
        return self.bench.attention(seq, 0, self.rng, qtok=qtok, start=start, end=seq.length)

    def appending_step(self):
        """The step that appends 12 rows at 282, built once and replayed with new tags."""
        if self.appending is None:
            seq = self.subject
            new = self.bench.new_rows(seq, NEW_ROWS, self.rng)
            self.bench.poison_rows(seq, SUBJECT_TOKENS, SUBJECT_TOKENS + NEW_ROWS)
            self.appending = self.bench.attention(seq, 0, self.rng, qtok=NEW_ROWS, start=WINDOW_START, end=seq.length, qpos0=SUBJECT_TOKENS, new=new)
        return self.appending

    def replay(self, descriptor):
        return dataclasses.replace(descriptor, tag=self.bench.host.take_tag())

    def regions(self, descriptor, client):
        """Bytes and IDs of one client of an attention job."""
        seq = self.subject
        head_dim = self.config.head_dim
        rows = descriptor.qtok * self.config.group
        pages = self.bench.host.pages
        blocks = range(descriptor.start // seq.page, (descriptor.end - 1) // seq.page + 1)
        half = 1 << (pages.frame_shift - 1)
        control = frozenset({CONTROL_READ_ID})
        if client == "block-table line":
            return Region("r0", control, [(seq.bt_addr, seq.bt_addr + ENTRY_BYTES * len(seq.entries))])
        if client == "Q":
            return Region("r0", control, [(descriptor.q_addr, descriptor.q_addr + 2 * rows * head_dim)])
        if client == "new rows":
            return Region("r0", control, [(descriptor.new_addr, descriptor.new_addr + 4 * descriptor.new_rows * head_dim)])
        if client in ("K", "V"):
            plane = 0 if client == "K" else 1
            spans = [(pages.plane_address(seq.entries[block].page, plane), pages.plane_address(seq.entries[block].page, plane) + half) for block in blocks]
            return Region("r0" if plane == 0 else "r1", kv_ids(), spans)
        if client == "output":
            return Region("w", frozenset({OUTPUT_WRITE_ID}), [(descriptor.out_addr, descriptor.out_addr + 2 * rows * head_dim)])
        if client == "LSE":
            return Region("w", frozenset({OUTPUT_WRITE_ID}), [(descriptor.lse_addr, descriptor.lse_addr + 4 * rows)])
        if client == "append":
            first = descriptor.qpos0 // seq.page
            last = (descriptor.qpos0 + descriptor.new_rows - 1) // seq.page
            spans = [pages.frame_address(seq.entries[block].page) for block in range(first, last + 1)]
            return Region("w", frozenset({APPEND_WRITE_ID}), [(start, start + 2 * half) for start in spans])
        raise ValueError(client)

    def job_spans(self, descriptor):
        """Every byte an attention job of the subject may touch, by name."""
        seq = self.subject
        pages = self.bench.host.pages
        head_dim = self.config.head_dim
        rows = descriptor.qtok * self.config.group
        spans = [
            ("block table", seq.bt_addr, seq.bt_addr + ENTRY_BYTES * seq.max_blocks),
            ("Q", descriptor.q_addr, descriptor.q_addr + 2 * rows * head_dim),
            ("output", descriptor.out_addr, descriptor.out_addr + 2 * rows * head_dim),
            ("LSE", descriptor.lse_addr, descriptor.lse_addr + 4 * rows),
        ]
        if descriptor.new_rows:
            spans.append(("new rows", descriptor.new_addr, descriptor.new_addr + 4 * descriptor.new_rows * head_dim))
        for block, entry in enumerate(seq.entries):
            spans.append((f"frame of block {block}", pages.frame_address(entry.page), pages.frame_address(entry.page) + (1 << pages.frame_shift)))
        return spans

    # Bus log

    def bursts(self, region, since):
        port = getattr(self.env.mem, region.port)
        return sorted((txn for txn in port.log if txn.issue_cycle >= since and region.covers(txn)), key=lambda txn: txn.issue_cycle)

    def targets(self, bursts):
        """The first beat of the first burst, a middle beat of a middle burst and the last beat of the last burst."""
        middle = bursts[len(bursts) // 2]
        longest = max(bursts, key=lambda txn: txn.length)
        if middle.length < 3 and longest.length >= 3:
            middle = longest
        chosen = {"first": (bursts[0], 0), "middle": (middle, middle.length // 2), "last": (bursts[-1], bursts[-1].length - 1)}
        found = {}
        for position, (txn, beat) in chosen.items():
            address = (txn.addr & ~(LINE_BYTES - 1)) + LINE_BYTES * beat
            found[position] = Target(position, address, (txn.addr, txn.length), beat)
        return found

    def failed_bursts(self, region, since):
        return [txn for txn in self.bursts(region, since) if txn.resp != RESP_OKAY]

    def error_cycle(self, txn):
        if txn.kind == "read":
            return txn.error_beats[0][1] if txn.error_beats else None
        return txn.done_cycle

    def check_position(self, label, target, hit, resp):
        """The error landed on the intended beat of a burst shaped as in the clean run."""
        if not hit:
            self.problem(f"{label}: no burst met the error at 0x{target.address:x}, so the case was not produced")
            return None
        if len(hit) > 1:
            self.problem(f"{label}: {len(hit)} bursts failed, expected one: {[str(txn) for txn in hit]}")
        txn = hit[0]
        if txn.resp != resp:
            self.problem(f"{label}: {txn} answered resp {txn.resp}, expected {resp}")
        if (txn.addr, txn.length) != target.burst:
            self.problem(f"{label}: failing burst {txn} differs from the clean run's burst at 0x{target.burst[0]:x} of {target.burst[1]} beats")
        if txn.kind == "read" and [beat for beat, _ in txn.error_beats] != [target.beat]:
            self.problem(f"{label}: error beats {txn.error_beats}, expected beat {target.beat} of {txn.length}")
        return txn

    async def check_error_registers(self, job, tag):
        await self.bench.host.service()
        info = await self.env.apb.read(REG_ERR_INFO)
        ident = await self.env.apb.read(REG_ERR_TAG)
        expected = int(Status.BUS_ERROR) | (job.queue << 8)
        if info & 0x3FF != expected:
            self.problem(f"{job.label}: ERR_INFO 0x{info:x}, expected 0x{expected:x}")
        if ident & 0xFFFF != tag:
            self.problem(f"{job.label}: ERR_TAG {ident}, expected {tag}")
        if not self.bench.host.irq_seen & IRQ_ERROR:
            self.problem(f"{job.label}: no ERROR interrupt after its bus error")

    def check_stop(self, job, hit):
        """Nothing of the failed job is offered after its failing burst ends, beyond the slack, or after its record, and its data is closed before the record."""
        descriptor = job.descriptor
        spans = self.job_spans(descriptor)

        def what(txn):
            return next(name for name, start, end in spans if txn.overlaps(start, end))

        mine = [txn for port in self.env.mem.ports for txn in port.log if txn.issue_cycle >= job.submitted and any(txn.overlaps(start, end) for _, start, end in spans)]
        record = record_write(self.bench, job)
        error = self.error_cycle(hit)
        late = [txn for txn in mine if txn.valid_cycle > hit.done_cycle + STOP_SLACK]
        if late:
            listed = "; ".join(f"{what(txn)}: {txn} offered at {txn.valid_cycle}" for txn in late[:4])
            self.problem(f"{job.label}: {len(late)} bursts offered more than {STOP_SLACK} cycles after the failing burst ended (error beat at cycle {error}, burst end at {hit.done_cycle}): {listed}")
        after = [txn for txn in mine if txn.valid_cycle > record.issue_cycle]
        if after:
            self.problem(f"{job.label}: {len(after)} bursts offered after its record at cycle {record.issue_cycle}, first {what(after[0])}: {after[0]}")
        data = [txn for txn in mine if txn.kind == "write" or txn.id in kv_ids() or what(txn) == "new rows"]
        open_ones = [txn for txn in data if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
        if open_ones:
            self.problem(f"{job.label}: record issued at cycle {record.issue_cycle} with {what(open_ones[0])} burst {open_ones[0]} still open")
        self.bench.log.info(
            "%s: error beat at cycle %d, failing burst ended at %d, %d bursts of the job, last offered at cycle %d, record at cycle %d",
            job.label,
            error,
            hit.done_cycle,
            len(mine),
            max(txn.valid_cycle for txn in mine),
            record.issue_cycle,
        )

    # Trials

    async def bystander(self, label, position):
        """A decode on the other ring, except for the middle position, which runs alone."""
        if position == "middle":
            return None
        descriptor = self.bench.attention(self.bystander_seq, 0, self.rng, qtok=1, start=self.trials % 32, end=BYSTANDER_TOKENS)
        self.trials += 1
        return await self.bench.submit(BYSTANDER_RING, descriptor, label=f"bystander of {label}")

    def summary(self, other):
        return "alone" if other is None else f"bystander {other.record.status_name.lower()}"

    def check_bystander(self, other):
        if other is not None and other.record.status != Status.SUCCESS:
            self.problem(f"{other.label}: {other.record.status_name}")

    async def probe(self, descriptor, client):
        """Run the job cleanly and return the targets on its client's bursts."""
        job = await self.bench.submit(SUBJECT_RING, descriptor, label=f"clean run for the {client} bursts")
        self.bench.expect_status(job, Status.SUCCESS)
        await self.bench.wait(jobs=[job])
        bursts = self.bursts(self.regions(descriptor, client), job.submitted)
        assert bursts, f"the clean run shows no {client} bursts"
        self.bench.log.info("%s bursts of the clean run: %s", client, ", ".join(f"0x{txn.addr:x}x{txn.length}" for txn in bursts))
        return self.targets(bursts)

    async def invalidate_subject(self):
        job = await self.bench.submit(SUBJECT_RING, InvalidateDescriptor(tag=self.bench.host.take_tag(), sequence=self.subject.sequence), label="invalidate the subject")
        await self.bench.wait(jobs=[job])

    async def attention_client(self, client, template, rotation):
        """Fail the client's first, middle and last beat with each response, beside the bystander."""
        print(f"{client}: clean run", flush=True)
        if client == "block-table line":
            await self.invalidate_subject()
        targets = await self.probe(template, client)
        for position in POSITIONS:
            for resp, name in responses_for(rotation, position):
                await self.trial(client, template, targets[position], resp, f"{name} on the {position} {client} beat")

        # Take a clean run again after the failures, with no invalidation after the last table line error
        again = await self.bench.submit(SUBJECT_RING, self.replay(template), label=f"clean run after the {client} errors")
        await self.bench.wait(jobs=[again])
        if again.record.status != Status.SUCCESS:
            self.problem(f"{again.label}: {again.record.status_name}")

    async def trial(self, client, template, target, resp, label, slow=()):
        """Run the job again with one failing beat; slow holds (start, end) spans whose other bursts get SLOW_CYCLES more latency."""
        if client == "block-table line":
            await self.invalidate_subject()
        descriptor = self.replay(template)
        region = self.regions(descriptor, client)
        kind = "write" if region.port == "w" else "read"
        error = self.env.mem.inject_error(target.address, LINE_BYTES, read=kind == "read", write=kind == "write", port=region.port, ids=region.ids, bursts=1, resp=resp, fill=ERROR_FILL)
        delays = [self.env.mem.add_delay(start, end - start, SLOW_CYCLES, read=kind == "read", write=kind == "write") for start, end in slow]
        self.bench.host.irq_seen = 0
        other = await self.bystander(label, target.position)
        job = await self.bench.submit(SUBJECT_RING, descriptor, label=label)
        self.bench.expect_status(job, Status.SUCCESS)
        job.result = job.result.restated(Status.BUS_ERROR)
        await self.bench.wait(jobs=[job] + ([other] if other is not None else []))
        self.env.mem.remove_error(error)
        for delay in delays:
            self.env.mem.delays.remove(delay)

        hit = self.check_position(label, target, self.failed_bursts(region, job.submitted), resp)
        if job.record.status != Status.BUS_ERROR:
            self.problem(f"{job.label}: {job.record.status_name}, expected BUS_ERROR")
        self.check_bystander(other)
        await self.check_error_registers(job, job.tag)
        if hit is not None and hit.done_cycle is not None:
            self.check_stop(job, hit)
        print(f"{label}: {job.record.status_name.lower()}, {self.summary(other)}", flush=True)
        return job

    async def descriptor_client(self, rotation):
        """Announce three descriptors with one doorbell and fail one of their beats."""
        bench = self.bench
        host = bench.host
        for position in POSITIONS:
            for resp, name in responses_for(rotation, position):
                label = f"{name} on the {position} of three descriptors"

                # Keep the three slots from wrapping the ring
                while host.tails[SUBJECT_RING] + 3 > host.ring_size[SUBJECT_RING]:
                    filler = await bench.submit(SUBJECT_RING, self.decode(start=240), label="filler decode")
                    await bench.wait(jobs=[filler])
                other = await self.bystander(label, position)
                self.bench.host.irq_seen = 0
                failing_number = POSITIONS.index(position)
                jobs = [
                    bench.place(SUBJECT_RING, self.decode(start=200 + 10 * number), label=f"descriptor {number} of the {label}", model=number != failing_number)
                    for number in range(3)
                ]
                failing = jobs[failing_number]
                address = host.rings[SUBJECT_RING] + DESCRIPTOR_BYTES * failing.index
                del bench.jobs[failing.key]
                failing.record_tag = 0
                bench.jobs[failing.key] = failing
                failing.result = bench.engine.unreadable(SUBJECT_RING, failing.index)
                error = self.env.mem.inject_error(address, DESCRIPTOR_BYTES, write=False, port="r0", ids={CONTROL_READ_ID}, bursts=1, resp=resp, fill=ERROR_FILL)
                since = self.env.cycle
                await host.doorbell(SUBJECT_RING)
                await bench.wait(jobs=jobs + ([other] if other is not None else []))
                self.env.mem.remove_error(error)

                region = Region("r0", frozenset({CONTROL_READ_ID}), [(address, address + DESCRIPTOR_BYTES)])
                hit = self.failed_bursts(region, since)
                if len(hit) != 1:
                    self.problem(f"{label}: {len(hit)} descriptor reads failed, expected one")
                else:
                    txn = hit[0]
                    beat = txn.error_beats[0][0] if txn.error_beats else None
                    bench.log.info("%s: failing read %s, error on beat %s", label, txn, beat)
                    expected = {"first": 0, "last": txn.length - 1}.get(position)
                    if txn.length >= 3 and ((expected is not None and beat != expected) or (expected is None and beat in (0, txn.length - 1))):
                        self.problem(f"{label}: error on beat {beat} of {txn}, not the {position} beat")
                self.check_bystander(other)
                if failing.record.status != Status.BUS_ERROR or failing.record.tag != 0:
                    self.problem(f"{failing.label}: {failing.record}, expected tag 0 and BUS_ERROR")
                await self.check_error_registers(failing, 0)
                statuses = ", ".join(job.record.status_name.lower() for job in jobs)
                print(f"{label}: {statuses}, {self.summary(other)}", flush=True)

    async def copy_client(self, client, rotation):
        """Fail a copy or compress read or write of a whole page, beside the bystander."""
        bench = self.bench
        lines = self.config.plane_bytes() // LINE_BYTES
        source = self.subject.entries[2].page
        target_frame = bench.host.pages.alloc()
        if client.startswith("compress"):
            template = CompressDescriptor(tag=0, slot=0, generation=bench.host.generations[0], src_page=source, dst_page=target_frame)
        else:
            template = CopyDescriptor(tag=0, src_page=source, dst_page=target_frame, k_lines=lines, v_lines=lines)
        pages = bench.host.pages
        if client.endswith("source"):
            start = pages.frame_address(source)
            region = Region("r1", frozenset({COPY_READ_ID}), [(start, start + (1 << pages.frame_shift))])
        else:
            start = pages.frame_address(target_frame)
            region = Region("w", frozenset({COPY_WRITE_ID}), [(start, start + (1 << pages.frame_shift))])
        print(f"{client}: clean run", flush=True)
        probe = await bench.submit(SUBJECT_RING, self.replay(template), label=f"clean copy for the {client} bursts")
        await bench.wait(jobs=[probe])
        bursts = self.bursts(region, probe.submitted)
        assert bursts, f"the clean copy shows no {client} bursts"
        bench.log.info("%s bursts of the clean copy: %s", client, ", ".join(f"0x{txn.addr:x}x{txn.length}" for txn in bursts))
        targets = self.targets(bursts)
        kind = "write" if region.port == "w" else "read"
        for position in POSITIONS:
            target = targets[position]
            for resp, name in responses_for(rotation, position):
                label = f"{name} on the {position} {client} beat"
                error = self.env.mem.inject_error(target.address, LINE_BYTES, read=kind == "read", write=kind == "write", port=region.port, ids=region.ids, bursts=1, resp=resp, fill=ERROR_FILL)
                self.bench.host.irq_seen = 0
                other = await self.bystander(label, position)
                job = await bench.submit(SUBJECT_RING, self.replay(template), label=label)
                job.result = job.result.restated(Status.BUS_ERROR)

                # Take both raw destination planes as unspecified, because a compress of the fill data falls back to raw planes
                plane_bytes = self.config.plane_bytes()
                job.result.unspecified += [Access(pages.plane_address(target_frame, plane), plane_bytes, "write", False) for plane in (0, 1)]
                await bench.wait(jobs=[job] + ([other] if other is not None else []))
                self.env.mem.remove_error(error)
                hit = self.check_position(label, target, self.failed_bursts(region, job.submitted), resp)
                if job.record.status != Status.BUS_ERROR:
                    self.problem(f"{job.label}: {job.record.status_name}, expected BUS_ERROR")
                await self.check_error_registers(job, job.tag)
                self.check_bystander(other)

                # Require every copy write to have its response before the record
                record = record_write(bench, job)
                writes = self.bursts(Region("w", frozenset({COPY_WRITE_ID}), [(pages.frame_address(target_frame), pages.frame_address(target_frame) + (1 << pages.frame_shift))]), job.submitted)
                open_ones = [txn for txn in writes if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
                if open_ones:
                    self.problem(f"{job.label}: record issued at cycle {record.issue_cycle} with {open_ones[0]} still open")
                if hit is not None and self.error_cycle(hit) is not None:
                    reads = self.bursts(Region("r1", frozenset({COPY_READ_ID}), [(pages.frame_address(source), pages.frame_address(source) + (1 << pages.frame_shift))]), job.submitted)
                    later = [txn for txn in reads + writes if txn.valid_cycle > self.error_cycle(hit) + STOP_SLACK]
                    bench.log.info("%s: error at cycle %d, %d copy bursts offered later, record at cycle %d", label, self.error_cycle(hit), len(later), record.issue_cycle)
                print(f"{label}: {job.record.status_name.lower()}, {self.summary(other)}", flush=True)
        again = await bench.submit(SUBJECT_RING, self.replay(template), label=f"clean copy after the {client} errors")
        await bench.wait(jobs=[again])
        if again.record.status != Status.SUCCESS:
            self.problem(f"{again.label}: {again.record.status_name}")


async def start_trials(dut, seed):
    config = slot_config()
    env, bench = await start_bench(dut, frame_configs=(config,), read_config=ERROR_READS, write_config=ERROR_WRITES)
    await bench.program_slot(0, config)
    return env, bench, ErrorTrials(env, bench, np.random.default_rng(seed))


@cocotb.test()
async def descriptor_and_table_line_errors(dut):
    env, bench, trials = await start_trials(dut, 301)
    await trials.descriptor_client(0)
    await trials.attention_client("block-table line", trials.decode(), 1)
    final_check(bench, trials.problems, "descriptor and table line errors")
    await env.finish()


@cocotb.test()
async def query_and_new_row_errors(dut):
    env, bench, trials = await start_trials(dut, 309)
    step = trials.appending_step()
    for rotation, client in enumerate(("Q", "new rows")):
        await trials.attention_client(client, step, rotation)
    final_check(bench, trials.problems, "Q and new row errors")
    await env.finish()


@cocotb.test()
async def kv_read_errors(dut):
    env, bench, trials = await start_trials(dut, 302)
    template = trials.decode(qtok=2)
    for rotation, client in enumerate(("K", "V")):
        await trials.attention_client(client, template, rotation)
    final_check(bench, trials.problems, "KV read errors")
    await env.finish()


@cocotb.test()
async def output_and_lse_write_errors(dut):
    env, bench, trials = await start_trials(dut, 303)
    step = trials.appending_step()
    for rotation, client in enumerate(("output", "LSE")):
        await trials.attention_client(client, step, rotation)
    final_check(bench, trials.problems, "output and LSE write errors")
    await env.finish()


@cocotb.test()
async def append_write_errors(dut):
    env, bench, trials = await start_trials(dut, 310)
    await trials.attention_client("append", trials.appending_step(), 1)

    # Read the appended rows back
    seq = trials.subject
    back = await bench.submit(SUBJECT_RING, bench.attention(seq, 0, trials.rng, qtok=2, start=0, end=seq.length, qpos0=seq.length - 2), label="read back the appended rows")
    await bench.wait(jobs=[back])
    final_check(bench, trials.problems, "append write errors")
    await env.finish()


@cocotb.test()
async def errors_with_slow_bursts_in_flight(dut):
    env, bench, trials = await start_trials(dut, 311)
    seq = trials.subject
    pages = bench.host.pages

    # Fail the first K beat while every other KV burst of the job waits 2000 cycles more
    template = trials.decode(qtok=2)
    print("K: clean run", flush=True)
    target = (await trials.probe(template, "K"))["first"]
    frames = [(pages.frame_address(entry.page), pages.frame_address(entry.page) + (1 << pages.frame_shift)) for entry in seq.entries]
    await trials.trial("K", template, target, RESP_SLVERR, "SLVERR on the first K beat with the other KV bursts slowed", spans_without(frames, target))

    # Fail the first row burst of an append while the responses of the others wait 2000 cycles more
    step = trials.appending_step()
    print("append: clean run", flush=True)
    target = (await trials.probe(step, "append"))["first"]
    spans = spans_without(trials.regions(step, "append").spans, target)
    await trials.trial("append", step, target, RESP_DECERR, "DECERR on the first append beat with the other row responses slowed", spans)

    # Take both jobs again without errors
    for template_job in (template, step):
        again = await bench.submit(SUBJECT_RING, trials.replay(template_job), label="clean run after the slowed errors")
        await bench.wait(jobs=[again])
    final_check(bench, trials.problems, "errors with slow bursts in flight")
    await env.finish()


@cocotb.test()
async def copy_and_compress_errors(dut):
    env, bench, trials = await start_trials(dut, 304)
    for rotation, client in enumerate(("copy source", "copy destination", "compress source", "compress destination")):
        await trials.copy_client(client, rotation)
    final_check(bench, trials.problems, "copy and compress errors")
    await env.finish()


@cocotb.test()
async def record_write_errors(dut):
    env, bench, trials = await start_trials(dut, 305)
    host = bench.host
    for position in POSITIONS:
        for resp, name in responses_for(1, position):
            label = f"{name} on the {position} of three records"
            offset = POSITIONS.index(position)
            slot = (host.cring_head + offset) % host.cring_size
            address = host.cring_base + RECORD_BYTES * slot
            error = env.mem.inject_error(address, RECORD_BYTES, read=False, ids={RECORD_WRITE_ID}, bursts=1, resp=resp)
            since = env.cycle
            jobs = [await trials.bystander(label, "first")]
            jobs += [await bench.submit(SUBJECT_RING, trials.decode(start=100 + 40 * number), label=f"decode {number} of the {label}") for number in range(2)]
            await bench.wait(jobs=jobs)
            env.mem.remove_error(error)

            # Require one failed record write, taken as written
            hit = [txn for txn in env.mem.w.log if txn.issue_cycle >= since and txn.id == RECORD_WRITE_ID and txn.resp != RESP_OKAY]
            failed = [job for job in jobs if job.record.write_failed]
            if len(hit) != 1 or hit[0].resp != resp or len(failed) != 1:
                trials.problem(f"{label}: failed record writes {[str(txn) for txn in hit]}, records taken from failed writes {[job.label for job in failed]}")
            statuses = ", ".join(job.record.status_name.lower() for job in jobs)
            print(f"{label}: slot {slot}, {statuses}", flush=True)

    # Take more jobs after the failed record writes
    more = [await bench.submit(number % 2, trials.decode(start=number), label=f"decode {number} after the record errors") for number in range(4)]
    await bench.wait(jobs=more)
    final_check(bench, trials.problems, "record write errors")
    await env.finish()


# Timing


async def mixed_jobs(bench, rng, sequences, label):
    """A decode and an appending step on the ring of every sequence, and a copy on ring 3."""
    jobs = []
    config = bench.host.slots[0]
    for queue, seq in enumerate(sequences):
        jobs.append(await bench.submit(queue, bench.attention(seq, 0, rng, qtok=2, start=0, end=seq.length), label=f"{label}: ring {queue} decode"))
        jobs.append(await bench.submit(queue, bench.appending(seq, 0, rng, 3), label=f"{label}: ring {queue} appending step"))
    lines = config.plane_bytes() // LINE_BYTES
    copy = CopyDescriptor(tag=bench.host.take_tag(), src_page=sequences[0].entries[0].page, dst_page=bench.host.pages.alloc(), k_lines=lines, v_lines=lines)
    jobs.append(await bench.submit(3, copy, label=f"{label}: copy"))
    return jobs


def timing_sequences(bench, rng, first, tokens=96, count=4):
    config = bench.host.slots[0]
    sequences = []
    for number in range(count):
        seq = bench.host.new_sequence(first + number, config)
        bench.host.fill_random(seq, tokens + 17 * number, rng)
        sequences.append(seq)
    return sequences


def records_after_writes(bench, jobs, problems):
    """Every attention record follows the responses of the job's output and LSE writes."""
    config = bench.host.slots[0]
    for job in jobs:
        descriptor = job.descriptor
        if not hasattr(descriptor, "out_addr"):
            continue
        rows = descriptor.qtok * config.group
        spans = [(descriptor.out_addr, descriptor.out_addr + 2 * rows * config.head_dim), (descriptor.lse_addr, descriptor.lse_addr + 4 * rows)]
        writes = [txn for start, end in spans for txn in bench.writes_of(start, end - start) if txn.issue_cycle >= job.submitted]
        record = record_write(bench, job)
        early = [txn for txn in writes if txn.done_cycle is None or txn.done_cycle >= record.issue_cycle]
        if early:
            problems.append(f"{job.label}: record issued at cycle {record.issue_cycle} before the response of {early[0]}")


@cocotb.test()
async def read_latency_extremes(dut):
    env, bench = await start_bench(dut, frame_configs=(slot_config(),), read_config=ReadPortConfig(latency=1))
    await bench.program_slot(0, slot_config())
    rng = np.random.default_rng(306)
    problems = []

    # Answer every read one cycle after its address
    print("read latency 1 cycle", flush=True)
    jobs = await mixed_jobs(bench, rng, timing_sequences(bench, rng, 10), "latency 1")
    await bench.wait(jobs=jobs)
    records_after_writes(bench, jobs, problems)

    # Spread the latency over 1 to 2000 cycles, over two short sequences because every dependent read waits 1000 cycles on average
    print(f"read latency 1 to {LONGEST_LATENCY} cycles", flush=True)
    env.mem.configure_reads(latency=1, latency_jitter=LONGEST_LATENCY - 1)
    first = len(env.mem.r0.log)
    spread = await mixed_jobs(bench, rng, timing_sequences(bench, rng, 20, tokens=40, count=2), "latency 1 to 2000")
    await bench.wait(jobs=spread)
    records_after_writes(bench, spread, problems)
    latencies = [txn.first_cycle - txn.issue_cycle for txn in env.mem.r0.log[first:] if txn.first_cycle is not None]
    bench.log.info("r0 first-beat latency from %d to %d cycles over %d bursts", min(latencies), max(latencies), len(latencies))
    if max(latencies) < LONGEST_LATENCY // 2:
        problems.append(f"longest r0 latency {max(latencies)} cycles, so the spread was not produced")
    final_check(bench, problems, "read latency extremes")
    await env.finish()


async def hold_channel(env, bench, channel, ready, setting, quiet_value):
    """Wait until ready() holds, then hold one channel for HOLD_CYCLES; return the handshakes seen meanwhile."""
    await poll_until(bench, ready, every=4, what=f"traffic for the {channel} hold")
    counters = {"R": lambda: env.mem.r0.beats + env.mem.r1.beats, "W": lambda: env.mem.w.beats, "B": lambda: env.mem.w.responses}
    restore = getattr(env.mem.w.config if channel != "R" else env.mem.r0.config, setting)
    if channel == "R":
        env.mem.configure_reads(**{setting: quiet_value})
    else:
        env.mem.configure_writes(**{setting: quiet_value})

    # The beat or response already offered still completes
    await env.cycles(2)
    before = counters[channel]()
    start = env.cycle
    await env.cycles(HOLD_CYCLES)
    during = counters[channel]() - before
    if channel == "R":
        env.mem.configure_reads(**{setting: restore})
    else:
        env.mem.configure_writes(**{setting: restore})
    bench.log.info("%s held from cycle %d to %d, %d handshakes meanwhile", channel, start, env.cycle, during)
    print(f"{channel} held for {HOLD_CYCLES} cycles from cycle {start}", flush=True)
    return during


@cocotb.test()
async def channel_holds(dut):
    env, bench = await start_bench(dut, frame_configs=(slot_config(),))
    await bench.program_slot(0, slot_config())
    rng = np.random.default_rng(307)
    problems = []
    mem = env.mem
    holds = (
        ("R", lambda: mem.r0.outstanding and mem.r1.outstanding, "rvalid_gap", 1.0),
        ("W", lambda: int(dut.axi_w_wvalid.value) == 1, "wready_stall", 1.0),
        ("B", lambda: mem.w.outstanding > 1, "bvalid_gap", 1.0),
    )
    every = []
    for number, (channel, ready, setting, value) in enumerate(holds):
        jobs = await mixed_jobs(bench, rng, timing_sequences(bench, rng, 30 + 10 * number, tokens=64, count=2), f"{channel} held")
        during = await hold_channel(env, bench, channel, ready, setting, value)
        if during:
            problems.append(f"{during} {channel} handshakes while the channel was held")
        await bench.wait(jobs=jobs)
        open_jobs = [job for job in jobs if job.record is None]
        if open_jobs:
            problems.append(f"{len(open_jobs)} jobs open after the {channel} hold")
        every += jobs
    records_after_writes(bench, every, problems)
    final_check(bench, problems, "channel holds")
    await env.finish()


class BeatWatch:
    """Logs the ID and RLAST of every R beat on both read ports."""

    def __init__(self, dut):
        self.dut = dut
        self.beats = {"r0": [], "r1": []}
        self.cycle = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.cycle += 1
            for port in ("r0", "r1"):
                if int(getattr(self.dut, f"axi_{port}_rvalid").value) and int(getattr(self.dut, f"axi_{port}_rready").value):
                    self.beats[port].append((int(getattr(self.dut, f"axi_{port}_rid").value), int(getattr(self.dut, f"axi_{port}_rlast").value)))

    def stop(self):
        self.task.cancel()

    def interleaved(self, port):
        """IDs whose burst was broken up by a beat of another ID, and IDs whose beat broke up another burst."""
        broken = set()
        breaking = set()
        open_ids = set()
        for ident, last in self.beats[port]:
            if open_ids - {ident}:
                broken |= open_ids - {ident}
                breaking.add(ident)
            if last:
                open_ids.discard(ident)
            else:
                open_ids.add(ident)
        return broken, breaking


def switch_every_beat(port):
    """Offer the next beat from another burst than the last one whenever another is ready."""
    eligible = port._eligible

    def others_first(cycle):
        ready = eligible(cycle)
        last = port._active
        rest = [burst for burst in ready if burst is not last]
        return rest or ready

    port._eligible = others_first


@cocotb.test()
async def interleaved_beats_every_id(dut):
    reads = ReadPortConfig(latency=150, latency_jitter=100, interleave=True)
    env, bench = await start_bench(dut, frame_configs=(slot_config(),), read_config=reads)
    await bench.program_slot(0, slot_config())
    for port in (env.mem.r0, env.mem.r1):
        switch_every_beat(port)
    watch = BeatWatch(dut)
    rng = np.random.default_rng(308)
    problems = []

    # Keep every ID busy with long decodes on both contexts, appends and copies
    print("interleaved read data on every ID", flush=True)
    jobs = await mixed_jobs(bench, rng, timing_sequences(bench, rng, 40, tokens=240), "interleaved")
    await bench.wait(jobs=jobs)
    watch.stop()
    records_after_writes(bench, jobs, problems)

    # Require every ID in use to take part in interleaving, as the burst broken up or as the beat that breaks in
    wanted = {"r0": set(kv_ids()) | {CONTROL_READ_ID}, "r1": set(kv_ids()) | {COPY_READ_ID}}
    for port, ids in wanted.items():
        broken, breaking = watch.interleaved(port)
        bench.log.info("%s: %d beats, bursts of IDs %s broken up by beats of IDs %s", port, len(watch.beats[port]), sorted(broken), sorted(breaking))
        missing = ids - broken - breaking
        if missing:
            problems.append(f"{port}: no beat of IDs {sorted(missing)} was interleaved with another ID, so the case was not produced")
    final_check(bench, problems, "interleaved beats on every ID")
    await env.finish()


@pytest.mark.sim
@pytest.mark.parametrize("config, case", sim_cases(__file__))
def test_bus_errors(config, case):
    run_cocotb("test_bus_errors", config, testcase=case)


# Run both responses at every beat position only for regression runs, which set SK_REGRESS_SEEDS
if int(os.environ.get("SK_REGRESS_SEEDS", "0")):

    @pytest.mark.sim
    @pytest.mark.parametrize("config, case", [case for case in sim_cases(__file__) if case.values[1].endswith("errors")])
    def test_bus_errors_cross_regress(config, case):
        run_cocotb("test_bus_errors", config, testcase=case, plusargs=["+sk_bus_cross=1"])
